// Payload symbol count
module rb_hdr_len (
    input  wire        clk,
    input  wire [ 1:0] ln_rate_i,
    input  wire [ 2:0] ln_count_i,
    input  wire [19:0] ln_punct23_i,
    input  wire [19:0] ln_punct34_i,
    output wire [12:0] ln_len_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  localparam STEP_W = 12;
  localparam PERIOD_W = RB_PUNCT_PERIOD_W;
  localparam MASK_W = RB_PUNCT_MASK_W;
  localparam RECIP_SHIFT = 14;
  localparam RECIP_W = RECIP_SHIFT + 1;
  localparam KEPT_W = 5;
  localparam MESSAGES_W = RB_MSG_IDX_W + 1;
  localparam [STEP_W-1:0] TAIL_STEPS = RB_TAIL;

  // A period outside 1 to 8 is taken as the nearest legal one.
  function automatic [PERIOD_W-1:0] legal_period;
    input [PERIOD_W-1:0] period;
    begin
      legal_period = (period == 0) ? 4'd1 : (period > 8) ? 4'd8 : period;
    end
  endfunction

  // ceil(2^14 / P), exact for floor(T / P) with T below 4096
  function automatic [RECIP_W-1:0] reciprocal;
    input [PERIOD_W-1:0] period;
    begin
      case (period)
        4'd1: reciprocal = 15'd16384;
        4'd2: reciprocal = 15'd8192;
        4'd3: reciprocal = 15'd5462;
        4'd4: reciprocal = 15'd4096;
        4'd5: reciprocal = 15'd3277;
        4'd6: reciprocal = 15'd2731;
        4'd7: reciprocal = 15'd2341;
        default: reciprocal = 15'd2048;
      endcase
    end
  endfunction

  // bits of the mask within the first steps of the period
  function automatic [KEPT_W-1:0] kept_bits;
    input [MASK_W-1:0] mask;
    input [PERIOD_W-1:0] steps;
    integer b;
    begin
      kept_bits = {KEPT_W{1'b0}};
      for (b = 0; b < MASK_W; b = b + 1) begin
        if (mask[b] && (b < 2 * steps)) begin
          kept_bits = kept_bits + 1'b1;
        end
      end
    end
  endfunction

  // select the pattern; rate 1/2 keeps both bits of every step
  wire [19:0] punct_s0 = (ln_rate_i == RB_RATE_23) ? ln_punct23_i : ln_punct34_i;
  wire half_s0 = ln_rate_i == RB_RATE_12;
  wire [PERIOD_W-1:0] period_s0 = half_s0 ? 4'd1 : legal_period(
      punct_s0[RB_PUNCT_PERIOD_LSB+:PERIOD_W]
  );
  wire [MASK_W-1:0] mask_s0 = half_s0 ? {MASK_W{1'b1}} : punct_s0[MASK_W-1:0];
  wire [MESSAGES_W-1:0] messages_s0 = {1'b0, ln_count_i} + 1'b1;
  wire [STEP_W-1:0] steps_s0 = {messages_s0, 8'd0} + TAIL_STEPS;

  reg [STEP_W-1:0] steps_s1;
  reg [PERIOD_W-1:0] period_s1;
  reg [MASK_W-1:0] mask_s1;
  reg [STEP_W+RECIP_W-1:0] quotient_s1;
  reg [KEPT_W-1:0] per_period_s1;

  // whole periods by the reciprocal
  always @(posedge clk) begin
    steps_s1      <= steps_s0;
    period_s1     <= period_s0;
    mask_s1       <= mask_s0;
    quotient_s1   <= steps_s0 * reciprocal(period_s0);
    per_period_s1 <= kept_bits(mask_s0, period_s0);
  end

  wire [STEP_W-1:0] periods_s1 = quotient_s1[RECIP_SHIFT+:STEP_W];
  reg [STEP_W-1:0] steps_s2;
  reg [STEP_W-1:0] covered_s2;
  reg [MASK_W-1:0] mask_s2;
  reg [STEP_W+KEPT_W-1:0] whole_s2;

  always @(posedge clk) begin
    steps_s2   <= steps_s1;
    covered_s2 <= periods_s1 * period_s1;
    mask_s2    <= mask_s1;
    whole_s2   <= periods_s1 * per_period_s1;
  end

  // add the kept bits of the partial period
  wire [  STEP_W-1:0] rest_s2 = steps_s2 - covered_s2;
  reg  [RB_POS_W-1:0] len_s3;

  always @(posedge clk) begin
    len_s3 <= whole_s2[RB_POS_W-1:0] +
        {{(RB_POS_W - KEPT_W) {1'b0}}, kept_bits(mask_s2, rest_s2[PERIOD_W-1:0])};
  end

  wire unused_bits = &{1'b0, quotient_s1[RECIP_SHIFT-1:0], quotient_s1[STEP_W+RECIP_W-1],
                       whole_s2[STEP_W+KEPT_W-1:RB_POS_W], rest_s2[STEP_W-1:PERIOD_W]};

  assign ln_len_o = len_s3;

endmodule
