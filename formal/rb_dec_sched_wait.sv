// Scheduler wait bound
module rb_dec_sched_wait #(
    parameter NCH  = 4,
    parameter CH_W = 2,
    parameter Q_W  = 4,
    parameter QCAP = 4,
    parameter AGE  = 9
) (
    input wire            clk,
    input wire            init,
    // the channel whose wait is bounded, fixed for the run
    input wire [CH_W-1:0] watch,
    input wire            accepted,
    input wire [ NCH-1:0] chunk_due,
    input wire [ NCH-1:0] marker_due,
    input wire            issue_chunk,
    input wire            issue_marker,
    input wire [CH_W-1:0] issue_ch,
    input wire            pop,
    input wire [CH_W-1:0] pop_ch,
    // queue heads
    input wire [   Q_W:0] fill_count,
    input wire [   Q_W:0] end_count,
    input wire            fill_pop,
    input wire            end_pop,
    input wire [     3:0] fill_age,
    input wire [     3:0] end_age,
    input wire            fill_held,
    input wire            end_held,
    input wire            fill_stuck,
    input wire            end_spare,
    // the watched channel's first ticket in each queue
    input wire            fill_has,
    input wire [   Q_W:0] fill_ahead,
    input wire            end_has,
    input wire [   Q_W:0] end_ahead,
    input wire [ NCH-1:0] rr_mask
);

  // Accepted clocks that a head can wait: a fill head AGE, then at most one for its marker. A
  // burst-end head AGE, then at most two for the fill queue and two for its own marker.
  localparam FILL_TURN = AGE + 2;
  localparam END_TURN = AGE + 5;
  localparam AHEAD = (NCH - 1) * QCAP;
  localparam CHUNK_BOUND = (AHEAD + 1) * END_TURN - 1;
  localparam MARKER_BOUND = NCH + 4;
  localparam W = 10;

  integer c;

  reg [CH_W-1:0] watch_q;
  always @(posedge clk) begin
    watch_q <= watch;
  end
  always @(*) begin
    if (!init) begin
      assume (watch == watch_q);
    end
  end

  // events of an accepted clock in which a queue head has waited AGE
  wire fill_aged = (fill_count != 0) && (fill_age == AGE);
  wire end_aged = (end_count != 0) && (end_age == AGE);
  wire fill_call = accepted && fill_aged && fill_held;
  wire fill_take = accepted && fill_aged && !fill_held;
  wire end_call = accepted && !fill_aged && end_aged && end_held;
  wire end_take = accepted && !fill_aged && end_aged && !end_held;

  // accepted clocks that each head has waited, without the limit at AGE
  reg [5:0] fill_wait_q;
  reg [5:0] end_wait_q;
  always @(posedge clk) begin
    if (init || fill_pop || (fill_count == 0)) begin
      fill_wait_q <= 6'd0;
    end else if (accepted) begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
    if (init || end_pop || (end_count == 0)) begin
      end_wait_q <= 6'd0;
    end else if (accepted) begin
      end_wait_q <= end_wait_q + 1'b1;
    end
  end

  // events while the burst-end head is aged
  reg [1:0] phase_calls_q;
  reg [1:0] phase_takes_q;
  reg [1:0] phase_end_calls_q;
  reg       phase_fill_pop_q;
  reg       called_q;
  always @(posedge clk) begin
    if (init || end_pop || (end_count == 0)) begin
      phase_calls_q     <= 2'd0;
      phase_takes_q     <= 2'd0;
      phase_end_calls_q <= 2'd0;
      phase_fill_pop_q  <= 1'b0;
      called_q          <= 1'b0;
    end else if (end_aged) begin
      phase_calls_q     <= phase_calls_q + fill_call;
      phase_takes_q     <= phase_takes_q + fill_take;
      phase_end_calls_q <= phase_end_calls_q + end_call;
      phase_fill_pop_q  <= phase_fill_pop_q || fill_pop;
      called_q          <= end_call || (called_q && !fill_pop);
    end
  end

  // head invariants
  always @(posedge clk) begin
    if (!init) begin
      assert (fill_wait_q <= AGE + 1);
      assert (fill_age == ((fill_wait_q >= AGE) ? AGE : fill_wait_q));
      if (fill_wait_q == AGE + 1) begin
        assert (!fill_stuck);
      end

      assert (end_wait_q <= AGE + 4);
      assert (end_age == ((end_wait_q >= AGE) ? AGE : end_wait_q));
      if (end_wait_q < AGE) begin
        assert (phase_calls_q == 0 && phase_takes_q == 0 && phase_end_calls_q == 0);
        assert (!phase_fill_pop_q && !called_q);
      end else begin
        assert (end_wait_q - AGE == phase_calls_q + phase_takes_q + phase_end_calls_q);
      end
      assert (phase_calls_q <= 1 && phase_takes_q <= phase_fill_pop_q);
      assert (phase_end_calls_q <= 1 + phase_fill_pop_q);
      if (phase_fill_pop_q) begin
        assert (fill_wait_q + AGE <= end_wait_q);
      end
      if ((phase_calls_q != 0) && !phase_fill_pop_q) begin
        assert (fill_wait_q == AGE + 1);
      end
      if (phase_end_calls_q == 1 + phase_fill_pop_q) begin
        assert (called_q);
      end
      if (called_q) begin
        assert (end_spare);
      end
    end
  end

  // a ticket that leaves while its channel has a ready chunk issues that chunk
  always @(posedge clk) begin
    if (!init && pop && chunk_due[pop_ch]) begin
      assert (issue_chunk && (issue_ch == pop_ch));
    end
  end

  // chunk wait, with the queues that held a ticket of the channel when it began
  reg            chunk_active_q;
  reg  [W-1:0]   chunk_wait_q;
  reg            by_fill_q;
  reg            by_end_q;
  wire           chunk_due_now = chunk_due[watch];
  wire           chunk_served = issue_chunk && (issue_ch == watch);
  wire [W-1:0]   chunk_wait = chunk_active_q ? chunk_wait_q : {W{1'b0}};
  wire           by_fill = chunk_active_q ? by_fill_q : fill_has;
  wire           by_end = chunk_active_q ? by_end_q : end_has;
  always @(posedge clk) begin
    if (init || !chunk_due_now || chunk_served) begin
      chunk_active_q <= 1'b0;
      chunk_wait_q   <= {W{1'b0}};
      by_fill_q      <= 1'b0;
      by_end_q       <= 1'b0;
    end else begin
      chunk_active_q <= 1'b1;
      chunk_wait_q   <= chunk_wait + accepted;
      by_fill_q      <= by_fill;
      by_end_q       <= by_end;
    end
  end

  always @(posedge clk) begin
    if (!init) begin
      assert (fill_ahead <= AHEAD && end_ahead <= AHEAD);
      if (chunk_due_now) begin
        assert (by_fill || by_end);
        if (by_fill) begin
          assert (fill_has);
          assert (chunk_wait + FILL_TURN * fill_ahead <= AHEAD * FILL_TURN + fill_wait_q);
        end
        if (by_end) begin
          assert (end_has);
          assert (chunk_wait + END_TURN * end_ahead <= AHEAD * END_TURN + end_wait_q);
        end
        assert (chunk_wait <= CHUNK_BOUND);
      end
    end
  end

  // Markers ahead of the watched channel in the round robin: the channels of the mask from the
  // lowest up, then the rest from the lowest up.
  reg [CH_W:0] rr_ahead;
  always @(*) begin
    rr_ahead = {(CH_W + 1) {1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      if (rr_mask[watch] ? (rr_mask[c] && (c < watch)) : (rr_mask[c] || (c < watch))) begin
        rr_ahead = rr_ahead + 1'b1;
      end
    end
  end

  // marker wait, with the turns of the queue heads in it
  reg          marker_active_q;
  reg  [W-1:0] marker_wait_q;
  reg  [1:0]   fill_calls_q;
  reg  [1:0]   fill_takes_q;
  reg  [1:0]   end_calls_q;
  reg  [1:0]   end_takes_q;
  reg          fill_popped_q;
  reg          end_popped_q;
  wire         marker_due_now = marker_due[watch];
  wire         marker_served = issue_marker && (issue_ch == watch);
  wire [W-1:0] marker_wait = marker_active_q ? marker_wait_q : {W{1'b0}};
  wire [1:0]   fill_calls = marker_active_q ? fill_calls_q : 2'd0;
  wire [1:0]   fill_takes = marker_active_q ? fill_takes_q : 2'd0;
  wire [1:0]   end_calls = marker_active_q ? end_calls_q : 2'd0;
  wire [1:0]   end_takes = marker_active_q ? end_takes_q : 2'd0;
  wire         fill_popped = marker_active_q && fill_popped_q;
  wire         end_popped = marker_active_q && end_popped_q;
  always @(posedge clk) begin
    if (init || !marker_due_now || marker_served) begin
      marker_active_q <= 1'b0;
      marker_wait_q   <= {W{1'b0}};
      fill_calls_q    <= 2'd0;
      fill_takes_q    <= 2'd0;
      end_calls_q     <= 2'd0;
      end_takes_q     <= 2'd0;
      fill_popped_q   <= 1'b0;
      end_popped_q    <= 1'b0;
    end else begin
      marker_active_q <= 1'b1;
      marker_wait_q   <= marker_wait + accepted;
      fill_calls_q    <= fill_calls + fill_call;
      fill_takes_q    <= fill_takes + fill_take;
      end_calls_q     <= end_calls + end_call;
      end_takes_q     <= end_takes + end_take;
      fill_popped_q   <= fill_popped || fill_pop;
      end_popped_q    <= end_popped || end_pop;
    end
  end

  always @(posedge clk) begin
    if (!init) begin
      for (c = 0; c + 1 < NCH; c = c + 1) begin
        assert (!rr_mask[c] || rr_mask[c+1]);
      end
      if (marker_due_now) begin
        assert (marker_wait + rr_ahead <= NCH - 1 + fill_calls + fill_takes + end_calls + end_takes);
        assert (fill_calls <= 1 && fill_takes <= fill_popped && end_takes <= end_popped);
        assert (end_calls <= 2);
        if (fill_popped) begin
          assert (fill_wait_q <= marker_wait);
        end
        if (end_popped) begin
          assert (end_wait_q <= marker_wait);
        end
        if ((fill_calls != 0) && !fill_popped) begin
          assert (fill_wait_q == AGE + 1);
        end
        if (!end_popped) begin
          assert (end_calls <= phase_end_calls_q);
        end
        assert (marker_wait <= MARKER_BOUND);
      end
    end
  end

  // long waits are reachable, so the rules leave room for them
  always @(posedge clk) begin
    if (!init) begin
      cover (chunk_due_now && (chunk_wait == AGE));
      cover (marker_due_now && (marker_wait == 2));
      cover (fill_take && (end_count != 0));
    end
  end

endmodule
