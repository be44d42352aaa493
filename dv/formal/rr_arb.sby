[tasks]
n3
n4
cover

[options]
n3: mode prove
n4: mode prove
cover: mode cover
cover: depth 10

[engines]
n3: abc pdr
n4: abc pdr
cover: smtbmc yices

[script]
n3: read_slang -D SYNTHESIS -G N=3 bdz_ffs.sv bdz_rr_arb.sv bdz_rr_arb_formal.sv --top bdz_rr_arb_formal
n4: read_slang -D SYNTHESIS -G N=4 bdz_ffs.sv bdz_rr_arb.sv bdz_rr_arb_formal.sv --top bdz_rr_arb_formal
cover: read_slang -D SYNTHESIS -G N=4 bdz_ffs.sv bdz_rr_arb.sv bdz_rr_arb_formal.sv --top bdz_rr_arb_formal
prep -top bdz_rr_arb_formal

[files]
../../rtl/bdz_ffs.sv
../../rtl/bdz_rr_arb.sv
bdz_rr_arb_formal.sv
