// Carrier boundary monitor
module rb_lane_car_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        cr_valid_o,
    input logic [ 4:0] cr_ch_o,
    input logic [ 1:0] cr_epoch_o,
    input logic [12:0] cr_pos_o,
    input logic [11:0] cr_soft_o,
    input logic        cr_lock_o,
    input logic [31:0] cr_m2_o,
    input logic [47:0] cr_m4_o,
    input logic [63:0] cr_time_o,
    input logic [15:0] cr_freq_o,
    input logic [15:0] cr_bseq_o
);

  int     cr_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    cr_fd = $fopen({dir, "/cr.txt"}, "w");
    if (cr_fd == 0) $fatal(1, "lane monitor: cannot write to %s", dir);
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // carrier symbols to the header unit
  always @(posedge clk) begin
    if (started && (cr_valid_o) !== 1'b0) begin
      $fwrite(cr_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", clock, cr_ch_o, cr_epoch_o,
              cr_pos_o, $signed(cr_soft_o), cr_lock_o, cr_m2_o, cr_m4_o, cr_time_o,
              $signed(cr_freq_o), cr_bseq_o);
    end
  end

  final $fclose(cr_fd);

endmodule
