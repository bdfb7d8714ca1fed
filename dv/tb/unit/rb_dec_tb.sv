// Decoder pool testbench
module rb_dec_tb;

  `include "rb_defs.vh"

  localparam int MAX_BURSTS = 256;
  localparam int MAX_STEPS = RB_MAX_MSGS * RB_CHUNK + RB_TAIL;
  localparam int RING = 2 * RB_BUF_STEPS;
  localparam int WATCHDOG_CLOCKS = 3000000;
  localparam int DRAIN_CLOCKS = 200000;
  localparam int CHUNK_BUDGET = 328;

  // soft value patterns: strong, moderate noise that must still decode, heavy noise
  localparam int SOFT_STRONG = 0;
  localparam int SOFT_NOISY = 1;
  localparam int SOFT_HEAVY = 2;
  localparam int FAR = -100000;

  // lane event kinds
  localparam int EV_BD = 0;
  localparam int EV_TK = 1;
  localparam int EV_AB = 2;

  typedef struct {
    int kind;
    int lch;
    int tag;
    int ptr;
    int count;
    bit final_chunk;
  } lane_event_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [63:0] rg_ch_enable = '0;
  logic [63:0] rg_ch_start = '0;
  logic [ 1:0] ln_bd_valid = '0;
  logic [ 9:0] ln_bd_ch = '0;
  logic [ 7:0] ln_bd_tag = '0;
  logic [21:0] ln_bd_start = '0;
  logic [ 5:0] ln_bd_count = '0;
  logic [ 1:0] ln_tk_valid = '0;
  logic [ 9:0] ln_tk_ch = '0;
  logic [ 7:0] ln_tk_tag = '0;
  logic [ 1:0] ln_tk_final = '0;
  logic [ 1:0] ln_ab_valid = '0;
  logic [ 9:0] ln_ab_ch = '0;
  logic [ 7:0] ln_ab_tag = '0;
  logic [21:0] ln_ab_resume = '0;
  wire  [ 1:0] dc_rd_req;
  wire  [ 9:0] dc_rd_ch;
  wire  [15:0] dc_rd_addr;
  logic [ 1:0] ln_rd_gnt;
  logic [ 1:0] ln_rd_valid = '0;
  logic [63:0] ln_rd_data = '0;
  wire  [ 1:0] dc_free_valid;
  wire  [ 9:0] dc_free_ch;
  wire  [21:0] dc_free_ptr;
  wire         dc_valid;
  logic        dc_ready = 1'b1;
  wire         dc_first;
  wire         dc_last;
  wire         dc_abort;
  wire         dc_killed;
  wire         dc_final;
  wire  [ 5:0] dc_ch;
  wire  [ 3:0] dc_tag;
  wire  [ 2:0] dc_msg_idx;
  wire  [ 7:0] dc_byte;
  wire  [15:0] dc_hard;
  wire  [15:0] dc_kept;
  wire  [ 5:0] dc_prev;
  wire         dc_st_valid;
  wire  [ 5:0] dc_st_ch;
  wire  [ 3:0] dc_st_id;
  wire  [15:0] dc_st_inc;
  wire  [63:0] dc_busy;

  always #5 clk = ~clk;

  rb_dec u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable),
      .rg_ch_start_i  (rg_ch_start),
      .ln_bd_valid_i  (ln_bd_valid),
      .ln_bd_ch_i     (ln_bd_ch),
      .ln_bd_tag_i    (ln_bd_tag),
      .ln_bd_start_i  (ln_bd_start),
      .ln_bd_count_i  (ln_bd_count),
      .ln_tk_valid_i  (ln_tk_valid),
      .ln_tk_ch_i     (ln_tk_ch),
      .ln_tk_tag_i    (ln_tk_tag),
      .ln_tk_final_i  (ln_tk_final),
      .ln_ab_valid_i  (ln_ab_valid),
      .ln_ab_ch_i     (ln_ab_ch),
      .ln_ab_tag_i    (ln_ab_tag),
      .ln_ab_resume_i (ln_ab_resume),
      .dc_rd_req_o    (dc_rd_req),
      .dc_rd_ch_o     (dc_rd_ch),
      .dc_rd_addr_o   (dc_rd_addr),
      .ln_rd_gnt_i    (ln_rd_gnt),
      .ln_rd_valid_i  (ln_rd_valid),
      .ln_rd_data_i   (ln_rd_data),
      .dc_free_valid_o(dc_free_valid),
      .dc_free_ch_o   (dc_free_ch),
      .dc_free_ptr_o  (dc_free_ptr),
      .dc_valid_o     (dc_valid),
      .dc_ready_i     (dc_ready),
      .dc_first_o     (dc_first),
      .dc_last_o      (dc_last),
      .dc_abort_o     (dc_abort),
      .dc_killed_o    (dc_killed),
      .dc_final_o     (dc_final),
      .dc_ch_o        (dc_ch),
      .dc_tag_o       (dc_tag),
      .dc_msg_idx_o   (dc_msg_idx),
      .dc_byte_o      (dc_byte),
      .dc_hard_o      (dc_hard),
      .dc_kept_o      (dc_kept),
      .dc_prev_o      (dc_prev),
      .dc_st_valid_o  (dc_st_valid),
      .dc_st_ch_o     (dc_st_ch),
      .dc_st_id_o     (dc_st_id),
      .dc_st_inc_o    (dc_st_inc),
      .dc_busy_o      (dc_busy)
  );

  // test state
  int unsigned        seed = 1;
  longint             clocks = 0;
  int                 failures = 0;
  string              phase = "reset";
  int                 grant_percent = 70;
  int                 ready_percent = 100;
  bit                 release_reset = 1'b0;
  bit                 first_clock_check = 1'b0;

  // bursts under test
  int                 nb = 0;
  int                 b_ch                      [MAX_BURSTS];
  int                 b_tag                     [MAX_BURSTS];
  int                 b_count                   [MAX_BURSTS];
  int                 b_start                   [MAX_BURSTS];
  bit                 b_aborted                 [MAX_BURSTS];
  bit                 b_killed                  [MAX_BURSTS];
  int                 b_sent                    [MAX_BURSTS];
  int                 b_markers                 [MAX_BURSTS];
  bit                 b_done                    [MAX_BURSTS];
  bit                 b_bits                    [MAX_BURSTS] [MAX_STEPS];
  bit                 b_dec                     [MAX_BURSTS] [MAX_STEPS];
  logic        [ 7:0] b_soft                    [MAX_BURSTS] [MAX_STEPS];

  // per channel: lane-side pointers and expected bursts in order
  int                 wr_ptr                    [        64];
  int                 free_ptr                  [        64];
  int                 next_tag                  [        64];
  bit                 free_frozen               [        64];
  int                 expect_q                  [        64] [        $];
  int                 aborted_stats             [        64];
  int                 markers_seen              [        64];

  // soft buffer model, one per lane
  logic        [31:0] sbuf                      [         2] [       32] [256];
  lane_event_t        lane_q                    [         2] [        $];

  // read pipeline of the lane model
  logic        [ 1:0] rd_stage1_valid = '0;
  logic        [63:0] rd_stage1_data = '0;
  logic        [ 1:0] gnt_roll = '0;

  // message under reception
  int                 rx_beat = 0;
  int                 rx_burst = -1;
  int                 rx_msg = 0;
  int                 messages_seen = 0;

  // chunk timing
  bit                 measure = 1'b0;
  int                 last_take = -1;
  bit                 last_take_nonfinal = 1'b0;
  bit                 last_take_backlog = 1'b0;
  int                 chunk_clocks_max = 0;
  longint             chunk_clocks_sum = 0;
  int                 chunk_samples = 0;
  int                 interlock_waits = 0;
  int                 interlock_waits_phase = 0;

  // report a failure
  function automatic void fail(input string msg);
    failures++;
    $error("[%0d] %s: %s", clocks, phase, msg);
    if (failures >= 20) $fatal(1, "too many failures");
  endfunction

  // encoder of the burst's payload, newest bit in the top of the register
  function automatic void encode_step(input bit u, inout logic [5:0] state, output bit c0,
                                      output bit c1);
    logic [6:0] shift_reg;
    shift_reg = {u, state};
    c0 = ^(shift_reg & 7'b1111001);
    c1 = ^(shift_reg & 7'b1011011);
    state = shift_reg[6:1];
  endfunction

  // soft value of a coded bit
  function automatic logic [3:0] soft_of(input bit c, input int mode);
    int mag;
    bit flip;
    flip = 1'b0;
    if (mode == SOFT_STRONG) begin
      mag = 7;
    end else if (mode == SOFT_NOISY) begin
      if ($urandom_range(99) < 10) return 4'd0;
      mag = $urandom_range(7, 3);
    end else begin
      if ($urandom_range(99) < 25) return 4'd0;
      mag  = $urandom_range(7, 1);
      flip = ($urandom_range(99) < 3);
    end
    return (c ^ flip) ? 4'(-mag) : 4'(mag);
  endfunction

  // branch metric of a step for the coded bits c1 c0
  function automatic int branch_metric(input logic [7:0] pair, input bit c0, input bit c1);
    int s0;
    int s1;
    s0 = int'($signed(pair[3:0]));
    s1 = int'($signed(pair[7:4]));
    return (c0 ? -s0 : s0) + (c1 ? -s1 : s1);
  endfunction

  // reference decoder: chunks of 256 steps with 64 steps of overlap, exact integer metrics
  function automatic void reference_decode(input int id);
    int pm[64];
    int pm_save[64];
    int nxt[64];
    bit dec[320][64];
    int steps;
    int state;
    int best;
    pm[0] = 0;
    for (int n = 1; n < 64; n++) pm[n] = FAR;
    for (int k = 0; k < b_count[id]; k++) begin
      bit last;
      last  = (k == b_count[id] - 1);
      steps = last ? RB_CHUNK + RB_TAIL : RB_CHUNK + RB_OVERLAP;
      for (int t = 0; t < steps; t++) begin
        for (int n = 0; n < 64; n++) begin
          logic [5:0] pred;
          logic [5:0] st;
          bit c0, c1;
          int cand0;
          int cand1;
          pred = {n[4:0], 1'b0};
          st   = pred;
          encode_step(n[5], st, c0, c1);
          cand0 = pm[pred] + branch_metric(b_soft[id][k*RB_CHUNK+t], c0, c1);
          cand1 = pm[pred+1] + branch_metric(b_soft[id][k*RB_CHUNK+t], !c0, !c1);
          dec[t][n] = (cand1 > cand0);
          nxt[n] = (cand1 > cand0) ? cand1 : cand0;
        end
        pm = nxt;
        if (t == RB_CHUNK - 1) pm_save = pm;
      end
      best = 0;
      if (!last) begin
        for (int n = 1; n < 64; n++) if (pm[n] > pm[best]) best = n;
      end
      state = best;
      for (int t = steps - 1; t >= 0; t--) begin
        if (t < RB_CHUNK) b_dec[id][k*RB_CHUNK+t] = state[5];
        state = {state[4:0], dec[t][state]};
      end
      pm = pm_save;
    end
  endfunction

  // make a burst's bits and soft values
  function automatic int new_burst(input int ch, input int count, input int mode,
                                   input int flips_per_msg);
    int id;
    logic [5:0] state;
    bit c0, c1;
    int steps;
    id = nb++;
    if (nb > MAX_BURSTS) $fatal(1, "too many bursts");
    b_ch[id] = ch;
    b_tag[id] = next_tag[ch];
    next_tag[ch] = (next_tag[ch] + 1) % 16;
    b_count[id] = count;
    b_aborted[id] = 1'b0;
    b_killed[id] = 1'b0;
    b_sent[id] = 0;
    b_markers[id] = 0;
    b_done[id] = 1'b0;
    steps = count * RB_CHUNK + RB_TAIL;
    state = '0;
    for (int t = 0; t < steps; t++) begin
      b_bits[id][t] = (t < count * RB_CHUNK) ? 1'($urandom_range(1)) : 1'b0;
      encode_step(b_bits[id][t], state, c0, c1);
      b_soft[id][t] = {soft_of(c1, mode), soft_of(c0, mode)};
    end
    // flip a few signs, far enough apart for the code to correct them
    for (int m = 0; m < count; m++) begin
      for (int f = 0; f < flips_per_msg; f++) begin
        int t;
        t = m * RB_CHUNK + 20 + f * 70 + $urandom_range(30);
        if ($urandom_range(1)) b_soft[id][t][3:0] = 4'(-$signed(b_soft[id][t][3:0]));
        else b_soft[id][t][7:4] = 4'(-$signed(b_soft[id][t][7:4]));
      end
    end

    // below heavy noise the reference must recover every bit
    reference_decode(id);
    if (mode != SOFT_HEAVY) begin
      for (int t = 0; t < count * RB_CHUNK; t++) begin
        if (b_dec[id][t] != b_bits[id][t]) begin
          fail($sformatf("burst %0d: reference decoder misses bit %0d", id, t));
          break;
        end
      end
    end
    return id;
  endfunction

  // ring arithmetic on 11-bit step pointers
  function automatic int ring_diff(input int a, input int b);
    return (a - b + RING) % RING;
  endfunction

  // put one lane event in the lane's queue
  task automatic post(input int ch, input int kind, input int tag, input int ptr, input int count,
                      input bit final_chunk);
    lane_event_t ev;
    ev.kind = kind;
    ev.lch = ch % 32;
    ev.tag = tag;
    ev.ptr = ptr;
    ev.count = count;
    ev.final_chunk = final_chunk;
    lane_q[ch/32].push_back(ev);
  endtask

  // write one soft word of a burst at the channel's write pointer
  task automatic write_word(input int id, input int first_step);
    int ch;
    logic [31:0] word;
    ch = b_ch[id];
    for (int j = 0; j < 4; j++) begin
      int t;
      t = first_step + j;
      word[8*j+:8] = (t < b_count[id] * RB_CHUNK + RB_TAIL) ? b_soft[id][t] : 8'h00;
    end
    sbuf[ch/32][ch%32][(wr_ptr[ch]%RB_BUF_STEPS)/4] = word;
    wr_ptr[ch] = (wr_ptr[ch] + 4) % RING;
  endtask

  // announce a burst at the write pointer
  task automatic begin_burst(input int id);
    int ch;
    ch = b_ch[id];
    b_start[id] = wr_ptr[ch];
    expect_q[ch].push_back(id);
    post(ch, EV_BD, b_tag[id], b_start[id], b_count[id] - 1, 1'b0);
  endtask

  // write a whole burst at once; tickets are posted by the caller
  task automatic load_burst(input int id);
    int steps;
    begin_burst(id);
    steps = b_count[id] * RB_CHUNK + RB_TAIL;
    if (ring_diff(wr_ptr[b_ch[id]] + steps + 2, free_ptr[b_ch[id]]) > RB_BUF_STEPS)
      $fatal(1, "load_burst: buffer of channel %0d too full", b_ch[id]);
    for (int t = 0; t < steps; t += 4) write_word(id, t);
    repeat (4) @(posedge clk);
  endtask

  task automatic ticket(input int id, input int k);
    post(b_ch[id], EV_TK, b_tag[id], 0, 0, k == b_count[id] - 1);
  endtask

  // stream a burst word by word as the buffer frees up, posting tickets as chunks fill
  task automatic stream_burst(input int id, input int gap);
    int steps;
    int done_steps;
    int next_k;
    int ch;
    ch = b_ch[id];
    begin_burst(id);
    repeat (4) @(posedge clk);
    steps = b_count[id] * RB_CHUNK + RB_TAIL;
    done_steps = 0;
    next_k = 0;
    while (done_steps < steps) begin
      while (ring_diff(wr_ptr[ch] + 4, free_ptr[ch]) > RB_BUF_STEPS) @(posedge clk);
      write_word(id, done_steps);
      done_steps += 4;
      while ((next_k < b_count[id] - 1) && (done_steps >= next_k * RB_CHUNK + RB_CHUNK +
                                             RB_OVERLAP)) begin
        ticket(id, next_k);
        next_k++;
      end
      repeat (gap + 1) @(posedge clk);
    end
    ticket(id, b_count[id] - 1);
  endtask

  // lane model: one event a clock per lane, and the read port
  always @(posedge clk) begin
    clocks++;

    // the reset ends in the clock that carries the first lane event
    if (first_clock_check) begin
      if (ln_bd_valid == 2'b00) fail("no descriptor in the first clock after reset");
      first_clock_check = 1'b0;
    end
    if (release_reset) begin
      rst_n <= 1'b1;
      release_reset = 1'b0;
      first_clock_check = 1'b1;
    end
    if (clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", clocks);
    ln_bd_valid <= '0;
    ln_tk_valid <= '0;
    ln_ab_valid <= '0;
    for (int l = 0; l < 2; l++) begin
      if (lane_q[l].size() != 0) begin
        lane_event_t ev;
        ev = lane_q[l].pop_front();
        case (ev.kind)
          EV_BD: begin
            ln_bd_valid[l] <= 1'b1;
            ln_bd_ch[l*5+:5] <= 5'(ev.lch);
            ln_bd_tag[l*4+:4] <= 4'(ev.tag);
            ln_bd_start[l*11+:11] <= 11'(ev.ptr);
            ln_bd_count[l*3+:3] <= 3'(ev.count);
          end
          EV_TK: begin
            ln_tk_valid[l] <= 1'b1;
            ln_tk_ch[l*5+:5] <= 5'(ev.lch);
            ln_tk_tag[l*4+:4] <= 4'(ev.tag);
            ln_tk_final[l] <= ev.final_chunk;
          end
          default: begin
            ln_ab_valid[l] <= 1'b1;
            ln_ab_ch[l*5+:5] <= 5'(ev.lch);
            ln_ab_tag[l*4+:4] <= 4'(ev.tag);
            ln_ab_resume[l*11+:11] <= 11'(ev.ptr);
          end
        endcase
      end
    end

    // grant reads at random, data two clocks after the grant
    gnt_roll[0] <= ($urandom_range(99) < grant_percent);
    gnt_roll[1] <= ($urandom_range(99) < grant_percent);
    dc_ready <= ($urandom_range(99) < ready_percent);
    rd_stage1_valid <= '0;
    for (int l = 0; l < 2; l++) begin
      if (ln_rd_gnt[l]) begin
        int ch;
        int step;
        ch   = l * 32 + int'(dc_rd_ch[l*5+:5]);
        step = int'(dc_rd_addr[l*8+:8]) * 4;
        rd_stage1_valid[l] <= 1'b1;
        rd_stage1_data[l*32+:32] <= sbuf[l][dc_rd_ch[l*5+:5]][dc_rd_addr[l*8+:8]];
        if (((step - free_ptr[ch] % RB_BUF_STEPS + RB_BUF_STEPS) % RB_BUF_STEPS) >= ring_diff(
                wr_ptr[ch], free_ptr[ch]
            ))
          fail($sformatf(
               "read of channel %0d step %0d outside [%0d, %0d)", ch, step, free_ptr[ch], wr_ptr[ch]
               ));
      end
    end
    ln_rd_valid <= rd_stage1_valid;
    ln_rd_data  <= rd_stage1_data;
  end
  assign ln_rd_gnt = dc_rd_req & gnt_roll;

  // check free pointers: forward, never past the write pointer
  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (rst_n && dc_free_valid[l]) begin
        int ch;
        int ptr;
        ch  = l * 32 + int'(dc_free_ch[l*5+:5]);
        ptr = int'(dc_free_ptr[l*11+:11]);
        if (free_frozen[ch]) fail($sformatf("free pointer of disabled channel %0d", ch));
        if (ring_diff(ptr, free_ptr[ch]) > RB_BUF_STEPS)
          fail($sformatf(
               "channel %0d free pointer moved back from %0d to %0d", ch, free_ptr[ch], ptr));
        if (ring_diff(wr_ptr[ch], ptr) > RB_BUF_STEPS)
          fail($sformatf(
               "channel %0d free pointer %0d passed write pointer %0d", ch, ptr, wr_ptr[ch]));
        free_ptr[ch] = ptr;
      end
    end
  end

  // check every beat against the expected message
  always @(posedge clk) begin
    if (rst_n && dc_st_valid) begin
      if (dc_st_id != RB_ST_ABORTED || dc_st_inc != 16'd1)
        fail($sformatf("statistics event id %0d inc %0d", dc_st_id, dc_st_inc));
      aborted_stats[dc_st_ch]++;
    end
    if (rst_n && dc_valid && dc_ready) begin
      int ch;
      ch = int'(dc_ch);
      if (dc_abort) begin
        int id;
        if (rx_beat != 0) fail("abort marker inside a message");
        if (!dc_first || !dc_last) fail("abort marker without first and last");
        if (dc_final) fail("abort marker with the final flag");
        if (dc_byte != 0 || dc_hard != 0 || dc_kept != 0 || dc_prev != 0 || dc_msg_idx != 0)
          fail("abort marker with non-zero fields");
        if (expect_q[ch].size() == 0) begin
          fail($sformatf("abort marker for channel %0d with no burst", ch));
        end else begin
          id = expect_q[ch].pop_front();
          if (!b_aborted[id]) fail($sformatf("abort marker for live burst %0d", id));
          if (int'(dc_tag) != b_tag[id])
            fail($sformatf("abort marker tag %0d, expected %0d", dc_tag, b_tag[id]));
          b_markers[id]++;
          b_done[id] = 1'b1;
          markers_seen[ch]++;
        end
      end else begin
        if (rx_beat == 0) begin
          if (!dc_first) fail("first beat without first flag");
          if (expect_q[ch].size() == 0) begin
            fail($sformatf("message for channel %0d with no burst", ch));
            rx_burst = -1;
          end else begin
            rx_burst = expect_q[ch][0];
            rx_msg   = b_sent[rx_burst];
            if (int'(dc_tag) != b_tag[rx_burst])
              fail($sformatf("channel %0d tag %0d, expected %0d", ch, dc_tag, b_tag[rx_burst]));
            if (int'(dc_msg_idx) != rx_msg)
              fail($sformatf("channel %0d message %0d, expected %0d", ch, dc_msg_idx, rx_msg));
            for (int j = 0; j < 6; j++) begin
              bit expected;
              expected = (rx_msg == 0) ? 1'b0 : b_dec[rx_burst][rx_msg*RB_CHUNK-1-j];
              if (dc_prev[j] !== expected) begin
                fail($sformatf("burst %0d message %0d previous bit %0d", rx_burst, rx_msg, j));
                break;
              end
            end
          end
        end else if (dc_first) begin
          fail("first flag inside a message");
        end
        if (rx_burst >= 0) begin
          logic [ 7:0] byte_expected;
          logic [15:0] hard_expected;
          logic [15:0] kept_expected;
          for (int j = 0; j < 8; j++) begin
            int t;
            t = rx_msg * RB_CHUNK + rx_beat * 8 + j;
            byte_expected[7-j] = b_dec[rx_burst][t];
            hard_expected[2*j] = b_soft[rx_burst][t][3];
            hard_expected[2*j+1] = b_soft[rx_burst][t][7];
            kept_expected[2*j] = (b_soft[rx_burst][t][3:0] != 0);
            kept_expected[2*j+1] = (b_soft[rx_burst][t][7:4] != 0);
          end
          if (dc_byte !== byte_expected)
            fail($sformatf(
                 "burst %0d message %0d byte %0d: %02x, expected %02x",
                 rx_burst,
                 rx_msg,
                 rx_beat,
                 dc_byte,
                 byte_expected
                 ));
          if (dc_hard !== hard_expected || dc_kept !== kept_expected)
            fail($sformatf("burst %0d message %0d beat %0d hard/kept", rx_burst, rx_msg, rx_beat));
          if (int'(dc_ch) != b_ch[rx_burst]) fail("channel changed inside a message");
          if (dc_final != (rx_msg == b_count[rx_burst] - 1))
            fail($sformatf(
                 "burst %0d message %0d beat %0d: final flag %0b",
                 rx_burst,
                 rx_msg,
                 rx_beat,
                 dc_final
                 ));
        end
        if (dc_last != (rx_beat == 31)) fail($sformatf("last flag on beat %0d", rx_beat));
        if (dc_last && rx_burst >= 0 && dc_killed != b_killed[rx_burst])
          fail($sformatf(
               "burst %0d message %0d: killed mark %0b, expected %0b",
               rx_burst,
               rx_msg,
               dc_killed,
               b_killed[rx_burst]
               ));
        if (rx_beat == 31) begin
          rx_beat = 0;
          messages_seen++;
          if (rx_burst >= 0) begin
            b_sent[rx_burst]++;
            if (b_sent[rx_burst] == b_count[rx_burst]) begin
              if (b_aborted[rx_burst]) fail($sformatf("aborted burst %0d completed", rx_burst));
              void'(expect_q[ch].pop_front());
              b_done[rx_burst] = 1'b1;
            end
          end
        end else begin
          rx_beat++;
        end
      end
    end
  end

  // time the chunks the ACS takes while the scheduler has a backlog
  always @(posedge clk) begin
    if (rst_n && u_dut.ac_wait_bank) interlock_waits_phase++;
    if (rst_n && u_dut.ac_take) begin
      if (measure && (last_take >= 0) && last_take_nonfinal && last_take_backlog) begin
        int gap;
        gap = int'(clocks) - last_take;
        chunk_samples++;
        chunk_clocks_sum += gap;
        if (gap > chunk_clocks_max) chunk_clocks_max = gap;
      end
      last_take = int'(clocks);
      last_take_nonfinal = !u_dut.ac_final;
      last_take_backlog = (u_dut.sc_fill_count != 0) || (u_dut.sc_end_count != 0);
    end
  end

  // wait until nothing is left in the decoder or the lane queues
  task automatic drain();
    int waited;
    waited = 0;
    repeat (20) @(posedge clk);
    while ((dc_busy != 0) || (lane_q[0].size() != 0) || (lane_q[1].size() != 0) || dc_valid) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_CLOCKS) begin
        fail($sformatf("no drain, busy %016x", dc_busy));
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // end a phase: everything expected arrived and nothing is still in flight
  task automatic end_phase(input bit no_interlock);
    drain();
    for (int c = 0; c < 64; c++) begin
      if (expect_q[c].size() != 0)
        fail($sformatf("channel %0d still expects %0d bursts", c, expect_q[c].size()));
      if (aborted_stats[c] != markers_seen[c])
        fail($sformatf(
             "channel %0d: %0d ABORTED events for %0d markers", c, aborted_stats[c], markers_seen[c]
             ));
    end
    if (u_dut.sc_fill_count != 0 || u_dut.sc_end_count != 0) fail("tickets left in a queue");
    $display("[%0d] %s: done, %0d messages so far, interlock waits %0d", clocks, phase,
             messages_seen, interlock_waits_phase);
    if (no_interlock && interlock_waits_phase != 0)
      fail($sformatf(
           "interlock waited %0d clocks without output back-pressure", interlock_waits_phase));
    interlock_waits += interlock_waits_phase;
    interlock_waits_phase = 0;
  endtask

  // check that a burst ended as expected
  task automatic expect_end(input int id, input int free_expected);
    if (!b_done[id]) fail($sformatf("burst %0d did not finish", id));
    if (b_aborted[id] && b_markers[id] != 1)
      fail($sformatf("aborted burst %0d has %0d markers", id, b_markers[id]));
    if (free_expected >= 0 && free_ptr[b_ch[id]] != free_expected)
      fail($sformatf(
           "channel %0d free pointer %0d, expected %0d", b_ch[id], free_ptr[b_ch[id]], free_expected
           ));
  endtask

  function automatic int burst_end_free(input int id);
    return (b_start[id] + b_count[id] * RB_CHUNK + RB_TAIL + 2) % RING;
  endfunction

  // disable a channel, then start it again with fresh pointers
  task automatic restart_channel(input int ch, input int off_clocks);
    rg_ch_enable[ch] <= 1'b0;

    // a free pointer computed before the disable may still leave in the next clock
    @(posedge clk);
    free_frozen[ch] <= 1'b1;
    repeat (off_clocks) @(posedge clk);
    rg_ch_enable[ch] <= 1'b1;
    rg_ch_start[ch]  <= 1'b1;
    @(posedge clk);
    rg_ch_start[ch] <= 1'b0;
    wr_ptr[ch]   = 0;
    free_ptr[ch] = 0;
    free_frozen[ch] <= 1'b0;
  endtask

  // phase 1: non-final, final and non-final chunks back to back on three channels
  task automatic phase_back_to_back();
    int a, b, c;
    phase = "back-to-back chunks";
    $display("[%0d] %s", clocks, phase);
    a = new_burst(3, 2, SOFT_STRONG, 0);
    b = new_burst(40, 1, SOFT_STRONG, 0);
    c = new_burst(17, 2, SOFT_STRONG, 0);
    load_burst(a);
    load_burst(b);
    load_burst(c);
    ticket(a, 0);
    repeat (3) @(posedge clk);
    ticket(b, 0);
    ticket(c, 0);
    repeat (400) @(posedge clk);
    ticket(a, 1);
    ticket(c, 1);
    end_phase(1'b1);
    expect_end(a, burst_end_free(a));
    expect_end(b, burst_end_free(b));
    expect_end(c, burst_end_free(c));
  endtask

  // phase 2: two channels' chunks alternate, so each chunk restores saved metrics
  task automatic phase_restore();
    int a, b;
    phase = "path-metric save and restore";
    $display("[%0d] %s", clocks, phase);
    a = new_burst(1, 3, SOFT_NOISY, 0);
    b = new_burst(33, 3, SOFT_NOISY, 0);
    load_burst(a);
    load_burst(b);
    for (int k = 0; k < 3; k++) begin
      ticket(a, k);
      ticket(b, k);
    end
    end_phase(1'b1);
    expect_end(a, burst_end_free(a));
    expect_end(b, burst_end_free(b));
  endtask

  // phase 3: the longest rate-1/2 burst with strong soft values wraps the metrics
  task automatic phase_long_burst();
    int a;
    phase = "2,054-step burst";
    $display("[%0d] %s", clocks, phase);
    a = new_burst(10, 8, SOFT_STRONG, 0);
    stream_burst(a, 0);
    end_phase(1'b1);
    expect_end(a, burst_end_free(a));
  endtask

  // phase 4 and later: bursts on several channels at once
  task automatic phase_many(input string name, input int channels, input int mode, input int flips,
                            input int bursts_each, input bit timed);
    int ids[$];
    phase = name;
    $display("[%0d] %s", clocks, phase);
    measure = timed;
    for (int i = 0; i < channels; i++) begin
      int ch;
      ch = (i * 37 + 5) % 64;
      fork
        automatic int fch = ch;
        begin
          for (int n = 0; n < bursts_each; n++) begin
            int id;
            id = new_burst(fch, $urandom_range(RB_MAX_MSGS, 1), mode, flips);
            ids.push_back(id);
            stream_burst(id, $urandom_range(3));
            repeat ($urandom_range(40)) @(posedge clk);
          end
        end
      join_none
    end
    wait fork;
    end_phase(ready_percent == 100);
    foreach (ids[i]) expect_end(ids[i], -1);
    measure = 1'b0;
  endtask

  // phase: abort of a burst whose tickets wait in the queue behind a stalled output
  task automatic phase_abort();
    int a, b, c, d;
    int resume;
    phase = "abort with tickets queued";
    $display("[%0d] %s", clocks, phase);
    ready_percent = 0;
    a = new_burst(20, 3, SOFT_STRONG, 0);
    b = new_burst(52, 3, SOFT_STRONG, 0);
    load_burst(a);
    load_burst(b);
    for (int k = 0; k < 3; k++) begin
      ticket(a, k);
      ticket(b, k);
    end
    repeat (3000) @(posedge clk);

    // channel 7 gets two chunks ready, then overflows
    c = new_burst(7, 3, SOFT_STRONG, 0);
    load_burst(c);
    ticket(c, 0);
    ticket(c, 1);
    repeat (50) @(posedge clk);
    if (u_dut.sc_pend[7*9+:9] != 2) fail("channel 7 tickets are not waiting");
    resume = wr_ptr[7];
    b_aborted[c] = 1'b1;
    post(7, EV_AB, b_tag[c], resume, 0, 1'b0);
    repeat (50) @(posedge clk);
    ready_percent = 60;

    // a second channel aborts while one of its chunks is already in flight
    d = new_burst(45, 3, SOFT_STRONG, 0);
    load_burst(d);
    ticket(d, 0);
    ticket(d, 1);
    wait (u_dut.u_acs.feed_active_q && u_dut.u_acs.feed_ch_q == 6'd45);
    b_aborted[d] = 1'b1;
    post(45, EV_AB, b_tag[d], wr_ptr[45], 0, 1'b0);
    end_phase(1'b0);
    ready_percent = 100;
    expect_end(a, burst_end_free(a));
    expect_end(b, burst_end_free(b));
    expect_end(c, resume);
    expect_end(d, wr_ptr[45]);
    if (b_sent[c] != 0) fail($sformatf("aborted burst %0d sent %0d messages", c, b_sent[c]));
    $display("[%0d] %s: burst on channel 45 sent %0d message(s) before its marker", clocks, phase,
             b_sent[d]);
  endtask

  // phase: disable a channel while its chunk is in the ACS
  task automatic phase_disable(input int count);
    int a, b;
    phase = $sformatf("disable with chunk in the ACS, %0d message(s)", count);
    $display("[%0d] %s", clocks, phase);
    a = new_burst(60, count, SOFT_STRONG, 0);
    load_burst(a);
    for (int k = 0; k < count; k++) ticket(a, k);
    wait (u_dut.u_acs.feed_active_q && u_dut.u_acs.feed_ch_q == 6'd60);
    repeat (20) @(posedge clk);
    b_aborted[a] = 1'b1;
    restart_channel(60, 30);
    repeat (2000) @(posedge clk);
    if (b_sent[a] != 0) fail($sformatf("disabled burst %0d sent %0d messages", a, b_sent[a]));
    b = new_burst(60, 2, SOFT_STRONG, 0);
    stream_burst(b, 0);
    end_phase(1'b1);
    expect_end(a, -1);
    expect_end(b, burst_end_free(b));
  endtask

  // phase: disable and enable a channel while its message is held at the output
  task automatic phase_disable_waiting(input int ready_after);
    int a;
    phase = $sformatf("disable and enable with a message held at the output, %0d%% ready after",
                      ready_after);
    $display("[%0d] %s", clocks, phase);
    ready_percent = 0;
    a = new_burst(50, 1, SOFT_STRONG, 0);
    load_burst(a);
    ticket(a, 0);
    wait (dc_valid && dc_ch == 6'd50);
    repeat (5) @(posedge clk);
    b_killed[a] = 1'b1;
    restart_channel(50, 1);
    ready_percent = ready_after;
    end_phase(1'b0);
    ready_percent = 100;
    expect_end(a, -1);
    if (b_sent[a] != 1) fail($sformatf("killed burst %0d sent %0d messages", a, b_sent[a]));
  endtask

  // phase: reset in the middle of traffic, then a descriptor in the first clock after it
  task automatic phase_reset();
    int a;
    phase = "reset in traffic";
    $display("[%0d] %s", clocks, phase);
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int fch = 2 + i * 19;
        begin
          int id;
          id = new_burst(fch, 4, SOFT_STRONG, 0);
          stream_burst(id, 1);
        end
      join_none
    end
    repeat (1500) @(posedge clk);
    disable fork;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);

    // the block and its lanes start again from nothing
    lane_q[0].delete();
    lane_q[1].delete();
    for (int c = 0; c < 64; c++) begin
      while (expect_q[c].size() != 0) b_done[expect_q[c].pop_front()] = 1'b1;
      wr_ptr[c]   = 0;
      free_ptr[c] = 0;
    end
    rx_beat  = 0;
    rx_burst = -1;
    repeat (3) @(posedge clk);
    a = new_burst(21, 2, SOFT_STRONG, 0);
    begin_burst(a);
    release_reset = 1'b1;
    @(posedge clk);
    @(posedge clk);
    for (int t = 0; t < 2 * RB_CHUNK + RB_TAIL; t += 4) write_word(a, t);
    ticket(a, 0);
    ticket(a, 1);
    end_phase(1'b1);
    expect_end(a, burst_end_free(a));
  endtask

  // nothing leaves the block while it is in reset
  always @(posedge clk) begin
    if (!rst_n && clocks > 2 && (dc_valid || dc_rd_req != 0 || dc_free_valid != 0 || dc_st_valid
        || dc_busy != 0))
      fail("output active in reset");
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    for (int c = 0; c < 64; c++) begin
      wr_ptr[c] = 0;
      free_ptr[c] = 0;
      next_tag[c] = $urandom_range(15);
      free_frozen[c] = 1'b0;
      aborted_stats[c] = 0;
      markers_seen[c] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    rg_ch_enable <= '1;
    repeat (5) @(posedge clk);

    phase_back_to_back();
    phase_restore();
    phase_long_burst();
    phase_many("interleaved channels", 12, SOFT_STRONG, 0, 2, 1'b1);
    phase_many("erasures and flipped signs", 8, SOFT_NOISY, 3, 2, 1'b0);
    phase_many("heavy noise against the reference", 6, SOFT_HEAVY, 0, 2, 1'b0);
    ready_percent = 40;
    phase_many("output back-pressure", 10, SOFT_NOISY, 1, 2, 1'b0);
    ready_percent = 100;
    phase_abort();
    phase_disable(2);
    phase_disable(1);
    phase_disable_waiting(100);
    phase_disable_waiting(30);
    phase_reset();

    $display("clocks per non-final chunk with a backlog: max %0d, mean %0.1f over %0d chunks",
             chunk_clocks_max,
             (chunk_samples == 0) ? 0.0 : real'(chunk_clocks_sum) / real'(chunk_samples),
             chunk_samples);
    $display("interlock waits: %0d clocks, all under output back-pressure", interlock_waits);
    if (chunk_samples == 0) fail("no chunk timing measured");
    if (chunk_clocks_max > CHUNK_BUDGET)
      fail($sformatf("non-final chunk took %0d clocks, budget %0d", chunk_clocks_max, CHUNK_BUDGET
           ));
    $display("%0d messages checked, %0d clocks", messages_seen, clocks);
    if (failures == 0) $display("PASS rb_dec");
    else $fatal(1, "FAIL rb_dec: %0d failures", failures);
    $finish;
  end

endmodule
