// FIFO checker
module rb_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               valid,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  // a push into a full FIFO needs a pop in the same clock
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("fifo %m: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid)
  else $error("fifo %m: pop while empty");

  // the flags follow the count, and the count follows the handshakes
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("fifo %m: count %0d above depth %0d", count, DEPTH);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid == (count != 0)) && (full == (int'(count) == DEPTH)))
  else $error("fifo %m: flags disagree with count %0d", count);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)))
  else $error("fifo %m: count %0d does not follow push and pop", count);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_full_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) full && push && pop);

endmodule
