// Record layout
module rb_rec_build (
    input  wire [  5:0] ch_i,
    input  wire [  1:0] rate_i,
    input  wire [  2:0] msg_idx_i,
    input  wire [  2:0] count_i,
    input  wire         spare_i,
    input  wire [255:0] bits_i,
    input  wire         crc_ok_i,
    input  wire [ 31:0] crc_value_i,
    input  wire [ 15:0] bit_errors_i,
    input  wire         lock_i,
    input  wire         alarm_i,
    input  wire [ 63:0] time_i,
    input  wire [ 15:0] freq_i,
    input  wire [ 15:0] snr_i,
    input  wire [ 15:0] bseq_i,
    input  wire [ 31:0] seq_i,
    output wire [511:0] record_o
);

  localparam MSG_BYTES = 32;
  localparam INFO_W = 32;
  localparam INFO_USED_W = 18;

  wire [255:0] msg_bytes;
  wire [INFO_W-1:0] info;
  genvar k;

  // byte k holds message bits 8k to 8k+7 with the first in bit 7, and bit 255 is message bit 0
  generate
    for (k = 0; k < MSG_BYTES; k = k + 1) begin : g_byte
      assign msg_bytes[8*k+:8] = bits_i[8*(MSG_BYTES-1-k)+:8];
    end
  endgenerate

  // information word
  assign info = {
    {(INFO_W - INFO_USED_W) {1'b0}},
    alarm_i,
    lock_i,
    crc_ok_i,
    spare_i,
    count_i,
    msg_idx_i,
    rate_i,
    ch_i
  };

  // little-endian fields from byte 0 up
  assign record_o = {
    32'h0000_0000, crc_value_i, freq_i, snr_i, bit_errors_i, bseq_i, info, seq_i, time_i, msg_bytes
  };

endmodule
