// =============================================================================
// bdz_onehot_mux.sv : AND-OR select by a one-hot vector
// =============================================================================

module bdz_onehot_mux #(
    parameter int N = 4,
    parameter int W = 1
) (
    // clock and reset serve the assertion only
    input logic i_clk,
    input logic i_rst_n,

    input  logic [N-1:0]        i_sel,
    input  logic [N-1:0][W-1:0] i_data,
    output logic [W-1:0]        o_data
);

  // An empty select gives zero
  always_comb begin
    o_data = '0;
    for (int i = 0; i < N; i++) begin
      o_data = o_data | (i_data[i] & {W{i_sel[i]}});
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_sel));
`endif

endmodule
