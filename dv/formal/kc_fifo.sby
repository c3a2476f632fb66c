[tasks]
d1 prove
d3 prove
d4 prove
d8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang --no-synthesis-define kc_fifo.sv kc_fifo_fv.sv --top kc_fifo_fv -G DEPTH=1
d3: read_slang --no-synthesis-define kc_fifo.sv kc_fifo_fv.sv --top kc_fifo_fv -G DEPTH=3
d4: read_slang --no-synthesis-define kc_fifo.sv kc_fifo_fv.sv --top kc_fifo_fv -G DEPTH=4
d8: read_slang --no-synthesis-define kc_fifo.sv kc_fifo_fv.sv --top kc_fifo_fv -G DEPTH=8
cover: read_slang --no-synthesis-define kc_fifo.sv kc_fifo_fv.sv --top kc_fifo_fv -G DEPTH=4
prep -top kc_fifo_fv
memory_map

[files]
../../rtl/common/kc_fifo.sv
kc_fifo_fv.sv
