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
  localparam [RB_POS_W-1:0] POS_SET_LAST = RB_HDR_LEN + 96 - 1;
  localparam [RB_POS_W-1:0] POS_INFO = POS_SET_LAST + 1;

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

  // soft-buffer pointers and burst flags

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
  wire first_h0;
  wire [WORD_PTR_W-1:0] wptr_word_h1;
  wire [RB_BUF_PTR_W-1:0] free_h1;
  wire [RB_TAG_W-1:0] result_tag;
  wire [WORD_PTR_W-1:0] result_wptr;
  wire result_wait;

  rb_hdr_ptr u_ptr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_ch_enable_i  (rg_ch_enable_i),
      .rg_ch_start_i   (rg_ch_start_i),
      .dc_free_valid_i (dc_free_valid_i),
      .dc_free_ch_i    (dc_free_ch_i),
      .dc_free_ptr_i   (dc_free_ptr_i),
      .pt_visit_i      (live_h0),
      .pt_visit_ch_i   (ch_h0),
      .pt_commit_i     (commit_h1),
      .pt_ch_i         (ch_h1),
      .pt_open_i       (burst_open_h1),
      .pt_close_i      (burst_close_h1),
      .pt_word_i       (word_commit_h1),
      .pt_launch_i     (launch_h1 || record_h1),
      .pt_result_i     (result_commit),
      .pt_result_ch_i  (result_ch),
      .pt_result_ok_i  (result_ok),
      .pt_result_done_i(result_done),
      .pt_first_o      (first_h0),
      .pt_wptr_o       (wptr_word_h1),
      .pt_free_o       (free_h1),
      .pt_result_tag_o (result_tag),
      .pt_result_wptr_o(result_wptr),
      .pt_result_wait_o(result_wait),
      .pt_busy_o       (sp_busy_o)
  );

  // context and header buffer RAMs

  wire             ctx_we;
  wire [CTX_W-1:0] ctx_wdata;
  wire [CTX_W-1:0] ctx_rdata;
  wire             row_we;
  wire [ROW_W-1:0] row_wdata;
  wire [ROW_W-1:0] row_rdata;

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
    first_h1  <= first_h0;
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

  wire                     res_ok_h1;
  wire [              1:0] res_rate_h1;
  wire [ RB_MSG_IDX_W-1:0] res_count_h1;
  wire                     res_spare_h1;
  wire [     RB_TAG_W-1:0] res_tag_h1;
  wire [       MANT_W-1:0] res_mant_h1;
  wire [      SHIFT_W-1:0] res_shift_h1;
  wire [     RB_POS_W-1:0] res_len_h1;
  wire [     RB_SNR_W-1:0] res_snr_h1;

  wire [    RB_TIME_W-1:0] row_time_h1;
  wire [    RB_FREQ_W-1:0] row_freq_h1;
  wire [    RB_BSEQ_W-1:0] row_bseq_h1;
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
  wire [RB_BUF_PTR_W-1:0] wptr_h1 = {wptr_word_h1, 2'b00};
  wire [RB_BUF_PTR_W-1:0] fill_h1 = wptr_h1 + WORD_STEPS - free_h1;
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
    wptr_h2       <= wptr_word_h1;
    final_h2      <= last_h1;
    tag_h2        <= res_tag_h1;
    lock_h2       <= cur_lock_h1;
    time_h2       <= row_time_h1;
    freq_h2       <= row_freq_h1;
    bseq_h2       <= row_bseq_h1;
    snr_h2        <= res_snr_h1;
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

  // soft-buffer writes, tickets, aborts and burst information
  rb_hdr_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .rg_ch_enable_i(rg_ch_enable_i),
      .rg_ch_epoch_i (rg_ch_epoch_i),
      .ot_live_i     (live_h2),
      .ot_write_i    (write_h2),
      .ot_ticket_i   (ticket_h2),
      .ot_abort_i    (abort_h2),
      .ot_info_i     (info_h2),
      .ot_ch_i       (ch_h2),
      .ot_epoch_i    (epoch_h2),
      .ot_wptr_i     (wptr_h2),
      .ot_word_i     (filled_h2),
      .ot_final_i    (final_h2),
      .ot_tag_i      (tag_h2),
      .ot_lock_i     (lock_h2),
      .ot_time_i     (time_h2),
      .ot_freq_i     (freq_h2),
      .ot_bseq_i     (bseq_h2),
      .ot_snr_i      (snr_h2),
      .ot_spare_i    (spare_h2),
      .ot_rate_i     (rate_h2),
      .ot_count_i    (count_h2),
      .ot_wr_valid_o (sp_wr_valid_o),
      .ot_ch_o       (sp_wr_ch_o),
      .ot_wr_addr_o  (sp_wr_addr_o),
      .ot_wr_data_o  (sp_wr_data_o),
      .ot_tag_o      (sp_ab_tag_o),
      .ot_ab_valid_o (sp_ab_valid_o),
      .ot_ab_resume_o(sp_ab_resume_o),
      .ot_bi_valid_o (sp_bi_valid_o),
      .ot_bi_time_o  (sp_bi_time_o),
      .ot_bi_freq_o  (sp_bi_freq_o),
      .ot_bi_snr_o   (sp_bi_snr_o),
      .ot_bi_lock_o  (sp_bi_lock_o),
      .ot_bi_spare_o (sp_bi_spare_o),
      .ot_bi_rate_o  (sp_bi_rate_o),
      .ot_bi_count_o (sp_bi_count_o),
      .ot_bi_bseq_o  (sp_bi_bseq_o),
      .ot_tk_valid_o (sp_tk_valid_o),
      .ot_tk_ch_o    (sp_tk_ch_o),
      .ot_tk_tag_o   (sp_tk_tag_o),
      .ot_tk_final_o (sp_tk_final_o)
  );

  // header results, re-arm, descriptors and statistics

  wire [RB_LCH_W-1:0] st_ch;

  rb_hdr_post u_post (
      .clk              (clk),
      .rst_n            (rst_n),
      .rg_ch_enable_i   (rg_ch_enable_i),
      .rg_ch_epoch_i    (rg_ch_epoch_i),
      .rg_hdr_thr_i     (rg_hdr_thr_i),
      .rg_punct23_i     (rg_punct23_i),
      .rg_punct34_i     (rg_punct34_i),
      .ps_launch_i      (launch_h1),
      .ps_record_i      (record_h1),
      .ps_ch_i          (ch_h1),
      .ps_epoch_i       (epoch_h1),
      .ps_values_i      ({soft_h1, row_values_h1}),
      .ps_energy_i      (energy_h1 + square_wide_h1),
      .ps_m2_i          (m2_h1),
      .ps_m4_i          (m4_h1),
      .ps_count_i       (count_h1),
      .ps_wait_i        (result_wait),
      .ps_tag_i         (result_tag),
      .ps_wptr_i        (result_wptr),
      .ps_read_i        (valid_h0),
      .ps_read_ch_i     (ch_h0),
      .ps_ev_overflow_i (overflow_h2),
      .ps_ev_lock_loss_i(lock_loss_h2),
      .ps_ev_live_i     (live_h2),
      .ps_ev_ch_i       (ch_h2),
      .ps_ev_epoch_i    (epoch_h2),
      .ps_result_o      (result_commit),
      .ps_result_ch_o   (result_ch),
      .ps_result_ok_o   (result_ok),
      .ps_result_done_o (result_done),
      .ps_res_ok_o      (res_ok_h1),
      .ps_res_rate_o    (res_rate_h1),
      .ps_res_count_o   (res_count_h1),
      .ps_res_spare_o   (res_spare_h1),
      .ps_res_tag_o     (res_tag_h1),
      .ps_res_mant_o    (res_mant_h1),
      .ps_res_shift_o   (res_shift_h1),
      .ps_res_len_o     (res_len_h1),
      .ps_snr_o         (res_snr_h1),
      .ps_arm_valid_o   (sp_arm_valid_o),
      .ps_arm_ch_o      (sp_arm_ch_o),
      .ps_arm_abort_o   (sp_arm_abort_o),
      .ps_arm_len_o     (sp_arm_len_o),
      .ps_bd_valid_o    (sp_bd_valid_o),
      .ps_bd_tag_o      (sp_bd_tag_o),
      .ps_bd_start_o    (sp_bd_start_o),
      .ps_bd_count_o    (sp_bd_count_o),
      .ps_st_valid_o    (sp_st_valid_o),
      .ps_st_ch_o       (st_ch),
      .ps_st_id_o       (sp_st_id_o),
      .ps_hdr_err_o     (sp_hdr_err_o),
      .ps_overflow_o    (sp_overflow_o)
  );

  // outputs

  localparam [0:0] LANE_BIT = LANE;

  assign sp_bd_ch_o  = sp_arm_ch_o;
  assign sp_ab_ch_o  = sp_wr_ch_o;
  assign sp_bi_ch_o  = sp_wr_ch_o;
  assign sp_bi_tag_o = sp_ab_tag_o;
  assign sp_st_ch_o  = {LANE_BIT, st_ch};
  assign sp_st_inc_o = {{(RB_ST_INC_W - 1) {1'b0}}, 1'b1};

endmodule
