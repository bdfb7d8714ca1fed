// Burst SNR and soft scale
module rb_hdr_snr #(
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sn_valid_i,
    input  wire             sn_record_i,
    input  wire [TAG_W-1:0] sn_tag_i,
    input  wire [     31:0] sn_m2_i,
    input  wire [     47:0] sn_m4_i,
    input  wire [      7:0] sn_count_i,
    output wire             sn_valid_o,
    output wire             sn_record_o,
    output wire [TAG_W-1:0] sn_tag_o,
    output wire [     15:0] sn_snr_o,
    output wire [      7:0] sn_mant_o,
    output wire [      5:0] sn_shift_o
);

  `include "rb_defs.vh"

  localparam COUNT_W = 8;
  localparam HALF_W = RB_M2_W / 2;
  localparam SQ_W = 2 * RB_M2_W;
  localparam M4K_W = RB_M4_W + COUNT_W;
  localparam M4_ALIGN = 8;
  localparam X_W = SQ_W + 2;
  localparam FRAC_W = 16;
  localparam LX_INT_W = 7;
  localparam L_INT_W = 6;
  localparam L_W = L_INT_W + FRAC_W;
  localparam K_IN_W = 18;
  localparam K_INT_W = 5;
  localparam K_W = K_INT_W + FRAC_W;
  localparam S_W = 36;
  localparam MANT_W = FRAC_W + 1;
  localparam SIGNAL_FLOOR_SHIFT = 4;
  localparam SCALE_FLOOR_SHIFT = 2;
  localparam NOISE_FLOOR_SHIFT = 10;
  localparam DIFF_W = L_W + 1;
  localparam SCALE_LOG_W = L_W + 2;
  localparam SNR_GAIN_W = 14;
  localparam SNR_PROD_W = DIFF_W + SNR_GAIN_W;
  localparam SNR_OUT_W = SNR_PROD_W - 20;
  localparam MANT_OUT_W = 8;
  localparam SHIFT_W = 6;
  localparam LATENCY = 19;

  // 10 log10(2) with 12 fraction bits, and log2(4) with 16 fraction bits
  localparam [SNR_GAIN_W-1:0] SNR_GAIN = 14'd12330;
  localparam SNR_GAIN_SHIFT = 20;
  localparam [SCALE_LOG_W-1:0] SCALE_OFFSET = 24'd131072;
  localparam signed [9:0] MANT_POINT = 10'sd7;
  localparam signed [9:0] SHIFT_MAX = 10'sd38;

  // field limits, -10 dB and +20 dB with 8 fraction bits
  localparam signed [SNR_OUT_W-1:0] SNR_LOW = -2560;
  localparam signed [SNR_OUT_W-1:0] SNR_HIGH = 5120;

  // valid, tag, mode and M2 beside the datapath
  reg     [LATENCY-1:0] valid_pipe;
  reg     [  TAG_W-1:0] tag_pipe    [1:LATENCY];
  reg     [  LATENCY:1] record_pipe;
  reg     [RB_M2_W-1:0] m2_pipe     [     1:11];
  reg     [COUNT_W-1:0] count_pipe  [     1:12];
  integer               k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LATENCY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], sn_valid_i};
    end
  end

  always @(posedge clk) begin
    tag_pipe[1]   <= sn_tag_i;
    record_pipe   <= {record_pipe[LATENCY-1:1], sn_record_i};
    m2_pipe[1]    <= sn_m2_i;
    count_pipe[1] <= sn_count_i;
    for (k = 2; k <= LATENCY; k = k + 1) begin
      tag_pipe[k] <= tag_pipe[k-1];
    end
    for (k = 2; k <= 11; k = k + 1) begin
      m2_pipe[k] <= m2_pipe[k-1];
    end
    for (k = 2; k <= 12; k = k + 1) begin
      count_pipe[k] <= count_pipe[k-1];
    end
  end

  // square M2 from half-width products, and weight M4 by the count
  reg [RB_M2_W-1:0] high_sq_n1;
  reg [RB_M2_W-1:0] low_sq_n1;
  reg [RB_M2_W-1:0] cross_n1;
  reg [  M4K_W-1:0] m4k_n1;

  always @(posedge clk) begin
    high_sq_n1 <= {{HALF_W{1'b0}}, sn_m2_i[RB_M2_W-1:HALF_W]} *
        {{HALF_W{1'b0}}, sn_m2_i[RB_M2_W-1:HALF_W]};
    low_sq_n1 <= {{HALF_W{1'b0}}, sn_m2_i[HALF_W-1:0]} * {{HALF_W{1'b0}}, sn_m2_i[HALF_W-1:0]};
    cross_n1 <= {{HALF_W{1'b0}}, sn_m2_i[RB_M2_W-1:HALF_W]} * {{HALF_W{1'b0}}, sn_m2_i[HALF_W-1:0]};
    m4k_n1 <= {{COUNT_W{1'b0}}, sn_m4_i} * {{RB_M4_W{1'b0}}, sn_count_i};
  end

  // The carrier drops four bits of each power before squaring it, so K M4 is
  // aligned by 2^8: S^2 = 2 M2^2 - K M4 2^8, taken as zero when negative. The square
  // and the difference form one three-input sum, so that the clamp has a stage of its own.
  wire [SQ_W-1:0] m2_sq_n1 = {high_sq_n1, low_sq_n1} +
      {{(SQ_W - RB_M2_W - HALF_W - 1) {1'b0}}, cross_n1, {(HALF_W + 1) {1'b0}}};
  reg signed [X_W-1:0] square_n2;

  always @(posedge clk) begin
    square_n2 <= $signed({1'b0, m2_sq_n1, 1'b0}) -
        $signed({{(X_W - M4K_W - M4_ALIGN) {1'b0}}, m4k_n1, {M4_ALIGN{1'b0}}});
  end

  reg [X_W-2:0] square_n3;

  always @(posedge clk) begin
    square_n3 <= square_n2[X_W-1] ? {(X_W - 1) {1'b0}} : square_n2[X_W-2:0];
  end

  wire [LX_INT_W+FRAC_W-1:0] square_log_n6;

  rb_hdr_log2 #(
      .IN_W (X_W - 1),
      .INT_W(LX_INT_W)
  ) u_square_log (
      .clk     (clk),
      .lg_x_i  (square_n3),
      .lg_log_o(square_log_n6)
  );

  // halve the logarithm and return to linear
  wire [LX_INT_W-1:0] square_int_n6 = square_log_n6[FRAC_W+:LX_INT_W];
  wire [  FRAC_W-1:0] root_frac_n6 = {square_int_n6[0], square_log_n6[FRAC_W-1:1]};
  reg  [LX_INT_W-2:0] root_int_n7;
  reg  [LX_INT_W-2:0] root_int_n8;
  wire [  MANT_W-1:0] root_mant_n8;

  rb_hdr_exp2 u_root_exp (
      .clk          (clk),
      .ex_frac_i    (root_frac_n6),
      .ex_mantissa_o(root_mant_n8)
  );

  always @(posedge clk) begin
    root_int_n7 <= square_int_n6[LX_INT_W-1:1];
    root_int_n8 <= root_int_n7;
  end

  wire [MANT_W+S_W-1:0] root_shifted_n8 = {{S_W{1'b0}}, root_mant_n8} << root_int_n8;
  reg [S_W-1:0] signal_n9;

  always @(posedge clk) begin
    signal_n9 <= root_shifted_n8[FRAC_W+:S_W];
  end

  // Raise the signal to M2/16 for the record, and to M2/4 for the soft scale so
  // that a short header on noise cannot shrink every payload value to zero.
  wire [RB_M2_W-1:0] signal_floor_n9 = record_pipe[9] ? (m2_pipe[9] >> SIGNAL_FLOOR_SHIFT) :
      (m2_pipe[9] >> SCALE_FLOOR_SHIFT);
  wire [S_W-1:0] signal_floor_wide_n9 = {{(S_W - RB_M2_W) {1'b0}}, signal_floor_n9};
  reg [S_W-1:0] signal_n10;

  always @(posedge clk) begin
    signal_n10 <= (signal_n9 < signal_floor_wide_n9) ? signal_floor_wide_n9 : signal_n9;
  end

  reg signed [S_W:0] noise_n11;
  reg [S_W-1:0] signal_n11;

  always @(posedge clk) begin
    noise_n11 <= $signed({{(S_W - RB_M2_W + 1) {1'b0}}, m2_pipe[10]}) - $signed({1'b0, signal_n10});
    signal_n11 <= signal_n10;
  end

  // keep the noise at least M2/1024 and at least 1
  wire [RB_M2_W-1:0] noise_floor_n11 = (m2_pipe[11] < (1 << NOISE_FLOOR_SHIFT)) ?
      {{(RB_M2_W - 1) {1'b0}}, 1'b1} : (m2_pipe[11] >> NOISE_FLOOR_SHIFT);
  reg [RB_M2_W-1:0] noise_n12;
  reg [S_W-1:0] signal_n12;

  always @(posedge clk) begin
    noise_n12 <= (noise_n11 < $signed(
        {{(S_W - RB_M2_W + 1) {1'b0}}, noise_floor_n11}
    )) ? noise_floor_n11 : noise_n11[RB_M2_W-1:0];
    signal_n12 <= signal_n11;
  end

  wire [L_W-1:0] signal_log_n15;
  wire [L_W-1:0] noise_log_n15;
  wire [K_W-1:0] count_log_n15;

  rb_hdr_log2 #(
      .IN_W (S_W),
      .INT_W(L_INT_W)
  ) u_signal_log (
      .clk     (clk),
      .lg_x_i  (signal_n12),
      .lg_log_o(signal_log_n15)
  );

  rb_hdr_log2 #(
      .IN_W (RB_M2_W),
      .INT_W(L_INT_W)
  ) u_noise_log (
      .clk     (clk),
      .lg_x_i  (noise_n12),
      .lg_log_o(noise_log_n15)
  );

  rb_hdr_log2 #(
      .IN_W (K_IN_W),
      .INT_W(K_INT_W)
  ) u_count_log (
      .clk     (clk),
      .lg_x_i  ({{(K_IN_W - COUNT_W) {1'b0}}, count_pipe[12]}),
      .lg_log_o(count_log_n15)
  );

  // ratio and scale 4 sqrt(K S) / N in the log domain
  wire [L_W:0] root_sum_n15 = {1'b0, signal_log_n15} + {{(L_W - K_W + 1) {1'b0}}, count_log_n15};
  reg signed [DIFF_W-1:0] ratio_n16;
  reg signed [SCALE_LOG_W-1:0] scale_log_n16;

  always @(posedge clk) begin
    ratio_n16 <= $signed({1'b0, signal_log_n15}) - $signed({1'b0, noise_log_n15});
    scale_log_n16 <= $signed(
        SCALE_OFFSET
    ) + $signed(
        {2'b00, root_sum_n15[L_W:1]}
    ) - $signed(
        {2'b00, noise_log_n15}
    );
  end

  // SNR in dB with 8 fraction bits
  reg signed [SNR_PROD_W-1:0] snr_prod_n17;
  reg signed [SCALE_LOG_W-FRAC_W-1:0] scale_int_n17;
  reg signed [SCALE_LOG_W-FRAC_W-1:0] scale_int_n18;
  wire [MANT_W-1:0] scale_mant_n18;

  rb_hdr_exp2 u_scale_exp (
      .clk          (clk),
      .ex_frac_i    (scale_log_n16[FRAC_W-1:0]),
      .ex_mantissa_o(scale_mant_n18)
  );

  always @(posedge clk) begin
    snr_prod_n17  <= ratio_n16 * $signed({1'b0, SNR_GAIN});
    scale_int_n17 <= scale_log_n16[SCALE_LOG_W-1:FRAC_W];
    scale_int_n18 <= scale_int_n17;
  end

  wire signed [SNR_OUT_W-1:0] snr_n17 = snr_prod_n17[SNR_PROD_W-1:SNR_GAIN_SHIFT];
  reg [RB_SNR_W-1:0] snr_n18;
  reg [RB_SNR_W-1:0] snr_n19;

  // limit to the field's range
  always @(posedge clk) begin
    if (snr_n17 > SNR_HIGH) begin
      snr_n18 <= SNR_HIGH[RB_SNR_W-1:0];
    end else if (snr_n17 < SNR_LOW) begin
      snr_n18 <= SNR_LOW[RB_SNR_W-1:0];
    end else begin
      snr_n18 <= snr_n17[RB_SNR_W-1:0];
    end
    snr_n19 <= snr_n18;
  end

  // scale as an 8-bit mantissa and a right shift
  wire [MANT_W:0] mant_round_n18 = {1'b0, scale_mant_n18} +
      {{(MANT_W - MANT_OUT_W) {1'b0}}, 1'b1, {(MANT_W - MANT_OUT_W - 1) {1'b0}}};
  wire signed [9:0] shift_n18 =
      MANT_POINT - {{2{scale_int_n18[SCALE_LOG_W-FRAC_W-1]}}, scale_int_n18};
  reg [MANT_OUT_W-1:0] mant_n19;
  reg [SHIFT_W-1:0] shift_n19;

  always @(posedge clk) begin
    if (shift_n18 < 0) begin
      mant_n19  <= {MANT_OUT_W{1'b1}};
      shift_n19 <= {SHIFT_W{1'b0}};
    end else begin
      mant_n19 <= mant_round_n18[MANT_W] ? {MANT_OUT_W{1'b1}} :
          mant_round_n18[MANT_W-1-:MANT_OUT_W];
      shift_n19 <= (shift_n18 > SHIFT_MAX) ? SHIFT_MAX[SHIFT_W-1:0] : shift_n18[SHIFT_W-1:0];
    end
  end

  wire unused_bits = &{1'b0, square_log_n6[0], root_shifted_n8[MANT_W+S_W-1],
                       root_shifted_n8[FRAC_W-1:0], snr_prod_n17[SNR_GAIN_SHIFT-1:0],
                       root_sum_n15[0]};

  assign sn_valid_o  = valid_pipe[LATENCY-1];
  assign sn_record_o = record_pipe[LATENCY];
  assign sn_tag_o    = tag_pipe[LATENCY];
  assign sn_snr_o    = snr_n19;
  assign sn_mant_o   = mant_n19;
  assign sn_shift_o  = shift_n19;

endmodule
