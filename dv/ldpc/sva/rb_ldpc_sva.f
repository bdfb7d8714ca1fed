+incdir+rtl/include
dv/sva/rb_fifo_chk.sv
dv/ldpc/sva/rb_ldpc_axis_chk.sv
dv/ldpc/sva/rb_ldpc_apb_chk.sv
dv/ldpc/sva/rb_ldpc_pool_chk.sv
dv/ldpc/sva/rb_ldpc_in_chk.sv
dv/ldpc/sva/rb_ldpc_table_chk.sv
dv/ldpc/sva/rb_ldpc_out_chk.sv
dv/ldpc/sva/rb_ldpc_reg_chk.sv
dv/ldpc/sva/rb_ldpc_bind.sv
-f dv/ldpc/sva/rb_ldpc_core_sva.f
