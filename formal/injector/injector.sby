[tasks]
prove_small proof
prove_default proof
reach_decided_small reach
reach_aborted_small reach
reach_pixels_small reach

[options]
# k-induction closes at depth 16 with the harness helpers, so the proofs are
# unbounded. A reach task passes when its witness is found within 40 steps.
proof: mode prove
proof: depth 16
reach: mode bmc
reach: depth 40
reach: expect fail
timeout 300

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_injector_formal hbd_injector_formal.sv hbd_injector.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_injector_formal hbd_injector_formal.sv hbd_injector.v
reach_decided_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_injector_formal hbd_injector_formal.sv hbd_injector.v
reach_aborted_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=2 --top hbd_injector_formal hbd_injector_formal.sv hbd_injector.v
reach_pixels_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=3 --top hbd_injector_formal hbd_injector_formal.sv hbd_injector.v
prep -top hbd_injector_formal
setundef -anyseq

[files]
hbd_injector_formal.sv
../../rtl/hbd_injector.v
../../rtl/include/hbd_params.vh
