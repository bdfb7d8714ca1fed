// Burst detector in its register environment
module rb_mut_det_env (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [31:0]  enable_d,
    input  wire [31:0]  start_d,
    input  wire [63:0]  rg_ch_epoch_i,
    input  wire [63:0]  rg_uw_i,
    input  wire [15:0]  rg_det_thr_i,
    input  wire [15:0]  rg_det_floor_i,
    input  wire [63:0]  station_time_i,
    input  wire         tm_valid_i,
    input  wire [4:0]   tm_ch_i,
    input  wire [1:0]   tm_epoch_i,
    input  wire         tm_phase_i,
    input  wire [15:0]  tm_sym_i,
    input  wire         tm_tseq_i,
    input  wire [11:0]  tm_i_i,
    input  wire [11:0]  tm_q_i,
    input  wire         sp_arm_valid_i,
    input  wire [4:0]   sp_arm_ch_i,
    input  wire         sp_arm_abort_i,
    input  wire [12:0]  sp_arm_len_i,
    output wire         dt_tseed_valid_o,
    output wire [4:0]   dt_tseed_ch_o,
    output wire         dt_tseed_half_o,
    output wire [7:0]   dt_tseed_frac_o,
    output wire         dt_cs_valid_o,
    output wire [4:0]   dt_cs_ch_o,
    output wire [1:0]   dt_cs_epoch_o,
    output wire [15:0]  dt_cs_hdr_sym_o,
    output wire         dt_cs_half_o,
    output wire         dt_cs_tseq_o,
    output wire [15:0]  dt_cs_freq_o,
    output wire [15:0]  dt_cs_phase_o,
    output wire [31:0]  dt_cs_m2_o,
    output wire [47:0]  dt_cs_m4_o,
    output wire [63:0]  dt_cs_time_o,
    output wire [15:0]  dt_cs_bseq_o,
    output wire         dt_st_valid_o,
    output wire [5:0]   dt_st_ch_o,
    output wire [3:0]   dt_st_id_o,
    output wire [15:0]  dt_st_inc_o
);

  // The channel enables and start flags come from flops of the register block, reset with the
  // lane, so no channel is enabled in the first clock after reset.
  reg [31:0] enable_q;
  reg [31:0] start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 32'd0;
      start_q  <= 32'd0;
    end else begin
      enable_q <= enable_d;
      start_q  <= start_d;
    end
  end

  rb_det u_unit (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (enable_q),
      .rg_ch_start_i   (start_q),
      .rg_ch_epoch_i   (rg_ch_epoch_i),
      .rg_uw_i         (rg_uw_i),
      .rg_det_thr_i    (rg_det_thr_i),
      .rg_det_floor_i  (rg_det_floor_i),
      .station_time_i  (station_time_i),
      .tm_valid_i      (tm_valid_i),
      .tm_ch_i         (tm_ch_i),
      .tm_epoch_i      (tm_epoch_i),
      .tm_phase_i      (tm_phase_i),
      .tm_sym_i        (tm_sym_i),
      .tm_tseq_i       (tm_tseq_i),
      .tm_i_i          (tm_i_i),
      .tm_q_i          (tm_q_i),
      .sp_arm_valid_i  (sp_arm_valid_i),
      .sp_arm_ch_i     (sp_arm_ch_i),
      .sp_arm_abort_i  (sp_arm_abort_i),
      .sp_arm_len_i    (sp_arm_len_i),
      .dt_tseed_valid_o(dt_tseed_valid_o),
      .dt_tseed_ch_o   (dt_tseed_ch_o),
      .dt_tseed_half_o (dt_tseed_half_o),
      .dt_tseed_frac_o (dt_tseed_frac_o),
      .dt_cs_valid_o   (dt_cs_valid_o),
      .dt_cs_ch_o      (dt_cs_ch_o),
      .dt_cs_epoch_o   (dt_cs_epoch_o),
      .dt_cs_hdr_sym_o (dt_cs_hdr_sym_o),
      .dt_cs_half_o    (dt_cs_half_o),
      .dt_cs_tseq_o    (dt_cs_tseq_o),
      .dt_cs_freq_o    (dt_cs_freq_o),
      .dt_cs_phase_o   (dt_cs_phase_o),
      .dt_cs_m2_o      (dt_cs_m2_o),
      .dt_cs_m4_o      (dt_cs_m4_o),
      .dt_cs_time_o    (dt_cs_time_o),
      .dt_cs_bseq_o    (dt_cs_bseq_o),
      .dt_st_valid_o   (dt_st_valid_o),
      .dt_st_ch_o      (dt_st_ch_o),
      .dt_st_id_o      (dt_st_id_o),
      .dt_st_inc_o     (dt_st_inc_o)
  );

endmodule
