// Ingest boundary monitor
module rb_lane_ing_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [31:0] s_axis_tdata,
    input logic [ 7:0] s_axis_tuser,
    input logic        ig_valid_o,
    input logic [ 4:0] ig_ch_o,
    input logic [ 1:0] ig_epoch_o,
    input logic [11:0] ig_i_o,
    input logic [11:0] ig_q_o,
    input logic        ig_lane_err_o
);

  int     port_fd;
  int     ig_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    port_fd = $fopen({dir, "/port.txt"}, "w");
    ig_fd   = $fopen({dir, "/ig.txt"}, "w");
    if (port_fd == 0 || ig_fd == 0) $fatal(1, "lane monitor: cannot write to %s", dir);
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // accepted samples and lane errors
  always @(posedge clk) begin
    if (started && (s_axis_tvalid && s_axis_tready) !== 1'b0) begin
      int value_i;
      int value_q;

      // Sign-extend by arithmetic, because a signed cast of a part-select printed the whole
      // word in Verilator.
      value_i = int'(s_axis_tdata[11:0]) - (s_axis_tdata[11] ? 4096 : 0);
      value_q = int'(s_axis_tdata[27:16]) - (s_axis_tdata[27] ? 4096 : 0);
      $fwrite(port_fd, "%0d %0d %0d %0d\n", clock, s_axis_tuser[5:0], value_i, value_q);
    end
    if (started && (ig_lane_err_o) !== 1'b0) $fwrite(port_fd, "%0d lane_err\n", clock);
  end

  // ingest to timing
  always @(posedge clk) begin
    if (started && (ig_valid_o) !== 1'b0) begin
      $fwrite(ig_fd, "%0d %0d %0d %0d %0d\n", clock, ig_ch_o, ig_epoch_o, $signed(ig_i_o),
              $signed(ig_q_o));
    end
  end

  final begin
    $fclose(port_fd);
    $fclose(ig_fd);
  end

endmodule
