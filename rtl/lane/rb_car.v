// Carrier loop
module rb_car (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] rg_ch_enable_i,
    input  wire [31:0] rg_ch_start_i,
    input  wire [63:0] rg_ch_epoch_i,
    input  wire [31:0] rg_car_loop_i,
    input  wire [15:0] rg_lock_thr_i,
    input  wire        tm_valid_i,
    input  wire [ 4:0] tm_ch_i,
    input  wire [ 1:0] tm_epoch_i,
    input  wire        tm_phase_i,
    input  wire [15:0] tm_sym_i,
    input  wire        tm_tseq_i,
    input  wire [11:0] tm_i_i,
    input  wire [11:0] tm_q_i,
    input  wire        dt_cs_valid_i,
    input  wire [ 4:0] dt_cs_ch_i,
    input  wire [ 1:0] dt_cs_epoch_i,
    input  wire [15:0] dt_cs_hdr_sym_i,
    input  wire        dt_cs_half_i,
    input  wire        dt_cs_tseq_i,
    input  wire [15:0] dt_cs_freq_i,
    input  wire [15:0] dt_cs_phase_i,
    input  wire [63:0] dt_cs_time_i,
    input  wire [15:0] dt_cs_bseq_i,
    output wire        cr_valid_o,
    output wire [ 4:0] cr_ch_o,
    output wire [ 1:0] cr_epoch_o,
    output wire [12:0] cr_pos_o,
    output wire [11:0] cr_soft_o,
    output wire        cr_lock_o,
    output wire [31:0] cr_m2_o,
    output wire [47:0] cr_m4_o,
    output wire [ 7:0] cr_count_o,
    output wire [63:0] cr_time_o,
    output wire [15:0] cr_freq_o,
    output wire [15:0] cr_bseq_o
);

  `include "rb_defs.vh"
  `include "rb_regs.vh"

  // pairs between the newest symbol and the loop
  localparam DELAY = 12;

  // loop arithmetic
  localparam ACC_W = 32;
  localparam ACC_EXT_W = ACC_W + 2;
  localparam ROT_W = RB_MF_W + 1;
  localparam ERR_SHIFT = 16;
  localparam SQ_W = 2 * ROT_W;
  localparam AVG_SHIFT = 6;
  localparam AVG_W = SQ_W + AVG_SHIFT + 2;
  localparam POWER_W = AVG_W - 1;

  // SNR moments over the header and the first payload symbols
  localparam RAW_SQ_W = 2 * RB_MF_W;
  localparam RAW_POWER_W = RAW_SQ_W + 1;
  localparam MOMENT_SHIFT = 4;
  localparam PM_W = RAW_POWER_W - 1 - MOMENT_SHIFT;
  localparam PM_SQ_W = 2 * PM_W;
  localparam SET_PAYLOAD = 96;
  localparam HM2_W = RB_M2_W;
  localparam HM4_W = RB_M4_W;
  localparam COUNT_W = 8;
  localparam [RB_POS_W-1:0] HDR_LAST = RB_HDR_LEN - 1;
  localparam [RB_POS_W-1:0] SET_LAST = RB_HDR_LEN + SET_PAYLOAD - 1;

  // context layouts
  localparam TRACK_W = ACC_W + AVG_W + POWER_W + 2 * (HM2_W + HM4_W + COUNT_W);
  localparam INFO_W = RB_TIME_W + RB_FREQ_W + RB_BSEQ_W;

  // input stage c0

  reg                  valid_c0;
  reg [  RB_LCH_W-1:0] ch_c0;
  reg [RB_EPOCH_W-1:0] epoch_c0;
  reg                  phase_c0;
  reg [  RB_SYM_W-1:0] sym_c0;
  reg                  tseq_c0;
  reg [   RB_MF_W-1:0] i_c0;
  reg [   RB_MF_W-1:0] q_c0;

  // register the matched-filter item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c0 <= 1'b0;
    end else begin
      valid_c0 <= tm_valid_i;
    end
  end

  always @(posedge clk) begin
    ch_c0    <= tm_ch_i;
    epoch_c0 <= tm_epoch_i;
    phase_c0 <= tm_phase_i;
    sym_c0   <= tm_sym_i;
    tseq_c0  <= tm_tseq_i;
    i_c0     <= tm_i_i;
    q_c0     <= tm_q_i;
  end

  // drop stale epochs and disabled channels
  wire live_c0 = valid_c0 && rg_ch_enable_i[ch_c0] &&
      (rg_ch_epoch_i[ch_c0*RB_EPOCH_W+:RB_EPOCH_W] == epoch_c0);

  // seed mailbox

  wire mb_post;
  wire first_c1;
  wire seed_c1;
  wire seed_half_c1;
  wire seed_tseq_c1;
  wire [RB_FREQ_W-1:0] seed_freq_c1;
  wire [RB_PHASE_W-1:0] seed_phase_c1;
  wire [RB_SYM_W-1:0] line_sym_c0;

  rb_car_mbox u_mbox (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_ch_enable_i (rg_ch_enable_i),
      .rg_ch_start_i  (rg_ch_start_i),
      .rg_ch_epoch_i  (rg_ch_epoch_i),
      .dt_cs_valid_i  (dt_cs_valid_i),
      .dt_cs_ch_i     (dt_cs_ch_i),
      .dt_cs_epoch_i  (dt_cs_epoch_i),
      .dt_cs_hdr_sym_i(dt_cs_hdr_sym_i),
      .dt_cs_half_i   (dt_cs_half_i),
      .dt_cs_tseq_i   (dt_cs_tseq_i),
      .dt_cs_freq_i   (dt_cs_freq_i),
      .dt_cs_phase_i  (dt_cs_phase_i),
      .mb_live_i      (live_c0),
      .mb_mid_i       (phase_c0),
      .mb_ch_i        (ch_c0),
      .mb_epoch_i     (epoch_c0),
      .mb_sym_i       (line_sym_c0),
      .mb_post_o      (mb_post),
      .mb_first_o     (first_c1),
      .mb_seed_o      (seed_c1),
      .mb_half_o      (seed_half_c1),
      .mb_tseq_o      (seed_tseq_c1),
      .mb_freq_o      (seed_freq_c1),
      .mb_phase_o     (seed_phase_c1)
  );

  // delay line and stage c1: sequence, seed start and sample choice

  wire [RB_LCH_W-1:0] ch_c1;
  wire                run_c1;
  wire                start_c1;
  wire [RB_POS_W-1:0] next_pos_c1;
  wire                seeded_c1;
  wire                clean_c1;
  wire [ RB_MF_W-1:0] sample_i_c1;
  wire [ RB_MF_W-1:0] sample_q_c1;

  rb_car_line #(
      .DELAY(DELAY)
  ) u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .ln_valid_i    (valid_c0),
      .ln_live_i     (live_c0),
      .ln_ch_i       (ch_c0),
      .ln_phase_i    (phase_c0),
      .ln_sym_i      (sym_c0),
      .ln_tseq_i     (tseq_c0),
      .ln_i_i        (i_c0),
      .ln_q_i        (q_c0),
      .ln_first_i    (first_c1),
      .ln_seed_i     (seed_c1),
      .ln_seed_half_i(seed_half_c1),
      .ln_seed_tseq_i(seed_tseq_c1),
      .ln_line_sym_o (line_sym_c0),
      .ln_ch_o       (ch_c1),
      .ln_run_o      (run_c1),
      .ln_start_o    (start_c1),
      .ln_pos_o      (next_pos_c1),
      .ln_seeded_o   (seeded_c1),
      .ln_clean_o    (clean_c1),
      .ln_i_o        (sample_i_c1),
      .ln_q_o        (sample_q_c1)
  );

  // context RAMs

  wire                phase_we;
  wire [   ACC_W-1:0] phase_wdata;
  wire [   ACC_W-1:0] phase_rdata;
  wire                track_re;
  wire                track_we;
  wire [ TRACK_W-1:0] track_wdata;
  wire [ TRACK_W-1:0] track_rdata;
  wire                info_re;
  wire [  INFO_W-1:0] info_rdata;
  reg  [RB_LCH_W-1:0] ch_c6;
  reg  [RB_LCH_W-1:0] ch_c8;

  // carrier phase, written in c8
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(ACC_W),
      .MACRO(1)
  ) u_phase_ram (
      .clk        (clk),
      .ram_re_i   (valid_c0),
      .ram_raddr_i(ch_c0),
      .ram_rdata_o(phase_rdata),
      .ram_we_i   (phase_we),
      .ram_waddr_i(ch_c8),
      .ram_wdata_i(phase_wdata)
  );

  // frequency, lock averages and SNR moments, read in c6 and written in c8
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(TRACK_W)
  ) u_track_ram (
      .clk        (clk),
      .ram_re_i   (track_re),
      .ram_raddr_i(ch_c6),
      .ram_rdata_o(track_rdata),
      .ram_we_i   (track_we),
      .ram_waddr_i(ch_c8),
      .ram_wdata_i(track_wdata)
  );

  // A seed is posted only while the detector is gated, after the previous burst's
  // header has left, so the read of the burst's own entry in c8 never meets a post.
  rb_ram_1r1w #(
      .DEPTH(RB_LANE_CH),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk        (clk),
      .ram_re_i   (info_re),
      .ram_raddr_i(ch_c8),
      .ram_rdata_o(info_rdata),
      .ram_we_i   (mb_post),
      .ram_waddr_i(dt_cs_ch_i),
      .ram_wdata_i({dt_cs_time_i, dt_cs_freq_i, dt_cs_bseq_i})
  );

  // stage c1: epoch and seed clamp

  reg [RB_EPOCH_W-1:0] epoch_c1;

  always @(posedge clk) begin
    epoch_c1 <= epoch_c0;
  end

  // clamp the seeded frequency
  wire [RB_FREQ_W-1:0] clamp_c1 = rg_car_loop_i[RB_CAR_CLAMP_LSB+RB_FREQ_W-1] ?
      {1'b0, {(RB_FREQ_W - 1) {1'b1}}} : rg_car_loop_i[RB_CAR_CLAMP_LSB+:RB_FREQ_W];
  wire signed [RB_FREQ_W:0] seed_freq_wide_c1 = {seed_freq_c1[RB_FREQ_W-1], seed_freq_c1};
  wire signed [RB_FREQ_W:0] clamp_pos_c1 = {1'b0, clamp_c1};
  wire signed [RB_FREQ_W:0] clamp_neg_c1 = -clamp_pos_c1;
  wire signed [RB_FREQ_W:0] seed_clamped_c1 = (seed_freq_wide_c1 > clamp_pos_c1) ? clamp_pos_c1 :
      (seed_freq_wide_c1 < clamp_neg_c1) ? clamp_neg_c1 : seed_freq_wide_c1;

  wire unused_clamp_sign = seed_clamped_c1[RB_FREQ_W];

  // stages c2 to c5: derotation and raw power

  reg run_c2;
  reg [RB_LCH_W-1:0] ch_c2;
  reg [RB_EPOCH_W-1:0] epoch_c2;
  reg [RB_POS_W-1:0] pos_c2;
  reg start_c2;
  reg [ACC_W-1:0] theta_c2;
  reg [ACC_W-1:0] seed_freq_c2;
  reg seeded_c2;
  reg clean_c2;
  reg signed [RB_MF_W-1:0] i_c2;
  reg signed [RB_MF_W-1:0] q_c2;

  // pick the sample and the phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c2 <= 1'b0;
    end else begin
      run_c2 <= run_c1;
    end
  end

  always @(posedge clk) begin
    ch_c2        <= ch_c1;
    epoch_c2     <= epoch_c1;
    pos_c2       <= next_pos_c1;
    start_c2     <= start_c1;
    theta_c2     <= start_c1 ? {seed_phase_c1, {(ACC_W - RB_PHASE_W) {1'b0}}} : phase_rdata;
    seed_freq_c2 <= {seed_clamped_c1[RB_FREQ_W-1:0], {(ACC_W - RB_FREQ_W) {1'b0}}};
    seeded_c2    <= seeded_c1;
    clean_c2     <= clean_c1;
    i_c2         <= sample_i_c1;
    q_c2         <= sample_q_c1;
  end

  wire [ROT_W-1:0] rot_i_c6;
  wire [ROT_W-1:0] rot_q_c6;

  // derotate by the loop phase
  rb_car_rot u_rot (
      .clk        (clk),
      .rot_theta_i(theta_c2),
      .rot_i_i    (i_c2),
      .rot_q_i    (q_c2),
      .rot_i_o    (rot_i_c6),
      .rot_q_o    (rot_q_c6)
  );

  reg [RAW_SQ_W-1:0] i_sq_c3;
  reg [RAW_SQ_W-1:0] q_sq_c3;
  reg [RAW_POWER_W-1:0] power_c4;
  reg [PM_SQ_W-1:0] power_sq_c5;
  reg [RAW_POWER_W-1:0] power_c5;

  // Square the raw sample for the moments. Its power is at most 2^23, so the top
  // bit of the sum is always clear and is left out of the fourth power.
  always @(posedge clk) begin
    i_sq_c3     <= i_c2 * i_c2;
    q_sq_c3     <= q_c2 * q_c2;
    power_c4    <= {1'b0, i_sq_c3} + {1'b0, q_sq_c3};
    power_sq_c5 <= power_c4[RAW_POWER_W-2:MOMENT_SHIFT] * power_c4[RAW_POWER_W-2:MOMENT_SHIFT];
    power_c5    <= power_c4;
  end

  wire unused_power = &{1'b0, power_c4[RAW_POWER_W-1], power_c4[MOMENT_SHIFT-1:0]};

  // carry the item to the loop update
  reg [3:0] run_pipe;
  reg [RB_LCH_W-1:0] ch_pipe[3:6];
  reg [RB_EPOCH_W-1:0] epoch_pipe[3:6];
  reg [RB_POS_W-1:0] pos_pipe[3:6];
  reg [6:3] start_pipe;
  reg [6:3] seeded_pipe;
  reg [6:3] clean_pipe;
  reg [ACC_W-1:0] theta_pipe[3:6];
  reg [ACC_W-1:0] freq_pipe[3:6];
  reg [RAW_POWER_W-1:0] power_c6;
  reg [PM_SQ_W-1:0] power_sq_c6;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_pipe <= 4'd0;
    end else begin
      run_pipe <= {run_pipe[2:0], run_c2};
    end
  end

  always @(posedge clk) begin
    ch_pipe[3]    <= ch_c2;
    epoch_pipe[3] <= epoch_c2;
    pos_pipe[3]   <= pos_c2;
    start_pipe[3] <= start_c2;
    seeded_pipe[3] <= seeded_c2;
    clean_pipe[3] <= clean_c2;
    theta_pipe[3] <= theta_c2;
    freq_pipe[3]  <= seed_freq_c2;
    for (k = 4; k <= 6; k = k + 1) begin
      ch_pipe[k]    <= ch_pipe[k-1];
      epoch_pipe[k] <= epoch_pipe[k-1];
      pos_pipe[k]   <= pos_pipe[k-1];
      start_pipe[k] <= start_pipe[k-1];
      seeded_pipe[k] <= seeded_pipe[k-1];
      clean_pipe[k] <= clean_pipe[k-1];
      theta_pipe[k] <= theta_pipe[k-1];
      freq_pipe[k]  <= freq_pipe[k-1];
    end
    power_c6    <= power_c5;
    power_sq_c6 <= power_sq_c5;
  end

  // stage c6: phase error and squares

  wire                    run_c6 = run_pipe[3];
  wire signed [ROT_W-1:0] i_rot_c6 = rot_i_c6;
  wire signed [ROT_W-1:0] q_rot_c6 = rot_q_c6;

  always @* begin
    ch_c6 = ch_pipe[6];
  end

  // decision-directed Costas error
  wire signed [ROT_W-1:0] error_c6 = i_rot_c6[ROT_W-1] ? -q_rot_c6 : q_rot_c6;
  wire signed [ACC_W-1:0] error_wide_c6 = {
    {(ACC_W - ROT_W - ERR_SHIFT) {error_c6[ROT_W-1]}}, error_c6, {ERR_SHIFT{1'b0}}
  };
  wire [RB_LOOP_SHIFT_W-1:0] kp_c6 = rg_car_loop_i[RB_TIM_KP_LSB+:RB_LOOP_SHIFT_W];
  wire [RB_LOOP_SHIFT_W-1:0] ki_c6 = rg_car_loop_i[RB_TIM_KI_LSB+:RB_LOOP_SHIFT_W];

  assign track_re = run_c6;

  reg run_c7;
  reg [RB_LCH_W-1:0] ch_c7;
  reg [RB_EPOCH_W-1:0] epoch_c7;
  reg [RB_POS_W-1:0] pos_c7;
  reg start_c7;
  reg seeded_c7;
  reg clean_c7;
  reg [ACC_W-1:0] theta_c7;
  reg [ACC_W-1:0] seed_freq_c7;
  reg signed [ACC_W-1:0] prop_c7;
  reg signed [ACC_W-1:0] integ_c7;
  reg [SQ_W-1:0] i_sq_c7;
  reg [SQ_W-1:0] q_sq_c7;
  reg [RAW_POWER_W-1:0] power_c7;
  reg [PM_SQ_W-1:0] power_sq_c7;
  reg [RB_MF_W-1:0] soft_c7;

  // saturate the real part to the soft value width
  wire [RB_MF_W-1:0] soft_c6 = (i_rot_c6[ROT_W-1] != i_rot_c6[ROT_W-2]) ?
      {i_rot_c6[ROT_W-1], {(RB_MF_W - 1) {~i_rot_c6[ROT_W-1]}}} : i_rot_c6[RB_MF_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c7 <= 1'b0;
    end else begin
      run_c7 <= run_c6;
    end
  end

  always @(posedge clk) begin
    ch_c7        <= ch_pipe[6];
    epoch_c7     <= epoch_pipe[6];
    pos_c7       <= pos_pipe[6];
    start_c7     <= start_pipe[6];
    seeded_c7    <= seeded_pipe[6];
    clean_c7     <= clean_pipe[6];
    theta_c7     <= theta_pipe[6];
    seed_freq_c7 <= freq_pipe[6];
    prop_c7      <= error_wide_c6 >>> kp_c6;
    integ_c7     <= error_wide_c6 >>> ki_c6;
    i_sq_c7      <= i_rot_c6 * i_rot_c6;
    q_sq_c7      <= q_rot_c6 * q_rot_c6;
    power_c7     <= power_c6;
    power_sq_c7  <= power_sq_c6;
    soft_c7      <= soft_c6;
  end

  // stage c7: loop, lock averages and moments

  wire [  ACC_W-1:0] track_freq_c7;
  wire [  AVG_W-1:0] track_real_c7;
  wire [POWER_W-1:0] track_power_c7;
  wire [  HM2_W-1:0] track_m2_c7;
  wire [  HM4_W-1:0] track_m4_c7;
  wire [COUNT_W-1:0] track_count_c7;
  wire [  HM2_W-1:0] track_hm2_c7;
  wire [  HM4_W-1:0] track_hm4_c7;
  wire [COUNT_W-1:0] track_hcount_c7;

  // start a burst from the seed
  assign {
    track_freq_c7,
    track_real_c7,
    track_power_c7,
    track_m2_c7,
    track_m4_c7,
    track_count_c7,
    track_hm2_c7,
    track_hm4_c7,
    track_hcount_c7
  } = start_c7 ? {seed_freq_c7, {(TRACK_W - ACC_W) {1'b0}}} : track_rdata;

  // second-order loop with a clamped integrator
  wire [RB_FREQ_W-1:0] clamp_c7 = rg_car_loop_i[RB_CAR_CLAMP_LSB+RB_FREQ_W-1] ?
      {1'b0, {(RB_FREQ_W - 1) {1'b1}}} : rg_car_loop_i[RB_CAR_CLAMP_LSB+:RB_FREQ_W];
  wire signed [ACC_EXT_W-1:0] fmax_c7 = {2'b00, clamp_c7, {(ACC_W - RB_FREQ_W) {1'b0}}};
  wire signed [ACC_EXT_W-1:0] freq_sum_c7 = $signed(
      {{2{track_freq_c7[ACC_W-1]}}, track_freq_c7}
  ) + $signed(
      {{2{integ_c7[ACC_W-1]}}, integ_c7}
  );
  wire [ACC_W-1:0] next_freq_c7 = (freq_sum_c7 > fmax_c7) ? fmax_c7[ACC_W-1:0] :
      (freq_sum_c7 < -fmax_c7) ? -fmax_c7[ACC_W-1:0] : freq_sum_c7[ACC_W-1:0];
  wire [ACC_W-1:0] next_theta_c7 = theta_c7 + track_freq_c7 + prop_c7;

  // exponential averages of I^2 - Q^2 and I^2 + Q^2
  wire signed [AVG_W-1:0] real_c7 = $signed(track_real_c7);
  wire signed [AVG_W-1:0] i_sq_wide_c7 = {{(AVG_W - SQ_W) {1'b0}}, i_sq_c7};
  wire signed [AVG_W-1:0] q_sq_wide_c7 = {{(AVG_W - SQ_W) {1'b0}}, q_sq_c7};
  wire signed [AVG_W-1:0] next_real_c7 = real_c7 - (real_c7 >>> AVG_SHIFT) + i_sq_wide_c7 -
      q_sq_wide_c7;
  wire [POWER_W-1:0] next_power_c7 = track_power_c7 - (track_power_c7 >> AVG_SHIFT) +
      i_sq_wide_c7[POWER_W-1:0] + q_sq_wide_c7[POWER_W-1:0];

  // moments of the clean symbols up to the set's last position
  wire in_set_c7 = clean_c7 && (pos_c7 <= SET_LAST);
  wire [HM2_W-1:0] next_m2_c7 = in_set_c7 ?
      track_m2_c7 + {{(HM2_W - RAW_POWER_W) {1'b0}}, power_c7} : track_m2_c7;
  wire [HM4_W-1:0] next_m4_c7 = in_set_c7 ?
      track_m4_c7 + {{(HM4_W - PM_SQ_W) {1'b0}}, power_sq_c7} : track_m4_c7;
  wire [COUNT_W-1:0] next_count_c7 = in_set_c7 ? track_count_c7 + 1'b1 : track_count_c7;

  // moments of the seeded header symbols, for the soft scale
  wire in_header_c7 = seeded_c7 && (pos_c7 <= HDR_LAST);
  wire [HM2_W-1:0] next_hm2_c7 = in_header_c7 ?
      track_hm2_c7 + {{(HM2_W - RAW_POWER_W) {1'b0}}, power_c7} : track_hm2_c7;
  wire [HM4_W-1:0] next_hm4_c7 = in_header_c7 ?
      track_hm4_c7 + {{(HM4_W - PM_SQ_W) {1'b0}}, power_sq_c7} : track_hm4_c7;
  wire [COUNT_W-1:0] next_hcount_c7 = in_header_c7 ? track_hcount_c7 + 1'b1 : track_hcount_c7;

  // give the header set at the header's end and the record's set after it
  wire header_end_c7 = pos_c7 == HDR_LAST;

  reg run_c8;
  reg [RB_EPOCH_W-1:0] epoch_c8;
  reg [RB_POS_W-1:0] pos_c8;
  reg [ACC_W-1:0] theta_c8;
  reg [ACC_W-1:0] freq_c8;
  reg [AVG_W-1:0] real_c8;
  reg [POWER_W-1:0] power_c8;
  reg [HM2_W-1:0] m2_c8;
  reg [HM4_W-1:0] m4_c8;
  reg [COUNT_W-1:0] count_c8;
  reg [HM2_W-1:0] hm2_c8;
  reg [HM4_W-1:0] hm4_c8;
  reg [COUNT_W-1:0] hcount_c8;
  reg [HM2_W-1:0] out_m2_c8;
  reg [HM4_W-1:0] out_m4_c8;
  reg [COUNT_W-1:0] out_count_c8;
  reg [RB_MF_W-1:0] soft_c8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c8 <= 1'b0;
    end else begin
      run_c8 <= run_c7;
    end
  end

  always @(posedge clk) begin
    ch_c8    <= ch_c7;
    epoch_c8 <= epoch_c7;
    pos_c8   <= pos_c7;
    theta_c8 <= next_theta_c7;
    freq_c8  <= next_freq_c7;
    real_c8  <= next_real_c7;
    power_c8 <= next_power_c7;
    m2_c8    <= next_m2_c7;
    m4_c8    <= next_m4_c7;
    count_c8 <= next_count_c7;
    hm2_c8   <= next_hm2_c7;
    hm4_c8   <= next_hm4_c7;
    hcount_c8 <= next_hcount_c7;
    out_m2_c8 <= header_end_c7 ? next_hm2_c7 : next_m2_c7;
    out_m4_c8 <= header_end_c7 ? next_hm4_c7 : next_m4_c7;
    out_count_c8 <= header_end_c7 ? next_hcount_c7 : next_count_c7;
    soft_c8  <= soft_c7;
  end

  // stage c8: write back, lock and burst information

  assign phase_we = run_c8;
  assign phase_wdata = theta_c8;
  assign track_we = run_c8;
  assign track_wdata = {
    freq_c8, real_c8, power_c8, m2_c8, m4_c8, count_c8, hm2_c8, hm4_c8, hcount_c8
  };
  assign info_re = run_c8 && (pos_c8 == HDR_LAST);

  wire lock_c11;

  rb_car_lock #(
      .AVG_W  (AVG_W),
      .POWER_W(POWER_W)
  ) u_lock (
      .clk       (clk),
      .lk_real_i (real_c8),
      .lk_power_i(power_c8),
      .lk_thr_i  (rg_lock_thr_i),
      .lk_lock_o (lock_c11)
  );

  reg                  run_c9;
  reg [  RB_LCH_W-1:0] ch_c9;
  reg [RB_EPOCH_W-1:0] epoch_c9;
  reg [  RB_POS_W-1:0] pos_c9;
  reg [     HM2_W-1:0] m2_c9;
  reg [     HM4_W-1:0] m4_c9;
  reg [   COUNT_W-1:0] count_c9;
  reg [   RB_MF_W-1:0] soft_c9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c9 <= 1'b0;
    end else begin
      run_c9 <= run_c8;
    end
  end

  always @(posedge clk) begin
    ch_c9    <= ch_c8;
    epoch_c9 <= epoch_c8;
    pos_c9   <= pos_c8;
    m2_c9    <= out_m2_c8;
    m4_c9    <= out_m4_c8;
    count_c9 <= out_count_c8;
    soft_c9  <= soft_c8;
  end

  wire [RB_TIME_W-1:0] info_time_c9;
  wire [RB_FREQ_W-1:0] info_freq_c9;
  wire [RB_BSEQ_W-1:0] info_bseq_c9;

  assign {info_time_c9, info_freq_c9, info_bseq_c9} = info_rdata;

  reg                  run_c10;
  reg [  RB_LCH_W-1:0] ch_c10;
  reg [RB_EPOCH_W-1:0] epoch_c10;
  reg [  RB_POS_W-1:0] pos_c10;
  reg [   RB_MF_W-1:0] soft_c10;
  reg                  last_c10;
  reg                  moments_c10;
  reg [   RB_M2_W-1:0] m2_c10;
  reg [   RB_M4_W-1:0] m4_c10;
  reg [   COUNT_W-1:0] count_c10;
  reg [ RB_TIME_W-1:0] time_c10;
  reg [ RB_FREQ_W-1:0] freq_c10;
  reg [ RB_BSEQ_W-1:0] bseq_c10;

  // mark the ends of the two moment sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c10 <= 1'b0;
    end else begin
      run_c10 <= run_c9;
    end
  end

  always @(posedge clk) begin
    ch_c10    <= ch_c9;
    epoch_c10 <= epoch_c9;
    pos_c10   <= pos_c9;
    soft_c10  <= soft_c9;
    last_c10  <= pos_c9 == HDR_LAST;
    moments_c10 <= (pos_c9 == HDR_LAST) || (pos_c9 == SET_LAST);
    m2_c10    <= m2_c9;
    m4_c10    <= m4_c9;
    count_c10 <= count_c9;
    time_c10  <= info_time_c9;
    freq_c10  <= info_freq_c9;
    bseq_c10  <= info_bseq_c9;
  end

  // output stage c11

  reg                  valid_c11;
  reg [  RB_LCH_W-1:0] ch_c11;
  reg [RB_EPOCH_W-1:0] epoch_c11;
  reg [  RB_POS_W-1:0] pos_c11;
  reg [   RB_MF_W-1:0] soft_c11;
  reg [   RB_M2_W-1:0] m2_c11;
  reg [   RB_M4_W-1:0] m4_c11;
  reg [   COUNT_W-1:0] count_c11;
  reg [ RB_TIME_W-1:0] time_c11;
  reg [ RB_FREQ_W-1:0] freq_c11;
  reg [ RB_BSEQ_W-1:0] bseq_c11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c11 <= 1'b0;
    end else begin
      valid_c11 <= run_c10;
    end
  end

  // give the moments at the end of each set, the rest with the last header symbol
  always @(posedge clk) begin
    ch_c11    <= ch_c10;
    epoch_c11 <= epoch_c10;
    pos_c11   <= pos_c10;
    soft_c11  <= soft_c10;
    m2_c11    <= moments_c10 ? m2_c10 : {RB_M2_W{1'b0}};
    m4_c11    <= moments_c10 ? m4_c10 : {RB_M4_W{1'b0}};
    count_c11 <= moments_c10 ? count_c10 : {COUNT_W{1'b0}};
    time_c11  <= last_c10 ? time_c10 : {RB_TIME_W{1'b0}};
    freq_c11  <= last_c10 ? freq_c10 : {RB_FREQ_W{1'b0}};
    bseq_c11  <= last_c10 ? bseq_c10 : {RB_BSEQ_W{1'b0}};
  end

  assign cr_valid_o = valid_c11;
  assign cr_ch_o    = ch_c11;
  assign cr_epoch_o = epoch_c11;
  assign cr_pos_o   = pos_c11;
  assign cr_soft_o  = soft_c11;
  assign cr_lock_o  = lock_c11;
  assign cr_m2_o    = m2_c11;
  assign cr_m4_o    = m4_c11;
  assign cr_count_o = count_c11;
  assign cr_time_o  = time_c11;
  assign cr_freq_o  = freq_c11;
  assign cr_bseq_o  = bseq_c11;

endmodule
