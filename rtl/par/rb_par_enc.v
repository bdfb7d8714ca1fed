// Re-encoder and channel bit error count
module rb_par_enc (
    input  wire        clk,
    input  wire        rst_n,
    // decoded beat: eight bits, first in bit 7, with the received code bits
    input  wire        beat_valid_i,
    input  wire        beat_first_i,
    input  wire        beat_last_i,
    input  wire [ 7:0] beat_bits_i,
    input  wire [15:0] beat_hard_i,
    input  wire [15:0] beat_kept_i,
    input  wire [ 5:0] beat_prev_i,
    // message total, valid for one clock
    output wire        errors_valid_o,
    output wire [15:0] errors_o
);

  localparam STEPS = 8;
  localparam MEMORY = 6;
  localparam CODE_W = 2 * STEPS;
  localparam HIST_W = MEMORY + STEPS;
  localparam COUNT_W = 16;
  localparam POP_W = 5;
  localparam [MEMORY:0] GEN0 = 7'o171;
  localparam [MEMORY:0] GEN1 = 7'o133;

  function [POP_W-1:0] popcount;
    input [CODE_W-1:0] value;
    integer i;
    begin
      popcount = {POP_W{1'b0}};
      for (i = 0; i < CODE_W; i = i + 1) begin
        popcount = popcount + {{(POP_W - 1) {1'b0}}, value[i]};
      end
    end
  endfunction

  // encoder memory across beats, newest bit in bit 0
  reg  [MEMORY-1:0] state_q;
  wire [MEMORY-1:0] state = beat_first_i ? beat_prev_i : state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {MEMORY{1'b0}};
    end else if (beat_valid_i) begin
      state_q <= beat_bits_i[MEMORY-1:0];
    end
  end

  // Oldest bit first, so step j sees its input at bit 7-j and its six
  // predecessors above it. The generators take the newest bit as their MSB, so
  // each window is reversed before the mask.
  wire [HIST_W-1:0] history = {state, beat_bits_i};
  reg  [CODE_W-1:0] code;
  reg  [  MEMORY:0] window;
  integer j, m;

  always @* begin
    for (j = 0; j < STEPS; j = j + 1) begin
      for (m = 0; m <= MEMORY; m = m + 1) begin
        window[MEMORY-m] = history[STEPS-1-j+m];
      end
      code[2*j]   = ^(window & GEN0);
      code[2*j+1] = ^(window & GEN1);
    end
  end

  // compare with the hard decisions at the received positions
  reg              diff_valid_q;
  reg              diff_first_q;
  reg              diff_last_q;
  reg [CODE_W-1:0] diff_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      diff_first_q <= 1'b0;
      diff_last_q  <= 1'b0;
    end else begin
      diff_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        diff_first_q <= beat_first_i;
        diff_last_q  <= beat_last_i;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid_i) begin
      diff_q <= (code ^ beat_hard_i) & beat_kept_i;
    end
  end

  // sum over the message
  reg                total_valid_q;
  reg  [COUNT_W-1:0] total_q;
  wire [COUNT_W-1:0] total_base = diff_first_q ? {COUNT_W{1'b0}} : total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid_q <= 1'b0;
      total_q       <= {COUNT_W{1'b0}};
    end else begin
      total_valid_q <= diff_valid_q && diff_last_q;
      if (diff_valid_q) begin
        total_q <= total_base + {{(COUNT_W - POP_W) {1'b0}}, popcount(diff_q)};
      end
    end
  end

  assign errors_valid_o = total_valid_q;
  assign errors_o       = total_q;

endmodule
