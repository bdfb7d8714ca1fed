# Blocks for synthesis and layout
#
# Every unit is synthesized and laid out alone, because the lane and the full design are past
# 40,000 cells. The decoder is past that limit too, so it is laid out unit by unit, and its
# scheduler at 16 channels, with ticket queues scaled to match.

SYN_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec rb_dec_sched rb_dec_acs \
	rb_dec_trace rb_dec_out rb_dec_fetch rb_par rb_rec rb_reg
PNR_BLOCKS ?= rb_ing rb_tim rb_det rb_car rb_hdr rb_sbuf rb_dec_sched rb_dec_acs rb_dec_trace \
	rb_dec_out rb_dec_fetch rb_par rb_rec rb_reg

SYN_PARAMS_rb_dec_sched ?= NCH=16 CH_W=4 LCH_W=3 FILL_DEPTH=64 END_DEPTH=32
