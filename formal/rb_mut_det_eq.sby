[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Put the mutant in a copy of the environment and prove the two equal signal by signal. The
# mutated flop is left unmatched, so its reader must be proved instead. The macros are black
# boxes, which are equal where every input of theirs is proved equal.
read_slang rb_mut_box_32x46.v rb_mut_box_64x64.v rb_ram_1r1w.v rb_det_cordic.v rb_det_corr.v rb_det_ctl.v rb_det_derot.v rb_det_frac.v rb_det_hist.v rb_det.v rb_det_mut.v rb_mut_det_env.v -I . --keep-hierarchy --top rb_mut_det_env --top rb_det_mut
copy rb_mut_det_env rb_mut_det_env_mut
chtype -set rb_det_mut rb_mut_det_env_mut/u_unit
proc
setattr -mod -unset top
flatten
memory
opt_clean
async2sync
equiv_make -blacklist rb_mut_det_eq.lst rb_mut_det_env rb_mut_det_env_mut rb_mut_det_eq
hierarchy -top rb_mut_det_eq
equiv_struct
equiv_simple -seq 2
equiv_status -assert
equiv_remove
delete t:fakeregfile_32x46 t:fakeregfile_64x64
setundef -undriven -anyseq
prep -top rb_mut_det_eq

[files]
rb_defs.vh
rb_regs.vh
rb_det_tables.vh
rb_mut_box_32x46.v
rb_mut_box_64x64.v
rb_ram_1r1w.v
rb_det_cordic.v
rb_det_corr.v
rb_det_ctl.v
rb_det_derot.v
rb_det_frac.v
rb_det_hist.v
rb_det.v
rb_det_mut.v
rb_mut_det_env.v
rb_mut_det_eq.lst
