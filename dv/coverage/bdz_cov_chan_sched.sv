// =============================================================================
// bdz_cov_chan_sched.sv : channel command cover points
// =============================================================================

module bdz_cov_chan_sched_points
  import bdz_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_req_valid,
    input logic [CMD_W-1:0] o_dram_cmd
);

  // Last command other than NOP
  logic [CMD_W-1:0] last_r;

  /*verilator coverage_off*/
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= CMD_NOP;
    end else if (o_dram_cmd != CMD_NOP) begin
      last_r <= o_dram_cmd;
    end
  end
  /*verilator coverage_on*/

`define BDZ_PAIR(first, second) \
  c_``first``_``second: cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      (last_r == CMD_``first) && (o_dram_cmd == CMD_``second));

  // Row commands after row and column commands
  `BDZ_PAIR(ACT, ACT)
  `BDZ_PAIR(ACT, RD)
  `BDZ_PAIR(ACT, WR)
  `BDZ_PAIR(ACT, PRE)
  `BDZ_PAIR(ACT, REFPB)
  `BDZ_PAIR(RD, ACT)
  `BDZ_PAIR(RD, RD)
  `BDZ_PAIR(RD, WR)
  `BDZ_PAIR(RD, PRE)
  `BDZ_PAIR(RD, REFPB)
  `BDZ_PAIR(RD, PDE)
  `BDZ_PAIR(WR, ACT)
  `BDZ_PAIR(WR, RD)
  `BDZ_PAIR(WR, WR)
  `BDZ_PAIR(WR, PRE)
  `BDZ_PAIR(WR, REFPB)
  `BDZ_PAIR(PRE, ACT)
  `BDZ_PAIR(PRE, RD)
  `BDZ_PAIR(PRE, WR)
  `BDZ_PAIR(PRE, PRE)
  `BDZ_PAIR(PRE, REFAB)
  `BDZ_PAIR(PRE, REFPB)
  `BDZ_PAIR(PRE, PDE)
  `BDZ_PAIR(PRE, SRE)

  // Refresh and power states
  `BDZ_PAIR(PREA, SRE)
  `BDZ_PAIR(REFAB, ACT)
  `BDZ_PAIR(REFAB, PDE)
  `BDZ_PAIR(REFAB, SRE)
  `BDZ_PAIR(REFPB, ACT)
  `BDZ_PAIR(REFPB, RD)
  `BDZ_PAIR(REFPB, WR)
  `BDZ_PAIR(REFPB, PRE)
  `BDZ_PAIR(REFPB, REFPB)
  `BDZ_PAIR(REFPB, PDE)
  `BDZ_PAIR(PDE, PDX)
  `BDZ_PAIR(PDX, ACT)
  `BDZ_PAIR(PDX, RD)
  `BDZ_PAIR(PDX, REFPB)
  `BDZ_PAIR(PDX, SRE)
  `BDZ_PAIR(SRE, SRX)
  `BDZ_PAIR(SRX, ACT)
  `BDZ_PAIR(SRX, REFAB)

`undef BDZ_PAIR

  // Refresh with requests waiting
  c_refpb_busy: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && (o_dram_cmd == CMD_REFPB));

endmodule

bind bdz_chan_sched bdz_cov_chan_sched_points u_cov_points (.*);
