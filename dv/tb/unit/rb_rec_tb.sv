// Records unit testbench
module rb_rec_tb;

  localparam int Channels = 64;
  localparam int MaxOutstanding = 4;
  localparam int WatchdogClocks = 3_000_000;
  localparam logic [3:0] StDropped = 4'd6;
  localparam logic [3:0] StAborted = 4'd7;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef struct {
    bit         abort;
    bit         killed;
    int         ch;
    int         tag;
    int         idx;
    int         last_idx;
    bit         count_lost;
    bit [1:0]   rate;
    bit         spare;
    bit [255:0] bits;
    bit         crc_ok;
    bit [31:0]  crc_value;
    bit [15:0]  bit_errors;
    bit         lock;
    bit         alarm;
    bit [63:0]  stamp;
    bit [15:0]  freq;
    bit [15:0]  snr;
    bit [15:0]  bseq;
    int         burst;
  } item_t;

  typedef struct {
    item_t it;
    int    burst;
    bit    may_skip;
  } expect_t;

  typedef struct {
    int ch;
    int tag;
    int n;
    bit admitted;
    bit dead;
    bit aborted;
    int got;
    int launched;
    int published;
  } burst_t;

  typedef struct {
    bit [1:0] resp;
    longint   due;
    int       slot;
    int       ch;
    int       burst;
  } resp_t;

  // clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks)
      $fatal(1, "watchdog: run did not finish in %0d clocks", WatchdogClocks);
  end

  // configuration
  logic [ 63:0] ch_enable;
  logic [ 39:6] ring_base;
  logic [ 15:0] ring_size;
  logic         ring_enable;
  logic         ring_start;
  logic [ 15:0] ring_cons;

  // parity unit side
  wire          pa_valid;
  logic         pa_ready;
  logic         pa_abort;
  wire          pa_killed;
  logic         pa_final;
  logic [  5:0] pa_ch;
  logic [  3:0] pa_tag;
  logic [  2:0] pa_msg_idx;
  logic [  2:0] pa_count;
  logic [  1:0] pa_rate;
  logic         pa_spare;
  logic [255:0] pa_bits;
  logic         pa_crc_ok;
  logic [ 31:0] pa_crc_value;
  logic [ 15:0] pa_bit_errors;
  logic         pa_lock;
  logic         pa_alarm;
  logic [ 63:0] pa_time;
  logic [ 15:0] pa_freq;
  logic [ 15:0] pa_snr;
  logic [ 15:0] pa_bseq;

  // AXI4 manager
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  // status
  logic [ 15:0] ring_prod;
  logic [ 15:0] fail_slot;
  logic [ 15:0] fail_later;
  logic [ 15:0] ring_rsvd;
  logic         ring_idle;
  logic         ring_stopped;
  logic         published;
  logic         axi_err;
  logic         drop;
  logic         st_valid;
  logic [  5:0] st_ch;
  logic [  3:0] st_id;
  logic [ 15:0] st_inc;
  logic [ 63:0] busy;

  rb_rec dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rg_ch_enable_i      (ch_enable),
      .rg_ring_base_i      (ring_base),
      .rg_ring_size_i      (ring_size),
      .rg_ring_enable_i    (ring_enable),
      .rg_ring_start_i     (ring_start),
      .rg_ring_cons_i      (ring_cons),
      .pa_valid_i          (pa_valid),
      .pa_ready_o          (pa_ready),
      .pa_abort_i          (pa_abort),
      .pa_killed_i         (pa_killed),
      .pa_final_i          (pa_final),
      .pa_ch_i             (pa_ch),
      .pa_tag_i            (pa_tag),
      .pa_msg_idx_i        (pa_msg_idx),
      .pa_count_i          (pa_count),
      .pa_rate_i           (pa_rate),
      .pa_spare_i          (pa_spare),
      .pa_bits_i           (pa_bits),
      .pa_crc_ok_i         (pa_crc_ok),
      .pa_crc_value_i      (pa_crc_value),
      .pa_bit_errors_i     (pa_bit_errors),
      .pa_lock_i           (pa_lock),
      .pa_alarm_i          (pa_alarm),
      .pa_time_i           (pa_time),
      .pa_freq_i           (pa_freq),
      .pa_snr_i            (pa_snr),
      .pa_bseq_i           (pa_bseq),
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
      .m_axi_bid           (bid),
      .m_axi_bresp         (bresp),
      .m_axi_bvalid        (bvalid),
      .m_axi_bready        (bready),
      .rc_ring_prod_o      (ring_prod),
      .rc_ring_fail_slot_o (fail_slot),
      .rc_ring_fail_later_o(fail_later),
      .rc_ring_rsvd_o      (ring_rsvd),
      .rc_ring_idle_o      (ring_idle),
      .rc_ring_stopped_o   (ring_stopped),
      .rc_published_o      (published),
      .rc_axi_err_o        (axi_err),
      .rc_drop_o           (drop),
      .rc_st_valid_o       (st_valid),
      .rc_st_ch_o          (st_ch),
      .rc_st_id_o          (st_id),
      .rc_st_inc_o         (st_inc),
      .rc_busy_o           (busy)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the ring, from the specification
  // ---------------------------------------------------------------------------

  burst_t bursts[$];
  expect_t exp_q[$];
  int cur_burst[Channels];
  int tag_next[Channels];
  int drop_min[Channels];
  int drop_max[Channels];
  int abort_min[Channels];
  int abort_max[Channels];
  bit m_running;
  longint m_admitted_slots;  // published plus reserved since the last restart
  longint m_cons_abs;  // records consumed since the last restart
  int m_prod;
  longint m_published_epoch;
  longint m_published_total;
  longint m_epoch_writes;
  longint m_issued_total;
  bit m_error;
  int m_fail_slot;
  int m_later;
  int m_axi_errors;
  bit [7:0] slot_bytes[int][64];
  int errors = 0;

  function automatic int model_reserved();
    int r = 0;
    foreach (bursts[b]) begin
      if (bursts[b].admitted && !bursts[b].dead && !bursts[b].aborted)
        r += bursts[b].n - bursts[b].got;
    end
    return r;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // expected 64 bytes of a record, field by field from the record layout table
  function automatic void record_bytes(input item_t it, input longint seq,
                                       output bit [7:0] rec[64]);
    bit [31:0] info;
    for (int k = 0; k < 64; k++) rec[k] = 8'h00;
    for (int k = 0; k < 32; k++) begin
      for (int j = 0; j < 8; j++) begin
        // message bit 8k+j sits at bits[255-(8k+j)] and goes to bit 7-j of byte k
        rec[k][7-j] = it.bits[255-(8*k+j)];
      end
    end
    for (int k = 0; k < 8; k++) rec[32+k] = it.stamp[8*k+:8];
    for (int k = 0; k < 4; k++) rec[40+k] = 8'(seq >> (8 * k));
    info = it.ch | (32'(it.rate) << 6) | (it.idx << 8) | (it.last_idx << 11)
        | (32'(it.spare) << 14) | (32'(it.crc_ok) << 15) | (32'(it.lock) << 16) | (32'(it.alarm) << 17);
    for (int k = 0; k < 4; k++) rec[44+k] = info[8*k+:8];
    for (int k = 0; k < 2; k++) rec[48+k] = it.bseq[8*k+:8];
    for (int k = 0; k < 2; k++) rec[50+k] = it.bit_errors[8*k+:8];
    for (int k = 0; k < 2; k++) rec[52+k] = it.snr[8*k+:8];
    for (int k = 0; k < 2; k++) rec[54+k] = it.freq[8*k+:8];
    for (int k = 0; k < 4; k++) rec[56+k] = it.crc_value[8*k+:8];
  endfunction

  // one item crosses the parity interface
  function automatic void model_item(input item_t it);
    int b = cur_burst[it.ch];
    bit live = ch_enable[it.ch] && !it.killed;
    // A record cut by a disable settles its burst, and the last one counts ABORTED.
    if (!it.abort && !live && it.idx == it.last_idx) begin
      abort_min[it.ch]++;
      abort_max[it.ch]++;
    end
    if (!it.abort && !live && it.idx != 0 && b >= 0 && bursts[b].tag == it.tag
        && bursts[b].admitted && !bursts[b].dead && !bursts[b].aborted) begin
      m_admitted_slots -= bursts[b].n - bursts[b].got;
      bursts[b].aborted = 1;
    end
    if (it.abort) begin
      if (b >= 0 && bursts[b].tag == it.tag && bursts[b].admitted && !bursts[b].dead
          && !bursts[b].aborted && bursts[b].got < bursts[b].n) begin
        m_admitted_slots -= bursts[b].n - bursts[b].got;
        bursts[b].aborted = 1;
      end
    end else if (it.idx == 0) begin
      burst_t nb;
      longint free_slots;
      nb.ch = it.ch;
      nb.tag = it.tag;
      nb.n = it.last_idx + 1;
      nb.admitted = 0;
      nb.dead = 0;
      nb.aborted = 0;
      nb.got = 0;
      nb.launched = 0;
      nb.published = 0;
      free_slots = longint'(ring_size) - 1 - (m_admitted_slots - m_cons_abs);
      if (!live) begin
        nb.dead = 1;
      end else if (m_running && ring_size >= 2 && free_slots >= nb.n) begin
        nb.admitted = 1;
        m_admitted_slots += nb.n;
      end else begin
        nb.dead = 1;
        drop_min[it.ch]++;
        drop_max[it.ch]++;
      end
      bursts.push_back(nb);
      b = bursts.size() - 1;
      cur_burst[it.ch] = b;
      if (nb.admitted) begin
        expect_t e;
        e.it = it;
        e.burst = b;
        e.may_skip = 0;
        bursts[b].got = 1;
        exp_q.push_back(e);
      end
    end else if (b >= 0 && bursts[b].tag == it.tag && bursts[b].admitted && !bursts[b].dead
                 && !bursts[b].aborted && bursts[b].got < bursts[b].n && live) begin
      expect_t e;
      e.it = it;
      e.burst = b;
      e.may_skip = 0;
      bursts[b].got++;
      exp_q.push_back(e);
    end
  endfunction

  // records of a channel being disabled may be discarded before launch
  function automatic void model_mark_skippable(int ch);
    foreach (exp_q[i]) if (exp_q[i].it.ch == ch) exp_q[i].may_skip = 1;
  endfunction

  function automatic void model_drop_skipped_tail();
    while (exp_q.size() > 0 && exp_q[$].may_skip) begin
      void'(exp_q.pop_back());
      m_admitted_slots--;
    end
  endfunction

  // A stop or an error response has settled. Without an abort, an admitted burst counts once
  // when any of its records is not published.
  function automatic void model_settle_stop();
    foreach (bursts[b]) begin
      if (bursts[b].admitted && !bursts[b].dead) begin
        if (bursts[b].aborted) begin
          // the specification leaves an aborted burst that lost a record open
          if (bursts[b].published < bursts[b].got) drop_max[bursts[b].ch]++;
        end else if (bursts[b].published < bursts[b].n) begin
          drop_min[bursts[b].ch]++;
          drop_max[bursts[b].ch]++;
        end
        bursts[b].dead = 1;
      end
    end
    exp_q.delete();
    m_admitted_slots = m_published_epoch;
  endfunction

  // restart clears the producer and consumer indices
  function automatic void model_restart();
    m_prod = 0;
    m_cons_abs = 0;
    m_admitted_slots = 0;
    m_published_epoch = 0;
    m_epoch_writes = 0;
    m_error = 0;
    m_fail_slot = 0;
    m_later = 0;
    slot_bytes.delete();
  endfunction

  function automatic void model_reset();
    bursts.delete();
    exp_q.delete();
    for (int c = 0; c < Channels; c++) begin
      cur_burst[c] = -1;
      drop_min[c]  = 0;
      drop_max[c]  = 0;
      abort_min[c] = 0;
      abort_max[c] = 0;
    end
    m_running = 0;
    m_published_total = 0;
    m_issued_total = 0;
    m_axi_errors = 0;
    model_restart();
  endfunction

  // ---------------------------------------------------------------------------
  // Parity-side driver
  // ---------------------------------------------------------------------------

  item_t drv_q[$];
  item_t drv_cur;
  int    valid_pct = 70;
  bit    drv_flush = 1;
  bit    drv_pause = 0;
  longint items_sent = 0;

  logic pa_valid_q = 1'b0;
  logic pa_killed_q = 1'b0;
  assign pa_valid  = pa_valid_q;

  // The parity unit's mark covers the present clock, and it holds once a disable has set it.
  assign pa_killed = pa_valid_q && !pa_abort && (pa_killed_q || !ch_enable[pa_ch]);

  // the driver runs through resets, so it can offer an item in the first clock after one
  always @(posedge clk) begin
    if (drv_flush) begin
      pa_valid_q <= 1'b0;
      drv_q.delete();
    end else begin
      if (pa_valid && pa_ready) begin
        drv_cur.killed = pa_killed;
        model_item(drv_cur);
        items_sent++;
      end
      if (!pa_valid || pa_ready) begin
        if (drv_q.size() > 0 && !drv_pause && $urandom_range(99) < valid_pct) begin
          drv_cur = drv_q.pop_front();
          pa_valid_q    <= 1'b1;
          pa_abort      <= drv_cur.abort;
          pa_killed_q   <= drv_cur.killed;
          pa_ch         <= 6'(drv_cur.ch);
          pa_tag        <= 4'(drv_cur.tag);
          pa_final      <= !drv_cur.abort && drv_cur.idx == drv_cur.last_idx;
          pa_msg_idx    <= 3'(drv_cur.idx);
          pa_count      <= drv_cur.count_lost ? 3'd0 : 3'(drv_cur.last_idx);
          pa_rate       <= drv_cur.rate;
          pa_spare      <= drv_cur.spare;
          pa_bits       <= drv_cur.bits;
          pa_crc_ok     <= drv_cur.crc_ok;
          pa_crc_value  <= drv_cur.crc_value;
          pa_bit_errors <= drv_cur.bit_errors;
          pa_lock       <= drv_cur.lock;
          pa_alarm      <= drv_cur.alarm;
          pa_time       <= drv_cur.stamp;
          pa_freq       <= drv_cur.freq;
          pa_snr        <= drv_cur.snr;
          pa_bseq       <= drv_cur.bseq;
        end else begin
          pa_valid_q <= 1'b0;
        end
      end else if (pa_killed) begin
        pa_killed_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 memory with random backpressure and injected error responses
  // ---------------------------------------------------------------------------

  bit     [  7:0] mem                   [longint];
  longint         aw_q                  [       $];
  longint         aw_start_q            [       $];
  bit             aw_waiting;
  longint         skip_deadline = -1;
  bit     [511:0] w_q                   [       $];
  resp_t          b_q                   [       $];
  bit     [511:0] w_acc;
  int             w_beat;
  int             aw_pct = 70;
  int             w_pct = 70;
  int             b_pct = 70;
  int             b_delay_max = 6;
  longint         writes_seen = 0;
  longint         aw_count = 0;
  longint         b_count = 0;
  longint         err_write = -1;
  bit     [  1:0] err_resp = RespSlvErr;
  longint         aw_limit = -1;
  int             outstanding_peak = 0;
  longint         published_pulses = 0;
  longint         axi_err_pulses = 0;
  longint         drop_pulses = 0;
  int             st_drops              [Channels];
  int             st_aborts             [Channels];

  function automatic bit message_matches(input bit [511:0] data, input bit [7:0] rec[64]);
    for (int k = 0; k < 32; k++) if (data[8*k+:8] != rec[k]) return 0;
    return 1;
  endfunction

  // check one paired write against the next expected record
  function automatic void mem_write(input longint addr, input bit [511:0] data);
    bit      [7:0] rec                              [64];
    expect_t       e;
    int            slot;
    longint        seq;
    longint        expected_addr;
    resp_t         r;
    longint        started = aw_start_q.pop_front();
    if (exp_q.size() == 0) begin
      fail($sformatf("write to 0x%010h with no admitted record left to write", addr));
      return;
    end
    slot = int'(m_epoch_writes % longint'(ring_size));
    seq = m_issued_total;
    expected_addr = longint'({ring_base, 6'b0}) + 64 * longint'(slot);
    // a record whose channel was disabled while it waited may have been discarded
    forever begin
      e = exp_q.pop_front();
      record_bytes(e.it, seq, rec);
      if (!e.may_skip || exp_q.size() == 0) break;
      if (message_matches(data, rec)) break;
      m_admitted_slots--;
    end
    if (e.may_skip && started > skip_deadline)
      fail($sformatf(
           "record of channel %0d launched at clock %0d, after its channel was disabled at %0d",
           e.it.ch,
           started,
           skip_deadline - 2
           ));
    if (addr != expected_addr) begin
      fail($sformatf(
           "record %0d written to 0x%010h, expected slot %0d at 0x%010h",
           seq,
           addr,
           slot,
           expected_addr
           ));
    end
    for (int k = 0; k < 64; k++) begin
      if (data[8*k+:8] !== rec[k]) begin
        fail($sformatf(
             "record %0d (ch %0d msg %0d) byte %0d is %02h, expected %02h",
             seq,
             e.it.ch,
             e.it.idx,
             k,
             data[8*k+:8],
             rec[k]
             ));
        break;
      end
    end
    bursts[e.burst].launched++;
    m_epoch_writes++;
    m_issued_total++;
    writes_seen++;
    r.resp = (writes_seen - 1 == err_write) ?
        err_resp : (($urandom_range(3) == 0) ? RespExOkay : RespOkay);
    r.due = cycle + $urandom_range(b_delay_max);
    r.slot = slot;
    r.ch = e.it.ch;
    r.burst = e.burst;
    b_q.push_back(r);
    if (!r.resp[1]) begin
      for (int k = 0; k < 64; k++) begin
        mem[addr+k] = data[8*k+:8];
        slot_bytes[slot][k] = rec[k];
      end
    end
  endfunction

  // a write response is taken
  function automatic void mem_response(input resp_t r);
    b_count++;
    if (r.resp[1]) begin
      m_axi_errors++;
      if (!m_error) begin
        m_error = 1;
        m_running = 0;
        m_fail_slot = r.slot;
        m_later = 0;
        aw_limit = aw_count + ((awvalid && !awready) ? 1 : 0);
      end
    end else if (m_error) begin
      m_later++;
    end else begin
      m_prod = (m_prod + 1) % int'(ring_size);
      m_published_epoch++;
      m_published_total++;
      bursts[r.burst].published++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= RespOkay;
      bid     <= 4'h0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      aw_start_q.delete();
      aw_waiting = 0;
      w_beat = 0;
      aw_count = 0;
      b_count = 0;
      aw_limit = -1;
    end else begin
      // address channel, noting the clock each address first appears
      if (awvalid && !aw_waiting) aw_start_q.push_back(cycle);
      aw_waiting = awvalid && !awready;
      if (awvalid && awready) begin
        if (awlen != 8'd3 || awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000
            || awid != 4'h0 || awaddr[5:0] != 6'h0)
          fail($sformatf("bad write address fields addr %h len %0d size %0d", awaddr, awlen, awsize
               ));
        aw_q.push_back(longint'(awaddr));
        aw_count++;
        if (aw_limit >= 0 && aw_count > aw_limit) fail("new write issued after an error response");
      end
      awready <= ($urandom_range(99) < aw_pct);

      // data channel
      if (wvalid && wready) begin
        if (wstrb != 16'hFFFF) fail("write strobes not all set");
        if (wlast != (w_beat == 3)) fail($sformatf("wlast %0b on beat %0d", wlast, w_beat));
        w_acc[128*w_beat+:128] = wdata;
        w_beat++;
        if (w_beat == 4) begin
          w_q.push_back(w_acc);
          w_beat = 0;
        end
      end
      wready <= ($urandom_range(99) < w_pct);

      // pair addresses with data in order
      while (aw_q.size() > 0 && w_q.size() > 0) mem_write(aw_q.pop_front(), w_q.pop_front());
      if (aw_count - b_count > outstanding_peak) outstanding_peak = int'(aw_count - b_count);
      if (aw_count - b_count > MaxOutstanding) fail("more than four writes outstanding");

      // response channel
      if (bvalid && bready) begin
        mem_response(b_q.pop_front());
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && b_q.size() > 0 && b_q[0].due <= cycle && $urandom_range(
              99
          ) < b_pct) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].resp;
        bid    <= 4'(b_q.size());
      end
    end
  end

  // protocol rules seen from the memory side
  logic awvalid_d, wvalid_d;
  logic [ 39:0] awaddr_d;
  logic [127:0] wdata_d;
  always @(posedge clk) begin
    if (cycle < 3) begin
      // flops take the reset at the first edge
    end else if (!rst_n) begin
      if (awvalid || wvalid) fail("valid high in reset");
      if (bready) fail("bready high in reset");
      if (pa_ready) fail("pa_ready high in reset");
    end else begin
      if (awvalid_d && !awvalid) fail("awvalid dropped before awready");
      if (awvalid_d && awvalid && awaddr != awaddr_d) fail("awaddr changed before awready");
      if (wvalid_d && !wvalid) fail("wvalid dropped before wready");
      if (wvalid_d && wvalid && wdata != wdata_d) fail("wdata changed before wready");
    end
    awvalid_d <= awvalid && !awready && rst_n;
    wvalid_d  <= wvalid && !wready && rst_n;
    awaddr_d  <= awaddr;
    wdata_d   <= wdata;
  end

  // status pulses and statistics events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        st_drops[c]  = 0;
        st_aborts[c] = 0;
      end
      published_pulses = 0;
      axi_err_pulses = 0;
      drop_pulses = 0;
    end else begin
      if (published) published_pulses++;
      if (axi_err) axi_err_pulses++;
      if (drop) drop_pulses++;
      if (st_valid) begin
        if (st_id != StDropped && st_id != StAborted)
          fail($sformatf("statistics event id %0d, expected DROPPED or ABORTED", st_id));
        if (st_inc == 0) fail("statistics event with increment 0");
        if (st_id == StDropped) st_drops[st_ch] += int'(st_inc);
        else st_aborts[st_ch] += int'(st_inc);
        if (drop != (st_id == StDropped)) fail("DROP pulse does not match a DROPPED event");
      end else if (drop) begin
        fail("DROP pulse without a DROPPED event");
      end
    end
  end

  // a channel with a record inside the unit or outstanding shows busy, checked between edges
  bit busy_check = 1;
  always @(negedge clk) begin
    if (rst_n && busy_check && cycle > 3) begin
      automatic bit [63:0] want = '0;
      foreach (exp_q[i]) if (!exp_q[i].may_skip) want[exp_q[i].it.ch] = 1'b1;
      foreach (b_q[i]) want[b_q[i].ch] = 1'b1;
      if ((want & ~busy) != 64'h0)
        fail($sformatf("rc_busy_o %016h misses channels %016h", busy, want & ~busy));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic item_t make_item(int ch, int tag, int idx, int last_idx, bit [15:0] bseq,
                                      int burst_tb);
    item_t it;
    it.abort = 0;
    it.killed = 0;
    it.ch = ch;
    it.tag = tag;
    it.idx = idx;
    it.last_idx = last_idx;
    it.count_lost = 0;
    it.rate = 2'($urandom_range(2));
    it.spare = 1'($urandom_range(1));
    for (int k = 0; k < 8; k++) it.bits[32*k+:32] = $urandom;
    it.crc_ok = 1'($urandom_range(1));
    it.crc_value = $urandom;
    it.bit_errors = 16'($urandom);
    it.lock = 1'($urandom_range(1));
    it.alarm = 1'($urandom_range(1));
    it.stamp = {$urandom, $urandom};
    it.freq = 16'($urandom);
    it.snr = 16'($urandom);
    it.bseq = bseq;
    it.burst = burst_tb;
    return it;
  endfunction

  function automatic item_t make_abort(int ch, int tag);
    item_t it = make_item(ch, tag, 0, 0, 16'h0, -1);
    it.abort = 1;
    return it;
  endfunction

  int bseq_next[Channels];
  int tb_bursts = 0;

  // a burst of n messages on channel ch; kind 0 whole, 1 aborted after sent messages, 2 first message
  // lost, 3 whole with a stale abort marker inside
  task automatic add_burst(inout item_t lane[$], input int ch, input int n, input int kind,
                           input int sent);
    int tag = tag_next[ch];
    bit [15:0] bseq = 16'(bseq_next[ch]);
    tag_next[ch] = (tag_next[ch] + 1) % 16;
    bseq_next[ch]++;
    tb_bursts++;
    if (kind == 0) begin
      for (int i = 0; i < n; i++) lane.push_back(make_item(ch, tag, i, n - 1, bseq, tb_bursts));
    end else if (kind == 1) begin
      for (int i = 0; i < sent; i++) lane.push_back(make_item(ch, tag, i, n - 1, bseq, tb_bursts));
      lane.push_back(make_abort(ch, tag));
    end else if (kind == 2) begin
      for (int i = 1; i < sent; i++) lane.push_back(make_item(ch, tag, i, n - 1, bseq, tb_bursts));
      lane.push_back(make_abort(ch, tag));
    end else begin
      // a late abort marker of the previous burst must not touch this one
      for (int i = 0; i < n; i++) begin
        lane.push_back(make_item(ch, tag, i, n - 1, bseq, tb_bursts));
        if (i == sent) lane.push_back(make_abort(ch, (tag + 15) % 16));
      end
    end
  endtask

  // merge per-channel item lists in random order, keeping each channel's order
  task automatic merge_lanes(inout item_t per_ch[Channels][$]);
    int live[$];
    forever begin
      live.delete();
      for (int c = 0; c < Channels; c++) if (per_ch[c].size() > 0) live.push_back(c);
      if (live.size() == 0) break;
      begin
        int c = live[$urandom_range(live.size()-1)];
        drv_q.push_back(per_ch[c].pop_front());
      end
    end
  endtask

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  // wait until every item is taken and the unit is empty
  task automatic quiesce();
    int stable = 0;
    while (drv_q.size() > 0 || pa_valid) @(posedge clk);
    clocks(4);
    while (stable < 8) begin
      @(posedge clk);
      if (ring_idle && busy == 64'h0 && !bvalid && b_q.size() == 0) stable++;
      else stable = 0;
    end
    model_drop_skipped_tail();
  endtask

  // compare status and counters with the model at a quiet point
  task automatic check_quiet(string where);
    if (ring_rsvd != 16'(model_reserved()))
      fail($sformatf("%s: RING_RSVD %0d, model %0d", where, ring_rsvd, model_reserved()));
    if (ring_prod != 16'(m_prod))
      fail($sformatf("%s: RING_PROD %0d, model %0d", where, ring_prod, m_prod));
    if (exp_q.size() != 0 && !m_error)
      fail($sformatf("%s: %0d admitted records never written", where, exp_q.size()));
    if (published_pulses != m_published_total)
      fail($sformatf(
           "%s: %0d published pulses, model %0d", where, published_pulses, m_published_total));
    if (axi_err_pulses != m_axi_errors)
      fail($sformatf("%s: %0d error pulses, model %0d", where, axi_err_pulses, m_axi_errors));
    for (int c = 0; c < Channels; c++) begin
      if (st_drops[c] < drop_min[c] || st_drops[c] > drop_max[c])
        fail($sformatf(
             "%s: channel %0d DROPPED %0d, model %0d to %0d",
             where,
             c,
             st_drops[c],
             drop_min[c],
             drop_max[c]
             ));
      drop_min[c] = st_drops[c];
      drop_max[c] = st_drops[c];
      if (st_aborts[c] < abort_min[c] || st_aborts[c] > abort_max[c])
        fail($sformatf(
             "%s: channel %0d ABORTED %0d, model %0d to %0d",
             where,
             c,
             st_aborts[c],
             abort_min[c],
             abort_max[c]
             ));
      abort_min[c] = st_aborts[c];
      abort_max[c] = st_aborts[c];
    end
  endtask

  // software reads unread slots from memory and moves the consumer index
  task automatic consume(int how_many);
    int unread = int'((m_prod - (m_cons_abs % ring_size) + ring_size) % ring_size);
    if (how_many > unread) how_many = unread;
    for (int i = 0; i < how_many; i++) begin
      int slot = int'(m_cons_abs % ring_size);
      longint addr = longint'({ring_base, 6'b0}) + 64 * longint'(slot);
      if (!slot_bytes.exists(slot))
        fail($sformatf("consumer reads slot %0d with no published record", slot));
      else
        for (int k = 0; k < 64; k++) begin
          if (!mem.exists(addr + k) || mem[addr+k] !== slot_bytes[slot][k]) begin
            fail($sformatf("slot %0d byte %0d in memory differs from the model", slot, k));
            break;
          end
        end
      m_cons_abs++;
    end
    ring_cons <= 16'(m_cons_abs % ring_size);
    clocks(3);
  endtask

  // The register block raises the start in the clock that the enable write completes, then
  // shows the enable and the cleared RING_CONS from the next clock.
  task automatic ring_start_pulse();
    ring_start <= 1'b1;
    model_restart();
    m_running = 1;
    @(posedge clk);
    ring_start  <= 1'b0;
    ring_enable <= 1'b1;
    ring_cons   <= 16'h0;
  endtask

  task automatic ring_stop_idle();
    ring_enable <= 1'b0;
    clocks(2);
    while (!ring_idle) @(posedge clk);
  endtask

  task automatic ring_restart(int size);
    ring_stop_idle();
    ring_size <= 16'(size);
    ring_base <= {8'($urandom), 20'($urandom), 6'($urandom)};
    clocks(2);
    ring_start_pulse();
    clocks(2);
  endtask

  task automatic set_backpressure(int aw, int w, int b, int bdelay, int valid);
    aw_pct = aw;
    w_pct = w;
    b_pct = b;
    b_delay_max = bdelay;
    valid_pct = valid;
  endtask

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------

  item_t lanes[Channels][$];

  task automatic phase_basic();
    $display("[%0d] phase basic: three bursts into a 16-slot ring", cycle);
    ring_restart(16);
    add_burst(lanes[3], 3, 4, 0, 0);
    add_burst(lanes[17], 17, 1, 0, 0);
    add_burst(lanes[63], 63, 8, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("basic");
    if (m_published_total != 13)
      fail($sformatf("basic: %0d records published, expected 13", m_published_total));
    consume(13);
    check_quiet("basic drained");
  endtask

  task automatic phase_small_ring();
    $display("[%0d] phase small ring: admission and whole-burst drop", cycle);
    ring_restart(4);
    // three slots: a burst of three fills it, the next burst drops whole
    add_burst(lanes[1], 1, 3, 0, 0);
    merge_lanes(lanes);
    quiesce();
    add_burst(lanes[2], 2, 1, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("small ring full");
    if (st_drops[2] != 1) fail("small ring: burst on channel 2 not dropped");
    consume(3);
    // a burst larger than the ring never fits
    add_burst(lanes[4], 4, 4, 0, 0);
    add_burst(lanes[5], 5, 2, 0, 0);
    add_burst(lanes[6], 6, 1, 0, 0);
    add_burst(lanes[7], 7, 1, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("small ring mixed");
    consume(3);
    ring_restart(2);
    add_burst(lanes[8], 8, 1, 0, 0);
    add_burst(lanes[8], 8, 1, 0, 0);
    add_burst(lanes[9], 9, 2, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("two-slot ring");
    consume(1);
  endtask

  task automatic phase_full_hold();
    $display("[%0d] phase full ring held, then drained", cycle);
    ring_restart(8);
    add_burst(lanes[10], 10, 7, 0, 0);
    merge_lanes(lanes);
    quiesce();
    for (int i = 0; i < 6; i++) add_burst(lanes[11+i], 11 + i, 1 + $urandom_range(7), 0, 0);
    merge_lanes(lanes);
    quiesce();
    clocks(2000);
    check_quiet("full ring held");
    if (ring_prod != 16'd7) fail("full ring: producer moved while held full");
    consume(7);
    for (int i = 0; i < 3; i++) add_burst(lanes[20+i], 20 + i, 2, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("full ring drained");
    consume(6);
  endtask

  // interleaved random traffic in rounds; the consumer moves only between rounds
  task automatic phase_random(int rounds, int size);
    $display("[%0d] phase random: %0d rounds, ring of %0d", cycle, rounds, size);
    ring_restart(size);
    for (int r = 0; r < rounds; r++) begin
      int nb = 1 + $urandom_range(6);
      set_backpressure(20 + $urandom_range(80), 20 + $urandom_range(80), 20 + $urandom_range(80),
                       $urandom_range(12), 20 + $urandom_range(80));
      for (int i = 0; i < nb; i++) begin
        int ch = $urandom_range(Channels - 1);
        int n = 1 + $urandom_range(7);
        int pick = $urandom_range(10);
        if (pick < 7) add_burst(lanes[ch], ch, n, 0, 0);
        else if (pick < 9) add_burst(lanes[ch], ch, n, 1, $urandom_range(n - 1));
        else if (pick < 10) add_burst(lanes[ch], ch, n, 2, 1 + $urandom_range(n - 1));
        else add_burst(lanes[ch], ch, n, 3, $urandom_range(n - 1));
      end
      merge_lanes(lanes);
      quiesce();
      check_quiet($sformatf("random round %0d", r));
      consume($urandom_range(size));
    end
    consume(size);
  endtask

  task automatic phase_channel_disable();
    item_t part[$];
    $display("[%0d] phase channel disable: records discarded, reservation returned", cycle);
    ring_restart(32);
    add_burst(part, 30, 6, 0, 0);
    for (int i = 0; i < 2; i++) lanes[30].push_back(part.pop_front());
    merge_lanes(lanes);
    quiesce();
    check_quiet("disable before");
    if (ring_rsvd != 16'd4)
      fail($sformatf("disable: RING_RSVD %0d before the disable, expected 4", ring_rsvd));
    ch_enable[30] <= 1'b0;
    clocks(2);
    for (int i = 0; i < 2; i++) lanes[30].push_back(part.pop_front());
    add_burst(lanes[31], 31, 3, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("disabled, no abort yet");
    drv_q.push_back(make_abort(30, part[0].tag));
    add_burst(lanes[30], 30, 2, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("disabled, abort taken");
    if (ring_rsvd != 16'd0) fail("disable: reservation not returned by the abort marker");
    ch_enable[30] <= 1'b1;
    clocks(2);
    add_burst(lanes[30], 30, 3, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("re-enabled");
    consume(32);
  endtask

  task automatic phase_disable_queued(int loops);
    $display("[%0d] phase channel disabled while its records wait, %0d times", cycle, loops);
    for (int l = 0; l < loops; l++) begin
      int ch = $urandom_range(Channels - 1);
      int other = (ch + 1 + $urandom_range(Channels - 2)) % Channels;
      int tag;
      int b;
      bit rest_unsent = 0;
      item_t keep[$];
      ring_restart(32);
      set_backpressure(100, 10 + $urandom_range(30), 100, 2, 100);
      tag = tag_next[ch];
      add_burst(lanes[ch], ch, 8, 0, 0);
      add_burst(lanes[other], other, 1 + $urandom_range(7), 0, 0);
      merge_lanes(lanes);
      clocks(5 + $urandom_range(30));
      drv_pause = 1;
      while (pa_valid) @(posedge clk);
      // The upstream units drop the rest of the burst and send its abort marker, which they
      // send only while part of the burst has not left the decoder.
      ch_enable[ch] <= 1'b0;
      skip_deadline = cycle + 2;
      b = cur_burst[ch];
      foreach (drv_q[i]) begin
        if (drv_q[i].ch != ch) keep.push_back(drv_q[i]);
        else rest_unsent = 1;
      end
      drv_q = keep;
      if (rest_unsent || pa_valid) drv_q.push_back(make_abort(ch, tag));
      model_mark_skippable(ch);
      clocks(1);
      model_mark_skippable(ch);
      clocks($urandom_range(2));
      ch_enable[ch] <= 1'b1;
      drv_pause = 0;
      quiesce();
      // a burst whose last record was cut in the unit counts ABORTED there
      if (!rest_unsent && bursts[b].launched < bursts[b].n) begin
        abort_min[ch]++;
        abort_max[ch]++;
      end
      check_quiet($sformatf("disable queued %0d", l));
      if (ring_rsvd != 16'd0) fail("disable queued: reservation not returned");
      consume(32);
    end
  endtask

  // wait until the queue holds two records, and the ring stage one if asked, behind a held write
  task automatic fill_behind_held_write(bit stage);
    while (!(awvalid && dut.q_full && (dut.u_adm.in_valid_q || !stage))) @(posedge clk);
  endtask

  // the counts of one channel after a directed case, from the settle rule of the specification
  task automatic expect_counts(string where, int ch, int writes, int aborts, int drops_lo,
                               int drops_hi, int writes_before, int aborts_before,
                               int drops_before);
    if (writes_seen - writes_before != writes)
      fail($sformatf(
           "%s: %0d records written, expected %0d", where, writes_seen - writes_before, writes));
    if (st_aborts[ch] - aborts_before != aborts)
      fail($sformatf(
           "%s: ABORTED of channel %0d rose by %0d, expected %0d",
           where,
           ch,
           st_aborts[ch] - aborts_before,
           aborts
           ));
    if (st_drops[ch] - drops_before < drops_lo || st_drops[ch] - drops_before > drops_hi)
      fail($sformatf(
           "%s: DROPPED of channel %0d rose by %0d, expected %0d to %0d",
           where,
           ch,
           st_drops[ch] - drops_before,
           drops_lo,
           drops_hi
           ));
    if (ring_rsvd != 16'd0) fail($sformatf("%s: RING_RSVD %0d left, expected 0", where, ring_rsvd));
  endtask

  // bursts of a channel whose records were cut in the unit are settled, not open
  function automatic void model_settle_cut(int ch);
    foreach (bursts[b]) begin
      if (bursts[b].ch == ch && bursts[b].admitted && !bursts[b].dead && bursts[b].launched < bursts[b].n)
        bursts[b].aborted = 1;
    end
  endfunction

  task automatic phase_disable_settle();
    item_t part[$];
    int wb, ab, db;
    $display("[%0d] phase disable settle: cut last records, reservations and ABORTED", cycle);
    ring_restart(16);
    set_backpressure(100, 100, 100, 2, 100);

    // a one-message burst marked at the parity interface
    $display("[%0d]   one-message burst marked killed", cycle);
    wb = int'(writes_seen);
    ab = st_aborts[33];
    db = st_drops[33];
    add_burst(part, 33, 1, 0, 0);
    part[0].killed = 1;
    drv_q.push_back(part.pop_front());
    quiesce();
    check_quiet("marked one-message burst");
    expect_counts("marked one-message burst", 33, 0, 1, 0, 0, wb, ab, db);

    // an admitted burst whose last message is marked
    $display("[%0d]   last message of an admitted burst marked killed", cycle);
    wb = int'(writes_seen);
    ab = st_aborts[34];
    db = st_drops[34];
    add_burst(part, 34, 2, 0, 0);
    part[1].killed = 1;
    drv_q.push_back(part.pop_front());
    quiesce();
    drv_q.push_back(part.pop_front());
    quiesce();
    check_quiet("marked last message");
    expect_counts("marked last message", 34, 1, 1, 0, 0, wb, ab, db);

    // a burst whose first message is marked is never admitted
    $display("[%0d]   every message of a three-message burst marked killed", cycle);
    wb = int'(writes_seen);
    ab = st_aborts[35];
    db = st_drops[35];
    add_burst(part, 35, 3, 0, 0);
    foreach (part[i]) part[i].killed = 1;
    while (part.size() > 0) drv_q.push_back(part.pop_front());
    quiesce();
    check_quiet("marked burst");
    expect_counts("marked burst", 35, 0, 1, 0, 0, wb, ab, db);

    // an abort marker after a marked message: the decoder counts the burst, not the unit
    $display("[%0d]   abort marker after a marked message", cycle);
    wb = int'(writes_seen);
    ab = st_aborts[39];
    db = st_drops[39];
    add_burst(part, 39, 3, 0, 0);
    part[1].killed = 1;
    drv_q.push_back(part[0]);
    quiesce();
    drv_q.push_back(part[1]);
    drv_q.push_back(make_abort(39, part[0].tag));
    part.delete();
    quiesce();
    check_quiet("abort after marked message");
    expect_counts("abort after marked message", 39, 1, 0, 0, 0, wb, ab, db);
    consume(16);

    // A start clears the burst information of a first message still in the parity unit, so it
    // arrives marked with a count of 0. It is not the burst's last, and the decoder's marker
    // counts the burst.
    $display("[%0d]   marked first message with its count cleared, then an abort marker", cycle);
    wb = int'(writes_seen);
    ab = st_aborts[44];
    db = st_drops[44];
    add_burst(part, 44, 2, 0, 0);
    part[0].killed = 1;
    part[0].count_lost = 1;
    drv_q.push_back(part[0]);
    drv_q.push_back(make_abort(44, part[0].tag));
    part.delete();
    quiesce();
    check_quiet("marked first message, count cleared");
    expect_counts("marked first message, count cleared", 44, 0, 0, 0, 0, wb, ab, db);

    // a burst refused at admission whose last message is then marked counts in both
    $display("[%0d]   refused burst with a marked last message", cycle);
    ring_restart(4);
    add_burst(lanes[37], 37, 3, 0, 0);
    merge_lanes(lanes);
    quiesce();
    wb = int'(writes_seen);
    ab = st_aborts[36];
    db = st_drops[36];
    add_burst(part, 36, 2, 0, 0);
    part[1].killed = 1;
    while (part.size() > 0) drv_q.push_back(part.pop_front());
    quiesce();
    check_quiet("refused then marked");
    expect_counts("refused then marked", 36, 0, 1, 1, 1, wb, ab, db);
    consume(3);

    // records discarded from the queue after a disable and enable, behind a held write
    $display("[%0d]   queued last records cut by a disable and enable", cycle);
    ring_restart(16);
    set_backpressure(0, 100, 100, 2, 100);
    wb = int'(writes_seen);
    ab = st_aborts[38];
    db = st_drops[38];
    for (int i = 0; i < 4; i++) add_burst(lanes[38], 38, 1, 0, 0);
    merge_lanes(lanes);
    fill_behind_held_write(1);
    ch_enable[38] <= 1'b0;
    skip_deadline = cycle + 2;
    model_mark_skippable(38);
    clocks(2);
    ch_enable[38] <= 1'b1;
    clocks(4);
    aw_pct = 100;
    quiesce();
    abort_min[38] += 3;
    abort_max[38] += 3;
    model_settle_cut(38);
    check_quiet("queued records cut");
    expect_counts("queued records cut", 38, 1, 3, 0, 0, wb, ab, db);
    consume(16);

    // a message whose mark rises while it waits at the interface, enabled again before it moves
    $display("[%0d]   mark raised on a waiting message, then the channel enabled again", cycle);
    set_backpressure(0, 100, 100, 2, 100);
    wb = int'(writes_seen);
    ab = st_aborts[42];
    db = st_drops[42];
    for (int i = 0; i < 4; i++) add_burst(lanes[43], 43, 1, 0, 0);
    merge_lanes(lanes);
    add_burst(part, 42, 1, 0, 0);
    drv_q.push_back(part.pop_front());
    fill_behind_held_write(1);
    while (!(pa_valid && pa_ch == 6'd42)) @(posedge clk);
    ch_enable[42] <= 1'b0;
    clocks(2);
    ch_enable[42] <= 1'b1;
    clocks(4);
    aw_pct = 100;
    quiesce();
    check_quiet("mark raised while waiting");
    expect_counts("mark raised while waiting", 42, 4, 1, 0, 0, wb, ab, db);
    consume(16);

    // a stop that meets a disable of a queued last record: ABORTED once, DROPPED 0 or 1
    $display("[%0d]   stop meeting a disable of a queued last record", cycle);
    ring_restart(16);
    set_backpressure(0, 100, 100, 2, 100);
    busy_check = 0;
    wb = int'(writes_seen);
    ab = st_aborts[40];
    db = st_drops[40];
    add_burst(lanes[41], 41, 1, 0, 0);
    add_burst(lanes[41], 41, 1, 0, 0);
    merge_lanes(lanes);
    while (!(awvalid && (dut.u_queue.valid_q != 2'b00))) @(posedge clk);
    add_burst(lanes[40], 40, 1, 0, 0);
    merge_lanes(lanes);
    fill_behind_held_write(0);
    ch_enable[40] <= 1'b0;
    ring_enable   <= 1'b0;
    m_running = 0;
    model_mark_skippable(40);
    clocks(4);
    ch_enable[40] <= 1'b1;
    aw_pct = 100;
    quiesce();
    model_settle_stop();
    if (drop_min[40] > 0) drop_min[40]--;
    abort_min[40]++;
    abort_max[40]++;
    check_quiet("stop meets disable");
    expect_counts("stop meets disable", 40, 1, 1, 0, 1, wb, ab, db);
    busy_check = 1;
    consume(16);
    set_backpressure(70, 70, 70, 6, 70);
  endtask

  task automatic phase_stop_restart();
    item_t part[$];
    int writes_before;
    busy_check = 0;
    $display("[%0d] phase stop and restart with a burst that spans the restart", cycle);
    ring_restart(16);
    add_burst(part, 40, 6, 0, 0);
    for (int i = 0; i < 3; i++) lanes[40].push_back(part.pop_front());
    merge_lanes(lanes);
    quiesce();
    check_quiet("span before stop");
    for (int i = 0; i < 4; i++) add_burst(lanes[41+i], 41 + i, 1 + $urandom_range(7), 0, 0);
    merge_lanes(lanes);
    clocks($urandom_range(40));
    ring_enable <= 1'b0;
    m_running = 0;
    quiesce();
    model_settle_stop();
    check_quiet("stopped");
    writes_before = int'(writes_seen);
    // restart, then the rest of the spanning burst must write nothing
    consume(16);
    ring_restart(16);
    while (part.size() > 0) lanes[40].push_back(part.pop_front());
    add_burst(lanes[46], 46, 3, 0, 0);
    merge_lanes(lanes);
    quiesce();
    check_quiet("after restart");
    if (writes_seen - writes_before != 3)
      fail($sformatf(
           "restart: %0d records written after the restart, expected 3", writes_seen - writes_before
           ));
    consume(16);
  endtask

  task automatic phase_stop_traffic(int loops);
    $display("[%0d] phase stop in mid-traffic, %0d times", cycle, loops);
    for (int l = 0; l < loops; l++) begin
      ring_restart(8 + $urandom_range(56));
      set_backpressure(30 + $urandom_range(70), 30 + $urandom_range(70), 30 + $urandom_range(70),
                       $urandom_range(10), 50 + $urandom_range(50));
      for (int i = 0; i < 8; i++) begin
        int ch = $urandom_range(Channels - 1);
        add_burst(lanes[ch], ch, 1 + $urandom_range(7), 0, 0);
      end
      merge_lanes(lanes);
      clocks($urandom_range(120));
      ring_enable <= 1'b0;
      m_running = 0;
      quiesce();
      model_settle_stop();
      check_quiet($sformatf("stop loop %0d", l));
      consume(64);
    end
  endtask

  task automatic phase_error(int loops);
    $display("[%0d] phase error response with writes outstanding, %0d times", cycle, loops);
    for (int l = 0; l < loops; l++) begin
      longint base_writes;
      ring_restart(16 + $urandom_range(48));
      set_backpressure(60 + $urandom_range(40), 60 + $urandom_range(40), 30, 20 + $urandom_range(20
                       ), 100);
      base_writes = writes_seen;
      err_write = base_writes + 2 + $urandom_range(8);
      err_resp = ($urandom_range(1) != 0) ? RespSlvErr : RespDecErr;
      for (int i = 0; i < 10; i++) begin
        int ch = $urandom_range(Channels - 1);
        add_burst(lanes[ch], ch, 1 + $urandom_range(7), 0, 0);
      end
      merge_lanes(lanes);
      quiesce();
      model_settle_stop();
      if (!m_error) fail($sformatf("error loop %0d: no error response was injected", l));
      if (!ring_stopped) fail("error: RING_STOPPED not set");
      if (fail_slot != 16'(m_fail_slot))
        fail($sformatf("error: RING_FAIL.SLOT %0d, model %0d", fail_slot, m_fail_slot));
      if (fail_later != 16'(m_later))
        fail($sformatf("error: RING_FAIL.LATER %0d, model %0d", fail_later, m_later));
      if (ring_prod != 16'(m_fail_slot)) fail("error: RING_PROD left the failed slot");
      check_quiet($sformatf("error loop %0d", l));
      $display("[%0d]   failed slot %0d, %0d later writes, %0d outstanding at most", cycle,
               m_fail_slot, m_later, outstanding_peak);
      // bursts arriving while stopped drop whole
      add_burst(lanes[50], 50, 2, 0, 0);
      merge_lanes(lanes);
      quiesce();
      check_quiet("error, stopped");
      err_write = -1;
      aw_limit  = -1;
      ring_restart(16);
      add_burst(lanes[51], 51, 3, 0, 0);
      merge_lanes(lanes);
      quiesce();
      check_quiet("error, restarted");
      if (ring_stopped || fail_slot != 0 || fail_later != 0)
        fail("restart did not clear the failure report");
      consume(16);
    end
  endtask

  // From the clock after the start, the producer index, the failure report and the stopped flag
  // read as cleared, and a first record decided in that clock is admitted to the new ring. A
  // burst of seven fits an empty ring of eight, but not the old ring with records unread.
  task automatic phase_restart_clock(bit with_error);
    int keep[4] = '{aw_pct, w_pct, b_pct, b_delay_max};
    int keep_valid = valid_pct;
    longint sent_before;
    if (with_error) $display("[%0d] phase restart seen in the next clock, after an error", cycle);
    else $display("[%0d] phase restart seen in the next clock, after a stop", cycle);
    ring_restart(8);
    set_backpressure(100, 100, 100, 0, 100);
    add_burst(lanes[24], 24, 4, 0, 0);
    merge_lanes(lanes);
    quiesce();
    consume(3);
    if (with_error) begin
      err_write = writes_seen + 1;
      err_resp  = RespSlvErr;
      add_burst(lanes[25], 25, 3, 0, 0);
      merge_lanes(lanes);
      quiesce();
      model_settle_stop();
      if (!ring_stopped || fail_slot != 16'(m_fail_slot) || fail_later != 16'(m_later))
        fail($sformatf(
             "restart clock: error stop not reported, RING_FAIL %0d/%0d, model %0d/%0d",
             fail_slot,
             fail_later,
             m_fail_slot,
             m_later
             ));
      err_write = -1;
      aw_limit  = -1;
    end
    check_quiet("restart clock, old ring");
    ring_stop_idle();
    clocks(2);

    // offer the first record in the clock of the start, so that the stage decides it in the next
    drv_pause = 1;
    add_burst(lanes[26], 26, 7, 0, 0);
    merge_lanes(lanes);
    sent_before = items_sent;
    @(negedge clk);
    drv_pause = 0;
    @(posedge clk);
    ring_start_pulse();
    @(negedge clk);
    if (items_sent != sent_before + 1)
      fail("restart clock: the first record did not cross in the clock of the start");
    if (ring_prod != 16'd0 || fail_slot != 16'd0 || fail_later != 16'd0 || ring_stopped)
      fail($sformatf(
           "restart clock: RING_PROD %0d, RING_FAIL %0d/%0d, RING_STOPPED %0b in the next clock",
           ring_prod,
           fail_slot,
           fail_later,
           ring_stopped
           ));
    if (!pa_ready)
      fail("restart clock: the first record was not decided in the clock after the start");
    quiesce();
    check_quiet("restart clock, new ring");
    if (m_published_epoch != 7)
      fail($sformatf(
           "restart clock: %0d records published in the new ring, expected 7", m_published_epoch));
    consume(8);
    set_backpressure(keep[0], keep[1], keep[2], keep[3], keep_valid);
  endtask

  task automatic phase_reset();
    $display("[%0d] phase reset in mid-traffic", cycle);
    ring_restart(32);
    for (int i = 0; i < 8; i++) begin
      int ch = $urandom_range(Channels - 1);
      add_burst(lanes[ch], ch, 1 + $urandom_range(7), 0, 0);
    end
    merge_lanes(lanes);
    clocks(20 + $urandom_range(60));
    rst_n <= 1'b0;
    ring_enable <= 1'b0;
    drv_flush = 1;
    clocks(1);
    model_reset();
    clocks(3);
    // the first clock after the release already offers an item
    drv_flush = 0;
    valid_pct = 100;
    add_burst(lanes[12], 12, 3, 0, 0);
    merge_lanes(lanes);
    clocks(1);
    ring_size  <= 16'd16;
    ring_cons  <= 16'h0;
    ring_start <= 1'b1;
    m_running = 1;
    rst_n <= 1'b1;
    @(posedge clk);
    ring_start  <= 1'b0;
    ring_enable <= 1'b1;
    if (!pa_valid) fail("reset: no item offered in the first clock after the release");
    if (pa_ready) fail("reset: pa_ready high in the first clock after the release");
    quiesce();
    check_quiet("after reset");
    if (m_published_total != 3) fail("reset: records after the reset not written");
    consume(16);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  int seed = 1;
  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    for (int c = 0; c < Channels; c++) begin
      tag_next[c]  = $urandom_range(15);
      bseq_next[c] = 0;
    end
    model_reset();
    ch_enable   = '1;
    ring_base   = '0;
    ring_size   = 16'd16;
    ring_enable = 1'b0;
    ring_start  = 1'b0;
    ring_cons   = 16'h0;
    clocks(2);
    drv_flush = 0;
    clocks(3);
    rst_n <= 1'b1;
    clocks(3);
    if (!ring_idle) fail("ring not idle after reset");
    if (ring_rsvd != 0 || ring_prod != 0) fail("ring indices not zero after reset");

    phase_basic();
    phase_small_ring();
    phase_full_hold();
    phase_random(40, 8);
    phase_random(30, 64);
    phase_channel_disable();
    phase_disable_queued(12);
    phase_disable_settle();
    phase_stop_restart();
    phase_stop_traffic(12);
    phase_error(12);
    phase_restart_clock(0);
    phase_restart_clock(1);
    phase_reset();
    busy_check = 1;
    phase_random(20, 5);

    $display("[%0d] %0d items, %0d writes, %0d bursts generated, outstanding peak %0d", cycle,
             items_sent, writes_seen, tb_bursts, outstanding_peak);
    if (outstanding_peak < MaxOutstanding) fail("four outstanding writes were never reached");
    if (errors != 0) $fatal(1, "rb_rec_tb: %0d errors", errors);
    $display("PASS rb_rec");
    $finish;
  end

endmodule
