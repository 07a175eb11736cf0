[tasks]
prove_small proof
prove_default proof
prove_slots4 proof
reach_ctx_small reach near
reach_ctx_default reach near
reach_tiles_small reach near
reach_ctx_slots4 reach near
room_small proof
room_default proof
reach_room_small reach far
reach_room_default reach far

[options]
# k-induction closes at depth 1 with the harness invariants, so the proofs
# are unbounded. yices did not close the induction step within the task
# limit, and bitwuzla closes it in seconds. The lanes are read as black boxes
# and removed, because no checked register depends on them. A reach task
# passes when its witness is found within 40 steps: one frame start in the
# lanes at step 3 (small), two at step 21 (default, a SOF that follows a
# one-tile frame in the queue) and two tiles back to back at the leaf group
# at step 33. At 4 slots (LANES 16, TREES 64) the proof bounds the context
# FIFO at 3 and the reach task finds 2 at step 9. A search for 3 did not
# end within the task limit. The room tasks replace the assumption that the
# feature stream finds room in the queue with the stream rules that
# formal/features proves, and assert the room. The reach_room tasks find a
# tile that arrives after an EOF and a SOF as the tile before it issues its
# last slot, at step 81. They are bounded to depth 120.
proof: mode prove
proof: depth 1
reach: mode bmc
near: depth 40
far: depth 120
reach: expect fail
timeout 300

[engines]
proof: smtbmc bitwuzla
reach: abc bmc3

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G CTX_PEAK=2 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
prove_slots4: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=16 -G TREES=64 -G DEPTH=4 -G CTX_PEAK=3 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_ctx_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_ctx_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G CTX_PEAK=2 -G REACH=1 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_tiles_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=2 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_ctx_slots4: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=16 -G TREES=64 -G DEPTH=4 -G CTX_PEAK=2 -G REACH=1 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
room_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G ROOM=1 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
room_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G CTX_PEAK=2 -G ROOM=1 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_room_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G ROOM=1 -G REACH=3 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
reach_room_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G CTX_PEAK=2 -G ROOM=1 -G REACH=3 --blackboxed-module hbd_tree_lane --top hbd_scorer_formal hbd_scorer_formal.sv hbd_stream_rules_formal.sv hbd_scorer.v hbd_tree_lane.v hbd_lane_level.v hbd_lane_leaf.v hbd_fifo.v hbd_ram_1r1w.v hbd_ram_sp.v hbd_secded_dec.v
prep -top hbd_scorer_formal
delete t:hbd_tree_lane
flatten
opt_clean
memory_map
opt -fast
splitcells
opt_clean

[files]
hbd_scorer_formal.sv
../hbd_stream_rules_formal.sv
../../rtl/hbd_scorer.v
../../rtl/hbd_tree_lane.v
../../rtl/hbd_lane_level.v
../../rtl/hbd_lane_leaf.v
../../rtl/hbd_ram_sp.v
../../rtl/hbd_secded_dec.v
../../rtl/hbd_fifo.v
../../rtl/hbd_ram_1r1w.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_score.vh
