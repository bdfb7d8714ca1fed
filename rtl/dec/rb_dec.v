// Decoder pool
module rb_dec (
    input  wire clk,
    input  wire rst_n,
    input  wire [63:0] rg_ch_enable_i,
    input  wire [63:0] rg_ch_start_i,
    input  wire [1:0] ln_bd_valid_i,
    input  wire [9:0] ln_bd_ch_i,
    input  wire [7:0] ln_bd_tag_i,
    input  wire [21:0] ln_bd_start_i,
    input  wire [5:0] ln_bd_count_i,
    input  wire [1:0] ln_tk_valid_i,
    input  wire [9:0] ln_tk_ch_i,
    input  wire [7:0] ln_tk_tag_i,
    input  wire [1:0] ln_tk_final_i,
    input  wire [1:0] ln_ab_valid_i,
    input  wire [9:0] ln_ab_ch_i,
    input  wire [7:0] ln_ab_tag_i,
    input  wire [21:0] ln_ab_resume_i,
    output wire [1:0] dc_rd_req_o,
    output wire [9:0] dc_rd_ch_o,
    output wire [15:0] dc_rd_addr_o,
    input  wire [1:0] ln_rd_gnt_i,
    input  wire [1:0] ln_rd_valid_i,
    input  wire [63:0] ln_rd_data_i,
    output wire [1:0] dc_free_valid_o,
    output wire [9:0] dc_free_ch_o,
    output wire [21:0] dc_free_ptr_o,
    output wire dc_valid_o,
    input  wire dc_ready_i,
    output wire dc_first_o,
    output wire dc_last_o,
    output wire dc_abort_o,
    output wire [5:0] dc_ch_o,
    output wire [3:0] dc_tag_o,
    output wire [2:0] dc_msg_idx_o,
    output wire [7:0] dc_byte_o,
    output wire [15:0] dc_hard_o,
    output wire [15:0] dc_kept_o,
    output wire [5:0] dc_prev_o,
    output wire dc_st_valid_o,
    output wire [5:0] dc_st_ch_o,
    output wire [3:0] dc_st_id_o,
    output wire [15:0] dc_st_inc_o,
    output wire [63:0] dc_busy_o
);

  // placeholder until the unit is written
  assign dc_rd_req_o = 0;
  assign dc_rd_ch_o = 0;
  assign dc_rd_addr_o = 0;
  assign dc_free_valid_o = 0;
  assign dc_free_ch_o = 0;
  assign dc_free_ptr_o = 0;
  assign dc_valid_o = 0;
  assign dc_first_o = 0;
  assign dc_last_o = 0;
  assign dc_abort_o = 0;
  assign dc_ch_o = 0;
  assign dc_tag_o = 0;
  assign dc_msg_idx_o = 0;
  assign dc_byte_o = 0;
  assign dc_hard_o = 0;
  assign dc_kept_o = 0;
  assign dc_prev_o = 0;
  assign dc_st_valid_o = 0;
  assign dc_st_ch_o = 0;
  assign dc_st_id_o = 0;
  assign dc_st_inc_o = 0;
  assign dc_busy_o = 0;

endmodule
