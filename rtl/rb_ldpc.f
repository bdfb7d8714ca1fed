+incdir+rtl/include
rtl/common/rb_rst_sync.v
rtl/common/rb_ram_1p.v
rtl/common/rb_ram_1r1w.v
rtl/common/rb_fifo.v
rtl/ldpc/rb_ldpc_in.v
rtl/ldpc/rb_ldpc_table.v
rtl/ldpc/rb_ldpc_out.v
rtl/ldpc/rb_ldpc_reg.v
-f rtl/ldpc/rb_ldpc_core.f
rtl/rb_ldpc.v
