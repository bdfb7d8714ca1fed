// Scheduler wait bound
module rb_dec_sched_wait #(
    parameter NCH   = 4,
    parameter CH_W  = 2,
    parameter BOUND = 24
) (
    input wire            clk,
    input wire            init,
    input wire [ NCH-1:0] due,
    input wire            issue,
    input wire [CH_W-1:0] issue_ch,
    input wire [     1:0] lane_event,
    input wire            chunk_ready,
    input wire            marker_ready
);

  // clocks between two events of one lane, and the longest run of either ready low
  localparam LANE_GAP = 4;
  localparam READY_GAP = 1;

  reg     [3:0] lane_gap_q   [    0:1];
  reg     [1:0] chunk_gap_q;
  reg     [1:0] marker_gap_q;
  reg     [5:0] wait_q       [0:NCH-1];
  integer       c;
  integer       l;

  // rate-limited lanes and a fair datapath
  always @(*) begin
    if (!init) begin
      for (l = 0; l < 2; l = l + 1) begin
        if (lane_gap_q[l] != 0) begin
          assume (!lane_event[l]);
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

  // count clocks that a channel has work due and nothing issued for it
  always @(posedge clk) begin
    if (init) begin
      lane_gap_q[0] <= 4'd0;
      lane_gap_q[1] <= 4'd0;
      chunk_gap_q   <= 2'd0;
      marker_gap_q  <= 2'd0;
      for (c = 0; c < NCH; c = c + 1) begin
        wait_q[c] <= 6'd0;
      end
    end else begin
      for (l = 0; l < 2; l = l + 1) begin
        if (lane_event[l]) begin
          lane_gap_q[l] <= LANE_GAP - 1;
        end else if (lane_gap_q[l] != 0) begin
          lane_gap_q[l] <= lane_gap_q[l] - 4'd1;
        end
      end
      chunk_gap_q  <= chunk_ready ? 2'd0 : chunk_gap_q + 2'd1;
      marker_gap_q <= marker_ready ? 2'd0 : marker_gap_q + 2'd1;
      for (c = 0; c < NCH; c = c + 1) begin
        if (due[c] && !(issue && (issue_ch == c))) begin
          wait_q[c] <= wait_q[c] + 6'd1;
        end else begin
          wait_q[c] <= 6'd0;
        end
      end
    end
  end

  // the bound
  always @(posedge clk) begin
    if (!init) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert (wait_q[c] < BOUND);
      end
    end
  end

endmodule
