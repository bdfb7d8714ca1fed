// Detector boundary monitor
module rb_lane_det_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        sp_arm_valid_i,
    input logic [ 4:0] sp_arm_ch_i,
    input logic        sp_arm_abort_i,
    input logic [12:0] sp_arm_len_i,
    input logic        dt_cs_valid_o,
    input logic [ 4:0] dt_cs_ch_o,
    input logic [ 1:0] dt_cs_epoch_o,
    input logic [15:0] dt_cs_hdr_sym_o,
    input logic        dt_cs_half_o,
    input logic        dt_cs_tseq_o,
    input logic [15:0] dt_cs_freq_o,
    input logic [15:0] dt_cs_phase_o,
    input logic [31:0] dt_cs_m2_o,
    input logic [47:0] dt_cs_m4_o,
    input logic [63:0] dt_cs_time_o,
    input logic [15:0] dt_cs_bseq_o,
    input logic        dt_st_valid_o,
    input logic [ 5:0] dt_st_ch_o,
    input logic [ 3:0] dt_st_id_o,
    input logic [15:0] dt_st_inc_o
);

  int     arm_fd;
  int     cs_fd;
  int     st_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    arm_fd = $fopen({dir, "/arm.txt"}, "w");
    cs_fd  = $fopen({dir, "/cs.txt"}, "w");
    st_fd  = $fopen({dir, "/dst.txt"}, "w");
    if (arm_fd == 0 || cs_fd == 0 || st_fd == 0) $fatal(1, "lane monitor: cannot write to %s", dir);
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // detector re-arms from the header unit
  always @(posedge clk) begin
    if (started && (sp_arm_valid_i) !== 1'b0) begin
      $fwrite(arm_fd, "%0d %0d %0d %0d\n", clock, sp_arm_ch_i, sp_arm_abort_i, sp_arm_len_i);
    end
  end

  // carrier seeds and burst detections
  always @(posedge clk) begin
    if (started && (dt_cs_valid_o) !== 1'b0) begin
      $fwrite(cs_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", clock, dt_cs_ch_o,
              dt_cs_epoch_o, dt_cs_hdr_sym_o, dt_cs_half_o, dt_cs_tseq_o, $signed(dt_cs_freq_o),
              dt_cs_phase_o, dt_cs_m2_o, dt_cs_m4_o, dt_cs_time_o, dt_cs_bseq_o);
    end
  end

  // detector statistics events
  always @(posedge clk) begin
    if (started && (dt_st_valid_o) !== 1'b0) begin
      $fwrite(st_fd, "%0d %0d %0d %0d\n", clock, dt_st_ch_o, dt_st_id_o, dt_st_inc_o);
    end
  end

  final begin
    $fclose(arm_fd);
    $fclose(cs_fd);
    $fclose(st_fd);
  end

endmodule
