# The frame tasks cut hbd_moments_beat, so its segment closes are free. The
# frames ahead of the token stream end at F5 or F6 whatever the closes are,
# so the bound holds for any pixel data and geometry.

[tasks]
prove_small proof number number_proof
prove_default proof number number_proof
reach_accept_small reach number number_reach
reach_rise_small reach number number_reach
reach_stale_small reach number number_reach
frames_small proof frames frames_proof
frames_default proof frames frames_proof
reach_frames_small reach frames frames_reach

[options]
# k-induction closes at depth 4 for the frame number and at depth 16 for the
# frames ahead of the token stream, so the proofs are unbounded. A number
# reach task starts from a state that meets the invariants and finds its
# witness within 12 steps. A run of tuser beats brings 16 frames ahead of the
# token stream within 18 steps.
proof: mode prove
number_proof: depth 4
frames_proof: depth 16
reach: mode bmc
number_reach: depth 12
frames_reach: depth 24
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
prove_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_ingress_formal hbd_ingress_formal.sv hbd_ingress.v hbd_regs_frame.v hbd_regs_check.v hbd_trigger.v
prove_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_ingress_formal hbd_ingress_formal.sv hbd_ingress.v hbd_regs_frame.v hbd_regs_check.v hbd_trigger.v
reach_accept_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_ingress_formal hbd_ingress_formal.sv hbd_ingress.v hbd_regs_frame.v hbd_regs_check.v hbd_trigger.v
reach_rise_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=2 --top hbd_ingress_formal hbd_ingress_formal.sv hbd_ingress.v hbd_regs_frame.v hbd_regs_check.v hbd_trigger.v
reach_stale_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=3 --top hbd_ingress_formal hbd_ingress_formal.sv hbd_ingress.v hbd_regs_frame.v hbd_regs_check.v hbd_trigger.v
number: prep -top hbd_ingress_formal
frames_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 --top hbd_frames_formal hbd_frames_formal.sv hbd_ingress.v hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
frames_default: read_slang -I . -G PIXEL_W=16 -G TILE_MAX=512 -G LANES=16 -G TREES=256 -G DEPTH=6 --top hbd_frames_formal hbd_frames_formal.sv hbd_ingress.v hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
reach_frames_small: read_slang -I . -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -G REACH=1 --top hbd_frames_formal hbd_frames_formal.sv hbd_ingress.v hbd_moments.v hbd_moments_beat.v hbd_moments_seg.v hbd_moments_mul.v hbd_moments_acc.v
frames: prep -top hbd_frames_formal
frames: cutpoint c:u_beat
frames: flatten
frames: opt_clean

[files]
hbd_ingress_formal.sv
hbd_frames_formal.sv
../../rtl/hbd_ingress.v
../../rtl/hbd_regs_frame.v
../../rtl/hbd_regs_check.v
../../rtl/hbd_trigger.v
../../rtl/hbd_moments.v
../../rtl/hbd_moments_beat.v
../../rtl/hbd_moments_seg.v
../../rtl/hbd_moments_mul.v
../../rtl/hbd_moments_acc.v
../../rtl/include/hbd_params.vh
../../rtl/include/hbd_pixel.vh
../../rtl/include/hbd_regs.vh
