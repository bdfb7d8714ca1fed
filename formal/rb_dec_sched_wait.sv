// Scheduler wait bound
module rb_dec_sched_wait #(
    parameter NCH    = 4,
    parameter CH_W   = 2,
    parameter DEPTH  = 16,
    parameter QCAP   = 4,
    // descriptors another channel may post during one wait
    parameter BURSTS = 2
) (
    input wire            clk,
    // the channel whose wait is bounded, fixed for the run
    input wire [CH_W-1:0] watch,
    // lane events per channel
    input wire [ NCH-1:0] burst,
    input wire [ NCH-1:0] ticket,
    input wire [ NCH-1:0] final_ticket,
    input wire [ NCH-1:0] abort,
    input wire [ NCH-1:0] kill,
    // scheduler outputs
    input wire            accepted,
    input wire            pop,
    input wire [CH_W-1:0] head,
    // tickets ahead of the watched channel's next ticket once its first one leaves
    input wire [NCH*($clog2(DEPTH)+1)-1:0] next_ahead,
    input wire            issue,
    input wire [CH_W-1:0] issue_ch,
    input wire            retire,
    input wire            marker,
    input wire [CH_W-1:0] marker_ch,
    input wire            due
);

  // Work that can go ahead of a ready chunk: the tickets ahead of its channel's first ticket, and
  // for every other channel one marker per held descriptor, one burst-end ticket for an open
  // burst and both of these again for each descriptor it posts during the wait.
  localparam BASE = (NCH - 1) * (QCAP + 3);
  localparam CHUNK_BOUND = BASE + 2 * BURSTS * (NCH - 1);
  localparam MARKER_BOUND = (2 + BURSTS) * (NCH - 1);
  localparam Q_W = $clog2(DEPTH);
  localparam WAIT_W = $clog2(CHUNK_BOUND + 2);
  localparam SUM_W = WAIT_W + 2;

  integer c;

  // reset in the first clock only
  reg     init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Descriptors per channel (oldest first, with their abort flags) and the burst the lane writes,
  // as in the reference of the prove task, which shows that the scheduler's state matches it.
  // The ticket queues are kept as counts per channel: tickets in each queue, and those ahead of
  // the watched channel's first ticket there (all of them while it has none there). Which of the
  // tickets ahead leaves first is left free, so every first-in first-out order is covered.
  reg [NCH-1:0] held0_q;
  reg [NCH-1:0] held1_q;
  reg [NCH-1:0] abort0_q;
  reg [NCH-1:0] abort1_q;
  reg [NCH-1:0] open_q;
  reg [Q_W:0] end_q[0:NCH-1];
  reg [Q_W:0] fill_q[0:NCH-1];
  reg [Q_W:0] end_ahead_q[0:NCH-1];
  reg [Q_W:0] fill_ahead_q[0:NCH-1];
  reg [CH_W-1:0] watch_q;

  reg [Q_W+1:0] queued[0:NCH-1];
  reg [Q_W+2:0] end_total;
  reg [Q_W+2:0] fill_total;
  reg [Q_W+2:0] end_before;
  reg [Q_W+2:0] fill_before;
  always @(*) begin
    end_total   = {(Q_W + 3) {1'b0}};
    fill_total  = {(Q_W + 3) {1'b0}};
    end_before  = {(Q_W + 3) {1'b0}};
    fill_before = {(Q_W + 3) {1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      queued[c]   = {1'b0, end_q[c]} + {1'b0, fill_q[c]};
      end_total   = end_total + end_q[c];
      fill_total  = fill_total + fill_q[c];
      end_before  = end_before + end_ahead_q[c];
      fill_before = fill_before + fill_ahead_q[c];
    end
  end

  // the watched channel's first ticket is at the head of its queue
  wire end_first = (end_q[watch] != 0) && (end_before == 0);
  wire fill_first = (fill_q[watch] != 0) && (fill_before == 0);
  wire from_end = (end_total != 0);
  wire [CH_W-1:0] pop_ch = (from_end ? end_first : fill_first) ? watch : head;
  wire [NCH-1:0] marker_due = held0_q & abort0_q;
  wire waiting = due || marker_due[watch];
  wire served = (issue && (issue_ch == watch)) || (marker && (marker_ch == watch));
  reg [Q_W+2:0] work;
  always @(*) begin
    work = end_total + fill_total;
    for (c = 0; c < NCH; c = c + 1) begin
      work = work + (held0_q[c] && abort0_q[c]) + (held1_q[c] && abort1_q[c]);
    end
  end

  // a ready chunk of the clock before that was not issued
  reg due_q;
  always @(posedge clk) begin
    due_q <= !init_q && due && !(issue && (issue_ch == watch));
  end

  // lane rules of the prove task
  always @(*) begin
    if (!init_q) begin
      assume (watch == watch_q);
      for (c = 0; c < NCH; c = c + 1) begin
        if (burst[c]) begin
          assume (!open_q[c] && !kill[c] && !held1_q[c]);
        end
        if (ticket[c]) begin
          assume (open_q[c] && !kill[c] && (queued[c] < QCAP));
        end
        if (abort[c]) begin
          assume (open_q[c] && !kill[c]);
        end
      end
    end
  end

  // what the prove task shows of the scheduler's outputs
  always @(*) begin
    if (!init_q) begin
      if (pop && from_end && !end_first) begin
        assume ((head != watch) && (end_ahead_q[head] != 0));
      end
      if (pop && !from_end) begin
        assume (fill_total != 0);
      end
      if (pop && !from_end && !fill_first) begin
        assume ((head != watch) && (fill_ahead_q[head] != 0));
      end
      if (accepted && (work != 0)) begin
        assume (pop || marker);
      end
      if (accepted && (marker_due != 0)) begin
        assume (marker);
      end
      if (marker) begin
        assume (marker_due[marker_ch]);
        for (c = 0; c < NCH; c = c + 1) begin
          if (c < marker_ch) begin
            assume (!marker_due[c]);
          end
        end
      end
      if (issue) begin
        assume (held0_q[issue_ch] && !abort0_q[issue_ch]);
      end
      if (issue && retire) begin
        assume (!open_q[issue_ch] || held1_q[issue_ch]);
      end
      if (due) begin
        assume (held0_q[watch] && !abort0_q[watch] && (queued[watch] != 0));
      end
      if (pop && due && (pop_ch == watch)) begin
        assume (issue && (issue_ch == watch));
      end
      if (due_q) begin
        assume (due || marker_due[watch]);
      end
    end
  end


  // advance descriptors, lanes and queues
  always @(posedge clk) begin
    if (init_q) begin
      held0_q      <= {NCH{1'b0}};
      held1_q      <= {NCH{1'b0}};
      abort0_q     <= {NCH{1'b0}};
      abort1_q     <= {NCH{1'b0}};
      open_q       <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        end_q[c]        <= {(Q_W + 1) {1'b0}};
        fill_q[c]       <= {(Q_W + 1) {1'b0}};
        end_ahead_q[c]  <= {(Q_W + 1) {1'b0}};
        fill_ahead_q[c] <= {(Q_W + 1) {1'b0}};
      end
      watch_q <= watch;
    end else begin : step
      reg            h0     [0:NCH-1];
      reg            h1     [0:NCH-1];
      reg            a0     [0:NCH-1];
      reg            a1     [0:NCH-1];
      reg [   Q_W:0] end_n  [0:NCH-1];
      reg [   Q_W:0] fill_n [0:NCH-1];
      reg [   Q_W:0] end_a  [0:NCH-1];
      reg [   Q_W:0] fill_a [0:NCH-1];

      for (c = 0; c < NCH; c = c + 1) begin
        h0[c] = held0_q[c];
        h1[c] = held1_q[c];
        a0[c] = abort0_q[c];
        a1[c] = abort1_q[c];

        // an abort hits the burst the lane writes, a disable or a start every descriptor
        if (abort[c]) begin
          if (h1[c]) begin
            a1[c] = 1'b1;
          end else begin
            a0[c] = 1'b1;
          end
        end
        if (kill[c]) begin
          a0[c] = 1'b1;
          a1[c] = 1'b1;
        end

        // a marker or the final chunk retires the oldest descriptor
        if ((marker && (marker_ch == c)) || (issue && retire && (issue_ch == c))) begin
          h0[c] = h1[c];
          a0[c] = a1[c];
          h1[c] = 1'b0;
        end

        // a new descriptor goes behind
        if (burst[c]) begin
          if (h0[c]) begin
            h1[c] = 1'b1;
            a1[c] = 1'b0;
          end else begin
            h0[c] = 1'b1;
            a0[c] = 1'b0;
          end
        end

        held0_q[c]  <= h0[c];
        held1_q[c]  <= h1[c];
        abort0_q[c] <= a0[c];
        abort1_q[c] <= a1[c];
        open_q[c]   <= (open_q[c] || burst[c]) && !kill[c] && !abort[c] &&
            !(ticket[c] && final_ticket[c]);
      end

      // leave from the burst-end queue first, then join in channel order
      for (c = 0; c < NCH; c = c + 1) begin
        end_n[c]   = end_q[c];
        fill_n[c]  = fill_q[c];
        end_a[c]   = end_ahead_q[c];
        fill_a[c]  = fill_ahead_q[c];
      end
      if (pop) begin
        for (c = 0; c < NCH; c = c + 1) begin
          if (from_end && (pop_ch == c)) begin
            end_n[c] = end_n[c] - 1'b1;
            if (c != watch) begin
              end_a[c] = end_a[c] - 1'b1;
            end
          end
          if (!from_end && (pop_ch == c)) begin
            fill_n[c] = fill_n[c] - 1'b1;
            if (c != watch) begin
              fill_a[c] = fill_a[c] - 1'b1;
            end
          end
        end
      end

      // behind a first ticket that leaves, any of the others can be next
      for (c = 0; c < NCH; c = c + 1) begin
        if (pop && from_end && end_first && (c != watch)) begin
          end_a[c] = (end_n[watch] == 0) ? end_n[c] :
              (next_ahead[(Q_W+1)*c+:Q_W+1] < end_n[c]) ? next_ahead[(Q_W+1)*c+:Q_W+1] : end_n[c];
        end
        if (pop && !from_end && fill_first && (c != watch)) begin
          fill_a[c] = (fill_n[watch] == 0) ? fill_n[c] :
              (next_ahead[(Q_W+1)*c+:Q_W+1] < fill_n[c]) ? next_ahead[(Q_W+1)*c+:Q_W+1] : fill_n[c];
        end
      end
      for (c = 0; c < NCH; c = c + 1) begin
        if (ticket[c] && final_ticket[c]) begin
          if ((end_n[watch] == 0) && (c != watch)) begin
            end_a[c] = end_a[c] + 1'b1;
          end
          end_n[c] = end_n[c] + 1'b1;
        end
        if (ticket[c] && !final_ticket[c]) begin
          if ((fill_n[watch] == 0) && (c != watch)) begin
            fill_a[c] = fill_a[c] + 1'b1;
          end
          fill_n[c] = fill_n[c] + 1'b1;
        end
      end
      for (c = 0; c < NCH; c = c + 1) begin
        end_q[c]        <= end_n[c];
        fill_q[c]       <= fill_n[c];
        end_ahead_q[c]  <= (c == watch) ? {(Q_W + 1) {1'b0}} : end_a[c];
        fill_ahead_q[c] <= (c == watch) ? {(Q_W + 1) {1'b0}} : fill_a[c];
      end
      watch_q      <= watch;
    end
  end

  // An abort turns a chunk's wait into a marker's, which is counted afresh from that clock.
  reg               marker_q;
  reg  [WAIT_W-1:0] wait_q;
  reg  [ 2*NCH-1:0] posts_q;
  wire              fresh = marker_due[watch] && !marker_q;
  wire [WAIT_W-1:0] wait_now = fresh ? {WAIT_W{1'b0}} : wait_q;
  wire [ 2*NCH-1:0] posts_now = fresh ? {(2 * NCH) {1'b0}} : posts_q;

  // no channel posts more than BURSTS descriptors while the watched channel waits
  always @(*) begin
    if (!init_q && waiting && !served) begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (posts_now[2*c+:2] == BURSTS) begin
          assume (!burst[c]);
        end
      end
    end
  end

  // count accepted clocks of the wait, and descriptors posted meanwhile
  always @(posedge clk) begin
    marker_q <= !init_q && marker_due[watch];
    if (init_q || !waiting || served) begin
      wait_q  <= {WAIT_W{1'b0}};
      posts_q <= {(2 * NCH) {1'b0}};
    end else begin
      wait_q  <= wait_now + accepted;
      posts_q <= posts_now;
      for (c = 0; c < NCH; c = c + 1) begin
        if (burst[c] && (c != watch)) begin
          posts_q[2*c+:2] <= posts_now[2*c+:2] + 1'b1;
        end
      end
    end
  end

  // work ahead of the watched channel, per other channel
  reg [SUM_W-1:0] ahead       [0:NCH-1];
  reg [SUM_W-1:0] rank        [0:NCH-1];
  reg [SUM_W-1:0] chunk_rank;
  reg [SUM_W-1:0] chunk_limit;
  reg [SUM_W-1:0] marker_rank;
  reg [SUM_W-1:0] marker_limit;
  always @(*) begin
    chunk_rank   = wait_now;
    chunk_limit  = BASE;
    marker_rank  = wait_now;
    marker_limit = {SUM_W{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      ahead[c] = (end_q[watch] != 0) ? end_ahead_q[c] : end_q[c] + fill_ahead_q[c];
      rank[c] = ahead[c] + held0_q[c] + held1_q[c] + open_q[c];
      if (c != watch) begin
        chunk_rank  = chunk_rank + rank[c];
        chunk_limit = chunk_limit + 2 * posts_now[2*c+:2];
      end
      if (c < watch) begin
        marker_rank  = marker_rank + held0_q[c] + held1_q[c];
        marker_limit = marker_limit + 2 + posts_now[2*c+:2];
      end
    end
  end

  // the model's own invariants, the ranking invariants and the bounds they give
  always @(posedge clk) begin
    if (!init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert (end_q[c] <= QCAP && fill_q[c] <= QCAP && queued[c] <= QCAP);
        assert (end_ahead_q[c] <= end_q[c] && fill_ahead_q[c] <= fill_q[c]);
        if (end_q[watch] == 0) begin
          assert (end_ahead_q[c] == ((c == watch) ? 0 : end_q[c]));
        end
        if (fill_q[watch] == 0) begin
          assert (fill_ahead_q[c] == ((c == watch) ? 0 : fill_q[c]));
        end
        if (c == watch) begin
          assert (end_ahead_q[c] == 0 && fill_ahead_q[c] == 0);
        end
        assert (held0_q[c] || !held1_q[c]);
        assert (!open_q[c] || (held1_q[c] ? !abort1_q[c] : (held0_q[c] && !abort0_q[c])));
        assert (ahead[c] <= queued[c]);
        assert (posts_q[2*c+:2] <= BURSTS);
      end
      if (!waiting) begin
        assert (wait_q == 0 && posts_q == 0);
      end
      if (marker_q && !marker_due[watch]) begin
        assert (wait_q == 0 && posts_q == 0);
      end
      if (due) begin
        assert (chunk_rank <= chunk_limit);
        assert (wait_now <= CHUNK_BOUND);
      end
      if (marker_due[watch]) begin
        assert (marker_rank <= marker_limit);
        assert (wait_now <= MARKER_BOUND);
      end
    end
  end

  // long waits are reachable, so the rules leave room for them
  always @(posedge clk) begin
    if (!init_q) begin
      cover (due && (wait_now == 10) && (posts_now != 0));
      cover (marker_due[watch] && (wait_now == 4));
    end
  end

endmodule
