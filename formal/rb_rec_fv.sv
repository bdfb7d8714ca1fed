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

  integer c;

  // reset in the first clock only
  reg init_q = 1'b1;
  always @(posedge clk) begin
    init_q <= 1'b0;
  end
  always @(*) begin
    assume (rst_n == !init_q);
  end

  // ring registers: size and base fixed, enable set only from idle, consumer owned by software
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
      assume (!reg_start_q || (cons_next == cons_q));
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
        reg_en_q <= 1'b1;
        cons_q   <= {RING_W{1'b0}};
      end else begin
        if (ring_off) begin
          reg_en_q <= 1'b0;
        end
        cons_q <= cons_next;
      end
      cons_seen_q <= cons_q;
    end
  end

  // parity-side source: per channel, a burst of count + 1 records in order, or an abort
  reg               src_open_q                                                       [0:NCH-1];
  reg  [ TAG_W-1:0] src_tag_q                                                        [0:NCH-1];
  reg  [ IDX_W-1:0] src_count_q                                                      [0:NCH-1];
  reg  [ IDX_W-1:0] src_idx_q                                                        [0:NCH-1];
  reg  [BSEQ_W-1:0] src_bseq_q                                                       [0:NCH-1];

  wire              pa_ready;
  wire              pa_fire = pa_valid && pa_ready;
  wire              src_new = !src_open_q[pa_ch];
  wire [ TAG_W-1:0] pa_tag = src_new ? src_tag_q[pa_ch] + 1'b1 : src_tag_q[pa_ch];
  wire [ IDX_W-1:0] pa_idx = src_new ? {IDX_W{1'b0}} : src_idx_q[pa_ch];
  wire [ IDX_W-1:0] pa_cnt = src_new ? pa_count : src_count_q[pa_ch];
  wire [BSEQ_W-1:0] pa_bseq = src_new ? src_bseq_q[pa_ch] + 1'b1 : src_bseq_q[pa_ch];

  always @(*) begin
    if (!init_q && pa_valid) begin
      assume (ch_enable[pa_ch]);
      assume (!pa_abort || !src_new);
    end
  end

  always @(posedge clk) begin
    if (init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        src_open_q[c]  <= 1'b0;
        src_tag_q[c]   <= {TAG_W{1'b0}};
        src_count_q[c] <= {IDX_W{1'b0}};
        src_idx_q[c]   <= {IDX_W{1'b0}};
        src_bseq_q[c]  <= {BSEQ_W{1'b0}};
      end
    end else begin
      if (pa_fire) begin
        src_tag_q[pa_ch]   <= pa_tag;
        src_count_q[pa_ch] <= pa_cnt;
        src_bseq_q[pa_ch]  <= pa_bseq;
        src_idx_q[pa_ch]   <= pa_idx + 1'b1;
        src_open_q[pa_ch]  <= !pa_abort && (pa_idx != pa_cnt);
      end
      for (c = 0; c < NCH; c = c + 1) begin
        if (!ch_enable[c]) begin
          src_open_q[c] <= 1'b0;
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

  // unit glue: a disable or an error response reaches admission and the queue a clock later
  reg              enable_q;
  reg              stop_proc_q;
  wire             stopped;
  wire             b_error;
  wire             publish;
  wire             launch;
  wire [OUT_W-1:0] outstanding;
  wire             running = reg_en_q && !stopped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      stop_proc_q <= 1'b0;
    end else begin
      enable_q    <= reg_en_q;
      stop_proc_q <= (enable_q && !reg_en_q) || b_error;
    end
  end

  wire                        push;
  wire [            CH_W-1:0] push_ch;
  wire                        push_last;
  wire [           REC_W-1:0] push_record;
  wire                        q_full;
  wire                        q_empty;
  wire                        q_valid;
  wire                        q_killed;
  wire                        q_last;
  wire                        q_discard;
  wire [           REC_W-1:0] q_record;
  wire [            CH_W-1:0] q_ch;
  wire [     QUEUE_DEPTH-1:0] q_entry_live;
  wire [QUEUE_DEPTH*CH_W-1:0] q_entry_ch;
  wire [     QUEUE_DEPTH-1:0] q_entry_last;
  wire [      NCH*PEND_W-1:0] adm_drop_add;
  wire [      NCH*PEND_W-1:0] axi_drop_add;
  wire [          RING_W-1:0] reserved;
  wire [             NCH-1:0] adm_busy;
  wire [             NCH-1:0] queue_busy;
  wire [             NCH-1:0] axi_busy;
  wire [          RING_W-1:0] fail_slot;
  wire [          RING_W-1:0] fail_later;
  wire                        published;
  wire                        axi_err;
  wire [                 3:0] awid;
  wire [                 7:0] awlen;
  wire [                 2:0] awsize;
  wire [                 1:0] awburst;
  wire [                 3:0] awcache;
  wire [                 2:0] awprot;
  wire [               127:0] wdata;
  wire [                15:0] wstrb;

  rb_rec_adm #(
      .CHANNELS   (NCH),
      .CH_W       (CH_W),
      .TAG_W      (TAG_W),
      .IDX_W      (IDX_W),
      .RING_W     (RING_W),
      .OUT_W      (OUT_W),
      .PEND_W     (PEND_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .REC_W      (REC_W)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (ch_enable),
      .rg_ring_size_i (size_q),
      .rg_ring_cons_i (cons_q),
      .running_i      (running),
      .stop_proc_i    (stop_proc_q),
      .stopped_i      (stopped),
      .prod_i         (prod),
      .publish_i      (publish),
      .outstanding_i  (outstanding),
      .pa_valid_i     (pa_valid),
      .pa_ready_o     (pa_ready),
      .pa_abort_i     (pa_abort),
      .pa_ch_i        (pa_ch),
      .pa_tag_i       (pa_tag),
      .pa_msg_idx_i   (pa_idx),
      .pa_count_i     (pa_cnt),
      .pa_rate_i      (2'b00),
      .pa_spare_i     (1'b0),
      .pa_bits_i      (pa_bits),
      .pa_crc_ok_i    (1'b1),
      .pa_crc_value_i (32'd0),
      .pa_bit_errors_i(16'd0),
      .pa_lock_i      (1'b1),
      .pa_alarm_i     (1'b0),
      .pa_time_i      (64'd0),
      .pa_freq_i      (16'd0),
      .pa_snr_i       (16'd0),
      .pa_bseq_i      ({{(16 - BSEQ_W) {1'b0}}, pa_bseq}),
      .q_full_i       (q_full),
      .q_discard_i    (q_discard),
      .q_entry_live_i (q_entry_live),
      .q_entry_ch_i   (q_entry_ch),
      .q_entry_last_i (q_entry_last),
      .push_o         (push),
      .push_ch_o      (push_ch),
      .push_last_o    (push_last),
      .push_record_o  (push_record),
      .drop_add_o     (adm_drop_add),
      .reserved_o     (reserved),
      .busy_o         (adm_busy)
  );

  rb_rec_queue #(
      .DEPTH   (QUEUE_DEPTH),
      .WIDTH   (REC_W),
      .CH_W    (CH_W),
      .CHANNELS(NCH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_enable_i  (ch_enable),
      .flush_i      (stop_proc_q),
      .push_i       (push),
      .push_data_i  (push_record),
      .push_ch_i    (push_ch),
      .push_last_i  (push_last),
      .launch_i     (launch),
      .head_valid_o (q_valid),
      .head_killed_o(q_killed),
      .head_data_o  (q_record),
      .head_ch_o    (q_ch),
      .head_last_o  (q_last),
      .discard_o    (q_discard),
      .full_o       (q_full),
      .empty_o      (q_empty),
      .entry_live_o (q_entry_live),
      .entry_ch_o   (q_entry_ch),
      .entry_last_o (q_entry_last),
      .busy_o       (queue_busy)
  );

  rb_rec_axi #(
      .CHANNELS(NCH),
      .CH_W    (CH_W),
      .RING_W  (RING_W),
      .ADDR_W  (40),
      .DATA_W  (128),
      .REC_W   (REC_W),
      .SEQ_LSB (SEQ_LSB),
      .SEQ_W   (SEQ_W),
      .MAX_OUT (MAX_OUT),
      .OUT_W   (OUT_W),
      .PEND_W  (PEND_W)
  ) u_axi (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ring_base_i  (base_q),
      .rg_ring_size_i  (size_q),
      .rg_ring_enable_i(reg_en_q),
      .rg_ring_start_i (reg_start_q),
      .stop_proc_i     (stop_proc_q),
      .q_valid_i       (q_valid),
      .q_killed_i      (q_killed),
      .q_ch_i          (q_ch),
      .q_last_i        (q_last),
      .q_record_i      (q_record),
      .launch_o        (launch),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .prod_o          (prod),
      .fail_slot_o     (fail_slot),
      .fail_later_o    (fail_later),
      .stopped_o       (stopped),
      .publish_o       (publish),
      .b_error_o       (b_error),
      .outstanding_o   (outstanding),
      .published_o     (published),
      .axi_err_o       (axi_err),
      .drop_add_o      (axi_drop_add),
      .busy_o          (axi_busy)
  );

  assign ring_idle = (outstanding == {OUT_W{1'b0}}) && q_empty && !stop_proc_q;

  // fields of the record at launch
  wire q_rec_ch = q_record[CH_LSB];
  wire [IDX_W-1:0] q_rec_idx = q_record[IDX_LSB+:IDX_W];
  wire [IDX_W-1:0] q_rec_count = q_record[COUNT_LSB+:IDX_W];
  wire [BSEQ_W-1:0] q_rec_bseq = q_record[BSEQ_LSB+:BSEQ_W];
  wire [RING_W-1:0] slot = u_axi.slot_q;
  wire [RING_W-1:0] free = (cons_q == prod) ? (size_q - 1'b1) : (ring_distance(
      prod, cons_q
  ) - 1'b1);

  // launched records per channel
  reg seen_q[0:NCH-1];
  reg [IDX_W-1:0] last_idx_q[0:NCH-1];
  reg [IDX_W-1:0] last_cnt_q[0:NCH-1];
  reg [BSEQ_W-1:0] last_bseq_q[0:NCH-1];
  reg [BURSTS-1:0] cut_q[0:NCH-1];
  reg [BURSTS-1:0] first_q[0:NCH-1];
  reg [BURSTS-1:0] dropped_q[0:NCH-1];
  reg [BURSTS-1:0] done_q[0:NCH-1];
  reg [BSEQ_W-1:0] adm_bseq_q[0:NCH-1];

  // writes in flight, in issue order
  reg [BSEQ_W-1:0] fl_bseq_q[0:MAX_OUT-1];
  reg fl_ch_q[0:MAX_OUT-1];
  reg fl_final_q[0:MAX_OUT-1];
  reg [1:0] fl_wr_q;
  reg [1:0] fl_rd_q;

  // The unit's burst numbers are 16 bits and cannot wrap while a record waits, so the three-bit
  // numbers of the harness are never reused while a record of that number is in the unit.
  reg in_use;
  integer u;
  always @(*) begin
    in_use = u_adm.in_valid_q && (u_adm.in_ch_q == pa_ch) &&
             (u_adm.in_bseq_q[BSEQ_W-1:0] == pa_bseq);
    for (u = 0; u < QUEUE_DEPTH; u = u + 1) begin
      if (u_queue.valid_q[u] && (q_entry_ch[u] == pa_ch) &&
          (u_queue.data_q[u][BSEQ_LSB+:BSEQ_W] == pa_bseq)) begin
        in_use = 1'b1;
      end
    end
    for (u = 0; u < MAX_OUT; u = u + 1) begin
      if (u_axi.out_valid_q[u] && (fl_ch_q[u] == pa_ch) && (fl_bseq_q[u] == pa_bseq)) begin
        in_use = 1'b1;
      end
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

      // reservations never exceed the free slots
      assert ({1'b0, reserved} + {1'b0, ring_distance(cons_seen_q, prod)} <= {1'b0, size_q} - 1'b1);
      assert (stopped || (reserved >= {{(RING_W - OUT_W) {1'b0}}, outstanding}));

      // The ring task leaves out the order and drop-count properties, which only the bounded
      // check covers.
`ifndef RING_ONLY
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
        assert (q_rec_idx <= q_rec_count);
        assert (q_last == (q_rec_idx == q_rec_count));
      end
`endif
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
    if (u_adm.in_fire && u_adm.refuse) begin
      dc = u_adm.in_ch_q;
      db = u_adm.in_bseq_q[BSEQ_W-1:0];
      drop_expect[dc] = drop_expect[dc] + 1'b1;
      drop_hit[dc][db] = 1'b1;
    end

    // cut by a stop: the burst still arriving and bursts whose last record waits in the queue
    if (stop_proc_q) begin
      for (dc = 0; dc < NCH; dc = dc + 1) begin
        if (u_adm.rem_q[dc*(IDX_W+1)+:IDX_W+1] != 0) begin
          db = adm_bseq_q[dc];
          drop_expect[dc] = drop_expect[dc] + 1'b1;
          drop_twice[dc] = drop_twice[dc] || drop_hit[dc][db];
          drop_hit[dc][db] = 1'b1;
        end
      end
      for (de = 0; de < QUEUE_DEPTH; de = de + 1) begin
        if (q_entry_live[de] && q_entry_last[de]) begin
          dc = q_entry_ch[de];
          db = u_queue.data_q[de][BSEQ_LSB+:BSEQ_W];
          drop_expect[dc] = drop_expect[dc] + 1'b1;
          drop_twice[dc] = drop_twice[dc] || drop_hit[dc][db];
          drop_hit[dc][db] = 1'b1;
        end
      end
    end

    // cut by the first error response: bursts whose last record is in flight
    if (b_error && !stopped) begin
      for (de = 0; de < MAX_OUT; de = de + 1) begin
        if (u_axi.out_valid_q[de] && u_axi.out_last_q[de]) begin
          dc = u_axi.out_ch_q[de];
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
`ifndef RING_ONLY
    if (!init_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        assert ((adm_drop_add[c*PEND_W+:PEND_W] + axi_drop_add[c*PEND_W+:PEND_W]) == drop_expect[c]);
        assert (!drop_twice[c]);
        assert ((drop_hit[c] & (dropped_q[c] | done_q[c])) == {BURSTS{1'b0}});
      end
      if (publish && fl_final_q[fl_rd_q]) begin
        assert (!dropped_q[fl_ch_q[fl_rd_q]][fl_bseq_q[fl_rd_q]]);
      end
    end
`endif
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
        first_q[c]     <= {BURSTS{1'b0}};
        dropped_q[c]   <= {BURSTS{1'b0}};
        done_q[c]      <= {BURSTS{1'b0}};
        adm_bseq_q[c]  <= {BSEQ_W{1'b0}};
      end
      fl_wr_q <= 2'd0;
      fl_rd_q <= 2'd0;
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        dropped_q[c] <= dropped_q[c] | drop_hit[c];

        // a burst number is reused only after the source has moved past it
        if (pa_fire && src_new && (pa_ch == c)) begin
          first_q[c][pa_bseq]   <= 1'b0;
          cut_q[c][pa_bseq]     <= 1'b0;
          dropped_q[c][pa_bseq] <= 1'b0;
          done_q[c][pa_bseq]    <= 1'b0;
        end

        if (launch && (q_ch == c)) begin
          seen_q[c]      <= 1'b1;
          last_idx_q[c]  <= q_rec_idx;
          last_cnt_q[c]  <= q_rec_count;
          last_bseq_q[c] <= q_rec_bseq;
          if (q_rec_idx == {IDX_W{1'b0}}) begin
            first_q[c][q_rec_bseq] <= 1'b1;
          end
        end
        if (!ch_enable[c] || stop_proc_q) begin
          cut_q[c] <= {BURSTS{1'b1}};
        end else if (pa_fire && pa_abort && (pa_ch == c)) begin
          cut_q[c][pa_bseq] <= 1'b1;
        end
        if (u_adm.in_fire && u_adm.admit && (u_adm.in_ch_q == c)) begin
          adm_bseq_q[c] <= u_adm.in_bseq_q[BSEQ_W-1:0];
        end
      end

      if (launch) begin
        fl_bseq_q[fl_wr_q]  <= q_rec_bseq;
        fl_ch_q[fl_wr_q]    <= q_ch;
        fl_final_q[fl_wr_q] <= q_last;
        fl_wr_q             <= fl_wr_q + 1'b1;
      end
      if (b_fire) begin
        fl_rd_q <= fl_rd_q + 1'b1;
        if (publish && fl_final_q[fl_rd_q]) begin
          done_q[fl_ch_q[fl_rd_q]][fl_bseq_q[fl_rd_q]] <= 1'b1;
        end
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
      rem_sum = rem_sum + u_adm.rem_q[ic*(IDX_W+1)+:IDX_W+1];
    end
    queue_count = {2'b00, u_queue.valid_q[0]} + {2'b00, u_queue.valid_q[1]};
    out_count   = 3'd0;
    for (ic = 0; ic < MAX_OUT; ic = ic + 1) begin
      out_count = out_count + u_axi.out_valid_q[ic];
    end
  end

  always @(posedge clk) begin
    if (!init_q) begin
      // ring indices and software's view
      assert (u_axi.prod_q < size_q && u_axi.slot_q < size_q);
      assert (cons_q < size_q && cons_seen_q < size_q);
      assert (cons_seen_q == u_adm.cons_q);
      assert (reg_start_q || (ring_distance(
          cons_seen_q, cons_q
      ) <= ring_distance(
          cons_seen_q, prod
      )));
      assert (enable_q == ring_enable_prev_q);

      // outstanding writes, in order
      assert (u_axi.out_q == out_count && u_axi.out_q <= MAX_OUT);
      assert (u_axi.out_wr_q == u_axi.out_rd_q + u_axi.out_q[1:0]);
      for (ic = 0; ic < MAX_OUT; ic = ic + 1) begin
        assert (u_axi.out_valid_q[ic] ==
                (((2'(ic) - u_axi.out_rd_q) < u_axi.out_q[1:0]) || (u_axi.out_q == 3'd4)));
      end
      assert (aw_pend_q == u_axi.out_q - u_axi.awvalid_q);
      assert (w_pend_q == u_axi.out_q - u_axi.w_busy_q);
      assert (!u_axi.awvalid_q || (u_axi.out_q != 0));
      assert (!u_axi.w_busy_q || (u_axi.out_q != 0));

      // record queue
      assert (u_queue.wr_ptr_q == u_queue.rd_ptr_q + queue_count[0]);
      assert ((queue_count == 0) || u_queue.valid_q[u_queue.rd_ptr_q]);
      for (ic = 0; ic < QUEUE_DEPTH; ic = ic + 1) begin
        if (u_queue.valid_q[ic]) begin
          assert (u_queue.data_q[ic][CH_LSB] == q_entry_ch[ic]);
        end
      end

      // reservations: records still to come, waiting and in flight
      if (!reg_en_q && !enable_q && !stop_proc_q) begin
        assert (rem_sum == 0 && queue_count == 0);
      end
      if (!u_axi.stopped_q) begin
        assert (u_axi.slot_q == ((u_axi.prod_q + u_axi.out_q >= size_q) ?
            (u_axi.prod_q + u_axi.out_q - size_q) : (u_axi.prod_q + u_axi.out_q)));
      end
      if (!stop_proc_q && !u_axi.stopped_q) begin
        assert ({1'b0, reserved} == {1'b0, rem_sum} + queue_count + u_axi.out_q);
      end
      if (!stop_proc_q && u_axi.stopped_q) begin
        assert (reserved == 0 && rem_sum == 0 && queue_count == 0);
      end
    end
  end

  // reachable cases
  always @(posedge clk) begin
    if (!init_q) begin
      cover (publish && fl_final_q[fl_rd_q]);
      cover (b_error && (outstanding > 1));
      cover (u_adm.in_fire && u_adm.refuse);
      cover (stop_proc_q && (u_adm.rem_q != 0));
      cover (launch && (slot != prod));
    end
  end

endmodule
