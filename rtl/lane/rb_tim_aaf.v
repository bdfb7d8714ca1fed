// Timing anti-alias filter
module rb_tim_aaf (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] rg_ch_enable_i,
    input  wire [  31:0] rg_ch_start_i,
    input  wire [  63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire          ig_valid_i,
    input  wire [   4:0] ig_ch_i,
    input  wire [   1:0] ig_epoch_i,
    input  wire [  11:0] ig_i_i,
    input  wire [  11:0] ig_q_i,
    output wire          af_valid_o,
    output wire [   4:0] af_ch_o,
    output wire [   1:0] af_epoch_o,
    output wire [  11:0] af_i_o,
    output wire [  11:0] af_q_o
);

  `include "rb_defs.vh"
  `include "rb_tim_coef.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam PAIR_W = 2 * SMP_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam NCH = RB_LANE_CH;
  localparam STEP_W = 32;
  localparam BAND_W = RB_AAF_BAND_W;
  localparam HIST_N = RB_AAF_TAPS - 1;
  localparam HIST_W = HIST_N * PAIR_W;
  localparam WIN_W = HIST_W + PAIR_W;
  localparam UNIQ = RB_AAF_HALF + 1;
  localparam PRE_W = SMP_W + 1;
  localparam PROD_W = PRE_W + RB_AAF_COEF_W;
  localparam SUM_W = PROD_W + 3;
  localparam TAP_W = 3;
  localparam signed [SUM_W-1:0] ROUND = 1 << (RB_AAF_FRAC - 1);
  localparam signed [SUM_W-1:0] SMP_MAX = (1 << (SMP_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SMP_MIN = -SMP_MAX;

  function [SMP_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SMP_MAX) begin
        saturate = SMP_MAX[SMP_W-1:0];
      end else if (value < SMP_MIN) begin
        saturate = SMP_MIN[SMP_W-1:0];
      end else begin
        saturate = value[SMP_W-1:0];
      end
    end
  endfunction

  // pick the coefficient set from the channel's nominal step
  wire [7:0] in_step_top = rg_ch_step_i[ig_ch_i*STEP_W+STEP_W-8+:8];
  wire [BAND_W-1:0] in_band = (in_step_top < RB_AAF_EDGE1) ? 2'd0 :
      (in_step_top < RB_AAF_EDGE2) ? 2'd1 : (in_step_top < RB_AAF_EDGE3) ? 2'd2 : 2'd3;

  // read stage
  reg rd_valid_q;
  reg [CH_W-1:0] rd_ch_q;
  reg [EP_W-1:0] rd_epoch_q;
  reg [SMP_W-1:0] rd_i_q;
  reg [SMP_W-1:0] rd_q_q;
  reg [BAND_W-1:0] rd_band_q;
  reg [NCH-1:0] first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= ig_valid_i;
    end
  end

  always @(posedge clk) begin
    rd_ch_q    <= ig_ch_i;
    rd_epoch_q <= ig_epoch_i;
    rd_i_q     <= ig_i_i;
    rd_q_q     <= ig_q_i;
    rd_band_q  <= in_band;
  end

  // sample history context, newest sample in the low bits
  wire [HIST_W-1:0] hist_rdata;
  wire              hist_we;
  wire [HIST_W-1:0] hist_wdata;

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(HIST_W)
  ) u_hist_ram (
      .clk        (clk),
      .ram_re_i   (ig_valid_i),
      .ram_raddr_i(ig_ch_i),
      .ram_rdata_o(hist_rdata),
      .ram_we_i   (hist_we),
      .ram_waddr_i(rd_ch_q),
      .ram_wdata_i(hist_wdata)
  );

  wire rd_ok = rd_valid_q && rg_ch_enable_i[rd_ch_q] &&
      (rg_ch_epoch_i[rd_ch_q*EP_W+:EP_W] == rd_epoch_q);
  wire [HIST_W-1:0] rd_hist = first_q[rd_ch_q] ? {HIST_W{1'b0}} : hist_rdata;
  wire [WIN_W-1:0] rd_win = {rd_hist, rd_q_q, rd_i_q};
  wire [NCH-1:0] rd_clear = rd_ok ? ({{(NCH - 1) {1'b0}}, 1'b1} << rd_ch_q) : {NCH{1'b0}};

  assign hist_we    = rd_ok;
  assign hist_wdata = rd_win[HIST_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {NCH{1'b1}};
    end else begin
      first_q <= (first_q & ~rd_clear) | rg_ch_start_i;
    end
  end

  // fold the symmetric taps
  reg                   pre_valid_q;
  reg  [      CH_W-1:0] pre_ch_q;
  reg  [      EP_W-1:0] pre_epoch_q;
  reg  [    BAND_W-1:0] pre_band_q;
  wire [UNIQ*PRE_W-1:0] pre_i;
  wire [UNIQ*PRE_W-1:0] pre_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= rd_ok;
    end
  end

  rb_tim_fold #(
      .TAPS (RB_AAF_TAPS),
      .SMP_W(SMP_W)
  ) u_fold (
      .clk       (clk),
      .fd_win_i  (rd_win),
      .fd_pre_i_o(pre_i),
      .fd_pre_q_o(pre_q)
  );

  always @(posedge clk) begin
    pre_ch_q    <= rd_ch_q;
    pre_epoch_q <= rd_epoch_q;
    pre_band_q  <= rd_band_q;
  end

  // multiply by the band's coefficients
  reg                   mul_valid_q;
  reg [       CH_W-1:0] mul_ch_q;
  reg [       EP_W-1:0] mul_epoch_q;
  reg [UNIQ*PROD_W-1:0] mul_i_q;
  reg [UNIQ*PROD_W-1:0] mul_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= pre_valid_q;
    end
  end

  genvar k;
  generate
    for (k = 0; k < UNIQ; k = k + 1) begin : g_mul
      wire [TAP_W-1:0] tap = k;
      wire signed [RB_AAF_COEF_W-1:0] coef = rb_aaf_coef({pre_band_q, tap});
      always @(posedge clk) begin
        mul_i_q[k*PROD_W+:PROD_W] <= $signed(pre_i[k*PRE_W+:PRE_W]) * coef;
        mul_q_q[k*PROD_W+:PROD_W] <= $signed(pre_q[k*PRE_W+:PRE_W]) * coef;
      end
    end
  endgenerate

  always @(posedge clk) begin
    mul_ch_q    <= pre_ch_q;
    mul_epoch_q <= pre_epoch_q;
  end

  // add the eight products in two halves
  reg             sum_valid_q;
  reg [ CH_W-1:0] sum_ch_q;
  reg [ EP_W-1:0] sum_epoch_q;
  reg [SUM_W-1:0] sum_i_lo_q;
  reg [SUM_W-1:0] sum_i_hi_q;
  reg [SUM_W-1:0] sum_q_lo_q;
  reg [SUM_W-1:0] sum_q_hi_q;

  function signed [SUM_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function signed [SUM_W-1:0] add4;
    input [4*PROD_W-1:0] terms;
    begin
      add4 = widen(terms[0*PROD_W+:PROD_W]) + widen(terms[1*PROD_W+:PROD_W]) +
          widen(terms[2*PROD_W+:PROD_W]) + widen(terms[3*PROD_W+:PROD_W]);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= mul_valid_q;
    end
  end

  always @(posedge clk) begin
    sum_ch_q    <= mul_ch_q;
    sum_epoch_q <= mul_epoch_q;
    sum_i_lo_q  <= add4(mul_i_q[0+:4*PROD_W]);
    sum_i_hi_q  <= add4(mul_i_q[4*PROD_W+:4*PROD_W]);
    sum_q_lo_q  <= add4(mul_q_q[0+:4*PROD_W]);
    sum_q_hi_q  <= add4(mul_q_q[4*PROD_W+:4*PROD_W]);
  end

  // round to the sample width
  wire signed [SUM_W-1:0] sum_i = $signed(sum_i_lo_q) + $signed(sum_i_hi_q) + ROUND;
  wire signed [SUM_W-1:0] sum_q = $signed(sum_q_lo_q) + $signed(sum_q_hi_q) + ROUND;

  reg                     out_valid_q;
  reg         [ CH_W-1:0] out_ch_q;
  reg         [ EP_W-1:0] out_epoch_q;
  reg         [SMP_W-1:0] out_i_q;
  reg         [SMP_W-1:0] out_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sum_valid_q;
    end
  end

  always @(posedge clk) begin
    out_ch_q    <= sum_ch_q;
    out_epoch_q <= sum_epoch_q;
    out_i_q     <= saturate(sum_i >>> RB_AAF_FRAC);
    out_q_q     <= saturate(sum_q >>> RB_AAF_FRAC);
  end

  assign af_valid_o = out_valid_q;
  assign af_ch_o    = out_ch_q;
  assign af_epoch_o = out_epoch_q;
  assign af_i_o     = out_i_q;
  assign af_q_o     = out_q_q;

endmodule
