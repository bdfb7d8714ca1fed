[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang rb_dec_tkq.v rb_dec_sched.v rb_dec_sched_mut.v rb_mut_sched_eq.sv --top rb_mut_sched_eq
prep -top rb_mut_sched_eq

[files]
rb_dec_tkq.v
rb_dec_sched.v
rb_dec_sched_mut.v
rb_mut_sched_eq.sv
