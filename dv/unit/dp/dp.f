rtl/bdz_pkg.sv
rtl/bdz_tag_pkg.sv
rtl/bdz_dp_pkg.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_secded_enc.sv
rtl/bdz_secded_dec.sv
rtl/bdz_fifo.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_dp_chan.sv
rtl/bdz_dp_block.sv
rtl/bdz_home_init.sv
rtl/bdz_datapath.sv
dv/unit/dp/tb_dp_block.sv
