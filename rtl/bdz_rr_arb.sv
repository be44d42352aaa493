// =============================================================================
// bdz_rr_arb.sv : round-robin arbiter
// =============================================================================

module bdz_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_ack,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // Requesters at or above the pointer go first. The pointer is kept as a
  // thermometer mask so the split costs one AND.
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic         any_valid;

  if (N <= 8) begin : g_matrix
    // For a few requesters each one's winners are decoded from the mask, so
    // the grant is one AND-OR deep behind the requests.
    logic [N-1:0][N-1:0] beats;

    always_comb begin
      for (int p = 0; p < N; p++) begin
        for (int q = 0; q < N; q++) begin
          beats[p][q] = (q != p) && ((mask_r[q] && !mask_r[p]) ||
                                     ((mask_r[q] == mask_r[p]) && (q < p)));
        end
      end
    end

    always_comb begin
      for (int p = 0; p < N; p++) begin
        o_grant[p] = i_req[p] && ((i_req & beats[p]) == '0);
      end
    end

    always_comb begin
      o_grant_idx = '0;
      for (int p = 0; p < N; p++) begin
        if (o_grant[p]) begin
          o_grant_idx = o_grant_idx | IDX_W'(p);
        end
      end
    end

    assign any_valid = |i_req;
  end else begin : g_encoders
    logic [    N-1:0] masked_req;
    logic             masked_valid;
    logic [IDX_W-1:0] masked_idx;
    logic [    N-1:0] masked_onehot;
    logic [IDX_W-1:0] plain_idx;
    logic [    N-1:0] plain_onehot;

    assign masked_req = i_req & mask_r;

    // Two priority encoders
    bdz_ffs #(
        .N(N)
    ) u_ffs_masked (
        .i_vec   (masked_req),
        .o_valid (masked_valid),
        .o_idx   (masked_idx),
        .o_onehot(masked_onehot)
    );

    bdz_ffs #(
        .N(N)
    ) u_ffs_plain (
        .i_vec   (i_req),
        .o_valid (any_valid),
        .o_idx   (plain_idx),
        .o_onehot(plain_onehot)
    );

    assign o_grant     = masked_valid ? masked_onehot : plain_onehot;
    assign o_grant_idx = masked_valid ? masked_idx : plain_idx;
  end

  // Advance past winner. The new mask is the OR of the one-hot grant below
  // each position, built in log2(N) levels rather than by compares behind
  // the grant's encoder.
  localparam int LEVELS = (N > 1) ? $clog2(N) : 1;

  logic [LEVELS:0][N-1:0] past;

  assign past[0] = o_grant << 1;

  for (genvar l = 0; l < LEVELS; l++) begin : g_past
    assign past[l+1] = past[l] | (past[l] << (1 << l));
  end

  assign mask_nxt = (i_ack && any_valid) ? past[LEVELS] : mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0));

  a_ack_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> (i_req != '0));

  a_mask_past_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ack && any_valid) |-> (past[LEVELS] == ({N{1'b1}} << o_grant_idx << 1)));

  a_idx_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grant != '0) |-> (o_grant == (N'(1) << o_grant_idx)));

  // Grants taken by others while each requester waits
  for (genvar r = 0; r < N; r++) begin : g_wait
    logic [IDX_W:0] waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waited_r <= '0;
      end else if (!i_req[r] || (i_ack && o_grant[r])) begin
        waited_r <= '0;
      end else if (i_ack) begin
        waited_r <= waited_r + (IDX_W + 1)'(1);
      end
    end

    a_granted_within_n :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(waited_r) <= N - 1);
  end
`endif

endmodule
