# Gold is the snapshot's hbd_moments.v, which the runner copies to
# build/mutants/gold/, and gate is the mutated rtl/hbd_moments.v, each behind
# the ingress in m14_top. Every signal named alike in both becomes an
# assertion, except the mutated sof_sent_q, and the gate logic reads the gold
# side. equiv_simple folds away the pairs that follow from the others in any
# state, and PDR proves the rest from reset. eqy is not used, because its
# partition around sof_sent_q has free inputs and fails at the base case.

[tasks]
small
default

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
small: read_slang -D SYNTHESIS --top m14_top -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -I . m14_top.sv hbd_ingress.v gold/hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
default: read_slang -D SYNTHESIS --top m14_top -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -I . m14_top.sv hbd_ingress.v gold/hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
prep -top m14_top
flatten
async2sync
rename m14_top gold
design -stash gold

small: read_slang -D SYNTHESIS --top m14_top -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -I . m14_top.sv hbd_ingress.v gate/hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
default: read_slang -D SYNTHESIS --top m14_top -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -I . m14_top.sv hbd_ingress.v gate/hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
prep -top m14_top
flatten
async2sync
cd m14_top
rename u_moments.sof_sent_q u_moments.sof_sent_mutant
cd ..
rename m14_top gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_status
techmap -map equiv_assert.v t:$equiv
delete -output o:*
opt -fast
setundef -zero

[files]
m14_top.sv
equiv_assert.v
gold/hbd_moments.v ../../build/mutants/gold/rtl/hbd_moments.v
gate/hbd_moments.v ../../rtl/hbd_moments.v
../../rtl/hbd_ingress.v
../../rtl/hbd_moments_beat.v
../../rtl/hbd_moments_seg.v
../../rtl/hbd_moments_mul.v
../../rtl/hbd_moments_acc.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_pixel.vh
