rtl/bdz_pkg.sv
rtl/bdz_maint_pwr.sv
dv/unit/regs/tb_maint_pwr.sv
