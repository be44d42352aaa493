rtl/bdz_pkg.sv
rtl/bdz_regs_counter.sv
rtl/bdz_regs_errlog.sv
rtl/bdz_regs_counter_bank.sv
rtl/bdz_regs_inject.sv
rtl/bdz_regs.sv
dv/unit/regs/tb_regs.sv
