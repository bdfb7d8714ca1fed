+incdir+rtl/include
rtl/par/rb_par_crc.v
dv/tb/unit/rb_par_crc_tb.sv
