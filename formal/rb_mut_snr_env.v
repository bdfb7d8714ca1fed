// SNR scale and the soft quantizer that reads it
module rb_mut_snr_env (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sn_valid_i,
    input  wire        sn_record_i,
    input  wire [ 7:0] sn_tag_i,
    input  wire [31:0] sn_m2_i,
    input  wire [47:0] sn_m4_i,
    input  wire [ 7:0] sn_count_i,
    input  wire [11:0] qt_soft_i,
    output wire        sn_valid_o,
    output wire        sn_record_o,
    output wire [ 7:0] sn_tag_o,
    output wire [15:0] sn_snr_o,
    output wire [ 3:0] qt_value_o
);

  wire [7:0] mant;
  wire [5:0] shift;

  rb_hdr_snr u_snr (
      .clk        (clk),
      .rst_n      (rst_n),
      .sn_valid_i (sn_valid_i),
      .sn_record_i(sn_record_i),
      .sn_tag_i   (sn_tag_i),
      .sn_m2_i    (sn_m2_i),
      .sn_m4_i    (sn_m4_i),
      .sn_count_i (sn_count_i),
      .sn_valid_o (sn_valid_o),
      .sn_record_o(sn_record_o),
      .sn_tag_o   (sn_tag_o),
      .sn_snr_o   (sn_snr_o),
      .sn_mant_o  (mant),
      .sn_shift_o (shift)
  );

  // The header unit stores the mantissa and shift with the header result and reads them back
  // only into this quantizer, so any soft value it may meet is applied here.
  rb_hdr_quant u_quant (
      .clk       (clk),
      .qt_soft_i (qt_soft_i),
      .qt_mant_i (mant),
      .qt_shift_i(shift),
      .qt_value_o(qt_value_o)
  );

endmodule
