// Detector vectoring CORDIC
module rb_det_cordic #(
    parameter IN_W = 21,
    parameter STEPS = 16,
    parameter ANGLE_W = 20,
    parameter GUARD = 2,
    parameter MAG_W = 22
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid_i,
    input  wire [   IN_W-1:0] in_x_i,
    input  wire [   IN_W-1:0] in_y_i,
    output wire               out_valid_o,
    output wire [  MAG_W-1:0] out_mag_o,
    output wire [ANGLE_W-1:0] out_angle_o
);

  `include "rb_det_tables.vh"

  // two bits of growth (gain and diagonal) above the guard bits
  localparam XY_W = IN_W + 2 + GUARD;
  localparam [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  reg  [    STEPS:0] valid_q;
  reg  [   XY_W-1:0] x_q      [0:STEPS];
  reg  [   XY_W-1:0] y_q      [0:STEPS];
  reg  [ANGLE_W-1:0] z_q      [0:STEPS];

  wire [   XY_W-1:0] in_x_ext;
  wire [   XY_W-1:0] in_y_ext;

  assign in_x_ext = {{(XY_W - IN_W - GUARD) {in_x_i[IN_W-1]}}, in_x_i, {GUARD{1'b0}}};
  assign in_y_ext = {{(XY_W - IN_W - GUARD) {in_y_i[IN_W-1]}}, in_y_i, {GUARD{1'b0}}};

  // track occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(STEPS + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[STEPS-1:0], in_valid_i};
    end
  end

  // fold the left half-plane onto the right
  always @(posedge clk) begin
    if (in_x_ext[XY_W-1]) begin
      x_q[0] <= -in_x_ext;
      y_q[0] <= -in_y_ext;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= in_x_ext;
      y_q[0] <= in_y_ext;
      z_q[0] <= {ANGLE_W{1'b0}};
    end
  end

  // rotate towards the positive x axis, one step a stage
  genvar i;
  generate
    for (i = 0; i < STEPS; i = i + 1) begin : g_step
      localparam [ANGLE_W-1:0] ATAN = rb_det_atan(i);
      wire [XY_W-1:0] x_shift = $signed(x_q[i]) >>> i;
      wire [XY_W-1:0] y_shift = $signed(y_q[i]) >>> i;

      always @(posedge clk) begin
        if (!y_q[i][XY_W-1]) begin
          x_q[i+1] <= x_q[i] + y_shift;
          y_q[i+1] <= y_q[i] - x_shift;
          z_q[i+1] <= z_q[i] + ATAN;
        end else begin
          x_q[i+1] <= x_q[i] - y_shift;
          y_q[i+1] <= y_q[i] + x_shift;
          z_q[i+1] <= z_q[i] - ATAN;
        end
      end
    end
  endgenerate

  assign out_valid_o = valid_q[STEPS];
  assign out_mag_o   = x_q[STEPS][GUARD+:MAG_W];
  assign out_angle_o = z_q[STEPS];

endmodule
