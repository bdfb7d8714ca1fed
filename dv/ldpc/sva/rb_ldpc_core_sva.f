dv/ldpc/sva/rb_ldpc_core_chk.sv
dv/ldpc/sva/rb_ldpc_core_bind.sv
