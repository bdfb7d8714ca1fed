+incdir+rtl/include
rtl/common/rb_fifo.v
rtl/common/rb_ram_1p.v
rtl/common/rb_ram_1r1w.v
rtl/common/rb_rst_sync.v
-f rtl/ldpc/rb_ldpc_core.f
-f rtl/rb_macros_sim.f
-f dv/ldpc/sva/rb_ldpc_core_sva.f
dv/tb/rb_tb_pkg.sv
dv/ldpc/tb/rb_ldpc_tb_pkg.sv
dv/ldpc/tb/rb_ldpc_core_tb.sv
