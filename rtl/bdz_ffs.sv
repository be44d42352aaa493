// =============================================================================
// bdz_ffs.sv : lowest set bit of a vector
// =============================================================================

module bdz_ffs #(
    parameter int N = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  // Isolate lowest bit. The bits below each position are ORed in log2(N)
  // levels, because the same pick written as an increment becomes a carry
  // chain as long as the vector.
  localparam int LEVELS = (N > 1) ? $clog2(N) : 1;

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
      if (o_onehot[i]) begin
        o_idx = o_idx | IDX_W'(i);
      end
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
      assert (!o_valid || (o_onehot == (N'(1) << o_idx)));
    end
  end
`endif

endmodule
