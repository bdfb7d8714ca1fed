// APB completer protocol checker
module rb_apb_chk #(
    parameter int SWEEP_CLOCKS = 640
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  bit after_first_edge;

  // Skip the reset checks at the first clock edge. A reset net that starts low from the random
  // initial state sees no falling edge, so the flops behind it take their reset value only at that
  // edge; in silicon the low level alone holds them.
  always @(posedge clk) after_first_edge <= 1'b1;

  int unsigned since_release;

  // count clocks since the reset was released
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < SWEEP_CLOCKS) since_release <= since_release + 1;
  end

  // setup phase is followed by the access phase
  property p_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  // request holds until pready
  property p_hold;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    );
  endproperty

  // completion drives known response signals
  property p_known_ready;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
        pready
    );
  endproperty

  property p_known_response;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
        pslverr
    ) && (pwrite || !$isunknown(
        prdata
    ));
  endproperty

  // no completion in reset or during the statistics sweep
  property p_reset;
    @(posedge clk) after_first_edge && !rst_n |-> !pready;
  endproperty

  property p_release;
    @(posedge clk) $rose(
        rst_n
    ) |-> !pready ##1 !pready;
  endproperty

  // interrupt low in reset
  property p_irq_reset;
    @(posedge clk) after_first_edge && !rst_n |-> !irq;
  endproperty

  property p_irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        irq
    );
  endproperty

  property p_sweep;
    @(posedge clk) disable iff (!rst_n) since_release < SWEEP_CLOCKS && psel && penable |-> !pready;
  endproperty

  a_access :
  assert property (p_access)
  else $error("APB setup phase without access phase");

  a_hold :
  assert property (p_hold)
  else $error("APB request changed before pready");

  a_known_ready :
  assert property (p_known_ready)
  else $error("pready unknown in an access phase");

  a_known_response :
  assert property (p_known_response)
  else $error("pslverr or prdata unknown at completion");

  a_reset :
  assert property (p_reset)
  else $error("pready high in reset");

  a_release :
  assert property (p_release)
  else $error("pready high in the two clocks of the reset release");

  a_irq_reset :
  assert property (p_irq_reset)
  else $error("irq high in reset");

  a_irq_known :
  assert property (p_irq_known)
  else $error("irq unknown");

  a_sweep :
  assert property (p_sweep)
  else $error("APB transfer completed during the statistics sweep");

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

endmodule
