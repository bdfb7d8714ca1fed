// Check-node units of one layer
module rb_ldpc_cnu (
    input  wire         clk,
    input  wire [  1:0] cn_offset_i,
    input  wire [959:0] cn_comp_i,
    input  wire [ 63:0] cn_sign_i,
    input  wire [  4:0] cn_block1_i,
    input  wire         cn_zero1_i,
    input  wire [511:0] cn_post3_i,
    input  wire         cn_valid4_i,
    input  wire         cn_first4_i,
    input  wire [  4:0] cn_block4_i,
    output wire [575:0] cn_diff_o,
    output wire [ 63:0] cn_psign_o,
    output wire [319:0] cn_min1_o,
    output wire [319:0] cn_min2_o,
    output wire [319:0] cn_index_o,
    output wire [ 63:0] cn_parity_o,
    output wire [959:0] cn_comp_o
);

  `include "rb_ldpc_defs.vh"

  localparam LANES = LDPC_ZMAX;
  localparam MSG_W = LDPC_MAG_W + 1;
  localparam COMP_W = 3 * LDPC_MAG_W;
  localparam [LDPC_MAG_W-1:0] MAG_MAX = LDPC_MAG_MAX;
  localparam [LDPC_DIFF_W-1:0] DIFF_MAG_MAX = LDPC_MAG_MAX;

  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_row
      reg  [      MSG_W-1:0] old1_q;
      reg  [      MSG_W-1:0] old2_q;
      reg  [LDPC_DIFF_W-1:0] diff_q;
      reg  [ LDPC_MAG_W-1:0] mag_q;
      reg                    neg_q;
      reg                    psign_q;
      reg  [ LDPC_MAG_W-1:0] min1_q;
      reg  [ LDPC_MAG_W-1:0] min2_q;
      reg  [ LDPC_COL_W-1:0] index_q;
      reg                    parity_q;

      // regenerate the old message of this block
      wire [ LDPC_MAG_W-1:0] comp_min1 = cn_comp_i[r*COMP_W+:LDPC_MAG_W];
      wire [ LDPC_MAG_W-1:0] comp_min2 = cn_comp_i[r*COMP_W+LDPC_MAG_W+:LDPC_MAG_W];
      wire [ LDPC_COL_W-1:0] comp_index = cn_comp_i[r*COMP_W+2*LDPC_MAG_W+:LDPC_MAG_W];
      wire [ LDPC_MAG_W-1:0] old_min = (comp_index == cn_block1_i) ? comp_min2 : comp_min1;
      wire [ LDPC_MAG_W-1:0] old_offset = {3'd0, cn_offset_i};
      wire [ LDPC_MAG_W-1:0] old_mag = (old_min > old_offset) ? old_min - old_offset : 5'd0;
      wire [      MSG_W-1:0] old_msg = cn_sign_i[r] ? -{1'b0, old_mag} : {1'b0, old_mag};

      always @(posedge clk) begin
        old1_q <= cn_zero1_i ? {MSG_W{1'b0}} : old_msg;
        old2_q <= old1_q;
      end

      // difference, its magnitude and sign
      wire [ LDPC_LLR_W-1:0] post = cn_post3_i[r*LDPC_LLR_W+:LDPC_LLR_W];
      wire [LDPC_DIFF_W-1:0] diff = {post[LDPC_LLR_W-1], post} - {{3{old2_q[MSG_W-1]}}, old2_q};
      wire [LDPC_DIFF_W-1:0] diff_abs = diff[LDPC_DIFF_W-1] ? -diff : diff;

      always @(posedge clk) begin
        diff_q  <= diff;
        mag_q   <= (diff_abs > DIFF_MAG_MAX) ? MAG_MAX : diff_abs[LDPC_MAG_W-1:0];
        neg_q   <= diff[LDPC_DIFF_W-1];
        psign_q <= post[LDPC_LLR_W-1];
      end

      // fold into the row minima, starting afresh at a layer's first block
      wire [LDPC_MAG_W-1:0] base_min1 = cn_first4_i ? MAG_MAX : min1_q;
      wire [LDPC_MAG_W-1:0] base_min2 = cn_first4_i ? MAG_MAX : min2_q;
      wire [LDPC_COL_W-1:0] base_index = cn_first4_i ? {LDPC_COL_W{1'b0}} : index_q;
      wire base_parity = cn_first4_i ? 1'b0 : parity_q;
      wire below_min1 = mag_q < base_min1;
      wire below_min2 = mag_q < base_min2;
      wire [LDPC_MAG_W-1:0] next_min1 = below_min1 ? mag_q : base_min1;
      wire [LDPC_MAG_W-1:0] next_min2 = below_min1 ? base_min1 : (below_min2 ? mag_q : base_min2);
      wire [LDPC_COL_W-1:0] next_index = below_min1 ? cn_block4_i : base_index;
      wire next_parity = base_parity ^ neg_q;

      always @(posedge clk) begin
        if (cn_valid4_i) begin
          min1_q   <= next_min1;
          min2_q   <= next_min2;
          index_q  <= next_index;
          parity_q <= next_parity;
        end
      end

      assign cn_diff_o[r*LDPC_DIFF_W+:LDPC_DIFF_W] = diff_q;
      assign cn_psign_o[r] = psign_q;
      assign cn_min1_o[r*LDPC_MAG_W+:LDPC_MAG_W] = next_min1;
      assign cn_min2_o[r*LDPC_MAG_W+:LDPC_MAG_W] = next_min2;
      assign cn_index_o[r*LDPC_MAG_W+:LDPC_MAG_W] = next_index;
      assign cn_parity_o[r] = next_parity;
      assign cn_comp_o[r*COMP_W+:COMP_W] = {index_q, min2_q, min1_q};
    end
  endgenerate

endmodule
