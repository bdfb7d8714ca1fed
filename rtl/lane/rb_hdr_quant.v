// Soft value quantizer
module rb_hdr_quant (
    input  wire        clk,
    input  wire [11:0] qt_soft_i,
    input  wire [ 7:0] qt_mant_i,
    input  wire [ 5:0] qt_shift_i,
    output wire [ 3:0] qt_value_o
);

  `include "rb_defs.vh"

  localparam MAG_W = RB_SOFT_IN_W;
  localparam MANT_W = 8;
  localparam SHIFT_W = 6;
  localparam PRODUCT_W = MAG_W + MANT_W;
  localparam WIDE_W = 40;
  localparam [RB_SOFT_W-2:0] SOFT_MAX = {(RB_SOFT_W - 1) {1'b1}};

  // scale the magnitude
  wire                 negative_s0 = qt_soft_i[MAG_W-1];
  wire [    MAG_W-1:0] magnitude_s0 = negative_s0 ? (~qt_soft_i + 1'b1) : qt_soft_i;
  reg  [PRODUCT_W-1:0] product_s1;
  reg                  negative_s1;
  reg  [  SHIFT_W-1:0] shift_s1;

  always @(posedge clk) begin
    product_s1  <= magnitude_s0 * qt_mant_i;
    negative_s1 <= negative_s0;
    shift_s1    <= qt_shift_i;
  end

  // round half up, shift and saturate, so the levels stay symmetric
  wire [WIDE_W-1:0] half_s1 = (shift_s1 == {SHIFT_W{1'b0}}) ? {WIDE_W{1'b0}} :
      ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (shift_s1 - 1'b1));
  wire [WIDE_W-1:0] rounded_s1 =
      ({{(WIDE_W - PRODUCT_W) {1'b0}}, product_s1} + half_s1) >> shift_s1;
  wire [RB_SOFT_W-2:0] level_s1 = (rounded_s1 > {{(WIDE_W - RB_SOFT_W + 1) {1'b0}}, SOFT_MAX}) ?
      SOFT_MAX : rounded_s1[RB_SOFT_W-2:0];

  assign qt_value_o = negative_s1 ? (~{1'b0, level_s1} + 1'b1) : {1'b0, level_s1};

endmodule
