// Burst detector checker
module rb_det_chk #(
    parameter int LANE = 0,
    parameter int CHANNELS = 32,
    parameter int CORDIC_LAT = 17,
    parameter int SEED_LAT = 24,
    parameter int PICK_ITEMS = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] start,
    // arm mailbox
    input logic                arm_post,
    input logic [         4:0] arm_ch,
    input logic                arm_abort,
    input logic [        12:0] arm_len,
    input logic [CHANNELS-1:0] mb_valid,
    input logic                mb_take,
    input logic [         4:0] mb_take_ch,
    // items entering and the CORDIC
    input logic                item,
    input logic [         4:0] item_ch,
    input logic                item_final,
    input logic                cordic_in,
    input logic                cordic_out,
    input logic                ctl_in,
    input logic                ctl_keep,
    input logic                ctl_valid,
    // peak pick and seeds
    input logic                open,
    input logic                rearm,
    input logic                timeout,
    input logic                lost,
    input logic [         4:0] event_ch,
    input logic [        15:0] event_sym,
    input logic                seed,
    input logic [         4:0] seed_ch,
    input logic [        15:0] seed_hdr,
    input logic                tseed,
    input logic [         4:0] tseed_ch,
    input logic                stat,
    input logic [         5:0] stat_ch
);

  // the safety-net re-arm is allowed only where a test leaves out the header unit
  bit timeout_allowed;
  initial timeout_allowed = $test$plusargs("det_timeout_ok");

  logic [CHANNELS-1:0][15:0] posts;
  logic [CHANNELS-1:0][15:0] takes;
  logic [CHANNELS-1:0] gated;
  logic [CHANNELS-1:0][3:0] since_open;
  logic [CHANNELS-1:0] picking;
  logic [CHANNELS-1:0] pend_abort;
  logic [CHANNELS-1:0][12:0] pend_len;
  logic [CHANNELS-1:0] held;
  logic [CHANNELS-1:0][15:0] gate_end;
  logic [15:0] past_sym;
  int unsigned now;
  int unsigned final_at[CHANNELS];
  logic take_abort;

  // count posts and consumptions of each mailbox since the channel started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posts <= '0;
      takes <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          posts[c] <= '0;
          takes[c] <= '0;
        end else begin
          if (arm_post && arm_ch == 5'(c)) posts[c] <= posts[c] + 1'b1;
          if (mb_take && mb_take_ch == 5'(c)) takes[c] <= takes[c] + 1'b1;
        end
      end
    end
  end

  // Remember the arm event each consumption takes and, for a valid header, the last payload
  // symbol of the burst. An abort taken in the payload (soft-buffer overflow) ends the hold,
  // because it re-arms at once and a_abort_rearm checks that re-arm.
  assign take_abort = pend_abort[mb_take_ch];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_abort <= '0;
      pend_len <= '0;
      held <= '0;
      gate_end <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (arm_post && arm_ch == 5'(c)) begin
          pend_abort[c] <= arm_abort;
          pend_len[c]   <= arm_len;
        end
        if (start[c] || (seed && seed_ch == 5'(c))) begin
          held[c] <= 1'b0;
          gate_end[c] <= seed_hdr + 16'd31;
        end else if (mb_take && mb_take_ch == 5'(c) && gated[c] && pend_abort[c]) begin
          held[c] <= 1'b0;
        end else if (mb_take && mb_take_ch == 5'(c) && gated[c] && !held[c]) begin
          held[c] <= 1'b1;
          gate_end[c] <= gate_end[c] + 16'(pend_len[c]);
        end
      end
    end
  end

  always @(posedge clk) past_sym <= event_sym;

  // clock of each channel's last derotation output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      for (int c = 0; c < CHANNELS; c++) final_at[c] <= 0;
    end else begin
      now <= now + 1;
      if (item && item_final) final_at[item_ch] <= now;
    end
  end

  // track declarations, gating and the items of the pick window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gated <= '0;
      picking <= '0;
      since_open <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (start[c]) begin
          gated[c]   <= 1'b0;
          picking[c] <= 1'b0;
        end else begin
          if (seed && seed_ch == 5'(c)) gated[c] <= 1'b1;
          else if (rearm && event_ch == 5'(c)) gated[c] <= 1'b0;
          if (open && event_ch == 5'(c)) begin
            picking[c] <= 1'b1;
            since_open[c] <= '0;
          end else if (item && item_ch == 5'(c) && since_open[c] != 4'hF) begin
            since_open[c] <= since_open[c] + 1'b1;
          end
          if (seed && seed_ch == 5'(c)) picking[c] <= 1'b0;
          else if (lost && event_ch == 5'(c)) picking[c] <= 1'b0;
        end
      end
    end
  end

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_ch
      // every arm event is consumed once: never lost, never taken twice
      a_mb_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        (takes[c] <= posts[c]) && (posts[c] - takes[c] <= 16'd1))
      else $error("det ch %0d: arm mailbox posts and takes disagree", c);

      a_mb_pending :
      assert property (@(posedge clk) disable iff (!rst_n) mb_valid[c] == (posts[c] != takes[c]))
      else $error("det ch %0d: arm mailbox flag disagrees with its events", c);

      // a post that meets a consumption is kept for the next visit
      a_mb_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        arm_post && arm_ch == 5'(c) && mb_take && mb_take_ch == 5'(c) && !start[c] |=> mb_valid[c])
      else $error("det ch %0d: arm post lost at a consumption", c);

      c_mb_meet :
      cover property (@(posedge clk) disable iff (!rst_n)
        arm_post && arm_ch == 5'(c) && mb_take && mb_take_ch == 5'(c));
    end
  endgenerate

  // no declaration on a gated channel, and a re-arm only ends a gate
  a_gate_seed :
  assert property (@(posedge clk) disable iff (!rst_n) seed |-> !gated[seed_ch])
  else $error("det ch %0d: declared while gated", $sampled(seed_ch));

  a_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !gated[event_ch])
  else $error("det ch %0d: crossing taken while gated", $sampled(event_ch));

  a_gate_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) rearm |-> gated[event_ch])
  else $error("det ch %0d: re-arm of a channel that was not gated", $sampled(event_ch));

  // an abort re-arms at once, a valid header at the first symbol past the payload
  a_abort_rearm :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_take && take_abort && gated[mb_take_ch] |-> ##3 rearm && event_ch == $past(
      mb_take_ch, 3
  ))
  else $error("det: abort did not re-arm at once");

  a_gate_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    rearm && held[event_ch] |-> timeout || past_sym == gate_end[event_ch] + 16'd1)
  else $error("det ch %0d: re-armed away from the end of the payload", $sampled(event_ch));

  // the safety net never fires in normal traffic
  a_no_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || timeout_allowed) !timeout)
  else $error("det ch %0d: re-armed by the 256-symbol safety net", $sampled(event_ch));

  // the derotation output always finds its channel waiting for it
  a_no_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !lost)
  else $error("det ch %0d: derotation output missing", $sampled(event_ch));

  // one CORDIC operation a clock, aligned with the context read behind it
  a_cordic_fill :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_in |-> ##CORDIC_LAT cordic_out)
  else $error("det: CORDIC result missing");

  a_cordic_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !cordic_in |-> ##CORDIC_LAT !cordic_out)
  else $error("det: CORDIC result without an operation");

  // An item whose channel is disabled after it took its CORDIC slot is dropped at the peak
  // pick's context read, so its result is left unused there.
  a_cordic_align :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid |-> cordic_out)
  else $error("det: CORDIC result out of step with the peak pick");

  a_cordic_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    cordic_out && !ctl_valid |-> $past(ctl_in && !ctl_keep))
  else $error("det: CORDIC result unused without a dropped item");

  c_cordic_unused :
  cover property (@(posedge clk) disable iff (!rst_n) cordic_out && !ctl_valid);

  // seeds leave a fixed time after the sixth output that follows the crossing
  a_seed_items :
  assert property (@(posedge clk) disable iff (!rst_n) seed |-> picking[seed_ch] && since_open[seed_ch] == 4'(PICK_ITEMS))
  else $error("det ch %0d: seed not after the sixth output of the pick", $sampled(seed_ch));

  a_seed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) seed |-> now - final_at[seed_ch] == SEED_LAT)
  else $error("det ch %0d: seed late after its derotation output", $sampled(seed_ch));

  // timing seed, carrier seed and DETECTED count leave together
  a_seed_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seed == tseed) && (seed == stat) && (!seed || (tseed_ch == seed_ch && stat_ch == {1'(LANE), seed_ch})))
  else $error("det: seeds and DETECTED count out of step");

  a_seed_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({seed, tseed, stat}))
  else $error("det: unknown seed valid");

  c_seed :
  cover property (@(posedge clk) disable iff (!rst_n) seed);

  c_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) rearm);

endmodule
