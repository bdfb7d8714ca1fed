// Ring admission
module rb_rec_adm #(
    parameter CHANNELS = 64,
    parameter CH_W = 6,
    parameter TAG_W = 4,
    parameter IDX_W = 3,
    parameter RING_W = 16,
    parameter OUT_W = 3,
    parameter PEND_W = 2,
    parameter QUEUE_DEPTH = 2,
    parameter REC_W = 512
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [        CHANNELS-1:0] rg_ch_enable_i,
    input  wire [          RING_W-1:0] rg_ring_size_i,
    input  wire [          RING_W-1:0] rg_ring_cons_i,
    input  wire                        rg_ring_start_i,
    input  wire                        running_i,
    input  wire                        stop_proc_i,
    input  wire                        stopped_i,
    input  wire [          RING_W-1:0] prod_i,
    input  wire                        publish_i,
    input  wire [           OUT_W-1:0] outstanding_i,
    input  wire                        pa_valid_i,
    output wire                        pa_ready_o,
    input  wire                        pa_abort_i,
    input  wire                        pa_killed_i,
    input  wire                        pa_final_i,
    input  wire [            CH_W-1:0] pa_ch_i,
    input  wire [           TAG_W-1:0] pa_tag_i,
    input  wire [           IDX_W-1:0] pa_msg_idx_i,
    input  wire [           IDX_W-1:0] pa_count_i,
    input  wire [                 1:0] pa_rate_i,
    input  wire                        pa_spare_i,
    input  wire [               255:0] pa_bits_i,
    input  wire                        pa_crc_ok_i,
    input  wire [                31:0] pa_crc_value_i,
    input  wire [                15:0] pa_bit_errors_i,
    input  wire                        pa_lock_i,
    input  wire                        pa_alarm_i,
    input  wire [                63:0] pa_time_i,
    input  wire [                15:0] pa_freq_i,
    input  wire [                15:0] pa_snr_i,
    input  wire [                15:0] pa_bseq_i,
    input  wire                        q_full_i,
    input  wire                        q_discard_i,
    input  wire [     QUEUE_DEPTH-1:0] q_entry_live_i,
    input  wire [QUEUE_DEPTH*CH_W-1:0] q_entry_ch_i,
    input  wire [     QUEUE_DEPTH-1:0] q_entry_last_i,
    input  wire [     QUEUE_DEPTH-1:0] q_entry_cut_i,
    output wire                        push_o,
    output wire [            CH_W-1:0] push_ch_o,
    output wire                        push_last_o,
    output wire [           REC_W-1:0] push_record_o,
    output wire [ CHANNELS*PEND_W-1:0] drop_add_o,
    output wire [ CHANNELS*PEND_W-1:0] abort_add_o,
    output wire [          RING_W-1:0] reserved_o,
    output wire [        CHANNELS-1:0] busy_o
);

  localparam REM_W = IDX_W + 1;
  localparam SUM_W = RING_W + 2;
  localparam SEQ_W = 32;

  // ring stage register
  reg                           alive_q;
  reg                           in_valid_q;
  reg                           in_killed_q;
  reg                           in_abort_q;
  reg                           in_final_q;
  reg     [           CH_W-1:0] in_ch_q;
  reg     [          TAG_W-1:0] in_tag_q;
  reg     [          IDX_W-1:0] in_idx_q;
  reg     [          IDX_W-1:0] in_count_q;
  reg     [                1:0] in_rate_q;
  reg                           in_spare_q;
  reg     [              255:0] in_bits_q;
  reg                           in_crc_ok_q;
  reg     [               31:0] in_crc_value_q;
  reg     [               15:0] in_bit_errors_q;
  reg                           in_lock_q;
  reg                           in_alarm_q;
  reg     [               63:0] in_time_q;
  reg     [               15:0] in_freq_q;
  reg     [               15:0] in_snr_q;
  reg     [               15:0] in_bseq_q;

  // burst table and ring accounting
  reg     [ CHANNELS*TAG_W-1:0] tag_q;
  reg     [ CHANNELS*REM_W-1:0] rem_q;
  reg     [         RING_W-1:0] reserved_q;
  reg     [         RING_W-1:0] cons_q;

  wire                          in_fire;
  wire    [          TAG_W-1:0] cur_tag;
  wire    [          REM_W-1:0] cur_rem;
  wire                          tag_hit;
  wire                          ch_on;
  wire                          is_first;
  wire                          is_abort;
  wire                          is_last;
  wire                          cut;
  wire                          settle;
  wire    [          REM_W-1:0] msg_total;
  wire    [          SUM_W-1:0] demand;
  wire    [          SUM_W-1:0] limit_wrap;
  wire                          prod_ahead;
  wire                          space_ok;
  wire                          size_ok;
  wire                          admit;
  wire                          refuse;
  wire                          follow;
  wire                          returning;
  wire    [          REM_W-1:0] return_count;
  wire    [                1:0] retire_count;
  wire    [         RING_W-1:0] reserved_base;
  wire    [         RING_W-1:0] reserved_admit;
  reg     [         RING_W-1:0] reserved_next;
  wire    [         RING_W-1:0] reserved_stop;
  reg     [CHANNELS*PEND_W-1:0] drop_add;
  reg     [CHANNELS*PEND_W-1:0] abort_add;
  reg     [       CHANNELS-1:0] busy;
  integer                       c;
  integer                       e;

  assign in_fire = in_valid_q && !stop_proc_i && !q_full_i;

  // Take an item whenever the stage is free or moves on. A record that waits here while its
  // channel is disabled stays discarded even if the channel is enabled again before it moves,
  // and so does one that the parity unit marks for a disable since the decoder passed it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q     <= 1'b0;
      in_valid_q  <= 1'b0;
      in_killed_q <= 1'b0;
      in_abort_q  <= 1'b0;
      in_final_q  <= 1'b0;
      in_ch_q     <= {CH_W{1'b0}};
      in_tag_q    <= {TAG_W{1'b0}};
      in_idx_q    <= {IDX_W{1'b0}};
      in_count_q  <= {IDX_W{1'b0}};
    end else begin
      alive_q <= 1'b1;
      if (pa_valid_i && pa_ready_o) begin
        in_valid_q  <= 1'b1;
        in_killed_q <= pa_killed_i;
        in_abort_q  <= pa_abort_i;
        in_final_q  <= pa_final_i;
        in_ch_q    <= pa_ch_i;
        in_tag_q   <= pa_tag_i;
        in_idx_q   <= pa_msg_idx_i;
        in_count_q <= pa_count_i;
      end else if (in_fire) begin
        in_valid_q <= 1'b0;
      end else if (!rg_ch_enable_i[in_ch_q]) begin
        in_killed_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pa_valid_i && pa_ready_o) begin
      in_rate_q       <= pa_rate_i;
      in_spare_q      <= pa_spare_i;
      in_bits_q       <= pa_bits_i;
      in_crc_ok_q     <= pa_crc_ok_i;
      in_crc_value_q  <= pa_crc_value_i;
      in_bit_errors_q <= pa_bit_errors_i;
      in_lock_q       <= pa_lock_i;
      in_alarm_q      <= pa_alarm_i;
      in_time_q       <= pa_time_i;
      in_freq_q       <= pa_freq_i;
      in_snr_q        <= pa_snr_i;
      in_bseq_q       <= pa_bseq_i;
    end
  end

  assign pa_ready_o = alive_q && (!in_valid_q || in_fire);

  // look up the channel's burst
  assign cur_tag = tag_q[in_ch_q*TAG_W+:TAG_W];
  assign cur_rem = rem_q[in_ch_q*REM_W+:REM_W];
  assign tag_hit = (cur_tag == in_tag_q);
  assign ch_on = rg_ch_enable_i[in_ch_q] && !in_killed_q;
  assign is_abort = in_abort_q;
  assign is_first = !in_abort_q && (in_idx_q == {IDX_W{1'b0}});
  assign is_last = !in_abort_q && in_final_q;
  assign msg_total = {1'b0, in_count_q} + 1'b1;

  // Test free space as prod + reserved + count < cons (+ size when prod is not behind cons),
  // which avoids forming the unread count and its wrap in series with the compare.
  assign demand = {2'b00, prod_i} + {2'b00, reserved_q} + {{(SUM_W - REM_W) {1'b0}}, msg_total};
  assign limit_wrap = {2'b00, rg_ring_size_i} + {2'b00, cons_q};
  assign prod_ahead = (prod_i >= cons_q);
  assign space_ok = prod_ahead ? (demand < limit_wrap) : (demand < {2'b00, cons_q});
  assign size_ok = (rg_ring_size_i >= 2);

  // decide the item
  assign admit = is_first && ch_on && running_i && size_ok && space_ok;
  assign refuse = is_first && ch_on && !admit;
  assign follow = !in_abort_q && !is_first && tag_hit && (cur_rem != {REM_W{1'b0}}) && ch_on;

  // A record cut by a disable returns what its burst still holds. The decoder sends no abort
  // marker once a burst's last message has left it, so a cut last record counts ABORTED here.
  // The last flag comes from the decoder, because a start clears the count of a message that
  // is still in the parity unit.
  assign cut = !in_abort_q && !ch_on;
  assign settle = cut && is_last;
  assign returning = is_first || ((is_abort || cut) && tag_hit);
  assign return_count = returning ? cur_rem : {REM_W{1'b0}};

  // update the burst table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= {(CHANNELS * TAG_W) {1'b0}};
      rem_q <= {(CHANNELS * REM_W) {1'b0}};
    end else if (stop_proc_i) begin
      rem_q <= {(CHANNELS * REM_W) {1'b0}};
    end else if (in_fire) begin
      if (is_first) begin
        tag_q[in_ch_q*TAG_W+:TAG_W] <= in_tag_q;
        rem_q[in_ch_q*REM_W+:REM_W] <= admit ? msg_total - 1'b1 : {REM_W{1'b0}};
      end else if (returning) begin
        rem_q[in_ch_q*REM_W+:REM_W] <= {REM_W{1'b0}};
      end else if (follow) begin
        rem_q[in_ch_q*REM_W+:REM_W] <= cur_rem - 1'b1;
      end
    end
  end

  // account reservations, computing both outcomes ahead of the admission result
  assign retire_count = {1'b0, publish_i} + {1'b0, q_discard_i};
  assign reserved_base = reserved_q - {{(RING_W - 2) {1'b0}}, retire_count}
      - {{(RING_W - REM_W) {1'b0}}, in_fire ? return_count : {REM_W{1'b0}}};
  assign reserved_admit = reserved_base + {{(RING_W - REM_W) {1'b0}}, msg_total};
  assign reserved_stop = stopped_i ? {RING_W{1'b0}} :
      {{(RING_W - OUT_W) {1'b0}}, outstanding_i} - {{(RING_W - 1) {1'b0}}, publish_i};

  always @(*) begin
    if (stop_proc_i) begin
      reserved_next = reserved_stop;
    end else if (in_fire && admit) begin
      reserved_next = reserved_admit;
    end else begin
      reserved_next = reserved_base;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {RING_W{1'b0}};
      cons_q     <= {RING_W{1'b0}};
    end else begin
      reserved_q <= reserved_next;
      // Clear the copy with the restart, as the register itself clears, so that a first record
      // in the next clock is tested against the new ring.
      if (rg_ring_start_i) begin
        cons_q <= {RING_W{1'b0}};
      end else begin
        cons_q <= rg_ring_cons_i;
      end
    end
  end

  // count refused bursts, and at a stop every burst that loses a record
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      drop_add[c*PEND_W+:PEND_W] = {PEND_W{1'b0}};
      if (stop_proc_i) begin
        if (rem_q[c*REM_W+:REM_W] != {REM_W{1'b0}}) begin
          drop_add[c*PEND_W+:PEND_W] = drop_add[c*PEND_W+:PEND_W] + 1'b1;
        end
        for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
          if (q_entry_live_i[e] && q_entry_last_i[e] &&
              (q_entry_ch_i[e*CH_W+:CH_W] == c[CH_W-1:0])) begin
            drop_add[c*PEND_W+:PEND_W] = drop_add[c*PEND_W+:PEND_W] + 1'b1;
          end
        end
      end else if (in_fire && refuse && (in_ch_q == c[CH_W-1:0])) begin
        drop_add[c*PEND_W+:PEND_W] = {{(PEND_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // count bursts whose last record is cut, here or in the queue
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      abort_add[c*PEND_W+:PEND_W] = {PEND_W{1'b0}};
      if (in_fire && settle && (in_ch_q == c[CH_W-1:0])) begin
        abort_add[c*PEND_W+:PEND_W] = {{(PEND_W - 1) {1'b0}}, 1'b1};
      end
      for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
        if (q_entry_cut_i[e] && (q_entry_ch_i[e*CH_W+:CH_W] == c[CH_W-1:0])) begin
          abort_add[c*PEND_W+:PEND_W] = abort_add[c*PEND_W+:PEND_W] + 1'b1;
        end
      end
    end
  end

  // mark the channel held in the stage
  always @(*) begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      busy[c] = in_valid_q && (in_ch_q == c[CH_W-1:0]);
    end
  end

  // build the record image, the sequence number is filled in at launch
  rb_rec_build u_build (
      .ch_i        (in_ch_q),
      .rate_i      (in_rate_q),
      .msg_idx_i   (in_idx_q),
      .count_i     (in_count_q),
      .spare_i     (in_spare_q),
      .bits_i      (in_bits_q),
      .crc_ok_i    (in_crc_ok_q),
      .crc_value_i (in_crc_value_q),
      .bit_errors_i(in_bit_errors_q),
      .lock_i      (in_lock_q),
      .alarm_i     (in_alarm_q),
      .time_i      (in_time_q),
      .freq_i      (in_freq_q),
      .snr_i       (in_snr_q),
      .bseq_i      (in_bseq_q),
      .seq_i       ({SEQ_W{1'b0}}),
      .record_o    (push_record_o)
  );

  assign push_o      = in_fire && (admit || follow);
  assign push_ch_o   = in_ch_q;
  assign push_last_o = admit ? (msg_total == 1) : (cur_rem == 1);
  assign drop_add_o  = drop_add;
  assign abort_add_o = abort_add;
  assign reserved_o  = reserved_q;
  assign busy_o      = busy;

endmodule
