// Timing boundary monitor
module rb_lane_tim_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        tm_valid_o,
    input logic [ 4:0] tm_ch_o,
    input logic [ 1:0] tm_epoch_o,
    input logic        tm_phase_o,
    input logic [15:0] tm_sym_o,
    input logic        tm_tseq_o,
    input logic [11:0] tm_i_o,
    input logic [11:0] tm_q_o,
    input logic        dt_tseed_valid_i,
    input logic [ 4:0] dt_tseed_ch_i,
    input logic        dt_tseed_half_i,
    input logic [ 7:0] dt_tseed_frac_i
);

  int     tm_fd;
  int     seed_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    tm_fd   = $fopen({dir, "/tm.txt"}, "w");
    seed_fd = $fopen({dir, "/tseed.txt"}, "w");
    if (tm_fd == 0 || seed_fd == 0) $fatal(1, "lane monitor: cannot write to %s", dir);
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // timing to detector and carrier
  always @(posedge clk) begin
    if (started && (tm_valid_o) !== 1'b0) begin
      $fwrite(tm_fd, "%0d %0d %0d %0d %0d %0d %0d %0d\n", clock, tm_ch_o, tm_epoch_o, tm_phase_o,
              tm_sym_o, tm_tseq_o, $signed(tm_i_o), $signed(tm_q_o));
    end
  end

  // timing seeds taken in
  always @(posedge clk) begin
    if (started && (dt_tseed_valid_i) !== 1'b0) begin
      $fwrite(seed_fd, "%0d %0d %0d %0d\n", clock, dt_tseed_ch_i, dt_tseed_half_i, dt_tseed_frac_i);
    end
  end

  final begin
    $fclose(tm_fd);
    $fclose(seed_fd);
  end

endmodule
