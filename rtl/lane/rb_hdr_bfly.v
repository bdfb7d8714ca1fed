// Hadamard butterfly stage
module rb_hdr_bfly #(
    parameter POINTS = 32,
    parameter IN_W   = 12,
    parameter SPAN   = 1
) (
    input  wire                       clk,
    input  wire [    POINTS*IN_W-1:0] bf_values_i,
    output wire [POINTS*(IN_W+1)-1:0] bf_values_o
);

  localparam OUT_W = IN_W + 1;

  reg [POINTS*OUT_W-1:0] sums;
  reg [POINTS*OUT_W-1:0] values_q;
  reg signed [OUT_W-1:0] upper;
  reg signed [OUT_W-1:0] lower;
  integer base;
  integer j;

  // add and subtract pairs SPAN apart
  always @* begin
    sums = {POINTS * OUT_W{1'b0}};
    for (base = 0; base < POINTS; base = base + 2 * SPAN) begin
      for (j = base; j < base + SPAN; j = j + 1) begin
        upper = $signed({bf_values_i[j*IN_W+IN_W-1], bf_values_i[j*IN_W+:IN_W]});
        lower = $signed({bf_values_i[(j+SPAN)*IN_W+IN_W-1], bf_values_i[(j+SPAN)*IN_W+:IN_W]});
        sums[j*OUT_W+:OUT_W] = upper + lower;
        sums[(j+SPAN)*OUT_W+:OUT_W] = upper - lower;
      end
    end
  end

  always @(posedge clk) begin
    values_q <= sums;
  end

  assign bf_values_o = values_q;

endmodule
