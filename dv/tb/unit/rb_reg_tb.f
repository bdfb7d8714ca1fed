-f rtl/rb_top.f
-f rtl/rb_macros_sim.f
-f dv/sva/rb_sva.f
dv/tb/rb_tb_pkg.sv
dv/tb/rb_apb_master.sv
dv/tb/unit/rb_reg_tb.sv
