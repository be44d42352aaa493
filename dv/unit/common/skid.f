rtl/bdz_skid.sv
dv/unit/common/tb_skid.sv
