// Per-lane front end
module rb_lane #(
    parameter LANE = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    // sample lane
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [ 31:0] s_axis_tdata,
    input  wire [  7:0] s_axis_tuser,
    input  wire [ 63:0] station_time_i,
    // configuration
    input  wire [ 31:0] rg_ch_enable_i,
    input  wire [ 31:0] rg_ch_start_i,
    input  wire [ 63:0] rg_ch_epoch_i,
    input  wire [1023:0] rg_ch_step_i,
    input  wire [ 63:0] rg_uw_i,
    input  wire [ 15:0] rg_det_thr_i,
    input  wire [ 15:0] rg_det_floor_i,
    input  wire [  7:0] rg_hdr_thr_i,
    input  wire [ 31:0] rg_tim_loop_i,
    input  wire [ 31:0] rg_car_loop_i,
    input  wire [ 31:0] rg_agc_i,
    input  wire [ 15:0] rg_lock_thr_i,
    input  wire [ 19:0] rg_punct23_i,
    input  wire [ 19:0] rg_punct34_i,
    // burst descriptors, tickets and aborts
    output wire         ln_bd_valid_o,
    output wire [  4:0] ln_bd_ch_o,
    output wire [  3:0] ln_bd_tag_o,
    output wire [ 10:0] ln_bd_start_o,
    output wire [  2:0] ln_bd_count_o,
    output wire         ln_tk_valid_o,
    output wire [  4:0] ln_tk_ch_o,
    output wire [  3:0] ln_tk_tag_o,
    output wire         ln_tk_final_o,
    output wire         ln_ab_valid_o,
    output wire [  4:0] ln_ab_ch_o,
    output wire [  3:0] ln_ab_tag_o,
    output wire [ 10:0] ln_ab_resume_o,
    // soft buffer read port
    input  wire         dc_rd_req_i,
    input  wire [  4:0] dc_rd_ch_i,
    input  wire [  7:0] dc_rd_addr_i,
    output wire         ln_rd_gnt_o,
    output wire         ln_rd_valid_o,
    output wire [ 31:0] ln_rd_data_o,
    input  wire         dc_free_valid_i,
    input  wire [  4:0] dc_free_ch_i,
    input  wire [ 10:0] dc_free_ptr_i,
    // burst information
    output wire         ln_bi_valid_o,
    output wire [  4:0] ln_bi_ch_o,
    output wire [  3:0] ln_bi_tag_o,
    output wire [ 63:0] ln_bi_time_o,
    output wire [ 15:0] ln_bi_freq_o,
    output wire [ 15:0] ln_bi_snr_o,
    output wire         ln_bi_lock_o,
    output wire         ln_bi_spare_o,
    output wire [  1:0] ln_bi_rate_o,
    output wire [  2:0] ln_bi_count_o,
    output wire [ 15:0] ln_bi_bseq_o,
    // statistics, interrupts and drain
    output wire [  1:0] ln_st_valid_o,
    output wire [ 11:0] ln_st_ch_o,
    output wire [  7:0] ln_st_id_o,
    output wire [ 31:0] ln_st_inc_o,
    output wire         ln_lane_err_o,
    output wire         ln_hdr_err_o,
    output wire         ln_overflow_o,
    output wire [ 31:0] ln_busy_o
);

  `include "rb_defs.vh"

  // ingest to timing
  wire                   ig_valid;
  wire [  RB_LCH_W-1:0] ig_ch;
  wire [RB_EPOCH_W-1:0] ig_epoch;
  wire [RB_SAMPLE_W-1:0] ig_i;
  wire [RB_SAMPLE_W-1:0] ig_q;

  // timing to detector and carrier
  wire                   tm_valid;
  wire [  RB_LCH_W-1:0] tm_ch;
  wire [RB_EPOCH_W-1:0] tm_epoch;
  wire                   tm_phase;
  wire [  RB_SYM_W-1:0] tm_sym;
  wire                   tm_tseq;
  wire [   RB_MF_W-1:0] tm_i;
  wire [   RB_MF_W-1:0] tm_q;

  // detector seeds
  wire                   dt_tseed_valid;
  wire [  RB_LCH_W-1:0] dt_tseed_ch;
  wire                   dt_tseed_half;
  wire [ RB_FRAC_W-1:0] dt_tseed_frac;
  wire                   dt_cs_valid;
  wire [  RB_LCH_W-1:0] dt_cs_ch;
  wire [RB_EPOCH_W-1:0] dt_cs_epoch;
  wire [  RB_SYM_W-1:0] dt_cs_hdr_sym;
  wire                   dt_cs_half;
  wire                   dt_cs_tseq;
  wire [ RB_FREQ_W-1:0] dt_cs_freq;
  wire [RB_PHASE_W-1:0] dt_cs_phase;
  wire [   RB_M2_W-1:0] dt_cs_m2;
  wire [   RB_M4_W-1:0] dt_cs_m4;
  wire [ RB_TIME_W-1:0] dt_cs_time;
  wire [ RB_BSEQ_W-1:0] dt_cs_bseq;

  // carrier to header and soft path
  wire                   cr_valid;
  wire [  RB_LCH_W-1:0] cr_ch;
  wire [RB_EPOCH_W-1:0] cr_epoch;
  wire [  RB_POS_W-1:0] cr_pos;
  wire [RB_SOFT_IN_W-1:0] cr_soft;
  wire                   cr_lock;
  wire [   RB_M2_W-1:0] cr_m2;
  wire [   RB_M4_W-1:0] cr_m4;
  wire [           7:0] cr_count;
  wire [ RB_TIME_W-1:0] cr_time;
  wire [ RB_FREQ_W-1:0] cr_freq;
  wire [ RB_BSEQ_W-1:0] cr_bseq;

  // header and soft path to detector and soft buffer
  wire                   sp_arm_valid;
  wire [  RB_LCH_W-1:0] sp_arm_ch;
  wire                   sp_arm_abort;
  wire [  RB_POS_W-1:0] sp_arm_len;
  wire                   sp_wr_valid;
  wire [  RB_LCH_W-1:0] sp_wr_ch;
  wire [RB_BUF_WADDR_W-1:0] sp_wr_addr;
  wire [RB_BUF_WORD_W-1:0] sp_wr_data;
  wire                   sp_tk_valid;
  wire [  RB_LCH_W-1:0] sp_tk_ch;
  wire [  RB_TAG_W-1:0] sp_tk_tag;
  wire                   sp_tk_final;

  // ingest
  rb_ing #(
      .LANE(LANE)
  ) u_ing (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .rg_ch_enable_i(rg_ch_enable_i),
      .rg_ch_start_i (rg_ch_start_i),
      .rg_ch_epoch_i (rg_ch_epoch_i),
      .rg_agc_i      (rg_agc_i),
      .ig_valid_o    (ig_valid),
      .ig_ch_o       (ig_ch),
      .ig_epoch_o    (ig_epoch),
      .ig_i_o        (ig_i),
      .ig_q_o        (ig_q),
      .ig_lane_err_o (ln_lane_err_o)
  );

  // timing recovery
  rb_tim u_tim (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (rg_ch_enable_i),
      .rg_ch_start_i   (rg_ch_start_i),
      .rg_ch_epoch_i   (rg_ch_epoch_i),
      .rg_ch_step_i    (rg_ch_step_i),
      .rg_tim_loop_i   (rg_tim_loop_i),
      .ig_valid_i      (ig_valid),
      .ig_ch_i         (ig_ch),
      .ig_epoch_i      (ig_epoch),
      .ig_i_i          (ig_i),
      .ig_q_i          (ig_q),
      .dt_tseed_valid_i(dt_tseed_valid),
      .dt_tseed_ch_i   (dt_tseed_ch),
      .dt_tseed_half_i (dt_tseed_half),
      .dt_tseed_frac_i (dt_tseed_frac),
      .tm_valid_o      (tm_valid),
      .tm_ch_o         (tm_ch),
      .tm_epoch_o      (tm_epoch),
      .tm_phase_o      (tm_phase),
      .tm_sym_o        (tm_sym),
      .tm_tseq_o       (tm_tseq),
      .tm_i_o          (tm_i),
      .tm_q_o          (tm_q)
  );

  // burst detector
  rb_det #(
      .LANE(LANE)
  ) u_det (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (rg_ch_enable_i),
      .rg_ch_start_i   (rg_ch_start_i),
      .rg_ch_epoch_i   (rg_ch_epoch_i),
      .rg_uw_i         (rg_uw_i),
      .rg_det_thr_i    (rg_det_thr_i),
      .rg_det_floor_i  (rg_det_floor_i),
      .station_time_i  (station_time_i),
      .tm_valid_i      (tm_valid),
      .tm_ch_i         (tm_ch),
      .tm_epoch_i      (tm_epoch),
      .tm_phase_i      (tm_phase),
      .tm_sym_i        (tm_sym),
      .tm_tseq_i       (tm_tseq),
      .tm_i_i          (tm_i),
      .tm_q_i          (tm_q),
      .sp_arm_valid_i  (sp_arm_valid),
      .sp_arm_ch_i     (sp_arm_ch),
      .sp_arm_abort_i  (sp_arm_abort),
      .sp_arm_len_i    (sp_arm_len),
      .dt_tseed_valid_o(dt_tseed_valid),
      .dt_tseed_ch_o   (dt_tseed_ch),
      .dt_tseed_half_o (dt_tseed_half),
      .dt_tseed_frac_o (dt_tseed_frac),
      .dt_cs_valid_o   (dt_cs_valid),
      .dt_cs_ch_o      (dt_cs_ch),
      .dt_cs_epoch_o   (dt_cs_epoch),
      .dt_cs_hdr_sym_o (dt_cs_hdr_sym),
      .dt_cs_half_o    (dt_cs_half),
      .dt_cs_tseq_o    (dt_cs_tseq),
      .dt_cs_freq_o    (dt_cs_freq),
      .dt_cs_phase_o   (dt_cs_phase),
      .dt_cs_m2_o      (dt_cs_m2),
      .dt_cs_m4_o      (dt_cs_m4),
      .dt_cs_time_o    (dt_cs_time),
      .dt_cs_bseq_o    (dt_cs_bseq),
      .dt_st_valid_o   (ln_st_valid_o[0]),
      .dt_st_ch_o      (ln_st_ch_o[0+:RB_CH_W]),
      .dt_st_id_o      (ln_st_id_o[0+:RB_ST_ID_W]),
      .dt_st_inc_o     (ln_st_inc_o[0+:RB_ST_INC_W])
  );

  // The carrier takes its SNR moments from symbols at the seeded timing phase, so
  // the detector's window moments are not used.
  wire unused_det_moments = &{1'b0, dt_cs_m2, dt_cs_m4};

  // carrier loop
  rb_car u_car (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .rg_ch_start_i  (rg_ch_start_i),
      .rg_ch_epoch_i  (rg_ch_epoch_i),
      .rg_car_loop_i  (rg_car_loop_i),
      .rg_lock_thr_i  (rg_lock_thr_i),
      .tm_valid_i     (tm_valid),
      .tm_ch_i        (tm_ch),
      .tm_epoch_i     (tm_epoch),
      .tm_phase_i     (tm_phase),
      .tm_sym_i       (tm_sym),
      .tm_tseq_i      (tm_tseq),
      .tm_i_i         (tm_i),
      .tm_q_i         (tm_q),
      .dt_cs_valid_i  (dt_cs_valid),
      .dt_cs_ch_i     (dt_cs_ch),
      .dt_cs_epoch_i  (dt_cs_epoch),
      .dt_cs_hdr_sym_i(dt_cs_hdr_sym),
      .dt_cs_half_i   (dt_cs_half),
      .dt_cs_tseq_i   (dt_cs_tseq),
      .dt_cs_freq_i   (dt_cs_freq),
      .dt_cs_phase_i  (dt_cs_phase),
      .dt_cs_time_i   (dt_cs_time),
      .dt_cs_bseq_i   (dt_cs_bseq),
      .cr_valid_o     (cr_valid),
      .cr_ch_o        (cr_ch),
      .cr_epoch_o     (cr_epoch),
      .cr_pos_o       (cr_pos),
      .cr_soft_o      (cr_soft),
      .cr_lock_o      (cr_lock),
      .cr_m2_o        (cr_m2),
      .cr_m4_o        (cr_m4),
      .cr_count_o     (cr_count),
      .cr_time_o      (cr_time),
      .cr_freq_o      (cr_freq),
      .cr_bseq_o      (cr_bseq)
  );

  // header and soft path
  rb_hdr #(
      .LANE(LANE)
  ) u_hdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .rg_ch_start_i  (rg_ch_start_i),
      .rg_ch_epoch_i  (rg_ch_epoch_i),
      .rg_hdr_thr_i   (rg_hdr_thr_i),
      .rg_punct23_i   (rg_punct23_i),
      .rg_punct34_i   (rg_punct34_i),
      .cr_valid_i     (cr_valid),
      .cr_ch_i        (cr_ch),
      .cr_epoch_i     (cr_epoch),
      .cr_pos_i       (cr_pos),
      .cr_soft_i      (cr_soft),
      .cr_lock_i      (cr_lock),
      .cr_m2_i        (cr_m2),
      .cr_m4_i        (cr_m4),
      .cr_count_i     (cr_count),
      .cr_time_i      (cr_time),
      .cr_freq_i      (cr_freq),
      .cr_bseq_i      (cr_bseq),
      .sp_arm_valid_o (sp_arm_valid),
      .sp_arm_ch_o    (sp_arm_ch),
      .sp_arm_abort_o (sp_arm_abort),
      .sp_arm_len_o   (sp_arm_len),
      .sp_wr_valid_o  (sp_wr_valid),
      .sp_wr_ch_o     (sp_wr_ch),
      .sp_wr_addr_o   (sp_wr_addr),
      .sp_wr_data_o   (sp_wr_data),
      .sp_tk_valid_o  (sp_tk_valid),
      .sp_tk_ch_o     (sp_tk_ch),
      .sp_tk_tag_o    (sp_tk_tag),
      .sp_tk_final_o  (sp_tk_final),
      .sp_bd_valid_o  (ln_bd_valid_o),
      .sp_bd_ch_o     (ln_bd_ch_o),
      .sp_bd_tag_o    (ln_bd_tag_o),
      .sp_bd_start_o  (ln_bd_start_o),
      .sp_bd_count_o  (ln_bd_count_o),
      .sp_ab_valid_o  (ln_ab_valid_o),
      .sp_ab_ch_o     (ln_ab_ch_o),
      .sp_ab_tag_o    (ln_ab_tag_o),
      .sp_ab_resume_o (ln_ab_resume_o),
      .dc_free_valid_i(dc_free_valid_i),
      .dc_free_ch_i   (dc_free_ch_i),
      .dc_free_ptr_i  (dc_free_ptr_i),
      .sp_bi_valid_o  (ln_bi_valid_o),
      .sp_bi_ch_o     (ln_bi_ch_o),
      .sp_bi_tag_o    (ln_bi_tag_o),
      .sp_bi_time_o   (ln_bi_time_o),
      .sp_bi_freq_o   (ln_bi_freq_o),
      .sp_bi_snr_o    (ln_bi_snr_o),
      .sp_bi_lock_o   (ln_bi_lock_o),
      .sp_bi_spare_o  (ln_bi_spare_o),
      .sp_bi_rate_o   (ln_bi_rate_o),
      .sp_bi_count_o  (ln_bi_count_o),
      .sp_bi_bseq_o   (ln_bi_bseq_o),
      .sp_st_valid_o  (ln_st_valid_o[1]),
      .sp_st_ch_o     (ln_st_ch_o[RB_CH_W+:RB_CH_W]),
      .sp_st_id_o     (ln_st_id_o[RB_ST_ID_W+:RB_ST_ID_W]),
      .sp_st_inc_o    (ln_st_inc_o[RB_ST_INC_W+:RB_ST_INC_W]),
      .sp_hdr_err_o   (ln_hdr_err_o),
      .sp_overflow_o  (ln_overflow_o),
      .sp_busy_o      (ln_busy_o)
  );

  // soft buffers
  rb_sbuf u_sbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .sp_wr_valid_i(sp_wr_valid),
      .sp_wr_ch_i   (sp_wr_ch),
      .sp_wr_addr_i (sp_wr_addr),
      .sp_wr_data_i (sp_wr_data),
      .sp_tk_valid_i(sp_tk_valid),
      .sp_tk_ch_i   (sp_tk_ch),
      .sp_tk_tag_i  (sp_tk_tag),
      .sp_tk_final_i(sp_tk_final),
      .dc_rd_req_i  (dc_rd_req_i),
      .dc_rd_ch_i   (dc_rd_ch_i),
      .dc_rd_addr_i (dc_rd_addr_i),
      .sb_rd_gnt_o  (ln_rd_gnt_o),
      .sb_rd_valid_o(ln_rd_valid_o),
      .sb_rd_data_o (ln_rd_data_o),
      .sb_tk_valid_o(ln_tk_valid_o),
      .sb_tk_ch_o   (ln_tk_ch_o),
      .sb_tk_tag_o  (ln_tk_tag_o),
      .sb_tk_final_o(ln_tk_final_o)
  );

endmodule
