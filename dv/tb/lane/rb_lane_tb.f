-f rtl/rb_top.f
-f rtl/rb_macros_sim.f
-f dv/sva/rb_sva.f
dv/tb/rb_tb_pkg.sv
dv/tb/rb_axis_src.sv
dv/tb/lane/rb_lane_ing_mon.sv
dv/tb/lane/rb_lane_tim_mon.sv
dv/tb/lane/rb_lane_det_mon.sv
dv/tb/lane/rb_lane_car_mon.sv
dv/tb/lane/rb_lane_hdr_mon.sv
dv/tb/lane/rb_lane_sbuf_mon.sv
dv/tb/lane/rb_lane_bind.sv
dv/tb/lane/rb_lane_dec.sv
dv/tb/lane/rb_lane_tb.sv
