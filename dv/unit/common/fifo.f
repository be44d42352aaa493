rtl/bdz_fifo.sv
dv/unit/common/tb_fifo.sv
