// Detector segment correlation
module rb_det_corr (
    input  wire         clk,
    input  wire [ 63:0] rg_uw_i,
    input  wire [639:0] win_i,
    output wire [ 79:0] seg_o,
    output wire [ 13:0] least_o,
    output wire [ 20:0] d_re_o,
    output wire [ 20:0] d_im_o
);

  `include "rb_defs.vh"

  // window samples and segment sums
  localparam Q_W = 5;
  localparam SMP_W = 2 * Q_W;
  localparam SEGS = 4;
  localparam SEG_LEN = RB_UW_LEN / SEGS;
  localparam SEG_W = 10;
  localparam PAIR_W = 2 * SEG_W;
  localparam PROD_W = 2 * SEG_W;
  localparam D_W = 21;
  localparam POWER_W = 14;
  localparam SAMPLE_POWER_W = 10;

  // one rail of one segment against the unique word
  function signed [SEG_W-1:0] segment;
    input [RB_UW_LEN*SMP_W-1:0] win;
    input [RB_UW_LEN-1:0] uw;
    input integer seg;
    input integer rail;
    integer n;
    reg signed [SEG_W-1:0] acc;
    reg signed [Q_W-1:0] sample;
    begin
      acc = {SEG_W{1'b0}};
      for (n = 0; n < SEG_LEN; n = n + 1) begin
        sample = win[(seg*SEG_LEN+n)*SMP_W+rail*Q_W+:Q_W];
        if (uw[seg*SEG_LEN+n]) begin
          acc = acc - {{(SEG_W - Q_W) {sample[Q_W-1]}}, sample};
        end else begin
          acc = acc + {{(SEG_W - Q_W) {sample[Q_W-1]}}, sample};
        end
      end
      segment = acc;
    end
  endfunction

  // power of one segment
  function [POWER_W-1:0] seg_power;
    input [RB_UW_LEN*SMP_W-1:0] win;
    input integer seg;
    integer n;
    reg [POWER_W-1:0] acc;
    reg [SAMPLE_POWER_W-1:0] power;
    reg signed [Q_W-1:0] re;
    reg signed [Q_W-1:0] im;
    begin
      acc = {POWER_W{1'b0}};
      for (n = 0; n < SEG_LEN; n = n + 1) begin
        re    = win[(seg*SEG_LEN+n)*SMP_W+Q_W+:Q_W];
        im    = win[(seg*SEG_LEN+n)*SMP_W+:Q_W];
        power = re * re + im * im;
        acc   = acc + {{(POWER_W - SAMPLE_POWER_W) {1'b0}}, power};
      end
      seg_power = acc;
    end
  endfunction

  reg     [SEGS*PAIR_W-1:0] seg_s3;
  reg     [    POWER_W-1:0] power_s3    [0:SEGS-1];
  wire    [    POWER_W-1:0] least_01_s3;
  wire    [    POWER_W-1:0] least_23_s3;
  reg     [     PROD_W-1:0] rr_s4       [0:SEGS-2];
  reg     [     PROD_W-1:0] ii_s4       [0:SEGS-2];
  reg     [     PROD_W-1:0] ir_s4       [0:SEGS-2];
  reg     [     PROD_W-1:0] ri_s4       [0:SEGS-2];
  reg     [        D_W-1:0] d_re_s5;
  reg     [        D_W-1:0] d_im_s5;

  // sum each segment, real part in the upper half of a pair
  integer                   s;
  always @(posedge clk) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      seg_s3[s*PAIR_W+SEG_W+:SEG_W] <= segment(win_i, rg_uw_i, s, 1);
      seg_s3[s*PAIR_W+:SEG_W] <= segment(win_i, rg_uw_i, s, 0);
      power_s3[s] <= seg_power(win_i, s);
    end
  end

  // weakest segment, for the power floor
  assign least_01_s3 = (power_s3[1] < power_s3[0]) ? power_s3[1] : power_s3[0];
  assign least_23_s3 = (power_s3[3] < power_s3[2]) ? power_s3[3] : power_s3[2];
  assign least_o = (least_23_s3 < least_01_s3) ? least_23_s3 : least_01_s3;

  // multiply each segment by the conjugate of the one before
  genvar j;
  generate
    for (j = 0; j < SEGS - 1; j = j + 1) begin : g_lag
      wire signed [SEG_W-1:0] a_re = seg_s3[(j+1)*PAIR_W+SEG_W+:SEG_W];
      wire signed [SEG_W-1:0] a_im = seg_s3[(j+1)*PAIR_W+:SEG_W];
      wire signed [SEG_W-1:0] b_re = seg_s3[j*PAIR_W+SEG_W+:SEG_W];
      wire signed [SEG_W-1:0] b_im = seg_s3[j*PAIR_W+:SEG_W];

      always @(posedge clk) begin
        rr_s4[j] <= a_re * b_re;
        ii_s4[j] <= a_im * b_im;
        ir_s4[j] <= a_im * b_re;
        ri_s4[j] <= a_re * b_im;
      end
    end
  endgenerate

  // add the three lag products
  always @(posedge clk) begin
    d_re_s5 <= {{(D_W - PROD_W) {rr_s4[0][PROD_W-1]}}, rr_s4[0]}
        + {{(D_W - PROD_W) {ii_s4[0][PROD_W-1]}}, ii_s4[0]}
        + {{(D_W - PROD_W) {rr_s4[1][PROD_W-1]}}, rr_s4[1]}
        + {{(D_W - PROD_W) {ii_s4[1][PROD_W-1]}}, ii_s4[1]}
        + {{(D_W - PROD_W) {rr_s4[2][PROD_W-1]}}, rr_s4[2]}
        + {{(D_W - PROD_W) {ii_s4[2][PROD_W-1]}}, ii_s4[2]};
    d_im_s5 <= {{(D_W - PROD_W) {ir_s4[0][PROD_W-1]}}, ir_s4[0]}
        - {{(D_W - PROD_W) {ri_s4[0][PROD_W-1]}}, ri_s4[0]}
        + {{(D_W - PROD_W) {ir_s4[1][PROD_W-1]}}, ir_s4[1]}
        - {{(D_W - PROD_W) {ri_s4[1][PROD_W-1]}}, ri_s4[1]}
        + {{(D_W - PROD_W) {ir_s4[2][PROD_W-1]}}, ir_s4[2]}
        - {{(D_W - PROD_W) {ri_s4[2][PROD_W-1]}}, ri_s4[2]};
  end

  assign seg_o  = seg_s3;
  assign d_re_o = d_re_s5;
  assign d_im_o = d_im_s5;

endmodule
