// =============================================================================
// bdz_cov_regs_errlog.sv : error kind cover points per slice
// =============================================================================

module bdz_cov_regs_errlog_points
  import bdz_pkg::*;
#(
    parameter int LANES = 2
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input err_event_t [NUM_SLICES-1:0][LANES-1:0] i_err_event
);

  logic [NUM_SLICES-1:0][5:0] seen;

  /*verilator coverage_off*/
  always_comb begin
    seen = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int l = 0; l < LANES; l++) begin
        if (i_err_event[s][l].valid) seen[s][i_err_event[s][l].kind] = 1'b1;
      end
    end
  end
  /*verilator coverage_on*/

`define BDZ_KIND(slice, kind) \
  c_s``slice``_``kind: cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[slice][ERR_``kind]);

  `BDZ_KIND(0, TAG_CE)
  `BDZ_KIND(0, TAG_UE)
  `BDZ_KIND(0, DATA_CE)
  `BDZ_KIND(0, DATA_UE)
  `BDZ_KIND(0, FAR_RD)
  `BDZ_KIND(0, FAR_WR)
  `BDZ_KIND(1, TAG_CE)
  `BDZ_KIND(1, TAG_UE)
  `BDZ_KIND(1, DATA_CE)
  `BDZ_KIND(1, DATA_UE)
  `BDZ_KIND(1, FAR_RD)
  `BDZ_KIND(1, FAR_WR)

`undef BDZ_KIND

endmodule

// The lane count follows the bound module's port
bind bdz_regs_errlog bdz_cov_regs_errlog_points #(
    .LANES($bits(i_err_event) / ($bits(err_event_t) * NUM_SLICES))
) u_cov_points (.*);
