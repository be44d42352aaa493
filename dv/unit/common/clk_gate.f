rtl/bdz_clk_gate.sv
dv/unit/common/tb_clk_gate.sv
