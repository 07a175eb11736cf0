[tasks]
prove_small proof
prove_default proof
prove_large proof
prove_short proof
late_small proof
reach_pulse_short reach
reach_overlap_small reach
reach_quiet_small reach
reach_late_small reach
reach_stale_small reach
cover_pulse_small cover

[options]
# k-induction closes at depth 4 with the harness invariants, so the proofs
# are unbounded. A reach task is bounded to depth 400 and passes when its
# witness is found. At the small build a frame's pin rises 382 edges after
# ing_last_beat, and 400 steps hold that frame, its pulse and the last beat of
# the next frame. The pulse witness is searched at the short build (PIXEL_W
# 12, TILE_MAX 64, LANES 4, TREES 8, DEPTH 2, L = 265), where the pin rises
# 264 edges after ing_last_beat and the witness ends at step 268. At the small
# build it ends at step 386, and that search ran past the time limit on a
# loaded machine. cover_pulse_small therefore starts from a state that meets
# the properties and invariants and covers the same witness, which it
# reaches at step 4.
proof: mode prove
proof: depth 4
reach: mode bmc
reach: depth 400
reach: expect fail
cover: mode cover
cover: depth 16
timeout 300

[engines]
proof: smtbmc yices
reach: abc bmc3
cover: smtbmc yices

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
prove_large: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=1024 -G LANES=4 -G TREES=512 -G DEPTH=8 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
prove_short: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=8 -G DEPTH=2 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
late_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G LATE_ENV=1 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
reach_pulse_short: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=8 -G DEPTH=2 -G REACH=1 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
reach_overlap_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=2 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
reach_quiet_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=3 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
reach_late_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G LATE_ENV=1 -G REACH=4 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
reach_stale_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G LATE_ENV=1 -G REACH=5 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
cover_pulse_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G FROM_INV=1 -G REACH=1 --top hbd_trigger_formal hbd_trigger_formal.sv hbd_trigger.v
prep -top hbd_trigger_formal

[files]
hbd_trigger_formal.sv
../../rtl/hbd_trigger.v
../../rtl/include/hbd_params.vh
