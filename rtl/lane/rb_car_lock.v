// Carrier lock decision
module rb_car_lock #(
    parameter AVG_W   = 31,
    parameter POWER_W = 30
) (
    input  wire               clk,
    input  wire [  AVG_W-1:0] lk_real_i,
    input  wire [POWER_W-1:0] lk_power_i,
    input  wire [       15:0] lk_thr_i,
    output wire               lk_lock_o
);

  localparam THR_W = 16;
  localparam HALF_W = (POWER_W + 1) / 2;
  localparam PRODUCT_W = THR_W + POWER_W;

  reg [THR_W+POWER_W-HALF_W-1:0] high_s1;
  reg [        THR_W+HALF_W-1:0] low_s1;
  reg [               AVG_W-1:0] real_s1;

  // split the threshold product
  always @(posedge clk) begin
    high_s1 <= lk_thr_i * lk_power_i[POWER_W-1:HALF_W];
    low_s1  <= lk_thr_i * lk_power_i[HALF_W-1:0];
    real_s1 <= lk_real_i;
  end

  reg [PRODUCT_W-1:0] product_s2;
  reg [    AVG_W-1:0] real_s2;

  // sum the halves
  always @(posedge clk) begin
    product_s2 <= {high_s1, {HALF_W{1'b0}}} + {{(PRODUCT_W - THR_W - HALF_W) {1'b0}}, low_s1};
    real_s2    <= real_s1;
  end

  // the average is one bit wider than the power, so the shifted value fills the product
  wire [PRODUCT_W-1:0] scaled_real_s2 = {real_s2[AVG_W-2:0], {THR_W{1'b0}}};
  reg lock_s3;

  // compare without a divide
  always @(posedge clk) begin
    lock_s3 <= !real_s2[AVG_W-1] && (scaled_real_s2 >= product_s2);
  end

  assign lk_lock_o = lock_s3;

endmodule
