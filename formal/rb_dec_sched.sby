[tasks]
prove
link
bound
cover
reach

[options]
prove: mode prove
prove: depth 3
link: mode prove
link: depth 2
bound: mode prove
bound: depth 2
cover: mode cover
cover: depth 16
reach: mode cover
reach: depth 24

[engines]
prove: smtbmc bitwuzla
link: smtbmc bitwuzla
bound: smtbmc bitwuzla
reach: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
cover: read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_fv.sv --top rb_dec_sched_fv
prove: prep -top rb_dec_sched_fv
cover: prep -top rb_dec_sched_fv
# The link task takes the properties that the prove task shows as assumptions and proves from them
# the properties of the issue port that the bound task needs.
link: read_slang -D LINK rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_link.sv rb_dec_sched_fv.sv --top rb_dec_sched_fv
link: chformal -assert2assume rb_dec_sched_fv/a:src=rb_dec_sched_fv.sv*
link: prep -top rb_dec_sched_fv
# The bound and reach tasks run on a model of the scheduler's state whose outputs are held only
# to what the prove task shows of the scheduler.
bound: read_slang rb_dec_sched_wait.sv --top rb_dec_sched_wait
bound: prep -top rb_dec_sched_wait
reach: read_slang rb_dec_sched_wait.sv --top rb_dec_sched_wait
reach: prep -top rb_dec_sched_wait

[files]
../rtl/dec/rb_dec_tkq.v
../rtl/dec/rb_dec_sched.v
rb_dec_sched_fv.sv
rb_dec_sched_link.sv
rb_dec_sched_wait.sv
