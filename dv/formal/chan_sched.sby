[tasks]
spec_q1_bmc74
unforced_q1_bmc17
unforced_q2_bmc22
yield_q1_bmc18
yield_q2_bmc13
cover
cover_waits

[options]
spec_q1_bmc74: mode bmc
spec_q1_bmc74: depth 74
spec_q1_bmc74: vcd off
unforced_q1_bmc17: mode bmc
unforced_q1_bmc17: depth 17
unforced_q2_bmc22: mode bmc
unforced_q2_bmc22: depth 22
yield_q1_bmc18: mode bmc
yield_q1_bmc18: depth 18
yield_q2_bmc13: mode bmc
yield_q2_bmc13: depth 13
cover: mode cover
cover_waits: mode cover
cover: depth 8
cover: vcd off
cover_waits: depth 16
cover_waits: vcd off

[engines]
spec_q1_bmc74: abc bmc3
unforced_q1_bmc17: abc bmc3
unforced_q2_bmc22: abc bmc3
yield_q1_bmc18: abc bmc3
yield_q2_bmc13: abc bmc3
cover: smtbmc bitwuzla
cover_waits: smtbmc bitwuzla

[script]
spec_q1_bmc74: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=1 -G WITNESS=1 -G T_REFI=1000 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
unforced_q1_bmc17: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=1 -G NOT_FORCED=1 -G BOUND=8 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
unforced_q2_bmc22: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=2 -G NOT_FORCED=1 -G BOUND=14 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
yield_q1_bmc18: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=1 -G REF_POSTPONE=2 -G T_REFI=16 -G BOUND=1000 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
yield_q2_bmc13: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=2 -G REF_POSTPONE=2 -G T_REFI=16 -G BOUND=1000 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
cover: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=2 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
cover_waits: read_slang -D SYNTHESIS -D FORMAL -G QUEUE_SLOTS=2 -G WAIT_CORNERS=1 bdz_pkg.sv bdz_chan_pkg.sv bdz_ram_1r1w_open.sv bdz_fifo.sv bdz_chan_queue.sv bdz_chan_timing.sv bdz_chan_refresh.sv bdz_chan_wdata.sv bdz_chan_rdata.sv bdz_chan_choice.sv bdz_chan_sched.sv bdz_chan_sched_formal.sv --top bdz_chan_sched_formal
prep -top bdz_chan_sched_formal

[files]
../../rtl/bdz_pkg.sv
../../rtl/bdz_chan_pkg.sv
../../rtl/bdz_fifo.sv
../../rtl/bdz_chan_queue.sv
../../rtl/bdz_chan_timing.sv
../../rtl/bdz_chan_refresh.sv
../../rtl/bdz_chan_wdata.sv
../../rtl/bdz_chan_rdata.sv
../../rtl/bdz_chan_choice.sv
../../rtl/bdz_chan_sched.sv
bdz_chan_sched_formal.sv

[file bdz_ram_1r1w_open.sv]
// The write buffer array is read as zero, because its data goes only to the
// write data pins, which no property reads.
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
