[tasks]
prove
stream_bmc76

[options]
prove: mode prove
prove: depth 1
stream_bmc76: mode bmc
stream_bmc76: depth 76

[engines]
prove: smtbmc yices
stream_bmc76: abc bmc3

[script]
prove: read_slang -D SYNTHESIS -D FORMAL bdz_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_skid.sv bdz_host_pkg.sv bdz_host_order.sv bdz_host_read_table.sv bdz_host_read.sv bdz_host_write.sv bdz_host_port.sv bdz_host_limit_formal.sv --top bdz_host_limit_formal
stream_bmc76: read_slang -D SYNTHESIS -D FORMAL -G STREAM=1 bdz_pkg.sv bdz_ram_1p.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_rr_arb.sv bdz_ffs.sv bdz_skid.sv bdz_host_pkg.sv bdz_host_order.sv bdz_host_read_table.sv bdz_host_read.sv bdz_host_write.sv bdz_host_port.sv bdz_host_limit_formal.sv --top bdz_host_limit_formal
prep -top bdz_host_limit_formal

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
bdz_host_limit_formal.sv

[file bdz_ram_1r1w_open.sv]
// The port's beat buffer is read as an array that returns zero, because
// no property reads data.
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
