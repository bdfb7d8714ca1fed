-f rtl/rb_top.f
-f rtl/rb_macros_sim.f
-f dv/sva/rb_sva.f
dv/tb/rb_tb_pkg.sv
dv/tb/rb_axis_src.sv
dv/tb/rb_apb_master.sv
dv/tb/rb_axi_mem.sv
dv/tb/rb_ring_chk.sv
dv/tb/rb_tb.sv
