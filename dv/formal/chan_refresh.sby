[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS bdz_pkg.sv bdz_chan_pkg.sv bdz_chan_refresh.sv bdz_chan_refresh_formal.sv --top bdz_chan_refresh_formal
prep -top bdz_chan_refresh_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_chan_pkg.sv
../../rtl/bdz_chan_refresh.sv
bdz_chan_refresh_formal.sv
