// Cubic Farrow interpolator
module rb_tim_farrow (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        nc_valid_i,
    input  wire [ 4:0] nc_ch_i,
    input  wire [ 1:0] nc_epoch_i,
    input  wire        nc_phase_i,
    input  wire [15:0] nc_sym_i,
    input  wire        nc_tseq_i,
    input  wire [15:0] nc_mu_i,
    input  wire [47:0] nc_win_i_i,
    input  wire [47:0] nc_win_q_i,
    output wire        fr_valid_o,
    output wire [ 4:0] fr_ch_o,
    output wire [ 1:0] fr_epoch_o,
    output wire        fr_phase_o,
    output wire [15:0] fr_sym_o,
    output wire        fr_tseq_o,
    output wire [11:0] fr_i_o,
    output wire [11:0] fr_q_o
);

  `include "rb_defs.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam SYM_W = RB_SYM_W;
  localparam RAILS = 2;
  localparam WIN_N = 4;
  localparam MU_W = 16;
  localparam MU_FRAC = MU_W - 1;
  localparam STAGES = 6;

  // coefficients are kept in quarter samples, and 2731 / 4096 stands for 2/3
  localparam D_W = 16;
  localparam H_W = 18;
  localparam TWO_THIRDS_W = 13;
  localparam [TWO_THIRDS_W-1:0] TWO_THIRDS = 2731;
  localparam TWO_THIRDS_FRAC = 12;
  localparam C_PROD_W = D_W + TWO_THIRDS_W + 1;
  localparam H_PROD_W = H_W + MU_W + 1;
  localparam QUARTER = 2;
  localparam signed [H_W-1:0] HALF_SAMPLE = 2;
  localparam signed [H_W-1:0] SMP_MAX = (1 << (SMP_W - 1)) - 1;
  localparam signed [H_W-1:0] SMP_MIN = -SMP_MAX;
  localparam LABEL_W = CH_W + EP_W + 1 + SYM_W + 1;

  function [SMP_W-1:0] saturate;
    input signed [H_W-1:0] value;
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

  // item labels ride along the fixed latency
  reg [STAGES-1:0] valid_q;
  reg [LABEL_W-1:0] label_q[0:STAGES-1];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], nc_valid_i};
    end
  end

  always @(posedge clk) begin
    label_q[0] <= {nc_ch_i, nc_epoch_i, nc_phase_i, nc_sym_i, nc_tseq_i};
    for (s = 1; s < STAGES; s = s + 1) begin
      label_q[s] <= label_q[s-1];
    end
  end

  reg [MU_W-1:0] mu_q[0:3];

  always @(posedge clk) begin
    mu_q[0] <= nc_mu_i;
    mu_q[1] <= mu_q[0];
    mu_q[2] <= mu_q[1];
    mu_q[3] <= mu_q[2];
  end

  wire signed [MU_W:0] mu_coef = {1'b0, mu_q[1]};
  wire signed [MU_W:0] mu_h1 = {1'b0, mu_q[2]};
  wire signed [MU_W:0] mu_h2 = {1'b0, mu_q[3]};

  wire [RAILS*SMP_W-1:0] rail_out;

  genvar r;
  generate
    for (r = 0; r < RAILS; r = r + 1) begin : g_rail
      wire [WIN_N*SMP_W-1:0] win = (r == 0) ? nc_win_i_i : nc_win_q_i;
      wire signed [D_W-1:0] xm1 = {{(D_W - SMP_W) {win[0*SMP_W+SMP_W-1]}}, win[0*SMP_W+:SMP_W]};
      wire signed [D_W-1:0] x0 = {{(D_W - SMP_W) {win[1*SMP_W+SMP_W-1]}}, win[1*SMP_W+:SMP_W]};
      wire signed [D_W-1:0] x1 = {{(D_W - SMP_W) {win[2*SMP_W+SMP_W-1]}}, win[2*SMP_W+:SMP_W]};
      wire signed [D_W-1:0] x2 = {{(D_W - SMP_W) {win[3*SMP_W+SMP_W-1]}}, win[3*SMP_W+:SMP_W]};

      // pipeline registers, quarter samples from the coefficient stage on
      reg signed [D_W-1:0] d3_q;
      reg signed [D_W-1:0] d1_q;
      reg signed [D_W-1:0] sum_q2_q;
      reg signed [D_W-1:0] sum_q0_q;
      reg signed [H_W-1:0] coef_q3_q;
      reg signed [H_W-1:0] coef_q2_q;
      reg signed [H_W-1:0] coef_q1_q;
      reg signed [H_W-1:0] coef_q0_q;
      reg signed [H_W-1:0] h1_q;
      reg signed [H_W-1:0] h1_q2_q;
      reg signed [H_W-1:0] h1_q1_q;
      reg signed [H_W-1:0] h1_q0_q;
      reg signed [H_W-1:0] h2_q;
      reg signed [H_W-1:0] h2_q1_q;
      reg signed [H_W-1:0] h2_q0_q;
      reg signed [H_W-1:0] h3_q;
      reg signed [H_W-1:0] h3_q0_q;
      reg [SMP_W-1:0] out_q;

      wire signed [H_W-1:0] h2_sum = h1_q + h1_q2_q;
      wire signed [H_W-1:0] h3_sum = h2_q + h2_q1_q;
      wire signed [H_W-1:0] total = h3_q + h3_q0_q + HALF_SAMPLE;

      /* verilator lint_off UNUSEDSIGNAL */
      // products keep only the bits above their fraction
      wire signed [C_PROD_W-1:0] c3_prod = d3_q * $signed({1'b0, TWO_THIRDS});
      wire signed [C_PROD_W-1:0] c1_prod = d1_q * $signed({1'b0, TWO_THIRDS});
      wire signed [H_PROD_W-1:0] h1_prod = coef_q3_q * mu_coef;
      wire signed [H_PROD_W-1:0] h2_prod = h2_sum * mu_h1;
      wire signed [H_PROD_W-1:0] h3_prod = h3_sum * mu_h2;
      /* verilator lint_on UNUSEDSIGNAL */

      // cubic and linear terms times 6, quadratic and constant times 4
      always @(posedge clk) begin
        d3_q     <= x2 - xm1 + 3 * (x0 - x1);
        d1_q     <= 6 * x1 - 2 * xm1 - 3 * x0 - x2;
        sum_q2_q <= 2 * (xm1 + x1) - 4 * x0;
        sum_q0_q <= 4 * x0;
      end

      // scale the cubic and linear terms by 2/3
      always @(posedge clk) begin
        coef_q3_q <= c3_prod[TWO_THIRDS_FRAC+:H_W];
        coef_q1_q <= c1_prod[TWO_THIRDS_FRAC+:H_W];
        coef_q2_q <= {{(H_W - D_W) {sum_q2_q[D_W-1]}}, sum_q2_q};
        coef_q0_q <= {{(H_W - D_W) {sum_q0_q[D_W-1]}}, sum_q0_q};
      end

      // Horner steps
      always @(posedge clk) begin
        h1_q    <= h1_prod[MU_FRAC+:H_W];
        h1_q2_q <= coef_q2_q;
        h1_q1_q <= coef_q1_q;
        h1_q0_q <= coef_q0_q;
        h2_q    <= h2_prod[MU_FRAC+:H_W];
        h2_q1_q <= h1_q1_q;
        h2_q0_q <= h1_q0_q;
        h3_q    <= h3_prod[MU_FRAC+:H_W];
        h3_q0_q <= h2_q0_q;
      end

      // back from quarter samples, rounded
      always @(posedge clk) begin
        out_q <= saturate(total >>> QUARTER);
      end

      assign rail_out[r*SMP_W+:SMP_W] = out_q;
    end
  endgenerate

  wire [CH_W-1:0] out_ch;
  wire [EP_W-1:0] out_epoch;
  wire out_phase;
  wire [SYM_W-1:0] out_sym;
  wire out_tseq;

  assign {out_ch, out_epoch, out_phase, out_sym, out_tseq} = label_q[STAGES-1];

  assign fr_valid_o                                        = valid_q[STAGES-1];
  assign fr_ch_o                                           = out_ch;
  assign fr_epoch_o                                        = out_epoch;
  assign fr_phase_o                                        = out_phase;
  assign fr_sym_o                                          = out_sym;
  assign fr_tseq_o                                         = out_tseq;
  assign fr_i_o                                            = rail_out[0+:SMP_W];
  assign fr_q_o                                            = rail_out[SMP_W+:SMP_W];

endmodule
