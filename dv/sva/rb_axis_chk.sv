// AXI4-Stream lane protocol checker
module rb_axis_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [ 7:0] tuser
);

  bit after_first_edge;

  // Skip the reset checks at the first clock edge. A reset net that starts low from the random
  // initial state sees no falling edge, so the flops behind it take their reset value only at that
  // edge; in silicon the low level alone holds them.
  always @(posedge clk) after_first_edge <= 1'b1;

  // source holds a sample until it is accepted
  property p_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty

  property p_stable;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tuser
    );
  endproperty

  // no sample is accepted in reset or in the two clocks of its release
  property p_reset;
    @(posedge clk) after_first_edge && !rst_n |-> !tready;
  endproperty

  property p_release;
    @(posedge clk) $rose(
        rst_n
    ) |-> !tready ##1 !tready;
  endproperty

  // known ready outside reset
  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        tready
    );
  endproperty

  a_held :
  assert property (p_held)
  else $error("tvalid dropped before tready");

  a_stable :
  assert property (p_stable)
  else $error("tdata or tuser changed while waiting for tready");

  a_reset :
  assert property (p_reset)
  else $error("tready high in reset");

  a_release :
  assert property (p_release)
  else $error("tready high in the two clocks of the reset release");

  a_known :
  assert property (p_known)
  else $error("tready unknown");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

endmodule
