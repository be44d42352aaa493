// =============================================================================
// bdz_mt_pick.sv : lowest set bit by a prefix-OR tree
// =============================================================================

module bdz_mt_pick #(
    parameter int N = 64,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int LEVELS = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  // The prefix OR is built in log2(N) levels. Written as an increment, the
  // same pick becomes a carry chain as long as the vector.
  logic [LEVELS:0][N-1:0] below;

  assign below[0] = i_vec << 1;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    assign below[l+1] = below[l] | (below[l] << (1 << l));
  end

  assign o_onehot = i_vec & ~below[LEVELS];
  assign o_valid  = |i_vec;

  // Encode
  always_comb begin
    o_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_onehot[i]) o_idx = o_idx | IDX_W'(i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_vec)) begin
      assert ($onehot0(o_onehot));
      assert (o_valid == (o_onehot != '0));
      assert (!o_valid || (o_onehot == (i_vec & (~i_vec + N'(1)))));
    end
  end
`endif

endmodule
