// Runner-BDM top level
module rb_top (
    input  wire         clk,
    input  wire         rst_n,
    // lane 0
    input  wire         s0_axis_tvalid,
    output wire         s0_axis_tready,
    input  wire [ 31:0] s0_axis_tdata,
    input  wire [  7:0] s0_axis_tuser,
    // lane 1
    input  wire         s1_axis_tvalid,
    output wire         s1_axis_tready,
    input  wire [ 31:0] s1_axis_tdata,
    input  wire [  7:0] s1_axis_tuser,
    // APB
    input  wire [ 15:0] paddr,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // AXI4 write manager
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    // station
    input  wire [ 63:0] station_time,
    output wire         irq
);

  `include "rb_defs.vh"

  localparam ST_PORTS = 9;

  wire                            rst_sync_n;

  // configuration
  wire [           RB_NUM_CH-1:0] rg_ch_enable;
  wire [           RB_NUM_CH-1:0] rg_ch_start;
  wire [RB_NUM_CH*RB_EPOCH_W-1:0] rg_ch_epoch;
  wire [        RB_NUM_CH*32-1:0] rg_ch_step;
  wire [        RB_NUM_CH*16-1:0] rg_ch_alarm;
  wire [           RB_NUM_CH-1:0] rg_alarm;
  wire [                    63:0] rg_uw;
  wire [                    15:0] rg_det_thr;
  wire [                    15:0] rg_det_floor;
  wire [                     7:0] rg_hdr_thr;
  wire [                    31:0] rg_tim_loop;
  wire [                    31:0] rg_car_loop;
  wire [                    31:0] rg_agc;
  wire [                    15:0] rg_lock_thr;
  wire [                    19:0] rg_punct23;
  wire [                    19:0] rg_punct34;
  wire [                    31:0] rg_crc_poly;
  wire [                     5:0] rg_crc_degree;
  wire                            rg_crc_reflect;
  wire [                    31:0] rg_crc_init;
  wire [                    31:0] rg_crc_xorout;
  wire [     RB_AXI_ADDR_W-1:6] rg_ring_base;
  wire [     RB_RING_IDX_W-1:0] rg_ring_size;
  wire                            rg_ring_enable;
  wire                            rg_ring_start;
  wire [     RB_RING_IDX_W-1:0] rg_ring_cons;

  // lanes to decoder and parity
  wire [                     1:0] ln_bd_valid;
  wire [          2*RB_LCH_W-1:0] ln_bd_ch;
  wire [          2*RB_TAG_W-1:0] ln_bd_tag;
  wire [     2*RB_BUF_PTR_W-1:0] ln_bd_start;
  wire [                     5:0] ln_bd_count;
  wire [                     1:0] ln_tk_valid;
  wire [          2*RB_LCH_W-1:0] ln_tk_ch;
  wire [          2*RB_TAG_W-1:0] ln_tk_tag;
  wire [                     1:0] ln_tk_final;
  wire [                     1:0] ln_ab_valid;
  wire [          2*RB_LCH_W-1:0] ln_ab_ch;
  wire [          2*RB_TAG_W-1:0] ln_ab_tag;
  wire [     2*RB_BUF_PTR_W-1:0] ln_ab_resume;
  wire [                     1:0] ln_rd_gnt;
  wire [                     1:0] ln_rd_valid;
  wire [    2*RB_BUF_WORD_W-1:0] ln_rd_data;
  wire [                     1:0] ln_bi_valid;
  wire [          2*RB_LCH_W-1:0] ln_bi_ch;
  wire [          2*RB_TAG_W-1:0] ln_bi_tag;
  wire [         2*RB_TIME_W-1:0] ln_bi_time;
  wire [         2*RB_FREQ_W-1:0] ln_bi_freq;
  wire [          2*RB_SNR_W-1:0] ln_bi_snr;
  wire [                     1:0] ln_bi_lock;
  wire [                     1:0] ln_bi_spare;
  wire [                     3:0] ln_bi_rate;
  wire [                     5:0] ln_bi_count;
  wire [         2*RB_BSEQ_W-1:0] ln_bi_bseq;
  wire [                     1:0] ln_lane_err;
  wire [                     1:0] ln_hdr_err;
  wire [                     1:0] ln_overflow;
  wire [           RB_NUM_CH-1:0] ln_busy;

  // decoder
  wire [                     1:0] dc_rd_req;
  wire [          2*RB_LCH_W-1:0] dc_rd_ch;
  wire [    2*RB_BUF_WADDR_W-1:0] dc_rd_addr;
  wire [                     1:0] dc_free_valid;
  wire [          2*RB_LCH_W-1:0] dc_free_ch;
  wire [     2*RB_BUF_PTR_W-1:0] dc_free_ptr;
  wire                            dc_valid;
  wire                            dc_ready;
  wire                            dc_first;
  wire                            dc_last;
  wire                            dc_abort;
  wire                            dc_killed;
  wire                            dc_final;
  wire [             RB_CH_W-1:0] dc_ch;
  wire [            RB_TAG_W-1:0] dc_tag;
  wire [        RB_MSG_IDX_W-1:0] dc_msg_idx;
  wire [                     7:0] dc_byte;
  wire [                    15:0] dc_hard;
  wire [                    15:0] dc_kept;
  wire [                     5:0] dc_prev;
  wire [           RB_NUM_CH-1:0] dc_busy;

  // parity
  wire                            pa_valid;
  wire                            pa_ready;
  wire                            pa_abort;
  wire                            pa_killed;
  wire                            pa_final;
  wire [             RB_CH_W-1:0] pa_ch;
  wire [            RB_TAG_W-1:0] pa_tag;
  wire [        RB_MSG_IDX_W-1:0] pa_msg_idx;
  wire [        RB_MSG_IDX_W-1:0] pa_count;
  wire [                     1:0] pa_rate;
  wire                            pa_spare;
  wire [         RB_MSG_BITS-1:0] pa_bits;
  wire                            pa_crc_ok;
  wire [                    31:0] pa_crc_value;
  wire [           RB_BERR_W-1:0] pa_bit_errors;
  wire                            pa_lock;
  wire                            pa_alarm;
  wire [           RB_TIME_W-1:0] pa_time;
  wire [           RB_FREQ_W-1:0] pa_freq;
  wire [            RB_SNR_W-1:0] pa_snr;
  wire [           RB_BSEQ_W-1:0] pa_bseq;
  wire                            pa_alarm_set;
  wire [             RB_CH_W-1:0] pa_alarm_ch;
  wire [           RB_NUM_CH-1:0] pa_busy;

  // records
  wire [     RB_RING_IDX_W-1:0] rc_ring_prod;
  wire [     RB_RING_IDX_W-1:0] rc_ring_fail_slot;
  wire [     RB_RING_IDX_W-1:0] rc_ring_fail_later;
  wire [     RB_RING_IDX_W-1:0] rc_ring_rsvd;
  wire                            rc_ring_idle;
  wire                            rc_ring_stopped;
  wire                            rc_published;
  wire                            rc_axi_err;
  wire                            rc_drop;
  wire [           RB_NUM_CH-1:0] rc_busy;

  // statistics events
  wire [            ST_PORTS-1:0] st_valid;
  wire [    ST_PORTS*RB_CH_W-1:0] st_ch;
  wire [ ST_PORTS*RB_ST_ID_W-1:0] st_id;
  wire [ST_PORTS*RB_ST_INC_W-1:0] st_inc;

  // reset release
  rb_rst_sync u_rst_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n_o(rst_sync_n)
  );

  // lane 0 front end
  rb_lane #(
      .LANE(0)
  ) u_lane0 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .s_axis_tvalid (s0_axis_tvalid),
      .s_axis_tready (s0_axis_tready),
      .s_axis_tdata  (s0_axis_tdata),
      .s_axis_tuser  (s0_axis_tuser),
      .station_time_i(station_time),
      .rg_ch_enable_i(rg_ch_enable[0+:RB_LANE_CH]),
      .rg_ch_start_i (rg_ch_start[0+:RB_LANE_CH]),
      .rg_ch_epoch_i (rg_ch_epoch[0+:RB_LANE_CH*RB_EPOCH_W]),
      .rg_ch_step_i  (rg_ch_step[0+:RB_LANE_CH*32]),
      .rg_uw_i       (rg_uw),
      .rg_det_thr_i  (rg_det_thr),
      .rg_det_floor_i(rg_det_floor),
      .rg_hdr_thr_i  (rg_hdr_thr),
      .rg_tim_loop_i (rg_tim_loop),
      .rg_car_loop_i (rg_car_loop),
      .rg_agc_i      (rg_agc),
      .rg_lock_thr_i (rg_lock_thr),
      .rg_punct23_i  (rg_punct23),
      .rg_punct34_i  (rg_punct34),
      .ln_bd_valid_o (ln_bd_valid[0]),
      .ln_bd_ch_o    (ln_bd_ch[0+:RB_LCH_W]),
      .ln_bd_tag_o   (ln_bd_tag[0+:RB_TAG_W]),
      .ln_bd_start_o (ln_bd_start[0+:RB_BUF_PTR_W]),
      .ln_bd_count_o (ln_bd_count[0+:3]),
      .ln_tk_valid_o (ln_tk_valid[0]),
      .ln_tk_ch_o    (ln_tk_ch[0+:RB_LCH_W]),
      .ln_tk_tag_o   (ln_tk_tag[0+:RB_TAG_W]),
      .ln_tk_final_o (ln_tk_final[0]),
      .ln_ab_valid_o (ln_ab_valid[0]),
      .ln_ab_ch_o    (ln_ab_ch[0+:RB_LCH_W]),
      .ln_ab_tag_o   (ln_ab_tag[0+:RB_TAG_W]),
      .ln_ab_resume_o(ln_ab_resume[0+:RB_BUF_PTR_W]),
      .dc_rd_req_i   (dc_rd_req[0]),
      .dc_rd_ch_i    (dc_rd_ch[0+:RB_LCH_W]),
      .dc_rd_addr_i  (dc_rd_addr[0+:RB_BUF_WADDR_W]),
      .ln_rd_gnt_o   (ln_rd_gnt[0]),
      .ln_rd_valid_o (ln_rd_valid[0]),
      .ln_rd_data_o  (ln_rd_data[0+:RB_BUF_WORD_W]),
      .dc_free_valid_i(dc_free_valid[0]),
      .dc_free_ch_i  (dc_free_ch[0+:RB_LCH_W]),
      .dc_free_ptr_i (dc_free_ptr[0+:RB_BUF_PTR_W]),
      .ln_bi_valid_o (ln_bi_valid[0]),
      .ln_bi_ch_o    (ln_bi_ch[0+:RB_LCH_W]),
      .ln_bi_tag_o   (ln_bi_tag[0+:RB_TAG_W]),
      .ln_bi_time_o  (ln_bi_time[0+:RB_TIME_W]),
      .ln_bi_freq_o  (ln_bi_freq[0+:RB_FREQ_W]),
      .ln_bi_snr_o   (ln_bi_snr[0+:RB_SNR_W]),
      .ln_bi_lock_o  (ln_bi_lock[0]),
      .ln_bi_spare_o (ln_bi_spare[0]),
      .ln_bi_rate_o  (ln_bi_rate[0+:2]),
      .ln_bi_count_o (ln_bi_count[0+:3]),
      .ln_bi_bseq_o  (ln_bi_bseq[0+:RB_BSEQ_W]),
      .ln_st_valid_o (st_valid[0+:2]),
      .ln_st_ch_o    (st_ch[0+:2*RB_CH_W]),
      .ln_st_id_o    (st_id[0+:2*RB_ST_ID_W]),
      .ln_st_inc_o   (st_inc[0+:2*RB_ST_INC_W]),
      .ln_lane_err_o (ln_lane_err[0]),
      .ln_hdr_err_o  (ln_hdr_err[0]),
      .ln_overflow_o (ln_overflow[0]),
      .ln_busy_o     (ln_busy[0+:RB_LANE_CH])
  );

  // lane 1 front end
  rb_lane #(
      .LANE(1)
  ) u_lane1 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .s_axis_tvalid (s1_axis_tvalid),
      .s_axis_tready (s1_axis_tready),
      .s_axis_tdata  (s1_axis_tdata),
      .s_axis_tuser  (s1_axis_tuser),
      .station_time_i(station_time),
      .rg_ch_enable_i(rg_ch_enable[RB_LANE_CH+:RB_LANE_CH]),
      .rg_ch_start_i (rg_ch_start[RB_LANE_CH+:RB_LANE_CH]),
      .rg_ch_epoch_i (rg_ch_epoch[RB_LANE_CH*RB_EPOCH_W+:RB_LANE_CH*RB_EPOCH_W]),
      .rg_ch_step_i  (rg_ch_step[RB_LANE_CH*32+:RB_LANE_CH*32]),
      .rg_uw_i       (rg_uw),
      .rg_det_thr_i  (rg_det_thr),
      .rg_det_floor_i(rg_det_floor),
      .rg_hdr_thr_i  (rg_hdr_thr),
      .rg_tim_loop_i (rg_tim_loop),
      .rg_car_loop_i (rg_car_loop),
      .rg_agc_i      (rg_agc),
      .rg_lock_thr_i (rg_lock_thr),
      .rg_punct23_i  (rg_punct23),
      .rg_punct34_i  (rg_punct34),
      .ln_bd_valid_o (ln_bd_valid[1]),
      .ln_bd_ch_o    (ln_bd_ch[RB_LCH_W+:RB_LCH_W]),
      .ln_bd_tag_o   (ln_bd_tag[RB_TAG_W+:RB_TAG_W]),
      .ln_bd_start_o (ln_bd_start[RB_BUF_PTR_W+:RB_BUF_PTR_W]),
      .ln_bd_count_o (ln_bd_count[3+:3]),
      .ln_tk_valid_o (ln_tk_valid[1]),
      .ln_tk_ch_o    (ln_tk_ch[RB_LCH_W+:RB_LCH_W]),
      .ln_tk_tag_o   (ln_tk_tag[RB_TAG_W+:RB_TAG_W]),
      .ln_tk_final_o (ln_tk_final[1]),
      .ln_ab_valid_o (ln_ab_valid[1]),
      .ln_ab_ch_o    (ln_ab_ch[RB_LCH_W+:RB_LCH_W]),
      .ln_ab_tag_o   (ln_ab_tag[RB_TAG_W+:RB_TAG_W]),
      .ln_ab_resume_o(ln_ab_resume[RB_BUF_PTR_W+:RB_BUF_PTR_W]),
      .dc_rd_req_i   (dc_rd_req[1]),
      .dc_rd_ch_i    (dc_rd_ch[RB_LCH_W+:RB_LCH_W]),
      .dc_rd_addr_i  (dc_rd_addr[RB_BUF_WADDR_W+:RB_BUF_WADDR_W]),
      .ln_rd_gnt_o   (ln_rd_gnt[1]),
      .ln_rd_valid_o (ln_rd_valid[1]),
      .ln_rd_data_o  (ln_rd_data[RB_BUF_WORD_W+:RB_BUF_WORD_W]),
      .dc_free_valid_i(dc_free_valid[1]),
      .dc_free_ch_i  (dc_free_ch[RB_LCH_W+:RB_LCH_W]),
      .dc_free_ptr_i (dc_free_ptr[RB_BUF_PTR_W+:RB_BUF_PTR_W]),
      .ln_bi_valid_o (ln_bi_valid[1]),
      .ln_bi_ch_o    (ln_bi_ch[RB_LCH_W+:RB_LCH_W]),
      .ln_bi_tag_o   (ln_bi_tag[RB_TAG_W+:RB_TAG_W]),
      .ln_bi_time_o  (ln_bi_time[RB_TIME_W+:RB_TIME_W]),
      .ln_bi_freq_o  (ln_bi_freq[RB_FREQ_W+:RB_FREQ_W]),
      .ln_bi_snr_o   (ln_bi_snr[RB_SNR_W+:RB_SNR_W]),
      .ln_bi_lock_o  (ln_bi_lock[1]),
      .ln_bi_spare_o (ln_bi_spare[1]),
      .ln_bi_rate_o  (ln_bi_rate[2+:2]),
      .ln_bi_count_o (ln_bi_count[3+:3]),
      .ln_bi_bseq_o  (ln_bi_bseq[RB_BSEQ_W+:RB_BSEQ_W]),
      .ln_st_valid_o (st_valid[2+:2]),
      .ln_st_ch_o    (st_ch[2*RB_CH_W+:2*RB_CH_W]),
      .ln_st_id_o    (st_id[2*RB_ST_ID_W+:2*RB_ST_ID_W]),
      .ln_st_inc_o   (st_inc[2*RB_ST_INC_W+:2*RB_ST_INC_W]),
      .ln_lane_err_o (ln_lane_err[1]),
      .ln_hdr_err_o  (ln_hdr_err[1]),
      .ln_overflow_o (ln_overflow[1]),
      .ln_busy_o     (ln_busy[RB_LANE_CH+:RB_LANE_CH])
  );

  // decoder pool
  rb_dec u_dec (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rg_ch_enable_i (rg_ch_enable),
      .rg_ch_start_i  (rg_ch_start),
      .ln_bd_valid_i  (ln_bd_valid),
      .ln_bd_ch_i     (ln_bd_ch),
      .ln_bd_tag_i    (ln_bd_tag),
      .ln_bd_start_i  (ln_bd_start),
      .ln_bd_count_i  (ln_bd_count),
      .ln_tk_valid_i  (ln_tk_valid),
      .ln_tk_ch_i     (ln_tk_ch),
      .ln_tk_tag_i    (ln_tk_tag),
      .ln_tk_final_i  (ln_tk_final),
      .ln_ab_valid_i  (ln_ab_valid),
      .ln_ab_ch_i     (ln_ab_ch),
      .ln_ab_tag_i    (ln_ab_tag),
      .ln_ab_resume_i (ln_ab_resume),
      .dc_rd_req_o    (dc_rd_req),
      .dc_rd_ch_o     (dc_rd_ch),
      .dc_rd_addr_o   (dc_rd_addr),
      .ln_rd_gnt_i    (ln_rd_gnt),
      .ln_rd_valid_i  (ln_rd_valid),
      .ln_rd_data_i   (ln_rd_data),
      .dc_free_valid_o(dc_free_valid),
      .dc_free_ch_o   (dc_free_ch),
      .dc_free_ptr_o  (dc_free_ptr),
      .dc_valid_o     (dc_valid),
      .dc_ready_i     (dc_ready),
      .dc_first_o     (dc_first),
      .dc_last_o      (dc_last),
      .dc_abort_o     (dc_abort),
      .dc_killed_o    (dc_killed),
      .dc_final_o     (dc_final),
      .dc_ch_o        (dc_ch),
      .dc_tag_o       (dc_tag),
      .dc_msg_idx_o   (dc_msg_idx),
      .dc_byte_o      (dc_byte),
      .dc_hard_o      (dc_hard),
      .dc_kept_o      (dc_kept),
      .dc_prev_o      (dc_prev),
      .dc_st_valid_o  (st_valid[4]),
      .dc_st_ch_o     (st_ch[4*RB_CH_W+:RB_CH_W]),
      .dc_st_id_o     (st_id[4*RB_ST_ID_W+:RB_ST_ID_W]),
      .dc_st_inc_o    (st_inc[4*RB_ST_INC_W+:RB_ST_INC_W]),
      .dc_busy_o      (dc_busy)
  );

  // parity and integrity
  rb_par u_par (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rg_ch_enable_i (rg_ch_enable),
      .rg_ch_start_i  (rg_ch_start),
      .rg_ch_alarm_i  (rg_ch_alarm),
      .rg_alarm_i     (rg_alarm),
      .rg_crc_poly_i  (rg_crc_poly),
      .rg_crc_degree_i(rg_crc_degree),
      .rg_crc_reflect_i(rg_crc_reflect),
      .rg_crc_init_i  (rg_crc_init),
      .rg_crc_xorout_i(rg_crc_xorout),
      .ln_bi_valid_i  (ln_bi_valid),
      .ln_bi_ch_i     (ln_bi_ch),
      .ln_bi_tag_i    (ln_bi_tag),
      .ln_bi_time_i   (ln_bi_time),
      .ln_bi_freq_i   (ln_bi_freq),
      .ln_bi_snr_i    (ln_bi_snr),
      .ln_bi_lock_i   (ln_bi_lock),
      .ln_bi_spare_i  (ln_bi_spare),
      .ln_bi_rate_i   (ln_bi_rate),
      .ln_bi_count_i  (ln_bi_count),
      .ln_bi_bseq_i   (ln_bi_bseq),
      .dc_valid_i     (dc_valid),
      .dc_ready_o     (dc_ready),
      .dc_first_i     (dc_first),
      .dc_last_i      (dc_last),
      .dc_abort_i     (dc_abort),
      .dc_killed_i    (dc_killed),
      .dc_final_i     (dc_final),
      .dc_ch_i        (dc_ch),
      .dc_tag_i       (dc_tag),
      .dc_msg_idx_i   (dc_msg_idx),
      .dc_byte_i      (dc_byte),
      .dc_hard_i      (dc_hard),
      .dc_kept_i      (dc_kept),
      .dc_prev_i      (dc_prev),
      .pa_valid_o     (pa_valid),
      .pa_ready_i     (pa_ready),
      .pa_abort_o     (pa_abort),
      .pa_killed_o    (pa_killed),
      .pa_final_o     (pa_final),
      .pa_ch_o        (pa_ch),
      .pa_tag_o       (pa_tag),
      .pa_msg_idx_o   (pa_msg_idx),
      .pa_count_o     (pa_count),
      .pa_rate_o      (pa_rate),
      .pa_spare_o     (pa_spare),
      .pa_bits_o      (pa_bits),
      .pa_crc_ok_o    (pa_crc_ok),
      .pa_crc_value_o (pa_crc_value),
      .pa_bit_errors_o(pa_bit_errors),
      .pa_lock_o      (pa_lock),
      .pa_alarm_o     (pa_alarm),
      .pa_time_o      (pa_time),
      .pa_freq_o      (pa_freq),
      .pa_snr_o       (pa_snr),
      .pa_bseq_o      (pa_bseq),
      .pa_alarm_set_o (pa_alarm_set),
      .pa_alarm_ch_o  (pa_alarm_ch),
      .pa_st_valid_o  (st_valid[5+:3]),
      .pa_st_ch_o     (st_ch[5*RB_CH_W+:3*RB_CH_W]),
      .pa_st_id_o     (st_id[5*RB_ST_ID_W+:3*RB_ST_ID_W]),
      .pa_st_inc_o    (st_inc[5*RB_ST_INC_W+:3*RB_ST_INC_W]),
      .pa_busy_o      (pa_busy)
  );

  // records and ring
  rb_rec u_rec (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rg_ch_enable_i    (rg_ch_enable),
      .rg_ring_base_i    (rg_ring_base),
      .rg_ring_size_i    (rg_ring_size),
      .rg_ring_enable_i  (rg_ring_enable),
      .rg_ring_start_i   (rg_ring_start),
      .rg_ring_cons_i    (rg_ring_cons),
      .pa_valid_i        (pa_valid),
      .pa_ready_o        (pa_ready),
      .pa_abort_i        (pa_abort),
      .pa_killed_i       (pa_killed),
      .pa_final_i        (pa_final),
      .pa_ch_i           (pa_ch),
      .pa_tag_i          (pa_tag),
      .pa_msg_idx_i      (pa_msg_idx),
      .pa_count_i        (pa_count),
      .pa_rate_i         (pa_rate),
      .pa_spare_i        (pa_spare),
      .pa_bits_i         (pa_bits),
      .pa_crc_ok_i       (pa_crc_ok),
      .pa_crc_value_i    (pa_crc_value),
      .pa_bit_errors_i   (pa_bit_errors),
      .pa_lock_i         (pa_lock),
      .pa_alarm_i        (pa_alarm),
      .pa_time_i         (pa_time),
      .pa_freq_i         (pa_freq),
      .pa_snr_i          (pa_snr),
      .pa_bseq_i         (pa_bseq),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .rc_ring_prod_o    (rc_ring_prod),
      .rc_ring_fail_slot_o(rc_ring_fail_slot),
      .rc_ring_fail_later_o(rc_ring_fail_later),
      .rc_ring_rsvd_o    (rc_ring_rsvd),
      .rc_ring_idle_o    (rc_ring_idle),
      .rc_ring_stopped_o (rc_ring_stopped),
      .rc_published_o    (rc_published),
      .rc_axi_err_o      (rc_axi_err),
      .rc_drop_o         (rc_drop),
      .rc_st_valid_o     (st_valid[8]),
      .rc_st_ch_o        (st_ch[8*RB_CH_W+:RB_CH_W]),
      .rc_st_id_o        (st_id[8*RB_ST_ID_W+:RB_ST_ID_W]),
      .rc_st_inc_o       (st_inc[8*RB_ST_INC_W+:RB_ST_INC_W]),
      .rc_busy_o         (rc_busy)
  );

  // registers, statistics and interrupts
  rb_reg #(
      .ST_PORTS(ST_PORTS)
  ) u_reg (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq_o               (irq),
      .rg_ch_enable_o      (rg_ch_enable),
      .rg_ch_start_o       (rg_ch_start),
      .rg_ch_epoch_o       (rg_ch_epoch),
      .rg_ch_step_o        (rg_ch_step),
      .rg_ch_alarm_o       (rg_ch_alarm),
      .rg_alarm_o          (rg_alarm),
      .rg_uw_o             (rg_uw),
      .rg_det_thr_o        (rg_det_thr),
      .rg_det_floor_o      (rg_det_floor),
      .rg_hdr_thr_o        (rg_hdr_thr),
      .rg_tim_loop_o       (rg_tim_loop),
      .rg_car_loop_o       (rg_car_loop),
      .rg_agc_o            (rg_agc),
      .rg_lock_thr_o       (rg_lock_thr),
      .rg_punct23_o        (rg_punct23),
      .rg_punct34_o        (rg_punct34),
      .rg_crc_poly_o       (rg_crc_poly),
      .rg_crc_degree_o     (rg_crc_degree),
      .rg_crc_reflect_o    (rg_crc_reflect),
      .rg_crc_init_o       (rg_crc_init),
      .rg_crc_xorout_o     (rg_crc_xorout),
      .rg_ring_base_o      (rg_ring_base),
      .rg_ring_size_o      (rg_ring_size),
      .rg_ring_enable_o    (rg_ring_enable),
      .rg_ring_start_o     (rg_ring_start),
      .rg_ring_cons_o      (rg_ring_cons),
      .rc_ring_prod_i      (rc_ring_prod),
      .rc_ring_fail_slot_i (rc_ring_fail_slot),
      .rc_ring_fail_later_i(rc_ring_fail_later),
      .rc_ring_rsvd_i      (rc_ring_rsvd),
      .rc_ring_idle_i      (rc_ring_idle),
      .rc_ring_stopped_i   (rc_ring_stopped),
      .rc_published_i      (rc_published),
      .rc_axi_err_i        (rc_axi_err),
      .rc_drop_i           (rc_drop),
      .ln_lane_err_i       (ln_lane_err),
      .ln_hdr_err_i        (ln_hdr_err),
      .ln_overflow_i       (ln_overflow),
      .pa_alarm_set_i      (pa_alarm_set),
      .pa_alarm_ch_i       (pa_alarm_ch),
      .busy_i              (ln_busy | dc_busy | pa_busy | rc_busy),
      .st_valid_i          (st_valid),
      .st_ch_i             (st_ch),
      .st_id_i             (st_id),
      .st_inc_i            (st_inc)
  );

endmodule
