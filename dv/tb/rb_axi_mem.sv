// AXI4 write memory with backpressure
module rb_axi_mem
  import rb_tb_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  longint         cycle,
    input  logic   [  3:0] awid,
    input  logic   [ 39:0] awaddr,
    input  logic   [  7:0] awlen,
    input  logic   [  2:0] awsize,
    input  logic   [  1:0] awburst,
    input  logic   [  3:0] awcache,
    input  logic   [  2:0] awprot,
    input  logic           awvalid,
    output logic           awready,
    input  logic   [127:0] wdata,
    input  logic   [ 15:0] wstrb,
    input  logic           wlast,
    input  logic           wvalid,
    output logic           wready,
    output logic   [  3:0] bid,
    output logic   [  1:0] bresp,
    output logic           bvalid,
    input  logic           bready
);

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;

  typedef struct {
    bit [39:0] address;
    bit [3:0]  id;
    int        number;
    longint    aw_at;
    longint    presented;
  } address_t;

  typedef struct {
    bit [127:0] data;
    bit         last;
  } beat_t;

  typedef struct {
    bit [39:0]  address;
    bit [3:0]   id;
    int         number;
    bit [1:0]   resp;
    longint     ready_at;
    longint     aw_at;
    bit [511:0] data;
  } response_t;

  // settings
  int unsigned         random_state = 1;
  int                  aw_backpressure = 25;
  int                  w_backpressure = 25;
  int                  b_latency = 2;
  int                  b_jitter = 6;
  int                  error_writes            [$];
  bit          [ 39:0] ring_base = '0;
  int                  ring_size = 0;
  longint              stall_until = -1;

  // Responses held for the testbench: with hold_responses set, the oldest response is
  // presented at the edge release_at and the release is then used up.
  bit                  hold_responses = 0;
  longint              release_at = -1;
  longint              last_response_edge = -1;

  // With ready_after_reset, the ready signals are high from the first clock after a reset
  // until the first write after it has passed its address and its last beat.
  bit                  ready_after_reset = 0;
  bit                  first_aw_pending = 0;
  bit                  first_w_pending = 0;
  longint              first_aw_edge = -1;
  longint              first_w_edge = -1;

  // stored records, the clock of their address handshake and of their write response, and
  // the channels whose writes have completed
  bit          [511:0] records                 [bit   [39:0]];
  longint              aw_clock                [bit   [39:0]];
  longint              response_clock          [bit   [39:0]];
  bit                  channel_done            [int];

  // slots holding a record that software has not read
  bit                  unread                  [int];

  // Every assembled write with the first clock in which its address or its first beat was
  // valid. The testbench takes the entries from the front.
  presentation_t       presentations           [$];
  longint              w_presented             [$];
  longint              wvalid_since = -1;
  int                  beat_in_write = 0;

  address_t            aw_queue                [$];
  beat_t               w_queue                 [$];
  response_t           b_queue                 [$];

  int                  errors = 0;
  int                  writes_issued = 0;
  int                  writes_done = 0;
  int                  writes_abandoned = 0;
  int                  next_slot = 0;
  longint              error_response_at = -1;
  int                  failed_slot = -1;
  int                  later_okay = 0;
  longint              awvalid_since = -1;

  // Check an accepted write address against the ring.
  function automatic void check_address(input bit [39:0] address);
    longint offset;
    int slot;
    offset = longint'(address) - longint'(ring_base);
    if (ring_size < 2 || offset < 0 || offset >= 64 * longint'(ring_size) || address[5:0] != 0)
    begin
      $display("ERROR: axi: write to 0x%010h is not a slot of the ring at 0x%010h, %0d slots",
               address, ring_base, ring_size);
      errors++;
      return;
    end
    slot = int'(offset / 64);
    if (slot != next_slot) begin
      $display("ERROR: axi: write to slot %0d, expected slot %0d", slot, next_slot);
      errors++;
    end
    if (unread.exists(slot) && unread[slot]) begin
      $display("ERROR: axi: write to slot %0d overwrites a record that software has not read",
               slot);
      errors++;
    end
    next_slot = (slot + 1) % ring_size;
  endfunction

  // Pair the oldest address with its four beats and queue the response.
  function automatic void assemble();
    response_t response;
    presentation_t shown;
    int unsigned jitter;
    int beats;
    int last_at;
    last_at = -1;
    foreach (w_queue[k]) begin
      if (w_queue[k].last) begin
        last_at = k;
        break;
      end
    end
    if (aw_queue.size() == 0 || last_at < 0) return;
    beats = last_at + 1;
    response.address = aw_queue[0].address;
    response.id = aw_queue[0].id;
    response.number = aw_queue[0].number;
    response.aw_at = aw_queue[0].aw_at;
    response.data = '0;
    for (int k = 0; k < beats; k++) begin
      if (k < BeatsPerRecord) response.data[BeatBits*k+:BeatBits] = w_queue[k].data;
    end
    if (beats != BeatsPerRecord) begin
      $display("ERROR: axi: write %0d to 0x%010h has %0d beats", response.number, response.address,
               beats);
      errors++;
    end
    response.resp = RespOkay;
    foreach (error_writes[k]) if (error_writes[k] == response.number) response.resp = RespSlverr;
    random_state = next_random(random_state);
    jitter = random_state % $unsigned(b_jitter + 1);
    response.ready_at = cycle + longint'(b_latency) + longint'(jitter);
    shown.number = response.number;
    shown.presented = aw_queue[0].presented;
    if (w_presented.size() > 0 && w_presented[0] < shown.presented) shown.presented = w_presented[0];
    shown.data = response.data;
    presentations.push_back(shown);
    void'(w_presented.pop_front());
    void'(aw_queue.pop_front());
    for (int k = 0; k < beats; k++) void'(w_queue.pop_front());
    b_queue.push_back(response);
  endfunction

  // Record a completed write.
  function automatic void complete(input response_t response);
    longint offset;
    int slot;
    offset = longint'(response.address) - longint'(ring_base);
    slot   = (ring_size > 0) ? int'(offset / 64) : -1;
    writes_done++;
    last_response_edge = cycle;
    channel_done[unpack_record(response.data).channel] = 1;
    if (response.resp == RespOkay) begin
      records[response.address] = response.data;
      aw_clock[response.address] = response.aw_at;
      response_clock[response.address] = cycle;
      if (slot >= 0) unread[slot] = 1;
      if (error_response_at >= 0) later_okay++;
    end else begin
      error_response_at = cycle;
      failed_slot = slot;
      $display("axi: error response for write %0d to slot %0d at clock %0d", response.number, slot,
               cycle);
    end
  endfunction

  // Mark a slot as read by software.
  function automatic void consume(input int slot);
    unread[slot] = 0;
  endfunction

  // Start the slot order again for a ring that software restarted. Nothing may be in flight.
  function automatic void restart();
    if (aw_queue.size() + w_queue.size() + b_queue.size() > 0) begin
      $display("ERROR: axi: ring restarted with %0d addresses, %0d beats and %0d responses pending",
               aw_queue.size(), w_queue.size(), b_queue.size());
      errors++;
    end
    next_slot = 0;
    unread.delete();
    records.delete();
    aw_clock.delete();
    response_clock.delete();
    channel_done.delete();
    error_response_at = -1;
    failed_slot = -1;
    later_okay = 0;
  endfunction

  // Tell whether a response waits for its release.
  function automatic bit response_waiting();
    return b_queue.size() > 0 && b_queue[0].ready_at <= cycle && !bvalid;
  endfunction

  // Tell whether two responses wait for their release.
  function automatic bit two_responses_waiting();
    return b_queue.size() > 1 && b_queue[1].ready_at <= cycle && !bvalid;
  endfunction

  // Tell whether no write is pending.
  function automatic bit idle();
    return aw_queue.size() + w_queue.size() + b_queue.size() == 0 && !bvalid;
  endfunction

  // Tell whether a slot holds a completed record.
  function automatic bit has_record(input bit [39:0] address);
    return records.exists(address);
  endfunction

  // Random ready signals and the response channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_abandoned += aw_queue.size() + b_queue.size();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      presentations.delete();
      w_presented.delete();
      wvalid_since = -1;
      beat_in_write = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= RespOkay;
      bid <= '0;
      next_slot = 0;
      awvalid_since = -1;
      release_at = -1;
      first_aw_pending = ready_after_reset;
      first_w_pending = ready_after_reset;
      first_aw_edge = -1;
      first_w_edge = -1;
      unread.delete();
      records.delete();
      aw_clock.delete();
      response_clock.delete();
      channel_done.delete();
      error_response_at = -1;
      failed_slot = -1;
      later_okay = 0;
    end else begin
      // Retire the response that was accepted at this edge.
      if (bvalid && bready) begin
        complete(b_queue.pop_front());
      end

      // Take the address and the beat of this edge.
      if (awvalid && awvalid_since < 0) awvalid_since = cycle;
      if (awvalid && awready) begin
        address_t entry;
        if (error_response_at >= 0 && awvalid_since > error_response_at) begin
          $display("ERROR: axi: write to 0x%010h issued after the error response", awaddr);
          errors++;
        end
        if (awlen != 8'd3 || awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011
            || awprot != 3'b000) begin
          $display("ERROR: axi: write to 0x%010h has len %0d size %0d burst %0d cache %0d prot %0d",
                   awaddr, awlen, awsize, awburst, awcache, awprot);
          errors++;
        end
        entry.address = awaddr;
        entry.id = awid;
        entry.number = writes_issued;
        entry.aw_at = cycle;
        entry.presented = awvalid_since;
        aw_queue.push_back(entry);
        writes_issued++;
        awvalid_since = -1;
        check_address(awaddr);
        if (first_aw_pending) first_aw_edge = cycle;
        first_aw_pending = 0;
      end
      if (wvalid && wvalid_since < 0) wvalid_since = cycle;
      if (wvalid && wready) begin
        beat_t beat;
        if (beat_in_write == 0) w_presented.push_back(wvalid_since);
        beat_in_write = wlast ? 0 : beat_in_write + 1;
        wvalid_since = -1;
        if (wstrb != '1) begin
          $display("ERROR: axi: beat with strobes 0x%04h", wstrb);
          errors++;
        end
        beat.data = wdata;
        beat.last = wlast;
        if (first_w_pending && wlast) begin
          first_w_edge = cycle;
          first_w_pending = 0;
        end
        w_queue.push_back(beat);
      end
      assemble();

      // Present the oldest response once its latency has passed.
      if (b_queue.size() > 0 && b_queue[0].ready_at <= cycle && !(bvalid && !bready)
          && (!hold_responses || (release_at >= 0 && cycle >= release_at))) begin
        if (hold_responses) release_at = -1;
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
        bid    <= b_queue[0].id;
      end else if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
      end

      // Draw the ready signals for the next edge.
      random_state = next_random(random_state);
      awready <= ((random_state % 100 >= $unsigned(
          aw_backpressure
      )) && cycle >= stall_until) || first_aw_pending;
      random_state = next_random(random_state);
      wready <= ((random_state % 100 >= $unsigned(
          w_backpressure
      )) && cycle >= stall_until) || first_w_pending;
    end
  end

endmodule
