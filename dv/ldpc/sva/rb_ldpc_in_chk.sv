// Input and dispatch checker
module rb_ldpc_in_chk #(
    parameter int CORES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic             tlast,
    input logic             loading,
    input logic             head_beat,
    input logic             head_load,
    input logic [      1:0] head_core,
    input logic [      1:0] packet_core,
    input logic             restart,
    input logic             filling,
    input logic             emit_last,
    input logic [      6:0] fill,
    input logic [      6:0] fill_z,
    input logic             oq_push,
    input logic             oq_full,
    input logic [CORES-1:0] ld_free,
    input logic [CORES-1:0] ld_we,
    input logic [      4:0] ld_col,
    input logic [CORES-1:0] ld_start,
    input logic [      5:0] ld_nb
);

  `include "rb_ldpc_defs.vh"

  int unsigned open_packets;
  int unsigned written[CORES];

  // count packets from header to order queue push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_packets <= 0;
    else open_packets <= open_packets + int'(head_beat) - int'(oq_push);
  end

  // every header gets exactly one order queue entry
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) open_packets + int'(head_beat) >= int'(oq_push) &&
    open_packets <= 1)
  else $error("%m: order queue pushes do not match accepted headers (%0d open)", open_packets);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) oq_push |-> !oq_full)
  else $error("%m: order queue pushed while full");

  // a header that loads takes a core whose buffer is free
  a_free_core :
  assert property (@(posedge clk) disable iff (!rst_n) head_load |-> |(ld_free & (CORES'(1) << head_core)))
  else $error("%m: header dispatched to core %0d without a free loading buffer", head_core);

  // The previous packet must have written its last column before the next one fills.
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !filling || emit_last)
  else $error("%m: packet started filling while the previous one still had columns");

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= LDPC_ZMAX + LDPC_BEAT_LLRS)
  else $error("%m: accumulator holds %0d bytes", fill);

  // tready drops inside a packet for one clock at a time, and only for Z below 16
  a_stall_short :
  assert property (@(posedge clk) disable iff (!rst_n) loading && !tready |=> tready || !loading)
  else $error("%m: LLR beat held for more than one clock");

  a_stall_z :
  assert property (@(posedge clk) disable iff (!rst_n) loading && !tready |-> fill_z < LDPC_BEAT_LLRS)
  else $error("%m: LLR beat held at Z %0d", fill_z);

  genvar c;
  for (c = 0; c < CORES; c = c + 1) begin : g_core
    // count the columns written since the core's last start or its packet's first beat
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) written[c] <= 0;
      else if (ld_start[c] || (restart && packet_core == c)) written[c] <= 0;
      else if (ld_we[c]) written[c] <= written[c] + 1;
    end

    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n) ld_we[c] || ld_start[c] |-> ld_free[c])
    else $error("%m: core %0d written or started without a free loading buffer", c);

    a_write_order :
    assert property (@(posedge clk) disable iff (!rst_n) ld_we[c] |-> int'(ld_col) == written[c])
    else $error("%m: core %0d column %0d written after %0d columns", c, ld_col, written[c]);

    a_start_full :
    assert property (@(posedge clk) disable iff (!rst_n) ld_start[c] |->
      written[c] == int'(ld_nb) && ld_we[c] == 1'b0)
    else $error("%m: core %0d started after %0d of %0d columns", c, written[c], ld_nb);
  end

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) loading && tvalid && !tready);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) restart && filling && emit_last);

  c_header_last :
  cover property (@(posedge clk) disable iff (!rst_n) head_beat && tlast);

endmodule
