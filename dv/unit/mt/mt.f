rtl/bdz_pkg.sv
rtl/bdz_tag_pkg.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_fifo.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_miss_tracker.sv
dv/unit/mt/tb_mt.sv
