// Decoder pool
module rb_dec (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] rg_ch_enable_i,
    input  wire [63:0] rg_ch_start_i,
    input  wire [ 1:0] ln_bd_valid_i,
    input  wire [ 9:0] ln_bd_ch_i,
    input  wire [ 7:0] ln_bd_tag_i,
    input  wire [21:0] ln_bd_start_i,
    input  wire [ 5:0] ln_bd_count_i,
    input  wire [ 1:0] ln_tk_valid_i,
    input  wire [ 9:0] ln_tk_ch_i,
    input  wire [ 7:0] ln_tk_tag_i,
    input  wire [ 1:0] ln_tk_final_i,
    input  wire [ 1:0] ln_ab_valid_i,
    input  wire [ 9:0] ln_ab_ch_i,
    input  wire [ 7:0] ln_ab_tag_i,
    input  wire [21:0] ln_ab_resume_i,
    output wire [ 1:0] dc_rd_req_o,
    output wire [ 9:0] dc_rd_ch_o,
    output wire [15:0] dc_rd_addr_o,
    input  wire [ 1:0] ln_rd_gnt_i,
    input  wire [ 1:0] ln_rd_valid_i,
    input  wire [63:0] ln_rd_data_i,
    output wire [ 1:0] dc_free_valid_o,
    output wire [ 9:0] dc_free_ch_o,
    output wire [21:0] dc_free_ptr_o,
    output wire        dc_valid_o,
    input  wire        dc_ready_i,
    output wire        dc_first_o,
    output wire        dc_last_o,
    output wire        dc_abort_o,
    output wire        dc_killed_o,
    output wire        dc_final_o,
    output wire [ 5:0] dc_ch_o,
    output wire [ 3:0] dc_tag_o,
    output wire [ 2:0] dc_msg_idx_o,
    output wire [ 7:0] dc_byte_o,
    output wire [15:0] dc_hard_o,
    output wire [15:0] dc_kept_o,
    output wire [ 5:0] dc_prev_o,
    output wire        dc_st_valid_o,
    output wire [ 5:0] dc_st_ch_o,
    output wire [ 3:0] dc_st_id_o,
    output wire [15:0] dc_st_inc_o,
    output wire [63:0] dc_busy_o
);

  `include "rb_defs.vh"

  localparam IDX_W = 3;
  localparam PEND_W = 9;

  // scheduler issue
  wire                        sc_issue;
  wire                        sc_marker;
  wire [         RB_CH_W-1:0] sc_ch;
  wire [        RB_TAG_W-1:0] sc_tag;
  wire [    RB_MSG_IDX_W-1:0] sc_k;
  wire                        sc_final;
  wire [    RB_BUF_PTR_W-1:0] sc_start;
  wire [    RB_BUF_PTR_W-1:0] sc_resume;
  wire                        sc_nofree;
  wire [       RB_NUM_CH-1:0] sc_busy;
  // Status read only by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        sc_tk_pop;
  wire [         RB_CH_W-1:0] sc_tk_pop_ch;
  wire [RB_NUM_CH*PEND_W-1:0] sc_pend;
  wire [                 7:0] sc_end_count;
  wire [                 8:0] sc_fill_count;
  wire                        sc_tk_lost;
  wire                        sc_bd_lost;
  wire                        ac_wait_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        sc_chunk_ready;
  wire                        sc_marker_ready;

  // fetch stage
  wire                        fe_start;
  wire                        fe_marker;
  wire [         RB_CH_W-1:0] fe_ch;
  wire [   RB_BUF_ADDR_W-3:0] fe_word;
  wire                        fe_final;
  wire                        fe_kill;
  wire                        fe_active;
  wire                        fe_done;
  wire [    RB_BUF_PTR_W-1:0] fe_free_ptr;
  wire                        fe_free_en;
  wire                        pf_req;
  wire                        pf_first;
  wire [           IDX_W-1:0] pf_idx;
  wire                        pf_busy;
  wire                        sw_valid;
  wire [                31:0] sw_data;
  wire                        sw_pop;

  // ACS stage
  wire                        ac_valid;
  wire                        ac_final;
  wire [         RB_CH_W-1:0] ac_ch;
  wire [           IDX_W-1:0] ac_idx;
  wire                        ac_take;
  wire                        ac_bank;
  wire [                 1:0] bank_free;
  wire                        sv_we_even;
  wire                        sv_we_odd;
  wire [                 8:0] sv_addr;
  wire [                63:0] sv_data;
  wire                        hd_we;
  wire [                 5:0] hd_addr;
  wire [                31:0] hd_data;
  wire                        ac_saved;
  wire [           IDX_W-1:0] ac_saved_idx;
  wire                        ac_done;
  wire [           IDX_W-1:0] ac_done_idx;
  wire [                 5:0] ac_best;

  // traceback stage
  wire                        tb_start;
  wire                        tb_final;
  wire                        tb_bank;
  wire [                 5:0] tb_best;
  wire                        tb_busy;
  wire                        tb_release;
  wire                        tb_release_bank;
  wire                        tb_full;
  wire [               255:0] tb_bits;
  wire                        tb_take;

  // output stage
  wire                        ot_valid;
  wire                        ot_marker;
  wire                        ot_killed;
  wire                        ot_final;
  wire [         RB_CH_W-1:0] ot_ch;
  wire [        RB_TAG_W-1:0] ot_tag;
  wire [    RB_MSG_IDX_W-1:0] ot_k;
  wire                        ot_retire;
  wire                        ot_release;
  wire                        ot_release_bank;
  wire [       RB_NUM_CH-1:0] ot_busy;

  // scheduler
  rb_dec_sched #(
      .NCH       (RB_NUM_CH),
      .CH_W      (RB_CH_W),
      .LCH_W     (RB_LCH_W),
      .TAG_W     (RB_TAG_W),
      .CNT_W     (RB_MSG_IDX_W),
      .PTR_W     (RB_BUF_PTR_W),
      .FILL_DEPTH(256),
      .END_DEPTH (128),
      .PEND_W    (PEND_W)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_enable_i      (rg_ch_enable_i),
      .sc_start_i       (rg_ch_start_i),
      .sc_bd_valid_i    (ln_bd_valid_i),
      .sc_bd_ch_i       (ln_bd_ch_i),
      .sc_bd_tag_i      (ln_bd_tag_i),
      .sc_bd_start_i    (ln_bd_start_i),
      .sc_bd_count_i    (ln_bd_count_i),
      .sc_tk_valid_i    (ln_tk_valid_i),
      .sc_tk_ch_i       (ln_tk_ch_i),
      .sc_tk_tag_i      (ln_tk_tag_i),
      .sc_tk_final_i    (ln_tk_final_i),
      .sc_ab_valid_i    (ln_ab_valid_i),
      .sc_ab_ch_i       (ln_ab_ch_i),
      .sc_ab_tag_i      (ln_ab_tag_i),
      .sc_ab_resume_i   (ln_ab_resume_i),
      .sc_chunk_ready_i (sc_chunk_ready),
      .sc_marker_ready_i(sc_marker_ready),
      .sc_issue_o       (sc_issue),
      .sc_marker_o      (sc_marker),
      .sc_ch_o          (sc_ch),
      .sc_tag_o         (sc_tag),
      .sc_k_o           (sc_k),
      .sc_final_o       (sc_final),
      .sc_start_o       (sc_start),
      .sc_resume_o      (sc_resume),
      .sc_nofree_o      (sc_nofree),
      .sc_tk_pop_o      (sc_tk_pop),
      .sc_tk_pop_ch_o   (sc_tk_pop_ch),
      .sc_busy_o        (sc_busy),
      .sc_pend_o        (sc_pend),
      .sc_end_count_o   (sc_end_count),
      .sc_fill_count_o  (sc_fill_count),
      .sc_tk_lost_o     (sc_tk_lost),
      .sc_bd_lost_o     (sc_bd_lost)
  );

  // items in flight and their hazard checks
  rb_dec_flight #(
      .IDX_W(IDX_W)
  ) u_flight (
      .clk              (clk),
      .rst_n            (rst_n),
      .rg_ch_enable_i   (rg_ch_enable_i),
      .sc_issue_i       (sc_issue),
      .sc_marker_i      (sc_marker),
      .sc_ch_i          (sc_ch),
      .sc_tag_i         (sc_tag),
      .sc_k_i           (sc_k),
      .sc_final_i       (sc_final),
      .sc_start_i       (sc_start),
      .sc_resume_i      (sc_resume),
      .sc_nofree_i      (sc_nofree),
      .sc_chunk_ready_o (sc_chunk_ready),
      .sc_marker_ready_o(sc_marker_ready),
      .fe_active_i      (fe_active),
      .fe_done_i        (fe_done),
      .pf_busy_i        (pf_busy),
      .fe_start_o       (fe_start),
      .fe_marker_o      (fe_marker),
      .fe_ch_o          (fe_ch),
      .fe_word_o        (fe_word),
      .fe_final_o       (fe_final),
      .fe_kill_o        (fe_kill),
      .fe_free_en_o     (fe_free_en),
      .fe_free_ptr_o    (fe_free_ptr),
      .pf_req_o         (pf_req),
      .pf_first_o       (pf_first),
      .pf_idx_o         (pf_idx),
      .ac_take_i        (ac_take),
      .ac_bank_i        (ac_bank),
      .ac_saved_i       (ac_saved),
      .ac_saved_idx_i   (ac_saved_idx),
      .ac_done_i        (ac_done),
      .ac_done_idx_i    (ac_done_idx),
      .ac_best_i        (ac_best),
      .ac_valid_o       (ac_valid),
      .ac_final_o       (ac_final),
      .ac_ch_o          (ac_ch),
      .ac_idx_o         (ac_idx),
      .ac_bank_free_o   (bank_free),
      .tb_busy_i        (tb_busy),
      .tb_full_i        (tb_full),
      .tb_release_i     (tb_release),
      .tb_release_bank_i(tb_release_bank),
      .tb_start_o       (tb_start),
      .tb_final_o       (tb_final),
      .tb_bank_o        (tb_bank),
      .tb_best_o        (tb_best),
      .ot_retire_i      (ot_retire),
      .ot_release_i     (ot_release),
      .ot_release_bank_i(ot_release_bank),
      .ot_valid_o       (ot_valid),
      .ot_marker_o      (ot_marker),
      .ot_killed_o      (ot_killed),
      .ot_final_o       (ot_final),
      .ot_ch_o          (ot_ch),
      .ot_tag_o         (ot_tag),
      .ot_k_o           (ot_k),
      .sc_busy_i        (sc_busy),
      .ot_busy_i        (ot_busy),
      .dc_busy_o        (dc_busy_o)
  );

  // soft-word reader
  rb_dec_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .fe_start_i     (fe_start),
      .fe_marker_i    (fe_marker),
      .fe_ch_i        (fe_ch),
      .fe_word_i      (fe_word),
      .fe_final_i     (fe_final),
      .fe_kill_i      (fe_kill),
      .fe_free_en_i   (fe_free_en),
      .fe_free_ptr_i  (fe_free_ptr),
      .fe_active_o    (fe_active),
      .fe_done_o      (fe_done),
      .dc_rd_req_o    (dc_rd_req_o),
      .dc_rd_ch_o     (dc_rd_ch_o),
      .dc_rd_addr_o   (dc_rd_addr_o),
      .ln_rd_gnt_i    (ln_rd_gnt_i),
      .ln_rd_valid_i  (ln_rd_valid_i),
      .ln_rd_data_i   (ln_rd_data_i),
      .sw_valid_o     (sw_valid),
      .sw_data_o      (sw_data),
      .sw_pop_i       (sw_pop),
      .dc_free_valid_o(dc_free_valid_o),
      .dc_free_ch_o   (dc_free_ch_o),
      .dc_free_ptr_o  (dc_free_ptr_o)
  );

  // Ten-bit metrics hold the start offset of 256 plus the spread of about 140 between paths.
  rb_dec_acs #(
      .PM_W (10),
      .IDX_W(IDX_W)
  ) u_acs (
      .clk           (clk),
      .rst_n         (rst_n),
      .ac_valid_i    (ac_valid),
      .ac_final_i    (ac_final),
      .ac_ch_i       (ac_ch),
      .ac_idx_i      (ac_idx),
      .ac_bank_free_i(bank_free),
      .ac_take_o     (ac_take),
      .ac_bank_o     (ac_bank),
      .ac_wait_bank_o(ac_wait_bank),
      .pf_req_i      (pf_req),
      .pf_first_i    (pf_first),
      .pf_ch_i       (fe_ch),
      .pf_idx_i      (pf_idx),
      .pf_busy_o     (pf_busy),
      .sw_valid_i    (sw_valid),
      .sw_data_i     (sw_data),
      .sw_pop_o      (sw_pop),
      .sv_we_even_o  (sv_we_even),
      .sv_we_odd_o   (sv_we_odd),
      .sv_addr_o     (sv_addr),
      .sv_data_o     (sv_data),
      .hd_we_o       (hd_we),
      .hd_addr_o     (hd_addr),
      .hd_data_o     (hd_data),
      .ac_saved_o    (ac_saved),
      .ac_saved_idx_o(ac_saved_idx),
      .ac_done_o     (ac_done),
      .ac_done_idx_o (ac_done_idx),
      .ac_best_o     (ac_best)
  );

  // survivor memory and traceback
  rb_dec_trace u_trace (
      .clk              (clk),
      .rst_n            (rst_n),
      .sv_we_even_i     (sv_we_even),
      .sv_we_odd_i      (sv_we_odd),
      .sv_addr_i        (sv_addr),
      .sv_data_i        (sv_data),
      .tb_start_i       (tb_start),
      .tb_final_i       (tb_final),
      .tb_bank_i        (tb_bank),
      .tb_best_i        (tb_best),
      .tb_busy_o        (tb_busy),
      .tb_release_o     (tb_release),
      .tb_release_bank_o(tb_release_bank),
      .tb_full_o        (tb_full),
      .tb_bits_o        (tb_bits),
      .tb_take_i        (tb_take)
  );

  // message output
  rb_dec_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .rg_ch_enable_i   (rg_ch_enable_i),
      .hd_we_i          (hd_we),
      .hd_addr_i        (hd_addr),
      .hd_data_i        (hd_data),
      .ot_valid_i       (ot_valid),
      .ot_marker_i      (ot_marker),
      .ot_killed_i      (ot_killed),
      .ot_final_i       (ot_final),
      .ot_ch_i          (ot_ch),
      .ot_tag_i         (ot_tag),
      .ot_k_i           (ot_k),
      .ot_retire_o      (ot_retire),
      .ot_release_o     (ot_release),
      .ot_release_bank_o(ot_release_bank),
      .tb_full_i        (tb_full),
      .tb_bits_i        (tb_bits),
      .tb_take_o        (tb_take),
      .dc_valid_o       (dc_valid_o),
      .dc_ready_i       (dc_ready_i),
      .dc_first_o       (dc_first_o),
      .dc_last_o        (dc_last_o),
      .dc_abort_o       (dc_abort_o),
      .dc_killed_o      (dc_killed_o),
      .dc_final_o       (dc_final_o),
      .dc_ch_o          (dc_ch_o),
      .dc_tag_o         (dc_tag_o),
      .dc_msg_idx_o     (dc_msg_idx_o),
      .dc_byte_o        (dc_byte_o),
      .dc_hard_o        (dc_hard_o),
      .dc_kept_o        (dc_kept_o),
      .dc_prev_o        (dc_prev_o),
      .dc_st_valid_o    (dc_st_valid_o),
      .dc_st_ch_o       (dc_st_ch_o),
      .dc_st_id_o       (dc_st_id_o),
      .dc_st_inc_o      (dc_st_inc_o),
      .ot_busy_o        (ot_busy)
  );

endmodule
