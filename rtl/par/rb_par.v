// Parity and integrity
module rb_par (
    input wire clk,
    input wire rst_n,
    input wire [63:0] rg_ch_enable_i,
    input wire [63:0] rg_ch_start_i,
    input wire [1023:0] rg_ch_alarm_i,
    input wire [63:0] rg_alarm_i,
    input wire [31:0] rg_crc_poly_i,
    input wire [5:0] rg_crc_degree_i,
    input wire rg_crc_reflect_i,
    input wire [31:0] rg_crc_init_i,
    input wire [31:0] rg_crc_xorout_i,
    input wire [1:0] ln_bi_valid_i,
    input wire [9:0] ln_bi_ch_i,
    input wire [7:0] ln_bi_tag_i,
    input wire [127:0] ln_bi_time_i,
    input wire [31:0] ln_bi_freq_i,
    input wire [31:0] ln_bi_snr_i,
    input wire [1:0] ln_bi_lock_i,
    input wire [1:0] ln_bi_spare_i,
    input wire [3:0] ln_bi_rate_i,
    input wire [5:0] ln_bi_count_i,
    input wire [31:0] ln_bi_bseq_i,
    input wire dc_valid_i,
    output wire dc_ready_o,
    input wire dc_first_i,
    input wire dc_last_i,
    input wire dc_abort_i,
    input wire dc_killed_i,
    input wire dc_final_i,
    input wire [5:0] dc_ch_i,
    input wire [3:0] dc_tag_i,
    input wire [2:0] dc_msg_idx_i,
    input wire [7:0] dc_byte_i,
    input wire [15:0] dc_hard_i,
    input wire [15:0] dc_kept_i,
    input wire [5:0] dc_prev_i,
    output wire pa_valid_o,
    input wire pa_ready_i,
    output wire pa_abort_o,
    output wire pa_killed_o,
    output wire pa_final_o,
    output wire [5:0] pa_ch_o,
    output wire [3:0] pa_tag_o,
    output wire [2:0] pa_msg_idx_o,
    output wire [2:0] pa_count_o,
    output wire [1:0] pa_rate_o,
    output wire pa_spare_o,
    output wire [255:0] pa_bits_o,
    output wire pa_crc_ok_o,
    output wire [31:0] pa_crc_value_o,
    output wire [15:0] pa_bit_errors_o,
    output wire pa_lock_o,
    output wire pa_alarm_o,
    output wire [63:0] pa_time_o,
    output wire [15:0] pa_freq_o,
    output wire [15:0] pa_snr_o,
    output wire [15:0] pa_bseq_o,
    output wire pa_alarm_set_o,
    output wire [5:0] pa_alarm_ch_o,
    output wire [2:0] pa_st_valid_o,
    output wire [17:0] pa_st_ch_o,
    output wire [11:0] pa_st_id_o,
    output wire [47:0] pa_st_inc_o,
    output wire [63:0] pa_busy_o
);

  `include "rb_defs.vh"

  localparam OUT_DEPTH = 2;
  localparam HELD_W = $clog2(OUT_DEPTH + 1);
  localparam BUSY_W = $clog2(OUT_DEPTH + 2);
  localparam CRC_W = 32;
  localparam COUNT_W = 3;
  localparam RATE_W = 2;
  localparam BYTE_W = 8;
  localparam CODE_W = 16;
  localparam PREV_W = 6;
  localparam ST_PORTS = 3;

  // output item
  localparam ITEM_BSEQ = 0;
  localparam ITEM_SNR = ITEM_BSEQ + RB_BSEQ_W;
  localparam ITEM_FREQ = ITEM_SNR + RB_SNR_W;
  localparam ITEM_TIME = ITEM_FREQ + RB_FREQ_W;
  localparam ITEM_ALARM = ITEM_TIME + RB_TIME_W;
  localparam ITEM_LOCK = ITEM_ALARM + 1;
  localparam ITEM_BERR = ITEM_LOCK + 1;
  localparam ITEM_VALUE = ITEM_BERR + RB_BERR_W;
  localparam ITEM_OK = ITEM_VALUE + CRC_W;
  localparam ITEM_BITS = ITEM_OK + 1;
  localparam ITEM_SPARE = ITEM_BITS + RB_MSG_BITS;
  localparam ITEM_RATE = ITEM_SPARE + 1;
  localparam ITEM_COUNT = ITEM_RATE + RATE_W;
  localparam ITEM_IDX = ITEM_COUNT + COUNT_W;
  localparam ITEM_TAG = ITEM_IDX + RB_MSG_IDX_W;
  localparam ITEM_CH = ITEM_TAG + RB_TAG_W;
  localparam ITEM_FINAL = ITEM_CH + RB_CH_W;
  localparam ITEM_ABORT = ITEM_FINAL + 1;
  localparam ITEM_W = ITEM_ABORT + 1;

  // Every beat that ends an item (a message's last beat or an abort marker)
  // holds an output slot from its acceptance until the item leaves, so
  // dc_ready_o can be a flop and the pipeline never stalls.
  reg [HELD_W-1:0] held_q;
  reg ready_q;
  wire accept = dc_valid_i && ready_q;
  wire item_in = accept && (dc_last_i || dc_abort_i);
  wire item_out = pa_valid_o && pa_ready_i;
  wire [HELD_W-1:0] held_next = held_q + {{(HELD_W - 1) {1'b0}}, item_in} -
      {{(HELD_W - 1) {1'b0}}, item_out};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= {HELD_W{1'b0}};
      ready_q <= 1'b0;
    end else begin
      held_q  <= held_next;
      ready_q <= held_next < OUT_DEPTH;
    end
  end

  assign dc_ready_o = ready_q;

  // input stage
  reg                    in_valid_q;
  reg                    in_first_q;
  reg                    in_last_q;
  reg                    in_abort_q;
  reg                    in_killed_q;
  reg                    in_final_q;
  reg [     RB_CH_W-1:0] in_ch_q;
  reg [    RB_TAG_W-1:0] in_tag_q;
  reg [RB_MSG_IDX_W-1:0] in_idx_q;
  reg [      BYTE_W-1:0] in_byte_q;
  reg [      CODE_W-1:0] in_hard_q;
  reg [      CODE_W-1:0] in_kept_q;
  reg [      PREV_W-1:0] in_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_abort_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
      if (accept) begin
        in_first_q <= dc_first_i;
        in_last_q  <= dc_last_i;
        in_abort_q <= dc_abort_i;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_killed_q <= dc_killed_i || !rg_ch_enable_i[dc_ch_i];
      in_final_q <= dc_final_i && !dc_abort_i;
      in_ch_q <= dc_ch_i;
      in_tag_q <= dc_tag_i;
      in_idx_q <= dc_msg_idx_i;
      in_byte_q <= dc_byte_i;
      in_hard_q <= dc_hard_i;
      in_kept_q <= dc_kept_i;
      in_prev_q <= dc_prev_i;
    end
  end

  wire             in_beat = in_valid_q && !in_abort_q;
  wire             in_end = in_valid_q && (in_last_q || in_abort_q);

  // CRC check, result four clocks after the last beat is accepted
  // The bound checker reads crc_valid, info_found and out_count, so they are
  // waived for the RTL-only lint.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRC_W-1:0] crc_value;
  wire             crc_ok;

  rb_par_crc u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_poly_i   (rg_crc_poly_i),
      .cfg_degree_i (rg_crc_degree_i),
      .cfg_reflect_i(rg_crc_reflect_i),
      .cfg_init_i   (rg_crc_init_i),
      .cfg_xorout_i (rg_crc_xorout_i),
      .in_valid_i   (accept && !dc_abort_i),
      .in_first_i   (dc_first_i),
      .in_last_i    (dc_last_i),
      .in_byte_i    (dc_byte_i),
      .crc_valid_o  (crc_valid),
      .crc_value_o  (crc_value),
      .crc_ok_o     (crc_ok)
  );

  // channel bit errors, total two clocks after the input stage
  wire                 errors_valid;
  wire [RB_BERR_W-1:0] errors;

  rb_par_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_i  (in_beat),
      .beat_first_i  (in_first_q),
      .beat_last_i   (in_last_q),
      .beat_bits_i   (in_byte_q),
      .beat_hard_i   (in_hard_q),
      .beat_kept_i   (in_kept_q),
      .beat_prev_i   (in_prev_q),
      .errors_valid_o(errors_valid),
      .errors_o      (errors)
  );

  // burst information, looked up on the last beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 info_found;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RB_TIME_W-1:0] info_time;
  wire [RB_FREQ_W-1:0] info_freq;
  wire [ RB_SNR_W-1:0] info_snr;
  wire                 info_lock;
  wire                 info_spare;
  wire [   RATE_W-1:0] info_rate;
  wire [  COUNT_W-1:0] info_count;
  wire [RB_BSEQ_W-1:0] info_bseq;

  rb_par_info u_info (
      .clk         (clk),
      .rst_n       (rst_n),
      .ch_start_i  (rg_ch_start_i),
      .bi_valid_i  (ln_bi_valid_i),
      .bi_ch_i     (ln_bi_ch_i),
      .bi_tag_i    (ln_bi_tag_i),
      .bi_time_i   (ln_bi_time_i),
      .bi_freq_i   (ln_bi_freq_i),
      .bi_snr_i    (ln_bi_snr_i),
      .bi_lock_i   (ln_bi_lock_i),
      .bi_spare_i  (ln_bi_spare_i),
      .bi_rate_i   (ln_bi_rate_i),
      .bi_count_i  (ln_bi_count_i),
      .bi_bseq_i   (ln_bi_bseq_i),
      .look_valid_i(in_beat && in_last_q),
      .look_ch_i   (in_ch_q),
      .look_tag_i  (in_tag_q),
      .info_found_o(info_found),
      .info_time_o (info_time),
      .info_freq_o (info_freq),
      .info_snr_o  (info_snr),
      .info_lock_o (info_lock),
      .info_spare_o(info_spare),
      .info_rate_o (info_rate),
      .info_count_o(info_count),
      .info_bseq_o (info_bseq)
  );

  // Collect the message bits and hold them once complete. The next message
  // completes 32 beats later at the earliest, so one hold register is enough.
  reg [RB_MSG_BITS-BYTE_W-1:0] bits_q;
  reg [RB_MSG_BITS-1:0] hold_bits_q;
  reg [RB_BERR_W-1:0] hold_errors_q;
  wire [RB_MSG_BITS-1:0] bits_next = {bits_q, in_byte_q};

  always @(posedge clk) begin
    if (in_beat) begin
      bits_q <= bits_next[RB_MSG_BITS-BYTE_W-1:0];
    end
    if (in_beat && in_last_q) begin
      hold_bits_q <= bits_next;
    end
    if (errors_valid) begin
      hold_errors_q <= errors;
    end
  end

  // item stages, aligned with the CRC result in the last one
  localparam STAGES = 4;

  reg [             STAGES-1:0] stage_valid_q;
  reg [             STAGES-1:0] stage_abort_q;
  reg [             STAGES-1:0] stage_killed_q;
  reg [             STAGES-1:0] stage_final_q;
  reg [             STAGES-1:0] stage_disabled;
  reg [     STAGES*RB_CH_W-1:0] stage_ch_q;
  reg [    STAGES*RB_TAG_W-1:0] stage_tag_q;
  reg [STAGES*RB_MSG_IDX_W-1:0] stage_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= {STAGES{1'b0}};
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], in_end};
    end
  end

  // mark an item whose channel is disabled while it moves down the stages
  integer s;
  always @(*) begin
    for (s = 0; s < STAGES; s = s + 1) begin
      stage_disabled[s] = !rg_ch_enable_i[stage_ch_q[s*RB_CH_W+:RB_CH_W]];
    end
  end

  always @(posedge clk) begin
    stage_abort_q <= {stage_abort_q[STAGES-2:0], in_abort_q};
    stage_killed_q <= {
      stage_killed_q[STAGES-2:0] | stage_disabled[STAGES-2:0],
      in_killed_q || !rg_ch_enable_i[in_ch_q]
    };
    stage_final_q <= {stage_final_q[STAGES-2:0], in_final_q};
    stage_ch_q <= {stage_ch_q[(STAGES-1)*RB_CH_W-1:0], in_ch_q};
    stage_tag_q <= {stage_tag_q[(STAGES-1)*RB_TAG_W-1:0], in_tag_q};
    stage_idx_q <= {stage_idx_q[(STAGES-1)*RB_MSG_IDX_W-1:0], in_idx_q};
  end

  wire                    last_valid = stage_valid_q[STAGES-1];
  wire                    last_abort = stage_abort_q[STAGES-1];
  wire                    last_killed = stage_killed_q[STAGES-1] || stage_disabled[STAGES-1];
  wire                    last_final = stage_final_q[STAGES-1];
  wire [     RB_CH_W-1:0] last_ch = stage_ch_q[(STAGES-1)*RB_CH_W+:RB_CH_W];
  wire [    RB_TAG_W-1:0] last_tag = stage_tag_q[(STAGES-1)*RB_TAG_W+:RB_TAG_W];
  wire [RB_MSG_IDX_W-1:0] last_idx = stage_idx_q[(STAGES-1)*RB_MSG_IDX_W+:RB_MSG_IDX_W];
  wire                    last_message = last_valid && !last_abort;

  // Count only messages of enabled channels. Every message is passed on, so
  // that the records unit can settle the burst of a killed one.
  wire                    count_valid = last_message && rg_ch_enable_i[last_ch];
  wire                    alarm_set;
  wire                    alarm;

  rb_par_alarm u_alarm (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_start_i   (rg_ch_start_i),
      .ch_alarm_i   (rg_ch_alarm_i),
      .alarm_i      (rg_alarm_i),
      .count_valid_i(count_valid),
      .count_ch_i   (last_ch),
      .count_fail_i (!crc_ok),
      .alarm_set_o  (alarm_set),
      .alarm_o      (alarm)
  );

  // alarm and statistics events
  reg                 alarm_set_q;
  reg [  RB_CH_W-1:0] alarm_ch_q;
  reg [ ST_PORTS-1:0] st_valid_q;
  reg [  RB_CH_W-1:0] st_ch_q;
  reg [RB_BERR_W-1:0] st_errors_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_set_q <= 1'b0;
      st_valid_q  <= {ST_PORTS{1'b0}};
    end else begin
      alarm_set_q <= alarm_set;
      st_valid_q  <= {count_valid && hold_errors_q != 0, count_valid && !crc_ok, count_valid};
    end
  end

  always @(posedge clk) begin
    if (count_valid) begin
      alarm_ch_q  <= last_ch;
      st_ch_q     <= last_ch;
      st_errors_q <= hold_errors_q;
    end
  end

  assign pa_alarm_set_o = alarm_set_q;
  assign pa_alarm_ch_o = alarm_ch_q;
  assign pa_st_valid_o = st_valid_q;
  assign pa_st_ch_o = {st_ch_q, st_ch_q, st_ch_q};
  assign pa_st_id_o = {RB_ST_BIT_ERRORS, RB_ST_CRC_FAIL, RB_ST_MESSAGES};
  assign pa_st_inc_o = {
    st_errors_q, {{(RB_ST_INC_W - 1) {1'b0}}, 1'b1}, {{(RB_ST_INC_W - 1) {1'b0}}, 1'b1}
  };

  // assemble the item
  wire [ITEM_W-1:0] item = {
    last_abort,
    last_final,
    last_ch,
    last_tag,
    last_idx,
    info_count,
    info_rate,
    info_spare,
    hold_bits_q,
    crc_ok,
    crc_value,
    hold_errors_q,
    info_lock,
    alarm,
    info_time,
    info_freq,
    info_snr,
    info_bseq
  };

  wire [ITEM_W-1:0] out_item;
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  wire [HELD_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  rb_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (last_valid),
      .push_data_i(item),
      .pop_i      (item_out),
      .valid_o    (pa_valid_o),
      .full_o     (out_full),
      .data_o     (out_item),
      .count_o    (out_count)
  );

  assign pa_abort_o      = out_item[ITEM_ABORT];
  assign pa_final_o      = out_item[ITEM_FINAL];
  assign pa_ch_o         = out_item[ITEM_CH+:RB_CH_W];
  assign pa_tag_o        = out_item[ITEM_TAG+:RB_TAG_W];
  assign pa_msg_idx_o    = out_item[ITEM_IDX+:RB_MSG_IDX_W];
  assign pa_count_o      = out_item[ITEM_COUNT+:COUNT_W];
  assign pa_rate_o       = out_item[ITEM_RATE+:RATE_W];
  assign pa_spare_o      = out_item[ITEM_SPARE];
  assign pa_bits_o       = out_item[ITEM_BITS+:RB_MSG_BITS];
  assign pa_crc_ok_o     = out_item[ITEM_OK];
  assign pa_crc_value_o  = out_item[ITEM_VALUE+:CRC_W];
  assign pa_bit_errors_o = out_item[ITEM_BERR+:RB_BERR_W];
  assign pa_lock_o       = out_item[ITEM_LOCK];
  assign pa_alarm_o      = out_item[ITEM_ALARM];
  assign pa_time_o       = out_item[ITEM_TIME+:RB_TIME_W];
  assign pa_freq_o       = out_item[ITEM_FREQ+:RB_FREQ_W];
  assign pa_snr_o        = out_item[ITEM_SNR+:RB_SNR_W];
  assign pa_bseq_o       = out_item[ITEM_BSEQ+:RB_BSEQ_W];

  // Keep the killed marks of the queued items beside the queue, in the slots
  // that its pointers would give, so that a disable marks a waiting item too.
  localparam SLOT_W = $clog2(OUT_DEPTH);
  localparam [31:0] LAST_INDEX = OUT_DEPTH - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];

  reg     [OUT_DEPTH-1:0] slot_killed_q;
  reg     [  RB_CH_W-1:0] slot_ch_q     [0:OUT_DEPTH-1];
  reg     [   SLOT_W-1:0] slot_write_q;
  reg     [   SLOT_W-1:0] slot_read_q;
  integer                 slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_killed_q <= {OUT_DEPTH{1'b0}};
      slot_write_q  <= {SLOT_W{1'b0}};
      slot_read_q   <= {SLOT_W{1'b0}};
    end else begin
      for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
        slot_killed_q[slot] <= slot_killed_q[slot] || !rg_ch_enable_i[slot_ch_q[slot]];
      end
      if (last_valid) begin
        slot_killed_q[slot_write_q] <= last_killed;
        slot_write_q <= (slot_write_q == LAST_SLOT) ? {SLOT_W{1'b0}} : slot_write_q + 1'b1;
      end
      if (item_out) begin
        slot_read_q <= (slot_read_q == LAST_SLOT) ? {SLOT_W{1'b0}} : slot_read_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (last_valid) begin
      slot_ch_q[slot_write_q] <= last_ch;
    end
  end

  assign pa_killed_o = !pa_abort_o && (slot_killed_q[slot_read_q] || !rg_ch_enable_i[pa_ch_o]);

  // Count each channel's items from the first beat until they leave, so the
  // channel reads busy from the clock it enters the unit.
  reg [BUSY_W-1:0] inflight_q[0:RB_NUM_CH-1];
  wire enter = accept && (dc_first_i || dc_abort_i);

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        inflight_q[c] <= {BUSY_W{1'b0}};
      end
    end else begin
      for (c = 0; c < RB_NUM_CH; c = c + 1) begin
        inflight_q[c] <= inflight_q[c] + {{(BUSY_W - 1) {1'b0}}, enter && dc_ch_i == c[RB_CH_W-1:0]} -
            {{(BUSY_W - 1) {1'b0}}, item_out && pa_ch_o == c[RB_CH_W-1:0]};
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < RB_NUM_CH; b = b + 1) begin : g_busy
      assign pa_busy_o[b] = inflight_q[b] != 0;
    end
  endgenerate

endmodule
