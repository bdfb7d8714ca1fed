[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Put the mutant in a copy of the environment and prove the two equal signal by signal. The
# ring start pulse is left unmatched, so the record unit that reads it must be proved instead.
# The statistics macros are black boxes, which are equal where every input of theirs is proved
# equal.
read_slang rb_mut_box_64x64.v rb_mut_box_128x64.v rb_ram_1r1w.v rb_fifo.v rb_reg_ch.v rb_reg_evq.v rb_reg_irq.v rb_reg_stat.v rb_reg.v rb_reg_mut.v rb_rec_adm.v rb_rec_axi.v rb_rec_build.v rb_rec_drop.v rb_rec_queue.v rb_rec.v rb_mut_reg_env.v -I . --keep-hierarchy --top rb_mut_reg_env --top rb_reg_mut
copy rb_mut_reg_env rb_mut_reg_env_mut
chtype -set rb_reg_mut rb_mut_reg_env_mut/u_reg
proc
setattr -mod -unset top
flatten
memory
opt_clean
async2sync
equiv_make -blacklist rb_mut_reg_eq.lst rb_mut_reg_env rb_mut_reg_env_mut rb_mut_reg_eq
hierarchy -top rb_mut_reg_eq
equiv_struct
equiv_simple -seq 2
equiv_status -assert
equiv_remove
delete t:fakeregfile_64x64 t:fakeregfile_128x64
setundef -undriven -anyseq
prep -top rb_mut_reg_eq

[files]
rb_defs.vh
rb_regs.vh
rb_mut_box_64x64.v
rb_mut_box_128x64.v
rb_ram_1r1w.v
rb_fifo.v
rb_reg_ch.v
rb_reg_evq.v
rb_reg_irq.v
rb_reg_stat.v
rb_reg.v
rb_reg_mut.v
rb_rec_adm.v
rb_rec_axi.v
rb_rec_build.v
rb_rec_drop.v
rb_rec_queue.v
rb_rec.v
rb_mut_reg_env.v
rb_mut_reg_eq.lst
