// Records unit checker
module rb_rec_chk #(
    parameter int MAX_OUTSTANDING = 4,
    parameter int BEATS = 4,
    parameter int CHANNELS = 64,
    parameter int PEND_W = 3,
    parameter int RING_W = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pa_valid,
    input logic                       pa_ready,
    input logic [                3:0] awid,
    input logic [               39:0] awaddr,
    input logic [                7:0] awlen,
    input logic [                2:0] awsize,
    input logic [                1:0] awburst,
    input logic [                3:0] awcache,
    input logic [                2:0] awprot,
    input logic                       awvalid,
    input logic                       awready,
    input logic [              127:0] wdata,
    input logic [               15:0] wstrb,
    input logic                       wlast,
    input logic                       wvalid,
    input logic                       wready,
    input logic                       bresp_fail,
    input logic                       bvalid,
    input logic                       bready,
    input logic                       ring_idle,
    input logic                       ring_start,
    input logic [         RING_W-1:0] fail_slot,
    input logic [         RING_W-1:0] fail_later,
    input logic                       launch,
    input logic                       stopped,
    input logic                       stop_proc,
    input logic                       head_valid,
    input logic                       head_killed,
    input logic                       push,
    input logic                       queue_full,
    input logic [         RING_W-1:0] reserved,
    input logic [                1:0] retire_count,
    input logic [                3:0] return_count,
    input logic                       in_fire,
    input logic [CHANNELS*PEND_W-1:0] drop_pending,
    input logic [CHANNELS*PEND_W-1:0] drop_add,
    input logic [CHANNELS*PEND_W-1:0] abort_pending,
    input logic [CHANNELS*PEND_W-1:0] abort_add,
    input logic                       stage_settle,
    input logic [                1:0] queue_settle,
    input logic                       stage_valid,
    input logic                       queue_empty,
    input logic                       pa_killed,
    input logic                       pa_final,
    input logic [                2:0] pa_count,
    input logic [         RING_W-1:0] ring_size,
    input logic [         RING_W-1:0] prod,
    input logic [         RING_W-1:0] cons,
    input logic [         RING_W-1:0] slot,
    input logic [       CHANNELS-1:0] ch_enable,
    input logic                       pa_abort,
    input logic [                5:0] pa_ch,
    input logic                       first_in,
    input logic [                5:0] in_ch,
    input logic [                5:0] head_ch,
    input logic [                2:0] head_idx,
    input logic [                2:0] head_count,
    input logic [               15:0] head_bseq,
    input logic                       head_last,
    input logic [                2:0] outstanding,
    input logic                       publish,
    input logic [               15:0] pa_bseq,
    input logic [                2:0] pa_idx,
    input logic                       refuse,
    input logic                       admit,
    input logic [               15:0] in_bseq,
    input logic [     CHANNELS*4-1:0] rem,
    input logic [                1:0] queue_live,
    input logic [                1:0] queue_last,
    input logic [               11:0] queue_ch,
    input logic [               31:0] queue_bseq,
    input logic [MAX_OUTSTANDING-1:0] out_valid,
    input logic [MAX_OUTSTANDING-1:0] out_last,
    input logic [               23:0] out_ch,
    input logic [                1:0] out_wr,
    input logic [                1:0] out_rd
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;

  int unsigned launched;
  int unsigned responses;
  int unsigned beat;
  int unsigned since_release;
  logic reset_taken = 1'b0;
  logic drop_overflow;

  // count launches, beats and responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_taken <= 1'b1;
      launched <= 0;
      responses <= 0;
      beat <= 0;
      since_release <= 0;
    end else begin
      reset_taken <= 1'b0;
      if (launch) launched <= launched + 1;
      if (bvalid && bready) responses <= responses + 1;
      if (wvalid && wready) beat <= wlast ? 0 : beat + 1;
      if (since_release < 2) since_release <= since_release + 1;
    end
  end

  // a pending drop or abort count never wraps
  always_comb begin
    drop_overflow = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(drop_pending[c*PEND_W+:PEND_W]) + int'(drop_add[c*PEND_W+:PEND_W]) >= (1 << PEND_W))
        drop_overflow = 1'b1;
      if (int'(abort_pending[c*PEND_W+:PEND_W]) + int'(abort_add[c*PEND_W+:PEND_W]) >= (1 << PEND_W))
        drop_overflow = 1'b1;
    end
  end

  // handshakes hold until accepted
  property p_aw_hold;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        awaddr
    ) && $stable(
        awlen
    ) && $stable(
        awsize
    ) && $stable(
        awburst
    ) && $stable(
        awid
    ) && $stable(
        awcache
    ) && $stable(
        awprot
    );
  endproperty

  property p_w_hold;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        wdata
    ) && $stable(
        wstrb
    ) && $stable(
        wlast
    );
  endproperty

  // one aligned record of four beats
  property p_aw_shape;
    @(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == 8'(BEATS - 1) && awsize == Size16 && awburst == BurstIncr
      && awaddr[5:0] == 6'h0 && awid == 4'h0 && awcache == 4'b0011 && awprot == 3'b000;
  endproperty

  property p_w_shape;
    @(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF && wlast == (beat == BEATS - 1);
  endproperty

  property p_outstanding;
    @(posedge clk) disable iff (!rst_n) launched - responses <= MAX_OUTSTANDING;
  endproperty

  // quiet in reset from its first edge on, bready high outside it
  property p_reset;
    @(posedge clk) !rst_n && reset_taken |-> !awvalid && !wvalid && !bready && !pa_ready;
  endproperty

  property p_bready;
    @(posedge clk) disable iff (!rst_n) since_release >= 2 |-> bready;
  endproperty

  // no write starts at or after an error response
  property p_no_launch_stopped;
    @(posedge clk) disable iff (!rst_n) stopped || stop_proc |-> !launch;
  endproperty

  property p_no_launch_on_error;
    @(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail |-> !launch;
  endproperty

  property p_launch_live;
    @(posedge clk) disable iff (!rst_n) launch |-> head_valid && !head_killed;
  endproperty

  property p_idle;
    @(posedge clk) disable iff (!rst_n) ring_idle |-> !awvalid && !wvalid && !head_valid;
  endproperty

  // a restart comes only from idle and leaves the ring cleared in the next clock
  property p_restart;
    @(posedge clk) disable iff (!rst_n) ring_start |-> ring_idle ##1 prod == '0 && cons == '0
        && slot == '0 && fail_slot == '0 && fail_later == '0 && !stopped;
  endproperty

  // record queue and reservation count
  property p_queue_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> !queue_full;
  endproperty

  property p_reserved_underflow;
    @(posedge clk) disable iff (!rst_n)
      !stop_proc |-> 32'(reserved) >= 32'(retire_count) + (in_fire ? 32'(return_count) : 32'd0);
  endproperty

  property p_drop_overflow;
    @(posedge clk) disable iff (!rst_n) !drop_overflow;
  endproperty

  a_aw_hold :
  assert property (p_aw_hold)
  else $error("write address changed before awready");

  a_w_hold :
  assert property (p_w_hold)
  else $error("write data changed before wready");

  a_aw_shape :
  assert property (p_aw_shape)
  else $error("write address is not one aligned four-beat INCR record");

  a_w_shape :
  assert property (p_w_shape)
  else $error("wlast not on the fourth beat, or strobes not all set");

  a_outstanding :
  assert property (p_outstanding)
  else $error("more than %0d writes outstanding", MAX_OUTSTANDING);

  a_reset :
  assert property (p_reset)
  else $error("handshake output high in reset");

  a_bready :
  assert property (p_bready)
  else $error("bready low outside reset");

  a_no_launch_stopped :
  assert property (p_no_launch_stopped)
  else $error("write launched while the ring is stopped");

  a_no_launch_on_error :
  assert property (p_no_launch_on_error)
  else $error("write launched in the clock of an error response");

  a_launch_live :
  assert property (p_launch_live)
  else $error("launch without a live record at the queue head");

  a_idle :
  assert property (p_idle)
  else $error("ring idle with a write in progress");

  a_restart :
  assert property (p_restart)
  else $error("ring not cleared after the restart: prod %0d, cons %0d, slot %0d", prod, cons, slot);

  a_queue_overflow :
  assert property (p_queue_overflow)
  else $error("record queue overflow");

  a_reserved_underflow :
  assert property (p_reserved_underflow)
  else $error("reservation count would go below zero");

  a_drop_overflow :
  assert property (p_drop_overflow)
  else $error("pending drop or abort count wraps");

  // distance forward from one slot to another
  function automatic int ring_distance(int from, int to);
    return (to >= from) ? to - from : to + int'(ring_size) - from;
  endfunction

  int free_slots;
  logic last_seen[CHANNELS];
  logic [2:0] last_idx[CHANNELS];
  logic [2:0] last_count[CHANNELS];
  logic [15:0] last_bseq[CHANNELS];
  logic cut_all[CHANNELS];
  logic aborted[CHANNELS];
  int unsigned firsts[CHANNELS];
  int unsigned drops[CHANNELS];
  logic drops_ok;

  always_comb begin
    free_slots = (cons == prod) ? int'(ring_size) - 1 : ring_distance(int'(prod), int'(cons)) - 1;
    drops_ok   = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (drops[c] > firsts[c]) drops_ok = 1'b0;
    end
  end

  // track the records launched per channel, the bursts that were cut, and the drop counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        last_seen[c] <= 1'b0;
        cut_all[c] <= 1'b0;
        aborted[c] <= 1'b0;
        firsts[c] <= 0;
        drops[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        drops[c] <= drops[c] + int'(drop_add[c*PEND_W+:PEND_W]);
        if (!ch_enable[c] || stop_proc) begin
          cut_all[c] <= 1'b1;
        end else if (launch && int'(head_ch) == c && head_idx == 0) begin
          cut_all[c] <= 1'b0;
        end
      end
      // An abort marker names its burst by tag and carries no burst sequence number, and it can
      // pass the ring stage before or after that burst's first record, so it excuses the
      // channel's open bursts until one of them completes.
      if (launch && head_idx == head_count) aborted[head_ch] <= 1'b0;
      if (pa_valid && pa_ready && pa_abort) aborted[pa_ch] <= 1'b1;
      if (in_fire && first_in) firsts[in_ch] <= firsts[in_ch] + 1;
      if (launch) begin
        last_seen[head_ch]  <= 1'b1;
        last_idx[head_ch]   <= head_idx;
        last_count[head_ch] <= head_count;
        last_bseq[head_ch]  <= head_bseq;
      end
    end
  end

  // writes go only to free slots, and reservations fit in them
  property p_ring_slot;
    @(posedge clk) disable iff (!rst_n) launch |-> ring_distance(
        int'(prod), int'(slot)
    ) < free_slots;
  endproperty

  property p_reserved_free;
    @(posedge clk) disable iff (!rst_n)
      ring_size >= 2 && prod < ring_size && cons < ring_size
      |-> int'(reserved) + ((cons == prod) ? 0 : int'(ring_size) - 1 - free_slots)
      <= int'(ring_size) - 1;
  endproperty

  // a burst's records leave in order and each once
  property p_record_order;
    @(posedge clk) disable iff (!rst_n)
      launch && head_idx != 0 |-> last_seen[head_ch] && last_bseq[head_ch] == head_bseq
      && head_idx == last_idx[head_ch] + 3'd1 && head_idx <= head_count;
  endproperty

  // a new burst starts only after the last one is complete or was cut
  property p_record_complete;
    @(posedge clk) disable iff (!rst_n)
      launch && head_idx == 0 |-> !last_seen[head_ch] || last_idx[head_ch] == last_count[head_ch]
      || cut_all[head_ch] || aborted[head_ch];
  endproperty

  // no channel counts more dropped bursts than bursts that reached the ring stage
  property p_drop_once;
    @(posedge clk) disable iff (!rst_n) drops_ok;
  endproperty

  a_ring_slot :
  assert property (p_ring_slot)
  else $error("write to slot %0d outside the free slots (prod %0d, cons %0d)", slot, prod, cons);

  a_reserved_free :
  assert property (p_reserved_free)
  else $error("reservations %0d exceed the free slots", reserved);

  a_record_order :
  assert property (p_record_order)
  else $error("record %0d of burst %0d on channel %0d out of order", head_idx, head_bseq, head_ch);

  a_record_complete :
  assert property (p_record_complete)
  else $error("channel %0d starts a burst before the last one is complete", head_ch);

  a_drop_once :
  assert property (p_drop_once)
  else $error("more dropped bursts than bursts at the ring stage");

  // reservations cover the writes in flight while the ring runs
  property p_reserved_outstanding;
    @(posedge clk) disable iff (!rst_n) !stopped |-> 32'(reserved) >= 32'(outstanding);
  endproperty

  property p_last_flag;
    @(posedge clk) disable iff (!rst_n) launch |-> head_last == (head_idx == head_count);
  endproperty

  a_reserved_outstanding :
  assert property (p_reserved_outstanding)
  else $error("reservations %0d below the %0d writes in flight", reserved, outstanding);

  a_last_flag :
  assert property (p_last_flag)
  else $error("last-record flag wrong on record %0d of %0d", head_idx, head_count);

  // Keep one flag per channel and burst for the first and last records launched, the bursts
  // counted as dropped and those published in full, indexed by the low eight bits of the burst
  // sequence number. The unit holds at most seven records, so two bursts of one channel with the
  // same index are never in it together. A burst's first record clears its flags as it enters,
  // because sequence numbers start again at 0 when a channel is enabled. A write in flight
  // carries the channel's enable count, so a write of an earlier enable that completes late does
  // not mark a burst of the new one. Each burst also keeps its channel's disable count from its
  // first record, so a record launched after a disable stands out, and a mark for any record
  // that the parity unit passed on with its killed mark set.
  localparam int KeyW = 8;
  localparam int Bursts = 1 << KeyW;
  localparam int MaxHits = CHANNELS + 2 + MAX_OUTSTANDING + 1;

  logic unused_bseq_high;
  assign unused_bseq_high = ^pa_bseq[15:KeyW];

  bit [Bursts-1:0] launched_first[CHANNELS];
  bit [Bursts-1:0] launched_final[CHANNELS];
  bit [Bursts-1:0] burst_dropped[CHANNELS];
  bit [Bursts-1:0] burst_done[CHANNELS];
  bit [Bursts-1:0] burst_marked[CHANNELS];
  bit [Bursts-1:0] burst_aborted[CHANNELS];
  logic [CHANNELS-1:0] burst_open;
  logic [15:0] admitted_bseq[CHANNELS];
  int unsigned enables[CHANNELS];
  int unsigned disables[CHANNELS];
  int unsigned burst_disables[CHANNELS][Bursts];
  logic [CHANNELS-1:0] enable_prev;
  logic [15:0] flight_bseq[MAX_OUTSTANDING];
  int unsigned flight_enable[MAX_OUTSTANDING];

  int hit_count;
  int hit_ch[MaxHits];
  logic [15:0] hit_bseq[MaxHits];
  int unsigned drop_expect[CHANNELS];
  logic drop_count_ok;
  logic drop_twice;
  logic drop_repeat;
  logic first_error;
  int abort_hits;
  int abort_hit_ch[3];
  logic [15:0] abort_hit_bseq[3];
  int unsigned abort_expect[CHANNELS];
  logic abort_count_ok;
  logic abort_repeat;
  logic abort_undisabled;
  logic marked_now;

  // attribute every dropped-burst count to one burst
  always_comb begin
    first_error = bvalid && bready && bresp_fail && !stopped;
    hit_count   = 0;
    for (int i = 0; i < MaxHits; i++) begin
      hit_ch[i]   = 0;
      hit_bseq[i] = 16'd0;
    end

    // refused at admission
    if (refuse) begin
      hit_ch[hit_count]   = int'(in_ch);
      hit_bseq[hit_count] = in_bseq;
      hit_count++;
    end

    // cut by a stop: a burst still arriving, and a burst whose last record waits in the queue
    if (stop_proc) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (rem[c*4+:4] != 4'd0) begin
          hit_ch[hit_count]   = c;
          hit_bseq[hit_count] = admitted_bseq[c];
          hit_count++;
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (queue_live[e] && queue_last[e]) begin
          hit_ch[hit_count]   = int'(queue_ch[e*6+:6]);
          hit_bseq[hit_count] = queue_bseq[e*16+:16];
          hit_count++;
        end
      end
    end

    // cut by the first error response: a burst whose last record is in flight
    if (first_error) begin
      for (int k = 0; k < MAX_OUTSTANDING; k++) begin
        if (out_valid[k] && out_last[k]) begin
          hit_ch[hit_count]   = int'(out_ch[k*6+:6]);
          hit_bseq[hit_count] = flight_bseq[k];
          hit_count++;
        end
      end
    end

    for (int c = 0; c < CHANNELS; c++) drop_expect[c] = 0;
    drop_twice  = 1'b0;
    drop_repeat = 1'b0;
    for (int i = 0; i < hit_count; i++) begin
      drop_expect[hit_ch[i]]++;
      if (burst_dropped[hit_ch[i]][hit_bseq[i][KeyW-1:0]] || burst_done[hit_ch[i]][hit_bseq[i][KeyW-1:0]])
        drop_repeat = 1'b1;
      for (int j = i + 1; j < hit_count; j++) begin
        if (hit_ch[i] == hit_ch[j] && hit_bseq[i] == hit_bseq[j]) drop_twice = 1'b1;
      end
    end
    drop_count_ok = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(drop_add[c*PEND_W+:PEND_W]) != drop_expect[c]) drop_count_ok = 1'b0;
    end
  end

  // attribute every aborted-burst count to a burst whose last record was cut by a disable
  always_comb begin
    abort_hits = 0;
    for (int i = 0; i < 3; i++) begin
      abort_hit_ch[i]   = 0;
      abort_hit_bseq[i] = 16'd0;
    end
    if (stage_settle) begin
      abort_hit_ch[abort_hits]   = int'(in_ch);
      abort_hit_bseq[abort_hits] = in_bseq;
      abort_hits++;
    end
    for (int e = 0; e < 2; e++) begin
      if (queue_settle[e]) begin
        abort_hit_ch[abort_hits]   = int'(queue_ch[e*6+:6]);
        abort_hit_bseq[abort_hits] = queue_bseq[e*16+:16];
        abort_hits++;
      end
    end

    for (int c = 0; c < CHANNELS; c++) abort_expect[c] = 0;
    abort_repeat     = 1'b0;
    abort_undisabled = 1'b0;
    for (int i = 0; i < abort_hits; i++) begin
      automatic int c = abort_hit_ch[i];
      automatic logic [KeyW-1:0] key = abort_hit_bseq[i][KeyW-1:0];
      abort_expect[c]++;
      if (burst_aborted[c][key] || launched_final[c][key]) abort_repeat = 1'b1;
      for (int j = i + 1; j < abort_hits; j++) begin
        if (abort_hit_ch[j] == c && abort_hit_bseq[j] == abort_hit_bseq[i]) abort_repeat = 1'b1;
      end
      if (!burst_marked[c][key] && burst_disables[c][key] == disables[c] && ch_enable[c])
        abort_undisabled = 1'b1;
    end
    abort_count_ok = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (int'(abort_add[c*PEND_W+:PEND_W]) != abort_expect[c]) abort_count_ok = 1'b0;
    end
    marked_now = pa_valid && pa_ready && !pa_abort && pa_killed && pa_ch == head_ch
        && pa_bseq[KeyW-1:0] == head_bseq[KeyW-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        launched_first[c] <= '0;
        launched_final[c] <= '0;
        burst_dropped[c]  <= '0;
        burst_done[c]     <= '0;
        burst_marked[c]   <= '0;
        burst_aborted[c]  <= '0;
        enables[c]        <= 0;
        disables[c]       <= 0;
      end
      enable_prev <= '0;
      burst_open  <= '0;
    end else begin
      enable_prev <= ch_enable;
      for (int c = 0; c < CHANNELS; c++) begin
        if (ch_enable[c] && !enable_prev[c]) enables[c] <= enables[c] + 1;
        if (!ch_enable[c] && enable_prev[c]) disables[c] <= disables[c] + 1;
      end
      for (int i = 0; i < hit_count; i++) burst_dropped[hit_ch[i]][hit_bseq[i][KeyW-1:0]] <= 1'b1;
      if (admit) admitted_bseq[in_ch] <= in_bseq;
      if (launch) begin
        flight_bseq[out_wr]   <= head_bseq;
        flight_enable[out_wr] <= enables[head_ch];
        if (head_idx == 3'd0) launched_first[head_ch][head_bseq[KeyW-1:0]] <= 1'b1;
        if (head_last) launched_final[head_ch][head_bseq[KeyW-1:0]] <= 1'b1;
      end
      if (publish && out_last[out_rd] && flight_enable[out_rd] == enables[out_ch[out_rd*6+:6]])
        burst_done[out_ch[out_rd*6+:6]][flight_bseq[out_rd][KeyW-1:0]] <= 1'b1;
      if (pa_valid && pa_ready && !pa_abort && pa_idx == 3'd0) begin
        launched_first[pa_ch][pa_bseq[KeyW-1:0]] <= 1'b0;
        launched_final[pa_ch][pa_bseq[KeyW-1:0]] <= 1'b0;
        burst_dropped[pa_ch][pa_bseq[KeyW-1:0]]  <= 1'b0;
        burst_done[pa_ch][pa_bseq[KeyW-1:0]]     <= 1'b0;
        burst_disables[pa_ch][pa_bseq[KeyW-1:0]] <= disables[pa_ch];
        burst_marked[pa_ch][pa_bseq[KeyW-1:0]]   <= pa_killed;
        burst_aborted[pa_ch][pa_bseq[KeyW-1:0]]  <= 1'b0;
      end else if (pa_valid && pa_ready && !pa_abort && pa_killed) begin
        burst_marked[pa_ch][pa_bseq[KeyW-1:0]] <= 1'b1;
      end
      for (int i = 0; i < abort_hits; i++) begin
        burst_aborted[abort_hit_ch[i]][abort_hit_bseq[i][KeyW-1:0]] <= 1'b1;
      end
      if (pa_valid && pa_ready) burst_open[pa_ch] <= !pa_abort && pa_idx != pa_count;
    end
  end

  // each record of a burst is launched once: its first record once, and none after its last
  property p_first_once;
    @(posedge clk) disable iff (!rst_n) launch && head_idx == 3'd0 |-> !launched_first[head_ch][head_bseq[KeyW-1:0]];
  endproperty

  property p_after_final;
    @(posedge clk) disable iff (!rst_n) launch |-> !launched_final[head_ch][head_bseq[KeyW-1:0]];
  endproperty

  // no record of a burst is launched after a disable of its channel, seen here or marked upstream
  property p_after_disable;
    @(posedge clk) disable iff (!rst_n)
      launch |-> burst_disables[head_ch][head_bseq[KeyW-1:0]] == disables[head_ch]
      && !burst_marked[head_ch][head_bseq[KeyW-1:0]] && !marked_now;
  endproperty

  // each aborted-burst count belongs to one burst cut by a disable, counted once, last record unsent
  property p_abort_attributed;
    @(posedge clk) disable iff (!rst_n) abort_count_ok && !abort_repeat && !abort_undisabled;
  endproperty

  // with nothing in the unit and no burst still arriving, no slot stays reserved
  property p_reserved_idle;
    @(posedge clk) disable iff (!rst_n)
      !stage_valid && queue_empty && outstanding == 3'd0 && !stop_proc && burst_open == '0
      |-> reserved == '0;
  endproperty

  // A live message's last flag agrees with its count. A killed one may have lost its count to
  // the start of a new enable, so only the flag is trusted there.
  property p_final_count;
    @(posedge clk) disable iff (!rst_n)
      pa_valid |-> (pa_abort ? !pa_final : (pa_killed || pa_final == (pa_idx == pa_count)));
  endproperty

  a_final_count :
  assert property (p_final_count)
  else
    $error(
        "item of channel %0d: last flag %0b, index %0d, count %0d",
        pa_ch,
        pa_final,
        pa_idx,
        pa_count
    );

  a_after_disable :
  assert property (p_after_disable)
  else $error("record of burst %0d launched after channel %0d was disabled", head_bseq, head_ch);

  a_abort_attributed :
  assert property (p_abort_attributed)
  else $error("aborted-burst count does not match the bursts whose last record was cut");

  a_reserved_idle :
  assert property (p_reserved_idle)
  else $error("RING_RSVD %0d with nothing in the unit and no burst arriving", reserved);

  // every dropped-burst count belongs to one burst, which is counted once and never published
  property p_drop_attributed;
    @(posedge clk) disable iff (!rst_n) drop_count_ok;
  endproperty

  property p_drop_twice;
    @(posedge clk) disable iff (!rst_n) !drop_twice && !drop_repeat;
  endproperty

  property p_published_dropped;
    @(posedge clk) disable iff (!rst_n)
      publish && out_last[out_rd] && flight_enable[out_rd] == enables[out_ch[out_rd*6+:6]]
      |-> !burst_dropped[out_ch[out_rd*6+:6]][flight_bseq[out_rd][KeyW-1:0]];
  endproperty

  a_first_once :
  assert property (p_first_once)
  else $error("first record of burst %0d on channel %0d launched twice", head_bseq, head_ch);

  a_after_final :
  assert property (p_after_final)
  else
    $error("record %0d of burst %0d on channel %0d after its last", head_idx, head_bseq, head_ch);

  a_drop_attributed :
  assert property (p_drop_attributed)
  else $error("dropped-burst count does not match the refused and cut bursts");

  a_drop_twice :
  assert property (p_drop_twice)
  else $error("a burst counted as dropped twice, or after it was published in full");

  a_published_dropped :
  assert property (p_published_dropped)
  else $error("last record of a dropped burst published");

  c_full_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) launched - responses == MAX_OUTSTANDING);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail);

  c_error_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp_fail && launched - responses > 1);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && pa_valid);

  c_killed_head :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_killed);

  c_abort_stage :
  cover property (@(posedge clk) disable iff (!rst_n) stage_settle);

  c_abort_queue :
  cover property (@(posedge clk) disable iff (!rst_n) queue_settle != 2'b00);

  c_stop_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) stop_proc && !stopped && launched != responses);

endmodule
