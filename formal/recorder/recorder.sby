[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . hbd_recorder_formal.sv hbd_recorder.v hbd_ram_1r1w.v --top hbd_recorder_formal
prep -top hbd_recorder_formal

[files]
formal/recorder/hbd_recorder_formal.sv
rtl/hbd_recorder.v
rtl/hbd_ram_1r1w.v
rtl/include/hbd_params.vh
