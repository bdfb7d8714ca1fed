[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
cover: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
prep -top rb_dec_sched_fv

[files]
../rtl/dec/rb_dec_tkq.v
../rtl/dec/rb_dec_sched.v
rb_dec_sched_fv.sv
