[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode bmc
bound: depth 39
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
bound: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
cover: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
bound: read_slang -D LIVENESS rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_wait.sv rb_dec_sched_fv.sv --top rb_dec_sched_fv
# The harness's own properties are proved by the prove task, so the bound task takes them as
# assumptions and proves only the wait bound.
bound: chformal -assert2assume rb_dec_sched_fv/a:src=rb_dec_sched_fv.sv*
prep -top rb_dec_sched_fv

[files]
../rtl/dec/rb_dec_tkq.v
../rtl/dec/rb_dec_sched.v
rb_dec_sched_fv.sv
rb_dec_sched_wait.sv
