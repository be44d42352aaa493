rtl/bdz_ffs.sv
dv/unit/common/tb_ffs.sv
