// Decoder survivor memory and traceback
module rb_dec_trace (
    input  wire         clk,
    input  wire         rst_n,
    // survivor writes from the ACS
    input  wire         sv_we_even_i,
    input  wire         sv_we_odd_i,
    input  wire [  8:0] sv_addr_i,
    input  wire [ 63:0] sv_data_i,
    // traceback of one chunk
    input  wire         tb_start_i,
    input  wire         tb_final_i,
    input  wire         tb_bank_i,
    input  wire [  5:0] tb_best_i,
    output wire         tb_busy_o,
    output wire         tb_release_o,
    output wire         tb_release_bank_o,
    // decoded bits, first bit in bit 255
    output wire         tb_full_o,
    output wire [255:0] tb_bits_o,
    input  wire         tb_take_i
);

  `include "rb_defs.vh"

  localparam [8:0] BANK_ROWS = (RB_CHUNK + RB_OVERLAP) / 2;
  localparam integer ROWS_FULL = (RB_CHUNK + RB_OVERLAP) / 2;
  localparam integer ROWS_FINAL = (RB_CHUNK + RB_TAIL) / 2;
  localparam [7:0] LAST_ROW_FULL = ROWS_FULL[7:0] - 8'd1;
  localparam [7:0] LAST_ROW_FINAL = ROWS_FINAL[7:0] - 8'd1;

  reg          read_q;
  reg  [  7:0] row_q;
  reg          bank_q;
  reg          data_q;
  reg          last_q;
  reg          done_q;
  reg  [  5:0] state_q;
  reg          full_q;
  reg  [255:0] bits_q;
  wire [ 63:0] even_row;
  wire [ 63:0] odd_row;
  wire [  8:0] raddr;
  wire [  5:0] state_mid;
  wire [  5:0] state_next;

  // survivor banks, even and odd steps
  assign raddr = (bank_q ? BANK_ROWS : 9'd0) + {1'b0, row_q};

  rb_ram_1r1w #(
      .DEPTH(2 * BANK_ROWS),
      .WIDTH(RB_STATES)
  ) u_even (
      .clk        (clk),
      .ram_re_i   (read_q),
      .ram_raddr_i(raddr),
      .ram_rdata_o(even_row),
      .ram_we_i   (sv_we_even_i),
      .ram_waddr_i(sv_addr_i),
      .ram_wdata_i(sv_data_i)
  );

  rb_ram_1r1w #(
      .DEPTH(2 * BANK_ROWS),
      .WIDTH(RB_STATES)
  ) u_odd (
      .clk        (clk),
      .ram_re_i   (read_q),
      .ram_raddr_i(raddr),
      .ram_rdata_o(odd_row),
      .ram_we_i   (sv_we_odd_i),
      .ram_waddr_i(sv_addr_i),
      .ram_wdata_i(sv_data_i)
  );

  // read rows from the last step pair down to the first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      row_q  <= 8'd0;
      bank_q <= 1'b0;
      data_q <= 1'b0;
      last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (tb_start_i) begin
        read_q <= 1'b1;
        row_q  <= tb_final_i ? LAST_ROW_FINAL : LAST_ROW_FULL;
        bank_q <= tb_bank_i;
      end else if (read_q) begin
        row_q <= row_q - 8'd1;
        if (row_q == 8'd0) begin
          read_q <= 1'b0;
        end
      end
      data_q <= read_q;
      last_q <= read_q && (row_q == 8'd0);
      done_q <= last_q;
    end
  end

  // follow the survivors two steps a clock
  assign state_mid  = {state_q[4:0], odd_row[state_q]};
  assign state_next = {state_mid[4:0], even_row[state_mid]};
  always @(posedge clk) begin
    if (tb_start_i) begin
      state_q <= tb_best_i;
    end else if (data_q) begin
      state_q <= state_next;
      bits_q  <= {state_q[4], state_q[5], bits_q[255:2]};
    end
  end

  // hold the result until the output stage takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (last_q) begin
      full_q <= 1'b1;
    end else if (tb_take_i) begin
      full_q <= 1'b0;
    end
  end

  assign tb_busy_o = read_q || data_q;
  assign tb_release_o = done_q;
  assign tb_release_bank_o = bank_q;
  assign tb_full_o = full_q;
  assign tb_bits_o = bits_q;

endmodule
