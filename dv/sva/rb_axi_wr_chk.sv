// AXI4 write manager protocol checker
module rb_axi_wr_chk #(
    parameter int MAX_OUTSTANDING = 4,
    parameter int BEATS = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] awid,
    input logic [ 39:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         awvalid,
    input logic         awready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready
);

  bit after_first_edge;

  // Skip the reset checks at the first clock edge. A reset net that starts low from the random
  // initial state sees no falling edge, so the flops behind it take their reset value only at that
  // edge; in silicon the low level alone holds them.
  always @(posedge clk) after_first_edge <= 1'b1;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;
  localparam int ReleaseClocks = 3;

  int unsigned addresses;
  int unsigned first_beats;
  int unsigned responses;
  int unsigned beat;
  int unsigned since_release;
  int unsigned started;
  int unsigned outstanding;

  // count handshakes and beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses <= 0;
      first_beats <= 0;
      responses <= 0;
      beat <= 0;
      since_release <= 0;
    end else begin
      if (awvalid && awready) addresses <= addresses + 1;
      if (wvalid && wready && beat == 0) first_beats <= first_beats + 1;
      if (wvalid && wready) beat <= wlast ? 0 : beat + 1;
      if (bvalid && bready) responses <= responses + 1;
      if (since_release < ReleaseClocks) since_release <= since_release + 1;
    end
  end

  assign started = (addresses > first_beats) ? addresses : first_beats;
  assign outstanding = started - responses;

  // address and data hold until accepted
  property p_aw_hold;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        awaddr
    ) && $stable(
        awlen
    ) && $stable(
        awsize
    ) && $stable(
        awburst
    ) && $stable(
        awid
    ) && $stable(
        awcache
    ) && $stable(
        awprot
    );
  endproperty

  property p_w_hold;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        wdata
    ) && $stable(
        wstrb
    ) && $stable(
        wlast
    );
  endproperty

  // one aligned record of four 16-byte beats
  property p_aw_shape;
    @(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == 8'(BEATS - 1) && awsize == Size16 && awburst == BurstIncr
      && awaddr[5:0] == 6'h0 && awid == 4'h0 && awcache == 4'b0011 && awprot == 3'b000;
  endproperty

  property p_w_shape;
    @(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF && wlast == (beat == BEATS - 1);
  endproperty

  // outstanding writes
  property p_outstanding;
    @(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING;
  endproperty

  property p_response_after_write;
    @(posedge clk) disable iff (!rst_n) bvalid |-> addresses > responses && first_beats > responses;
  endproperty

  // idle in reset and in the two clocks of its release
  property p_reset;
    @(posedge clk) after_first_edge && !rst_n |-> !awvalid && !wvalid && !bready;
  endproperty

  property p_release;
    @(posedge clk) $rose(
        rst_n
    ) |-> (!awvalid && !wvalid && !bready) ##1 (!awvalid && !wvalid && !bready);
  endproperty

  // bready stays high outside reset
  property p_bready;
    @(posedge clk) disable iff (!rst_n) since_release >= ReleaseClocks |-> bready;
  endproperty

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        awvalid
    ) && !$isunknown(
        wvalid
    ) && !$isunknown(
        bready
    ) && (!awvalid || !$isunknown(
        awaddr
    )) && (!wvalid || !$isunknown(
        wlast
    ));
  endproperty

  a_aw_hold :
  assert property (p_aw_hold)
  else $error("write address changed before awready");

  a_w_hold :
  assert property (p_w_hold)
  else $error("write data changed before wready");

  a_aw_shape :
  assert property (p_aw_shape)
  else $error("write address is not one aligned four-beat INCR record");

  a_w_shape :
  assert property (p_w_shape)
  else $error("wlast not on the fourth beat, or strobes not all set");

  a_outstanding :
  assert property (p_outstanding)
  else $error("more than %0d writes outstanding", MAX_OUTSTANDING);

  a_response_after_write :
  assert property (p_response_after_write)
  else $error("write response without an outstanding write");

  a_reset :
  assert property (p_reset)
  else $error("AXI4 valid or bready high in reset");

  a_release :
  assert property (p_release)
  else $error("AXI4 valid or bready high in the two clocks of the reset release");

  a_bready :
  assert property (p_bready)
  else $error("bready low outside reset");

  a_known :
  assert property (p_known)
  else $error("AXI4 control signal unknown");

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && wready && beat == 0 && first_beats >= addresses);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_OUTSTANDING);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp inside {2'b10, 2'b11});

endmodule
