// =============================================================================
// bdz_host_limit_formal.sv : host port open burst limits harness
// =============================================================================

module bdz_host_limit_formal
  import bdz_pkg::*;
  import bdz_host_pkg::*;
#(
    // free inputs (0), or one-beat reads and writes offered in every cycle
    // with responses held back (1), which reaches both limits soonest
    parameter int STREAM = 0,

    // cycle from which the stream must hold both directions at their limits
    parameter int FULL_CYCLE = 72
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI manager
    input logic               i_awvalid,
    input logic [   ID_W-1:0] i_awid,
    input logic [ ADDR_W-1:0] i_awaddr,
    input logic [  LEN_W-1:0] i_awlen,
    input logic [        1:0] i_awburst,
    input logic [CACHE_W-1:0] i_awcache,
    input logic [ PART_W-1:0] i_awuser,
    input logic               i_wvalid,
    input logic [ STRB_W-1:0] i_wstrb,
    input logic               i_wlast,
    input logic               i_bready,
    input logic               i_arvalid,
    input logic [   ID_W-1:0] i_arid,
    input logic [ ADDR_W-1:0] i_araddr,
    input logic [  LEN_W-1:0] i_arlen,
    input logic [        1:0] i_arburst,
    input logic [CACHE_W-1:0] i_arcache,
    input logic [ PART_W-1:0] i_aruser,
    input logic               i_rready,

    // router side
    input logic   [NUM_SLICES-1:0] i_req_credit,
    input logic   [           1:0] i_rbeat_valid,
    input rbeat_t [           1:0] i_rbeat,
    input logic   [NUM_SLICES-1:0] i_wdone_valid,
    input wdone_t [NUM_SLICES-1:0] i_wdone
);

  localparam int STREAM_FREE = 0;
  localparam int STREAM_BOTH = 1;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                      past_valid = 1'b0;
  logic                      awready;
  logic                      wready;
  logic                      bvalid;
  logic  [         ID_W-1:0] bid;
  logic  [              1:0] bresp;
  logic                      arready;
  logic                      rvalid;
  logic  [         ID_W-1:0] rid;
  logic  [       DATA_W-1:0] rdata;
  logic  [              1:0] rresp;
  logic                      rlast;
  logic                      req_valid;
  logic                      req_slice;
  sreq_t                     req;
  logic  [  SECTOR_BITS-1:0] req_data;
  logic  [SECTOR_STRB_W-1:0] req_strb;
  logic                      hint_valid;
  logic  [      SADDR_W-1:0] hint_saddr;

  bdz_host_port u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (i_init_done),
      .i_awvalid    (i_awvalid),
      .o_awready    (awready),
      .i_awid       (i_awid),
      .i_awaddr     (i_awaddr),
      .i_awlen      (i_awlen),
      .i_awsize     (3'd5),
      .i_awburst    (i_awburst),
      .i_awlock     (1'b0),
      .i_awcache    (i_awcache),
      .i_awuser     (i_awuser),
      .i_wvalid     (i_wvalid),
      .o_wready     (wready),
      .i_wdata      ('0),
      .i_wstrb      (i_wstrb),
      .i_wlast      (i_wlast),
      .o_bvalid     (bvalid),
      .i_bready     (i_bready),
      .o_bid        (bid),
      .o_bresp      (bresp),
      .i_arvalid    (i_arvalid),
      .o_arready    (arready),
      .i_arid       (i_arid),
      .i_araddr     (i_araddr),
      .i_arlen      (i_arlen),
      .i_arsize     (3'd5),
      .i_arburst    (i_arburst),
      .i_arlock     (1'b0),
      .i_arcache    (i_arcache),
      .i_aruser     (i_aruser),
      .o_rvalid     (rvalid),
      .i_rready     (i_rready),
      .o_rid        (rid),
      .o_rdata      (rdata),
      .o_rresp      (rresp),
      .o_rlast      (rlast),
      .o_req_valid  (req_valid),
      .i_req_credit (i_req_credit),
      .o_req_slice  (req_slice),
      .o_req        (req),
      .o_req_data   (req_data),
      .o_req_strb   (req_strb),
      .o_hint_valid (hint_valid),
      .o_hint_saddr (hint_saddr),
      .i_rbeat_valid(i_rbeat_valid),
      .i_rbeat      (i_rbeat),
      .i_wdone_valid(i_wdone_valid),
      .i_wdone      (i_wdone)
  );

  // ===========================================================================
  // Open bursts at the ports
  // ===========================================================================

  // A read is open from its AR handshake to its last R beat, a write from its
  // AW handshake to its B. The counts wrap like the port's own counters.
  logic [COUNT_W-1:0] rd_open_r;
  logic [COUNT_W-1:0] wr_open_r;
  logic               ar_take;
  logic               r_last_take;
  logic               aw_take;
  logic               b_take;

  assign ar_take     = i_arvalid && arready;
  assign r_last_take = rvalid && i_rready && rlast;
  assign aw_take     = i_awvalid && awready;
  assign b_take      = bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
    end else begin
      rd_open_r <= rd_open_r + COUNT_W'(ar_take) - COUNT_W'(r_last_take);
      wr_open_r <= wr_open_r + COUNT_W'(aw_take) - COUNT_W'(b_take);
    end
  end

  // Bursts that the write side holds: valid entries of its order table and a
  // loaded B
  logic [COUNT_W-1:0] wr_held;

  always_comb begin
    wr_held = COUNT_W'(u_dut.u_write.b_valid_r);
    for (int e = 0; e < BURSTS; e++) begin
      wr_held += COUNT_W'(u_dut.u_write.u_order.valid_r[e]);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The streams return one credit for each request in the next cycle
  logic [NUM_SLICES-1:0] credit_due_r;
  logic [           7:0] cycle_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      credit_due_r[s] <= i_rst_n && req_valid && (req_slice == 1'(s));
    end
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 8'd1;
    end
  end

  // Reset in the first cycle only
  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    if (STREAM == STREAM_BOTH) begin
      assume (i_init_done && !i_rready && !i_bready);
      assume ((i_req_credit == credit_due_r) && (i_rbeat_valid == '0) && (i_wdone_valid == '0));
      assume (i_arvalid && (i_arlen == '0) && (i_arburst == BURST_INCR) && (i_araddr == '0));
      assume (i_awvalid && (i_awlen == '0) && (i_awburst == BURST_INCR) && (i_awaddr == '0));
      assume (i_wvalid && i_wlast && (i_wstrb == '1));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      // no AR or AW taken while the limit of its direction is open
      if (rd_open_r >= COUNT_W'(HOST_RD_OUT)) begin
        assert (!arready);
      end
      if (wr_open_r >= COUNT_W'(HOST_WR_OUT)) begin
        assert (!awready);
      end

      // the port's own counters follow the open bursts
      assert (u_dut.u_read.count_r == rd_open_r);
      assert (u_dut.u_write.count_r == wr_open_r);

      // No B while no write is open, from the bursts the write side holds.
      // The stream task leaves it out, because the induction proves it.
      if (STREAM == STREAM_FREE) begin
        if (bvalid) begin
          assert (wr_open_r != '0);
        end
        assert (wr_held == wr_open_r);
      end

      // the stream fills both directions and is then held off
      if ((STREAM == STREAM_BOTH) && (int'(cycle_r) >= FULL_CYCLE)) begin
        assert ((rd_open_r == COUNT_W'(HOST_RD_OUT)) && !arready);
        assert ((wr_open_r == COUNT_W'(HOST_WR_OUT)) && !awready);
      end
    end
  end

endmodule
