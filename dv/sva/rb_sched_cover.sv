// Scheduler cover points
module rb_sched_cover (
    input logic clk,
    input logic rst_n,
    input logic second_burst,
    input logic marker,
    input logic fill_issue,
    input logic end_issue
);

  c_second_burst :
  cover property (@(posedge clk) disable iff (!rst_n) second_burst);
  c_abort_marker :
  cover property (@(posedge clk) disable iff (!rst_n) marker);
  c_fill_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) fill_issue);
  c_end_ticket :
  cover property (@(posedge clk) disable iff (!rst_n) end_issue);

endmodule
