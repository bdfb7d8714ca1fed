-f dv/ldpc/tb/rb_ldpc_tb.f
dv/ldpc/tb/rb_ldpc_perf_mon.sv
dv/ldpc/tb/rb_ldpc_perf_bind.sv
