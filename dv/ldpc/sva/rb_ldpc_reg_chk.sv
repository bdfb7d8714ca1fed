// Register unit checker
module rb_ldpc_reg_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       psel,
    input logic       penable,
    input logic       pready,
    input logic       acc_req,
    input logic       acc_done,
    input logic       pending,
    input logic [2:0] irq_event,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic       irq,
    input logic       stat_clear,
    input logic [31:0] pkt_in,
    input logic       hdr_accept
);

  // one profile or table access at a time, each answered once
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) acc_req |-> !$past(pending))
  else $error("%m: table access started while one is pending");

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) acc_done |-> pending)
  else $error("%m: table answer with no access pending");

  // pready only answers a selected access
  a_ready_selected :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel)
  else $error("%m: pready high without psel");

  a_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n) pready && psel && penable |=> !pready)
  else $error("%m: pready held after the access completed");

  // an event sets its cause whatever the clear does
  a_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_event |=> ($past(irq_event) & ~irq_status) == 3'd0)
  else $error("%m: interrupt event lost");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("%m: irq disagrees with status and enable");

  // the clear goes first and the event of its clock counts
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) stat_clear |=> pkt_in == 32'($past(hdr_accept)))
  else $error("%m: STAT_PKT_IN %0d after a clear", pkt_in);

  c_clear_event :
  cover property (@(posedge clk) disable iff (!rst_n) stat_clear && hdr_accept);

endmodule
