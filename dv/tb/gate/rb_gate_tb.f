-f rtl/rb_macros_sim.f
dv/sva/rb_axis_chk.sv
dv/sva/rb_apb_chk.sv
dv/sva/rb_axi_wr_chk.sv
dv/sva/rb_port_bind.sv
dv/tb/rb_tb_pkg.sv
dv/tb/rb_axis_src.sv
dv/tb/rb_apb_master.sv
dv/tb/rb_axi_mem.sv
dv/tb/rb_ring_chk.sv
dv/tb/rb_tb.sv
