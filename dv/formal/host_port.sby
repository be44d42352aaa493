[tasks]
read_bmc8
write_bmc10
cover

[options]
read_bmc8: mode bmc
read_bmc8: depth 8
write_bmc10: mode bmc
write_bmc10: depth 10
cover: mode cover
cover: depth 10

[engines]
read_bmc8: abc bmc3
write_bmc10: abc bmc3
cover: smtbmc yices

[script]
read_bmc8: read_slang -D SYNTHESIS -D FORMAL -G WRITES=0 bdz_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_skid.sv bdz_host_pkg.sv bdz_host_order.sv bdz_host_read_table.sv bdz_host_read.sv bdz_host_write.sv bdz_host_port.sv bdz_host_port_formal.sv --top bdz_host_port_formal
write_bmc10: read_slang -D SYNTHESIS -D FORMAL -G READS=0 bdz_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_skid.sv bdz_host_pkg.sv bdz_host_order.sv bdz_host_read_table.sv bdz_host_read.sv bdz_host_write.sv bdz_host_port.sv bdz_host_port_formal.sv --top bdz_host_port_formal
cover: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_skid.sv bdz_host_pkg.sv bdz_host_order.sv bdz_host_read_table.sv bdz_host_read.sv bdz_host_write.sv bdz_host_port.sv bdz_host_port_formal.sv --top bdz_host_port_formal
prep -top bdz_host_port_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_ram_1p.sv
../../rtl/bdz_fifo.sv
../../rtl/bdz_rr_arb.sv
../../rtl/bdz_ffs.sv
../../rtl/bdz_skid.sv
../../rtl/bdz_host_pkg.sv
../../rtl/bdz_host_order.sv
../../rtl/bdz_host_read_table.sv
../../rtl/bdz_host_read.sv
../../rtl/bdz_host_write.sv
../../rtl/bdz_host_port.sv
bdz_host_port_formal.sv

[file bdz_ram_1r1w_open.sv]
// The port's beat buffer is read as an array that returns zero, because
// the proof marks beats by their error bit and reads no data.
module bdz_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);
  assign o_rdata = '0;
endmodule
