// Soft buffer boundary monitor
module rb_lane_sbuf_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        dc_rd_req_i,
    input logic [ 4:0] dc_rd_ch_i,
    input logic [ 7:0] dc_rd_addr_i,
    input logic        sb_rd_gnt_o,
    input logic        sb_rd_valid_o,
    input logic [31:0] sb_rd_data_o,
    input logic        sb_tk_valid_o,
    input logic [ 4:0] sb_tk_ch_o,
    input logic [ 3:0] sb_tk_tag_o,
    input logic        sb_tk_final_o
);

  int     rd_fd;
  longint clock;
  bit     started;

  initial begin
    string dir;
    clock = 0;
    if (!$value$plusargs("out=%s", dir)) dir = ".";
    rd_fd = $fopen({dir, "/sb.txt"}, "w");
    if (rd_fd == 0) $fatal(1, "lane monitor: cannot write to %s", dir);
  end

  always @(posedge clk) clock <= clock + 1;

  // Log every valid from the first clock of the first reset on, during a reset included,
  // because no boundary may carry an item the model does not predict. An X valid is logged too
  // and fails the comparison.
  always @(posedge clk) if (!rst_n) started <= 1'b1;

  // granted reads, returned data and released tickets
  always @(posedge clk) begin
    if (started && (sb_rd_gnt_o) !== 1'b0) begin
      $fwrite(rd_fd, "%0d gnt %0d %0d\n", clock, dc_rd_ch_i, dc_rd_addr_i);
    end
    if (started && (sb_rd_valid_o) !== 1'b0) $fwrite(rd_fd, "%0d data %08h\n", clock, sb_rd_data_o);
    if (started && (sb_tk_valid_o) !== 1'b0) begin
      $fwrite(rd_fd, "%0d tk %0d %0d %0d\n", clock, sb_tk_ch_o, sb_tk_tag_o, sb_tk_final_o);
    end
  end

  final $fclose(rd_fd);

endmodule
