// Decoder core posterior update
module rb_ldpc_core_update (
    input  wire         clk,
    input  wire [  1:0] up_offset_i,
    input  wire [575:0] up_diff_i,
    input  wire [319:0] up_min1_i,
    input  wire [319:0] up_min2_i,
    input  wire [319:0] up_index_i,
    input  wire [ 63:0] up_parity_i,
    input  wire [  4:0] up_block_i,
    output wire [511:0] up_post_o,
    output wire [ 63:0] up_msign_o
);

  `include "rb_ldpc_defs.vh"

  localparam LANES = LDPC_ZMAX;
  localparam MSG_W = LDPC_MAG_W + 1;
  localparam SUM_W = LDPC_DIFF_W + 1;
  localparam [SUM_W-1:0] POST_MAX = LDPC_POST_MAX;
  localparam [SUM_W-1:0] POST_MIN = -POST_MAX;

  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_row
      reg  [ LDPC_LLR_W-1:0] post_q;
      reg                    msign_q;

      // new message of this block
      wire [LDPC_DIFF_W-1:0] diff = up_diff_i[r*LDPC_DIFF_W+:LDPC_DIFF_W];
      wire [ LDPC_MAG_W-1:0] min1 = up_min1_i[r*LDPC_MAG_W+:LDPC_MAG_W];
      wire [ LDPC_MAG_W-1:0] min2 = up_min2_i[r*LDPC_MAG_W+:LDPC_MAG_W];
      wire [ LDPC_COL_W-1:0] index = up_index_i[r*LDPC_MAG_W+:LDPC_MAG_W];
      wire [ LDPC_MAG_W-1:0] offset = {3'd0, up_offset_i};
      wire [ LDPC_MAG_W-1:0] chosen = (index == up_block_i) ? min2 : min1;
      wire [ LDPC_MAG_W-1:0] mag = (chosen > offset) ? chosen - offset : 5'd0;
      wire                   msign = up_parity_i[r] ^ diff[LDPC_DIFF_W-1];
      wire [      MSG_W-1:0] msg = msign ? -{1'b0, mag} : {1'b0, mag};

      // add it back and saturate
      wire [      SUM_W-1:0] sum = {diff[LDPC_DIFF_W-1], diff} + {{4{msg[MSG_W-1]}}, msg};
      wire                   over = !sum[SUM_W-1] && (sum > POST_MAX);
      wire                   under = sum[SUM_W-1] && (sum < POST_MIN);

      always @(posedge clk) begin
        post_q  <= over ? POST_MAX[LDPC_LLR_W-1:0] :
            (under ? POST_MIN[LDPC_LLR_W-1:0] : sum[LDPC_LLR_W-1:0]);
        msign_q <= msign;
      end

      assign up_post_o[r*LDPC_LLR_W+:LDPC_LLR_W] = post_q;
      assign up_msign_o[r] = msign_q;
    end
  endgenerate

endmodule
