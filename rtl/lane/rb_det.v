// Burst detector
module rb_det #(
    parameter LANE = 0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [63:0] rg_uw_i,
    input  wire [15:0] rg_det_thr_i,
    input  wire [63:0] station_time_i,
    input  wire tm_valid_i,
    input  wire [4:0] tm_ch_i,
    input  wire [1:0] tm_epoch_i,
    input  wire tm_phase_i,
    input  wire [15:0] tm_sym_i,
    input  wire tm_tseq_i,
    input  wire [11:0] tm_i_i,
    input  wire [11:0] tm_q_i,
    input  wire sp_arm_valid_i,
    input  wire [4:0] sp_arm_ch_i,
    input  wire sp_arm_abort_i,
    input  wire [12:0] sp_arm_len_i,
    output wire dt_tseed_valid_o,
    output wire [4:0] dt_tseed_ch_o,
    output wire dt_tseed_half_o,
    output wire [7:0] dt_tseed_frac_o,
    output wire dt_cs_valid_o,
    output wire [4:0] dt_cs_ch_o,
    output wire [1:0] dt_cs_epoch_o,
    output wire [15:0] dt_cs_hdr_sym_o,
    output wire dt_cs_half_o,
    output wire dt_cs_tseq_o,
    output wire [15:0] dt_cs_freq_o,
    output wire [15:0] dt_cs_phase_o,
    output wire [31:0] dt_cs_m2_o,
    output wire [47:0] dt_cs_m4_o,
    output wire [63:0] dt_cs_time_o,
    output wire [15:0] dt_cs_bseq_o,
    output wire dt_st_valid_o,
    output wire [5:0] dt_st_ch_o,
    output wire [3:0] dt_st_id_o,
    output wire [15:0] dt_st_inc_o
);

  // placeholder until the unit is written
  assign dt_tseed_valid_o = 0;
  assign dt_tseed_ch_o = 0;
  assign dt_tseed_half_o = 0;
  assign dt_tseed_frac_o = 0;
  assign dt_cs_valid_o = 0;
  assign dt_cs_ch_o = 0;
  assign dt_cs_epoch_o = 0;
  assign dt_cs_hdr_sym_o = 0;
  assign dt_cs_half_o = 0;
  assign dt_cs_tseq_o = 0;
  assign dt_cs_freq_o = 0;
  assign dt_cs_phase_o = 0;
  assign dt_cs_m2_o = 0;
  assign dt_cs_m4_o = 0;
  assign dt_cs_time_o = 0;
  assign dt_cs_bseq_o = 0;
  assign dt_st_valid_o = 0;
  assign dt_st_ch_o = 0;
  assign dt_st_id_o = 0;
  assign dt_st_inc_o = 0;

endmodule
