[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Prove the copies equal signal by signal, which fails the run on any unproven pair. The solver
# then gets the merged design, because its SMT back end takes no equivalence cells.
read_slang rb_ram_1r1w.v rb_mut_regfile_free.v rb_ing.v rb_ing_mut.v -I . --top rb_ing --top rb_ing_mut
proc
setattr -mod -unset top
flatten
memory
opt_clean
async2sync
equiv_make rb_ing rb_ing_mut rb_mut_ing_eq
hierarchy -top rb_mut_ing_eq
equiv_simple -seq 2
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
equiv_remove
prep -top rb_mut_ing_eq

[files]
rb_defs.vh
rb_regs.vh
rb_ing_coef.vh
rb_ram_1r1w.v
rb_mut_regfile_free.v
rb_ing.v
rb_ing_mut.v
