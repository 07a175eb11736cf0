# The cut points make the loader's buffered beat (data and error flag) and the
# running CRC free values in every cycle, so the proof holds for any image data
# and any header or CRC outcome.
#
# k-induction closes at depth 4, so the proof is unbounded. The cover and
# reach tasks are bounded to depth 64. The covers are reached by step 32, and
# the reach task's witness, a load waiting for a RETIRING bank, ends at step
# 49. cover_retiring starts from a state that meets every assertion, assumes
# them throughout and covers such a load started inside the trace. It is
# bounded to depth 12 and reached at step 3, where a load command meets a
# swap. The same cover from reset was reached at step 49 in about a minute of
# CPU and took minutes more to write its trace.

[tasks]
prove
cover
reach_retiring
cover_retiring

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 64
reach_retiring: mode bmc
reach_retiring: depth 64
reach_retiring: expect fail
cover_retiring: mode cover
cover_retiring: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices
reach_retiring: abc bmc3
cover_retiring: smtbmc yices

[script]
prove: read_slang -DFORMAL hbd_fifo.v hbd_crc32.v hbd_secded_enc.v hbd_secded_dec.v hbd_loader.v hbd_scrubber.v hbd_model_store.v hbd_model_store_formal.sv --top hbd_model_store_formal
cover: read_slang -DFORMAL hbd_fifo.v hbd_crc32.v hbd_secded_enc.v hbd_secded_dec.v hbd_loader.v hbd_scrubber.v hbd_model_store.v hbd_model_store_formal.sv --top hbd_model_store_formal
reach_retiring: read_slang -DFORMAL -G REACH=1 hbd_fifo.v hbd_crc32.v hbd_secded_enc.v hbd_secded_dec.v hbd_loader.v hbd_scrubber.v hbd_model_store.v hbd_model_store_formal.sv --top hbd_model_store_formal
cover_retiring: read_slang -DFORMAL -G FROM_INV=1 -G REACH=2 hbd_fifo.v hbd_crc32.v hbd_secded_enc.v hbd_secded_dec.v hbd_loader.v hbd_scrubber.v hbd_model_store.v hbd_model_store_formal.sv --top hbd_model_store_formal
prep -top hbd_model_store_formal
flatten
cutpoint w:u_dut.u_loader.head w:u_dut.u_loader.crc
reach_retiring: chformal -assert -remove c:* c:g_reach.* %d
cover_retiring: chformal -cover -remove c:* c:g_retiring.* %d
cover_retiring: chformal -assert2assume
opt_clean

[files]
../../rtl/include/hbd_params.vh
../../rtl/hbd_fifo.v
../../rtl/hbd_crc32.v
../../rtl/hbd_secded_enc.v
../../rtl/hbd_secded_dec.v
../../rtl/hbd_loader.v
../../rtl/hbd_scrubber.v
../../rtl/hbd_model_store.v
hbd_model_store_formal.sv
