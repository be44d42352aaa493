+define+BDZ_ASAP7_MACROS
dv/macros/ICGx1_ASAP7_75t_R.sv
rtl/bdz_clk_gate.sv
dv/unit/common/tb_clk_gate.sv
