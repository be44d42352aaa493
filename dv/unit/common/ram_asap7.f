+define+BDZ_ASAP7_MACROS
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_128x64.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
dv/unit/common/tb_ram.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeregfile_64x64.sv
