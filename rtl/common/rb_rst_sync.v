// Reset synchronizer
module rb_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n_o
);

  // The last stage drives every asynchronous reset of the block, which is the purpose of a
  // reset synchronizer, so Verilator's mixed-use warning does not apply here.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // assert at once, release after two clocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n_o = sync_q[1];

endmodule
