// =============================================================================
// bdz_far_wr_props.sv : far write ID and read-order properties
// =============================================================================

module bdz_far_wr_props
  import bdz_pkg::*;
#(
    parameter int RD_N = 84
) (
    input logic i_clk,
    input logic i_rst_n,

    // reads queued or outstanding
    input logic [RD_N-1:0]              i_rd_valid,
    input logic [RD_N-1:0][SADDR_W-1:0] i_rd_saddr,

    // AXI4 write channels
    input logic                o_far_awvalid,
    input logic                i_far_awready,
    input logic [FAR_ID_W-1:0] o_far_awid,
    input logic [  ADDR_W-1:0] o_far_awaddr,
    input logic [   LEN_W-1:0] o_far_awlen,
    input logic                i_far_bvalid,
    input logic                o_far_bready,
    input logic [FAR_ID_W-1:0] i_far_bid,

    // sector checked by the proof, which assumes the hazard rule for it alone
    input logic [SADDR_W-1:0] i_watch
);

  localparam int WID_W = $clog2(FAR_WR_OUT);

  logic [SADDR_W-1:0] aw_saddr;
  logic [  LEN_W-1:0] aw_sectors;
  logic [   RD_N-1:0] rd_met;
  logic               aw_take;
  logic               b_take;

  assign aw_saddr   = o_far_awaddr[ADDR_W-1:6];
  assign aw_sectors = (o_far_awlen + LEN_W'(1)) >> 1;
  assign aw_take    = o_far_awvalid && i_far_awready;
  assign b_take     = i_far_bvalid && o_far_bready;

  always_comb begin
    for (int r = 0; r < RD_N; r++) begin
      rd_met[r] = i_rd_valid[r] && (i_rd_saddr[r] >= aw_saddr) &&
                  (i_rd_saddr[r] < aw_saddr + SADDR_W'(aw_sectors));
    end
  end

  // ===========================================================================
  // Open write IDs
  // ===========================================================================

  logic [FAR_WR_OUT-1:0] aw_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
    end else begin
      if (b_take) aw_open_r[WID_W'(i_far_bid)] <= 1'b0;
      if (aw_take) aw_open_r[WID_W'(o_far_awid)] <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic awid_free;
  logic aw_after_reads;

  assign awid_free = !o_far_awvalid ||
                     ((o_far_awid < FAR_ID_W'(FAR_WR_OUT)) && !aw_open_r[WID_W'(o_far_awid)]);
  logic watch_met;

  always_comb begin
    watch_met = 1'b0;
    for (int r = 0; r < RD_N; r++) begin
      watch_met |= rd_met[r] && (i_rd_saddr[r] == i_watch);
    end
  end

  assign aw_after_reads = !o_far_awvalid || !watch_met;

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (awid_free);
      assert (aw_after_reads);
    end
  end
`else
  a_far_wr_awid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_awvalid |->
      (o_far_awid < FAR_ID_W'(FAR_WR_OUT)) && !aw_open_r[WID_W'(o_far_awid)]);

  a_far_wr_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_far_awvalid |-> (rd_met == '0));
`endif

endmodule
