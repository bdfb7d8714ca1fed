// Detector peak pick and seeds
module rb_det_ctl #(
    parameter LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [15:0] rg_det_thr_i,
    input  wire [15:0] rg_det_floor_i,
    input  wire [63:0] station_time_i,
    input  wire        sp_arm_valid_i,
    input  wire [ 4:0] sp_arm_ch_i,
    input  wire        sp_arm_abort_i,
    input  wire [12:0] sp_arm_len_i,
    input  wire        it_valid_i,
    input  wire [ 4:0] it_ch_i,
    input  wire [ 1:0] it_epoch_i,
    input  wire        it_phase_i,
    input  wire [15:0] it_sym_i,
    input  wire        it_tseq_i,
    input  wire        it_final_i,
    input  wire        it_full_i,
    input  wire [13:0] it_least_i,
    input  wire [15:0] it_energy_i,
    input  wire [24:0] it_quartic_i,
    input  wire [79:0] it_seg_i,
    input  wire [21:0] cd_mag_i,
    input  wire [19:0] cd_angle_i,
    output wire        bp_valid_o,
    output wire [ 4:0] bp_ch_o,
    output wire [79:0] bp_seg_o,
    output wire [19:0] bp_angle_o,
    output wire [31:0] final_o,
    output wire        dt_tseed_valid_o,
    output wire [ 4:0] dt_tseed_ch_o,
    output wire        dt_tseed_half_o,
    output wire [ 7:0] dt_tseed_frac_o,
    output wire        dt_cs_valid_o,
    output wire [ 4:0] dt_cs_ch_o,
    output wire [ 1:0] dt_cs_epoch_o,
    output wire [15:0] dt_cs_hdr_sym_o,
    output wire        dt_cs_half_o,
    output wire        dt_cs_tseq_o,
    output wire [15:0] dt_cs_freq_o,
    output wire [15:0] dt_cs_phase_o,
    output wire [31:0] dt_cs_m2_o,
    output wire [47:0] dt_cs_m4_o,
    output wire [63:0] dt_cs_time_o,
    output wire [15:0] dt_cs_bseq_o,
    output wire        dt_st_valid_o,
    output wire [ 5:0] dt_st_ch_o,
    output wire [ 3:0] dt_st_id_o,
    output wire [15:0] dt_st_inc_o
);

  `include "rb_defs.vh"

  // widths
  localparam MAG_W = 22;
  localparam ANGLE_W = 20;
  localparam ENERGY_W = 16;
  localparam QUARTIC_W = 25;
  localparam SEG_W = 80;
  localparam LEAST_W = 14;
  localparam STATE_W = 3;
  localparam COUNT_W = 3;
  localparam THR_W = 21;
  localparam PROD_W = MAG_W + ENERGY_W;
  localparam [0:0] LANE_BIT = LANE;

  // After the crossing, four more outputs are candidates (PICK), the next one gives the later
  // neighbour of a peak on the last candidate (NEXT), and the one after that carries the
  // derotation and posts the seeds (FINAL).
  localparam [STATE_W-1:0] ST_ARMED = 3'd0;
  localparam [STATE_W-1:0] ST_PICK = 3'd1;
  localparam [STATE_W-1:0] ST_NEXT = 3'd2;
  localparam [STATE_W-1:0] ST_FINAL = 3'd3;
  localparam [STATE_W-1:0] ST_WAIT = 3'd4;
  localparam [STATE_W-1:0] ST_GATED = 3'd5;

  // The pick window covers the crossing and the four outputs after it (two symbols).
  localparam [COUNT_W-1:0] PICK_LAST = 3'd4;
  localparam [RB_SYM_W-1:0] ARM_TIMEOUT = 16'd256;

  // CORDIC gain with 14 fraction bits; the threshold keeps four fraction bits
  localparam [14:0] CORDIC_GAIN = 15'd26981;
  localparam GAIN_SHIFT = 10;

  // The moments come from the five-bit samples, taken at their bin centres (128 per step).
  localparam M2_SHIFT = 14;
  localparam M4_SHIFT = 12;
  localparam FREQ_SHIFT = 8;
  localparam [ANGLE_W-1:0] FREQ_ROUND = 20'd128;

  // context fields
  localparam F_STATE = 0;
  localparam F_COUNT = F_STATE + STATE_W;
  localparam F_LAST = F_COUNT + COUNT_W;
  localparam F_PREV = F_LAST + 1;
  localparam F_MAG = F_PREV + MAG_W;
  localparam F_BEFORE = F_MAG + MAG_W;
  localparam F_AFTER = F_BEFORE + MAG_W;
  localparam F_SYM = F_AFTER + MAG_W;
  localparam F_PHASE = F_SYM + RB_SYM_W;
  localparam F_FREQ = F_PHASE + 1;
  localparam F_M2 = F_FREQ + RB_FREQ_W;
  localparam F_M4 = F_M2 + ENERGY_W;
  localparam F_GATE = F_M4 + QUARTIC_W;
  localparam F_BSEQ = F_GATE + RB_SYM_W;
  localparam ROW_W = F_BSEQ + RB_BSEQ_W;

  // context read and mailbox
  reg     [      RB_LANE_CH-1:0] first_q;
  reg     [      RB_LANE_CH-1:0] mb_valid_q;
  reg     [      RB_LANE_CH-1:0] mb_abort_q;
  reg     [        RB_POS_W-1:0] mb_len_q                               [0:RB_LANE_CH-1];
  reg     [      RB_LANE_CH-1:0] final_q;
  reg     [           THR_W-1:0] thr_q;

  wire                           keep_s21;
  wire                           take_s21;
  wire    [           ROW_W-1:0] rdata;
  wire    [       RB_FRAC_W-1:0] frac_s22;

  reg                            valid_s22;
  reg                            first_s22;
  reg     [        RB_LCH_W-1:0] ch_s22;
  reg     [      RB_EPOCH_W-1:0] epoch_s22;
  reg                            phase_s22;
  reg     [        RB_SYM_W-1:0] sym_s22;
  reg                            tseq_s22;
  reg                            final_s22;
  reg                            full_s22;
  reg     [         LEAST_W-1:0] least_s22;
  reg     [        ENERGY_W-1:0] energy_s22;
  reg     [       QUARTIC_W-1:0] quartic_s22;
  reg     [           SEG_W-1:0] seg_s22;
  reg                            take_s22;
  reg                            abort_s22;
  reg     [        RB_POS_W-1:0] len_s22;
  wire    [           ROW_W-1:0] row_s22;

  reg                            valid_s23;
  reg     [        RB_LCH_W-1:0] ch_s23;
  reg     [      RB_EPOCH_W-1:0] epoch_s23;
  reg                            phase_s23;
  reg     [        RB_SYM_W-1:0] sym_s23;
  reg                            tseq_s23;
  reg                            final_s23;
  reg                            full_s23;
  reg     [         LEAST_W-1:0] least_s23;
  reg     [        ENERGY_W-1:0] energy_s23;
  reg     [       QUARTIC_W-1:0] quartic_s23;
  reg     [           SEG_W-1:0] seg_s23;
  reg                            take_s23;
  reg                            abort_s23;
  reg     [        RB_POS_W-1:0] len_s23;
  reg     [           MAG_W-1:0] mag_s23;
  reg     [         ANGLE_W-1:0] angle_s23;
  reg     [       RB_FRAC_W-1:0] frac_s23;
  reg     [           ROW_W-1:0] row_s23;
  reg     [          PROD_W-1:0] thr_prod_s23;

  // current context fields
  wire    [         STATE_W-1:0] state = row_s23[F_STATE+:STATE_W];
  wire    [         COUNT_W-1:0] count = row_s23[F_COUNT+:COUNT_W];
  wire                           last = row_s23[F_LAST];
  wire    [           MAG_W-1:0] prev_mag = row_s23[F_PREV+:MAG_W];
  wire    [           MAG_W-1:0] best_mag = row_s23[F_MAG+:MAG_W];
  wire    [        RB_SYM_W-1:0] best_sym = row_s23[F_SYM+:RB_SYM_W];
  wire                           best_phase = row_s23[F_PHASE];
  wire    [       RB_FREQ_W-1:0] best_freq = row_s23[F_FREQ+:RB_FREQ_W];
  wire    [        ENERGY_W-1:0] best_m2 = row_s23[F_M2+:ENERGY_W];
  wire    [       QUARTIC_W-1:0] best_m4 = row_s23[F_M4+:QUARTIC_W];
  wire    [        RB_SYM_W-1:0] gate = row_s23[F_GATE+:RB_SYM_W];
  wire    [       RB_BSEQ_W-1:0] bseq = row_s23[F_BSEQ+:RB_BSEQ_W];

  // decisions and the next context
  wire                           live_s23;
  wire                           above_floor;
  wire                           crossing;
  wire                           better;
  wire    [        RB_SYM_W-1:0] to_gate;
  wire    [         ANGLE_W-1:0] angle_round;
  wire    [       RB_FREQ_W-1:0] freq_new;
  reg     [           ROW_W-1:0] next_row;
  reg                            take_best;
  reg                            post;
  reg                            store_frac;
  reg                            rearm;
  reg                            timeout;
  reg                            lost;

  reg                            valid_s24;
  reg     [        RB_LCH_W-1:0] ch_s24;
  reg     [           ROW_W-1:0] row_s24;
  reg                            take_best_s24;
  reg     [           SEG_W-1:0] seg_s24;
  reg     [         ANGLE_W-1:0] angle_s24;
  reg                            store_s24;
  reg     [           MAG_W-1:0] before_s24;
  reg     [           MAG_W-1:0] peak_s24;
  reg     [           MAG_W-1:0] after_s24;
  reg                            post_s24;
  // re-arm events, seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg                            rearm_s24;
  reg                            timeout_s24;
  reg                            lost_s24;
  reg                            open_s24;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      RB_EPOCH_W-1:0] epoch_s24;
  reg     [        RB_SYM_W-1:0] hdr_sym_s24;
  reg                            half_s24;
  reg                            tseq_s24;
  reg     [       RB_FRAC_W-1:0] frac_s24;
  reg     [       RB_FREQ_W-1:0] freq_s24;
  reg     [      RB_PHASE_W-1:0] phase_s24;
  reg     [         RB_M2_W-1:0] m2_s24;
  reg     [         RB_M4_W-1:0] m4_s24;
  reg     [       RB_TIME_W-1:0] time_s24;
  reg     [       RB_BSEQ_W-1:0] bseq_s24;

  // the low product bits are below the threshold resolution
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [THR_W+GAIN_SHIFT-1:0] thr_full;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                        c;

  // threshold with the CORDIC gain folded in
  assign thr_full = rg_det_thr_i * CORDIC_GAIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_q <= {THR_W{1'b0}};
    end else begin
      thr_q <= thr_full[GAIN_SHIFT+:THR_W];
    end
  end

  // check the item and consume the channel's mailbox
  assign keep_s21 = it_valid_i && rg_ch_enable_i[it_ch_i]
      && (rg_ch_epoch_i[it_ch_i*RB_EPOCH_W+:RB_EPOCH_W] == it_epoch_i);
  assign take_s21 = keep_s21 && mb_valid_q[it_ch_i];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q    <= {RB_LANE_CH{1'b1}};
      mb_valid_q <= {RB_LANE_CH{1'b0}};
      mb_abort_q <= {RB_LANE_CH{1'b0}};
      for (c = 0; c < RB_LANE_CH; c = c + 1) begin
        mb_len_q[c] <= {RB_POS_W{1'b0}};
      end
    end else begin
      for (c = 0; c < RB_LANE_CH; c = c + 1) begin
        if (rg_ch_start_i[c]) begin
          first_q[c] <= 1'b1;
        end else if (keep_s21 && it_ch_i == c[RB_LCH_W-1:0]) begin
          first_q[c] <= 1'b0;
        end

        // a post that meets a consumption stays for the next visit
        if (rg_ch_start_i[c]) begin
          mb_valid_q[c] <= 1'b0;
        end else if (sp_arm_valid_i && sp_arm_ch_i == c[RB_LCH_W-1:0]) begin
          mb_valid_q[c] <= 1'b1;
          mb_abort_q[c] <= sp_arm_abort_i;
          mb_len_q[c]   <= sp_arm_len_i;
        end else if (take_s21 && it_ch_i == c[RB_LCH_W-1:0]) begin
          mb_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk        (clk),
      .ram_re_i   (keep_s21),
      .ram_raddr_i(it_ch_i),
      .ram_rdata_o(rdata),
      .ram_we_i   (valid_s24),
      .ram_waddr_i(ch_s24),
      .ram_wdata_i(row_s24)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s22 <= 1'b0;
    end else begin
      valid_s22 <= keep_s21;
    end
  end

  always @(posedge clk) begin
    first_s22   <= first_q[it_ch_i];
    ch_s22      <= it_ch_i;
    epoch_s22   <= it_epoch_i;
    phase_s22   <= it_phase_i;
    sym_s22     <= it_sym_i;
    tseq_s22    <= it_tseq_i;
    final_s22   <= it_final_i;
    full_s22    <= it_full_i;
    least_s22   <= it_least_i;
    energy_s22  <= it_energy_i;
    quartic_s22 <= it_quartic_i;
    seg_s22     <= it_seg_i;
    take_s22    <= take_s21;
    abort_s22   <= mb_abort_q[it_ch_i];
    len_s22     <= mb_len_q[it_ch_i];
  end

  // A first visit starts armed with burst sequence number 0.
  assign row_s22 = first_s22 ? {ROW_W{1'b0}} : rdata;

  // compare against the threshold and the best so far
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23 <= 1'b0;
    end else begin
      valid_s23 <= valid_s22;
    end
  end

  always @(posedge clk) begin
    ch_s23       <= ch_s22;
    epoch_s23    <= epoch_s22;
    phase_s23    <= phase_s22;
    sym_s23      <= sym_s22;
    tseq_s23     <= tseq_s22;
    final_s23    <= final_s22;
    full_s23     <= full_s22;
    least_s23    <= least_s22;
    energy_s23   <= energy_s22;
    quartic_s23  <= quartic_s22;
    seg_s23      <= seg_s22;
    take_s23     <= take_s22;
    abort_s23    <= abort_s22;
    len_s23      <= len_s22;
    mag_s23      <= cd_mag_i;
    angle_s23    <= cd_angle_i;
    frac_s23     <= frac_s22;
    row_s23      <= row_s22;
    thr_prod_s23 <= thr_q * energy_s22;
  end

  assign live_s23 = valid_s23 && rg_ch_enable_i[ch_s23]
      && (rg_ch_epoch_i[ch_s23*RB_EPOCH_W+:RB_EPOCH_W] == epoch_s23);
  // A window with a segment at or below the power floor neither crosses nor competes in the
  // pick. A payload tail followed by silence fills only some segments, and its ratio can clear
  // the threshold at any total power.
  assign above_floor = full_s23 && !final_s23 && ({2'b00, least_s23} > rg_det_floor_i);
  assign crossing = above_floor && ({mag_s23, 16'd0} > thr_prod_s23);
  assign better = above_floor && (mag_s23 > best_mag);
  assign to_gate = sym_s23 - gate;

  // The 16-symbol angle over 16 gives cycles per symbol; round to 16 fraction bits.
  assign angle_round = angle_s23 + FREQ_ROUND;
  assign freq_new = {
    {(RB_FREQ_W - ANGLE_W + FREQ_SHIFT) {angle_round[ANGLE_W-1]}}, angle_round[ANGLE_W-1:FREQ_SHIFT]
  };

  // step the channel's detector state
  always @(*) begin
    next_row   = row_s23;
    take_best  = 1'b0;
    post       = 1'b0;
    store_frac = 1'b0;
    rearm      = 1'b0;
    timeout    = 1'b0;
    lost       = 1'b0;

    case (state)
      ST_ARMED: begin
        if (crossing) begin
          take_best = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_PICK;
          next_row[F_COUNT+:COUNT_W] = {COUNT_W{1'b0}};
        end
      end
      ST_PICK: begin
        if (last) begin
          next_row[F_AFTER+:MAG_W] = mag_s23;
        end
        next_row[F_LAST] = 1'b0;
        if (better) begin
          take_best = 1'b1;
        end
        next_row[F_COUNT+:COUNT_W] = count + 1'b1;
        if (count + 1'b1 == PICK_LAST) begin
          next_row[F_STATE+:STATE_W] = ST_NEXT;
        end
      end
      ST_NEXT: begin
        if (last) begin
          next_row[F_AFTER+:MAG_W] = mag_s23;
        end
        next_row[F_LAST] = 1'b0;
        store_frac = 1'b1;
        next_row[F_STATE+:STATE_W] = ST_FINAL;
      end
      ST_FINAL: begin
        if (final_s23) begin
          post = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_WAIT;
          next_row[F_GATE+:RB_SYM_W] = sym_s23 + ARM_TIMEOUT;
          next_row[F_BSEQ+:RB_BSEQ_W] = bseq + 1'b1;
        end else begin
          lost = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_ARMED;
        end
      end
      ST_WAIT: begin
        if (take_s23) begin
          if (abort_s23) begin
            rearm = 1'b1;
            next_row[F_STATE+:STATE_W] = ST_ARMED;
          end else begin
            next_row[F_STATE+:STATE_W] = ST_GATED;
            next_row[F_GATE+:RB_SYM_W] = best_sym + RB_HDR_LEN + {{(RB_SYM_W - RB_POS_W) {1'b0}}, len_s23};
          end
        end else if (!to_gate[RB_SYM_W-1]) begin
          rearm = 1'b1;
          timeout = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_ARMED;
        end
      end
      ST_GATED: begin
        if (take_s23 && abort_s23) begin
          rearm = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_ARMED;
        end else if (!to_gate[RB_SYM_W-1] && to_gate != 0) begin
          rearm = 1'b1;
          next_row[F_STATE+:STATE_W] = ST_ARMED;
        end
      end
      default: begin
        next_row[F_STATE+:STATE_W] = ST_ARMED;
      end
    endcase

    // take this output as the best so far
    if (take_best) begin
      next_row[F_LAST] = 1'b1;
      next_row[F_MAG+:MAG_W] = mag_s23;
      next_row[F_BEFORE+:MAG_W] = prev_mag;
      next_row[F_AFTER+:MAG_W] = {MAG_W{1'b0}};
      next_row[F_SYM+:RB_SYM_W] = sym_s23;
      next_row[F_PHASE] = phase_s23;
      next_row[F_FREQ+:RB_FREQ_W] = freq_new;
      next_row[F_M2+:ENERGY_W] = energy_s23;
      next_row[F_M4+:QUARTIC_W] = quartic_s23;
    end

    // a derotation output carries no correlation of its own
    next_row[F_PREV+:MAG_W] = final_s23 ? {MAG_W{1'b0}} : mag_s23;
  end

  // write the context back and post the seeds
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s24     <= 1'b0;
      take_best_s24 <= 1'b0;
      store_s24     <= 1'b0;
      post_s24      <= 1'b0;
      rearm_s24     <= 1'b0;
      timeout_s24   <= 1'b0;
      lost_s24      <= 1'b0;
      open_s24      <= 1'b0;
    end else begin
      valid_s24     <= live_s23;
      take_best_s24 <= live_s23 && take_best;
      store_s24     <= live_s23 && store_frac;
      post_s24      <= live_s23 && post;
      rearm_s24     <= live_s23 && rearm;
      timeout_s24   <= live_s23 && timeout;
      lost_s24      <= live_s23 && lost;
      open_s24      <= live_s23 && take_best && (state == ST_ARMED);
    end
  end

  always @(posedge clk) begin
    ch_s24      <= ch_s23;
    row_s24     <= next_row;
    seg_s24     <= seg_s23;
    angle_s24   <= angle_s23;
    before_s24  <= next_row[F_BEFORE+:MAG_W];
    peak_s24    <= next_row[F_MAG+:MAG_W];
    after_s24   <= next_row[F_AFTER+:MAG_W];
    epoch_s24   <= epoch_s23;
    hdr_sym_s24 <= best_sym + 1'b1;
    half_s24    <= best_phase;
    tseq_s24    <= ~tseq_s23;
    frac_s24    <= frac_s23;
    freq_s24    <= best_freq;
    phase_s24   <= angle_s23[ANGLE_W-1-:RB_PHASE_W] + angle_s23[ANGLE_W-RB_PHASE_W-1];
    m2_s24      <= {{(RB_M2_W - ENERGY_W - M2_SHIFT) {1'b0}}, best_m2, {M2_SHIFT{1'b0}}};
    m4_s24      <= {{(RB_M4_W - QUARTIC_W - M4_SHIFT) {1'b0}}, best_m4, {M4_SHIFT{1'b0}}};
    time_s24    <= station_time_i;
    bseq_s24    <= bseq;
  end

  // mark the channel whose next output carries the derotation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q <= {RB_LANE_CH{1'b0}};
    end else begin
      for (c = 0; c < RB_LANE_CH; c = c + 1) begin
        if (rg_ch_start_i[c]) begin
          final_q[c] <= 1'b0;
        end else if (valid_s24 && ch_s24 == c[RB_LCH_W-1:0]) begin
          final_q[c] <= (row_s24[F_STATE+:STATE_W] == ST_FINAL);
        end
      end
    end
  end

  // fractional timing from the three magnitudes around the peak
  rb_det_frac u_frac (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (store_s24),
      .in_ch_i    (ch_s24),
      .in_before_i(before_s24),
      .in_peak_i  (peak_s24),
      .in_after_i (after_s24),
      .rd_valid_i (keep_s21),
      .rd_ch_i    (it_ch_i),
      .rd_frac_o  (frac_s22)
  );

  assign bp_valid_o       = take_best_s24;
  assign bp_ch_o          = ch_s24;
  assign bp_seg_o         = seg_s24;
  assign bp_angle_o       = angle_s24;
  assign final_o          = final_q;

  assign dt_tseed_valid_o = post_s24;
  assign dt_tseed_ch_o    = ch_s24;
  assign dt_tseed_half_o  = half_s24;
  assign dt_tseed_frac_o  = frac_s24;

  assign dt_cs_valid_o    = post_s24;
  assign dt_cs_ch_o       = ch_s24;
  assign dt_cs_epoch_o    = epoch_s24;
  assign dt_cs_hdr_sym_o  = hdr_sym_s24;
  assign dt_cs_half_o     = half_s24;
  assign dt_cs_tseq_o     = tseq_s24;
  assign dt_cs_freq_o     = freq_s24;
  assign dt_cs_phase_o    = phase_s24;
  assign dt_cs_m2_o       = m2_s24;
  assign dt_cs_m4_o       = m4_s24;
  assign dt_cs_time_o     = time_s24;
  assign dt_cs_bseq_o     = bseq_s24;

  assign dt_st_valid_o    = post_s24;
  assign dt_st_ch_o       = {LANE_BIT, ch_s24};
  assign dt_st_id_o       = RB_ST_DETECTED;
  assign dt_st_inc_o      = {{(RB_ST_INC_W - 1) {1'b0}}, 1'b1};

endmodule
