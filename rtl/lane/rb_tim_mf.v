// Timing matched filter
module rb_tim_mf (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire        fr_valid_i,
    input  wire [ 4:0] fr_ch_i,
    input  wire [ 1:0] fr_epoch_i,
    input  wire        fr_phase_i,
    input  wire [15:0] fr_sym_i,
    input  wire        fr_tseq_i,
    input  wire [11:0] fr_i_i,
    input  wire [11:0] fr_q_i,
    output wire        tm_valid_o,
    output wire [ 4:0] tm_ch_o,
    output wire [ 1:0] tm_epoch_o,
    output wire        tm_phase_o,
    output wire [15:0] tm_sym_o,
    output wire        tm_tseq_o,
    output wire [11:0] tm_i_o,
    output wire [11:0] tm_q_o
);

  `include "rb_defs.vh"
  `include "rb_tim_coef.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam PAIR_W = 2 * SMP_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam NCH = RB_LANE_CH;
  localparam SYM_W = RB_SYM_W;
  localparam HIST_N = RB_MF_TAPS - 1;
  localparam HIST_W = HIST_N * PAIR_W;
  localparam WIN_W = HIST_W + PAIR_W;
  localparam UNIQ = RB_MF_HALF + 1;
  localparam PRE_W = SMP_W + 1;
  localparam PROD_W = PRE_W + RB_MF_COEF_W;
  localparam SUM_W = PROD_W + 5;
  localparam TAP_W = 5;
  localparam TSEQ_N = RB_MF_HALF;
  localparam [SYM_W-1:0] SYM_DELAY = RB_MF_HALF / 2;
  localparam signed [SUM_W-1:0] ROUND = 1 << (RB_MF_FRAC - 1);
  localparam signed [SUM_W-1:0] SMP_MAX = (1 << (SMP_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SMP_MIN = -SMP_MAX;
  localparam LABEL_W = CH_W + EP_W + 1 + SYM_W + 1;

  // adder tree shape: 17 products, then 9, 5, 3 and 2 partial sums
  localparam L1_N = (UNIQ + 1) / 2;
  localparam L2_N = (L1_N + 1) / 2;
  localparam L3_N = (L2_N + 1) / 2;
  localparam L4_N = (L3_N + 1) / 2;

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

  // read stage
  reg              rd_valid_q;
  reg [  CH_W-1:0] rd_ch_q;
  reg [  EP_W-1:0] rd_epoch_q;
  reg              rd_phase_q;
  reg [ SYM_W-1:0] rd_sym_q;
  reg              rd_tseq_q;
  reg [PAIR_W-1:0] rd_smp_q;
  reg [   NCH-1:0] first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= fr_valid_i;
    end
  end

  always @(posedge clk) begin
    rd_ch_q    <= fr_ch_i;
    rd_epoch_q <= fr_epoch_i;
    rd_phase_q <= fr_phase_i;
    rd_sym_q   <= fr_sym_i;
    rd_tseq_q  <= fr_tseq_i;
    rd_smp_q   <= {fr_q_i, fr_i_i};
  end

  // interpolant history and the seed toggles of the last 16, newest in the low bits
  wire [HIST_W-1:0] hist_rdata;
  wire [TSEQ_N-1:0] tseq_rdata;
  wire              rd_ok;
  wire [ WIN_W-1:0] rd_win;
  wire [TSEQ_N-1:0] rd_tseqs;

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(HIST_W)
  ) u_hist_ram (
      .clk        (clk),
      .ram_re_i   (fr_valid_i),
      .ram_raddr_i(fr_ch_i),
      .ram_rdata_o(hist_rdata),
      .ram_we_i   (rd_ok),
      .ram_waddr_i(rd_ch_q),
      .ram_wdata_i(rd_win[HIST_W-1:0])
  );

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(TSEQ_N)
  ) u_tseq_ram (
      .clk        (clk),
      .ram_re_i   (fr_valid_i),
      .ram_raddr_i(fr_ch_i),
      .ram_rdata_o(tseq_rdata),
      .ram_we_i   (rd_ok),
      .ram_waddr_i(rd_ch_q),
      .ram_wdata_i({rd_tseqs[TSEQ_N-2:0], rd_tseq_q})
  );

  assign rd_ok = rd_valid_q && rg_ch_enable_i[rd_ch_q] &&
      (rg_ch_epoch_i[rd_ch_q*EP_W+:EP_W] == rd_epoch_q);
  wire rd_first = first_q[rd_ch_q];
  assign rd_win   = {(rd_first ? {HIST_W{1'b0}} : hist_rdata), rd_smp_q};
  assign rd_tseqs = rd_first ? {TSEQ_N{1'b0}} : tseq_rdata;
  wire [NCH-1:0] rd_clear = rd_ok ? ({{(NCH - 1) {1'b0}}, 1'b1} << rd_ch_q) : {NCH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {NCH{1'b1}};
    end else begin
      first_q <= (first_q & ~rd_clear) | rg_ch_start_i;
    end
  end

  // name the output after the centre interpolant, 16 back
  localparam LAT = 5;

  reg [LAT-1:0] valid_q;
  reg [LABEL_W-1:0] label_q[0:LAT-2];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LAT{1'b0}};
    end else begin
      valid_q <= {valid_q[LAT-2:0], rd_ok};
    end
  end

  always @(posedge clk) begin
    label_q[0] <= {rd_ch_q, rd_epoch_q, rd_phase_q, rd_sym_q - SYM_DELAY, rd_tseqs[TSEQ_N-1]};
    for (s = 1; s < LAT - 1; s = s + 1) begin
      label_q[s] <= label_q[s-1];
    end
  end

  // fold the symmetric taps
  wire [UNIQ*PRE_W-1:0] pre_i;
  wire [UNIQ*PRE_W-1:0] pre_q;

  rb_tim_fold #(
      .TAPS (RB_MF_TAPS),
      .SMP_W(SMP_W)
  ) u_fold (
      .clk       (clk),
      .fd_win_i  (rd_win),
      .fd_pre_i_o(pre_i),
      .fd_pre_q_o(pre_q)
  );

  // constant multipliers
  reg [UNIQ*PROD_W-1:0] mul_i_q;
  reg [UNIQ*PROD_W-1:0] mul_q_q;

  genvar k;
  generate
    for (k = 0; k < UNIQ; k = k + 1) begin : g_mul
      wire [TAP_W-1:0] tap = k;
      wire signed [RB_MF_COEF_W-1:0] coef = rb_mf_coef(tap);
      always @(posedge clk) begin
        mul_i_q[k*PROD_W+:PROD_W] <= $signed(pre_i[k*PRE_W+:PRE_W]) * coef;
        mul_q_q[k*PROD_W+:PROD_W] <= $signed(pre_q[k*PRE_W+:PRE_W]) * coef;
      end
    end
  endgenerate

  // adder tree, two levels a stage, rounding constant added at the root
  reg [L2_N*SUM_W-1:0] tree2_i_q;
  reg [L2_N*SUM_W-1:0] tree2_q_q;
  reg [L4_N*SUM_W-1:0] tree4_i_q;
  reg [L4_N*SUM_W-1:0] tree4_q_q;

  function signed [SUM_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function [L2_N*SUM_W-1:0] tree_17_to_5;
    input [UNIQ*PROD_W-1:0] terms;
    reg signed [SUM_W-1:0] level1[0:L1_N-1];
    integer i;
    begin
      tree_17_to_5 = {(L2_N * SUM_W) {1'b0}};
      for (i = 0; i < L1_N; i = i + 1) begin
        if (2 * i + 1 < UNIQ) begin
          level1[i] = widen(terms[2*i*PROD_W+:PROD_W]) + widen(terms[(2*i+1)*PROD_W+:PROD_W]);
        end else begin
          level1[i] = widen(terms[2*i*PROD_W+:PROD_W]);
        end
      end
      for (i = 0; i < L2_N; i = i + 1) begin
        if (2 * i + 1 < L1_N) begin
          tree_17_to_5[i*SUM_W+:SUM_W] = level1[2*i] + level1[2*i+1];
        end else begin
          tree_17_to_5[i*SUM_W+:SUM_W] = level1[2*i];
        end
      end
    end
  endfunction

  function [L4_N*SUM_W-1:0] tree_5_to_2;
    input [L2_N*SUM_W-1:0] terms;
    reg signed [SUM_W-1:0] level3[0:L3_N-1];
    integer i;
    begin
      tree_5_to_2 = {(L4_N * SUM_W) {1'b0}};
      for (i = 0; i < L3_N; i = i + 1) begin
        if (2 * i + 1 < L2_N) begin
          level3[i] = $signed(terms[2*i*SUM_W+:SUM_W]) + $signed(terms[(2*i+1)*SUM_W+:SUM_W]);
        end else begin
          level3[i] = $signed(terms[2*i*SUM_W+:SUM_W]);
        end
      end
      for (i = 0; i < L4_N; i = i + 1) begin
        if (2 * i + 1 < L3_N) begin
          tree_5_to_2[i*SUM_W+:SUM_W] = level3[2*i] + level3[2*i+1];
        end else begin
          tree_5_to_2[i*SUM_W+:SUM_W] = level3[2*i];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    tree2_i_q <= tree_17_to_5(mul_i_q);
    tree2_q_q <= tree_17_to_5(mul_q_q);
    tree4_i_q <= tree_5_to_2(tree2_i_q);
    tree4_q_q <= tree_5_to_2(tree2_q_q);
  end

  wire signed [SUM_W-1:0] root_i = $signed(
      tree4_i_q[0+:SUM_W]
  ) + $signed(
      tree4_i_q[SUM_W+:SUM_W]
  ) + ROUND;
  wire signed [SUM_W-1:0] root_q = $signed(
      tree4_q_q[0+:SUM_W]
  ) + $signed(
      tree4_q_q[SUM_W+:SUM_W]
  ) + ROUND;

  // output stage
  reg [SMP_W-1:0] out_i_q;
  reg [SMP_W-1:0] out_q_q;
  reg [LABEL_W-1:0] out_label_q;

  always @(posedge clk) begin
    out_i_q     <= saturate(root_i >>> RB_MF_FRAC);
    out_q_q     <= saturate(root_q >>> RB_MF_FRAC);
    out_label_q <= label_q[LAT-2];
  end

  assign tm_valid_o = valid_q[LAT-1];
  assign {tm_ch_o, tm_epoch_o, tm_phase_o, tm_sym_o, tm_tseq_o} = out_label_q;
  assign tm_i_o = out_i_q;
  assign tm_q_o = out_q_q;

endmodule
