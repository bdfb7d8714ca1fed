// Pool packet accounting checker
module rb_ldpc_pool_chk #(
    parameter int CORES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             hdr_accept,
    input logic             st_depart,
    input logic             oq_valid,
    input logic [      2:0] oq_err,
    input logic [      1:0] oq_core,
    input logic [CORES-1:0] res_valid,
    input logic [CORES-1:0] res_rd,
    input logic [CORES-1:0] core_busy,
    input logic             in_idle,
    input logic             out_idle,
    input logic [      3:0] oq_count
);

  `include "rb_ldpc_defs.vh"

  int unsigned packets;

  // count packets from header to status beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) packets <= 0;
    else packets <= packets + int'(hdr_accept) - int'(st_depart);
  end

  // one output packet per accepted header, never more
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) st_depart |-> packets > 0 || hdr_accept)
  else $error("%m: status beat left with no accepted header outstanding");

  // an idle pool holds no packet
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_idle && out_idle && oq_count == 0 && core_busy == '0 |-> packets == 0)
  else $error("%m: pool idle with %0d packets outstanding", packets);

  // information is read only from the core at the head of the order queue
  a_read_head :
  assert property (@(posedge clk) disable iff (!rst_n) |res_rd |->
    oq_valid && oq_err == LDPC_ERR_NONE && res_rd == CORES'(1) << oq_core)
  else $error("%m: core read while the order queue head names another");

  c_both_held :
  cover property (@(posedge clk) disable iff (!rst_n) &res_valid);

endmodule
