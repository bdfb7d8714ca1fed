rtl/ldpc/rb_ldpc_shift.v
rtl/ldpc/rb_ldpc_cnu.v
rtl/ldpc/rb_ldpc_core_fetch.v
rtl/ldpc/rb_ldpc_core_update.v
rtl/ldpc/rb_ldpc_core_wb.v
rtl/ldpc/rb_ldpc_core_final.v
rtl/ldpc/rb_ldpc_core.v
