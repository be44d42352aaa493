[tasks]
bmc10
cover

[options]
bmc10: mode bmc
bmc10: depth 10
cover: mode cover
cover: depth 10

[engines]
bmc10: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_tag_pkg.sv bdz_dp_pkg.sv bdz_ffs.sv bdz_rr_arb.sv bdz_fifo.sv bdz_far_wr.sv bdz_far_wr_props.sv bdz_far_wr_formal.sv --top bdz_far_wr_formal
prep -top bdz_far_wr_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_tag_pkg.sv
../../rtl/bdz_dp_pkg.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_rr_arb.sv
../../rtl/bdz_fifo.sv
../../rtl/bdz_far_wr.sv
bdz_far_wr_props.sv
bdz_far_wr_formal.sv
