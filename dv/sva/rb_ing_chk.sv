// Ingest checker
module rb_ing_chk #(
    parameter int CHANNELS  = 32,
    parameter int SPACING   = 32,
    parameter int GAIN_SPAN = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                lane_bit,
    // lane
    input logic                tvalid,
    input logic                tready,
    input logic [         7:0] tuser,
    input logic [CHANNELS-1:0] enable,
    // samples entering the pipeline and leaving the unit
    input logic                issue,
    input logic [         4:0] issue_ch,
    input logic [CHANNELS-1:0] busy,
    input logic                ig_valid,
    input logic [         4:0] ig_ch,
    input logic                lane_err,
    // gain context
    input logic                gain_re,
    input logic [         4:0] gain_raddr,
    input logic                gain_we,
    input logic [         4:0] gain_waddr
);

  bit after_first_edge;

  // Skip the reset checks at the first clock edge. A reset net that starts low from the random
  // initial state sees no falling edge, so the flops behind it take their reset value only at that
  // edge; in silicon the low level alone holds them.
  always @(posedge clk) after_first_edge <= 1'b1;

  wire accept = tvalid && tready;
  wire in_lane = tuser[5] == lane_bit;
  wire must_wait = tvalid && in_lane && enable[tuser[4:0]] && busy[tuser[4:0]];

  // no sample is accepted in reset
  a_reset_ready :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !tready)
  else $error("ing: tready high in reset");

  // tready is low only for a presented sample that has to wait for its channel
  a_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !tready |-> must_wait)
  else $error("ing: tready low without a spacing hold");

  // a sample that has to wait is never taken
  a_no_early :
  assert property (@(posedge clk) disable iff (!rst_n) must_wait |-> !tready)
  else $error("ing: sample taken inside its channel's spacing");

  // a held sample waits at most until its channel's 32 clocks are over
  a_ready_back :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(tready) |-> ##[1:SPACING-1] tready)
  else $error("ing: lane held longer than the spacing needs");

  // one pulse for each sample of the other lane
  a_lane_err :
  assert property (@(posedge clk) disable iff (!rst_n) lane_err == $past(accept && !in_lane))
  else $error("ing: lane error pulse does not match an out-of-lane sample");

  // the gain is written back a fixed time after its read
  a_gain_span :
  assert property (@(posedge clk) disable iff (!rst_n) gain_we |-> $past(
      gain_re, GAIN_SPAN
  ) && $past(
      gain_raddr, GAIN_SPAN
  ) == gain_waddr)
  else $error("ing: gain write without its read %0d clocks before", GAIN_SPAN);

  initial begin
    assert (GAIN_SPAN < SPACING)
    else $error("ing: gain span %0d not under the spacing", GAIN_SPAN);
  end

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
      // spacing: two samples of one channel enter at least 32 clocks apart
      a_issue_spacing :
      assert property (@(posedge clk) disable iff (!rst_n)
        issue && issue_ch == c |=> !(issue && issue_ch == c) [* SPACING-1])
      else $error("ing ch %0d: two samples entered within %0d clocks", c, SPACING);

      a_out_spacing :
      assert property (@(posedge clk) disable iff (!rst_n)
        ig_valid && ig_ch == c |=> !(ig_valid && ig_ch == c) [* SPACING-1])
      else $error("ing ch %0d: two outputs within %0d clocks", c, SPACING);
    end
  endgenerate

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(tready));

  c_lane_err :
  cover property (@(posedge clk) disable iff (!rst_n) lane_err);

endmodule
