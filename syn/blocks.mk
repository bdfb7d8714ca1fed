# Blocks for synthesis and layout
#
# Every unit is synthesized and laid out alone, because the lane and the full design are past
# 40,000 cells. The decoder is past that limit too, so its own units are laid out one by one,
# the items in flight (rb_dec_flight) among them.

SYN_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec rb_dec_sched rb_dec_acs \
	rb_dec_trace rb_dec_out rb_dec_fetch rb_dec_flight rb_par rb_rec rb_reg
PNR_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec_sched rb_dec_acs rb_dec_trace \
	rb_dec_out rb_dec_fetch rb_dec_flight rb_par rb_rec rb_reg

# The LDPC decoder pool is synthesized whole, at its default size of two cores.
LDPC_SYN_TOP ?= rb_ldpc
LDPC_SYN_LIST ?= rtl/rb_ldpc.f
LDPC_SYN_SDC ?= syn/rb_ldpc.sdc
LDPC_SYN_BUILD ?= $(SYN_BUILD)/rb_ldpc
SYN_UNITS_rb_ldpc ?= 1
LDPC_SYN_SPLIT ?= g_core[0].u_core g_core[0].u_core/u_wb g_core[1].u_core g_core[1].u_core/u_wb
