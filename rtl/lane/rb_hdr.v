// Header and soft path
module rb_hdr #(
    parameter LANE = 0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [7:0] rg_hdr_thr_i,
    input  wire [19:0] rg_punct23_i,
    input  wire [19:0] rg_punct34_i,
    input  wire cr_valid_i,
    input  wire [4:0] cr_ch_i,
    input  wire [1:0] cr_epoch_i,
    input  wire [12:0] cr_pos_i,
    input  wire [11:0] cr_soft_i,
    input  wire cr_lock_i,
    input  wire [31:0] cr_m2_i,
    input  wire [47:0] cr_m4_i,
    input  wire [63:0] cr_time_i,
    input  wire [15:0] cr_freq_i,
    input  wire [15:0] cr_bseq_i,
    output wire sp_arm_valid_o,
    output wire [4:0] sp_arm_ch_o,
    output wire sp_arm_abort_o,
    output wire [12:0] sp_arm_len_o,
    output wire sp_wr_valid_o,
    output wire [4:0] sp_wr_ch_o,
    output wire [7:0] sp_wr_addr_o,
    output wire [31:0] sp_wr_data_o,
    output wire sp_tk_valid_o,
    output wire [4:0] sp_tk_ch_o,
    output wire [3:0] sp_tk_tag_o,
    output wire sp_tk_final_o,
    output wire sp_bd_valid_o,
    output wire [4:0] sp_bd_ch_o,
    output wire [3:0] sp_bd_tag_o,
    output wire [10:0] sp_bd_start_o,
    output wire [2:0] sp_bd_count_o,
    output wire sp_ab_valid_o,
    output wire [4:0] sp_ab_ch_o,
    output wire [3:0] sp_ab_tag_o,
    output wire [10:0] sp_ab_resume_o,
    input  wire dc_free_valid_i,
    input  wire [4:0] dc_free_ch_i,
    input  wire [10:0] dc_free_ptr_i,
    output wire sp_bi_valid_o,
    output wire [4:0] sp_bi_ch_o,
    output wire [3:0] sp_bi_tag_o,
    output wire [63:0] sp_bi_time_o,
    output wire [15:0] sp_bi_freq_o,
    output wire [15:0] sp_bi_snr_o,
    output wire sp_bi_lock_o,
    output wire sp_bi_spare_o,
    output wire [1:0] sp_bi_rate_o,
    output wire [2:0] sp_bi_count_o,
    output wire [15:0] sp_bi_bseq_o,
    output wire sp_st_valid_o,
    output wire [5:0] sp_st_ch_o,
    output wire [3:0] sp_st_id_o,
    output wire [15:0] sp_st_inc_o,
    output wire sp_hdr_err_o,
    output wire sp_overflow_o,
    output wire [31:0] sp_busy_o
);

  // placeholder until the unit is written
  assign sp_arm_valid_o = 0;
  assign sp_arm_ch_o = 0;
  assign sp_arm_abort_o = 0;
  assign sp_arm_len_o = 0;
  assign sp_wr_valid_o = 0;
  assign sp_wr_ch_o = 0;
  assign sp_wr_addr_o = 0;
  assign sp_wr_data_o = 0;
  assign sp_tk_valid_o = 0;
  assign sp_tk_ch_o = 0;
  assign sp_tk_tag_o = 0;
  assign sp_tk_final_o = 0;
  assign sp_bd_valid_o = 0;
  assign sp_bd_ch_o = 0;
  assign sp_bd_tag_o = 0;
  assign sp_bd_start_o = 0;
  assign sp_bd_count_o = 0;
  assign sp_ab_valid_o = 0;
  assign sp_ab_ch_o = 0;
  assign sp_ab_tag_o = 0;
  assign sp_ab_resume_o = 0;
  assign sp_bi_valid_o = 0;
  assign sp_bi_ch_o = 0;
  assign sp_bi_tag_o = 0;
  assign sp_bi_time_o = 0;
  assign sp_bi_freq_o = 0;
  assign sp_bi_snr_o = 0;
  assign sp_bi_lock_o = 0;
  assign sp_bi_spare_o = 0;
  assign sp_bi_rate_o = 0;
  assign sp_bi_count_o = 0;
  assign sp_bi_bseq_o = 0;
  assign sp_st_valid_o = 0;
  assign sp_st_ch_o = 0;
  assign sp_st_id_o = 0;
  assign sp_st_inc_o = 0;
  assign sp_hdr_err_o = 0;
  assign sp_overflow_o = 0;
  assign sp_busy_o = 0;

endmodule
