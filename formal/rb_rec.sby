[tasks]
ring
bmc
cover

[options]
ring: mode prove
ring: depth 4
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14

[engines]
ring: smtbmc yices
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
ring: read_slang -D RING_ONLY rb_rec_build.v rb_rec_adm.v rb_rec_queue.v rb_rec_axi.v rb_rec_fv.sv --top rb_rec_fv
bmc: read_slang rb_rec_build.v rb_rec_adm.v rb_rec_queue.v rb_rec_axi.v rb_rec_fv.sv --top rb_rec_fv
cover: read_slang rb_rec_build.v rb_rec_adm.v rb_rec_queue.v rb_rec_axi.v rb_rec_fv.sv --top rb_rec_fv
prep -top rb_rec_fv
# Map memories and replace undefined bits by free values here, because the AIGER export refuses
# the undefined bits that out-of-range reads leave.
flatten
opt -full
techmap
opt -fast
memory_map -formal
opt -fast
setundef -anyseq

[files]
../rtl/rec/rb_rec_build.v
../rtl/rec/rb_rec_adm.v
../rtl/rec/rb_rec_queue.v
../rtl/rec/rb_rec_axi.v
rb_rec_fv.sv
