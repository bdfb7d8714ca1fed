// LDPC pool performance monitor
module rb_ldpc_perf_mon (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tvalid,
    input logic         s_tready,
    input logic         s_tlast,
    input logic         m_tvalid,
    input logic         m_tready,
    input logic [127:0] m_tdata,
    input logic         m_tlast,
    input logic [  1:0] core_busy,
    input logic [  1:0] core_ld_start,
    input logic [  1:0] core_res_valid,
    input logic [  1:0] core_res_done
);

  bit           enabled = 0;
  bit           dump_data = 0;
  longint       clock = 0;
  bit           in_header = 1;
  bit           out_first = 1;
  bit           out_started = 0;
  logic   [1:0] busy_q = '0;
  logic   [1:0] valid_q = '0;

  initial begin
    enabled   = $test$plusargs("perf");
    dump_data = $test$plusargs("perf_data");
  end

  always @(posedge clk) clock <= clock + 1;

  // Print one line per event: headers, input and output packet edges, and each core's handshakes.
  always @(posedge clk) begin
    if (enabled && rst_n === 1'b1) begin
      if (s_tvalid === 1'b1 && s_tready === 1'b1) begin
        if (in_header) $display("perf: header %0d", clock);
        if (s_tlast === 1'b1) $display("perf: in_last %0d", clock);
        in_header = s_tlast === 1'b1;
      end

      // output packet start, the first clock its status beat is offered
      if (m_tvalid === 1'b1 && out_first && !out_started) begin
        $display("perf: out_start %0d status %032h", clock, m_tdata);
        out_started = 1;
      end
      if (m_tvalid === 1'b1 && m_tready === 1'b1) begin
        if (dump_data && !out_first) $display("perf: out_data %032h", m_tdata);
        out_first   = m_tlast === 1'b1;
        out_started = 0;
      end

      for (int c = 0; c < 2; c++) begin
        if (core_busy[c] !== busy_q[c])
          $display("perf: core %0d busy %b %0d", c, core_busy[c], clock);
        if (core_ld_start[c] === 1'b1) $display("perf: core %0d ld_start %0d", c, clock);
        if (core_res_valid[c] === 1'b1 && valid_q[c] !== 1'b1) begin
          $display("perf: core %0d res_valid %0d", c, clock);
        end
        if (core_res_done[c] === 1'b1) $display("perf: core %0d res_done %0d", c, clock);
      end
    end
    busy_q  <= core_busy;
    valid_q <= core_res_valid;
  end

endmodule
