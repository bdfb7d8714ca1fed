// Decoder core checker
module rb_ldpc_core_chk #(
    parameter int CORE_ID = 0
) (
    input logic        clk,
    input logic        rst_n,
    // ports
    input logic        ld_free,
    input logic        ld_we,
    input logic        ld_start,
    input logic        tbl_req,
    input logic [10:0] tbl_addr,
    input logic        tbl_gnt,
    input logic        res_valid,
    input logic [19:0] res_status,
    input logic        res_rd,
    input logic        res_done,
    input logic        busy,
    // reads and write-backs of the decoding memory
    input logic        start,
    input logic        active,
    input logic        load_buf,
    input logic        dec_buf,
    input logic        flush,
    input logic        read,
    input logic [ 4:0] read_col,
    input logic        write,
    input logic [ 4:0] write_col,
    input logic        wb_valid,
    input logic [ 3:0] wb_layer,
    input logic [ 4:0] wb_block,
    input logic        wb_last,
    input logic [ 4:0] mb,
    // buffer pointers
    input logic [ 6:0] diff_used,
    input logic [ 5:0] diff_wr,
    input logic [ 5:0] diff_rd,
    input logic [ 3:0] read_stages,
    input logic [ 2:0] rq_used,
    input logic [ 2:0] rq_wr,
    input logic [ 2:0] rq_wb,
    input logic        w1_pending,
    input logic        slot_wr,
    input logic        slot_rd,
    input logic [ 1:0] slot_count,
    input logic        ob_write,
    input logic        status_push
);

  logic [31:0] pending;
  logic [ 1:0] slot_held;
  logic        wb_seen;
  logic [ 3:0] wb_prev_layer;
  logic [ 4:0] wb_prev_block;
  logic        wb_prev_last;

  // shadow pending columns from the memory ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (flush || start) pending <= '0;
    else begin
      if (read) pending[read_col] <= 1'b1;
      if (write) pending[write_col] <= 1'b0;
    end
  end

  // shadow output slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_held <= '0;
    else begin
      if (status_push) slot_held[slot_wr] <= 1'b1;
      if (res_done) slot_held[slot_rd] <= 1'b0;
    end
  end

  // last write-back seen, for the layer order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_seen <= 1'b0;
    else if (flush || start) wb_seen <= 1'b0;
    else if (wb_valid) wb_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      wb_prev_layer <= wb_layer;
      wb_prev_block <= wb_block;
      wb_prev_last  <= wb_last;
    end
  end

  wire [5:0] diff_held = 6'(diff_used - 7'($countones(read_stages)));
  wire [5:0] diff_span = diff_wr - diff_rd;
  wire [2:0] rq_waiting = rq_wr - rq_wb;
  wire [3:0] wb_next_layer = ({1'b0, wb_prev_layer} + 5'd1 == mb) ? 4'd0 : wb_prev_layer + 4'd1;

  // loading buffer
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) ld_we || ld_start |-> ld_free)
  else $error("core %0d: loading buffer written or started while not free", CORE_ID);

  a_free_falls :
  assert property (@(posedge clk) disable iff (!rst_n) ld_free && !ld_start |=> ld_free)
  else $error("core %0d: ld_free fell without ld_start", CORE_ID);

  a_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> load_buf != dec_buf)
  else $error("core %0d: loading into the posterior memory that decodes", CORE_ID);

  // table port
  a_table_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req && !tbl_gnt |=> tbl_req && $stable(
      tbl_addr
  ))
  else $error("core %0d: table request withdrawn or changed before its grant", CORE_ID);

  // results
  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_done || res_rd |-> res_valid)
  else $error("core %0d: result read or popped with none valid", CORE_ID);

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_done |=> res_valid && $stable(
      res_status
  ))
  else $error("core %0d: result changed before it was popped", CORE_ID);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid || !ld_free |-> busy)
  else $error("core %0d: holds a codeword while not busy", CORE_ID);

  a_slot_write :
  assert property (@(posedge clk) disable iff (!rst_n) ob_write || status_push |-> !slot_held[slot_wr])
  else $error("core %0d: output slot overwritten before it was popped", CORE_ID);

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_count == 2'(slot_held[0]) + 2'(slot_held[1]))
  else $error("core %0d: output slot count %0d disagrees with the slots held", CORE_ID, slot_count);

  // layer overlap
  a_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> !pending[read_col])
  else
    $error(
        "core %0d: column %0d read while an earlier layer has not written it", CORE_ID, read_col
    );

  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) read && write |-> read_col != write_col)
  else $error("core %0d: column %0d read and written in one clock", CORE_ID, read_col);

  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> pending[write_col])
  else $error("core %0d: column %0d written back without a read", CORE_ID, write_col);

  a_wb_order :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_seen |->
      (wb_prev_last ? (wb_block == 0 && wb_layer == wb_next_layer) :
                      (wb_block == wb_prev_block + 5'd1 && wb_layer == wb_prev_layer)))
  else
    $error(
        "core %0d: write-back of layer %0d block %0d out of layer order",
        CORE_ID,
        wb_layer,
        wb_block
    );

  a_wb_first :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_seen |->
      wb_block == 0 && wb_layer == 0)
  else $error("core %0d: first write-back is not block 0 of layer 0", CORE_ID);

  // buffer pointers
  a_diff_bound :
  assert property (@(posedge clk) disable iff (!rst_n) diff_used <= 7'd64)
  else $error("core %0d: difference buffer over-reserved", CORE_ID);

  a_diff_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) diff_held == diff_span)
  else $error("core %0d: difference buffer pointers disagree with its count", CORE_ID);

  a_rq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_used <= 3'd4 && rq_waiting <= rq_used)
  else $error("core %0d: layer result queue over-reserved", CORE_ID);

  a_rq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) w1_pending |-> rq_used != 0)
  else $error("core %0d: layer result popped from an empty queue", CORE_ID);

  // coverage of the hazards
  c_pending_wait :
  cover property (@(posedge clk) disable iff (!rst_n) read ##1 !read [* 8] ##1 read);

  c_both_slots :
  cover property (@(posedge clk) disable iff (!rst_n) slot_count == 2);

endmodule
