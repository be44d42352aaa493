rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
dv/unit/common/tb_ram.sv
