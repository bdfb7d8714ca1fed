// Carrier loop
module rb_car (
    input  wire clk,
    input  wire rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [31:0] rg_car_loop_i,
    input  wire [15:0] rg_lock_thr_i,
    input  wire tm_valid_i,
    input  wire [4:0] tm_ch_i,
    input  wire [1:0] tm_epoch_i,
    input  wire tm_phase_i,
    input  wire [15:0] tm_sym_i,
    input  wire tm_tseq_i,
    input  wire [11:0] tm_i_i,
    input  wire [11:0] tm_q_i,
    input  wire dt_cs_valid_i,
    input  wire [4:0] dt_cs_ch_i,
    input  wire [1:0] dt_cs_epoch_i,
    input  wire [15:0] dt_cs_hdr_sym_i,
    input  wire dt_cs_half_i,
    input  wire dt_cs_tseq_i,
    input  wire [15:0] dt_cs_freq_i,
    input  wire [15:0] dt_cs_phase_i,
    input  wire [31:0] dt_cs_m2_i,
    input  wire [47:0] dt_cs_m4_i,
    input  wire [63:0] dt_cs_time_i,
    input  wire [15:0] dt_cs_bseq_i,
    output wire cr_valid_o,
    output wire [4:0] cr_ch_o,
    output wire [1:0] cr_epoch_o,
    output wire [12:0] cr_pos_o,
    output wire [11:0] cr_soft_o,
    output wire cr_lock_o,
    output wire [31:0] cr_m2_o,
    output wire [47:0] cr_m4_o,
    output wire [63:0] cr_time_o,
    output wire [15:0] cr_freq_o,
    output wire [15:0] cr_bseq_o
);

  // placeholder until the unit is written
  assign cr_valid_o = 0;
  assign cr_ch_o = 0;
  assign cr_epoch_o = 0;
  assign cr_pos_o = 0;
  assign cr_soft_o = 0;
  assign cr_lock_o = 0;
  assign cr_m2_o = 0;
  assign cr_m4_o = 0;
  assign cr_time_o = 0;
  assign cr_freq_o = 0;
  assign cr_bseq_o = 0;

endmodule
