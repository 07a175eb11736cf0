[tasks]
prove_small proof
prove_default proof
prove_slots4 proof
reach_vec_small reach
reach_frame_small reach
reach_vec_slots4 reach

[options]
# k-induction closes at depth 8 with the harness invariants, so the proofs
# are unbounded. A reach task passes when its witness is found. At 16 slots
# the vector FIFO holds its one vector at step 18, after a SOF and a whole
# tile, and the frame FIFO holds two frames at step 20, when a SOF follows a
# one-tile frame. At 4 slots (LANES 16, TREES 64) the vector FIFO holds two
# vectors at step 10. 32 steps hold all of these.
proof: mode prove
proof: depth 8
reach: mode bmc
reach: depth 32
reach: expect fail
timeout 300

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
prove_slots4: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=16 -G TREES=64 -G DEPTH=4 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_vec_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_frame_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=2 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
reach_vec_slots4: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=16 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_ensemble_fifo_formal hbd_ensemble_fifo_formal.sv hbd_ensemble.v hbd_class_sum.v hbd_fifo.v hbd_ram_1r1w.v
prep -top hbd_ensemble_fifo_formal
memory_map
opt -fast

[files]
hbd_ensemble_fifo_formal.sv
../../rtl/hbd_ensemble.v
../../rtl/hbd_class_sum.v
../../rtl/hbd_fifo.v
../../rtl/hbd_ram_1r1w.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_score.vh
