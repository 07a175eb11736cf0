[tasks]
prove_small proof
reach_two_hits_small reach
reach_clear_small reach
reach_dropped_clear_small reach

[options]
# k-induction closes at depth 8 with the harness invariants, so the proof is
# unbounded. A reach task passes when its witness is found. A frame of one
# tile takes 18 tokens and is decided 6 cycles after its EOF, so 64 steps
# hold three decided frames.
proof: mode prove
proof: depth 8
reach: mode bmc
reach: depth 64
reach: expect fail
timeout 300

[engines]
proof: smtbmc yices
reach: abc bmc3

[script]
prove_small: read_slang -I . --top hbd_ensemble_formal hbd_ensemble_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_two_hits_small: read_slang -I . -G REACH=1 --top hbd_ensemble_formal hbd_ensemble_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_clear_small: read_slang -I . -G REACH=2 --top hbd_ensemble_formal hbd_ensemble_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_dropped_clear_small: read_slang -I . -G REACH=3 --top hbd_ensemble_formal hbd_ensemble_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
prep -top hbd_ensemble_formal
memory_map
opt -fast

[files]
hbd_ensemble_formal.sv
../../rtl/hbd_ensemble.v
../../rtl/hbd_class_sum.v
../../rtl/hbd_fifo.v
../../rtl/hbd_ram_1r1w.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_score.vh
