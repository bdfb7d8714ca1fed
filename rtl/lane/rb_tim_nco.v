// Timing NCO and seed mailbox
module rb_tim_nco (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] rg_ch_enable_i,
    input  wire [  31:0] rg_ch_start_i,
    input  wire [  63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire          af_valid_i,
    input  wire [   4:0] af_ch_i,
    input  wire [   1:0] af_epoch_i,
    input  wire [  11:0] af_i_i,
    input  wire [  11:0] af_q_i,
    input  wire          dt_tseed_valid_i,
    input  wire [   4:0] dt_tseed_ch_i,
    input  wire          dt_tseed_half_i,
    input  wire [   7:0] dt_tseed_frac_i,
    input  wire          lp_step_valid_i,
    input  wire [   4:0] lp_step_ch_i,
    input  wire [  31:0] lp_step_i,
    output wire          nc_valid_o,
    output wire [   4:0] nc_ch_o,
    output wire [   1:0] nc_epoch_o,
    output wire          nc_phase_o,
    output wire [  15:0] nc_sym_o,
    output wire          nc_tseq_o,
    output wire [  15:0] nc_mu_o,
    output wire [  47:0] nc_win_i_o,
    output wire [  47:0] nc_win_q_o
);

  `include "rb_defs.vh"
  `include "rb_tim_coef.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam PAIR_W = 2 * SMP_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam NCH = RB_LANE_CH;
  localparam SYM_W = RB_SYM_W;
  localparam FRAC_W = RB_FRAC_W;
  localparam STEP_W = 32;

  // phase accumulator in interpolant periods, signed, 32 fraction bits
  localparam PH_FRAC = 32;
  localparam PH_W = PH_FRAC + 3;
  localparam [PH_W-1:0] PH_ONE = {3'b001, {PH_FRAC{1'b0}}};
  localparam [PH_W-1:0] PH_MAX = {3'b000, {PH_FRAC{1'b1}}};
  // a seed's frac is in 1/256 symbol, which is 2^25 phase units
  localparam FRAC_SHIFT = PH_FRAC - FRAC_W + 1;

  // the first matched-filter output names symbol 0
  localparam [SYM_W-1:0] SYM_START = RB_MF_HALF / 2;

  // loop drift: the sum of step minus nominal step over every sample, in 2^-16 interpolant
  // periods modulo 8, with a snapshot every 8 symbols in 2^-7 periods
  localparam DRIFT_W = 19;
  localparam DRIFT_DROP = 16;
  localparam DIFF_W = STEP_W + 1;
  localparam SNAP_W = 10;
  localparam SNAP_LSB = DRIFT_W - SNAP_W;
  localparam SNAP_N = 8;
  localparam SNAP_IDX_W = 3;
  localparam SNAP_SPACE_W = 3;
  localparam [SYM_W-1:0] SNAP_LAG = 39;
  localparam SLIP_W = FRAC_W;
  localparam signed [SNAP_W-1:0] SLIP_MAX = 64;
  localparam MOVE_W = FRAC_W + 1;

  // context: phase, next-is-mid, symbol, seed toggle, last three samples, drift and snapshots
  localparam HIST_N = 3;
  localparam WIN_N = HIST_N + 1;
  localparam WIN_W = WIN_N * PAIR_W;
  localparam CTX_PH = 0;
  localparam CTX_MID = CTX_PH + PH_W;
  localparam CTX_SYM = CTX_MID + 1;
  localparam CTX_TSEQ = CTX_SYM + SYM_W;
  localparam CTX_HIST = CTX_TSEQ + 1;
  localparam CTX_DRIFT = CTX_HIST + HIST_N * PAIR_W;
  localparam CTX_SNAP = CTX_DRIFT + DRIFT_W;
  localparam CTX_W = CTX_SNAP + SNAP_N * SNAP_W;

  // reciprocal of the step, normalized to [0.5, 1) by a shift of LZ
  localparam LZ_W = 2;
  localparam NORM_W = 18;
  localparam NORM_LSB = PH_FRAC + 1 - NORM_W;
  localparam SEED_W = RB_RECIP_W;
  localparam PROD_W = NORM_W + SEED_W;
  localparam [PROD_W-1:0] TWO = {2'b10, {(PROD_W - 2) {1'b0}}};
  localparam RECIP_W = 18;
  localparam RECIP_SHIFT = NORM_W + SEED_W - RECIP_W;
  localparam DELTA_W = NORM_W + RECIP_W;
  localparam MU_W = 16;
  localparam MU_FRAC = MU_W - 1;
  localparam DELTA_LSB = NORM_W - 1 + RECIP_W - 2 - MU_FRAC;
  localparam [MU_W-1:0] MU_ONE = 1 << MU_FRAC;
  localparam [DELTA_W-1:0] DELTA_ONE = 1 << MU_FRAC;

  // nominal step, its normalization shift and reciprocal seed
  wire [STEP_W-1:0] in_nom = rg_ch_step_i[af_ch_i*STEP_W+:STEP_W];
  wire [LZ_W-1:0] in_lz = in_nom[STEP_W-1] ? 2'd0 : in_nom[STEP_W-2] ? 2'd1 : in_nom[STEP_W-3] ? 2'd2 : 2'd3;
  /* verilator lint_off UNUSEDSIGNAL */
  // normalized values keep only the bits that reach the multipliers
  wire [STEP_W-1:0] in_norm = in_nom << in_lz;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEED_W-1:0] in_seed = rb_recip_seed(in_norm[STEP_W-2-:RB_RECIP_INDEX_W]);

  // read stage
  reg rd_valid_q;
  reg [CH_W-1:0] rd_ch_q;
  reg [EP_W-1:0] rd_epoch_q;
  reg [PAIR_W-1:0] rd_smp_q;
  reg [STEP_W-1:0] rd_nom_q;
  reg [LZ_W-1:0] rd_lz_q;
  reg [SEED_W-1:0] rd_seed_q;
  reg [NCH-1:0] first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= af_valid_i;
    end
  end

  always @(posedge clk) begin
    rd_ch_q    <= af_ch_i;
    rd_epoch_q <= af_epoch_i;
    rd_smp_q   <= {af_q_i, af_i_i};
    rd_nom_q   <= in_nom;
    rd_lz_q    <= in_lz;
    rd_seed_q  <= in_seed;
  end

  // NCO context
  wire [CTX_W-1:0] ctx_rdata;
  wire             ctx_we;
  wire [ CH_W-1:0] ctx_waddr;
  wire [CTX_W-1:0] ctx_wdata;

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(CTX_W),
      .MACRO(1)
  ) u_ctx_ram (
      .clk        (clk),
      .ram_re_i   (af_valid_i),
      .ram_raddr_i(af_ch_i),
      .ram_rdata_o(ctx_rdata),
      .ram_we_i   (ctx_we),
      .ram_waddr_i(ctx_waddr),
      .ram_wdata_i(ctx_wdata)
  );

  // loop step, written by the loop filter
  wire [STEP_W-1:0] step_rdata;
  reg [NCH-1:0] step_valid_q;
  wire [   NCH-1:0] step_set = lp_step_valid_i ? ({{(NCH - 1) {1'b0}}, 1'b1} << lp_step_ch_i) : {NCH{1'b0}};

  rb_ram_1r1w #(
      .DEPTH(NCH),
      .WIDTH(STEP_W)
  ) u_step_ram (
      .clk        (clk),
      .ram_re_i   (af_valid_i),
      .ram_raddr_i(af_ch_i),
      .ram_rdata_o(step_rdata),
      .ram_we_i   (lp_step_valid_i),
      .ram_waddr_i(lp_step_ch_i),
      .ram_wdata_i(lp_step_i)
  );

  // a start discards the loop's step until the loop writes a new one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= {NCH{1'b0}};
    end else begin
      step_valid_q <= (step_valid_q | step_set) & ~rg_ch_start_i;
    end
  end

  // context select, initial values on the first visit
  wire rd_ok = rd_valid_q && rg_ch_enable_i[rd_ch_q] &&
      (rg_ch_epoch_i[rd_ch_q*EP_W+:EP_W] == rd_epoch_q);
  wire rd_first = first_q[rd_ch_q];
  wire [PH_W-1:0] rd_ph = rd_first ? {PH_W{1'b0}} : ctx_rdata[CTX_PH+:PH_W];
  wire rd_mid = rd_first ? 1'b0 : ctx_rdata[CTX_MID];
  wire [SYM_W-1:0] rd_sym = rd_first ? SYM_START : ctx_rdata[CTX_SYM+:SYM_W];
  wire rd_tseq = rd_first ? 1'b0 : ctx_rdata[CTX_TSEQ];
  wire [HIST_N*PAIR_W-1:0] rd_hist = rd_first ? {(HIST_N * PAIR_W) {1'b0}} : ctx_rdata[CTX_HIST+:HIST_N*PAIR_W];
  wire [DRIFT_W-1:0] rd_drift_old = rd_first ? {DRIFT_W{1'b0}} : ctx_rdata[CTX_DRIFT+:DRIFT_W];
  wire [SNAP_N*SNAP_W-1:0] rd_snap = rd_first ? {(SNAP_N * SNAP_W) {1'b0}} : ctx_rdata[CTX_SNAP+:SNAP_N*SNAP_W];
  wire [STEP_W-1:0] rd_step = step_valid_q[rd_ch_q] ? step_rdata : rd_nom_q;
  wire [NCH-1:0] rd_clear = rd_ok ? ({{(NCH - 1) {1'b0}}, 1'b1} << rd_ch_q) : {NCH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {NCH{1'b1}};
    end else begin
      first_q <= (first_q & ~rd_clear) | rg_ch_start_i;
    end
  end

  // advance the phase and start the reciprocal of the step
  wire [PH_W-1:0] rd_sum = rd_ph + {{(PH_W - STEP_W) {1'b0}}, rd_step};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PH_W-1:0] rd_step_norm = {{(PH_W - STEP_W) {1'b0}}, rd_step} << rd_lz_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NORM_W-1:0] rd_wen = rd_step_norm[NORM_LSB+:NORM_W];

  // add the loop's step offset to the drift
  /* verilator lint_off UNUSEDSIGNAL */
  // the offset's low bits are dropped
  wire [DIFF_W-1:0] rd_diff = {1'b0, rd_step} - {1'b0, rd_nom_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DRIFT_W-1:0] rd_drift = rd_drift_old +
      {{(DRIFT_W - DIFF_W + DRIFT_DROP) {rd_diff[DIFF_W-1]}}, rd_diff[DIFF_W-1:DRIFT_DROP]};

  // Find how far the loop has moved the sampling instants since the window centre of a seed
  // that this sample may take. The detector measures its fraction over the unique word while
  // the loop still pulls in, so the move must also undo that pull-in.
  /* verilator lint_off UNUSEDSIGNAL */
  // only the snapshot index bits are used
  wire [SYM_W-1:0] rd_lag_sym = rd_sym - SNAP_LAG;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SNAP_IDX_W-1:0] rd_lag_idx = rd_lag_sym[SNAP_SPACE_W+:SNAP_IDX_W];
  wire [SNAP_W-1:0] rd_past = rd_snap[rd_lag_idx*SNAP_W+:SNAP_W];
  wire signed [SNAP_W-1:0] rd_moved = rd_drift[SNAP_LSB+:SNAP_W] - rd_past;
  wire signed [SNAP_W-1:0] rd_slip_all = (rd_moved > SLIP_MAX) ? SLIP_MAX :
      (rd_moved < -SLIP_MAX) ? -SLIP_MAX : rd_moved;
  /* verilator lint_off UNUSEDSIGNAL */
  // after the clamp the slip fits the fraction's width
  wire [SNAP_W-1:0] rd_slip_wide = rd_slip_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // decide stage
  reg dec_valid_q;
  reg [CH_W-1:0] dec_ch_q;
  reg [EP_W-1:0] dec_epoch_q;
  reg [PH_W-1:0] dec_sum_q;
  reg dec_mid_q;
  reg [SYM_W-1:0] dec_sym_q;
  reg dec_tseq_q;
  reg [WIN_W-1:0] dec_win_q;
  reg [PROD_W-1:0] dec_prod_q;
  reg [SEED_W-1:0] dec_seed_q;
  reg [LZ_W-1:0] dec_lz_q;
  reg [DRIFT_W-1:0] dec_drift_q;
  reg [SNAP_N*SNAP_W-1:0] dec_snap_q;
  reg [SLIP_W-1:0] dec_slip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= rd_ok;
    end
  end

  always @(posedge clk) begin
    dec_ch_q    <= rd_ch_q;
    dec_epoch_q <= rd_epoch_q;
    dec_sum_q   <= rd_sum;
    dec_mid_q   <= rd_mid;
    dec_sym_q   <= rd_sym;
    dec_tseq_q  <= rd_tseq;
    dec_win_q   <= {rd_smp_q, rd_hist};
    dec_prod_q  <= rd_wen * rd_seed_q;
    dec_seed_q  <= rd_seed_q;
    dec_lz_q    <= rd_lz_q;
    dec_drift_q <= rd_drift;
    dec_snap_q  <= rd_snap;
    dec_slip_q  <= rd_slip_wide[SLIP_W-1:0];
  end

  // seed mailbox, consumed at a pair boundary
  reg [NCH-1:0] seed_pend_q;
  reg [NCH-1:0] seed_half_q;
  reg [NCH*FRAC_W-1:0] seed_frac_q;

  wire dec_cross = !dec_sum_q[PH_W-1] && (dec_sum_q[PH_W-2:PH_FRAC] != 2'b00);
  wire dec_emit = dec_valid_q && dec_cross;
  wire seed_take = dec_emit && dec_mid_q && seed_pend_q[dec_ch_q];
  wire [       NCH-1:0] seed_take_mask = seed_take ? ({{(NCH - 1) {1'b0}}, 1'b1} << dec_ch_q) : {NCH{1'b0}};
  wire [       NCH-1:0] seed_post_mask = dt_tseed_valid_i ? ({{(NCH - 1) {1'b0}}, 1'b1} << dt_tseed_ch_i) :
      {NCH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_pend_q <= {NCH{1'b0}};
    end else begin
      seed_pend_q <= ((seed_pend_q & ~seed_take_mask) | seed_post_mask) & ~rg_ch_start_i;
    end
  end

  always @(posedge clk) begin
    if (dt_tseed_valid_i) begin
      seed_half_q[dt_tseed_ch_i] <= dt_tseed_half_i;
      seed_frac_q[dt_tseed_ch_i*FRAC_W+:FRAC_W] <= dt_tseed_frac_i;
    end
  end

  // Move the sampling instants later by half, frac and the slip. An advance that would place the
  // next crossing before the next sample is cut to just under one period, because the
  // interpolator cannot reach behind its window.
  wire [PH_W-1:0] dec_res = dec_cross ? dec_sum_q - PH_ONE : dec_sum_q;
  wire [FRAC_W-1:0] dec_frac = seed_frac_q[dec_ch_q*FRAC_W+:FRAC_W];
  wire [MOVE_W-1:0] dec_move = {dec_frac[FRAC_W-1], dec_frac} + {dec_slip_q[SLIP_W-1], dec_slip_q};
  wire [    PH_W-1:0] dec_shift = ({{(PH_W - MOVE_W) {dec_move[MOVE_W-1]}}, dec_move} << FRAC_SHIFT) +
      (seed_half_q[dec_ch_q] ? PH_ONE : {PH_W{1'b0}});
  wire [PH_W-1:0] dec_moved = dec_res - dec_shift;
  wire dec_late = !dec_moved[PH_W-1] && (dec_moved[PH_W-2:PH_FRAC] != 2'b00);
  wire [PH_W-1:0] dec_ph = !seed_take ? dec_res : dec_late ? PH_MAX : dec_moved;

  // write the context back
  wire dec_mid = dec_emit ? !dec_mid_q : dec_mid_q;
  wire [SYM_W-1:0] dec_sym = (dec_emit && dec_mid_q) ? dec_sym_q + 1'b1 : dec_sym_q;
  wire dec_tseq = dec_tseq_q ^ seed_take;

  // keep the drift of every eighth symbol
  wire dec_snap_take = dec_emit && dec_mid_q && (dec_sym[SNAP_SPACE_W-1:0] == {SNAP_SPACE_W{1'b0}});
  wire [SNAP_IDX_W-1:0] dec_snap_idx = dec_sym[SNAP_SPACE_W+:SNAP_IDX_W];
  reg [SNAP_N*SNAP_W-1:0] dec_snap;

  always @(*) begin
    dec_snap = dec_snap_q;
    if (dec_snap_take) begin
      dec_snap[dec_snap_idx*SNAP_W+:SNAP_W] = dec_drift_q[SNAP_LSB+:SNAP_W];
    end
  end

  assign ctx_we = dec_valid_q;
  assign ctx_waddr = dec_ch_q;
  assign ctx_wdata = {
    dec_snap, dec_drift_q, dec_win_q[PAIR_W+:HIST_N*PAIR_W], dec_tseq, dec_sym, dec_mid, dec_ph
  };

  // finish the reciprocal with one Newton step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PROD_W-1:0] dec_err = (dec_prod_q > TWO) ? {PROD_W{1'b0}} : TWO - dec_prod_q;
  wire [ NORM_W-1:0] dec_corr = dec_err[PROD_W-2-:NORM_W];
  wire [ PROD_W-1:0] dec_recip = dec_seed_q * dec_corr;
  wire [   PH_W-1:0] dec_res_norm = dec_res << dec_lz_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // fraction stage
  reg                div_valid_q;
  reg  [   CH_W-1:0] div_ch_q;
  reg  [   EP_W-1:0] div_epoch_q;
  reg                div_phase_q;
  reg  [  SYM_W-1:0] div_sym_q;
  reg                div_tseq_q;
  reg  [  WIN_W-1:0] div_win_q;
  reg  [ NORM_W-1:0] div_res_q;
  reg  [RECIP_W-1:0] div_recip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q <= 1'b0;
    end else begin
      div_valid_q <= dec_emit;
    end
  end

  always @(posedge clk) begin
    div_ch_q    <= dec_ch_q;
    div_epoch_q <= dec_epoch_q;
    div_phase_q <= dec_mid_q;
    div_sym_q   <= dec_sym_q;
    div_tseq_q  <= dec_tseq_q;
    div_win_q   <= dec_win_q;
    div_res_q   <= dec_res_norm[NORM_LSB+:NORM_W];
    div_recip_q <= dec_recip[RECIP_SHIFT+:RECIP_W];
  end

  // the crossing lies delta samples before the newest one
  wire [DELTA_W-1:0] div_prod = div_res_q * div_recip_q;
  wire [DELTA_W-1:0] div_delta = div_prod >> DELTA_LSB;
  wire [   MU_W-1:0] div_mu = (div_delta > DELTA_ONE) ? {MU_W{1'b0}} : MU_ONE - div_delta[MU_W-1:0];

  // output stage
  reg                out_valid_q;
  reg  [   CH_W-1:0] out_ch_q;
  reg  [   EP_W-1:0] out_epoch_q;
  reg                out_phase_q;
  reg  [  SYM_W-1:0] out_sym_q;
  reg                out_tseq_q;
  reg  [   MU_W-1:0] out_mu_q;
  reg  [  WIN_W-1:0] out_win_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= div_valid_q;
    end
  end

  always @(posedge clk) begin
    out_ch_q    <= div_ch_q;
    out_epoch_q <= div_epoch_q;
    out_phase_q <= div_phase_q;
    out_sym_q   <= div_sym_q;
    out_tseq_q  <= div_tseq_q;
    out_mu_q    <= div_mu;
    out_win_q   <= div_win_q;
  end

  // split the window into rails, oldest sample first
  genvar k;
  generate
    for (k = 0; k < WIN_N; k = k + 1) begin : g_win
      assign nc_win_i_o[k*SMP_W+:SMP_W] = out_win_q[k*PAIR_W+:SMP_W];
      assign nc_win_q_o[k*SMP_W+:SMP_W] = out_win_q[k*PAIR_W+SMP_W+:SMP_W];
    end
  endgenerate

  assign nc_valid_o = out_valid_q;
  assign nc_ch_o    = out_ch_q;
  assign nc_epoch_o = out_epoch_q;
  assign nc_phase_o = out_phase_q;
  assign nc_sym_o   = out_sym_q;
  assign nc_tseq_o  = out_tseq_q;
  assign nc_mu_o    = out_mu_q;

endmodule
