// Burst detector
module rb_det #(
    parameter LANE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] rg_ch_enable_i,
    input wire [31:0] rg_ch_start_i,
    input wire [63:0] rg_ch_epoch_i,
    input wire [63:0] rg_uw_i,
    input wire [15:0] rg_det_thr_i,
    input wire [15:0] rg_det_floor_i,
    input wire [63:0] station_time_i,
    input wire tm_valid_i,
    input wire [4:0] tm_ch_i,
    input wire [1:0] tm_epoch_i,
    input wire tm_phase_i,
    input wire [15:0] tm_sym_i,
    input wire tm_tseq_i,
    input wire [11:0] tm_i_i,
    input wire [11:0] tm_q_i,
    input wire sp_arm_valid_i,
    input wire [4:0] sp_arm_ch_i,
    input wire sp_arm_abort_i,
    input wire [12:0] sp_arm_len_i,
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

  `include "rb_defs.vh"

  // pipeline stages: CORDIC input, context read of the peak pick
  localparam CORDIC_IN = 5;
  localparam CORDIC_STEPS = 16;
  localparam CTL_IN = CORDIC_IN + CORDIC_STEPS;
  localparam DATA_IN = 3;

  // widths
  localparam WIN_W = 640;
  localparam SEG_W = 80;
  localparam ENERGY_W = 16;
  localparam QUARTIC_W = 25;
  localparam XY_W = 21;
  localparam MAG_W = 22;
  localparam ANGLE_W = 20;
  localparam LEAST_W = 14;
  localparam META_W = RB_LCH_W + RB_EPOCH_W + 1 + RB_SYM_W + 1 + 1;
  localparam DATA_W = LEAST_W + ENERGY_W + QUARTIC_W + 1 + SEG_W;

  reg                   valid_s0;
  reg  [  RB_LCH_W-1:0] ch_s0;
  reg  [RB_EPOCH_W-1:0] epoch_s0;
  reg                   phase_s0;
  reg  [  RB_SYM_W-1:0] sym_s0;
  reg                   tseq_s0;
  reg  [   RB_MF_W-1:0] i_s0;
  reg  [   RB_MF_W-1:0] q_s0;
  wire                  keep_s0;
  wire                  final_s0;

  reg  [      CTL_IN:1] valid_q;
  reg  [    META_W-1:0] meta_q       [        1:CTL_IN];
  reg  [    DATA_W-1:0] data_q       [DATA_IN+1:CTL_IN];

  wire [     WIN_W-1:0] win_s2;
  wire [  ENERGY_W-1:0] energy_s3;
  wire [ QUARTIC_W-1:0] quartic_s3;
  wire                  full_s3;
  wire [     SEG_W-1:0] seg_s3;
  wire [   LEAST_W-1:0] least_s3;
  wire [      XY_W-1:0] d_re_s5;
  wire [      XY_W-1:0] d_im_s5;
  wire [      XY_W-1:0] c_re_s5;
  wire [      XY_W-1:0] c_im_s5;
  wire                  final_s5;
  // CORDIC occupancy, seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  cordic_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     MAG_W-1:0] cordic_mag;
  wire [   ANGLE_W-1:0] cordic_angle;

  wire [RB_LANE_CH-1:0] final_ch;
  wire                  bp_valid;
  wire [  RB_LCH_W-1:0] bp_ch;
  wire [     SEG_W-1:0] bp_seg;
  wire [   ANGLE_W-1:0] bp_angle;

  wire [    META_W-1:0] meta_ctl;
  wire [    DATA_W-1:0] data_ctl;

  // register the matched-filter output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= tm_valid_i;
    end
  end

  always @(posedge clk) begin
    ch_s0    <= tm_ch_i;
    epoch_s0 <= tm_epoch_i;
    phase_s0 <= tm_phase_i;
    sym_s0   <= tm_sym_i;
    tseq_s0  <= tm_tseq_i;
    i_s0     <= tm_i_i;
    q_s0     <= tm_q_i;
  end

  // drop items of a disabled channel or an old epoch
  assign keep_s0 = valid_s0 && rg_ch_enable_i[ch_s0]
      && (rg_ch_epoch_i[ch_s0*RB_EPOCH_W+:RB_EPOCH_W] == epoch_s0);

  // The output after the pick carries no correlation of its own. Its CORDIC slot vectors the
  // best segments turned to the header, which gives the carrier phase.
  assign final_s0 = keep_s0 && final_ch[ch_s0];

  // carry the item along the datapath
  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {CTL_IN{1'b0}};
    end else begin
      valid_q <= {valid_q[CTL_IN-1:1], keep_s0};
    end
  end

  always @(posedge clk) begin
    meta_q[1] <= {ch_s0, epoch_s0, phase_s0, sym_s0, tseq_s0, final_s0};
    for (n = 2; n <= CTL_IN; n = n + 1) begin
      meta_q[n] <= meta_q[n-1];
    end
    data_q[DATA_IN+1] <= {least_s3, energy_s3, quartic_s3, full_s3, seg_s3};
    for (n = DATA_IN + 2; n <= CTL_IN; n = n + 1) begin
      data_q[n] <= data_q[n-1];
    end
  end

  // Drop an output at the context read if its channel was disabled in any clock on the way.
  // The epoch has two bits, so after four disables the epoch test alone would pass it.
  reg [CTL_IN:1] steady_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steady_q <= {CTL_IN{1'b0}};
    end else begin
      steady_q[1] <= keep_s0;
      for (n = 2; n <= CTL_IN; n = n + 1) begin
        steady_q[n] <= steady_q[n-1] && rg_ch_enable_i[meta_q[n-1][META_W-1-:RB_LCH_W]];
      end
    end
  end

  assign meta_ctl = meta_q[CTL_IN];
  assign data_ctl = data_q[CTL_IN];
  assign final_s5 = meta_q[CORDIC_IN][0];

  // sample history and moving sums
  rb_det_hist u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .rg_ch_start_i(rg_ch_start_i),
      .in_valid_i   (keep_s0),
      .in_ch_i      (ch_s0),
      .in_phase_i   (phase_s0),
      .in_i_i       (i_s0),
      .in_q_i       (q_s0),
      .win_o        (win_s2),
      .energy_o     (energy_s3),
      .quartic_o    (quartic_s3),
      .full_o       (full_s3)
  );

  // segment sums and differential correlation
  rb_det_corr u_corr (
      .clk    (clk),
      .rg_uw_i(rg_uw_i),
      .win_i  (win_s2),
      .seg_o  (seg_s3),
      .least_o(least_s3),
      .d_re_o (d_re_s5),
      .d_im_o (d_im_s5)
  );

  // best segments turned to the header
  rb_det_derot u_derot (
      .clk       (clk),
      .rd_valid_i(final_s0),
      .rd_ch_i   (ch_s0),
      .wr_valid_i(bp_valid),
      .wr_ch_i   (bp_ch),
      .wr_seg_i  (bp_seg),
      .wr_angle_i(bp_angle),
      .c_re_o    (c_re_s5),
      .c_im_o    (c_im_s5)
  );

  // One vectoring a clock: the correlation D of every output, or the turned sum for the
  // channel's derotation output.
  rb_det_cordic #(
      .IN_W   (XY_W),
      .STEPS  (CORDIC_STEPS),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (MAG_W)
  ) u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (valid_q[CORDIC_IN]),
      .in_x_i     (final_s5 ? c_re_s5 : d_re_s5),
      .in_y_i     (final_s5 ? c_im_s5 : d_im_s5),
      .out_valid_o(cordic_valid),
      .out_mag_o  (cordic_mag),
      .out_angle_o(cordic_angle)
  );

  // peak pick, gating and seeds
  rb_det_ctl #(
      .LANE(LANE)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (rg_ch_enable_i),
      .rg_ch_start_i   (rg_ch_start_i),
      .rg_ch_epoch_i   (rg_ch_epoch_i),
      .rg_det_thr_i    (rg_det_thr_i),
      .rg_det_floor_i  (rg_det_floor_i),
      .station_time_i  (station_time_i),
      .sp_arm_valid_i  (sp_arm_valid_i),
      .sp_arm_ch_i     (sp_arm_ch_i),
      .sp_arm_abort_i  (sp_arm_abort_i),
      .sp_arm_len_i    (sp_arm_len_i),
      .it_valid_i      (steady_q[CTL_IN]),
      .it_ch_i         (meta_ctl[META_W-1-:RB_LCH_W]),
      .it_epoch_i      (meta_ctl[META_W-RB_LCH_W-1-:RB_EPOCH_W]),
      .it_phase_i      (meta_ctl[RB_SYM_W+2]),
      .it_sym_i        (meta_ctl[2+:RB_SYM_W]),
      .it_tseq_i       (meta_ctl[1]),
      .it_final_i      (meta_ctl[0]),
      .it_full_i       (data_ctl[SEG_W]),
      .it_least_i      (data_ctl[DATA_W-1-:LEAST_W]),
      .it_energy_i     (data_ctl[DATA_W-LEAST_W-1-:ENERGY_W]),
      .it_quartic_i    (data_ctl[SEG_W+1+:QUARTIC_W]),
      .it_seg_i        (data_ctl[SEG_W-1:0]),
      .cd_mag_i        (cordic_mag),
      .cd_angle_i      (cordic_angle),
      .bp_valid_o      (bp_valid),
      .bp_ch_o         (bp_ch),
      .bp_seg_o        (bp_seg),
      .bp_angle_o      (bp_angle),
      .final_o         (final_ch),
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
