// Scheduler proof harness at four channels
module rb_dec_sched_fv #(
    parameter DEPTH = 16,
    // tickets a lane leaves waiting per channel, standing for the soft-buffer capacity
    parameter QCAP  = 4,
    // accepted clocks after which a queue head goes first
    parameter AGE   = 9
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] enable,
    input wire [3:0] start,
    input wire [1:0] bd_valid,
    input wire [1:0] bd_ch,
    input wire [3:0] bd_tag,
    input wire [1:0] bd_start,
    input wire [3:0] bd_count,
    input wire [1:0] tk_valid,
    input wire [1:0] tk_ch,
    input wire [3:0] tk_tag,
    input wire [1:0] tk_final,
    input wire [1:0] ab_valid,
    input wire [1:0] ab_ch,
    input wire [3:0] ab_tag,
    input wire [1:0] ab_resume,
    input wire       chunk_ready,
    input wire       marker_ready,
    // the channel whose wait the bound task follows
    input wire [1:0] watch
);

  localparam NCH = 4;
  localparam CH_W = 2;
  localparam TAG_W = 2;
  localparam CNT_W = 2;
  localparam A_W = CNT_W + 1;
  localparam PTR_W = 1;
  localparam PEND_W = 5;
  localparam Q_W = $clog2(DEPTH);
  wire                  sc_issue;
  wire                  sc_marker;
  wire [      CH_W-1:0] sc_ch;
  wire [     TAG_W-1:0] sc_tag;
  wire [     CNT_W-1:0] sc_k;
  wire                  sc_final;
  wire [     PTR_W-1:0] sc_start;
  wire [     PTR_W-1:0] sc_resume;
  wire                  sc_nofree;
  wire                  sc_tk_pop;
  wire [      CH_W-1:0] sc_tk_pop_ch;
  wire [       NCH-1:0] sc_busy;
  wire [NCH*PEND_W-1:0] sc_pend;
  wire [         Q_W:0] sc_end_count;
  wire [         Q_W:0] sc_fill_count;
  wire                  sc_tk_lost;
  wire                  sc_bd_lost;

  rb_dec_sched #(
      .NCH       (NCH),
      .CH_W      (CH_W),
      .LCH_W     (1),
      .TAG_W     (TAG_W),
      .CNT_W     (CNT_W),
      .PTR_W     (PTR_W),
      .FILL_DEPTH(DEPTH),
      .END_DEPTH (DEPTH),
      .PEND_W    (PEND_W),
      .AGE       (AGE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sc_enable_i      (enable),
      .sc_start_i       (start),
      .sc_bd_valid_i    (bd_valid),
      .sc_bd_ch_i       (bd_ch),
      .sc_bd_tag_i      (bd_tag),
      .sc_bd_start_i    (bd_start),
      .sc_bd_count_i    (bd_count),
      .sc_tk_valid_i    (tk_valid),
      .sc_tk_ch_i       (tk_ch),
      .sc_tk_tag_i      (tk_tag),
      .sc_tk_final_i    (tk_final),
      .sc_ab_valid_i    (ab_valid),
      .sc_ab_ch_i       (ab_ch),
      .sc_ab_tag_i      (ab_tag),
      .sc_ab_resume_i   (ab_resume),
      .sc_chunk_ready_i (chunk_ready),
      .sc_marker_ready_i(marker_ready),
      .sc_issue_o       (sc_issue),
      .sc_marker_o      (sc_marker),
      .sc_ch_o          (sc_ch),
      .sc_tag_o         (sc_tag),
      .sc_k_o           (sc_k),
      .sc_final_o       (sc_final),
      .sc_start_o       (sc_start),
      .sc_resume_o      (sc_resume),
      .sc_nofree_o      (sc_nofree),
      .sc_tk_pop_o      (sc_tk_pop),
      .sc_tk_pop_ch_o   (sc_tk_pop_ch),
      .sc_busy_o        (sc_busy),
      .sc_pend_o        (sc_pend),
      .sc_end_count_o   (sc_end_count),
      .sc_fill_count_o  (sc_fill_count),
      .sc_tk_lost_o     (sc_tk_lost),
      .sc_bd_lost_o     (sc_bd_lost)
  );

  // reset in the first clock only
  reg init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end
  always @(*) begin
    assume (rst_n == !init_q);
  end

  // enables of the clock before
  reg [NCH-1:0] enable_prev_q;
  always @(posedge clk) begin
    enable_prev_q <= init_q ? {NCH{1'b0}} : enable;
  end

  // lane model: the burst each channel is writing
  reg              lane_open_q  [0:NCH-1];
  reg              lane_fresh_q [0:NCH-1];
  reg [ TAG_W-1:0] lane_tag_q   [0:NCH-1];
  reg [ CNT_W-1:0] lane_count_q [0:NCH-1];
  reg [   A_W-1:0] lane_sent_q  [0:NCH-1];

  // reference: bursts the decoder still holds per channel, oldest first
  reg              ref_valid_q  [0:NCH-1] [0:1];
  reg              ref_abort_q  [0:NCH-1] [0:1];
  reg              ref_nofree_q [0:NCH-1] [0:1];
  reg [ TAG_W-1:0] ref_tag_q    [0:NCH-1] [0:1];
  reg [ CNT_W-1:0] ref_count_q  [0:NCH-1] [0:1];
  reg [   A_W-1:0] ref_arrived_q[0:NCH-1] [0:1];
  reg [   A_W-1:0] ref_issued_q [0:NCH-1] [0:1];
  reg [ PTR_W-1:0] ref_start_q  [0:NCH-1] [0:1];
  reg [ PTR_W-1:0] ref_resume_q [0:NCH-1] [0:1];
  reg [PEND_W-1:0] ref_queued_q [0:NCH-1];

  integer c, l, j, q;

  // events of this clock per channel
  reg             ev_bd      [0:NCH-1];
  reg             ev_tk      [0:NCH-1];
  reg             ev_ab      [0:NCH-1];
  reg [TAG_W-1:0] ev_bd_tag  [0:NCH-1];
  reg [CNT_W-1:0] ev_bd_cnt  [0:NCH-1];
  reg [PTR_W-1:0] ev_bd_start[0:NCH-1];
  reg [TAG_W-1:0] ev_tk_tag  [0:NCH-1];
  reg             ev_tk_fin  [0:NCH-1];
  reg [TAG_W-1:0] ev_ab_tag  [0:NCH-1];
  reg [PTR_W-1:0] ev_ab_res  [0:NCH-1];
  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      l = c >> 1;
      ev_bd[c] = bd_valid[l] && (bd_ch[l] == c[0]);
      ev_tk[c] = tk_valid[l] && (tk_ch[l] == c[0]);
      ev_ab[c] = ab_valid[l] && (ab_ch[l] == c[0]);
      ev_bd_tag[c] = bd_tag[l*TAG_W+:TAG_W];
      ev_bd_cnt[c] = bd_count[l*CNT_W+:CNT_W];
      ev_bd_start[c] = bd_start[l*PTR_W+:PTR_W];
      ev_tk_tag[c] = tk_tag[l*TAG_W+:TAG_W];
      ev_tk_fin[c] = tk_final[l];
      ev_ab_tag[c] = ab_tag[l*TAG_W+:TAG_W];
      ev_ab_res[c] = ab_resume[l*PTR_W+:PTR_W];
    end
  end

  // lanes post a descriptor, then one ticket per chunk in order, or an abort
  always @(*) begin
    if (!init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (ev_bd[c]) begin
          assume (enable[c] && !start[c] && !lane_open_q[c] && !ref_valid_q[c][1]);
          assume (lane_fresh_q[c] || (ev_bd_tag[c] == lane_tag_q[c] + 1'b1));
        end
        if (ev_tk[c]) begin
          assume (enable[c] && !start[c] && lane_open_q[c] && (ev_tk_tag[c] == lane_tag_q[c]));
          assume (ev_tk_fin[c] == (lane_sent_q[c] == {1'b0, lane_count_q[c]}));
          assume (ref_queued_q[c] < QCAP);
        end
        if (ev_ab[c]) begin
          assume (enable[c] && !start[c] && lane_open_q[c] && (ev_ab_tag[c] == lane_tag_q[c]));
        end
        if (start[c]) begin
          assume (enable[c]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        lane_open_q[c]  <= 1'b0;
        lane_fresh_q[c] <= 1'b1;
        lane_tag_q[c]   <= {TAG_W{1'b0}};
        lane_count_q[c] <= {CNT_W{1'b0}};
        lane_sent_q[c]  <= {A_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (!enable[c] || start[c]) begin
          lane_open_q[c] <= 1'b0;
          if (start[c]) begin
            lane_fresh_q[c] <= 1'b1;
          end
        end else if (ev_bd[c]) begin
          lane_open_q[c]  <= 1'b1;
          lane_fresh_q[c] <= 1'b0;
          lane_tag_q[c]   <= ev_bd_tag[c];
          lane_count_q[c] <= ev_bd_cnt[c];
          lane_sent_q[c]  <= {A_W{1'b0}};
        end else if (ev_ab[c]) begin
          lane_open_q[c] <= 1'b0;
        end else if (ev_tk[c]) begin
          lane_sent_q[c] <= lane_sent_q[c] + 1'b1;
          if (ev_tk_fin[c]) begin
            lane_open_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // reference view of the issue port
  wire              is_chunk = sc_issue && !sc_marker;
  wire              is_marker = sc_issue && sc_marker;
  reg               held_any                          [0:NCH-1];
  reg  [PEND_W-1:0] credits                           [0:NCH-1];
  reg               chunk_due                         [0:NCH-1];
  reg  [       5:0] work;
  reg  [       3:0] markers_due;
  always @(*) begin
    work = {1'b0, sc_end_count} + {1'b0, sc_fill_count};
    markers_due = 4'd0;
    for (c = 0; c < NCH; c = c + 1) begin
      held_any[c] = ref_valid_q[c][0] || ref_valid_q[c][1];
      credits[c]  = {PEND_W{1'b0}};
      for (j = 0; j < 2; j = j + 1) begin
        if (ref_valid_q[c][j] && !ref_abort_q[c][j]) begin
          credits[c] = credits[c] + ref_arrived_q[c][j] - ref_issued_q[c][j];
        end
      end
      chunk_due[c] = ref_valid_q[c][0] && !ref_abort_q[c][0] &&
                     (ref_arrived_q[c][0] > ref_issued_q[c][0]);
      for (j = 0; j < 2; j = j + 1) begin
        if (ref_valid_q[c][j] && ref_abort_q[c][j]) begin
          work = work + 1'b1;
        end
      end
      if (ref_valid_q[c][0] && ref_abort_q[c][0]) begin
        markers_due = markers_due + 1'b1;
      end
    end
  end

  // properties of the issue port
  always @(posedge clk) begin
    if (!init_q) begin
      // a chunk leaves once, in order, only when ready and never after an abort
      if (is_chunk) begin
        assert (ref_valid_q[sc_ch][0] && !ref_abort_q[sc_ch][0] && enable_prev_q[sc_ch]);
        assert (sc_tag == ref_tag_q[sc_ch][0]);
        assert ({1'b0, sc_k} == ref_issued_q[sc_ch][0]);
        assert (ref_issued_q[sc_ch][0] < ref_arrived_q[sc_ch][0]);
        assert (sc_final == (ref_issued_q[sc_ch][0] == {1'b0, ref_count_q[sc_ch][0]}));
        assert (sc_start == ref_start_q[sc_ch][0]);
      end

      // a marker leaves once for each aborted burst, after the chunks it issued
      if (is_marker) begin
        assert (ref_valid_q[sc_ch][0] && ref_abort_q[sc_ch][0]);
        assert (sc_tag == ref_tag_q[sc_ch][0]);
        assert (sc_nofree == ref_nofree_q[sc_ch][0]);
        assert (sc_nofree || (sc_resume == ref_resume_q[sc_ch][0]));
      end

      // tickets leave only from a channel that has them
      if (sc_tk_pop) begin
        assert (ref_queued_q[sc_tk_pop_ch] != 0);
      end

      // Whenever work waits and the datapath takes both kinds of item, one ticket or one
      // marker leaves in that clock, so the scheduler never stalls with work pending.
      if ((work != 0) && chunk_ready && marker_ready) begin
        assert (sc_tk_pop || is_marker);
      end

      // nothing is lost, and the counts and the busy status agree
      assert (!sc_tk_lost && !sc_bd_lost);
      for (c = 0; c < NCH; c = c + 1) begin
        assert (sc_pend[c*PEND_W+:PEND_W] == ref_queued_q[c]);
        assert (sc_busy[c] == (held_any[c] || (ref_queued_q[c] != 0)));
        assert (credits[c] <= ref_queued_q[c]);
      end
    end
  end

  // invariants that make the proof inductive: the reference matches the scheduler's state
  genvar gc, gj;
  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_inv
      for (gj = 0; gj < 2; gj = gj + 1) begin : g_slot
        always @(posedge clk) begin
          if (!init_q) begin
            assert (u_dut.g_ch[gc].valid_q[gj] == ref_valid_q[gc][gj]);
            if (ref_valid_q[gc][gj]) begin
              assert (u_dut.g_ch[gc].abort_q[gj] == ref_abort_q[gc][gj]);
              assert (u_dut.g_ch[gc].nofree_q[gj] == ref_nofree_q[gc][gj]);
              assert (u_dut.g_ch[gc].tag_q[gj] == ref_tag_q[gc][gj]);
              assert (u_dut.g_ch[gc].count_q[gj] == ref_count_q[gc][gj]);
              assert (u_dut.g_ch[gc].arrived_q[gj] == ref_arrived_q[gc][gj]);
              assert (u_dut.g_ch[gc].start_q[gj] == ref_start_q[gc][gj]);
              assert (u_dut.g_ch[gc].resume_q[gj] == ref_resume_q[gc][gj]);
              assert (ref_issued_q[gc][gj] <= {1'b0, ref_count_q[gc][gj]});
              assert (ref_arrived_q[gc][gj] <= {1'b0, ref_count_q[gc][gj]} + 1'b1);
              assert (ref_abort_q[gc][gj] || (ref_issued_q[gc][gj] <= ref_arrived_q[gc][gj]));
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!init_q) begin
          assert (ref_issued_q[gc][1] == {A_W{1'b0}});
          assert (u_dut.enable_q[gc] == enable_prev_q[gc]);
          if (ref_valid_q[gc][0] && !ref_abort_q[gc][0]) begin
            assert (enable_prev_q[gc]);
          end
          assert (!ref_valid_q[gc][1] || ref_valid_q[gc][0]);
          if (ref_valid_q[gc][0]) begin
            assert ({1'b0, u_dut.g_ch[gc].k_q} == ref_issued_q[gc][0]);
          end

          // only the youngest burst can still be written by its lane
          if (lane_open_q[gc]) begin
            if (ref_valid_q[gc][1]) begin
              assert (!ref_abort_q[gc][1] && (ref_tag_q[gc][1] == lane_tag_q[gc]));
              assert (ref_arrived_q[gc][1] == lane_sent_q[gc]);
              assert (ref_count_q[gc][1] == lane_count_q[gc]);
              assert (ref_abort_q[gc][0] ||
                      (ref_arrived_q[gc][0] == {1'b0, ref_count_q[gc][0]} + 1'b1));
            end else begin
              assert (ref_valid_q[gc][0] && !ref_abort_q[gc][0] &&
                      (ref_tag_q[gc][0] == lane_tag_q[gc]));
              assert (ref_arrived_q[gc][0] == lane_sent_q[gc]);
              assert (ref_count_q[gc][0] == lane_count_q[gc]);
            end
            assert (lane_sent_q[gc] <= {1'b0, lane_count_q[gc]});
          end else begin
            for (j = 0; j < 2; j = j + 1) begin
              if (ref_valid_q[gc][j] && !ref_abort_q[gc][j]) begin
                assert (ref_arrived_q[gc][j] == {1'b0, ref_count_q[gc][j]} + 1'b1);
              end
            end
          end
          if (ref_valid_q[gc][1] && !ref_abort_q[gc][0] && !ref_abort_q[gc][1]) begin
            assert (ref_tag_q[gc][1] == ref_tag_q[gc][0] + 1'b1);
          end
          if (!lane_fresh_q[gc] && ref_valid_q[gc][0] && !ref_abort_q[gc][0] &&
              !ref_valid_q[gc][1]) begin
            assert (ref_tag_q[gc][0] == lane_tag_q[gc]);
          end
          if (!lane_fresh_q[gc] && ref_valid_q[gc][1] && !ref_abort_q[gc][1]) begin
            assert (ref_tag_q[gc][1] == lane_tag_q[gc]);
          end
          if (lane_fresh_q[gc]) begin
            assert (!lane_open_q[gc]);
            for (j = 0; j < 2; j = j + 1) begin
              assert (!ref_valid_q[gc][j] || ref_abort_q[gc][j]);
            end
          end
        end
      end
    end
  endgenerate

  // queue contents: every queued ticket names a channel, as many as the counts say
  reg [PEND_W+1:0] in_queues[0:NCH-1];
  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      in_queues[c] = {(PEND_W + 2) {1'b0}};
      for (q = 0; q < DEPTH; q = q + 1) begin
        if ((q < u_dut.u_end_q.count_q) &&
            (u_dut.u_end_q.mem_q[(u_dut.u_end_q.rd_ptr_q + q) % DEPTH] == c)) begin
          in_queues[c] = in_queues[c] + 1'b1;
        end
        if ((q < u_dut.u_fill_q.count_q) &&
            (u_dut.u_fill_q.mem_q[(u_dut.u_fill_q.rd_ptr_q + q) % DEPTH] == c)) begin
          in_queues[c] = in_queues[c] + 1'b1;
        end
      end
    end
  end
  always @(posedge clk) begin
    if (!init_q) begin
      assert (u_dut.u_end_q.count_q <= DEPTH);
      assert (u_dut.u_fill_q.count_q <= DEPTH);
      assert (u_dut.u_end_q.wr_ptr_q == u_dut.u_end_q.rd_ptr_q + u_dut.u_end_q.count_q[Q_W-1:0]);
      assert (u_dut.u_fill_q.wr_ptr_q == u_dut.u_fill_q.rd_ptr_q + u_dut.u_fill_q.count_q[Q_W-1:0]);
      for (c = 0; c < NCH; c = c + 1) begin
        assert (in_queues[c] == {2'b00, ref_queued_q[c]});
        assert (ref_queued_q[c] <= QCAP);
      end
    end
  end

  // Reference queues: tickets of both lanes in arrival order, lane 0 first in one clock. Each
  // head counts the accepted clocks it has waited. A pop takes the fill head when it has waited
  // AGE and is not held by its channel's marker, or when the burst-end queue is empty, and the
  // burst-end head otherwise. An aged head that is not held goes before every marker.
  reg  [CH_W-1:0] ref_end_q                               [0:DEPTH-1];
  reg  [CH_W-1:0] ref_fill_q                              [0:DEPTH-1];
  reg  [   Q_W:0] ref_end_count;
  reg  [   Q_W:0] ref_fill_count;
  reg  [ Q_W-1:0] ref_end_rd;
  reg  [ Q_W-1:0] ref_fill_rd;
  reg  [     3:0] ref_fill_age;
  reg  [     3:0] ref_end_age;
  wire [CH_W-1:0] ref_end_head = ref_end_q[ref_end_rd];
  wire [CH_W-1:0] ref_fill_head = ref_fill_q[ref_fill_rd];
  wire            accepted = chunk_ready && marker_ready;

  // a head is held while its channel's live younger burst may still need its ticket
  function automatic held(input [CH_W-1:0] ch);
    held = ref_valid_q[ch][0] && ref_abort_q[ch][0] && ref_valid_q[ch][1] &&
           !ref_abort_q[ch][1] && ({1'b0, ref_queued_q[ch]} <= {3'b000, ref_arrived_q[ch][1]});
  endfunction
  wire ref_fill_aged = (ref_fill_count != 0) && (ref_fill_age == AGE);
  wire ref_end_aged = (ref_end_count != 0) && (ref_end_age == AGE);
  wire ref_fill_first = ref_fill_aged && !held(ref_fill_head);
  wire ref_end_first = !ref_fill_aged && ref_end_aged && !held(ref_end_head);
  wire ref_from_fill = ref_fill_aged || (ref_end_count == 0);

  always @(posedge clk) begin
    if (!init_q && sc_tk_pop) begin
      assert (ref_from_fill ? (sc_tk_pop_ch == ref_fill_head) : (sc_tk_pop_ch == ref_end_head));
    end
    if (!init_q && ref_fill_first && chunk_ready) begin
      assert (sc_tk_pop && (sc_tk_pop_ch == ref_fill_head));
    end
    if (!init_q && ref_end_first && chunk_ready) begin
      assert (sc_tk_pop && (sc_tk_pop_ch == ref_end_head));
    end
    if (!init_q && (markers_due != 0) && marker_ready && !ref_fill_first && !ref_end_first) begin
      assert (is_marker);
    end
    if (!init_q) begin
      assert (sc_end_count == ref_end_count && sc_fill_count == ref_fill_count);
      assert (u_dut.u_end_q.rd_ptr_q == ref_end_rd && u_dut.u_fill_q.rd_ptr_q == ref_fill_rd);
      assert (u_dut.fill_age_q == ref_fill_age && u_dut.end_age_q == ref_end_age);
      assert (ref_fill_age <= AGE && ref_end_age <= AGE);
      assert ((ref_fill_count != 0) || (ref_fill_age == 0));
      assert ((ref_end_count != 0) || (ref_end_age == 0));
      for (q = 0; q < DEPTH; q = q + 1) begin
        if (((q - ref_end_rd) % DEPTH) < ref_end_count) begin
          assert (u_dut.u_end_q.mem_q[q] == ref_end_q[q]);
        end
        if (((q - ref_fill_rd) % DEPTH) < ref_fill_count) begin
          assert (u_dut.u_fill_q.mem_q[q] == ref_fill_q[q]);
        end
      end
    end
  end
  always @(posedge clk) begin
    if (init_q) begin
      ref_end_count  <= {(Q_W + 1) {1'b0}};
      ref_fill_count <= {(Q_W + 1) {1'b0}};
      ref_end_rd     <= {Q_W{1'b0}};
      ref_fill_rd    <= {Q_W{1'b0}};
      ref_fill_age   <= 4'd0;
      ref_end_age    <= 4'd0;
    end else begin : queues
      reg [Q_W:0] end_n;
      reg [Q_W:0] fill_n;
      end_n  = ref_end_count;
      fill_n = ref_fill_count;
      for (l = 0; l < 2; l = l + 1) begin
        if (tk_valid[l] && enable[{l[0], tk_ch[l]}]) begin
          if (tk_final[l]) begin
            ref_end_q[(ref_end_rd+end_n)%DEPTH] <= {l[0], tk_ch[l]};
            end_n = end_n + 1'b1;
          end else begin
            ref_fill_q[(ref_fill_rd+fill_n)%DEPTH] <= {l[0], tk_ch[l]};
            fill_n = fill_n + 1'b1;
          end
        end
      end
      if (sc_tk_pop && !ref_from_fill) begin
        end_n = end_n - 1'b1;
        ref_end_rd <= ref_end_rd + 1'b1;
      end else if (sc_tk_pop) begin
        fill_n = fill_n - 1'b1;
        ref_fill_rd <= ref_fill_rd + 1'b1;
      end
      ref_end_count  <= end_n;
      ref_fill_count <= fill_n;
      if ((sc_tk_pop && ref_from_fill) || (ref_fill_count == 0)) begin
        ref_fill_age <= 4'd0;
      end else if (accepted && !ref_fill_aged) begin
        ref_fill_age <= ref_fill_age + 1'b1;
      end
      if ((sc_tk_pop && !ref_from_fill) || (ref_end_count == 0)) begin
        ref_end_age <= 4'd0;
      end else if (accepted && !ref_end_aged) begin
        ref_end_age <= ref_end_age + 1'b1;
      end
    end
  end

  // reachable cases, so that the assumptions leave room for every kind of issue
  always @(posedge clk) begin
    if (!init_q) begin
      cover (is_chunk && sc_final && (sc_k != 0));
      cover (is_marker && !sc_nofree);
      cover (is_marker && sc_nofree);
      cover (sc_tk_pop && !sc_issue);
      cover (is_chunk && (ref_end_count != 0) && !sc_final);
    end
  end

  // advance the reference
  always @(posedge clk) begin
    if (init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        for (j = 0; j < 2; j = j + 1) begin
          ref_valid_q[c][j]   <= 1'b0;
          ref_abort_q[c][j]   <= 1'b0;
          ref_nofree_q[c][j]  <= 1'b0;
          ref_tag_q[c][j]     <= {TAG_W{1'b0}};
          ref_count_q[c][j]   <= {CNT_W{1'b0}};
          ref_arrived_q[c][j] <= {A_W{1'b0}};
          ref_issued_q[c][j]  <= {A_W{1'b0}};
          ref_start_q[c][j]   <= {PTR_W{1'b0}};
          ref_resume_q[c][j]  <= {PTR_W{1'b0}};
        end
        ref_queued_q[c] <= {PEND_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin : upd
        reg             v       [0:1];
        reg             ab      [0:1];
        reg             nf      [0:1];
        reg [TAG_W-1:0] tg      [0:1];
        reg [CNT_W-1:0] cn      [0:1];
        reg [  A_W-1:0] ar      [0:1];
        reg [  A_W-1:0] iss     [0:1];
        reg [PTR_W-1:0] st      [0:1];
        reg [PTR_W-1:0] rs      [0:1];
        reg             tk_done;
        reg             ab_done;
        reg             pop;
        for (j = 0; j < 2; j = j + 1) begin
          v[j]   = ref_valid_q[c][j];
          ab[j]  = ref_abort_q[c][j];
          nf[j]  = ref_nofree_q[c][j];
          tg[j]  = ref_tag_q[c][j];
          cn[j]  = ref_count_q[c][j];
          ar[j]  = ref_arrived_q[c][j];
          iss[j] = ref_issued_q[c][j];
          st[j]  = ref_start_q[c][j];
          rs[j]  = ref_resume_q[c][j];
        end

        // tickets and aborts name a live burst
        tk_done = 1'b0;
        ab_done = 1'b0;
        for (j = 0; j < 2; j = j + 1) begin
          if (ev_tk[c] && enable[c] && !tk_done && v[j] && !ab[j] && (tg[j] == ev_tk_tag[c])) begin
            ar[j]   = ar[j] + 1'b1;
            tk_done = 1'b1;
          end
          if (ev_ab[c] && !ab_done && v[j] && !ab[j] && (tg[j] == ev_ab_tag[c])) begin
            ab[j]   = 1'b1;
            rs[j]   = ev_ab_res[c];
            ab_done = 1'b1;
          end
          if (!enable[c] || start[c]) begin
            ab[j] = 1'b1;
            nf[j] = 1'b1;
          end
        end

        // the issue port retires the oldest burst
        pop = 1'b0;
        if (is_chunk && (sc_ch == c)) begin
          iss[0] = iss[0] + 1'b1;
          pop    = sc_final;
        end
        if (is_marker && (sc_ch == c)) begin
          pop = 1'b1;
        end
        if (pop) begin
          v[0]   = v[1];
          ab[0]  = ab[1];
          nf[0]  = nf[1];
          tg[0]  = tg[1];
          cn[0]  = cn[1];
          ar[0]  = ar[1];
          iss[0] = iss[1];
          st[0]  = st[1];
          rs[0]  = rs[1];
          v[1]   = 1'b0;
        end

        // a new descriptor goes behind
        if (ev_bd[c] && enable[c]) begin
          j = v[0] ? 1 : 0;
          v[j] = 1'b1;
          ab[j] = 1'b0;
          nf[j] = 1'b0;
          tg[j] = ev_bd_tag[c];
          cn[j] = ev_bd_cnt[c];
          ar[j] = {A_W{1'b0}};
          iss[j] = {A_W{1'b0}};
          st[j] = ev_bd_start[c];
          rs[j] = {PTR_W{1'b0}};
        end

        for (j = 0; j < 2; j = j + 1) begin
          ref_valid_q[c][j]   <= v[j];
          ref_abort_q[c][j]   <= ab[j];
          ref_nofree_q[c][j]  <= nf[j];
          ref_tag_q[c][j]     <= tg[j];
          ref_count_q[c][j]   <= cn[j];
          ref_arrived_q[c][j] <= ar[j];
          ref_issued_q[c][j]  <= iss[j];
          ref_start_q[c][j]   <= st[j];
          ref_resume_q[c][j]  <= rs[j];
        end
        ref_queued_q[c] <= ref_queued_q[c] + (ev_tk[c] && enable[c]) -
                           (sc_tk_pop && (sc_tk_pop_ch == c));
      end
    end
  end

`ifdef BOUND
  // the watched channel's first ticket in each queue, and the tickets ahead of it
  reg            fill_has;
  reg            end_has;
  reg  [Q_W:0]   fill_ahead;
  reg  [Q_W:0]   end_ahead;
  reg  [NCH-1:0] due_vec;
  reg  [NCH-1:0] marker_vec;
  always @(*) begin
    fill_has   = 1'b0;
    end_has    = 1'b0;
    fill_ahead = {(Q_W + 1) {1'b0}};
    end_ahead  = {(Q_W + 1) {1'b0}};
    for (q = 0; q < DEPTH; q = q + 1) begin
      if ((q < ref_fill_count) && !fill_has) begin
        if (ref_fill_q[(ref_fill_rd+q)%DEPTH] == watch) begin
          fill_has = 1'b1;
        end else begin
          fill_ahead = fill_ahead + 1'b1;
        end
      end
      if ((q < ref_end_count) && !end_has) begin
        if (ref_end_q[(ref_end_rd+q)%DEPTH] == watch) begin
          end_has = 1'b1;
        end else begin
          end_ahead = end_ahead + 1'b1;
        end
      end
    end
    for (c = 0; c < NCH; c = c + 1) begin
      due_vec[c]    = chunk_due[c];
      marker_vec[c] = ref_valid_q[c][0] && ref_abort_q[c][0];
    end
  end

  // a head whose channel holds an aborted oldest burst and a live younger one
  wire fill_stuck = ref_valid_q[ref_fill_head][0] && ref_abort_q[ref_fill_head][0] &&
                    ref_valid_q[ref_fill_head][1] && !ref_abort_q[ref_fill_head][1];
  wire end_spare = !ref_valid_q[ref_end_head][1] || ref_abort_q[ref_end_head][1] ||
                   ({1'b0, ref_queued_q[ref_end_head]} > {3'b000, ref_arrived_q[ref_end_head][1]});

  rb_dec_sched_wait #(
      .NCH  (NCH),
      .CH_W (CH_W),
      .Q_W  (Q_W),
      .QCAP (QCAP),
      .AGE  (AGE)
  ) u_wait (
      .clk         (clk),
      .init        (init_q),
      .watch       (watch),
      .accepted    (accepted),
      .chunk_due   (due_vec),
      .marker_due  (marker_vec),
      .issue_chunk (is_chunk),
      .issue_marker(is_marker),
      .issue_ch    (sc_ch),
      .pop         (sc_tk_pop),
      .pop_ch      (sc_tk_pop_ch),
      .fill_count  (ref_fill_count),
      .end_count   (ref_end_count),
      .fill_pop    (u_dut.fill_go),
      .end_pop     (u_dut.end_go),
      .fill_age    (ref_fill_age),
      .end_age     (ref_end_age),
      .fill_held   (u_dut.fill_hold),
      .end_held    (u_dut.end_hold),
      .fill_stuck  (fill_stuck),
      .end_spare   (end_spare),
      .fill_has    (fill_has),
      .fill_ahead  (fill_ahead),
      .end_has     (end_has),
      .end_ahead   (end_ahead),
      .rr_mask     (u_dut.rr_mask_q)
  );
`endif

endmodule
