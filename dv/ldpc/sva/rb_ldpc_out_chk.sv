// Output checker
module rb_ldpc_out_chk #(
    parameter int CORES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             oq_valid,
    input logic             oq_pop,
    input logic             issue_status,
    input logic [      2:0] head_err,
    input logic [      1:0] head_core,
    input logic [CORES-1:0] res_valid,
    input logic [CORES-1:0] res_rd,
    input logic [CORES-1:0] res_done,
    input logic             buffer_push,
    input logic             buffer_full,
    input logic             tvalid,
    input logic             tready,
    input logic [      2:0] beat_err,
    input logic [     10:0] beat_k,
    input logic             tlast,
    input logic             st_depart
);

  `include "rb_ldpc_defs.vh"

  // information beats still expected in the packet on the stream
  int unsigned beats_left;
  logic        in_packet;

  wire         depart = tvalid && tready;
  wire  [ 3:0] beat_count = beat_k[10:7] + 4'(|beat_k[6:0]);

  // follow the packets on the stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beats_left <= 0;
    end else if (depart) begin
      if (!in_packet) begin
        in_packet  <= !tlast;
        beats_left <= (beat_err == LDPC_ERR_NONE) ? int'(beat_count) : 0;
      end else begin
        in_packet  <= !tlast;
        beats_left <= beats_left - 1;
      end
    end
  end

  // a packet is a status beat and then exactly ceil(k/128) information beats
  a_status_last :
  assert property (@(posedge clk) disable iff (!rst_n) depart && !in_packet |->
    tlast == (beat_err != LDPC_ERR_NONE))
  else $error("%m: status beat with error %0d and tlast %0d", beat_err, tlast);

  a_status_marked :
  assert property (@(posedge clk) disable iff (!rst_n) depart |-> st_depart == !in_packet)
  else $error("%m: status departure flag disagrees with the packet position");

  a_info_last :
  assert property (@(posedge clk) disable iff (!rst_n) depart && in_packet |-> tlast == (beats_left == 1))
  else $error("%m: information beat tlast %0d with %0d beats left", tlast, beats_left);

  // the head core has finished its codeword before anything of it leaves
  a_head_finished :
  assert property (@(posedge clk) disable iff (!rst_n) issue_status && head_err == LDPC_ERR_NONE |->
    |(res_valid & (CORES'(1) << head_core)))
  else $error("%m: status of core %0d issued before its codeword finished", head_core);

  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n) oq_pop |-> oq_valid)
  else $error("%m: order queue popped while empty");

  a_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> !buffer_full)
  else $error("%m: output buffer pushed while full");

  genvar c;
  for (c = 0; c < CORES; c = c + 1) begin : g_core
    a_read_valid :
    assert property (@(posedge clk) disable iff (!rst_n) res_rd[c] || res_done[c] |-> res_valid[c])
    else $error("%m: core %0d read or released with no finished codeword", c);
  end

  // a packet follows the previous one of the same core at once
  c_same_core :
  cover property (@(posedge clk) disable iff (!rst_n) issue_status && head_err == LDPC_ERR_NONE &&
    |($past(res_done) & (CORES'(1) << head_core)));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_full && !tready);

endmodule
