// Ring cover points
module rb_ring_cover (
    input logic clk,
    input logic rst_n,
    input logic refuse_space,
    input logic admit_wrapped,
    input logic prod_wrap,
    input logic slot_wrap,
    input logic axi_error,
    input logic ring_enable,
    input logic ring_idle
);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_space);
  c_admit_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) admit_wrapped);
  c_prod_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) prod_wrap);
  c_slot_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) slot_wrap);
  c_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_error);
  c_stop_by_enable :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ring_enable) && !ring_idle);

endmodule
