// Records unit checker
module rb_rec_chk #(
    parameter int MAX_OUTSTANDING = 4,
    parameter int BEATS = 4,
    parameter int CHANNELS = 64,
    parameter int PEND_W = 3,
    parameter int RING_W = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pa_valid,
    input logic                       pa_ready,
    input logic [                3:0] awid,
    input logic [               39:0] awaddr,
    input logic [                7:0] awlen,
    input logic [                2:0] awsize,
    input logic [                1:0] awburst,
    input logic [                3:0] awcache,
    input logic [                2:0] awprot,
    input logic                       awvalid,
    input logic                       awready,
    input logic [              127:0] wdata,
    input logic [               15:0] wstrb,
    input logic                       wlast,
    input logic                       wvalid,
    input logic                       wready,
    input logic                       bresp_fail,
    input logic                       bvalid,
    input logic                       bready,
    input logic                       ring_idle,
    input logic                       launch,
    input logic                       stopped,
    input logic                       stop_proc,
    input logic                       head_valid,
    input logic                       head_killed,
    input logic                       push,
    input logic                       queue_full,
    input logic [         RING_W-1:0] reserved,
    input logic [                1:0] retire_count,
    input logic [                3:0] return_count,
    input logic                       in_fire,
    input logic [CHANNELS*PEND_W-1:0] drop_pending,
    input logic [CHANNELS*PEND_W-1:0] drop_add
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;

  int unsigned launched;
  int unsigned responses;
  int unsigned beat;
  int unsigned since_release;
  logic reset_taken = 1'b0;
  logic drop_overflow;

  // count launches, beats and responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_taken <= 1'b1;
      launched <= 0;
      responses <= 0;
      beat <= 0;
      since_release <= 0;
    end else begin
      reset_taken <= 1'b0;
      if (launch) launched <= launched + 1;
      if (bvalid && bready) responses <= responses + 1;
      if (wvalid && wready) beat <= wlast ? 0 : beat + 1;
      if (since_release < 2) since_release <= since_release + 1;
    end
  end

  // a pending drop count never wraps
  always_comb begin
    drop_overflow = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(drop_pending[c*PEND_W+:PEND_W]) + int'(drop_add[c*PEND_W+:PEND_W]) >= (1 << PEND_W))
        drop_overflow = 1'b1;
    end
  end

  // handshakes hold until accepted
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

  // one aligned record of four beats
  property p_aw_shape;
    @(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == 8'(BEATS - 1) && awsize == Size16 && awburst == BurstIncr
      && awaddr[5:0] == 6'h0 && awid == 4'h0 && awcache == 4'b0011 && awprot == 3'b000;
  endproperty

  property p_w_shape;
    @(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF && wlast == (beat == BEATS - 1);
  endproperty

  property p_outstanding;
    @(posedge clk) disable iff (!rst_n) launched - responses <= MAX_OUTSTANDING;
  endproperty

  // quiet in reset from its first edge on, bready high outside it
  property p_reset;
    @(posedge clk) !rst_n && reset_taken |-> !awvalid && !wvalid && !bready && !pa_ready;
  endproperty

  property p_bready;
    @(posedge clk) disable iff (!rst_n) since_release >= 2 |-> bready;
  endproperty

  // no write starts at or after an error response
  property p_no_launch_stopped;
    @(posedge clk) disable iff (!rst_n) stopped || stop_proc |-> !launch;
  endproperty

  property p_no_launch_on_error;
    @(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail |-> !launch;
  endproperty

  property p_launch_live;
    @(posedge clk) disable iff (!rst_n) launch |-> head_valid && !head_killed;
  endproperty

  property p_idle;
    @(posedge clk) disable iff (!rst_n) ring_idle |-> !awvalid && !wvalid && !head_valid;
  endproperty

  // record queue and reservation count
  property p_queue_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> !queue_full;
  endproperty

  property p_reserved_underflow;
    @(posedge clk) disable iff (!rst_n)
      !stop_proc |-> 32'(reserved) >= 32'(retire_count) + (in_fire ? 32'(return_count) : 32'd0);
  endproperty

  property p_drop_overflow;
    @(posedge clk) disable iff (!rst_n) !drop_overflow;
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

  a_reset :
  assert property (p_reset)
  else $error("handshake output high in reset");

  a_bready :
  assert property (p_bready)
  else $error("bready low outside reset");

  a_no_launch_stopped :
  assert property (p_no_launch_stopped)
  else $error("write launched while the ring is stopped");

  a_no_launch_on_error :
  assert property (p_no_launch_on_error)
  else $error("write launched in the clock of an error response");

  a_launch_live :
  assert property (p_launch_live)
  else $error("launch without a live record at the queue head");

  a_idle :
  assert property (p_idle)
  else $error("ring idle with a write in progress");

  a_queue_overflow :
  assert property (p_queue_overflow)
  else $error("record queue overflow");

  a_reserved_underflow :
  assert property (p_reserved_underflow)
  else $error("reservation count would go below zero");

  a_drop_overflow :
  assert property (p_drop_overflow)
  else $error("pending drop count wraps");

  c_full_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) launched - responses == MAX_OUTSTANDING);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail);

  c_error_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail && launched - responses > 1);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && pa_valid);

  c_killed_head :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_killed);

  c_stop_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) stop_proc && !stopped && launched != responses);

endmodule
