// LDPC decoder core
// The core number only names the instance in checker messages.
/* verilator lint_off UNUSEDPARAM */
module rb_ldpc_core #(
    parameter CORE_ID = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input  wire         clk,
    input  wire         rst_n,
    output wire         ld_free_o,
    input  wire         ld_we_i,
    input  wire [  4:0] ld_col_i,
    input  wire [511:0] ld_data_i,
    input  wire         ld_start_i,
    input  wire [ 29:0] ld_params_i,
    output wire         tbl_req_o,
    output wire [ 10:0] tbl_addr_o,
    input  wire         tbl_gnt_i,
    input  wire [ 11:0] tbl_data_i,
    output wire         res_valid_o,
    output wire [ 19:0] res_status_o,
    input  wire         res_rd_i,
    input  wire [  3:0] res_beat_i,
    output wire [127:0] res_data_o,
    input  wire         res_done_i,
    output wire         busy_o
);

  `include "rb_ldpc_defs.vh"

  localparam LANES = LDPC_ZMAX;
  localparam COLS = LDPC_NB_MAX;
  localparam LANE_MAG_W = LANES * LDPC_MAG_W;
  localparam LANE_DIFF_W = LANES * LDPC_DIFF_W;
  localparam COMP_W = 3 * LANE_MAG_W;
  localparam COMP_DEPTH = 32;
  localparam MSG_DEPTH = LDPC_MB_MAX * LDPC_NB_MAX;
  localparam MSG_ADDR_W = LDPC_LAYER_W + LDPC_COL_W;

  // difference buffer: two layers of the largest weight
  localparam DIFF_DEPTH = 2 * LDPC_NB_MAX;
  localparam DIFF_USED_W = 7;
  localparam [DIFF_USED_W-1:0] DIFF_FULL = DIFF_DEPTH;

  // layer results reserved ahead of write-back
  localparam RQ_DEPTH = 4;
  localparam RQ_USED_W = 3;
  localparam [RQ_USED_W-1:0] RQ_FULL = RQ_DEPTH;

  // output slots
  localparam SLOT_COUNT_W = 2;
  localparam [SLOT_COUNT_W-1:0] SLOTS = 2;

  // block information through the read pipeline
  localparam RM_COL_LSB = 0;
  localparam RM_SHIFT_LSB = RM_COL_LSB + LDPC_COL_W;
  localparam RM_BLOCK_LSB = RM_SHIFT_LSB + LDPC_SHIFT_W;
  localparam RM_LAYER_LSB = RM_BLOCK_LSB + LDPC_COL_W;
  localparam RM_LAST = RM_LAYER_LSB + LDPC_LAYER_W;
  localparam RM_IFIRST = RM_LAST + 1;
  localparam RM_ILAST = RM_IFIRST + 1;
  localparam RM_W = RM_ILAST + 1;

  // states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_START = 3'd1;
  localparam [ST_W-1:0] ST_DECODE = 3'd2;
  localparam [ST_W-1:0] ST_ERROR = 3'd3;
  localparam [ST_W-1:0] ST_SLOT = 3'd4;
  localparam [ST_W-1:0] ST_FINAL = 3'd5;
  localparam [ST_W-1:0] ST_DRAIN = 3'd6;
  localparam [ST_W-1:0] ST_SYND = 3'd7;

  localparam [LDPC_ITER_W-1:0] ONE_PASS = 1;
  localparam [LDPC_RES_W-1:0] RES_TABLE_ERR = 1 << LDPC_RES_TABLE_ERR;

  reg [ST_W-1:0] state_q;

  // buffers and parameters
  reg load_buf_q;
  reg dec_buf_q;
  reg loaded_q;
  reg [LDPC_PAR_W-1:0] next_params_q;
  reg [LDPC_Z_W-1:0] z_q;
  reg [LDPC_NB_W-1:0] nb_q;
  reg [LDPC_MB_W-1:0] mb_q;
  reg [LDPC_ITER_W-1:0] iter_q;
  reg et_q;
  reg [LDPC_OFFSET_W-1:0] offset_q;
  reg [LDPC_PROF_W-1:0] prof_q;
  reg [LDPC_NB_W-1:0] kb_q;
  reg [LANES-1:0] mask_q;

  // issue
  reg [LDPC_LAYER_W-1:0] iss_layer_q;
  reg [LDPC_COL_W-1:0] iss_block_q;
  reg iss_zero_q;
  reg [COLS-1:0] dup_q;
  reg [COLS-1:0] pend_q;
  reg [DIFF_USED_W-1:0] diff_used_q;
  reg [RQ_USED_W-1:0] rq_used_q;

  // read pipeline
  reg r1_valid_q;
  reg r2_valid_q;
  reg r3_valid_q;
  reg r4_valid_q;
  reg [RM_W-1:0] r1_meta_q;
  reg [RM_W-1:0] r2_meta_q;
  reg [RM_W-1:0] r3_meta_q;
  reg [RM_W-1:0] r4_meta_q;
  reg r1_zero_q;
  reg comp_we_q;
  reg [LDPC_LAYER_W-1:0] comp_layer_q;



  // final pass and syndrome
  reg [LDPC_COL_W-1:0] fin_col_q;
  reg f1_valid_q;
  reg [LDPC_COL_W-1:0] f1_col_q;
  reg [LDPC_MB_W-1:0] sy_lasts_q;
  reg sy_first_q;

  // output slots
  reg slot_wr_q;
  reg slot_rd_q;
  reg [SLOT_COUNT_W-1:0] slot_count_q;
  reg [LDPC_RES_W-1:0] slot_status_q[0:1];

  // memory ports
  wire [LDPC_COLUMN_W-1:0] post_rdata[0:1];
  wire [LANES-1:0] msg_rdata;
  wire [COMP_W-1:0] comp_rdata;
  wire [LANES-1:0] insign_rdata;

  // table entries
  wire fe_valid;
  wire [LDPC_COL_W-1:0] fe_col;
  wire [LDPC_SHIFT_W-1:0] fe_shift;
  wire fe_last;
  wire fe_err;

  // check-node outputs
  wire [LANE_DIFF_W-1:0] cn_diff;
  wire [LANES-1:0] cn_psign;
  wire [LANE_MAG_W-1:0] cn_min1;
  wire [LANE_MAG_W-1:0] cn_min2;
  wire [LANE_MAG_W-1:0] cn_index;
  wire [LANES-1:0] cn_parity;
  wire [COMP_W-1:0] cn_comp;

  // rotated columns
  wire [LDPC_COLUMN_W-1:0] read_rot;

  // final pass outputs
  wire fi_ob_we;
  wire [LDPC_OUT_BEAT_W-1:0] fi_ob_beat;
  wire [LDPC_BEAT_W-1:0] fi_ob_data;
  wire [LDPC_FLIP_W-1:0] fi_flips;
  wire fi_parity;
  wire fi_idle;

  wire decoding = state_q == ST_DECODE;

  // issue a block when its column is not pending and the buffers have room
  wire head = decoding && fe_valid;
  wire dup = dup_q[fe_col];
  wire table_err = head && (fe_err || dup);
  wire col_busy = pend_q[fe_col];
  wire diff_room = diff_used_q != DIFF_FULL;
  wire rq_room = !fe_last || (rq_used_q != RQ_FULL);
  wire wb_finish;
  wire wb_take;
  wire wb_pop;
  wire wb_msg_we;
  wire [MSG_ADDR_W-1:0] wb_msg_addr;
  wire [LANES-1:0] wb_msg_data;
  wire wb_post_we;
  wire [LDPC_COL_W-1:0] wb_post_col;
  wire [LDPC_COLUMN_W-1:0] wb_post_data;
  wire [LDPC_ITER_W-1:0] wb_iterations;
  wire issue = head && !fe_err && !dup && !col_busy && diff_room && rq_room && !wb_finish;
  wire flush = decoding && (wb_finish || table_err);
  wire iss_ilast = {1'b0, iss_layer_q} == mb_q - 1'b1;
  wire [RM_W-1:0] iss_meta = {
    iss_ilast, iss_layer_q == 0, fe_last, iss_layer_q, iss_block_q, fe_shift, fe_col
  };

  wire rq_push = r4_valid_q && r4_meta_q[RM_LAST];
  wire [LDPC_COL_W-1:0] r4_block = r4_meta_q[RM_BLOCK_LSB+:LDPC_COL_W];

  // final pass and syndrome control
  wire final_read = state_q == ST_FINAL;
  wire final_end = {1'b0, fin_col_q} + 1'b1 == nb_q;
  wire sy_take = (state_q == ST_SYND) && fe_valid;
  wire sy_done = (state_q == ST_SYND) && (sy_lasts_q == mb_q) && fi_idle;
  wire slot_free = slot_count_q != SLOTS;
  wire error_push = (state_q == ST_ERROR) && slot_free;
  wire status_push = error_push || sy_done;
  wire fe_start = (state_q == ST_START) || ((state_q == ST_DRAIN) && fi_idle);
  wire [LDPC_ITER_W-1:0] fe_passes = ((state_q == ST_DRAIN) || (state_q == ST_SYND)) ?
      ONE_PASS : iter_q;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (loaded_q) begin
            state_q <= ST_START;
          end
        end
        ST_START: begin
          state_q <= ST_DECODE;
        end
        ST_DECODE: begin
          if (table_err) begin
            state_q <= ST_ERROR;
          end else if (wb_finish) begin
            state_q <= ST_SLOT;
          end
        end
        ST_ERROR: begin
          if (slot_free) begin
            state_q <= ST_IDLE;
          end
        end
        ST_SLOT: begin
          if (slot_free) begin
            state_q <= ST_FINAL;
          end
        end
        ST_FINAL: begin
          if (final_end) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (fi_idle) begin
            state_q <= ST_SYND;
          end
        end
        default: begin
          if (sy_done) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // swap the buffers when a loaded codeword starts
  wire swap = (state_q == ST_IDLE) && loaded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_buf_q    <= 1'b0;
      dec_buf_q     <= 1'b0;
      loaded_q      <= 1'b0;
      next_params_q <= {LDPC_PAR_W{1'b0}};
    end else begin
      if (ld_start_i) begin
        loaded_q      <= 1'b1;
        next_params_q <= ld_params_i;
      end else if (swap) begin
        loaded_q <= 1'b0;
      end
      if (swap) begin
        dec_buf_q  <= load_buf_q;
        load_buf_q <= !load_buf_q;
      end
    end
  end

  // latch the codeword parameters
  wire [LDPC_NB_W-1:0] next_nb = next_params_q[LDPC_PAR_NB_LSB+:LDPC_NB_W];
  wire [LDPC_MB_W-1:0] next_mb = next_params_q[LDPC_PAR_MB_LSB+:LDPC_MB_W];
  wire [LDPC_Z_W-1:0] next_z = next_params_q[LDPC_PAR_Z_LSB+:LDPC_Z_W];
  wire [LANES-1:0] next_mask;

  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_mask
      localparam [LDPC_Z_W-1:0] LANE = r;
      assign next_mask[r] = LANE < next_z;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_q      <= {LDPC_Z_W{1'b0}};
      nb_q     <= {LDPC_NB_W{1'b0}};
      mb_q     <= {LDPC_MB_W{1'b0}};
      iter_q   <= {LDPC_ITER_W{1'b0}};
      et_q     <= 1'b0;
      offset_q <= {LDPC_OFFSET_W{1'b0}};
      prof_q   <= {LDPC_PROF_W{1'b0}};
      kb_q     <= {LDPC_NB_W{1'b0}};
      mask_q   <= {LANES{1'b0}};
    end else if (swap) begin
      z_q      <= next_z;
      nb_q     <= next_nb;
      mb_q     <= next_mb;
      iter_q   <= next_params_q[LDPC_PAR_ITER_LSB+:LDPC_ITER_W];
      et_q     <= next_params_q[LDPC_PAR_ET];
      offset_q <= next_params_q[LDPC_PAR_OFFSET_LSB+:LDPC_OFFSET_W];
      prof_q   <= next_params_q[LDPC_PAR_PROF_LSB+:LDPC_PROF_W];
      kb_q     <= next_nb - {1'b0, next_mb};
      mask_q   <= next_mask;
    end
  end

  // table entries
  rb_ldpc_core_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_start_i (fe_start),
      .fe_flush_i (flush),
      .fe_passes_i(fe_passes),
      .fe_prof_i  (prof_q),
      .fe_z_i     (z_q),
      .fe_nb_i    (nb_q),
      .fe_mb_i    (mb_q),
      .tbl_req_o  (tbl_req_o),
      .tbl_addr_o (tbl_addr_o),
      .tbl_gnt_i  (tbl_gnt_i),
      .tbl_data_i (tbl_data_i),
      .fe_valid_o (fe_valid),
      .fe_col_o   (fe_col),
      .fe_shift_o (fe_shift),
      .fe_last_o  (fe_last),
      .fe_err_o   (fe_err),
      .fe_pop_i   (issue || sy_take)
  );

  // A duplicate column is caught by the layer mask before the pending check, where it would
  // wait for itself.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_layer_q <= {LDPC_LAYER_W{1'b0}};
      iss_block_q <= {LDPC_COL_W{1'b0}};
      iss_zero_q  <= 1'b0;
      dup_q       <= {COLS{1'b0}};
    end else if (state_q == ST_START) begin
      iss_layer_q <= {LDPC_LAYER_W{1'b0}};
      iss_block_q <= {LDPC_COL_W{1'b0}};
      iss_zero_q  <= 1'b1;
      dup_q       <= {COLS{1'b0}};
    end else if (flush) begin
      dup_q <= {COLS{1'b0}};
    end else if (issue) begin
      if (fe_last) begin
        iss_block_q <= {LDPC_COL_W{1'b0}};
        dup_q       <= {COLS{1'b0}};
        if (iss_ilast) begin
          iss_layer_q <= {LDPC_LAYER_W{1'b0}};
          iss_zero_q  <= 1'b0;
        end else begin
          iss_layer_q <= iss_layer_q + 1'b1;
        end
      end else begin
        iss_block_q   <= iss_block_q + 1'b1;
        dup_q[fe_col] <= 1'b1;
      end
    end
  end

  // A column is pending from its read until its write-back, and a read of a pending column
  // waits. Both never meet on one column in one clock, because the pending bit blocks the read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {COLS{1'b0}};
    end else if (flush) begin
      pend_q <= {COLS{1'b0}};
    end else begin
      if (issue) begin
        pend_q[fe_col] <= 1'b1;
      end
      if (wb_post_we) begin
        pend_q[wb_post_col] <= 1'b0;
      end
    end
  end

  // room in the difference buffer and the result queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_used_q <= {DIFF_USED_W{1'b0}};
      rq_used_q   <= {RQ_USED_W{1'b0}};
    end else if (flush) begin
      diff_used_q <= {DIFF_USED_W{1'b0}};
      rq_used_q   <= {RQ_USED_W{1'b0}};
    end else begin
      diff_used_q <= diff_used_q + {{(DIFF_USED_W - 1) {1'b0}}, issue} -
          {{(DIFF_USED_W - 1) {1'b0}}, wb_take};
      rq_used_q <= rq_used_q + {{(RQ_USED_W - 1) {1'b0}}, issue && fe_last} -
          {{(RQ_USED_W - 1) {1'b0}}, wb_pop};
    end
  end

  // read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r4_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= issue;
      r2_valid_q <= r1_valid_q && !flush;
      r3_valid_q <= r2_valid_q && !flush;
      r4_valid_q <= r3_valid_q && !flush;
    end
  end

  always @(posedge clk) begin
    r1_meta_q <= iss_meta;
    r1_zero_q <= iss_zero_q;
    r2_meta_q <= r1_meta_q;
    r3_meta_q <= r2_meta_q;
    r4_meta_q <= r3_meta_q;
  end

  wire [LDPC_COLUMN_W-1:0] dec_rdata = post_rdata[dec_buf_q];
  wire [LDPC_SHIFT_W-1:0] r1_shift = r1_meta_q[RM_SHIFT_LSB+:LDPC_SHIFT_W];
  wire [LDPC_Z_W-1:0] r1_up = z_q - {1'b0, r1_shift};

  rb_ldpc_shift #(
      .ELEM_W(LDPC_LLR_W)
  ) u_read_rotate (
      .clk      (clk),
      .sh_data_i(dec_rdata),
      .sh_mask_i(mask_q),
      .sh_down_i(r1_shift),
      .sh_up_i  (r1_up),
      .sh_data_o(read_rot)
  );

  rb_ldpc_cnu u_cnu (
      .clk        (clk),
      .cn_offset_i(offset_q),
      .cn_comp_i  (comp_rdata),
      .cn_sign_i  (msg_rdata),
      .cn_block1_i(r1_meta_q[RM_BLOCK_LSB+:LDPC_COL_W]),
      .cn_zero1_i (r1_zero_q),
      .cn_post3_i (read_rot),
      .cn_valid4_i(r4_valid_q),
      .cn_first4_i(r4_block == 0),
      .cn_block4_i(r4_block),
      .cn_diff_o  (cn_diff),
      .cn_psign_o (cn_psign),
      .cn_min1_o  (cn_min1),
      .cn_min2_o  (cn_min2),
      .cn_index_o (cn_index),
      .cn_parity_o(cn_parity),
      .cn_comp_o  (cn_comp)
  );

  // write the layer's minima after its last block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_we_q <= 1'b0;
    end else begin
      comp_we_q <= rq_push && !flush;
    end
  end

  always @(posedge clk) begin
    comp_layer_q <= r4_meta_q[RM_LAYER_LSB+:LDPC_LAYER_W];
  end

  rb_ldpc_core_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .wb_run_i(decoding),
      .wb_start_i(state_q == ST_START),
      .wb_flush_i(flush),
      .wb_z_i(z_q),
      .wb_mask_i(mask_q),
      .wb_offset_i(offset_q),
      .wb_et_i(et_q),
      .wb_iter_i(iter_q),
      .wb_push_i(rq_push),
      .wb_min1_i(cn_min1),
      .wb_min2_i(cn_min2),
      .wb_index_i(cn_index),
      .wb_parity_i(cn_parity),
      .wb_layer_i(r4_meta_q[RM_LAYER_LSB+:LDPC_LAYER_W]),
      .wb_block_i(r4_block),
      .wb_ifirst_i(r4_meta_q[RM_IFIRST]),
      .wb_ilast_i(r4_meta_q[RM_ILAST]),
      .wb_diff_we_i(r4_valid_q),
      .wb_diff_i({
        r4_meta_q[RM_SHIFT_LSB+:LDPC_SHIFT_W], r4_meta_q[RM_COL_LSB+:LDPC_COL_W], cn_psign, cn_diff
      }),
      .wb_take_o(wb_take),
      .wb_pop_o(wb_pop),
      .wb_msg_we_o(wb_msg_we),
      .wb_msg_addr_o(wb_msg_addr),
      .wb_msg_data_o(wb_msg_data),
      .wb_post_we_o(wb_post_we),
      .wb_post_col_o(wb_post_col),
      .wb_post_data_o(wb_post_data),
      .wb_finish_o(wb_finish),
      .wb_iterations_o(wb_iterations)
  );

  // final pass over the columns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_col_q  <= {LDPC_COL_W{1'b0}};
      f1_valid_q <= 1'b0;
      f1_col_q   <= {LDPC_COL_W{1'b0}};
      sy_lasts_q <= {LDPC_MB_W{1'b0}};
      sy_first_q <= 1'b0;
    end else begin
      f1_valid_q <= final_read;
      f1_col_q   <= fin_col_q;
      if (state_q == ST_SLOT) begin
        fin_col_q <= {LDPC_COL_W{1'b0}};
      end else if (final_read) begin
        fin_col_q <= fin_col_q + 1'b1;
      end
      if (state_q == ST_DRAIN) begin
        sy_lasts_q <= {LDPC_MB_W{1'b0}};
        sy_first_q <= 1'b1;
      end else if (sy_take) begin
        sy_first_q <= fe_last;
        if (fe_last) begin
          sy_lasts_q <= sy_lasts_q + 1'b1;
        end
      end
    end
  end

  rb_ldpc_core_final u_final (
      .clk          (clk),
      .rst_n        (rst_n),
      .fi_start_i   ((state_q == ST_SLOT) && slot_free),
      .fi_z_i       (z_q),
      .fi_kb_i      (kb_q),
      .fi_mask_i    (mask_q),
      .fi_valid_i   (f1_valid_q),
      .fi_col_i     (f1_col_q),
      .fi_post_i    (dec_rdata),
      .fi_insign_i  (insign_rdata),
      .fi_ob_we_o   (fi_ob_we),
      .fi_ob_beat_o (fi_ob_beat),
      .fi_ob_data_o (fi_ob_data),
      .fi_flips_o   (fi_flips),
      .fi_sy_valid_i(sy_take),
      .fi_sy_col_i  (fe_col),
      .fi_sy_shift_i(fe_shift),
      .fi_sy_first_i(sy_first_q),
      .fi_sy_last_i (fe_last),
      .fi_parity_o  (fi_parity),
      .fi_idle_o    (fi_idle)
  );

  // output slots
  wire [LDPC_RES_W-1:0] done_status = error_push ? RES_TABLE_ERR :
      {1'b0, fi_parity, wb_iterations, fi_flips};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_q    <= 1'b0;
      slot_rd_q    <= 1'b0;
      slot_count_q <= {SLOT_COUNT_W{1'b0}};
    end else begin
      if (status_push) begin
        slot_wr_q <= !slot_wr_q;
      end
      if (res_done_i) begin
        slot_rd_q <= !slot_rd_q;
      end
      if (status_push && !res_done_i) begin
        slot_count_q <= slot_count_q + 1'b1;
      end else if (res_done_i && !status_push) begin
        slot_count_q <= slot_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (status_push) begin
      slot_status_q[slot_wr_q] <= done_status;
    end
  end

  // saturate the loaded LLRs and keep their signs
  wire [LDPC_COLUMN_W-1:0] ld_post;
  wire [LANES-1:0] ld_sign;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_load
      wire [LDPC_LLR_W-1:0] llr = ld_data_i[r*LDPC_LLR_W+:LDPC_LLR_W];
      assign ld_post[r*LDPC_LLR_W+:LDPC_LLR_W] = (llr == 8'h80) ? 8'h81 : llr;
      assign ld_sign[r] = llr[LDPC_LLR_W-1];
    end
  endgenerate

  // posterior memories, one loading while the other decodes
  wire [LDPC_COL_W-1:0] post_raddr = final_read ? fin_col_q : fe_col;
  wire post_re = issue || final_read;
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_post
      wire loading = load_buf_q == b;
      rb_ram_1r1w #(
          .DEPTH(COLS),
          .WIDTH(LDPC_COLUMN_W)
      ) u_post (
          .clk        (clk),
          .ram_re_i   (post_re && (dec_buf_q == b)),
          .ram_raddr_i(post_raddr),
          .ram_rdata_o(post_rdata[b]),
          .ram_we_i   (loading ? ld_we_i : wb_post_we),
          .ram_waddr_i(loading ? ld_col_i : wb_post_col),
          .ram_wdata_i(loading ? ld_post : wb_post_data)
      );
    end
  endgenerate

  // input signs of both buffers
  rb_ram_1r1w #(
      .DEPTH(2 * COLS),
      .WIDTH(LANES)
  ) u_insign (
      .clk        (clk),
      .ram_re_i   (final_read),
      .ram_raddr_i({dec_buf_q, fin_col_q}),
      .ram_rdata_o(insign_rdata),
      .ram_we_i   (ld_we_i),
      .ram_waddr_i({load_buf_q, ld_col_i}),
      .ram_wdata_i(ld_sign)
  );

  // message signs, one word per layer and block
  rb_ram_1r1w #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(LANES)
  ) u_msg_sign (
      .clk        (clk),
      .ram_re_i   (issue),
      .ram_raddr_i({iss_layer_q, iss_block_q}),
      .ram_rdata_o(msg_rdata),
      .ram_we_i   (wb_msg_we),
      .ram_waddr_i(wb_msg_addr),
      .ram_wdata_i(wb_msg_data)
  );

  // row minima and index, one word per layer
  rb_ram_1r1w #(
      .DEPTH(COMP_DEPTH),
      .WIDTH(COMP_W)
  ) u_msg_comp (
      .clk        (clk),
      .ram_re_i   (issue),
      .ram_raddr_i({1'b0, iss_layer_q}),
      .ram_rdata_o(comp_rdata),
      .ram_we_i   (comp_we_q),
      .ram_waddr_i({1'b0, comp_layer_q}),
      .ram_wdata_i(cn_comp)
  );

  // decoded information beats of both slots
  rb_ram_1r1w #(
      .DEPTH(2 * LDPC_OUT_BEATS_MAX + 2),
      .WIDTH(LDPC_BEAT_W)
  ) u_out (
      .clk        (clk),
      .ram_re_i   (res_rd_i),
      .ram_raddr_i({slot_rd_q, res_beat_i}),
      .ram_rdata_o(res_data_o),
      .ram_we_i   (fi_ob_we),
      .ram_waddr_i({slot_wr_q, fi_ob_beat}),
      .ram_wdata_i(fi_ob_data)
  );

  assign ld_free_o    = !loaded_q;
  assign res_valid_o  = slot_count_q != 0;
  assign res_status_o = slot_status_q[slot_rd_q];
  assign busy_o       = loaded_q || (state_q != ST_IDLE) || (slot_count_q != 0);

endmodule
