rtl/bdz_pkg.sv
rtl/bdz_ram_1p.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_fifo.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_skid.sv
rtl/bdz_host_pkg.sv
rtl/bdz_host_order.sv
rtl/bdz_host_read_table.sv
rtl/bdz_host_read.sv
rtl/bdz_host_write.sv
rtl/bdz_host_port.sv
dv/unit/host/tb_host_pkg.sv
dv/unit/host/tb_host.sv
