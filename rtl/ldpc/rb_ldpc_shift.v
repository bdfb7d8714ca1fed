// Cyclic block rotator
module rb_ldpc_shift #(
    parameter ELEM_W = 8
) (
    input  wire                 clk,
    input  wire [64*ELEM_W-1:0] sh_data_i,
    input  wire [         63:0] sh_mask_i,
    input  wire [          5:0] sh_down_i,
    input  wire [          6:0] sh_up_i,
    output wire [64*ELEM_W-1:0] sh_data_o
);

  localparam LANES = 64;
  localparam WIDTH = LANES * ELEM_W;
  localparam [9:0] ELEM = ELEM_W;

  reg  [WIDTH-1:0] down_q;
  reg  [WIDTH-1:0] up_q;
  reg  [      2:0] down_high_q;
  reg  [      3:0] up_high_q;
  reg  [LANES-1:0] mask_q;
  reg  [WIDTH-1:0] data_q;

  wire [WIDTH-1:0] in_mask;
  wire [WIDTH-1:0] out_mask;

  // expand the lane masks to elements
  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_lane
      assign in_mask[r*ELEM_W+:ELEM_W]  = {ELEM_W{sh_mask_i[r]}};
      assign out_mask[r*ELEM_W+:ELEM_W] = {ELEM_W{mask_q[r]}};
    end
  endgenerate

  // Lane r takes lane (r + down) mod Z as the sum of a shift down by down and a shift up by
  // Z - down, so Z need not be a power of two. Lanes at Z and above enter and leave as zero.
  wire [WIDTH-1:0] data_in = sh_data_i & in_mask;
  wire [      9:0] down_low = {7'd0, sh_down_i[2:0]} * ELEM;
  wire [      9:0] up_low = {7'd0, sh_up_i[2:0]} * ELEM;
  wire [      9:0] down_high = {4'd0, down_high_q, 3'd0} * ELEM;
  wire [      9:0] up_high = {3'd0, up_high_q, 3'd0} * ELEM;

  // shift by the low lane bits
  always @(posedge clk) begin
    down_q      <= data_in >> down_low;
    up_q        <= data_in << up_low;
    down_high_q <= sh_down_i[5:3];
    up_high_q   <= sh_up_i[6:3];
    mask_q      <= sh_mask_i;
  end

  // shift by the high lane bits and merge
  always @(posedge clk) begin
    data_q <= ((down_q >> down_high) | (up_q << up_high)) & out_mask;
  end

  assign sh_data_o = data_q;

endmodule
