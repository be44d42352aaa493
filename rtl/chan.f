rtl/bdz_pkg.sv
rtl/bdz_chan_pkg.sv
rtl/bdz_ram_1r1w.sv
rtl/bdz_fifo.sv
rtl/bdz_rr_arb.sv
rtl/bdz_ffs.sv
rtl/bdz_chan_queue.sv
rtl/bdz_chan_timing.sv
rtl/bdz_chan_refresh.sv
rtl/bdz_chan_wdata.sv
rtl/bdz_chan_rdata.sv
rtl/bdz_chan_choice.sv
rtl/bdz_chan_sched.sv
