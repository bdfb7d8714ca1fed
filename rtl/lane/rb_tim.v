// Timing recovery
module rb_tim (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] rg_ch_enable_i,
    input  wire [  31:0] rg_ch_start_i,
    input  wire [  63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire [  31:0] rg_tim_loop_i,
    input  wire          ig_valid_i,
    input  wire [   4:0] ig_ch_i,
    input  wire [   1:0] ig_epoch_i,
    input  wire [  11:0] ig_i_i,
    input  wire [  11:0] ig_q_i,
    input  wire          dt_tseed_valid_i,
    input  wire [   4:0] dt_tseed_ch_i,
    input  wire          dt_tseed_half_i,
    input  wire [   7:0] dt_tseed_frac_i,
    output wire          tm_valid_o,
    output wire [   4:0] tm_ch_o,
    output wire [   1:0] tm_epoch_o,
    output wire          tm_phase_o,
    output wire [  15:0] tm_sym_o,
    output wire          tm_tseq_o,
    output wire [  11:0] tm_i_o,
    output wire [  11:0] tm_q_o
);

  `include "rb_defs.vh"

  localparam SMP_W = RB_SAMPLE_W;
  localparam CH_W = RB_LCH_W;
  localparam EP_W = RB_EPOCH_W;
  localparam SYM_W = RB_SYM_W;
  localparam MU_W = 16;
  localparam WIN_W = 4 * SMP_W;
  localparam STEP_W = 32;

  // anti-alias filter to NCO
  wire              af_valid;
  wire [  CH_W-1:0] af_ch;
  wire [  EP_W-1:0] af_epoch;
  wire [ SMP_W-1:0] af_i;
  wire [ SMP_W-1:0] af_q;

  // NCO to interpolator
  wire              nc_valid;
  wire [  CH_W-1:0] nc_ch;
  wire [  EP_W-1:0] nc_epoch;
  wire              nc_phase;
  wire [ SYM_W-1:0] nc_sym;
  wire              nc_tseq;
  wire [  MU_W-1:0] nc_mu;
  wire [ WIN_W-1:0] nc_win_i;
  wire [ WIN_W-1:0] nc_win_q;

  // interpolator to matched filter
  wire              fr_valid;
  wire [  CH_W-1:0] fr_ch;
  wire [  EP_W-1:0] fr_epoch;
  wire              fr_phase;
  wire [ SYM_W-1:0] fr_sym;
  wire              fr_tseq;
  wire [ SMP_W-1:0] fr_i;
  wire [ SMP_W-1:0] fr_q;

  // loop filter to NCO
  wire              lp_step_valid;
  wire [  CH_W-1:0] lp_step_ch;
  wire [STEP_W-1:0] lp_step;

  rb_tim_aaf u_aaf (
      .clk           (clk),
      .rst_n         (rst_n),
      .rg_ch_enable_i(rg_ch_enable_i),
      .rg_ch_start_i (rg_ch_start_i),
      .rg_ch_epoch_i (rg_ch_epoch_i),
      .rg_ch_step_i  (rg_ch_step_i),
      .ig_valid_i    (ig_valid_i),
      .ig_ch_i       (ig_ch_i),
      .ig_epoch_i    (ig_epoch_i),
      .ig_i_i        (ig_i_i),
      .ig_q_i        (ig_q_i),
      .af_valid_o    (af_valid),
      .af_ch_o       (af_ch),
      .af_epoch_o    (af_epoch),
      .af_i_o        (af_i),
      .af_q_o        (af_q)
  );

  rb_tim_nco u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (rg_ch_enable_i),
      .rg_ch_start_i   (rg_ch_start_i),
      .rg_ch_epoch_i   (rg_ch_epoch_i),
      .rg_ch_step_i    (rg_ch_step_i),
      .af_valid_i      (af_valid),
      .af_ch_i         (af_ch),
      .af_epoch_i      (af_epoch),
      .af_i_i          (af_i),
      .af_q_i          (af_q),
      .dt_tseed_valid_i(dt_tseed_valid_i),
      .dt_tseed_ch_i   (dt_tseed_ch_i),
      .dt_tseed_half_i (dt_tseed_half_i),
      .dt_tseed_frac_i (dt_tseed_frac_i),
      .lp_step_valid_i (lp_step_valid),
      .lp_step_ch_i    (lp_step_ch),
      .lp_step_i       (lp_step),
      .nc_valid_o      (nc_valid),
      .nc_ch_o         (nc_ch),
      .nc_epoch_o      (nc_epoch),
      .nc_phase_o      (nc_phase),
      .nc_sym_o        (nc_sym),
      .nc_tseq_o       (nc_tseq),
      .nc_mu_o         (nc_mu),
      .nc_win_i_o      (nc_win_i),
      .nc_win_q_o      (nc_win_q)
  );

  rb_tim_farrow u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .nc_valid_i(nc_valid),
      .nc_ch_i   (nc_ch),
      .nc_epoch_i(nc_epoch),
      .nc_phase_i(nc_phase),
      .nc_sym_i  (nc_sym),
      .nc_tseq_i (nc_tseq),
      .nc_mu_i   (nc_mu),
      .nc_win_i_i(nc_win_i),
      .nc_win_q_i(nc_win_q),
      .fr_valid_o(fr_valid),
      .fr_ch_o   (fr_ch),
      .fr_epoch_o(fr_epoch),
      .fr_phase_o(fr_phase),
      .fr_sym_o  (fr_sym),
      .fr_tseq_o (fr_tseq),
      .fr_i_o    (fr_i),
      .fr_q_o    (fr_q)
  );

  rb_tim_mf u_mf (
      .clk           (clk),
      .rst_n         (rst_n),
      .rg_ch_enable_i(rg_ch_enable_i),
      .rg_ch_start_i (rg_ch_start_i),
      .rg_ch_epoch_i (rg_ch_epoch_i),
      .fr_valid_i    (fr_valid),
      .fr_ch_i       (fr_ch),
      .fr_epoch_i    (fr_epoch),
      .fr_phase_i    (fr_phase),
      .fr_sym_i      (fr_sym),
      .fr_tseq_i     (fr_tseq),
      .fr_i_i        (fr_i),
      .fr_q_i        (fr_q),
      .tm_valid_o    (tm_valid_o),
      .tm_ch_o       (tm_ch_o),
      .tm_epoch_o    (tm_epoch_o),
      .tm_phase_o    (tm_phase_o),
      .tm_sym_o      (tm_sym_o),
      .tm_tseq_o     (tm_tseq_o),
      .tm_i_o        (tm_i_o),
      .tm_q_o        (tm_q_o)
  );

  rb_tim_loop u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .rg_ch_start_i  (rg_ch_start_i),
      .rg_ch_epoch_i  (rg_ch_epoch_i),
      .rg_ch_step_i   (rg_ch_step_i),
      .rg_tim_loop_i  (rg_tim_loop_i),
      .tm_valid_i     (tm_valid_o),
      .tm_ch_i        (tm_ch_o),
      .tm_epoch_i     (tm_epoch_o),
      .tm_phase_i     (tm_phase_o),
      .tm_tseq_i      (tm_tseq_o),
      .tm_i_i         (tm_i_o),
      .tm_q_i         (tm_q_o),
      .lp_step_valid_o(lp_step_valid),
      .lp_step_ch_o   (lp_step_ch),
      .lp_step_o      (lp_step)
  );

endmodule
