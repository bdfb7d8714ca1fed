// Parity and integrity
module rb_par (
    input  wire clk,
    input  wire rst_n,
    input  wire [63:0] rg_ch_enable_i,
    input  wire [63:0] rg_ch_start_i,
    input  wire [1023:0] rg_ch_alarm_i,
    input  wire [63:0] rg_alarm_i,
    input  wire [31:0] rg_crc_poly_i,
    input  wire [5:0] rg_crc_degree_i,
    input  wire rg_crc_reflect_i,
    input  wire [31:0] rg_crc_init_i,
    input  wire [31:0] rg_crc_xorout_i,
    input  wire [1:0] ln_bi_valid_i,
    input  wire [9:0] ln_bi_ch_i,
    input  wire [7:0] ln_bi_tag_i,
    input  wire [127:0] ln_bi_time_i,
    input  wire [31:0] ln_bi_freq_i,
    input  wire [31:0] ln_bi_snr_i,
    input  wire [1:0] ln_bi_lock_i,
    input  wire [1:0] ln_bi_spare_i,
    input  wire [3:0] ln_bi_rate_i,
    input  wire [5:0] ln_bi_count_i,
    input  wire [31:0] ln_bi_bseq_i,
    input  wire dc_valid_i,
    output wire dc_ready_o,
    input  wire dc_first_i,
    input  wire dc_last_i,
    input  wire dc_abort_i,
    input  wire [5:0] dc_ch_i,
    input  wire [3:0] dc_tag_i,
    input  wire [2:0] dc_msg_idx_i,
    input  wire [7:0] dc_byte_i,
    input  wire [15:0] dc_hard_i,
    input  wire [15:0] dc_kept_i,
    input  wire [5:0] dc_prev_i,
    output wire pa_valid_o,
    input  wire pa_ready_i,
    output wire pa_abort_o,
    output wire [5:0] pa_ch_o,
    output wire [3:0] pa_tag_o,
    output wire [2:0] pa_msg_idx_o,
    output wire [2:0] pa_count_o,
    output wire [1:0] pa_rate_o,
    output wire pa_spare_o,
    output wire [255:0] pa_bits_o,
    output wire pa_crc_ok_o,
    output wire [31:0] pa_crc_value_o,
    output wire [15:0] pa_bit_errors_o,
    output wire pa_lock_o,
    output wire pa_alarm_o,
    output wire [63:0] pa_time_o,
    output wire [15:0] pa_freq_o,
    output wire [15:0] pa_snr_o,
    output wire [15:0] pa_bseq_o,
    output wire pa_alarm_set_o,
    output wire [5:0] pa_alarm_ch_o,
    output wire [2:0] pa_st_valid_o,
    output wire [17:0] pa_st_ch_o,
    output wire [11:0] pa_st_id_o,
    output wire [47:0] pa_st_inc_o,
    output wire [63:0] pa_busy_o
);

  // placeholder until the unit is written
  assign dc_ready_o = 0;
  assign pa_valid_o = 0;
  assign pa_abort_o = 0;
  assign pa_ch_o = 0;
  assign pa_tag_o = 0;
  assign pa_msg_idx_o = 0;
  assign pa_count_o = 0;
  assign pa_rate_o = 0;
  assign pa_spare_o = 0;
  assign pa_bits_o = 0;
  assign pa_crc_ok_o = 0;
  assign pa_crc_value_o = 0;
  assign pa_bit_errors_o = 0;
  assign pa_lock_o = 0;
  assign pa_alarm_o = 0;
  assign pa_time_o = 0;
  assign pa_freq_o = 0;
  assign pa_snr_o = 0;
  assign pa_bseq_o = 0;
  assign pa_alarm_set_o = 0;
  assign pa_alarm_ch_o = 0;
  assign pa_st_valid_o = 0;
  assign pa_st_ch_o = 0;
  assign pa_st_id_o = 0;
  assign pa_st_inc_o = 0;
  assign pa_busy_o = 0;

endmodule
