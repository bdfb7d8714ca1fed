// Decoder chunk scheduler
module rb_dec_sched #(
    parameter NCH        = 64,
    parameter CH_W       = 6,
    parameter LCH_W      = 5,
    parameter TAG_W      = 4,
    parameter CNT_W      = 3,
    parameter PTR_W      = 11,
    parameter FILL_DEPTH = 256,
    parameter END_DEPTH  = 128,
    parameter PEND_W     = 9,
    // accepted clocks after which a queue head goes before markers, longer than a marker waits
    parameter AGE        = NCH + 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [             NCH-1:0] sc_enable_i,
    input  wire [             NCH-1:0] sc_start_i,
    // burst descriptors
    input  wire [                 1:0] sc_bd_valid_i,
    input  wire [         2*LCH_W-1:0] sc_bd_ch_i,
    input  wire [         2*TAG_W-1:0] sc_bd_tag_i,
    input  wire [         2*PTR_W-1:0] sc_bd_start_i,
    input  wire [         2*CNT_W-1:0] sc_bd_count_i,
    // chunk-ready tickets
    input  wire [                 1:0] sc_tk_valid_i,
    input  wire [         2*LCH_W-1:0] sc_tk_ch_i,
    input  wire [         2*TAG_W-1:0] sc_tk_tag_i,
    input  wire [                 1:0] sc_tk_final_i,
    // aborts
    input  wire [                 1:0] sc_ab_valid_i,
    input  wire [         2*LCH_W-1:0] sc_ab_ch_i,
    input  wire [         2*TAG_W-1:0] sc_ab_tag_i,
    input  wire [         2*PTR_W-1:0] sc_ab_resume_i,
    // issue
    input  wire                        sc_chunk_ready_i,
    input  wire                        sc_marker_ready_i,
    output wire                        sc_issue_o,
    output wire                        sc_marker_o,
    output wire [            CH_W-1:0] sc_ch_o,
    output wire [           TAG_W-1:0] sc_tag_o,
    output wire [           CNT_W-1:0] sc_k_o,
    output wire                        sc_final_o,
    output wire [           PTR_W-1:0] sc_start_o,
    output wire [           PTR_W-1:0] sc_resume_o,
    output wire                        sc_nofree_o,
    // ticket leaving a queue, issued or discarded
    output wire                        sc_tk_pop_o,
    output wire [            CH_W-1:0] sc_tk_pop_ch_o,
    // status
    output wire [             NCH-1:0] sc_busy_o,
    output wire [      NCH*PEND_W-1:0] sc_pend_o,
    output wire [ $clog2(END_DEPTH):0] sc_end_count_o,
    output wire [$clog2(FILL_DEPTH):0] sc_fill_count_o,
    output wire                        sc_tk_lost_o,
    output wire                        sc_bd_lost_o
);

  localparam FILL_W = $clog2(FILL_DEPTH);
  localparam END_W = $clog2(END_DEPTH);
  localparam A_W = CNT_W + 1;
  localparam AGE_W = $clog2(AGE + 1);

  // ticket queue inputs
  wire    [          1:0] tk_en;
  wire    [          1:0] tk_to_end;
  wire    [          1:0] tk_to_fill;
  wire    [   2*CH_W-1:0] tk_gch;
  wire                    end_take0;
  wire                    end_take1;
  wire                    fill_take0;
  wire                    fill_take1;
  wire    [          1:0] tk_acc;
  wire    [     CH_W-1:0] end_head;
  wire    [     CH_W-1:0] fill_head;
  wire                    end_empty;
  wire                    fill_empty;
  wire    [      END_W:0] end_count;
  wire    [     FILL_W:0] fill_count;

  // per-channel state, flattened for selection
  wire    [      NCH-1:0] d0_valid;
  wire    [      NCH-1:0] d0_abort;
  wire    [      NCH-1:0] d0_nofree;
  wire    [      NCH-1:0] d0_last;
  wire    [NCH*TAG_W-1:0] d0_tag;
  wire    [NCH*CNT_W-1:0] d0_k;
  wire    [NCH*PTR_W-1:0] d0_start;
  wire    [NCH*PTR_W-1:0] d0_resume;
  reg     [      NCH-1:0] enable_q;
  wire    [      NCH-1:0] credit;
  wire    [      NCH-1:0] blocked;
  wire    [      NCH-1:0] spare;
  wire    [      NCH-1:0] bd_lost;

  // issue decision
  wire                    accepted;
  reg     [    AGE_W-1:0] fill_age_q;
  reg     [    AGE_W-1:0] end_age_q;
  wire                    fill_aged;
  wire                    end_aged;
  wire                    fill_first;
  wire                    end_first;
  wire                    fill_hold;
  wire                    end_hold;
  wire                    jump;
  wire    [     CH_W-1:0] jump_ch;
  wire    [      NCH-1:0] marker_req;
  reg     [      NCH-1:0] rr_mask_q;
  wire    [      NCH-1:0] rr_req;
  reg     [     CH_W-1:0] rr_low;
  reg     [     CH_W-1:0] rr_next;
  wire    [     CH_W-1:0] rr_ch;
  wire    [     CH_W-1:0] marker_ch;
  wire                    marker_any;
  wire                    marker_ok;
  wire                    do_marker;
  wire                    end_go;
  wire                    fill_go;
  wire    [     CH_W-1:0] pop_ch;
  wire                    pop_credit;
  wire                    issue_chunk;
  wire    [     CH_W-1:0] sel_ch;
  integer                 i;

  genvar c, l;

  // route tickets of enabled channels to their queue
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      localparam [CH_W-1:0] LANE_BASE = l << LCH_W;
      assign tk_gch[l*CH_W+:CH_W] = LANE_BASE | {1'b0, sc_tk_ch_i[l*LCH_W+:LCH_W]};
      assign tk_en[l] = sc_tk_valid_i[l] && sc_enable_i[tk_gch[l*CH_W+:CH_W]];
      assign tk_to_end[l] = tk_en[l] && sc_tk_final_i[l];
      assign tk_to_fill[l] = tk_en[l] && !sc_tk_final_i[l];
    end
  endgenerate

  rb_dec_tkq #(
      .DEPTH(END_DEPTH),
      .WIDTH(CH_W)
  ) u_end_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .tq_push0_i(tk_to_end[0]),
      .tq_data0_i(tk_gch[0+:CH_W]),
      .tq_push1_i(tk_to_end[1]),
      .tq_data1_i(tk_gch[CH_W+:CH_W]),
      .tq_pop_i  (end_go),
      .tq_head_o (end_head),
      .tq_empty_o(end_empty),
      .tq_take0_o(end_take0),
      .tq_take1_o(end_take1),
      .tq_count_o(end_count)
  );

  rb_dec_tkq #(
      .DEPTH(FILL_DEPTH),
      .WIDTH(CH_W)
  ) u_fill_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .tq_push0_i(tk_to_fill[0]),
      .tq_data0_i(tk_gch[0+:CH_W]),
      .tq_push1_i(tk_to_fill[1]),
      .tq_data1_i(tk_gch[CH_W+:CH_W]),
      .tq_pop_i  (fill_go),
      .tq_head_o (fill_head),
      .tq_empty_o(fill_empty),
      .tq_take0_o(fill_take0),
      .tq_take1_o(fill_take1),
      .tq_count_o(fill_count)
  );

  assign tk_acc[0] = end_take0 || fill_take0;
  assign tk_acc[1] = end_take1 || fill_take1;
  assign sc_tk_lost_o = (tk_en[0] && !tk_acc[0]) || (tk_en[1] && !tk_acc[1]);

  // The issue decision reads the enables a clock late, so that they reach it from a register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= {NCH{1'b0}};
    end else begin
      enable_q <= sc_enable_i;
    end
  end

  // Each queue counts the accepted clocks that its head has waited. A head that has waited AGE
  // goes before markers and the other queue, fill head first, so that no stream of burst-end
  // tickets or markers can hold it off. A blocked aged head calls its own channel's marker.
  assign accepted = sc_chunk_ready_i && sc_marker_ready_i;
  assign fill_aged = !fill_empty && (fill_age_q == AGE[AGE_W-1:0]);
  assign end_aged = !end_empty && (end_age_q == AGE[AGE_W-1:0]);
  assign fill_first = fill_aged && !blocked[fill_head];
  assign fill_hold = fill_aged && blocked[fill_head];
  assign end_first = !fill_aged && end_aged && !blocked[end_head];
  assign end_hold = !fill_aged && end_aged && blocked[end_head];
  assign jump = fill_hold || end_hold;
  assign jump_ch = fill_hold ? fill_head : end_head;

  // age the queue heads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_age_q <= {AGE_W{1'b0}};
      end_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (fill_go || fill_empty) begin
        fill_age_q <= {AGE_W{1'b0}};
      end else if (accepted && !fill_aged) begin
        fill_age_q <= fill_age_q + 1'b1;
      end
      if (end_go || end_empty) begin
        end_age_q <= {AGE_W{1'b0}};
      end else if (accepted && !end_aged) begin
        end_age_q <= end_age_q + 1'b1;
      end
    end
  end

  // pick markers round robin, from the channel after the last one picked
  assign marker_req = d0_valid & d0_abort;
  assign marker_any = |marker_req;
  assign rr_req = marker_req & rr_mask_q;
  always @(*) begin
    rr_low  = {CH_W{1'b0}};
    rr_next = {CH_W{1'b0}};
    for (i = NCH - 1; i >= 0; i = i - 1) begin
      if (marker_req[i]) begin
        rr_low = i[CH_W-1:0];
      end
      if (rr_req[i]) begin
        rr_next = i[CH_W-1:0];
      end
    end
  end
  assign rr_ch = (|rr_req) ? rr_next : rr_low;
  assign marker_ch = jump ? jump_ch : rr_ch;
  assign marker_ok = jump ? marker_req[jump_ch] : marker_any;

  // A marker picked round robin moves the pointer. One that an aged head calls leaves it, so
  // every other channel waits for at most one pass of the pointer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q <= {NCH{1'b1}};
    end else if (do_marker && !jump) begin
      for (i = 0; i < NCH; i = i + 1) begin
        rr_mask_q[i] <= (i > rr_ch);
      end
    end
  end

  // Aged heads go first, then markers, then the burst-end queue, then the fill queue. A head
  // ticket whose channel has no ready chunk is discarded: it belongs to an aborted burst, or a
  // burst-end ticket of the channel overtook it and took its chunk.
  assign do_marker = marker_ok && sc_marker_ready_i && !fill_first && !end_first;
  assign end_go = !fill_aged && !end_empty && !blocked[end_head] &&
                  (!credit[end_head] || sc_chunk_ready_i) && (end_aged || !do_marker);
  assign fill_go = !fill_empty && !blocked[fill_head] &&
                   (!credit[fill_head] || sc_chunk_ready_i) &&
                   (fill_aged || (end_empty && !do_marker));
  assign pop_ch = end_go ? end_head : fill_head;
  assign pop_credit = credit[pop_ch];
  assign issue_chunk = (end_go || fill_go) && pop_credit;
  assign sel_ch = do_marker ? marker_ch : pop_ch;

  // per-channel descriptors, two deep
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_ch
      localparam [CH_W-1:0] CH = c;
      localparam LANE = c >> LCH_W;

      reg  [       1:0] valid_q;
      reg  [       1:0] abort_q;
      reg  [       1:0] nofree_q;
      reg  [ TAG_W-1:0] tag_q               [0:1];
      reg  [ CNT_W-1:0] count_q             [0:1];
      reg  [   A_W-1:0] arrived_q           [0:1];
      reg  [ PTR_W-1:0] start_q             [0:1];
      reg  [ PTR_W-1:0] resume_q            [0:1];
      reg  [ CNT_W-1:0] k_q;
      reg  [PEND_W-1:0] pend_q;

      wire [ LCH_W-1:0] lch = CH[LCH_W-1:0];
      wire              kill;
      wire              bd_hit;
      wire              tk_hit;
      wire              ab_hit;
      wire [       1:0] tk_match;
      wire [       1:0] ab_match;
      wire              adv;
      wire              pop;
      wire              pend_up;
      wire              pend_down;
      wire [       1:0] n_valid;
      wire [       1:0] n_abort;
      wire [       1:0] n_nofree;
      wire [   A_W-1:0] n_arrived0;
      wire [   A_W-1:0] n_arrived1;
      wire [ PTR_W-1:0] n_resume0;
      wire [ PTR_W-1:0] n_resume1;
      wire [       1:0] s_valid;
      wire              push0;
      wire              push1;

      // decode this channel's events
      assign kill = !sc_enable_i[c] || sc_start_i[c];
      assign bd_hit = sc_bd_valid_i[LANE] && (sc_bd_ch_i[LANE*LCH_W+:LCH_W] == lch) &&
                      sc_enable_i[c];
      assign tk_hit = tk_acc[LANE] && (sc_tk_ch_i[LANE*LCH_W+:LCH_W] == lch);
      assign ab_hit = sc_ab_valid_i[LANE] && (sc_ab_ch_i[LANE*LCH_W+:LCH_W] == lch);

      // credit a ticket and apply an abort to the live burst with its tag
      assign tk_match[0] = tk_hit && valid_q[0] && !abort_q[0] &&
                           (tag_q[0] == sc_tk_tag_i[LANE*TAG_W+:TAG_W]);
      assign tk_match[1] = tk_hit && !tk_match[0] && valid_q[1] && !abort_q[1] &&
                           (tag_q[1] == sc_tk_tag_i[LANE*TAG_W+:TAG_W]);
      assign ab_match[0] = ab_hit && valid_q[0] && !abort_q[0] &&
                           (tag_q[0] == sc_ab_tag_i[LANE*TAG_W+:TAG_W]);
      assign ab_match[1] = ab_hit && !ab_match[0] && valid_q[1] && !abort_q[1] &&
                           (tag_q[1] == sc_ab_tag_i[LANE*TAG_W+:TAG_W]);

      // issue and pop of the oldest descriptor
      assign adv = issue_chunk && (sel_ch == CH);
      assign pop = (adv && (k_q == count_q[0])) || (do_marker && (marker_ch == CH));

      // pending tickets
      assign pend_up = tk_hit;
      assign pend_down = (end_go || fill_go) && (pop_ch == CH);

      // next state of both entries before the shift
      assign n_valid = valid_q;
      assign n_abort = abort_q | ab_match | {2{kill}};
      assign n_nofree = nofree_q | {2{kill}};
      assign n_arrived0 = arrived_q[0] + {{CNT_W{1'b0}}, tk_match[0]};
      assign n_arrived1 = arrived_q[1] + {{CNT_W{1'b0}}, tk_match[1]};
      assign n_resume0 = ab_match[0] ? sc_ab_resume_i[LANE*PTR_W+:PTR_W] : resume_q[0];
      assign n_resume1 = ab_match[1] ? sc_ab_resume_i[LANE*PTR_W+:PTR_W] : resume_q[1];

      // a new descriptor goes behind the survivors of this clock
      assign s_valid = pop ? {1'b0, n_valid[1]} : n_valid;
      assign push0 = bd_hit && !s_valid[0];
      assign push1 = bd_hit && s_valid[0] && !s_valid[1];
      assign bd_lost[c] = bd_hit && s_valid[0] && s_valid[1];

      // update entry 0
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[0]   <= 1'b0;
          abort_q[0]   <= 1'b0;
          nofree_q[0]  <= 1'b0;
          tag_q[0]     <= {TAG_W{1'b0}};
          count_q[0]   <= {CNT_W{1'b0}};
          arrived_q[0] <= {A_W{1'b0}};
          start_q[0]   <= {PTR_W{1'b0}};
          resume_q[0]  <= {PTR_W{1'b0}};
          k_q          <= {CNT_W{1'b0}};
        end else if (push0) begin
          valid_q[0]   <= 1'b1;
          abort_q[0]   <= 1'b0;
          nofree_q[0]  <= 1'b0;
          tag_q[0]     <= sc_bd_tag_i[LANE*TAG_W+:TAG_W];
          count_q[0]   <= sc_bd_count_i[LANE*CNT_W+:CNT_W];
          arrived_q[0] <= {A_W{1'b0}};
          start_q[0]   <= sc_bd_start_i[LANE*PTR_W+:PTR_W];
          resume_q[0]  <= {PTR_W{1'b0}};
          k_q          <= {CNT_W{1'b0}};
        end else if (pop) begin
          valid_q[0]   <= n_valid[1];
          abort_q[0]   <= n_abort[1];
          nofree_q[0]  <= n_nofree[1];
          tag_q[0]     <= tag_q[1];
          count_q[0]   <= count_q[1];
          arrived_q[0] <= n_arrived1;
          start_q[0]   <= start_q[1];
          resume_q[0]  <= n_resume1;
          k_q          <= {CNT_W{1'b0}};
        end else begin
          abort_q[0]   <= n_abort[0];
          nofree_q[0]  <= n_nofree[0];
          arrived_q[0] <= n_arrived0;
          resume_q[0]  <= n_resume0;
          if (adv) begin
            k_q <= k_q + 1'b1;
          end
        end
      end

      // update entry 1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[1]   <= 1'b0;
          abort_q[1]   <= 1'b0;
          nofree_q[1]  <= 1'b0;
          tag_q[1]     <= {TAG_W{1'b0}};
          count_q[1]   <= {CNT_W{1'b0}};
          arrived_q[1] <= {A_W{1'b0}};
          start_q[1]   <= {PTR_W{1'b0}};
          resume_q[1]  <= {PTR_W{1'b0}};
        end else if (push1) begin
          valid_q[1]   <= 1'b1;
          abort_q[1]   <= 1'b0;
          nofree_q[1]  <= 1'b0;
          tag_q[1]     <= sc_bd_tag_i[LANE*TAG_W+:TAG_W];
          count_q[1]   <= sc_bd_count_i[LANE*CNT_W+:CNT_W];
          arrived_q[1] <= {A_W{1'b0}};
          start_q[1]   <= sc_bd_start_i[LANE*PTR_W+:PTR_W];
          resume_q[1]  <= {PTR_W{1'b0}};
        end else if (pop) begin
          valid_q[1] <= 1'b0;
        end else begin
          abort_q[1]   <= n_abort[1];
          nofree_q[1]  <= n_nofree[1];
          arrived_q[1] <= n_arrived1;
          resume_q[1]  <= n_resume1;
        end
      end

      // count tickets waiting in either queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= {PEND_W{1'b0}};
        end else if (pend_up != pend_down) begin
          pend_q <= pend_up ? pend_q + 1'b1 : pend_q - 1'b1;
        end
      end

      // A chunk is ready when the oldest live burst has a ticket not yet used. Behind an aborted
      // oldest burst a head ticket waits for the marker only while the live younger burst may
      // need it, that is while the channel has no more tickets waiting than that burst has
      // received. A spare ticket is discarded at once.
      assign credit[c] = valid_q[0] && !abort_q[0] && (arrived_q[0] > {1'b0, k_q});
      assign spare[c] = !valid_q[1] || abort_q[1] ||
                        (pend_q > {{(PEND_W - A_W) {1'b0}}, arrived_q[1]});
      assign blocked[c] = valid_q[0] && (abort_q[0] || !enable_q[c]) && !spare[c];

      assign d0_valid[c] = valid_q[0];
      assign d0_abort[c] = abort_q[0];
      assign d0_nofree[c] = nofree_q[0];
      assign d0_last[c] = (k_q == count_q[0]);
      assign d0_tag[c*TAG_W+:TAG_W] = tag_q[0];
      assign d0_k[c*CNT_W+:CNT_W] = k_q;
      assign d0_start[c*PTR_W+:PTR_W] = start_q[0];
      assign d0_resume[c*PTR_W+:PTR_W] = resume_q[0];
      assign sc_busy_o[c] = valid_q[0] || valid_q[1] || (pend_q != 0);
      assign sc_pend_o[c*PEND_W+:PEND_W] = pend_q;
    end
  endgenerate

  // issue port
  assign sc_issue_o = do_marker || issue_chunk;
  assign sc_marker_o = do_marker;
  assign sc_ch_o = sel_ch;
  assign sc_tag_o = d0_tag[sel_ch*TAG_W+:TAG_W];
  assign sc_k_o = d0_k[sel_ch*CNT_W+:CNT_W];
  assign sc_final_o = d0_last[sel_ch];
  assign sc_start_o = d0_start[sel_ch*PTR_W+:PTR_W];
  assign sc_resume_o = d0_resume[sel_ch*PTR_W+:PTR_W];
  assign sc_nofree_o = d0_nofree[sel_ch];
  assign sc_tk_pop_o = end_go || fill_go;
  assign sc_tk_pop_ch_o = pop_ch;
  assign sc_bd_lost_o = |bd_lost;
  assign sc_end_count_o = end_count;
  assign sc_fill_count_o = fill_count;

endmodule
