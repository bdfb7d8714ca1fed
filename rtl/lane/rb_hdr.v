// Header and soft path
module rb_hdr #(
    parameter LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [ 7:0] rg_hdr_thr_i,
    input  wire [19:0] rg_punct23_i,
    input  wire [19:0] rg_punct34_i,
    input  wire        cr_valid_i,
    input  wire [ 4:0] cr_ch_i,
    input  wire [ 1:0] cr_epoch_i,
    input  wire [12:0] cr_pos_i,
    input  wire [11:0] cr_soft_i,
    input  wire        cr_lock_i,
    input  wire [31:0] cr_m2_i,
    input  wire [47:0] cr_m4_i,
    input  wire [ 7:0] cr_count_i,
    input  wire [63:0] cr_time_i,
    input  wire [15:0] cr_freq_i,
    input  wire [15:0] cr_bseq_i,
    output wire        sp_arm_valid_o,
    output wire [ 4:0] sp_arm_ch_o,
    output wire        sp_arm_abort_o,
    output wire [12:0] sp_arm_len_o,
    output wire        sp_wr_valid_o,
    output wire [ 4:0] sp_wr_ch_o,
    output wire [ 7:0] sp_wr_addr_o,
    output wire [31:0] sp_wr_data_o,
    output wire        sp_tk_valid_o,
    output wire [ 4:0] sp_tk_ch_o,
    output wire [ 3:0] sp_tk_tag_o,
    output wire        sp_tk_final_o,
    output wire        sp_bd_valid_o,
    output wire [ 4:0] sp_bd_ch_o,
    output wire [ 3:0] sp_bd_tag_o,
    output wire [10:0] sp_bd_start_o,
    output wire [ 2:0] sp_bd_count_o,
    output wire        sp_ab_valid_o,
    output wire [ 4:0] sp_ab_ch_o,
    output wire [ 3:0] sp_ab_tag_o,
    output wire [10:0] sp_ab_resume_o,
    input  wire        dc_free_valid_i,
    input  wire [ 4:0] dc_free_ch_i,
    input  wire [10:0] dc_free_ptr_i,
    output wire        sp_bi_valid_o,
    output wire [ 4:0] sp_bi_ch_o,
    output wire [ 3:0] sp_bi_tag_o,
    output wire [63:0] sp_bi_time_o,
    output wire [15:0] sp_bi_freq_o,
    output wire [15:0] sp_bi_snr_o,
    output wire        sp_bi_lock_o,
    output wire        sp_bi_spare_o,
    output wire [ 1:0] sp_bi_rate_o,
    output wire [ 2:0] sp_bi_count_o,
    output wire [15:0] sp_bi_bseq_o,
    output wire        sp_st_valid_o,
    output wire [ 5:0] sp_st_ch_o,
    output wire [ 3:0] sp_st_id_o,
    output wire [15:0] sp_st_inc_o,
    output wire        sp_hdr_err_o,
    output wire        sp_overflow_o,
    output wire [31:0] sp_busy_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  // header buffer
  localparam VALUE_W = RB_SOFT_IN_W;
  localparam KEPT_VALUES_W = (RB_HDR_LEN - 1) * VALUE_W;
  localparam INFO_W = RB_TIME_W + RB_FREQ_W + RB_BSEQ_W;
  localparam ROW_W = INFO_W + KEPT_VALUES_W;
  localparam ENERGY_W = 2 * VALUE_W + 4;
  localparam SQUARE_W = 2 * VALUE_W;

  // burst states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_HEADER = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;
  localparam [STATE_W-1:0] ST_PAYLOAD = 2'd3;

  // payload position
  localparam STEP_W = 12;
  localparam PHASE_W = 3;
  localparam PERIOD_W = RB_PUNCT_PERIOD_W;
  localparam MASK_W = RB_PUNCT_MASK_W;
  localparam SLOT_W = 3;
  localparam WORD_PTR_W = RB_BUF_PTR_W - 2;
  localparam CTX_W = STATE_W + ENERGY_W + STEP_W + 1 + PHASE_W + RB_BUF_WORD_W + RB_POS_W + 2;
  localparam [RB_POS_W-1:0] POS_LAST_HDR = RB_HDR_LEN - 1;
  localparam [RB_POS_W-1:0] POS_FIRST_PAY = RB_HDR_LEN;
  localparam [RB_BUF_PTR_W-1:0] BUF_LIMIT = RB_BUF_STEPS;
  localparam [RB_BUF_PTR_W-1:0] WORD_STEPS = RB_BUF_WORD_STEPS;

  // header result
  localparam MANT_W = 8;
  localparam SHIFT_W = 6;
  localparam INDEX_W = 5;
  localparam COUNT_W = 8;
  localparam RES_W = 1 + 2 + RB_MSG_IDX_W + 1 + RB_TAG_W + MANT_W + SHIFT_W + RB_POS_W;
  localparam [RB_POS_W-1:0] POS_SET_LAST = RB_HDR_LEN + 96 - 1;
  localparam [RB_POS_W-1:0] POS_INFO = POS_SET_LAST + 1;
  localparam ITEM_TAG_W = RB_LCH_W + RB_EPOCH_W;
  localparam RESULT_LATENCY = 19;
  localparam EVENT_STAGE = RESULT_LATENCY + 1;

  genvar c;
  integer k;

  // live items only: enabled channel of the current epoch
  function automatic alive;
    input [RB_LANE_CH-1:0] enable;
    input [RB_LANE_CH*RB_EPOCH_W-1:0] epochs;
    input [RB_LCH_W-1:0] ch;
    input [RB_EPOCH_W-1:0] epoch;
    begin
      alive = enable[ch] && (epochs[ch*RB_EPOCH_W+:RB_EPOCH_W] == epoch);
    end
  endfunction

  // A period outside 1 to 8 is taken as the nearest legal one.
  function automatic [PERIOD_W-1:0] legal_period;
    input [PERIOD_W-1:0] period;
    begin
      legal_period = (period == 0) ? 4'd1 : (period > 8) ? 4'd8 : period;
    end
  endfunction

  // input stage h0

  reg                  valid_h0;
  reg [  RB_LCH_W-1:0] ch_h0;
  reg [RB_EPOCH_W-1:0] epoch_h0;
  reg [  RB_POS_W-1:0] pos_h0;
  reg [   VALUE_W-1:0] soft_h0;
  reg                  lock_h0;
  reg [   RB_M2_W-1:0] m2_h0;
  reg [   RB_M4_W-1:0] m4_h0;
  reg [   COUNT_W-1:0] count_h0;
  reg [ RB_TIME_W-1:0] time_h0;
  reg [ RB_FREQ_W-1:0] freq_h0;
  reg [ RB_BSEQ_W-1:0] bseq_h0;

  // register the carrier item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_h0 <= 1'b0;
    end else begin
      valid_h0 <= cr_valid_i;
    end
  end

  always @(posedge clk) begin
    ch_h0    <= cr_ch_i;
    epoch_h0 <= cr_epoch_i;
    pos_h0   <= cr_pos_i;
    soft_h0  <= cr_soft_i;
    lock_h0  <= cr_lock_i;
    m2_h0    <= cr_m2_i;
    m4_h0    <= cr_m4_i;
    count_h0 <= cr_count_i;
    time_h0  <= cr_time_i;
    freq_h0  <= cr_freq_i;
    bseq_h0  <= cr_bseq_i;
  end

  wire live_h0 = valid_h0 && alive(rg_ch_enable_i, rg_ch_epoch_i, ch_h0, epoch_h0);

  // per-channel pointers and flags

  reg [RB_LANE_CH-1:0] first_q;
  reg [RB_LANE_CH-1:0] busy_q;
  reg [WORD_PTR_W-1:0] wptr_q[0:RB_LANE_CH-1];
  reg [RB_BUF_PTR_W-1:0] free_q[0:RB_LANE_CH-1];
  reg [RB_TAG_W-1:0] tags_q[0:RB_LANE_CH-1];
  reg [RB_LANE_CH-1:0] res_wait_q;

  reg [RB_LCH_W-1:0] ch_h1;
  reg [RB_LCH_W-1:0] ch_h2;
  wire commit_h1;
  wire burst_open_h1;
  wire burst_close_h1;
  wire word_commit_h1;
  wire result_commit;
  wire [RB_LCH_W-1:0] result_ch;
  wire result_ok;
  wire result_done;
  wire launch_h1;
  wire record_h1;

  // A free pointer ahead of the write pointer can only be left over from the
  // channel's previous enable, so it is ignored.
  wire [RB_BUF_PTR_W-1:0] free_gap = {wptr_q[dc_free_ch_i], 2'b00} - dc_free_ptr_i;
  wire free_take = dc_free_valid_i && (free_gap <= BUF_LIMIT);

  generate
    for (c = 0; c < RB_LANE_CH; c = c + 1) begin : g_channel
      wire here_h1 = commit_h1 && (ch_h1 == c);
      wire here_result = result_commit && (result_ch == c);

      // Enabling the channel restarts its pointers and burst tags at zero.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_q[c] <= 1'b0;
          busy_q[c] <= 1'b0;
          wptr_q[c] <= {WORD_PTR_W{1'b0}};
          free_q[c] <= {RB_BUF_PTR_W{1'b0}};
          tags_q[c] <= {RB_TAG_W{1'b0}};
          res_wait_q[c] <= 1'b0;
        end else if (rg_ch_start_i[c]) begin
          first_q[c] <= 1'b1;
          busy_q[c] <= 1'b0;
          wptr_q[c] <= {WORD_PTR_W{1'b0}};
          free_q[c] <= {RB_BUF_PTR_W{1'b0}};
          tags_q[c] <= {RB_TAG_W{1'b0}};
          res_wait_q[c] <= 1'b0;
        end else begin
          if (live_h0 && (ch_h0 == c)) begin
            first_q[c] <= 1'b0;
          end
          if (here_h1 && burst_open_h1) begin
            busy_q[c] <= 1'b1;
          end else if ((here_h1 && burst_close_h1) || (here_result && !result_ok)) begin
            busy_q[c] <= 1'b0;
          end
          if (here_h1 && word_commit_h1) begin
            wptr_q[c] <= wptr_q[c] + 1'b1;
          end
          if (free_take && (dc_free_ch_i == c)) begin
            free_q[c] <= dc_free_ptr_i;
          end
          if (here_result && result_ok) begin
            tags_q[c] <= tags_q[c] + 1'b1;
          end
          if (here_h1 && (launch_h1 || record_h1)) begin
            res_wait_q[c] <= 1'b1;
          end else if (result_done && (result_ch == c)) begin
            res_wait_q[c] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // context, header buffer and result RAMs

  wire                ctx_we;
  wire [   CTX_W-1:0] ctx_wdata;
  wire [   CTX_W-1:0] ctx_rdata;
  wire                row_we;
  wire [   ROW_W-1:0] row_wdata;
  wire [   ROW_W-1:0] row_rdata;
  reg                 res_we;
  reg  [RB_LCH_W-1:0] res_waddr;
  reg  [   RES_W-1:0] res_wdata;
  wire [   RES_W-1:0] res_rdata;
  reg                 snr_we;
  reg  [RB_LCH_W-1:0] snr_waddr;
  reg  [RB_SNR_W-1:0] snr_wdata;
  wire [RB_SNR_W-1:0] snr_rdata;

  // burst state, read in h0 and written in h2
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(CTX_W),
      .MACRO(1)
  ) u_ctx_ram (
      .clk        (clk),
      .ram_re_i   (valid_h0),
      .ram_raddr_i(ch_h0),
      .ram_rdata_o(ctx_rdata),
      .ram_we_i   (ctx_we),
      .ram_waddr_i(ch_h2),
      .ram_wdata_i(ctx_wdata)
  );

  // header values, then the burst information, written in h1
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(ROW_W)
  ) u_row_ram (
      .clk        (clk),
      .ram_re_i   (valid_h0),
      .ram_raddr_i(ch_h0),
      .ram_rdata_o(row_rdata),
      .ram_we_i   (row_we),
      .ram_waddr_i(ch_h1),
      .ram_wdata_i(row_wdata)
  );

  // The result is written at most EVENT_STAGE + 1 clocks after the last header
  // symbol, before the first payload symbol can read it.
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(RES_W),
      .MACRO(1)
  ) u_res_ram (
      .clk        (clk),
      .ram_re_i   (valid_h0),
      .ram_raddr_i(ch_h0),
      .ram_rdata_o(res_rdata),
      .ram_we_i   (res_we),
      .ram_waddr_i(res_waddr),
      .ram_wdata_i(res_wdata)
  );

  // The record's SNR is written at most EVENT_STAGE + 1 clocks after the last
  // symbol of its set, before the channel's next symbol can read it.
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(RB_SNR_W)
  ) u_snr_ram (
      .clk        (clk),
      .ram_re_i   (valid_h0),
      .ram_raddr_i(ch_h0),
      .ram_rdata_o(snr_rdata),
      .ram_we_i   (snr_we),
      .ram_waddr_i(snr_waddr),
      .ram_wdata_i(snr_wdata)
  );

  // stage h1: burst sequence

  reg                  live_h1;
  reg [RB_EPOCH_W-1:0] epoch_h1;
  reg [  RB_POS_W-1:0] pos_h1;
  reg [   VALUE_W-1:0] soft_h1;
  reg                  lock_h1;
  reg [   RB_M2_W-1:0] m2_h1;
  reg [   RB_M4_W-1:0] m4_h1;
  reg [   COUNT_W-1:0] count_h1;
  reg [ RB_TIME_W-1:0] time_h1;
  reg [ RB_FREQ_W-1:0] freq_h1;
  reg [ RB_BSEQ_W-1:0] bseq_h1;
  reg                  first_h1;
  reg [  SQUARE_W-1:0] square_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_h1 <= 1'b0;
    end else begin
      live_h1 <= live_h0;
    end
  end

  always @(posedge clk) begin
    ch_h1     <= ch_h0;
    epoch_h1  <= epoch_h0;
    pos_h1    <= pos_h0;
    soft_h1   <= soft_h0;
    lock_h1   <= lock_h0;
    m2_h1     <= m2_h0;
    m4_h1     <= m4_h0;
    count_h1  <= count_h0;
    time_h1   <= time_h0;
    freq_h1   <= freq_h0;
    bseq_h1   <= bseq_h0;
    first_h1  <= first_q[ch_h0];
    square_h1 <= $signed(soft_h0) * $signed(soft_h0);
  end

  // unpack the context, with initial values on the first visit
  wire [      STATE_W-1:0] state_h1;
  wire [     ENERGY_W-1:0] energy_h1;
  wire [       STEP_W-1:0] step_h1;
  wire                     bit_h1;
  wire [      PHASE_W-1:0] phase_h1;
  wire [RB_BUF_WORD_W-1:0] word_h1;
  wire [     RB_POS_W-1:0] left_h1;
  wire                     start_lock_h1;
  wire                     lost_h1;

  assign {state_h1, energy_h1, step_h1, bit_h1, phase_h1, word_h1, left_h1, start_lock_h1, lost_h1} =
      first_h1 ? {ST_IDLE, {(CTX_W - STATE_W) {1'b0}}} : ctx_rdata;

  wire                    res_ok_h1;
  wire [             1:0] res_rate_h1;
  wire [RB_MSG_IDX_W-1:0] res_count_h1;
  wire                    res_spare_h1;
  wire [    RB_TAG_W-1:0] res_tag_h1;
  wire [      MANT_W-1:0] res_mant_h1;
  wire [     SHIFT_W-1:0] res_shift_h1;
  wire [    RB_POS_W-1:0] res_len_h1;

  assign {res_ok_h1, res_rate_h1, res_count_h1, res_spare_h1, res_tag_h1, res_mant_h1,
          res_shift_h1, res_len_h1} = res_rdata;

  wire [RB_TIME_W-1:0] row_time_h1;
  wire [RB_FREQ_W-1:0] row_freq_h1;
  wire [RB_BSEQ_W-1:0] row_bseq_h1;
  wire [KEPT_VALUES_W-1:0] row_values_h1;

  assign {row_time_h1, row_freq_h1, row_bseq_h1, row_values_h1} = row_rdata;

  // classify the item
  wire commit_live_h1 = live_h1 && alive(rg_ch_enable_i, rg_ch_epoch_i, ch_h1, epoch_h1);
  wire pos_zero_h1 = pos_h1 == {RB_POS_W{1'b0}};
  wire pos_last_h1 = pos_h1 == POS_LAST_HDR;
  wire pos_first_h1 = pos_h1 == POS_FIRST_PAY;
  wire header_h1 = (state_h1 == ST_HEADER) && !pos_zero_h1 && (pos_h1 <= POS_LAST_HDR);
  assign launch_h1 = commit_live_h1 && header_h1 && pos_last_h1;
  wire begin_h1 = (state_h1 == ST_WAIT) && pos_first_h1 && res_ok_h1;
  wire payload_h1 = begin_h1 || ((state_h1 == ST_PAYLOAD) && !pos_zero_h1);
  assign record_h1 = commit_live_h1 && (state_h1 == ST_PAYLOAD) && (pos_h1 == POS_SET_LAST);
  wire info_h1 = commit_live_h1 && (state_h1 == ST_PAYLOAD) && (pos_h1 == POS_INFO);
  wire drop_old_h1 = res_ok_h1 &&
      (((state_h1 == ST_WAIT) && !pos_first_h1) || ((state_h1 == ST_PAYLOAD) && pos_zero_h1));

  // pattern of the burst's rate
  wire [19:0] punct_h1 = (res_rate_h1 == RB_RATE_23) ? rg_punct23_i : rg_punct34_i;
  wire half_rate_h1 = res_rate_h1 == RB_RATE_12;
  wire [PERIOD_W-1:0] period_h1 = half_rate_h1 ? 4'd1 : legal_period(
      punct_h1[RB_PUNCT_PERIOD_LSB+:PERIOD_W]
  );
  wire [MASK_W-1:0] mask_h1 = half_rate_h1 ? {MASK_W{1'b1}} : punct_h1[MASK_W-1:0];

  // payload position, fresh at the first payload symbol
  wire [STEP_W-1:0] cur_step_h1 = begin_h1 ? {STEP_W{1'b0}} : step_h1;
  wire cur_bit_h1 = begin_h1 ? !mask_h1[0] : bit_h1;
  wire [PHASE_W-1:0] cur_phase_h1 = begin_h1 ? {PHASE_W{1'b0}} : phase_h1;
  wire [RB_BUF_WORD_W-1:0] cur_word_h1 = begin_h1 ? {RB_BUF_WORD_W{1'b0}} : word_h1;
  wire [RB_POS_W-1:0] cur_left_h1 = begin_h1 ? res_len_h1 : left_h1;
  wire cur_lock_h1 = begin_h1 ? lock_h1 : start_lock_h1;
  wire cur_lost_h1 = (!begin_h1 && lost_h1) || !lock_h1;

  wire [STEP_W-1:0] next_step_h1;
  wire next_bit_h1;
  wire [PHASE_W-1:0] next_phase_h1;
  wire last_h1;
  wire word_done_h1;
  wire chunk_h1;
  wire [SLOT_W-1:0] slot_h1;

  rb_hdr_dpct u_dpct (
      .dp_step_i      (cur_step_h1),
      .dp_bit_i       (cur_bit_h1),
      .dp_phase_i     (cur_phase_h1),
      .dp_left_i      (cur_left_h1),
      .dp_count_i     (res_count_h1),
      .dp_period_i    (period_h1),
      .dp_mask_i      (mask_h1),
      .dp_next_step_o (next_step_h1),
      .dp_next_bit_o  (next_bit_h1),
      .dp_next_phase_o(next_phase_h1),
      .dp_last_o      (last_h1),
      .dp_word_done_o (word_done_h1),
      .dp_chunk_o     (chunk_h1),
      .dp_slot_o      (slot_h1)
  );

  // soft-buffer room: a word may not take the ring past 1,024 unfreed steps
  wire [RB_BUF_PTR_W-1:0] wptr_h1 = {wptr_q[ch_h1], 2'b00};
  wire [RB_BUF_PTR_W-1:0] fill_h1 = wptr_h1 + WORD_STEPS - free_q[ch_h1];
  wire full_h1 = fill_h1 > BUF_LIMIT;
  wire overflow_h1 = commit_live_h1 && payload_h1 && word_done_h1 && full_h1;
  wire write_h1 = commit_live_h1 && payload_h1 && word_done_h1 && !full_h1;
  wire finish_h1 = payload_h1 && last_h1;
  wire lock_loss_h1 = commit_live_h1 && finish_h1 && !full_h1 && cur_lost_h1;

  // next burst state
  reg [STATE_W-1:0] next_state_h1;

  always @* begin
    if (pos_zero_h1) begin
      next_state_h1 = ST_HEADER;
    end else if (header_h1) begin
      next_state_h1 = pos_last_h1 ? ST_WAIT : ST_HEADER;
    end else if (payload_h1) begin
      next_state_h1 = (finish_h1 || (word_done_h1 && full_h1)) ? ST_IDLE : ST_PAYLOAD;
    end else if (state_h1 == ST_WAIT) begin
      next_state_h1 = ST_IDLE;
    end else begin
      next_state_h1 = state_h1;
    end
  end

  // header energy
  wire [ENERGY_W-1:0] square_wide_h1 = {{(ENERGY_W - SQUARE_W) {1'b0}}, square_h1};
  wire [ENERGY_W-1:0] next_energy_h1 = pos_zero_h1 ? square_wide_h1 :
      header_h1 ? energy_h1 + square_wide_h1 : energy_h1;

  assign commit_h1 = commit_live_h1;
  assign burst_open_h1 = pos_zero_h1;
  assign burst_close_h1 = ((state_h1 == ST_WAIT) && !pos_zero_h1 && !begin_h1) ||
      (payload_h1 && (finish_h1 || (word_done_h1 && full_h1)));
  assign word_commit_h1 = write_h1;

  // store the value, and the burst information after the last one
  reg [KEPT_VALUES_W-1:0] next_values_h1;

  always @* begin
    next_values_h1 = row_values_h1;
    for (k = 0; k < RB_HDR_LEN - 1; k = k + 1) begin
      if (pos_h1[INDEX_W-1:0] == k[INDEX_W-1:0]) begin
        next_values_h1[k*VALUE_W+:VALUE_W] = soft_h1;
      end
    end
  end

  assign row_we = commit_live_h1 && (pos_zero_h1 || header_h1);
  assign row_wdata = pos_last_h1 ? {time_h1, freq_h1, bseq_h1, row_values_h1} :
      {row_time_h1, row_freq_h1, row_bseq_h1, next_values_h1};

  // header decoder, SNR and payload length, shared by the lane
  wire                    res_valid;
  wire                    res_record;
  wire [  ITEM_TAG_W-1:0] res_tag;
  wire [             1:0] result_rate;
  wire [RB_MSG_IDX_W-1:0] result_count;
  wire                    result_spare;
  wire                    result_pass;
  wire [    RB_SNR_W-1:0] snr_value;
  wire [      MANT_W-1:0] snr_mant;
  wire [     SHIFT_W-1:0] snr_shift;
  wire [    RB_POS_W-1:0] payload_len;

  rb_hdr_res #(
      .TAG_W(ITEM_TAG_W)
  ) u_res (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_valid_i  (launch_h1),
      .rs_record_i (record_h1),
      .rs_tag_i    ({ch_h1, epoch_h1}),
      .rs_values_i ({soft_h1, row_values_h1}),
      .rs_energy_i (energy_h1 + square_wide_h1),
      .rs_m2_i     (m2_h1),
      .rs_m4_i     (m4_h1),
      .rs_count_i  (count_h1),
      .rs_thr_i    (rg_hdr_thr_i),
      .rs_punct23_i(rg_punct23_i),
      .rs_punct34_i(rg_punct34_i),
      .rs_valid_o  (res_valid),
      .rs_record_o (res_record),
      .rs_tag_o    (res_tag),
      .rs_rate_o   (result_rate),
      .rs_count_o  (result_count),
      .rs_spare_o  (result_spare),
      .rs_pass_o   (result_pass),
      .rs_snr_o    (snr_value),
      .rs_mant_o   (snr_mant),
      .rs_shift_o  (snr_shift),
      .rs_len_o    (payload_len)
  );

  // result stage
  wire [RB_EPOCH_W-1:0] result_epoch = res_tag[RB_EPOCH_W-1:0];

  // Commit a result only if its channel has not been started again since the launch. The epoch
  // has two bits, so after four disables the epoch test alone would pass it.
  wire result_live = alive(
      rg_ch_enable_i, rg_ch_epoch_i, result_ch, result_epoch
  ) && res_wait_q[result_ch];

  assign result_ch = res_tag[ITEM_TAG_W-1:RB_EPOCH_W];
  assign result_done = res_valid || res_record;
  assign result_commit = res_valid && result_live;

  wire record_commit = res_record && result_live;
  assign result_ok = result_pass && (result_rate != RB_RATE_RSVD);

  // write the result for the first payload symbol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_we <= 1'b0;
    end else begin
      res_we <= result_commit;
    end
  end

  always @(posedge clk) begin
    res_waddr <= result_ch;
    res_wdata <= {
      result_ok,
      result_rate,
      result_count,
      result_spare,
      tags_q[result_ch],
      snr_mant,
      snr_shift,
      payload_len
    };
  end

  // write the record's SNR for the burst information
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_we <= 1'b0;
    end else begin
      snr_we <= record_commit;
    end
  end

  always @(posedge clk) begin
    snr_waddr <= result_ch;
    snr_wdata <= snr_value;
  end

  // stage h2: quantize, fill the word and write back

  wire [RB_SOFT_W-1:0] soft_value_h2;

  rb_hdr_quant u_quant (
      .clk       (clk),
      .qt_soft_i (soft_h1),
      .qt_mant_i (res_mant_h1),
      .qt_shift_i(res_shift_h1),
      .qt_value_o(soft_value_h2)
  );

  reg                     commit_h2;
  reg [   RB_EPOCH_W-1:0] epoch_h2;
  reg [      STATE_W-1:0] state_h2;
  reg [     ENERGY_W-1:0] energy_h2;
  reg [       STEP_W-1:0] step_h2;
  reg                     bit_h2;
  reg [      PHASE_W-1:0] phase_h2;
  reg [RB_BUF_WORD_W-1:0] word_h2;
  reg [     RB_POS_W-1:0] left_h2;
  reg                     start_lock_h2;
  reg                     lost_h2;
  reg                     payload_h2;
  reg                     word_done_h2;
  reg [       SLOT_W-1:0] slot_h2;
  reg                     write_h2;
  reg [   WORD_PTR_W-1:0] wptr_h2;
  reg                     ticket_h2;
  reg                     final_h2;
  reg [     RB_TAG_W-1:0] tag_h2;
  reg                     abort_h2;
  reg                     overflow_h2;
  reg                     lock_loss_h2;
  reg                     info_h2;
  reg                     lock_h2;
  reg [    RB_TIME_W-1:0] time_h2;
  reg [    RB_FREQ_W-1:0] freq_h2;
  reg [    RB_BSEQ_W-1:0] bseq_h2;
  reg [     RB_SNR_W-1:0] snr_h2;
  reg                     spare_h2;
  reg [              1:0] rate_h2;
  reg [ RB_MSG_IDX_W-1:0] count_h2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_h2    <= 1'b0;
      write_h2     <= 1'b0;
      ticket_h2    <= 1'b0;
      abort_h2     <= 1'b0;
      overflow_h2  <= 1'b0;
      lock_loss_h2 <= 1'b0;
      info_h2      <= 1'b0;
    end else begin
      commit_h2    <= commit_live_h1;
      write_h2     <= write_h1;
      ticket_h2    <= write_h1 && (chunk_h1 || last_h1);
      abort_h2     <= overflow_h1 || (commit_live_h1 && drop_old_h1);
      overflow_h2  <= overflow_h1;
      lock_loss_h2 <= lock_loss_h1;
      info_h2      <= info_h1;
    end
  end

  always @(posedge clk) begin
    ch_h2         <= ch_h1;
    epoch_h2      <= epoch_h1;
    state_h2      <= next_state_h1;
    energy_h2     <= next_energy_h1;
    step_h2       <= payload_h1 ? next_step_h1 : step_h1;
    bit_h2        <= payload_h1 ? next_bit_h1 : bit_h1;
    phase_h2      <= payload_h1 ? next_phase_h1 : phase_h1;
    word_h2       <= payload_h1 ? cur_word_h1 : word_h1;
    left_h2       <= payload_h1 ? cur_left_h1 - 1'b1 : left_h1;
    start_lock_h2 <= cur_lock_h1;
    lost_h2       <= payload_h1 ? cur_lost_h1 : lost_h1;
    payload_h2    <= payload_h1;
    word_done_h2  <= word_done_h1;
    slot_h2       <= slot_h1;
    wptr_h2       <= wptr_q[ch_h1];
    final_h2      <= last_h1;
    tag_h2        <= res_tag_h1;
    lock_h2       <= cur_lock_h1;
    time_h2       <= row_time_h1;
    freq_h2       <= row_freq_h1;
    bseq_h2       <= row_bseq_h1;
    snr_h2        <= snr_rdata;
    spare_h2      <= res_spare_h1;
    rate_h2       <= res_rate_h1;
    count_h2      <= res_count_h1;
  end

  // insert the soft value into its nibble
  wire [RB_BUF_WORD_W-1:0] filled_h2 = word_h2 |
      ({{(RB_BUF_WORD_W - RB_SOFT_W) {1'b0}}, soft_value_h2} << {slot_h2, 2'b00});
  wire live_h2 = alive(rg_ch_enable_i, rg_ch_epoch_i, ch_h2, epoch_h2);

  assign ctx_we = commit_h2 && live_h2;
  assign ctx_wdata = {
    state_h2,
    energy_h2,
    step_h2,
    bit_h2,
    phase_h2,
    (payload_h2 && !word_done_h2) ? filled_h2 : (payload_h2 ? {RB_BUF_WORD_W{1'b0}} : word_h2),
    left_h2,
    start_lock_h2,
    lost_h2
  };

  // stage h3: soft-buffer writes, aborts and burst information

  reg                      wr_valid_h3;
  reg [      RB_LCH_W-1:0] wr_ch_h3;
  reg [RB_BUF_WADDR_W-1:0] wr_addr_h3;
  reg [ RB_BUF_WORD_W-1:0] wr_data_h3;
  reg                      ticket_h3;
  reg                      final_h3;
  reg [    RB_EPOCH_W-1:0] epoch_h3;
  reg [      RB_TAG_W-1:0] tag_h3;
  reg                      ab_valid_h3;
  reg [  RB_BUF_PTR_W-1:0] ab_resume_h3;
  reg                      bi_valid_h3;
  reg                      bi_lock_h3;
  reg [     RB_TIME_W-1:0] bi_time_h3;
  reg [     RB_FREQ_W-1:0] bi_freq_h3;
  reg [     RB_BSEQ_W-1:0] bi_bseq_h3;
  reg [      RB_SNR_W-1:0] bi_snr_h3;
  reg                      bi_spare_h3;
  reg [               1:0] bi_rate_h3;
  reg [  RB_MSG_IDX_W-1:0] bi_count_h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_h3 <= 1'b0;
      ticket_h3   <= 1'b0;
      ab_valid_h3 <= 1'b0;
      bi_valid_h3 <= 1'b0;
    end else begin
      wr_valid_h3 <= write_h2 && live_h2;
      ticket_h3   <= ticket_h2 && live_h2;
      ab_valid_h3 <= abort_h2 && live_h2;
      bi_valid_h3 <= info_h2 && live_h2;
    end
  end

  always @(posedge clk) begin
    wr_ch_h3     <= ch_h2;
    wr_addr_h3   <= wptr_h2[RB_BUF_WADDR_W-1:0];
    wr_data_h3   <= filled_h2;
    final_h3     <= final_h2;
    epoch_h3     <= epoch_h2;
    tag_h3       <= tag_h2;
    ab_resume_h3 <= {wptr_h2, 2'b00};
    bi_lock_h3   <= lock_h2;
    bi_time_h3   <= time_h2;
    bi_freq_h3   <= freq_h2;
    bi_bseq_h3   <= bseq_h2;
    bi_snr_h3    <= snr_h2;
    bi_spare_h3  <= spare_h2;
    bi_rate_h3   <= rate_h2;
    bi_count_h3  <= count_h2;
  end

  // post a ticket in the clock after its word
  reg                tk_valid_h4;
  reg [RB_LCH_W-1:0] tk_ch_h4;
  reg [RB_TAG_W-1:0] tk_tag_h4;
  reg                tk_final_h4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_h4 <= 1'b0;
    end else begin
      tk_valid_h4 <= ticket_h3 && alive(rg_ch_enable_i, rg_ch_epoch_i, wr_ch_h3, epoch_h3);
    end
  end

  always @(posedge clk) begin
    tk_ch_h4    <= wr_ch_h3;
    tk_tag_h4   <= tag_h3;
    tk_final_h4 <= final_h3;
  end

  // events: detector arm and statistics

  // Payload events wait until the stage of the header results, so that one item
  // gives at most one event in a clock and the two sources never meet.
  localparam EVENT_W = 1 + 1 + RB_LCH_W + RB_EPOCH_W;

  reg [EVENT_W-1:0] event_pipe[3:EVENT_STAGE];
  reg [EVENT_STAGE:3] event_valid_pipe;
  integer e;

  // Drop an event whose channel is disabled in any clock on the way, because after four
  // disables the two-bit epoch alone would pass it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_pipe <= {(EVENT_STAGE - 2) {1'b0}};
    end else begin
      event_valid_pipe[3] <= (overflow_h2 || lock_loss_h2) && live_h2;
      for (e = 4; e <= EVENT_STAGE; e = e + 1) begin
        event_valid_pipe[e] <= event_valid_pipe[e-1] &&
            rg_ch_enable_i[event_pipe[e-1][RB_EPOCH_W+:RB_LCH_W]];
      end
    end
  end

  always @(posedge clk) begin
    event_pipe[3] <= {overflow_h2, lock_loss_h2, ch_h2, epoch_h2};
    for (k = 4; k <= EVENT_STAGE; k = k + 1) begin
      event_pipe[k] <= event_pipe[k-1];
    end
  end

  wire event_overflow = event_pipe[EVENT_STAGE][EVENT_W-1];
  wire [RB_LCH_W-1:0] event_ch = event_pipe[EVENT_STAGE][RB_EPOCH_W+:RB_LCH_W];
  wire [RB_EPOCH_W-1:0] event_epoch = event_pipe[EVENT_STAGE][RB_EPOCH_W-1:0];
  wire event_live = event_valid_pipe[EVENT_STAGE] && alive(
      rg_ch_enable_i, rg_ch_epoch_i, event_ch, event_epoch
  );
  wire unused_event = &{1'b0, event_pipe[EVENT_STAGE][EVENT_W-2]};

  reg arm_valid_q;
  reg [RB_LCH_W-1:0] arm_ch_q;
  reg arm_abort_q;
  reg [RB_POS_W-1:0] arm_len_q;
  reg bd_valid_q;
  reg [RB_TAG_W-1:0] bd_tag_q;
  reg [RB_BUF_PTR_W-1:0] bd_start_q;
  reg [RB_MSG_IDX_W-1:0] bd_count_q;
  reg st_valid_q;
  reg [RB_LCH_W-1:0] st_ch_q;
  reg [RB_ST_ID_W-1:0] st_id_q;
  reg hdr_err_q;
  reg overflow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_q <= 1'b0;
      bd_valid_q  <= 1'b0;
      st_valid_q  <= 1'b0;
      hdr_err_q   <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      arm_valid_q <= result_commit || (event_live && event_overflow);
      bd_valid_q  <= result_commit && result_ok;
      st_valid_q  <= (result_commit && !result_ok) || event_live;
      hdr_err_q   <= result_commit && !result_ok;
      overflow_q  <= event_live && event_overflow;
    end
  end

  always @(posedge clk) begin
    arm_ch_q    <= result_commit ? result_ch : event_ch;
    arm_abort_q <= !(result_commit && result_ok);
    arm_len_q   <= (result_commit && result_ok) ? payload_len : {RB_POS_W{1'b0}};
    bd_tag_q    <= tags_q[result_ch];
    bd_start_q  <= {wptr_q[result_ch], 2'b00};
    bd_count_q  <= result_count;
    st_ch_q     <= result_commit ? result_ch : event_ch;
    if (result_commit) begin
      st_id_q <= result_pass ? RB_ST_RESERVED : RB_ST_NO_HEADER;
    end else begin
      st_id_q <= event_overflow ? RB_ST_OVERFLOW : RB_ST_LOCK_LOSS;
    end
  end

  // busy: a burst in the unit or unfreed steps in the soft buffer

  reg [RB_LANE_CH-1:0] busy_out_q;

  generate
    for (c = 0; c < RB_LANE_CH; c = c + 1) begin : g_busy
      wire [RB_BUF_PTR_W-1:0] unfreed = {wptr_q[c], 2'b00} - free_q[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_out_q[c] <= 1'b0;
        end else begin
          busy_out_q[c] <= rg_ch_enable_i[c] && !rg_ch_start_i[c] &&
              (busy_q[c] || (unfreed >= WORD_STEPS));
        end
      end
    end
  endgenerate

  // outputs

  localparam [0:0] LANE_BIT = LANE;

  assign sp_arm_valid_o = arm_valid_q;
  assign sp_arm_ch_o    = arm_ch_q;
  assign sp_arm_abort_o = arm_abort_q;
  assign sp_arm_len_o   = arm_len_q;
  assign sp_wr_valid_o  = wr_valid_h3;
  assign sp_wr_ch_o     = wr_ch_h3;
  assign sp_wr_addr_o   = wr_addr_h3;
  assign sp_wr_data_o   = wr_data_h3;
  assign sp_tk_valid_o  = tk_valid_h4;
  assign sp_tk_ch_o     = tk_ch_h4;
  assign sp_tk_tag_o    = tk_tag_h4;
  assign sp_tk_final_o  = tk_final_h4;
  assign sp_bd_valid_o  = bd_valid_q;
  assign sp_bd_ch_o     = arm_ch_q;
  assign sp_bd_tag_o    = bd_tag_q;
  assign sp_bd_start_o  = bd_start_q;
  assign sp_bd_count_o  = bd_count_q;
  assign sp_ab_valid_o  = ab_valid_h3;
  assign sp_ab_ch_o     = wr_ch_h3;
  assign sp_ab_tag_o    = tag_h3;
  assign sp_ab_resume_o = ab_resume_h3;
  assign sp_bi_valid_o  = bi_valid_h3;
  assign sp_bi_ch_o     = wr_ch_h3;
  assign sp_bi_tag_o    = tag_h3;
  assign sp_bi_time_o   = bi_time_h3;
  assign sp_bi_freq_o   = bi_freq_h3;
  assign sp_bi_snr_o    = bi_snr_h3;
  assign sp_bi_lock_o   = bi_lock_h3;
  assign sp_bi_spare_o  = bi_spare_h3;
  assign sp_bi_rate_o   = bi_rate_h3;
  assign sp_bi_count_o  = bi_count_h3;
  assign sp_bi_bseq_o   = bi_bseq_h3;
  assign sp_st_valid_o  = st_valid_q;
  assign sp_st_ch_o     = {LANE_BIT, st_ch_q};
  assign sp_st_id_o     = st_id_q;
  assign sp_st_inc_o    = {{(RB_ST_INC_W - 1) {1'b0}}, 1'b1};
  assign sp_hdr_err_o   = hdr_err_q;
  assign sp_overflow_o  = overflow_q;
  assign sp_busy_o      = busy_out_q;

endmodule
