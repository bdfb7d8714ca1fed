[tasks]
prove
bound
cover
reach

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 2
cover: mode cover
cover: depth 16
reach: mode cover
reach: depth 16
reach: vcd off

[engines]
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
prove: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
cover: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
prove: prep -top rb_dec_sched_fv
cover: prep -top rb_dec_sched_fv
# The bound and reach tasks take the properties that the prove task shows as assumptions, and
# follow the wait of one channel on the same harness.
bound: read_slang -D BOUND rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_wait.sv rb_dec_sched_fv.sv --top rb_dec_sched_fv
reach: read_slang -D BOUND rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_wait.sv rb_dec_sched_fv.sv --top rb_dec_sched_fv
bound: chformal -assert2assume rb_dec_sched_fv/a:src=rb_dec_sched_fv.sv*
reach: chformal -assert2assume rb_dec_sched_fv/a:src=rb_dec_sched_fv.sv*
reach: chformal -remove -assert
reach: chformal -remove -cover rb_dec_sched_fv/a:src=rb_dec_sched_fv.sv*
bound: prep -top rb_dec_sched_fv
reach: prep -top rb_dec_sched_fv

[files]
../rtl/dec/rb_dec_tkq.v
../rtl/dec/rb_dec_sched.v
rb_dec_sched_fv.sv
rb_dec_sched_wait.sv
