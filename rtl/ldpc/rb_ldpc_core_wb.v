// Decoder core write-back
module rb_ldpc_core_wb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         wb_run_i,
    input  wire         wb_start_i,
    input  wire         wb_flush_i,
    input  wire [  6:0] wb_z_i,
    input  wire [ 63:0] wb_mask_i,
    input  wire [  1:0] wb_offset_i,
    input  wire         wb_et_i,
    input  wire [  5:0] wb_iter_i,
    input  wire         wb_push_i,
    input  wire [319:0] wb_min1_i,
    input  wire [319:0] wb_min2_i,
    input  wire [319:0] wb_index_i,
    input  wire [ 63:0] wb_parity_i,
    input  wire [  3:0] wb_layer_i,
    input  wire [  4:0] wb_block_i,
    input  wire         wb_ifirst_i,
    input  wire         wb_ilast_i,
    input  wire         wb_diff_we_i,
    input  wire [650:0] wb_diff_i,
    output wire         wb_take_o,
    output wire         wb_pop_o,
    output wire         wb_msg_we_o,
    output wire [  8:0] wb_msg_addr_o,
    output wire [ 63:0] wb_msg_data_o,
    output wire         wb_post_we_o,
    output wire [  4:0] wb_post_col_o,
    output wire [511:0] wb_post_data_o,
    output wire         wb_finish_o,
    output wire [  5:0] wb_iterations_o
);

  `include "rb_ldpc_defs.vh"

  localparam LANES = LDPC_ZMAX;
  localparam LANE_MAG_W = LANES * LDPC_MAG_W;
  localparam LANE_DIFF_W = LANES * LDPC_DIFF_W;

  // difference buffer: two layers of the largest weight
  localparam DIFF_DEPTH = 2 * LDPC_NB_MAX;
  localparam DIFF_PTR_W = 6;
  localparam DIFF_PSIGN_LSB = LANE_DIFF_W;
  localparam DIFF_COL_LSB = DIFF_PSIGN_LSB + LANES;
  localparam DIFF_SHIFT_LSB = DIFF_COL_LSB + LDPC_COL_W;
  localparam DIFF_WORD_W = DIFF_SHIFT_LSB + LDPC_SHIFT_W;

  // layer results waiting for write-back
  localparam RQ_DEPTH = 4;
  localparam RQ_PTR_W = 2;

  // layer results
  reg [LANE_MAG_W-1:0] rq_min1_q[0:RQ_DEPTH-1];
  reg [LANE_MAG_W-1:0] rq_min2_q[0:RQ_DEPTH-1];
  reg [LANE_MAG_W-1:0] rq_index_q[0:RQ_DEPTH-1];
  reg [LANES-1:0] rq_parity_q[0:RQ_DEPTH-1];
  reg [LDPC_LAYER_W-1:0] rq_layer_q[0:RQ_DEPTH-1];
  reg [LDPC_NB_W-1:0] rq_weight_q[0:RQ_DEPTH-1];
  reg rq_ifirst_q[0:RQ_DEPTH-1];
  reg rq_ilast_q[0:RQ_DEPTH-1];
  reg [RQ_PTR_W:0] rq_wr_q;
  reg [RQ_PTR_W:0] wb_rq_q;

  // write-back pipeline
  reg [DIFF_PTR_W-1:0] diff_wr_q;
  reg [DIFF_PTR_W-1:0] diff_rd_q;
  reg [LDPC_COL_W-1:0] wb_block_q;
  reg w1_valid_q;
  reg [RQ_PTR_W-1:0] w1_rq_q;
  reg [LDPC_COL_W-1:0] w1_block_q;
  reg w1_last_q;
  reg w2_valid_q;
  reg [LDPC_COL_W-1:0] w2_col_q;
  reg [LDPC_SHIFT_W-1:0] w2_down_q;
  reg [LDPC_Z_W-1:0] w2_up_q;
  reg [LDPC_COL_W-1:0] w2_block_q;
  reg [LDPC_LAYER_W-1:0] w2_layer_q;
  reg w2_last_q;
  reg w2_ifirst_q;
  reg w2_ilast_q;
  reg [LANES-1:0] w2_oldsign_q;
  reg w3_valid_q;
  reg [LDPC_COL_W-1:0] w3_col_q;
  reg w3_end_q;
  reg w3_clean_q;
  reg w4_valid_q;
  reg [LDPC_COL_W-1:0] w4_col_q;
  reg w4_end_q;
  reg w4_clean_q;
  reg [LANES-1:0] check_q;
  reg clean_q;
  reg [LDPC_ITER_W-1:0] wb_iter_q;
  reg [LDPC_ITER_W-1:0] res_iter_q;

  wire [DIFF_WORD_W-1:0] diff_rdata;
  wire [LDPC_COLUMN_W-1:0] up_post;
  wire [LANES-1:0] up_msign;

  // write-back a block a clock, layer after layer
  wire [RQ_PTR_W-1:0] rq_slot = rq_wr_q[RQ_PTR_W-1:0];
  wire wb_avail = wb_rq_q != rq_wr_q;
  wire [RQ_PTR_W-1:0] wb_entry = wb_rq_q[RQ_PTR_W-1:0];
  wire wb_last = ({1'b0, wb_block_q} + 1'b1) == rq_weight_q[wb_entry];
  wire w0 = wb_run_i && wb_avail && !wb_flush_i;

  // queue the layer results and the differences
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_wr_q <= {DIFF_PTR_W{1'b0}};
      rq_wr_q   <= {(RQ_PTR_W + 1) {1'b0}};
    end else if (wb_flush_i) begin
      diff_wr_q <= {DIFF_PTR_W{1'b0}};
      rq_wr_q   <= {(RQ_PTR_W + 1) {1'b0}};
    end else begin
      if (wb_diff_we_i) begin
        diff_wr_q <= diff_wr_q + 1'b1;
      end
      if (wb_push_i) begin
        rq_wr_q <= rq_wr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_push_i) begin
      rq_min1_q[rq_slot]   <= wb_min1_i;
      rq_min2_q[rq_slot]   <= wb_min2_i;
      rq_index_q[rq_slot]  <= wb_index_i;
      rq_parity_q[rq_slot] <= wb_parity_i;
      rq_layer_q[rq_slot]  <= wb_layer_i;
      rq_weight_q[rq_slot] <= {1'b0, wb_block_i} + 1'b1;
      rq_ifirst_q[rq_slot] <= wb_ifirst_i;
      rq_ilast_q[rq_slot]  <= wb_ilast_i;
    end
  end

  rb_ram_1r1w #(
      .DEPTH(DIFF_DEPTH),
      .WIDTH(DIFF_WORD_W)
  ) u_diff (
      .clk        (clk),
      .ram_re_i   (w0),
      .ram_raddr_i(diff_rd_q),
      .ram_rdata_o(diff_rdata),
      .ram_we_i   (wb_diff_we_i),
      .ram_waddr_i(diff_wr_q),
      .ram_wdata_i(wb_diff_i)
  );

  // read the differences in layer order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rq_q    <= {(RQ_PTR_W + 1) {1'b0}};
      wb_block_q <= {LDPC_COL_W{1'b0}};
      diff_rd_q  <= {DIFF_PTR_W{1'b0}};
      w1_valid_q <= 1'b0;
    end else if (wb_flush_i) begin
      wb_rq_q    <= {(RQ_PTR_W + 1) {1'b0}};
      wb_block_q <= {LDPC_COL_W{1'b0}};
      diff_rd_q  <= {DIFF_PTR_W{1'b0}};
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= w0;
      if (w0) begin
        diff_rd_q <= diff_rd_q + 1'b1;
        if (wb_last) begin
          wb_rq_q    <= wb_rq_q + 1'b1;
          wb_block_q <= {LDPC_COL_W{1'b0}};
        end else begin
          wb_block_q <= wb_block_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    w1_rq_q    <= wb_entry;
    w1_block_q <= wb_block_q;
    w1_last_q  <= wb_last;
  end

  // new posteriors
  wire [LDPC_SHIFT_W-1:0] w1_shift = diff_rdata[DIFF_SHIFT_LSB+:LDPC_SHIFT_W];
  wire w1_unshifted = w1_shift == 0;
  wire [LDPC_SHIFT_W-1:0] w1_back = wb_z_i[LDPC_SHIFT_W-1:0] - w1_shift;

  rb_ldpc_core_update u_update (
      .clk        (clk),
      .up_offset_i(wb_offset_i),
      .up_diff_i  (diff_rdata[0+:LANE_DIFF_W]),
      .up_min1_i  (rq_min1_q[w1_rq_q]),
      .up_min2_i  (rq_min2_q[w1_rq_q]),
      .up_index_i (rq_index_q[w1_rq_q]),
      .up_parity_i(rq_parity_q[w1_rq_q]),
      .up_block_i (w1_block_q),
      .up_post_o  (up_post),
      .up_msign_o (up_msign)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
      w4_valid_q <= 1'b0;
    end else begin
      w2_valid_q <= w1_valid_q && !wb_flush_i;
      w3_valid_q <= w2_valid_q && !wb_flush_i;
      w4_valid_q <= w3_valid_q && !wb_flush_i;
    end
  end

  always @(posedge clk) begin
    w2_col_q     <= diff_rdata[DIFF_COL_LSB+:LDPC_COL_W];
    w2_down_q    <= w1_unshifted ? {LDPC_SHIFT_W{1'b0}} : w1_back;
    w2_up_q      <= w1_unshifted ? wb_z_i : {1'b0, w1_shift};
    w2_block_q   <= w1_block_q;
    w2_layer_q   <= rq_layer_q[w1_rq_q];
    w2_last_q    <= w1_last_q;
    w2_ifirst_q  <= rq_ifirst_q[w1_rq_q];
    w2_ilast_q   <= rq_ilast_q[w1_rq_q];
    w2_oldsign_q <= diff_rdata[DIFF_PSIGN_LSB+:LANES];
  end

  // Check the written decisions of every row and note any change of sign. The iteration's
  // flag travels with its last block, because the next iteration may already be writing back.
  wire [LANES-1:0] w2_hard;
  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_hard
      assign w2_hard[r] = up_post[r*LDPC_LLR_W+LDPC_LLR_W-1];
    end
  endgenerate

  wire w2_first = w2_block_q == 0;
  wire [LANES-1:0] check_sum = ((w2_first ? {LANES{1'b0}} : check_q) ^ w2_hard) & wb_mask_i;
  wire w2_changed = ((w2_hard ^ w2_oldsign_q) & wb_mask_i) != 0;
  wire w2_row_fail = w2_last_q && (check_sum != 0);
  wire w2_clean = ((w2_ifirst_q && w2_first) ? 1'b1 : clean_q) && !w2_changed && !w2_row_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= {LANES{1'b0}};
      clean_q <= 1'b0;
    end else if (w2_valid_q) begin
      check_q <= check_sum;
      clean_q <= w2_clean;
    end
  end

  always @(posedge clk) begin
    w3_col_q   <= w2_col_q;
    w3_end_q   <= w2_last_q && w2_ilast_q;
    w3_clean_q <= w2_clean;
    w4_col_q   <= w3_col_q;
    w4_end_q   <= w3_end_q;
    w4_clean_q <= w3_clean_q;
  end

  rb_ldpc_shift #(
      .ELEM_W(LDPC_LLR_W)
  ) u_rotate (
      .clk      (clk),
      .sh_data_i(up_post),
      .sh_mask_i(wb_mask_i),
      .sh_down_i(w2_down_q),
      .sh_up_i  (w2_up_q),
      .sh_data_o(wb_post_data_o)
  );

  // end decoding after the last iteration or when early termination holds
  wire w4_iter_end = w4_valid_q && w4_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_iter_q  <= {LDPC_ITER_W{1'b0}};
      res_iter_q <= {LDPC_ITER_W{1'b0}};
    end else if (wb_start_i) begin
      wb_iter_q <= {LDPC_ITER_W{1'b0}};
    end else if (w4_iter_end) begin
      wb_iter_q  <= wb_iter_q + 1'b1;
      res_iter_q <= wb_iter_q + 1'b1;
    end
  end

  assign wb_take_o = w0;
  assign wb_pop_o = w1_valid_q && w1_last_q;
  assign wb_msg_we_o = w2_valid_q;
  assign wb_msg_addr_o = {w2_layer_q, w2_block_q};
  assign wb_msg_data_o = up_msign;
  assign wb_post_we_o = w4_valid_q;
  assign wb_post_col_o = w4_col_q;
  assign wb_finish_o = wb_run_i && w4_iter_end &&
      ((wb_et_i && w4_clean_q) || (wb_iter_q + 1'b1 == wb_iter_i));
  assign wb_iterations_o = res_iter_q;

endmodule
