// Decoder pool checker
module rb_dec_chk #(
    parameter int NCH = 64,
    parameter int TAG_W = 4,
    parameter int CNT_W = 3,
    parameter int PTR_W = 11,
    parameter int PEND_W = 9,
    parameter int ITEMS = 8,
    // tickets a channel can have waiting, one per 256 steps of its soft buffer
    parameter int QCAP = 4,
    // accepted clocks after which a queue head goes first, as in the scheduler
    parameter int AGE = NCH + 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [       NCH-1:0] enable,
    input logic [       NCH-1:0] enable_late,
    input logic [       NCH-1:0] start,
    // lane events
    input logic [           1:0] bd_valid,
    input logic [           9:0] bd_ch,
    input logic [           7:0] bd_tag,
    input logic [          21:0] bd_start,
    input logic [           5:0] bd_count,
    input logic [           1:0] tk_valid,
    input logic [           9:0] tk_ch,
    input logic [           7:0] tk_tag,
    input logic [           1:0] tk_final,
    input logic [           1:0] ab_valid,
    input logic [           9:0] ab_ch,
    input logic [           7:0] ab_tag,
    input logic [          21:0] ab_resume,
    // scheduler
    input logic                  sc_chunk_ready,
    input logic                  sc_marker_ready,
    input logic                  sc_issue,
    input logic                  sc_marker,
    input logic [           5:0] sc_ch,
    input logic [     TAG_W-1:0] sc_tag,
    input logic [     CNT_W-1:0] sc_k,
    input logic                  sc_final,
    input logic [     PTR_W-1:0] sc_start,
    input logic [     PTR_W-1:0] sc_resume,
    input logic                  sc_nofree,
    input logic                  sc_tk_pop,
    input logic [           5:0] sc_tk_pop_ch,
    input logic [       NCH-1:0] sc_busy,
    input logic [NCH*PEND_W-1:0] sc_pend,
    input logic                  sc_tk_lost,
    input logic                  sc_bd_lost,
    // items in flight
    input logic [           3:0] head,
    input logic [           3:0] trace_ptr,
    input logic [           3:0] acs_ptr,
    input logic [           3:0] fetch_ptr,
    input logic [           3:0] tail,
    input logic                  pf_req,
    input logic                  pf_first,
    input logic [           5:0] pf_ch,
    input logic [     TAG_W-1:0] pf_tag,
    input logic [     CNT_W-1:0] pf_k,
    input logic                  saved,
    input logic [           5:0] saved_ch,
    input logic [     TAG_W-1:0] saved_tag,
    input logic [     CNT_W-1:0] saved_k,
    input logic [           3:0] soft_count,
    input logic                  soft_push,
    input logic                  soft_pop,
    input logic                  ac_take,
    input logic                  ac_wait_bank,
    input logic                  sv_we,
    input logic [           8:0] sv_addr,
    input logic                  tb_busy,
    input logic                  tb_bank,
    input logic                  tb_full,
    input logic                  tb_take,
    input logic                  hd_we,
    input logic [           5:0] hd_addr,
    input logic                  out_beats,
    input logic                  out_bank,
    input logic                  out_take,
    input logic                  out_live,
    input logic [           5:0] out_ch,
    input logic                  out_final,
    // soft buffer ports
    input logic [           1:0] rd_req,
    input logic [           9:0] rd_ch,
    input logic [          15:0] rd_addr,
    input logic [           1:0] rd_gnt,
    input logic [           1:0] free_valid,
    input logic [           9:0] free_ch,
    // output stream and statistics
    input logic                  dc_valid,
    input logic                  dc_ready,
    input logic                  dc_first,
    input logic                  dc_last,
    input logic                  dc_abort,
    input logic                  dc_killed,
    input logic                  dc_final,
    input logic [           5:0] dc_ch,
    input logic [           3:0] dc_tag,
    input logic [          48:0] dc_payload,
    input logic                  st_valid,
    input logic [           3:0] st_id,
    input logic [          15:0] st_inc,
    input logic [           5:0] st_ch,
    input logic [       NCH-1:0] busy
);

  `include "rb_defs.vh"

  localparam int A_W = CNT_W + 1;

  // Accepted clocks that a ready chunk or a due marker can wait without being issued. A fill
  // head leaves within AGE + 2 accepted clocks and a burst-end head within AGE + 5, and at most
  // QCAP tickets of each other channel are ahead. A marker waits for one pass of the round robin,
  // two turns of the fill queue and three of the burst-end queue.
  localparam int CHUNK_BOUND = ((NCH - 1) * QCAP + 1) * (AGE + 5) - 1;
  localparam int MARKER_BOUND = NCH + 4;

  // reference: bursts the scheduler holds per channel, oldest first
  logic             ref_valid  [NCH] [2];
  logic             ref_abort  [NCH] [2];
  logic             ref_nofree [NCH] [2];
  logic [TAG_W-1:0] ref_tag    [NCH] [2];
  logic [CNT_W-1:0] ref_count  [NCH] [2];
  logic [  A_W-1:0] ref_arrived[NCH] [2];
  logic [  A_W-1:0] ref_issued [NCH] [2];
  logic [PTR_W-1:0] ref_start  [NCH] [2];
  logic [PTR_W-1:0] ref_resume [NCH] [2];
  int               ref_queued [NCH];
  int               ref_wait   [NCH];
  logic             ref_active [NCH];
  logic             ref_kind   [NCH];
  int               fill_age;
  int               end_age;

  int               longest    [2];

  // reference ticket queues, lane 0 first within a clock
  int               end_q      [$];
  int               fill_q     [$];

  // view of the oldest burst of the issued channel and of the channel's counts
  logic             d0_valid;
  logic             d0_abort;
  logic             d0_nofree;
  logic [TAG_W-1:0] d0_tag;
  logic [CNT_W-1:0] d0_count;
  logic [  A_W-1:0] d0_arrived;
  logic [  A_W-1:0] d0_issued;
  logic [PTR_W-1:0] d0_start;
  logic [PTR_W-1:0] d0_resume;
  logic [  NCH-1:0] pend_match;
  logic [  NCH-1:0] busy_match;
  logic [  NCH-1:0] credit_ok;
  logic [  NCH-1:0] wait_ok;
  logic             pop_known;
  int               pop_model;
  int               fill_head;
  logic             fill_aged;
  logic             fill_spare;

  always_comb begin
    d0_valid   = ref_valid[sc_ch][0];
    d0_abort   = ref_abort[sc_ch][0];
    d0_nofree  = ref_nofree[sc_ch][0];
    d0_tag     = ref_tag[sc_ch][0];
    d0_count   = ref_count[sc_ch][0];
    d0_arrived = ref_arrived[sc_ch][0];
    d0_issued  = ref_issued[sc_ch][0];
    d0_start   = ref_start[sc_ch][0];
    d0_resume  = ref_resume[sc_ch][0];
    pop_known  = ref_queued[sc_tk_pop_ch] != 0;
    for (int c = 0; c < NCH; c++) begin
      int credits;
      credits = 0;
      for (int j = 0; j < 2; j++) begin
        if (ref_valid[c][j] && !ref_abort[c][j])
          credits += int'(ref_arrived[c][j]) - int'(ref_issued[c][j]);
      end
      pend_match[c] = (int'(sc_pend[c*PEND_W+:PEND_W]) == ref_queued[c]);
      busy_match[c] = sc_busy[c] == (ref_valid[c][0] || ref_valid[c][1] || (ref_queued[c] != 0));
      credit_ok[c]  = credits <= ref_queued[c];
      wait_ok[c]    = ref_wait[c] <= (ref_kind[c] ? MARKER_BOUND : CHUNK_BOUND);
    end

    // an aged fill head leaves first unless it waits for its channel's marker
    fill_aged  = 1'b0;
    fill_spare = 1'b0;
    fill_head  = (fill_q.size() != 0) ? fill_q[0] : 0;
    if (fill_q.size() != 0 && fill_age == AGE) begin
      fill_spare = !ref_valid[fill_head][1] || ref_abort[fill_head][1] ||
          ref_queued[fill_head] > int'(ref_arrived[fill_head][1]);
      fill_aged = !(ref_valid[fill_head][0] && ref_abort[fill_head][0] && !fill_spare);
    end
    pop_model = -1;
    if (fill_aged || end_q.size() == 0) begin
      if (fill_q.size() != 0) pop_model = fill_head;
    end else begin
      pop_model = end_q[0];
    end
  end

  // advance the reference with the lane events and the issue port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        for (int j = 0; j < 2; j++) ref_valid[c][j] <= 1'b0;
        ref_queued[c] <= 0;
        ref_wait[c]   <= 0;
        ref_active[c] <= 1'b0;
        ref_kind[c]   <= 1'b0;
      end
      end_q.delete();
      fill_q.delete();
      fill_age <= 0;
      end_age  <= 0;
      longest  <= '{0, 0};
    end else begin
      int  best[2];
      logic fill_pop;
      logic end_pop;
      best = longest;

      for (int c = 0; c < NCH; c++) begin
        logic             v       [2];
        logic             ab      [2];
        logic             nf      [2];
        logic [TAG_W-1:0] tg      [2];
        logic [CNT_W-1:0] cn      [2];
        logic [  A_W-1:0] ar      [2];
        logic [  A_W-1:0] iss     [2];
        logic [PTR_W-1:0] st      [2];
        logic [PTR_W-1:0] rs      [2];
        logic             tk_done;
        logic             ab_done;
        logic             pop;
        logic             due;
        int               l;
        logic [      4:0] lch;
        l   = c / 32;
        lch = 5'(c % 32);
        for (int j = 0; j < 2; j++) begin
          v[j]   = ref_valid[c][j];
          ab[j]  = ref_abort[c][j];
          nf[j]  = ref_nofree[c][j];
          tg[j]  = ref_tag[c][j];
          cn[j]  = ref_count[c][j];
          ar[j]  = ref_arrived[c][j];
          iss[j] = ref_issued[c][j];
          st[j]  = ref_start[c][j];
          rs[j]  = ref_resume[c][j];
        end
        due = v[0] && (ab[0] || (ar[0] > iss[0]));

        tk_done = 1'b0;
        ab_done = 1'b0;
        for (int j = 0; j < 2; j++) begin
          if (tk_valid[l] && tk_ch[l*5+:5] == lch && enable[c] && !tk_done && v[j] && !ab[j] &&
              tg[j] == tk_tag[l*TAG_W+:TAG_W]) begin
            ar[j]   = ar[j] + 1'b1;
            tk_done = 1'b1;
          end
          if (ab_valid[l] && ab_ch[l*5+:5] == lch && !ab_done && v[j] && !ab[j] &&
              tg[j] == ab_tag[l*TAG_W+:TAG_W]) begin
            ab[j]   = 1'b1;
            rs[j]   = ab_resume[l*PTR_W+:PTR_W];
            ab_done = 1'b1;
          end
          if (!enable[c] || start[c]) begin
            ab[j] = 1'b1;
            nf[j] = 1'b1;
          end
        end

        pop = 1'b0;
        if (sc_issue && !sc_marker && sc_ch == 6'(c)) begin
          iss[0] = iss[0] + 1'b1;
          pop    = sc_final;
        end
        if (sc_issue && sc_marker && sc_ch == 6'(c)) pop = 1'b1;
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

        if (bd_valid[l] && bd_ch[l*5+:5] == lch && enable[c] && !(v[0] && v[1])) begin
          int j;
          j      = v[0] ? 1 : 0;
          v[j]   = 1'b1;
          ab[j]  = 1'b0;
          nf[j]  = 1'b0;
          tg[j]  = bd_tag[l*TAG_W+:TAG_W];
          cn[j]  = bd_count[l*CNT_W+:CNT_W];
          ar[j]  = '0;
          iss[j] = '0;
          st[j]  = bd_start[l*PTR_W+:PTR_W];
          rs[j]  = '0;
        end

        for (int j = 0; j < 2; j++) begin
          ref_valid[c][j]   <= v[j];
          ref_abort[c][j]   <= ab[j];
          ref_nofree[c][j]  <= nf[j];
          ref_tag[c][j]     <= tg[j];
          ref_count[c][j]   <= cn[j];
          ref_arrived[c][j] <= ar[j];
          ref_issued[c][j]  <= iss[j];
          ref_start[c][j]   <= st[j];
          ref_resume[c][j]  <= rs[j];
        end
        ref_queued[c] <= ref_queued[c] + int'(tk_valid[l] && tk_ch[l*5+:5] == lch && enable[c]) -
                         int'(sc_tk_pop && sc_tk_pop_ch == 6'(c));

        // Count accepted clocks while the channel waits. A marker's wait starts afresh at the
        // abort that turns a chunk's into it.
        if (!due || (sc_issue && sc_ch == 6'(c))) begin
          ref_active[c] <= 1'b0;
          ref_wait[c]   <= 0;
        end else begin
          logic kind;
          int   waited;
          kind = ref_abort[c][0];
          waited = (!ref_active[c] || (kind && !ref_kind[c])) ? 0 : ref_wait[c];
          ref_active[c] <= 1'b1;
          ref_kind[c]   <= kind;
          ref_wait[c]   <= waited + int'(sc_chunk_ready && sc_marker_ready);
          if (waited > best[kind]) best[kind] = waited;
        end
      end

      longest <= best;

      // Tickets leave from the queue of the model's choice and enter at the tail. The pop takes
      // the head of the clock's start, so it goes before this clock's pushes.
      fill_pop = sc_tk_pop && (fill_aged || end_q.size() == 0) && fill_q.size() != 0;
      end_pop  = sc_tk_pop && !fill_pop && end_q.size() != 0;
      if (end_pop) void'(end_q.pop_front());
      if (fill_pop) void'(fill_q.pop_front());

      // age each queue head by the accepted clocks it waits
      if (fill_pop || fill_q.size() == 0) fill_age <= 0;
      else if (sc_chunk_ready && sc_marker_ready && fill_age < AGE) fill_age <= fill_age + 1;
      if (end_pop || end_q.size() == 0) end_age <= 0;
      else if (sc_chunk_ready && sc_marker_ready && end_age < AGE) end_age <= end_age + 1;
      for (int l = 0; l < 2; l++) begin
        int g;
        g = l * 32 + int'(tk_ch[l*5+:5]);
        if (tk_valid[l] && enable[g]) begin
          if (tk_final[l]) end_q.push_back(g);
          else fill_q.push_back(g);
        end
      end
    end
  end

  // report the longest waits at the end of the run
  final begin
    $display("dec_chk: longest wait %0d accepted clocks for a chunk (bound %0d), %0d for a marker (bound %0d)",
             longest[0], CHUNK_BOUND, longest[1], MARKER_BOUND);
  end

  // scheduler: a chunk leaves once, in order, only when ready, never after an abort
  a_chunk_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue && !sc_marker |-> d0_valid && !d0_abort && enable_late[sc_ch]);
  a_chunk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue && !sc_marker |-> sc_tag == d0_tag && {1'b0, sc_k} == d0_issued &&
        sc_start == d0_start);
  a_chunk_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue && !sc_marker |-> d0_issued < d0_arrived);
  a_chunk_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue && !sc_marker |-> sc_final == (d0_issued == {1'b0, d0_count}));

  // scheduler: one marker for each aborted burst, after the chunks it issued
  a_marker_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue && sc_marker |-> d0_valid && d0_abort && sc_tag == d0_tag &&
        sc_nofree == d0_nofree && (sc_nofree || sc_resume == d0_resume));

  // scheduler: tickets and descriptors are never lost, counts and status agree
  a_ticket_known :
  assert property (@(posedge clk) disable iff (!rst_n) sc_tk_pop |-> pop_known);
  a_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_tk_pop |-> int'(sc_tk_pop_ch) == pop_model);
  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !sc_tk_lost && !sc_bd_lost);
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) &pend_match);
  a_sched_busy :
  assert property (@(posedge clk) disable iff (!rst_n) &busy_match);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) &credit_ok);
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &wait_ok);
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_issue |-> (sc_marker ? sc_marker_ready : sc_chunk_ready));

  // items in flight keep their stage order
  logic [3:0] age_trace;
  logic [3:0] age_acs;
  logic [3:0] age_fetch;
  logic [3:0] age_tail;
  assign age_trace = trace_ptr - head;
  assign age_acs   = acs_ptr - head;
  assign age_fetch = fetch_ptr - head;
  assign age_tail  = tail - head;
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    age_trace <= age_acs && age_acs <= age_tail && age_fetch <= age_tail &&
        age_acs <= age_fetch + 4'd1 && age_tail <= 4'(ITEMS));

  // a chunk's start metrics are read only after its predecessor saved them
  logic [TAG_W-1:0] last_saved_tag[NCH];
  logic [CNT_W-1:0] last_saved_k  [NCH];
  logic             last_saved_ok [NCH];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NCH; c++) last_saved_ok[c] <= 1'b0;
    end else if (saved) begin
      last_saved_ok[saved_ch]  <= 1'b1;
      last_saved_tag[saved_ch] <= saved_tag;
      last_saved_k[saved_ch]   <= saved_k;
    end
  end
  a_metrics_saved :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_req && !pf_first |-> last_saved_ok[pf_ch] && last_saved_tag[pf_ch] == pf_tag &&
        last_saved_k[pf_ch] == pf_k - 1'b1);

  // soft words never overflow their queue
  a_soft_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_count <= 4'd8 && !(soft_push && !soft_pop && soft_count == 4'd8));

  // the ACS never writes the survivor bank under traceback, nor the hard bank being sent
  a_survivor_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    sv_we && tb_busy |-> (sv_addr >= 9'(RB_CHUNK / 2 + RB_OVERLAP / 2)) != tb_bank);
  a_hard_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    hd_we && out_beats |-> hd_addr[5] != out_bank);
  a_lifo_take :
  assert property (@(posedge clk) disable iff (!rst_n) tb_take |-> tb_full);

  // The interlock waits only once the output has been held since the decoder was last idle,
  // so with a free-running output it never waits.
  logic held_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_seen <= 1'b0;
    else if (dc_valid && !dc_ready) held_seen <= 1'b1;
    else if (busy == '0) held_seen <= 1'b0;
  end
  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) ac_wait_bank |-> held_seen);

  // soft buffer reads are held until granted; frees only for enabled channels
  for (genvar l = 0; l < 2; l++) begin : g_lane
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[l] && !rd_gnt[l] |=> rd_req[l] && $stable(
        rd_ch[l*5+:5]
    ) && $stable(
        rd_addr[l*8+:8]
    ));
    a_free_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) free_valid[l] |-> enable[{
      l[0], free_ch[l*5+:5]
    }]);
  end
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_req[0] && rd_req[1]));

  // the output stream holds under back-pressure and frames each message in 32 beats
  int beat;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat <= 0;
    else if (dc_valid && dc_ready && !dc_abort) beat <= dc_last ? 0 : beat + 1;
  end
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && !dc_ready |=> dc_valid && $stable(
      dc_first
  ) && $stable(
      dc_last
  ) && $stable(
      dc_abort
  ) && $stable(
      dc_final
  ) && $stable(
      dc_ch
  ) && $stable(
      dc_tag
  ) && $stable(
      dc_payload
  ));
  a_out_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && !dc_abort |-> dc_first == (beat == 0) && dc_last == (beat == 31));
  a_marker_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_abort |-> dc_first && dc_last && !dc_final && beat == 0 && dc_payload == '0);
  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_ready && dc_abort |=> st_valid && st_ch == $past(
      dc_ch
  ));
  a_stat_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_valid |-> st_id == RB_ST_ABORTED && st_inc == 16'd1 && $past(
      dc_valid && dc_ready && dc_abort
  ));


  // Shadow each message from its liveness test to its last beat. A message is killed from the
  // first clock after the test in which its channel is disabled, and its beats carry the mark
  // one clock later.
  typedef struct {
    logic [5:0]  ch;
    logic        final_chunk;
    logic [31:0] disabled_at;
  } message_t;
  message_t    emitted        [$];
  logic [31:0] disabled_clocks[NCH];
  logic     emitted_known;
  logic     killed_expected;
  logic [5:0] ch_expected;
  logic     final_expected;

  always_comb begin
    emitted_known   = emitted.size() != 0;
    killed_expected = emitted_known && disabled_clocks[emitted[0].ch] != emitted[0].disabled_at;
    ch_expected     = emitted_known ? emitted[0].ch : '0;
    final_expected  = emitted_known && emitted[0].final_chunk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted.delete();
      for (int c = 0; c < NCH; c++) disabled_clocks[c] <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) disabled_clocks[c] <= disabled_clocks[c] + 32'(!enable[c]);
      if (dc_valid && dc_ready && !dc_abort && dc_last && emitted_known) void'(emitted.pop_front());
      if (out_take && out_live)
        emitted.push_back('{ch: out_ch, final_chunk: out_final, disabled_at: disabled_clocks[out_ch]});
    end
  end

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid && !dc_abort |-> emitted_known)
  else $error("message beat with no message taken");
  a_beat_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && !dc_abort |-> dc_killed == killed_expected && dc_ch == ch_expected)
  else $error("beat of channel %0d: killed mark %0b, expected %0b", dc_ch, dc_killed, killed_expected);

  // every beat of a message carries the final flag of the chunk it came from
  a_beat_final :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid && !dc_abort |-> dc_final == final_expected)
  else $error("beat of channel %0d: final flag %0b, expected %0b", dc_ch, dc_final, final_expected);

  c_beat_killed :
  cover property (@(posedge clk) disable iff (!rst_n) dc_valid && dc_ready && dc_last && dc_killed);

endmodule
