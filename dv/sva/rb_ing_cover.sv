// Ingest cover points
module rb_ing_cover (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic issue,
    input logic issue_released,
    input logic issue_after_gap,
    input logic lane_error,
    input logic disabled_drop,
    input logic gain_held
);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);
  c_held_then_issued :
  cover property (@(posedge clk) disable iff (!rst_n) hold ##1 issue);
  c_min_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) issue_released);
  c_long_spacing :
  cover property (@(posedge clk) disable iff (!rst_n) issue_after_gap);
  c_lane_error :
  cover property (@(posedge clk) disable iff (!rst_n) lane_error);
  c_disabled_drop :
  cover property (@(posedge clk) disable iff (!rst_n) disabled_drop);
  c_gain_held :
  cover property (@(posedge clk) disable iff (!rst_n) gain_held);

endmodule
