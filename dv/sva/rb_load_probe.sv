// Load probe
module rb_load_probe #(
    parameter int FILL_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              active,
    input logic              fill_valid,
    input logic [FILL_W-1:0] fill
);

  longint clocks;
  longint active_clocks;
  int     peak_fill;

  // count busy clocks and the largest fill seen
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clocks        <= 0;
      active_clocks <= 0;
      peak_fill     <= 0;
    end else begin
      clocks <= clocks + 1;
      if (active) begin
        active_clocks <= active_clocks + 1;
      end
      if (fill_valid && int'(fill) > peak_fill) begin
        peak_fill <= int'(fill);
      end
    end
  end

  // report at the end of the run
  final begin
    if (clocks > 0) begin
      $display("probe %m: busy %0d of %0d clocks (%.1f%%), peak fill %0d", active_clocks, clocks,
               100.0 * real'(active_clocks) / real'(clocks), peak_fill);
    end
  end

endmodule
