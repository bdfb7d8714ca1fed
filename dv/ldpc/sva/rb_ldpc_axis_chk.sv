// AXI4-Stream packet stream checker
module rb_ldpc_axis_chk #(
    parameter bit SINK = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [127:0] tdata,
    input logic         tlast
);

  logic clocked;

  // A synchronized reset that starts low from a random initial state has no falling edge, so the
  // block's flops are first cleared at the first clock edge. The reset checks start after it.
  initial clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // a beat is held until taken
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%m: tvalid dropped before tready");

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(tdata) && $stable(tlast))
  else $error("%m: tdata or tlast changed while waiting for tready");

  // the pool side takes or offers nothing in reset
  if (SINK) begin : g_sink
    a_reset :
    assert property (@(posedge clk) clocked && !rst_n |-> !tready)
    else $error("%m: tready high in reset");

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
    else $error("%m: tready unknown");
  end else begin : g_source
    a_reset :
    assert property (@(posedge clk) clocked && !rst_n |-> !tvalid)
    else $error("%m: tvalid high in reset");

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) &&
      (!tvalid || !$isunknown({tlast, tdata})))
    else $error("%m: tvalid, tdata or tlast unknown");
  end

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

endmodule
