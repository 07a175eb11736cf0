[options]
splitnets on

[gold]
read_slang -D SYNTHESIS --top hbd_moments -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -I rtl/include rtl/hbd_moments.v rtl/hbd_moments_beat.v rtl/hbd_moments_seg.v rtl/hbd_moments_mul.v rtl/hbd_moments_acc.v
prep -top hbd_moments
async2sync

[gate]
read_slang -D SYNTHESIS --top hbd_moments -G PIXEL_W=12 -G TILE_MAX=64 -G LANES=4 -G TREES=64 -G DEPTH=4 -I rtl/include build/m14/gate/hbd_moments.v rtl/hbd_moments_beat.v rtl/hbd_moments_seg.v rtl/hbd_moments_mul.v rtl/hbd_moments_acc.v
prep -top hbd_moments
async2sync

[match sof]
gold-nomatch sof_sent_q*
gate-nomatch sof_sent_q*

[strategy sby]
use sby
depth 12
engine smtbmc bitwuzla
