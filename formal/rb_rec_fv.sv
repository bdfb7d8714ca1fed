// Records unit proof harness at two channels
module rb_rec_fv (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] ch_enable,
    input wire         ring_go,
    input wire         ring_off,
    input wire [  3:0] ring_size,
    input wire [ 39:6] ring_base,
    input wire [  3:0] cons_next,
    input wire         pa_valid,
    input wire         pa_abort,
    input wire         pa_killed,
    input wire         pa_fresh,
    input wire         pa_ch,
    input wire [  1:0] pa_count,
    input wire [255:0] pa_bits,
    input wire         awready,
    input wire         wready,
    input wire         bvalid,
    input wire [  1:0] bresp
);

  localparam NCH = 2;
  localparam CH_W = 1;
  localparam TAG_W = 2;
  localparam IDX_W = 2;
  localparam RING_W = 4;
  localparam OUT_W = 3;
  localparam PEND_W = 3;
  localparam QUEUE_DEPTH = 2;
  localparam MAX_OUT = 4;
  localparam REC_W = 512;
  localparam SEQ_LSB = 320;
  localparam SEQ_W = 32;
  localparam BSEQ_W = 3;
  localparam BURSTS = 1 << BSEQ_W;

  // record fields
  localparam CH_LSB = 352;
  localparam IDX_LSB = 360;
  localparam COUNT_LSB = 363;
  localparam BSEQ_LSB = 384;
  // the same fields in the queue's image, which leaves out the sequence word
  localparam IMG_CH_LSB = CH_LSB - SEQ_W;
  localparam IMG_BSEQ_LSB = BSEQ_LSB - SEQ_W;
  localparam IMG_IDX_LSB = IDX_LSB - SEQ_W;
  localparam IMG_COUNT_LSB = COUNT_LSB - SEQ_W;

  integer c;

  // reset in the first clock only
  reg init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end
  always @(*) begin
    assume (rst_n == !init_q);
  end

  // Ring registers: size and base fixed, enable set only from idle, consumer owned by software.
  // The start comes in the clock that the enable write completes, and the enable follows.
  reg               reg_en_q;
  reg               reg_start_q;
  reg  [RING_W-1:0] cons_q;
  reg  [RING_W-1:0] cons_seen_q;
  wire              ring_idle;
  wire [RING_W-1:0] prod;
  reg  [RING_W-1:0] size_q;
  reg  [      39:6] base_q;
  wire              reg_start = ring_go && !reg_en_q && ring_idle;

  always @(posedge clk) begin
    size_q <= ring_size;
    base_q <= ring_base;
  end
  always @(*) begin
    if (!init_q) begin
      assume (ring_size == size_q && ring_base == base_q);
      assume (ring_size >= 4'd4 && ring_size <= 4'd8);
    end
  end

  // distance from a slot forward to another, within the ring
  function [RING_W-1:0] ring_distance;
    input [RING_W-1:0] from;
    input [RING_W-1:0] to;
    begin
      ring_distance = (to >= from) ? (to - from) : (to + size_q - from);
    end
  endfunction

  // software reads only records the block has published
  always @(*) begin
    if (!init_q) begin
      assume (cons_next < size_q);
      assume (ring_distance(cons_q, cons_next) <= ring_distance(cons_q, prod));
    end
  end

  always @(posedge clk) begin
    if (init_q) begin
      reg_en_q    <= 1'b0;
      reg_start_q <= 1'b0;
      cons_q      <= {RING_W{1'b0}};
      cons_seen_q <= {RING_W{1'b0}};
    end else begin
      reg_start_q <= reg_start;
      if (reg_start) begin
        reg_en_q    <= 1'b1;
        cons_q      <= {RING_W{1'b0}};
        cons_seen_q <= {RING_W{1'b0}};
      end else begin
        if (ring_off) begin
          reg_en_q <= 1'b0;
        end
        cons_q      <= cons_next;
        cons_seen_q <= cons_q;
      end
    end
  end

  // Parity-side source: per channel, a burst of count + 1 records in order, or an abort. A burst
  // cut by a disable sends its remaining records marked killed, and may end with an abort marker
  // instead, as the decoder sends one. A message may also be marked for a disable since the
  // channel's last unmarked message, which the source cannot place before or after the decoder.
  // The source may also give up a cut burst and start the next one (pa_fresh).
  reg src_owed_q[0:NCH-1];
  reg src_open_q[0:NCH-1];
  reg src_marked_q[0:NCH-1];
  reg src_down_q[0:NCH-1];
  reg [TAG_W-1:0] src_tag_q[0:NCH-1];
  reg [IDX_W-1:0] src_count_q[0:NCH-1];
  reg [IDX_W-1:0] src_idx_q[0:NCH-1];
  reg [BSEQ_W-1:0] src_bseq_q[0:NCH-1];

  wire pa_ready;
  wire pa_fire = pa_valid && pa_ready;
  wire              src_new = pa_abort ? !src_open_q[pa_ch] :
      (!src_open_q[pa_ch] || (src_owed_q[pa_ch] && pa_fresh));
  wire [TAG_W-1:0] pa_tag = src_new ? src_tag_q[pa_ch] + 1'b1 : src_tag_q[pa_ch];
  wire [IDX_W-1:0] pa_idx = src_new ? {IDX_W{1'b0}} : src_idx_q[pa_ch];
  wire [IDX_W-1:0] pa_cnt = src_new ? pa_count : src_count_q[pa_ch];
  wire [BSEQ_W-1:0] pa_bseq = src_new ? src_bseq_q[pa_ch] + 1'b1 : src_bseq_q[pa_ch];
  wire pa_final = !pa_abort && (pa_idx == pa_cnt);

  always @(*) begin
    if (!init_q && pa_valid) begin
      assume (ch_enable[pa_ch] || (pa_abort && src_owed_q[pa_ch]) || (!pa_abort && !src_new));
      assume (!pa_abort || !src_new);
      assume (!pa_abort || !pa_killed);
      if (!pa_abort && (!ch_enable[pa_ch] || (src_marked_q[pa_ch] && !src_new))) begin
        assume (pa_killed);
      end
      if (pa_killed) begin
        assume (src_down_q[pa_ch] || !ch_enable[pa_ch]);
      end
    end
  end

  always @(posedge clk) begin
    if (init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        src_open_q[c] <= 1'b0;
        src_owed_q[c] <= 1'b0;
        src_marked_q[c] <= 1'b0;
        src_down_q[c] <= 1'b0;
        src_tag_q[c] <= {TAG_W{1'b0}};
        src_count_q[c] <= {IDX_W{1'b0}};
        src_idx_q[c] <= {IDX_W{1'b0}};
        src_bseq_q[c] <= {BSEQ_W{1'b0}};
      end
    end else begin
      if (pa_fire) begin
        src_tag_q[pa_ch] <= pa_tag;
        src_count_q[pa_ch] <= pa_cnt;
        src_bseq_q[pa_ch] <= pa_bseq;
        src_idx_q[pa_ch] <= pa_idx + 1'b1;
        src_open_q[pa_ch] <= !pa_abort && (pa_idx != pa_cnt);
        src_marked_q[pa_ch] <= !pa_abort && pa_killed && (pa_idx != pa_cnt);
      end
      for (c = 0; c < NCH; c = c + 1) begin
        if (pa_fire && (pa_ch == c)) begin
          src_owed_q[c] <= !pa_abort && !src_new && src_owed_q[c] && (pa_idx != pa_cnt);
          if (!pa_abort && !pa_killed) begin
            src_down_q[c] <= 1'b0;
          end
        end
        if (!ch_enable[c]) begin
          src_down_q[c] <= 1'b1;
          if (src_open_q[c] && !(pa_fire && (pa_ch == c) && (pa_abort || (pa_idx == pa_cnt)))) begin
            src_owed_q[c]   <= 1'b1;
            src_marked_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // AXI4 subordinate: responses only for writes whose address and data have both arrived
  wire        awvalid;
  wire        wvalid;
  wire        wlast;
  wire        bready;
  wire [39:0] awaddr;
  reg  [ 2:0] aw_pend_q;
  reg  [ 2:0] w_pend_q;
  wire        aw_fire = awvalid && awready;
  wire        w_last_fire = wvalid && wready && wlast;
  wire        b_fire = bvalid && bready;

  always @(*) begin
    if (!init_q && bvalid) begin
      assume (aw_pend_q != 0 && w_pend_q != 0);
    end
  end
  always @(posedge clk) begin
    if (init_q) begin
      aw_pend_q <= 3'd0;
      w_pend_q  <= 3'd0;
    end else begin
      aw_pend_q <= aw_pend_q + aw_fire - b_fire;
      w_pend_q  <= w_pend_q + w_last_fire - b_fire;
    end
  end

  // records unit at two channels and a 4-bit ring index
  wire                        stop_proc = u_rec.stop_proc_q;
  wire                        stopped = u_rec.stopped;
  wire                        b_error = u_rec.b_error;
  wire                        publish = u_rec.publish;
  wire                        launch = u_rec.launch;
  wire [           OUT_W-1:0] outstanding = u_rec.outstanding;
  wire                        q_valid = u_rec.q_valid;
  wire                        q_last = u_rec.q_last;
  wire [           REC_W-1:0] q_record = u_rec.q_record;
  wire [            CH_W-1:0] q_ch = u_rec.q_ch;
  wire [      NCH*PEND_W-1:0] adm_drop_add = u_rec.adm_drop_add;
  wire [      NCH*PEND_W-1:0] axi_drop_add = u_rec.axi_drop_add;
  wire [     QUEUE_DEPTH-1:0] q_entry_live = u_rec.q_entry_live;
  wire [QUEUE_DEPTH*CH_W-1:0] q_entry_ch = u_rec.q_entry_ch;
  wire [     QUEUE_DEPTH-1:0] q_entry_last = u_rec.q_entry_last;
  wire [          RING_W-1:0] reserved;
  wire [          RING_W-1:0] fail_slot;
  wire [          RING_W-1:0] fail_later;
  wire                        published;
  wire                        axi_err;
  wire                        drop;
  wire                        stat_valid;
  wire [            CH_W-1:0] stat_ch;
  wire [                 3:0] stat_id;
  wire [                15:0] stat_inc;
  wire [             NCH-1:0] busy;
  wire                        stopped_out;
  wire [                 3:0] awid;
  wire [                 7:0] awlen;
  wire [                 2:0] awsize;
  wire [                 1:0] awburst;
  wire [                 3:0] awcache;
  wire [                 2:0] awprot;
  wire [               127:0] wdata;
  wire [                15:0] wstrb;

  rb_rec #(
      .CHANNELS(NCH),
      .CH_W    (CH_W),
      .TAG_W   (TAG_W),
      .IDX_W   (IDX_W),
      .RING_W  (RING_W)
  ) u_rec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rg_ch_enable_i      (ch_enable),
      .rg_ring_base_i      (base_q),
      .rg_ring_size_i      (size_q),
      .rg_ring_enable_i    (reg_en_q),
      .rg_ring_start_i     (reg_start),
      .rg_ring_cons_i      (cons_q),
      .pa_valid_i          (pa_valid),
      .pa_ready_o          (pa_ready),
      .pa_abort_i          (pa_abort),
      .pa_killed_i         (pa_killed),
      .pa_final_i          (pa_final),
      .pa_ch_i             (pa_ch),
      .pa_tag_i            (pa_tag),
      .pa_msg_idx_i        (pa_idx),
      .pa_count_i          (pa_cnt),
      .pa_rate_i           (2'b00),
      .pa_spare_i          (1'b0),
      .pa_bits_i           (pa_bits),
      .pa_crc_ok_i         (1'b1),
      .pa_crc_value_i      (32'd0),
      .pa_bit_errors_i     (16'd0),
      .pa_lock_i           (1'b1),
      .pa_alarm_i          (1'b0),
      .pa_time_i           (64'd0),
      .pa_freq_i           (16'd0),
      .pa_snr_i            (16'd0),
      .pa_bseq_i           ({{(16 - BSEQ_W) {1'b0}}, pa_bseq}),
      .m_axi_awid          (awid),
      .m_axi_awaddr        (awaddr),
      .m_axi_awlen         (awlen),
      .m_axi_awsize        (awsize),
      .m_axi_awburst       (awburst),
      .m_axi_awcache       (awcache),
      .m_axi_awprot        (awprot),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (awready),
      .m_axi_wdata         (wdata),
      .m_axi_wstrb         (wstrb),
      .m_axi_wlast         (wlast),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (wready),
      .m_axi_bid           (4'h0),
      .m_axi_bresp         (bresp),
      .m_axi_bvalid        (bvalid),
      .m_axi_bready        (bready),
      .rc_ring_prod_o      (prod),
      .rc_ring_fail_slot_o (fail_slot),
      .rc_ring_fail_later_o(fail_later),
      .rc_ring_rsvd_o      (reserved),
      .rc_ring_idle_o      (ring_idle),
      .rc_ring_stopped_o   (stopped_out),
      .rc_published_o      (published),
      .rc_axi_err_o        (axi_err),
      .rc_drop_o           (drop),
      .rc_st_valid_o       (stat_valid),
      .rc_st_ch_o          (stat_ch),
      .rc_st_id_o          (stat_id),
      .rc_st_inc_o         (stat_inc),
      .rc_busy_o           (busy)
  );

  // fields of the record at launch
  wire q_rec_ch = q_record[CH_LSB];
  wire [IDX_W-1:0] q_rec_idx = q_record[IDX_LSB+:IDX_W];
  wire [IDX_W-1:0] q_rec_count = q_record[COUNT_LSB+:IDX_W];
  wire [BSEQ_W-1:0] q_rec_bseq = q_record[BSEQ_LSB+:BSEQ_W];
  wire [RING_W-1:0] slot = u_rec.u_axi.slot_q;
  wire [RING_W-1:0] free = (cons_q == prod) ? (size_q - 1'b1) : (ring_distance(
      prod, cons_q
  ) - 1'b1);

  // records waiting in the ring stage and the queue
  wire st_valid = u_rec.u_adm.in_valid_q;
  wire st_killed = u_rec.u_adm.in_killed_q;
  wire st_abort = u_rec.u_adm.in_abort_q;
  wire [CH_W-1:0] st_ch = u_rec.u_adm.in_ch_q;
  wire [TAG_W-1:0] st_tag = u_rec.u_adm.in_tag_q;
  wire [IDX_W-1:0] st_idx = u_rec.u_adm.in_idx_q;
  wire [IDX_W-1:0] st_cnt = u_rec.u_adm.in_count_q;
  wire [BSEQ_W-1:0] st_bseq = u_rec.u_adm.in_bseq_q[BSEQ_W-1:0];

  reg qe_live[0:QUEUE_DEPTH-1];
  reg [CH_W-1:0] qe_ch[0:QUEUE_DEPTH-1];
  reg qe_last[0:QUEUE_DEPTH-1];
  reg [IDX_W-1:0] qe_idx[0:QUEUE_DEPTH-1];
  reg [IDX_W-1:0] qe_cnt[0:QUEUE_DEPTH-1];
  reg [BSEQ_W-1:0] qe_bseq[0:QUEUE_DEPTH-1];
  integer q;
  always @(*) begin
    for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
      qe_live[q] = q_entry_live[q];
      qe_ch[q]   = q_entry_ch[q];
      qe_last[q] = q_entry_last[q];
      qe_idx[q]  = u_rec.u_queue.data_q[q][IMG_IDX_LSB+:IDX_W];
      qe_cnt[q]  = u_rec.u_queue.data_q[q][IMG_COUNT_LSB+:IDX_W];
      qe_bseq[q] = u_rec.u_queue.data_q[q][IMG_BSEQ_LSB+:BSEQ_W];
    end
  end

  // launched records per channel
  reg seen_q[0:NCH-1];
  reg [IDX_W-1:0] last_idx_q[0:NCH-1];
  reg [IDX_W-1:0] last_cnt_q[0:NCH-1];
  reg [BSEQ_W-1:0] last_bseq_q[0:NCH-1];
  reg [BURSTS-1:0] cut_q[0:NCH-1];
  reg [BURSTS-1:0] disabled_q[0:NCH-1];
  reg [BURSTS-1:0] marked_q[0:NCH-1];
  reg [BURSTS-1:0] aborted_q[0:NCH-1];
  reg [BURSTS-1:0] first_q[0:NCH-1];
  reg [BURSTS-1:0] final_q[0:NCH-1];
  reg [BURSTS-1:0] dropped_q[0:NCH-1];
  reg [BURSTS-1:0] done_q[0:NCH-1];
  reg [BSEQ_W-1:0] adm_bseq_q[0:NCH-1];
  reg [IDX_W-1:0] adm_cnt_q[0:NCH-1];

  // burst numbers of the writes in flight, beside the unit's own table
  reg [BSEQ_W-1:0] fl_bseq_q[0:MAX_OUT-1];
  wire [1:0] out_rd = u_rec.u_axi.out_rd_q;
  wire [1:0] out_wr = u_rec.u_axi.out_wr_q;
  wire [MAX_OUT-1:0] out_valid = u_rec.u_axi.out_valid_q;
  wire [MAX_OUT-1:0] out_last = u_rec.u_axi.out_last_q;
  wire [MAX_OUT-1:0] out_ch = u_rec.u_axi.out_ch_q;
  wire [IDX_W:0] rem0 = u_rec.u_adm.rem_q[0+:IDX_W+1];
  wire [IDX_W:0] rem1 = u_rec.u_adm.rem_q[IDX_W+1+:IDX_W+1];

  // The unit's burst numbers are 16 bits and cannot wrap while a burst is in the unit, so the
  // source does not reuse a three-bit number that a record, the burst table or the last launch
  // still holds.
  reg in_use;
  integer u;
  always @(*) begin
    in_use = st_valid && (st_ch == pa_ch) && (st_bseq == pa_bseq);
    for (u = 0; u < QUEUE_DEPTH; u = u + 1) begin
      if (u_rec.u_queue.valid_q[u] && (qe_ch[u] == pa_ch) && (qe_bseq[u] == pa_bseq)) begin
        in_use = 1'b1;
      end
    end
    for (u = 0; u < MAX_OUT; u = u + 1) begin
      if (out_valid[u] && (out_ch[u] == pa_ch) && (fl_bseq_q[u] == pa_bseq)) begin
        in_use = 1'b1;
      end
    end
    if (seen_q[pa_ch] && (last_bseq_q[pa_ch] == pa_bseq)) begin
      in_use = 1'b1;
    end
    if ((u_rec.u_adm.rem_q[pa_ch*(IDX_W+1)+:IDX_W+1] != 0) && (adm_bseq_q[pa_ch] == pa_bseq)) begin
      in_use = 1'b1;
    end
    if (!init_q && pa_valid && src_new) begin
      assume (!in_use);
    end
  end

  // properties of the ring
  always @(posedge clk) begin
    if (!init_q) begin
      // every write goes to a free slot, never to one that software owns
      if (launch) begin
        assert (ring_distance(prod, slot) < free);
        assert (q_rec_ch == q_ch);
      end

      // the restarted ring is seen from the clock after the start
      if (reg_start_q) begin
        assert (prod == 0 && slot == 0 && u_rec.u_adm.cons_q == 0);
        assert (!stopped_out && fail_slot == 0 && fail_later == 0);
      end

      // reservations never exceed the free slots
      assert ({1'b0, reserved} + {1'b0, ring_distance(cons_seen_q, prod)} <= {1'b0, size_q} - 1'b1);
      assert (stopped || (reserved >= {{(RING_W - OUT_W) {1'b0}}, outstanding}));

      // records of a burst leave in order, each once, and none is lost unless the burst is cut
      if (launch && (q_rec_idx == {IDX_W{1'b0}})) begin
        assert (!first_q[q_ch][q_rec_bseq]);
        assert (!seen_q[q_ch] || cut_q[q_ch][last_bseq_q[q_ch]] ||
                (last_idx_q[q_ch] == last_cnt_q[q_ch]));
      end
      if (launch && (q_rec_idx != {IDX_W{1'b0}})) begin
        assert (seen_q[q_ch] && (q_rec_bseq == last_bseq_q[q_ch]));
        assert (q_rec_idx == last_idx_q[q_ch] + 1'b1);
      end
      if (launch) begin
        assert (!disabled_q[q_ch][q_rec_bseq]);
        assert (!marked_q[q_ch][q_rec_bseq]);
        assert (!final_q[q_ch][q_rec_bseq]);
        assert (q_rec_idx <= q_rec_count);
        assert (q_last == (q_rec_idx == q_rec_count));
      end
    end
  end

  // attribute each dropped-burst count to its burst
  reg [PEND_W-1:0] drop_expect[0:NCH-1];
  reg [BURSTS-1:0] drop_hit   [0:NCH-1];
  reg              drop_twice [0:NCH-1];
  integer dc, db, de;
  always @(*) begin
    for (dc = 0; dc < NCH; dc = dc + 1) begin
      drop_expect[dc] = {PEND_W{1'b0}};
      drop_hit[dc]    = {BURSTS{1'b0}};
      drop_twice[dc]  = 1'b0;
    end

    // refused at admission
    if (u_rec.u_adm.in_fire && u_rec.u_adm.refuse) begin
      dc = st_ch;
      db = st_bseq;
      drop_expect[dc] = drop_expect[dc] + 1'b1;
      drop_hit[dc][db] = 1'b1;
    end

    // cut by a stop: the burst still arriving and bursts whose last record waits in the queue
    if (stop_proc) begin
      for (dc = 0; dc < NCH; dc = dc + 1) begin
        if (u_rec.u_adm.rem_q[dc*(IDX_W+1)+:IDX_W+1] != 0) begin
          db = adm_bseq_q[dc];
          drop_expect[dc] = drop_expect[dc] + 1'b1;
          drop_twice[dc] = drop_twice[dc] || drop_hit[dc][db];
          drop_hit[dc][db] = 1'b1;
        end
      end
      for (de = 0; de < QUEUE_DEPTH; de = de + 1) begin
        if (qe_live[de] && qe_last[de]) begin
          dc = qe_ch[de];
          db = qe_bseq[de];
          drop_expect[dc] = drop_expect[dc] + 1'b1;
          drop_twice[dc] = drop_twice[dc] || drop_hit[dc][db];
          drop_hit[dc][db] = 1'b1;
        end
      end
    end

    // cut by the first error response: bursts whose last record is in flight
    if (b_error && !stopped) begin
      for (de = 0; de < MAX_OUT; de = de + 1) begin
        if (out_valid[de] && out_last[de]) begin
          dc = out_ch[de];
          db = fl_bseq_q[de];
          drop_expect[dc] = drop_expect[dc] + 1'b1;
          drop_twice[dc] = drop_twice[dc] || drop_hit[dc][db];
          drop_hit[dc][db] = 1'b1;
        end
      end
    end
  end

  // a dropped burst is counted once, and never one whose records were all published
  always @(posedge clk) begin
    if (!init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert ((adm_drop_add[c*PEND_W+:PEND_W] + axi_drop_add[c*PEND_W+:PEND_W]) == drop_expect[c]);
        assert (!drop_twice[c]);
        assert ((drop_hit[c] & (dropped_q[c] | done_q[c])) == {BURSTS{1'b0}});
      end
      if (publish && out_last[out_rd]) begin
        assert (!dropped_q[out_ch[out_rd]][fl_bseq_q[out_rd]]);
      end
    end
  end

  // Attribute each aborted-burst count to a burst whose last record was cut for a disable: at the
  // ring stage, discarded from the queue head, or flushed from the queue by a stop.
  wire [NCH*PEND_W-1:0] abort_add = u_rec.abort_add;
  wire stage_cut = !st_abort && (st_killed || !ch_enable[st_ch]);
  reg [PEND_W-1:0] abort_expect[0:NCH-1];
  reg [BURSTS-1:0] abort_hit[0:NCH-1];
  reg abort_twice[0:NCH-1];
  reg abort_bad;
  integer xc, xb, xe;
  always @(*) begin
    abort_bad = 1'b0;
    for (xc = 0; xc < NCH; xc = xc + 1) begin
      abort_expect[xc] = {PEND_W{1'b0}};
      abort_hit[xc]    = {BURSTS{1'b0}};
      abort_twice[xc]  = 1'b0;
    end
    if (u_rec.u_adm.in_fire && stage_cut && (st_idx == st_cnt)) begin
      xc = st_ch;
      xb = st_bseq;
      abort_expect[xc] = abort_expect[xc] + 1'b1;
      abort_hit[xc][xb] = 1'b1;
    end
    for (xe = 0; xe < QUEUE_DEPTH; xe = xe + 1) begin
      if (u_rec.u_queue.valid_q[xe] && qe_last[xe] &&
          (u_rec.u_queue.killed_q[xe] || !ch_enable[qe_ch[xe]]) &&
          (stop_proc || ((u_rec.u_queue.rd_ptr_q == xe) && !launch))) begin
        xc = qe_ch[xe];
        xb = qe_bseq[xe];
        abort_expect[xc] = abort_expect[xc] + 1'b1;
        abort_twice[xc] = abort_twice[xc] || abort_hit[xc][xb];
        abort_hit[xc][xb] = 1'b1;
      end
    end
    for (xc = 0; xc < NCH; xc = xc + 1) begin
      for (xb = 0; xb < BURSTS; xb = xb + 1) begin
        if (abort_hit[xc][xb] && !(disabled_q[xc][xb] || marked_q[xc][xb] || !ch_enable[xc])) begin
          abort_bad = 1'b1;
        end
      end
    end
  end

  // a burst counts once in ABORTED here, never after its last record was launched, and a burst
  // settled at the ring stage keeps no reservation
  reg settle_q;
  reg [CH_W-1:0] settle_ch_q;
  always @(posedge clk) begin
    settle_q    <= !init_q && u_rec.u_adm.in_fire && u_rec.u_adm.settle;
    settle_ch_q <= st_ch;
    if (!init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert (abort_add[c*PEND_W+:PEND_W] == abort_expect[c]);
        assert (!abort_twice[c]);
        assert ((abort_hit[c] & (aborted_q[c] | final_q[c])) == {BURSTS{1'b0}});
      end
      assert (!abort_bad);
      if (settle_q) begin
        assert (u_rec.u_adm.rem_q[settle_ch_q*(IDX_W+1)+:IDX_W+1] == 0);
      end
    end
  end

  // advance the observers
  always @(posedge clk) begin
    if (init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        seen_q[c]      <= 1'b0;
        last_idx_q[c]  <= {IDX_W{1'b0}};
        last_cnt_q[c]  <= {IDX_W{1'b0}};
        last_bseq_q[c] <= {BSEQ_W{1'b0}};
        cut_q[c]       <= {BURSTS{1'b0}};
        disabled_q[c]  <= {BURSTS{1'b0}};
        marked_q[c]    <= {BURSTS{1'b0}};
        aborted_q[c]   <= {BURSTS{1'b0}};
        first_q[c]     <= {BURSTS{1'b0}};
        final_q[c]     <= {BURSTS{1'b0}};
        dropped_q[c]   <= {BURSTS{1'b0}};
        done_q[c]      <= {BURSTS{1'b0}};
        adm_bseq_q[c]  <= {BSEQ_W{1'b0}};
        adm_cnt_q[c]   <= {IDX_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        dropped_q[c] <= dropped_q[c] | drop_hit[c];

        if (launch && (q_ch == c)) begin
          seen_q[c]      <= 1'b1;
          last_idx_q[c]  <= q_rec_idx;
          last_cnt_q[c]  <= q_rec_count;
          last_bseq_q[c] <= q_rec_bseq;
          if (q_rec_idx == {IDX_W{1'b0}}) begin
            first_q[c][q_rec_bseq] <= 1'b1;
          end
          if (q_last) begin
            final_q[c][q_rec_bseq] <= 1'b1;
          end
        end
        // A stop cuts every burst but one whose first record waits in the ring stage, which
        // the stage refuses in the next clock.
        if (!ch_enable[c]) begin
          cut_q[c] <= {BURSTS{1'b1}};
          disabled_q[c] <= {BURSTS{1'b1}};
        end else if (stop_proc) begin
          cut_q[c] <= {BURSTS{1'b1}};
          if (st_valid && (st_ch == c) && !st_abort && !st_killed && (st_idx == {IDX_W{1'b0}})) begin
            cut_q[c][st_bseq] <= cut_q[c][st_bseq];
          end
        end else if (pa_fire && pa_abort && (pa_ch == c)) begin
          cut_q[c][pa_bseq] <= 1'b1;
        end
        // Clear a burst number's flags as the source reuses it. This comes after the stop, so
        // that a first record entering in the clock of a stop stays uncut: the stage refuses it.
        if (pa_fire && src_new && (pa_ch == c)) begin
          first_q[c][pa_bseq]    <= 1'b0;
          final_q[c][pa_bseq]    <= 1'b0;
          cut_q[c][pa_bseq]      <= 1'b0;
          disabled_q[c][pa_bseq] <= 1'b0;
          marked_q[c][pa_bseq]   <= 1'b0;
          aborted_q[c][pa_bseq]  <= 1'b0;
          dropped_q[c][pa_bseq]  <= 1'b0;
          done_q[c][pa_bseq]     <= 1'b0;
        end

        // a marked record cuts its burst
        if (pa_fire && !pa_abort && pa_killed && (pa_ch == c)) begin
          marked_q[c][pa_bseq] <= 1'b1;
          cut_q[c][pa_bseq]    <= 1'b1;
        end
        aborted_q[c] <= aborted_q[c] | abort_hit[c];
        if (pa_fire && src_new && (pa_ch == c)) begin
          aborted_q[c][pa_bseq] <= 1'b0;
        end

        if (u_rec.u_adm.in_fire && u_rec.u_adm.admit && (st_ch == c)) begin
          adm_bseq_q[c] <= st_bseq;
          adm_cnt_q[c]  <= st_cnt;
        end
      end

      if (launch) begin
        fl_bseq_q[out_wr] <= q_rec_bseq;
      end
      if (b_fire && publish && out_last[out_rd]) begin
        done_q[out_ch[out_rd]][fl_bseq_q[out_rd]] <= 1'b1;
      end
    end
  end

  // Invariants that make the ring properties inductive: the ring indices, the outstanding
  // writes and the reservations agree with the units' state.
  reg           ring_enable_prev_q;
  reg     [3:0] rem_sum;
  reg     [2:0] queue_count;
  reg     [2:0] out_count;
  integer       ic;

  always @(posedge clk) begin
    ring_enable_prev_q <= init_q ? 1'b0 : reg_en_q;
  end

  always @(*) begin
    rem_sum = 4'd0;
    for (ic = 0; ic < NCH; ic = ic + 1) begin
      rem_sum = rem_sum + u_rec.u_adm.rem_q[ic*(IDX_W+1)+:IDX_W+1];
    end
    queue_count = {2'b00, u_rec.u_queue.valid_q[0]} + {2'b00, u_rec.u_queue.valid_q[1]};
    out_count   = 3'd0;
    for (ic = 0; ic < MAX_OUT; ic = ic + 1) begin
      out_count = out_count + out_valid[ic];
    end
  end

  always @(posedge clk) begin
    if (!init_q) begin
      // ring indices and software's view
      assert (u_rec.u_axi.prod_q < size_q && u_rec.u_axi.slot_q < size_q);
      assert (cons_q < size_q && cons_seen_q < size_q);
      assert (cons_seen_q == u_rec.u_adm.cons_q);
      assert (ring_distance(cons_seen_q, cons_q) <= ring_distance(cons_seen_q, prod));
      assert (u_rec.enable_q == ring_enable_prev_q);

      // outstanding writes, in order
      assert (u_rec.u_axi.out_q == out_count && u_rec.u_axi.out_q <= MAX_OUT);
      assert (out_wr == out_rd + u_rec.u_axi.out_q[1:0]);
      for (ic = 0; ic < MAX_OUT; ic = ic + 1) begin
        assert (out_valid[ic] ==
                (((2'(ic) - out_rd) < u_rec.u_axi.out_q[1:0]) || (u_rec.u_axi.out_q == 3'd4)));
      end
      assert (aw_pend_q == u_rec.u_axi.out_q - u_rec.u_axi.awvalid_q);
      assert (w_pend_q == u_rec.u_axi.out_q - u_rec.u_axi.w_busy_q);
      assert (!u_rec.u_axi.awvalid_q || (u_rec.u_axi.out_q != 0));
      assert (!u_rec.u_axi.w_busy_q || (u_rec.u_axi.out_q != 0));

      // record queue
      assert (u_rec.u_queue.wr_ptr_q == u_rec.u_queue.rd_ptr_q + queue_count[0]);
      assert ((queue_count == 0) || u_rec.u_queue.valid_q[u_rec.u_queue.rd_ptr_q]);
      for (ic = 0; ic < QUEUE_DEPTH; ic = ic + 1) begin
        if (u_rec.u_queue.valid_q[ic]) begin
          assert (u_rec.u_queue.data_q[ic][IMG_CH_LSB] == qe_ch[ic]);
        end
      end

      // reservations: records still to come, waiting and in flight
      if (!reg_en_q && !u_rec.enable_q && !stop_proc) begin
        assert (rem_sum == 0 && queue_count == 0);
      end
      if (!u_rec.u_axi.stopped_q) begin
        assert (u_rec.u_axi.slot_q == ((u_rec.u_axi.prod_q + u_rec.u_axi.out_q >= size_q) ?
            (u_rec.u_axi.prod_q + u_rec.u_axi.out_q - size_q) : (u_rec.u_axi.prod_q + u_rec.u_axi.out_q)));
      end
      if (!stop_proc && !u_rec.u_axi.stopped_q) begin
        assert ({1'b0, reserved} == {1'b0, rem_sum} + queue_count + u_rec.u_axi.out_q);
      end
      if (!stop_proc && u_rec.u_axi.stopped_q) begin
        assert (reserved == 0 && rem_sum == 0 && queue_count == 0);
      end
    end
  end

  // Invariants that make the order and drop properties inductive. Each channel's records form a
  // chain from its last launch through the queue to the ring stage, the burst table agrees with
  // the chain and the source, and the burst flags agree with the records still in the unit.
  function automatic follows;
    input [BSEQ_W-1:0] prev_bseq;
    input [IDX_W-1:0] prev_idx;
    input [IDX_W-1:0] prev_cnt;
    input prev_cut;
    input [BSEQ_W-1:0] next_bseq;
    input [IDX_W-1:0] next_idx;
    input [IDX_W-1:0] next_cnt;
    begin
      if (next_idx != {IDX_W{1'b0}}) begin
        follows = (next_bseq == prev_bseq) && (next_idx == prev_idx + 1'b1) && (next_cnt == prev_cnt);
      end else begin
        follows = ((prev_idx == prev_cnt) || prev_cut) && (next_bseq != prev_bseq);
      end
    end
  endfunction

  reg              chain_ok    [0:NCH-1];
  reg              pred_valid  [0:NCH-1];
  reg [BSEQ_W-1:0] pred_bseq   [0:NCH-1];
  reg [ IDX_W-1:0] pred_idx    [0:NCH-1];
  reg [ IDX_W-1:0] pred_cnt    [0:NCH-1];
  reg [   IDX_W:0] rem         [0:NCH-1];
  reg              newest_valid[0:NCH-1];
  reg [BSEQ_W-1:0] newest_bseq [0:NCH-1];
  reg              newest_last [0:NCH-1];
  integer ch, j, e, k;
  integer ae, ak, aj;
  always @(*) begin
    for (ch = 0; ch < NCH; ch = ch + 1) begin
      rem[ch] = u_rec.u_adm.rem_q[ch*(IDX_W+1)+:IDX_W+1];
      chain_ok[ch] = 1'b1;
      pred_valid[ch] = seen_q[ch];
      pred_bseq[ch] = last_bseq_q[ch];
      pred_idx[ch] = last_idx_q[ch];
      pred_cnt[ch] = last_cnt_q[ch];
      for (j = 0; j < QUEUE_DEPTH; j = j + 1) begin
        e = (u_rec.u_queue.rd_ptr_q + j) % QUEUE_DEPTH;
        if (qe_live[e] && (qe_ch[e] == ch)) begin
          if (pred_valid[ch]) begin
            chain_ok[ch] = chain_ok[ch] && follows(
              pred_bseq[ch],
              pred_idx[ch],
              pred_cnt[ch],
              cut_q[ch][pred_bseq[ch]],
              qe_bseq[e],
              qe_idx[e],
              qe_cnt[e]
            );
          end else begin
            chain_ok[ch] = chain_ok[ch] && (qe_idx[e] == {IDX_W{1'b0}});
          end
          pred_valid[ch] = 1'b1;
          pred_bseq[ch]  = qe_bseq[e];
          pred_idx[ch]   = qe_idx[e];
          pred_cnt[ch]   = qe_cnt[e];
        end
      end
      newest_valid[ch] = 1'b0;
      newest_bseq[ch]  = {BSEQ_W{1'b0}};
      newest_last[ch]  = 1'b0;
      for (j = 0; j < MAX_OUT; j = j + 1) begin
        k = (out_rd + j) % MAX_OUT;
        if (out_valid[k] && (out_ch[k] == ch)) begin
          newest_valid[ch] = 1'b1;
          newest_bseq[ch]  = fl_bseq_q[k];
          newest_last[ch]  = out_last[k];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!init_q) begin
      // the stage's last flag agrees with its index and count
      if (st_valid) begin
        assert (u_rec.u_adm.in_final_q == (!st_abort && (st_idx == st_cnt)));
      end

      for (c = 0; c < NCH; c = c + 1) begin
        // burst flags
        assert ((final_q[c] & ~first_q[c]) == {BURSTS{1'b0}});
        assert ((done_q[c] & ~final_q[c]) == {BURSTS{1'b0}});

        // last launch and the chain behind it
        if (seen_q[c]) begin
          assert (last_idx_q[c] <= last_cnt_q[c]);
          assert (first_q[c][last_bseq_q[c]]);
          assert (final_q[c][last_bseq_q[c]] == (last_idx_q[c] == last_cnt_q[c]));
        end
        assert (chain_ok[c]);
        if (pred_valid[c] && (pred_idx[c] != pred_cnt[c]) && !cut_q[c][pred_bseq[c]]) begin
          assert ((rem[c] != 0) && (adm_bseq_q[c] == pred_bseq[c]));
          if (st_valid && (st_ch == c)) begin
            assert (!st_abort && (st_bseq == pred_bseq[c]) && (st_idx == pred_idx[c] + 1'b1) &&
                    (st_cnt == pred_cnt[c]));
          end else begin
            assert (src_open_q[c] && (src_bseq_q[c] == pred_bseq[c]) &&
                    (src_idx_q[c] == pred_idx[c] + 1'b1) && (src_count_q[c] == pred_cnt[c]));
          end
        end

        // writes in flight
        if (newest_valid[c]) begin
          assert (seen_q[c] && (newest_bseq[c] == last_bseq_q[c]));
          assert (newest_last[c] == (last_idx_q[c] == last_cnt_q[c]));
        end

        // burst table
        if (rem[c] != 0) begin
          assert (rem[c] <= {1'b0, adm_cnt_q[c]});
          assert (!final_q[c][adm_bseq_q[c]] && !dropped_q[c][adm_bseq_q[c]] &&
                  !done_q[c][adm_bseq_q[c]]);
          if (cut_q[c][adm_bseq_q[c]]) begin
            assert (!(src_open_q[c] && !src_marked_q[c] && (src_bseq_q[c] == adm_bseq_q[c])));
            assert (!(st_valid && (st_ch == c) && !st_killed && !st_abort && (st_bseq == adm_bseq_q[c])));
          end else begin
            assert (pred_valid[c] && (pred_bseq[c] == adm_bseq_q[c]) && (pred_cnt[c] == adm_cnt_q[c]) &&
                    ({1'b0, pred_idx[c]} + rem[c] == {1'b0, adm_cnt_q[c]}));
          end
        end

        // source
        if (st_valid && (st_ch == c)) begin
          assert ((st_bseq == src_bseq_q[c]) && (st_tag == src_tag_q[c]) && (st_cnt == src_count_q[c]) &&
                  (st_idx + 1'b1 == src_idx_q[c]));
          if (!src_open_q[c] && !st_abort) begin
            assert ((st_idx == st_cnt) || cut_q[c][st_bseq]);
          end
        end
        if (src_owed_q[c]) begin
          assert (src_open_q[c] && src_marked_q[c] && cut_q[c][src_bseq_q[c]]);
          assert ((src_idx_q[c] <= src_count_q[c]) && (src_idx_q[c] != {IDX_W{1'b0}}));
          if (!(st_valid && (st_ch == c))) begin
            assert (u_rec.u_adm.tag_q[c*TAG_W+:TAG_W] == src_tag_q[c]);
          end
        end
        if (src_marked_q[c]) begin
          assert (src_open_q[c]);
        end
        if (src_open_q[c]) begin
          assert (!aborted_q[c][src_bseq_q[c]] && !final_q[c][src_bseq_q[c]]);
          assert (src_marked_q[c] || !marked_q[c][src_bseq_q[c]]);
        end

        // after a disable, every record of the channel in the unit is dead until a live one enters
        if (src_down_q[c]) begin
          if (st_valid && (st_ch == c) && !st_abort) begin
            assert (st_killed);
          end
          for (ae = 0; ae < QUEUE_DEPTH; ae = ae + 1) begin
            if (u_rec.u_queue.valid_q[ae] && (qe_ch[ae] == c)) begin
              assert (u_rec.u_queue.killed_q[ae]);
            end
          end
        end
        if (src_open_q[c]) begin
          assert (src_marked_q[c] || !disabled_q[c][src_bseq_q[c]]);
          assert ((src_idx_q[c] <= src_count_q[c]) && (src_idx_q[c] != {IDX_W{1'b0}}));
          if (st_valid && (st_ch == c)) begin
            assert (!st_abort && (st_bseq == src_bseq_q[c]) && (st_cnt == src_count_q[c]) &&
                    (st_idx + 1'b1 == src_idx_q[c]) && (st_tag == src_tag_q[c]));
          end else begin
            assert (u_rec.u_adm.tag_q[c*TAG_W+:TAG_W] == src_tag_q[c]);
            if (rem[c] != 0) begin
              assert ((adm_bseq_q[c] == src_bseq_q[c]) && (adm_cnt_q[c] == src_count_q[c]) &&
                      ({1'b0, src_idx_q[c]} + rem[c] == {1'b0, adm_cnt_q[c]} + 1'b1));
            end
          end
        end else if ((rem[c] != 0) && !(st_valid && (st_ch == c) && !st_abort &&
                                        (st_idx != {IDX_W{1'b0}}))) begin
          assert (cut_q[c][adm_bseq_q[c]]);
        end
      end

      // ring stage
      if (st_valid) begin
        assert (st_idx <= st_cnt);
        if (!st_abort) begin
          assert (!aborted_q[st_ch][st_bseq] && !final_q[st_ch][st_bseq]);
          assert (st_killed || !marked_q[st_ch][st_bseq]);
          assert (!st_killed || disabled_q[st_ch][st_bseq] || marked_q[st_ch][st_bseq]);
        end
        assert (!st_killed || cut_q[st_ch][st_bseq]);
        assert (st_killed || st_abort || !disabled_q[st_ch][st_bseq]);
        if (st_abort) begin
          assert (cut_q[st_ch][st_bseq]);
          assert (u_rec.u_adm.tag_q[st_ch*TAG_W+:TAG_W] == st_tag);
        end else if (st_idx != {IDX_W{1'b0}}) begin
          assert (u_rec.u_adm.tag_q[st_ch*TAG_W+:TAG_W] == st_tag);
          if (rem[st_ch] != 0) begin
            assert ((st_bseq == adm_bseq_q[st_ch]) && (st_cnt == adm_cnt_q[st_ch]) &&
                    ({1'b0, st_idx} + rem[st_ch] == {1'b0, adm_cnt_q[st_ch]} + 1'b1));
          end
        end else begin
          assert (st_killed || !cut_q[st_ch][st_bseq]);
          assert (!first_q[st_ch][st_bseq] && !final_q[st_ch][st_bseq] &&
                  !dropped_q[st_ch][st_bseq] && !done_q[st_ch][st_bseq]);
          assert ((rem[st_ch] == 0) || (st_bseq != adm_bseq_q[st_ch]));
          assert (!seen_q[st_ch] || (st_bseq != last_bseq_q[st_ch]));
          if (!st_killed && pred_valid[st_ch]) begin
            assert ((pred_idx[st_ch] == pred_cnt[st_ch]) || cut_q[st_ch][pred_bseq[st_ch]]);
            assert (st_bseq != pred_bseq[st_ch]);
          end
          for (ae = 0; ae < QUEUE_DEPTH; ae = ae + 1) begin
            if (u_rec.u_queue.valid_q[ae] && (qe_ch[ae] == st_ch)) begin
              assert (qe_bseq[ae] != st_bseq);
            end
          end
          for (ak = 0; ak < MAX_OUT; ak = ak + 1) begin
            if (out_valid[ak] && (out_ch[ak] == st_ch)) begin
              assert (fl_bseq_q[ak] != st_bseq);
            end
          end
        end
      end

      // queue entries
      for (ae = 0; ae < QUEUE_DEPTH; ae = ae + 1) begin
        if (u_rec.u_queue.valid_q[ae]) begin
          assert (qe_idx[ae] <= qe_cnt[ae]);
          if (qe_last[ae]) begin
            assert (!aborted_q[qe_ch[ae]][qe_bseq[ae]] && !final_q[qe_ch[ae]][qe_bseq[ae]]);
          end
          if (u_rec.u_queue.killed_q[ae]) begin
            assert (disabled_q[qe_ch[ae]][qe_bseq[ae]]);
          end

          // records of one burst, cut or not, stay in index order behind the ring stage
          if (st_valid && !st_abort && (st_ch == qe_ch[ae]) && (st_bseq == qe_bseq[ae])) begin
            assert ((st_idx > qe_idx[ae]) && (st_cnt == qe_cnt[ae]));
          end
          if (src_open_q[qe_ch[ae]] && (src_bseq_q[qe_ch[ae]] == qe_bseq[ae])) begin
            assert ((src_idx_q[qe_ch[ae]] > qe_idx[ae]) && (src_count_q[qe_ch[ae]] == qe_cnt[ae]));
          end
          if (u_rec.u_queue.valid_q[1-ae] && (qe_ch[1-ae] == qe_ch[ae]) &&
              (qe_bseq[1-ae] == qe_bseq[ae]) && (u_rec.u_queue.rd_ptr_q == ae)) begin
            assert ((qe_idx[1-ae] > qe_idx[ae]) && (qe_cnt[1-ae] == qe_cnt[ae]));
          end
          assert (qe_live[ae] || cut_q[qe_ch[ae]][qe_bseq[ae]]);
          assert (qe_last[ae] == (qe_idx[ae] == qe_cnt[ae]));
        end
        if (qe_live[ae]) begin
          assert (!final_q[qe_ch[ae]][qe_bseq[ae]] && !dropped_q[qe_ch[ae]][qe_bseq[ae]]);
          assert (!marked_q[qe_ch[ae]][qe_bseq[ae]]);
          assert (!disabled_q[qe_ch[ae]][qe_bseq[ae]]);
          if (qe_idx[ae] == {IDX_W{1'b0}}) begin
            assert (!first_q[qe_ch[ae]][qe_bseq[ae]]);
          end
          if (qe_last[ae] && (rem[qe_ch[ae]] != 0)) begin
            assert (qe_bseq[ae] != adm_bseq_q[qe_ch[ae]]);
          end
        end
      end

      // writes in flight
      for (ak = 0; ak < MAX_OUT; ak = ak + 1) begin
        if (out_valid[ak]) begin
          assert (first_q[out_ch[ak]][fl_bseq_q[ak]] && !done_q[out_ch[ak]][fl_bseq_q[ak]]);
          if (out_last[ak]) begin
            assert (final_q[out_ch[ak]][fl_bseq_q[ak]]);
            assert (stopped || !dropped_q[out_ch[ak]][fl_bseq_q[ak]]);
          end
          if (rem[out_ch[ak]] != 0 && (fl_bseq_q[ak] == adm_bseq_q[out_ch[ak]])) begin
            assert (!out_last[ak]);
          end
        end
        for (aj = 0; aj < MAX_OUT; aj = aj + 1) begin
          if ((2'(ak - out_rd) < 2'(aj - out_rd)) && out_valid[ak] && out_valid[aj] && out_last[ak] &&
              (out_ch[ak] == out_ch[aj])) begin
            assert (fl_bseq_q[ak] != fl_bseq_q[aj]);
          end
        end
      end
    end
  end

  // reachable cases
  always @(posedge clk) begin
    if (!init_q) begin
      cover (publish && out_last[out_rd]);
      cover (b_error && (outstanding > 1));
      cover (u_rec.u_adm.in_fire && u_rec.u_adm.refuse);
      cover (stop_proc && (u_rec.u_adm.rem_q != 0));
      cover (launch && (slot != prod));
      cover (u_rec.u_adm.in_fire && st_abort && u_rec.u_adm.tag_hit && (rem[st_ch] != 0));
      cover (u_rec.u_adm.in_fire && u_rec.u_adm.settle && u_rec.u_adm.tag_hit && (rem[st_ch] != 0));
      cover (u_rec.q_entry_cut != 0);
    end
  end

endmodule
