rtl/bdz_ffs.sv
rtl/bdz_rr_arb.sv
dv/unit/common/tb_rr_arb.sv
