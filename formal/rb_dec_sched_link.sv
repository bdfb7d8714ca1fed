// Scheduler properties for the wait bound
module rb_dec_sched_link #(
    parameter NCH  = 4,
    parameter CH_W = 2
) (
    input wire            clk,
    input wire            init,
    input wire [ NCH-1:0] chunk_due,
    input wire [ NCH-1:0] marker_due,
    input wire            pop,
    input wire [CH_W-1:0] pop_ch,
    input wire            issue_chunk,
    input wire            issue_marker,
    input wire [CH_W-1:0] issue_ch
);

  reg     [NCH-1:0] due_prev_q;
  integer           c;

  // ready chunks of the clock before that were not issued
  always @(posedge clk) begin
    for (c = 0; c < NCH; c = c + 1) begin
      due_prev_q[c] <= !init && chunk_due[c] && !(issue_chunk && (issue_ch == c));
    end
  end

  always @(posedge clk) begin
    if (!init) begin
      // a ticket that leaves while its channel has a ready chunk issues that chunk
      if (pop && chunk_due[pop_ch]) begin
        assert (issue_chunk && (issue_ch == pop_ch));
      end

      // markers leave lowest channel first
      if (issue_marker) begin
        for (c = 0; c < NCH; c = c + 1) begin
          if (c < issue_ch) begin
            assert (!marker_due[c]);
          end
        end
      end

      // a ready chunk stays ready until it is issued or its burst is aborted
      for (c = 0; c < NCH; c = c + 1) begin
        if (due_prev_q[c]) begin
          assert (chunk_due[c] || marker_due[c]);
        end
      end
    end
  end

endmodule
