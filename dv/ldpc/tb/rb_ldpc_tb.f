-f rtl/rb_ldpc.f
-f rtl/rb_macros_sim.f
-f dv/ldpc/sva/rb_ldpc_sva.f
dv/tb/rb_tb_pkg.sv
dv/ldpc/tb/rb_ldpc_tb_pkg.sv
dv/ldpc/tb/rb_ldpc_axis_src.sv
dv/ldpc/tb/rb_ldpc_axis_sink.sv
dv/ldpc/tb/rb_ldpc_apb_master.sv
dv/ldpc/tb/rb_ldpc_tb.sv
