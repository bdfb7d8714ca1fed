// Header result pipeline
module rb_hdr_res #(
    parameter TAG_W = 7
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rs_valid_i,
    input  wire             rs_record_i,
    input  wire [TAG_W-1:0] rs_tag_i,
    input  wire [    383:0] rs_values_i,
    input  wire [     27:0] rs_energy_i,
    input  wire [     31:0] rs_m2_i,
    input  wire [     47:0] rs_m4_i,
    input  wire [      7:0] rs_count_i,
    input  wire [      7:0] rs_thr_i,
    input  wire [     19:0] rs_punct23_i,
    input  wire [     19:0] rs_punct34_i,
    output wire             rs_valid_o,
    output wire             rs_record_o,
    output wire [TAG_W-1:0] rs_tag_o,
    output wire [      1:0] rs_rate_o,
    output wire [      2:0] rs_count_o,
    output wire             rs_spare_o,
    output wire             rs_pass_o,
    output wire [     15:0] rs_snr_o,
    output wire [      7:0] rs_mant_o,
    output wire [      5:0] rs_shift_o,
    output wire [     12:0] rs_len_o
);

  `include "rb_defs.vh"

  localparam INDEX_W = 5;
  localparam MANT_W = 8;
  localparam SHIFT_W = 6;
  localparam FHT_LATENCY = 11;
  localparam SNR_LATENCY = 19;
  localparam LEN_LATENCY = 3;
  localparam FHT_HOLD = SNR_LATENCY - FHT_LATENCY - LEN_LATENCY;
  localparam DECISION_W = INDEX_W + 2;
  localparam DECISION_PASS = 0;
  localparam DECISION_SPARE = 1;
  localparam DECISION_RATE_LSB = 2;
  localparam DECISION_COUNT_LSB = 4;
  localparam DECISION_DEPTH = FHT_HOLD + LEN_LATENCY;

  integer               k;

  // Hadamard decoder and quality check
  wire                  fht_valid;
  wire    [INDEX_W-1:0] fht_index;
  wire                  fht_negative;
  wire                  fht_pass;

  rb_hdr_fht u_fht (
      .clk          (clk),
      .rst_n        (rst_n),
      .fh_valid_i   (rs_valid_i),
      .fh_values_i  (rs_values_i),
      .fh_energy_i  (rs_energy_i),
      .fh_thr_i     (rs_thr_i),
      .fh_valid_o   (fht_valid),
      .fh_index_o   (fht_index),
      .fh_negative_o(fht_negative),
      .fh_pass_o    (fht_pass)
  );

  // SNR and soft scale, launched by a header or by the end of the record's set
  wire                snr_out;
  wire                snr_record;
  wire                snr_valid;
  wire [   TAG_W-1:0] snr_tag;
  wire [RB_SNR_W-1:0] snr_value;
  wire [  MANT_W-1:0] snr_mant;
  wire [ SHIFT_W-1:0] snr_shift;

  rb_hdr_snr #(
      .TAG_W(TAG_W)
  ) u_snr (
      .clk        (clk),
      .rst_n      (rst_n),
      .sn_valid_i (rs_valid_i || rs_record_i),
      .sn_record_i(rs_record_i),
      .sn_tag_i   (rs_tag_i),
      .sn_m2_i    (rs_m2_i),
      .sn_m4_i    (rs_m4_i),
      .sn_count_i (rs_count_i),
      .sn_valid_o (snr_out),
      .sn_record_o(snr_record),
      .sn_tag_o   (snr_tag),
      .sn_snr_o   (snr_value),
      .sn_mant_o  (snr_mant),
      .sn_shift_o (snr_shift)
  );

  assign snr_valid = snr_out && !snr_record;

  // hold the decoded fields until the payload length and SNR are ready
  reg [DECISION_W-1:0] decision_pipe[1:DECISION_DEPTH];
  reg [DECISION_DEPTH:1] decision_valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_pipe <= {DECISION_DEPTH{1'b0}};
    end else begin
      decision_valid_pipe <= {decision_valid_pipe[DECISION_DEPTH-1:1], fht_valid};
    end
  end

  always @(posedge clk) begin
    decision_pipe[1] <= {fht_index, fht_negative, fht_pass};
    for (k = 2; k <= DECISION_DEPTH; k = k + 1) begin
      decision_pipe[k] <= decision_pipe[k-1];
    end
  end

  // payload symbols from the rate and count
  wire [DECISION_W-1:0] len_decision = decision_pipe[FHT_HOLD];
  wire [  RB_POS_W-1:0] payload_len;

  rb_hdr_len u_len (
      .clk         (clk),
      .ln_rate_i   (len_decision[DECISION_RATE_LSB+:2]),
      .ln_count_i  (len_decision[DECISION_COUNT_LSB+:RB_MSG_IDX_W]),
      .ln_punct23_i(rs_punct23_i),
      .ln_punct34_i(rs_punct34_i),
      .ln_len_o    (payload_len)
  );

  wire unused_decision = &{1'b0, len_decision[DECISION_SPARE:DECISION_PASS]};

  // The decoder and the SNR path have fixed latencies, so their results meet here.
  wire [DECISION_W-1:0] decision = decision_pipe[DECISION_DEPTH];
  wire decision_valid = decision_valid_pipe[DECISION_DEPTH];

  assign rs_valid_o = snr_valid && decision_valid;
  assign rs_record_o = snr_out && snr_record;
  assign rs_tag_o = snr_tag;
  assign rs_rate_o = decision[DECISION_RATE_LSB+:2];
  assign rs_count_o = decision[DECISION_COUNT_LSB+:RB_MSG_IDX_W];
  assign rs_spare_o = decision[DECISION_SPARE];
  assign rs_pass_o = decision[DECISION_PASS];
  assign rs_snr_o = snr_value;
  assign rs_mant_o = snr_mant;
  assign rs_shift_o = snr_shift;
  assign rs_len_o = payload_len;

endmodule
