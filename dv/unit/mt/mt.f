rtl/bdz_pkg.sv
rtl/bdz_tag_pkg.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_fifo.sv
rtl/bdz_onehot_mux.sv
rtl/bdz_mt_pick.sv
rtl/bdz_mt_free.sv
rtl/bdz_mt_replay.sv
rtl/bdz_mt_wait.sv
rtl/bdz_mt_sel.sv
rtl/bdz_mt_line.sv
rtl/bdz_miss_tracker.sv
dv/unit/mt/tb_mt.sv
