+incdir+rtl/include
rtl/common/rb_rst_sync.v
rtl/common/rb_ram_1p.v
rtl/common/rb_ram_1r1w.v
rtl/common/rb_fifo.v
rtl/lane/rb_ing.v
rtl/lane/rb_tim_fold.v
rtl/lane/rb_tim_aaf.v
rtl/lane/rb_tim_nco.v
rtl/lane/rb_tim_farrow.v
rtl/lane/rb_tim_mf.v
rtl/lane/rb_tim_loop.v
rtl/lane/rb_tim.v
rtl/lane/rb_det_hist.v
rtl/lane/rb_det_corr.v
rtl/lane/rb_det_derot.v
rtl/lane/rb_det_cordic.v
rtl/lane/rb_det_frac.v
rtl/lane/rb_det_ctl.v
rtl/lane/rb_det.v
rtl/lane/rb_car_rot.v
rtl/lane/rb_car_lock.v
rtl/lane/rb_car_mbox.v
rtl/lane/rb_car_line.v
rtl/lane/rb_car.v
rtl/lane/rb_hdr_bfly.v
rtl/lane/rb_hdr_fht.v
rtl/lane/rb_hdr_log2.v
rtl/lane/rb_hdr_exp2.v
rtl/lane/rb_hdr_snr.v
rtl/lane/rb_hdr_len.v
rtl/lane/rb_hdr_quant.v
rtl/lane/rb_hdr_dpct.v
rtl/lane/rb_hdr_res.v
rtl/lane/rb_hdr_ptr.v
rtl/lane/rb_hdr_post.v
rtl/lane/rb_hdr_out.v
rtl/lane/rb_hdr.v
rtl/lane/rb_sbuf_queue.v
rtl/lane/rb_sbuf.v
rtl/lane/rb_lane.v
rtl/dec/rb_dec_tkq.v
rtl/dec/rb_dec_sched.v
rtl/dec/rb_dec_fetch.v
rtl/dec/rb_dec_best4.v
rtl/dec/rb_dec_acs.v
rtl/dec/rb_dec_trace.v
rtl/dec/rb_dec_out.v
rtl/dec/rb_dec_flight.v
rtl/dec/rb_dec.v
rtl/par/rb_par_crc.v
rtl/par/rb_par_enc.v
rtl/par/rb_par_info.v
rtl/par/rb_par_alarm.v
rtl/par/rb_par.v
rtl/rec/rb_rec_build.v
rtl/rec/rb_rec_queue.v
rtl/rec/rb_rec_drop.v
rtl/rec/rb_rec_adm.v
rtl/rec/rb_rec_axi.v
rtl/rec/rb_rec.v
rtl/reg/rb_reg_evq.v
rtl/reg/rb_reg_stat.v
rtl/reg/rb_reg_irq.v
rtl/reg/rb_reg_ch.v
rtl/reg/rb_reg.v
rtl/rb_top.v
