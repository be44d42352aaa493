[tasks]
ids_bmc12
cover

[options]
ids_bmc12: mode bmc
ids_bmc12: depth 12
cover: mode cover
cover: depth 12

[engines]
ids_bmc12: abc bmc3
cover: smtbmc yices

[script]
ids_bmc12: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_tag_pkg.sv bdz_dp_pkg.sv bdz_ffs.sv bdz_rr_arb.sv bdz_fifo.sv bdz_far_wr.sv bdz_far_rd.sv bdz_far_mgr.sv bdz_far_mgr_props.sv bdz_far_mgr_formal.sv --top bdz_far_mgr_formal
cover: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_tag_pkg.sv bdz_dp_pkg.sv bdz_ffs.sv bdz_rr_arb.sv bdz_fifo.sv bdz_far_wr.sv bdz_far_rd.sv bdz_far_mgr.sv bdz_far_mgr_props.sv bdz_far_mgr_formal.sv --top bdz_far_mgr_formal
prep -top bdz_far_mgr_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_tag_pkg.sv
../../rtl/bdz_dp_pkg.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_rr_arb.sv
../../rtl/bdz_fifo.sv
../../rtl/bdz_far_wr.sv
../../rtl/bdz_far_rd.sv
../../rtl/bdz_far_mgr.sv
bdz_far_mgr_props.sv
bdz_far_mgr_formal.sv
