[tasks]
depth3
depth4
cover

[options]
depth3: mode prove
depth4: mode prove
cover: mode cover
cover: depth 12

[engines]
depth3: abc pdr
depth4: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -D SYNTHESIS -G DEPTH=3 bdz_fifo.sv bdz_fifo_formal.sv --top bdz_fifo_formal
depth4: read_slang -D SYNTHESIS -G DEPTH=4 bdz_fifo.sv bdz_fifo_formal.sv --top bdz_fifo_formal
cover: read_slang -D SYNTHESIS -G DEPTH=3 bdz_fifo.sv bdz_fifo_formal.sv --top bdz_fifo_formal
prep -top bdz_fifo_formal

[files]
../../rtl/bdz_fifo.sv
bdz_fifo_formal.sv
