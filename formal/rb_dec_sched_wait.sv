// Scheduler wait bound
module rb_dec_sched_wait #(
    parameter NCH       = 4,
    parameter CH_W      = 2,
    parameter BOUND     = 24,
    // clocks between two events of one lane, and between two descriptors of one channel
    parameter LANE_GAP  = 4,
    parameter BURST_GAP = 16,
    // longest run of clocks in which a ready input may stay low
    parameter READY_GAP = 1
) (
    input wire            clk,
    input wire            init,
    input wire [ NCH-1:0] due,
    input wire            issue,
    input wire [CH_W-1:0] issue_ch,
    input wire [     1:0] lane_event,
    input wire [ NCH-1:0] burst_event,
    input wire            chunk_ready,
    input wire            marker_ready
);

  localparam LG_W = $clog2(LANE_GAP + 1);
  localparam BG_W = $clog2(BURST_GAP + 1);
  localparam RG_W = $clog2(READY_GAP + 2);
  localparam WAIT_W = $clog2(BOUND + 2);

  reg     [    2*LG_W-1:0] lane_gap_q;
  reg     [  NCH*BG_W-1:0] burst_gap_q;
  reg     [      RG_W-1:0] chunk_gap_q;
  reg     [      RG_W-1:0] marker_gap_q;
  reg     [NCH*WAIT_W-1:0] wait_q;
  integer                  c;
  integer                  l;

  // rate-limited lanes and bursts, and a datapath that refuses for READY_GAP clocks at most
  always @(*) begin
    if (!init) begin
      for (l = 0; l < 2; l = l + 1) begin
        if (lane_gap_q[l*LG_W+:LG_W] != 0) begin
          assume (!lane_event[l]);
        end
      end
      for (c = 0; c < NCH; c = c + 1) begin
        if (burst_gap_q[c*BG_W+:BG_W] != 0) begin
          assume (!burst_event[c]);
        end
      end
      if (chunk_gap_q >= READY_GAP) begin
        assume (chunk_ready);
      end
      if (marker_gap_q >= READY_GAP) begin
        assume (marker_ready);
      end
    end
  end

  // count clocks that a channel has a ready chunk and nothing issued for it
  always @(posedge clk) begin
    if (init) begin
      lane_gap_q   <= {(2 * LG_W) {1'b0}};
      burst_gap_q  <= {(NCH * BG_W) {1'b0}};
      chunk_gap_q  <= {RG_W{1'b0}};
      marker_gap_q <= {RG_W{1'b0}};
      wait_q       <= {(NCH * WAIT_W) {1'b0}};
    end else begin
      for (l = 0; l < 2; l = l + 1) begin
        if (lane_event[l]) begin
          lane_gap_q[l*LG_W+:LG_W] <= LANE_GAP - 1;
        end else if (lane_gap_q[l*LG_W+:LG_W] != 0) begin
          lane_gap_q[l*LG_W+:LG_W] <= lane_gap_q[l*LG_W+:LG_W] - 1'b1;
        end
      end
      for (c = 0; c < NCH; c = c + 1) begin
        if (burst_event[c]) begin
          burst_gap_q[c*BG_W+:BG_W] <= BURST_GAP - 1;
        end else if (burst_gap_q[c*BG_W+:BG_W] != 0) begin
          burst_gap_q[c*BG_W+:BG_W] <= burst_gap_q[c*BG_W+:BG_W] - 1'b1;
        end
      end
      chunk_gap_q  <= chunk_ready ? {RG_W{1'b0}} : chunk_gap_q + 1'b1;
      marker_gap_q <= marker_ready ? {RG_W{1'b0}} : marker_gap_q + 1'b1;
      for (c = 0; c < NCH; c = c + 1) begin
        if (due[c] && !(issue && (issue_ch == c)) && (wait_q[c*WAIT_W+:WAIT_W] <= BOUND)) begin
          wait_q[c*WAIT_W+:WAIT_W] <= wait_q[c*WAIT_W+:WAIT_W] + 1'b1;
        end else if (!due[c] || (issue && (issue_ch == c))) begin
          wait_q[c*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end
      end
    end
  end

  // the bound
  always @(posedge clk) begin
    if (!init) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert (wait_q[c*WAIT_W+:WAIT_W] < BOUND);
      end
    end
  end

  // counters stay in range
  always @(posedge clk) begin
    if (!init) begin
      for (l = 0; l < 2; l = l + 1) begin
        assert (lane_gap_q[l*LG_W+:LG_W] < LANE_GAP);
      end
      for (c = 0; c < NCH; c = c + 1) begin
        assert (burst_gap_q[c*BG_W+:BG_W] < BURST_GAP);
      end
      assert (chunk_gap_q <= READY_GAP && marker_gap_q <= READY_GAP);
    end
  end

endmodule
