// =============================================================================
// bdz_rr_arb_formal.sv : round-robin grant and fairness proof harness
// =============================================================================

module bdz_rr_arb_formal #(
    parameter  int N     = 3,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_ack,
    input logic [IDX_W-1:0] i_watch
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  bdz_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_ack      (i_ack),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // ===========================================================================
  // Watched requester
  // ===========================================================================

  // i_watch is held constant, so the proof covers every requester at once
  logic             past_valid = 1'b0;
  logic [IDX_W-1:0] watch_r;
  logic [  IDX_W:0] waited_r;
  logic             watch_req;
  logic             watch_grant;

  assign watch_req   = i_req[i_watch];
  assign watch_grant = grant[i_watch];

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    watch_r    <= i_watch;
  end

  // grants taken by others while the watched requester waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_r <= '0;
    end else if (!watch_req || (i_ack && watch_grant)) begin
      waited_r <= '0;
    end else if (i_ack) begin
      waited_r <= waited_r + (IDX_W + 1)'(1);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end
    if (past_valid) begin
      assume (i_watch == watch_r);
    end
    assume (int'(i_watch) < N);
    assume (!i_ack || (i_req != '0));

    if (past_valid && i_rst_n) begin
      assert ((grant & (grant - N'(1))) == '0);
      assert ((grant & ~i_req) == '0);
      assert ((i_req == '0) || (grant != '0));
      assert ((grant == '0) || (grant == (N'(1) << grant_idx)));
      assert (int'(waited_r) <= N - 1);

      cover (watch_req && watch_grant && i_ack && (int'(waited_r) == N - 1));
    end
  end

endmodule
