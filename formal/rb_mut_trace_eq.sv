// Traceback mutant equivalence miter
module rb_mut_trace_eq (
    input wire        clk,
    input wire        rst_n,
    input wire        sv_we_even,
    input wire        sv_we_odd,
    input wire [ 8:0] sv_addr,
    input wire [63:0] sv_data,
    input wire        tb_start,
    input wire        tb_final,
    input wire        tb_bank,
    input wire [ 5:0] tb_best,
    input wire        tb_take
);

  wire         gold_busy;
  wire         gold_release;
  wire         gold_release_bank;
  wire         gold_full;
  wire [255:0] gold_bits;
  wire         gate_busy;
  wire         gate_release;
  wire         gate_release_bank;
  wire         gate_full;
  wire [255:0] gate_bits;

  rb_dec_trace u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .sv_we_even_i     (sv_we_even),
      .sv_we_odd_i      (sv_we_odd),
      .sv_addr_i        (sv_addr),
      .sv_data_i        (sv_data),
      .tb_start_i       (tb_start),
      .tb_final_i       (tb_final),
      .tb_bank_i        (tb_bank),
      .tb_best_i        (tb_best),
      .tb_busy_o        (gold_busy),
      .tb_release_o     (gold_release),
      .tb_release_bank_o(gold_release_bank),
      .tb_full_o        (gold_full),
      .tb_bits_o        (gold_bits),
      .tb_take_i        (tb_take)
  );

  rb_dec_trace_mut u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .sv_we_even_i     (sv_we_even),
      .sv_we_odd_i      (sv_we_odd),
      .sv_addr_i        (sv_addr),
      .sv_data_i        (sv_data),
      .tb_start_i       (tb_start),
      .tb_final_i       (tb_final),
      .tb_bank_i        (tb_bank),
      .tb_best_i        (tb_best),
      .tb_busy_o        (gate_busy),
      .tb_release_o     (gate_release),
      .tb_release_bank_o(gate_release_bank),
      .tb_full_o        (gate_full),
      .tb_bits_o        (gate_bits),
      .tb_take_i        (tb_take)
  );

  // count the first clocks from the power-up reset
  reg [1:0] step_q = 2'd0;
  always @(posedge clk) begin
    if (step_q != 2'd3) begin
      step_q <= step_q + 2'd1;
    end
  end

  // The survivor memories are written only from the miter's inputs, so the two copies read the
  // same rows with the same contents. The macros return free data, taken equal in both copies.
  wire read_data_equal = u_gold.even_row == u_gate.even_row && u_gold.odd_row == u_gate.odd_row;

  wire bank_equal =
      u_gold.u_even.g_macro.g_mux.rbank_q == u_gate.u_even.g_macro.g_mux.rbank_q &&
      u_gold.u_odd.g_macro.g_mux.rbank_q == u_gate.u_odd.g_macro.g_mux.rbank_q;

  wire control_equal =
      u_gold.read_q == u_gate.read_q && u_gold.row_q == u_gate.row_q &&
      u_gold.bank_q == u_gate.bank_q && u_gold.data_q == u_gate.data_q &&
      u_gold.last_q == u_gate.last_q && u_gold.done_q == u_gate.done_q &&
      u_gold.full_q == u_gate.full_q && u_gold.state_q == u_gate.state_q &&
      u_gold.bits_q == u_gate.bits_q;

  // The decoder starts no traceback in reset or in the first clock after it, because its start
  // needs a finished ACS chunk (it_done_q, cleared by reset). The mutant differs only there: it
  // reports busy and steps the unreset traceback registers once. The unreset registers of the
  // design are taken equal to the mutant's after that step, which is one of their power-up values.
  always @(*) begin
    if (step_q == 2'd0) begin
      assume (!rst_n);
      assume (bank_equal);
    end else begin
      assume (rst_n);
    end
    assume (read_data_equal);
    if (step_q <= 2'd1) begin
      assume (!tb_start);
    end
    if (step_q == 2'd2) begin
      assume (u_gold.state_q == u_gate.state_q && u_gold.bits_q == u_gate.bits_q);
    end
    if (step_q >= 2'd1) begin
      assert (gold_release == gate_release && gold_release_bank == gate_release_bank &&
              gold_full == gate_full);
      assert (!gold_full || gold_bits == gate_bits);
    end
    if (step_q >= 2'd2) begin
      assert (gold_busy == gate_busy);
      assert (control_equal && bank_equal);
    end
  end

endmodule
