// Base-2 exponential of a fraction
module rb_hdr_exp2 (
    input  wire        clk,
    input  wire [15:0] ex_frac_i,
    output wire [16:0] ex_mantissa_o
);

  `include "rb_hdr_exp2.vh"

  localparam FRAC_W = 16;
  localparam INDEX_W = 8;
  localparam STEP_W = 9;
  localparam BASE_W = 17;

  // look up the segment
  reg [BASE_W+STEP_W-1:0] entry_s1;
  reg [INDEX_W-1:0] rest_s1;

  always @(posedge clk) begin
    entry_s1 <= rb_hdr_exp2_table(ex_frac_i[FRAC_W-1-:INDEX_W]);
    rest_s1  <= ex_frac_i[INDEX_W-1:0];
  end

  // interpolate within it
  wire [STEP_W+INDEX_W-1:0] slope_s1 = entry_s1[BASE_W+:STEP_W] * rest_s1;
  reg [BASE_W-1:0] mantissa_s2;

  always @(posedge clk) begin
    mantissa_s2 <= entry_s1[BASE_W-1:0] +
        {{(BASE_W - STEP_W) {1'b0}}, slope_s1[STEP_W+INDEX_W-1:INDEX_W]};
  end

  wire unused_slope = &{1'b0, slope_s1[INDEX_W-1:0]};

  assign ex_mantissa_o = mantissa_s2;

endmodule
