# Blocks for synthesis and layout
#
# Every unit is synthesized and laid out alone, because the lane and the full design are past
# 40,000 cells. The decoder is past that limit too, so its own units are laid out one by one,
# the items in flight (rb_dec_flight) among them.

SYN_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec rb_dec_sched rb_dec_acs \
	rb_dec_trace rb_dec_out rb_dec_fetch rb_dec_flight rb_par rb_rec rb_reg
PNR_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec_sched rb_dec_acs rb_dec_trace \
	rb_dec_out rb_dec_fetch rb_dec_flight rb_par rb_rec rb_reg
