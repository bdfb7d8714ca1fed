[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang rb_rec_build.v rb_rec_adm.v rb_rec_queue.v rb_rec_axi.v rb_rec_drop.v rb_rec.v rb_rec_fv.sv --top rb_rec_fv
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
../rtl/include/rb_defs.vh
../rtl/rec/rb_rec_build.v
../rtl/rec/rb_rec_adm.v
../rtl/rec/rb_rec_queue.v
../rtl/rec/rb_rec_axi.v
../rtl/rec/rb_rec_drop.v
../rtl/rec/rb_rec.v
rb_rec_fv.sv
