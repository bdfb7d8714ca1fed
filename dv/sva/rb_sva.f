dv/sva/rb_axis_chk.sv
dv/sva/rb_fifo_chk.sv
dv/sva/rb_apb_chk.sv
dv/sva/rb_axi_wr_chk.sv
dv/sva/rb_car_chk.sv
dv/sva/rb_hdr_chk.sv
dv/sva/rb_det_chk.sv
dv/sva/rb_par_chk.sv
dv/sva/rb_reg_chk.sv
dv/sva/rb_ing_chk.sv
dv/sva/rb_tim_chk.sv
dv/sva/rb_rec_chk.sv
dv/sva/rb_sbuf_chk.sv
dv/sva/rb_dec_chk.sv
dv/sva/rb_load_probe.sv
dv/sva/rb_port_bind.sv
dv/sva/rb_bind.sv
dv/sva/rb_ing_cover.sv
dv/sva/rb_hdr_cover.sv
dv/sva/rb_sched_cover.sv
dv/sva/rb_ring_cover.sv
dv/sva/rb_reg_cover.sv
dv/sva/rb_cover.sv
