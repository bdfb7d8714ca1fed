-f rtl/rb_top.f
-f rtl/rb_macros_sim.f
-f dv/sva/rb_sva.f
dv/tb/unit/rb_dec_tb.sv
