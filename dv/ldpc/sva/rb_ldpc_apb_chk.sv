// APB completer checker
module rb_ldpc_apb_chk #(
    parameter int MAX_WAIT = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [13:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  int unsigned clocks;
  logic        clocked;

  // A synchronized reset that starts low from a random initial state has no falling edge, so the
  // block's flops are first cleared at the first clock edge. The reset checks start after it.
  initial clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // count clocks since the setup phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks <= 0;
    else if (psel && !penable) clocks <= 0;
    else if (psel && penable && !pready) clocks <= clocks + 1;
  end

  // setup phase is followed by the access phase
  a_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("%m: APB setup phase without access phase");

  // request holds until pready
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=>
    psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata))
  else $error("%m: APB request changed before pready");

  // completion within four clocks of the setup phase
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |-> clocks < MAX_WAIT - 1)
  else $error("%m: APB access not completed within %0d clocks of its setup", MAX_WAIT);

  a_known_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("%m: pready unknown in an access phase");

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |->
    !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
  else $error("%m: pslverr or prdata unknown at completion");

  // nothing completes and no interrupt in reset
  a_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !pready && !irq)
  else $error("%m: pready or irq high in reset");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("%m: irq unknown");

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

endmodule
