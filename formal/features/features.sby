[tasks]
prove_small proof plain
prove_default proof plain
reach_full_small reach
reach_short_gap_small reach
rules_small proof rules
rules_default proof rules
reach_rules_small reach
reach_rules_default reach

[options]
# k-induction closes at depth 4 with the harness invariants, so the proofs
# are unbounded. A reach task passes when its witness is found. The FIFO is
# full at step 3. reach_short_gap_small cuts the spacing rule to 78 cycles,
# and the room check fails at step 79, when a third token arrives in the
# cycle in which the first leaves. A token waits 78 cycles, so 100 steps hold
# both witnesses. The rules tasks also prove the stream rules at the output.
# yices did not close their induction step within the task limit, and
# bitwuzla does. The reach_rules tasks find a tile that leaves exactly 18
# cycles after the tile before it, with two control tokens between them, at
# step 98.
proof: mode prove
proof: depth 4
reach: mode bmc
reach: depth 100
reach: expect fail
timeout 300

[engines]
plain: smtbmc yices
rules: smtbmc bitwuzla
reach: abc bmc3

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
reach_full_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
reach_short_gap_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G CTRL_GAP=78 -G REACH=2 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
rules_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G RULES=1 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
rules_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G RULES=1 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
reach_rules_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G RULES=1 -G REACH=3 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
reach_rules_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 -G RULES=1 -G REACH=3 --top hbd_features_formal hbd_features_formal.sv hbd_stream_rules_formal.sv hbd_features.v hbd_features_adder.v hbd_features_flux.v hbd_features_shape.v hbd_fifo.v hbd_history.v hbd_div.v hbd_log2.v hbd_log2_rom.v hbd_lzc.v hbd_norm.v hbd_mul_wide.v hbd_ram_sp.v
prep -top hbd_features_formal
memory_map
opt -fast

[files]
hbd_features_formal.sv
../hbd_stream_rules_formal.sv
../../rtl/hbd_features.v
../../rtl/hbd_features_adder.v
../../rtl/hbd_features_flux.v
../../rtl/hbd_features_shape.v
../../rtl/hbd_fifo.v
../../rtl/hbd_history.v
../../rtl/hbd_div.v
../../rtl/hbd_log2.v
../../rtl/hbd_log2_rom.v
../../rtl/hbd_lzc.v
../../rtl/hbd_norm.v
../../rtl/hbd_mul_wide.v
../../rtl/hbd_ram_sp.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_arith.vh
