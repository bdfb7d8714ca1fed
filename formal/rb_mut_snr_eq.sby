[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Put the mutant in a copy of the environment and prove the two equal signal by signal. The
# scale, its exponential and the quantizer's registers are left unmatched, so the proof runs
# from the scale's logarithm to the soft value.
read_slang rb_hdr_log2.v rb_hdr_exp2.v rb_hdr_quant.v rb_hdr_snr.v rb_hdr_snr_mut.v rb_mut_snr_env.v -I . --keep-hierarchy --top rb_mut_snr_env --top rb_hdr_snr_mut
copy rb_mut_snr_env rb_mut_snr_env_mut
chtype -set rb_hdr_snr_mut rb_mut_snr_env_mut/u_snr
proc
setattr -mod -unset top
flatten
memory
opt_clean
async2sync
equiv_make -blacklist rb_mut_snr_eq.lst rb_mut_snr_env rb_mut_snr_env_mut rb_mut_snr_eq
hierarchy -top rb_mut_snr_eq
equiv_struct
equiv_simple -seq 4
equiv_status -assert
equiv_remove
prep -top rb_mut_snr_eq

[files]
rb_defs.vh
rb_hdr_log2.vh
rb_hdr_exp2.vh
rb_hdr_log2.v
rb_hdr_exp2.v
rb_hdr_quant.v
rb_hdr_snr.v
rb_hdr_snr_mut.v
rb_mut_snr_env.v
rb_mut_snr_eq.lst
