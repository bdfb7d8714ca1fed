// Base-2 logarithm
module rb_hdr_log2 #(
    parameter IN_W  = 32,
    parameter INT_W = 6
) (
    input  wire                clk,
    input  wire [    IN_W-1:0] lg_x_i,
    output wire [INT_W+16-1:0] lg_log_o
);

  `include "rb_hdr_log2.vh"

  localparam FRAC_W = 16;
  localparam INDEX_W = 8;
  localparam STEP_W = 9;
  localparam BASE_W = 17;

  // find the leading one; zero gives the logarithm of one
  reg [INT_W-1:0] lead_s0;
  integer b;

  always @* begin
    lead_s0 = {INT_W{1'b0}};
    for (b = 1; b < IN_W; b = b + 1) begin
      if (lg_x_i[b]) begin
        lead_s0 = b[INT_W-1:0];
      end
    end
  end

  reg [INT_W-1:0] lead_s1;
  reg [ IN_W-1:0] x_s1;

  always @(posedge clk) begin
    lead_s1 <= lead_s0;
    x_s1    <= lg_x_i;
  end

  // normalize below the leading one
  wire [  IN_W-1:0] normal_s1 = x_s1 << (IN_W[INT_W:0] - 1'b1 - {1'b0, lead_s1});
  reg  [ INT_W-1:0] lead_s2;
  reg  [FRAC_W-1:0] mantissa_s2;

  always @(posedge clk) begin
    lead_s2     <= lead_s1;
    mantissa_s2 <= normal_s1[IN_W-2-:FRAC_W];
  end

  // interpolate in the table
  wire [BASE_W+STEP_W-1:0] entry_s2 = rb_hdr_log2_table(mantissa_s2[FRAC_W-1-:INDEX_W]);
  wire [STEP_W-1:0] step_s2 = entry_s2[BASE_W+:STEP_W];
  wire [BASE_W-1:0] base_s2 = entry_s2[BASE_W-1:0];
  wire [STEP_W+INDEX_W-1:0] slope_s2 = step_s2 * mantissa_s2[INDEX_W-1:0];
  wire [  BASE_W-1:0] frac_s2 = base_s2 +
      {{(BASE_W - STEP_W) {1'b0}}, slope_s2[STEP_W+INDEX_W-1:INDEX_W]};
  reg [INT_W+FRAC_W-1:0] log_s3;

  always @(posedge clk) begin
    log_s3 <= {lead_s2, frac_s2[FRAC_W-1:0]};
  end

  wire unused_bits = &{1'b0, normal_s1[IN_W-1], normal_s1[IN_W-FRAC_W-2:0], frac_s2[BASE_W-1],
                       slope_s2[INDEX_W-1:0]};

  assign lg_log_o = log_s3;

endmodule
