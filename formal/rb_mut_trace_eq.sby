[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang rb_ram_1r1w.v rb_mut_regfile_free.v rb_dec_trace.v rb_dec_trace_mut.v rb_mut_trace_eq.sv -I . --top rb_mut_trace_eq
prep -top rb_mut_trace_eq

[files]
rb_defs.vh
rb_ram_1r1w.v
rb_mut_regfile_free.v
rb_dec_trace.v
rb_dec_trace_mut.v
rb_mut_trace_eq.sv
