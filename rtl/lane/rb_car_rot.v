// Carrier derotator
module rb_car_rot (
    input  wire        clk,
    input  wire [31:0] rot_theta_i,
    input  wire [11:0] rot_i_i,
    input  wire [11:0] rot_q_i,
    output wire [12:0] rot_i_o,
    output wire [12:0] rot_q_o
);

  `include "rb_car_sincos.vh"

  localparam SAMPLE_W = 12;
  localparam TRIG_W = 12;
  localparam PRODUCT_W = SAMPLE_W + TRIG_W;
  localparam OUT_W = 13;
  localparam INDEX_W = 10;
  localparam TRIG_SHIFT = 11;

  // round the phase to the table grid
  wire [INDEX_W-1:0] index_s0 = rot_theta_i[31:32-INDEX_W] + {{(INDEX_W - 1) {1'b0}},
                                                                rot_theta_i[31-INDEX_W]};

  reg [2*TRIG_W-1:0] table_s1;
  reg [1:0] quadrant_s1;
  reg [SAMPLE_W-1:0] i_s1;
  reg [SAMPLE_W-1:0] q_s1;

  // look up the first quadrant
  always @(posedge clk) begin
    table_s1    <= rb_car_sincos(index_s0[INDEX_W-3:0]);
    quadrant_s1 <= index_s0[INDEX_W-1:INDEX_W-2];
    i_s1        <= rot_i_i;
    q_s1        <= rot_q_i;
  end

  wire signed [  TRIG_W-1:0] base_cos_s1 = table_s1[2*TRIG_W-1:TRIG_W];
  wire signed [  TRIG_W-1:0] base_sin_s1 = table_s1[TRIG_W-1:0];
  reg signed  [  TRIG_W-1:0] cos_s2;
  reg signed  [  TRIG_W-1:0] sin_s2;
  reg signed  [SAMPLE_W-1:0] i_s2;
  reg signed  [SAMPLE_W-1:0] q_s2;

  // unfold the quadrant
  always @(posedge clk) begin
    case (quadrant_s1)
      2'd0: begin
        cos_s2 <= base_cos_s1;
        sin_s2 <= base_sin_s1;
      end
      2'd1: begin
        cos_s2 <= -base_sin_s1;
        sin_s2 <= base_cos_s1;
      end
      2'd2: begin
        cos_s2 <= -base_cos_s1;
        sin_s2 <= -base_sin_s1;
      end
      default: begin
        cos_s2 <= base_sin_s1;
        sin_s2 <= -base_cos_s1;
      end
    endcase
    i_s2 <= i_s1;
    q_s2 <= q_s1;
  end

  reg signed [PRODUCT_W-1:0] i_cos_s3;
  reg signed [PRODUCT_W-1:0] q_sin_s3;
  reg signed [PRODUCT_W-1:0] q_cos_s3;
  reg signed [PRODUCT_W-1:0] i_sin_s3;

  // multiply by the conjugate phasor
  always @(posedge clk) begin
    i_cos_s3 <= i_s2 * cos_s2;
    q_sin_s3 <= q_s2 * sin_s2;
    q_cos_s3 <= q_s2 * cos_s2;
    i_sin_s3 <= i_s2 * sin_s2;
  end

  wire signed [PRODUCT_W:0] real_sum_s3 = i_cos_s3 + q_sin_s3 + (1 <<< (TRIG_SHIFT - 1));
  wire signed [PRODUCT_W:0] imag_sum_s3 = q_cos_s3 - i_sin_s3 + (1 <<< (TRIG_SHIFT - 1));
  wire unused_sum_bits = &{1'b0, real_sum_s3[PRODUCT_W], real_sum_s3[TRIG_SHIFT-1:0],
                           imag_sum_s3[PRODUCT_W], imag_sum_s3[TRIG_SHIFT-1:0]};
  reg signed [OUT_W-1:0] i_s4;
  reg signed [OUT_W-1:0] q_s4;

  // sum and drop the table scale
  always @(posedge clk) begin
    i_s4 <= real_sum_s3[TRIG_SHIFT+OUT_W-1:TRIG_SHIFT];
    q_s4 <= imag_sum_s3[TRIG_SHIFT+OUT_W-1:TRIG_SHIFT];
  end

  assign rot_i_o = i_s4;
  assign rot_q_o = q_s4;

endmodule
