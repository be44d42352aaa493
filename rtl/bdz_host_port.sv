// =============================================================================
// bdz_host_port.sv : AXI4 host port, sector split and responses
// =============================================================================

module bdz_host_port
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI write address
    input  logic               i_awvalid,
    output logic               o_awready,
    input  logic [   ID_W-1:0] i_awid,
    input  logic [ ADDR_W-1:0] i_awaddr,
    input  logic [  LEN_W-1:0] i_awlen,
    input  logic [        2:0] i_awsize,
    input  logic [        1:0] i_awburst,
    input  logic               i_awlock,
    input  logic [CACHE_W-1:0] i_awcache,
    input  logic [ PART_W-1:0] i_awuser,

    // AXI write data
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [STRB_W-1:0] i_wstrb,
    input  logic              i_wlast,

    // AXI write response
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    // AXI read address
    input  logic               i_arvalid,
    output logic               o_arready,
    input  logic [   ID_W-1:0] i_arid,
    input  logic [ ADDR_W-1:0] i_araddr,
    input  logic [  LEN_W-1:0] i_arlen,
    input  logic [        2:0] i_arsize,
    input  logic [        1:0] i_arburst,
    input  logic               i_arlock,
    input  logic [CACHE_W-1:0] i_arcache,
    input  logic [ PART_W-1:0] i_aruser,

    // AXI read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // sector requests to the router, one queue credit per slice
    output logic                      o_req_valid,
    input  logic  [   NUM_SLICES-1:0] i_req_credit,
    output logic                      o_req_slice,
    output sreq_t                     o_req,
    output logic  [  SECTOR_BITS-1:0] o_req_data,
    output logic  [SECTOR_STRB_W-1:0] o_req_strb,

    // first sector of an accepted read burst, a power-down exit hint
    output logic               o_hint_valid,
    output logic [SADDR_W-1:0] o_hint_saddr,

    // read beats into the return buffer, two per cycle, never refused
    input logic   [1:0] i_rbeat_valid,
    input rbeat_t [1:0] i_rbeat,

    // write sectors past lookup, one lane per slice
    input logic   [NUM_SLICES-1:0] i_wdone_valid,
    input wdone_t [NUM_SLICES-1:0] i_wdone
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int CREDIT_W = $clog2(REQ_CREDITS + 1);

  logic                                    run_r;
  logic                                    rd_valid;
  sreq_t                                   rd_req;
  logic                                    rd_slice;
  logic                                    rd_valid_nxt;
  logic                                    rd_slice_nxt;
  logic                                    rd_ok_nxt;
  sreq_t                                   rd_req_nxt;
  sreq_t                                   wr_req_nxt;
  sreq_t                                   req_r;
  logic                                    wr_valid;
  sreq_t                                   wr_req;
  logic                                    wr_slice;
  logic                                    wr_valid_nxt;
  logic                                    wr_slice_nxt;
  logic                                    wr_ok_nxt;
  logic  [  SECTOR_BITS-1:0]               wr_data;
  logic  [SECTOR_STRB_W-1:0]               wr_strb;
  logic                                    pick_write_r;
  logic                                    pick_write_nxt;
  logic                                    prefer_write_r;
  logic                                    prefer_write_nxt;
  logic                                    take_r;
  logic                                    take_slice_r;
  logic                                    send_read_r;
  logic                                    send_write_r;
  logic  [   NUM_SLICES-1:0][CREDIT_W-1:0] credit_r;
  logic  [   NUM_SLICES-1:0][CREDIT_W-1:0] credit_nxt;

  // Transfers start one cycle after the slices report their tags written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= i_init_done;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  bdz_host_read u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run_r),
      .i_arvalid       (i_arvalid),
      .o_arready       (o_arready),
      .i_arid          (i_arid),
      .i_araddr        (i_araddr),
      .i_arlen         (i_arlen),
      .i_arsize        (i_arsize),
      .i_arburst       (i_arburst),
      .i_aralloc       (i_arcache[2]),
      .i_aruser        (i_aruser),
      .o_rvalid        (o_rvalid),
      .i_rready        (i_rready),
      .o_rid           (o_rid),
      .o_rdata         (o_rdata),
      .o_rresp         (o_rresp),
      .o_rlast         (o_rlast),
      .o_lane_valid    (rd_valid),
      .o_lane_req      (rd_req),
      .o_lane_slice    (rd_slice),
      .i_lane_take     (take_r && !pick_write_r),
      .o_lane_valid_nxt(rd_valid_nxt),
      .o_lane_slice_nxt(rd_slice_nxt),
      .o_lane_req_nxt  (rd_req_nxt),
      .i_rbeat_valid   (i_rbeat_valid),
      .i_rbeat         (i_rbeat)
  );

  // ===========================================================================
  // Writes
  // ===========================================================================

  bdz_host_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run_r),
      .i_awvalid       (i_awvalid),
      .o_awready       (o_awready),
      .i_awid          (i_awid),
      .i_awaddr        (i_awaddr),
      .i_awlen         (i_awlen),
      .i_awsize        (i_awsize),
      .i_awburst       (i_awburst),
      .i_awalloc       (i_awcache[3]),
      .i_awuser        (i_awuser),
      .i_wvalid        (i_wvalid),
      .o_wready        (o_wready),
      .i_wdata         (i_wdata),
      .i_wstrb         (i_wstrb),
      .i_wlast         (i_wlast),
      .o_bvalid        (o_bvalid),
      .i_bready        (i_bready),
      .o_bid           (o_bid),
      .o_bresp         (o_bresp),
      .o_lane_valid    (wr_valid),
      .o_lane_req      (wr_req),
      .o_lane_data     (wr_data),
      .o_lane_strb     (wr_strb),
      .o_lane_slice    (wr_slice),
      .i_lane_take     (take_r && pick_write_r),
      .o_lane_valid_nxt(wr_valid_nxt),
      .o_lane_slice_nxt(wr_slice_nxt),
      .o_lane_req_nxt  (wr_req_nxt),
      .i_wdone_valid   (i_wdone_valid),
      .i_wdone         (i_wdone)
  );

  // ===========================================================================
  // Request lane
  // ===========================================================================

  // A request goes only against a credit of its slice's router queue, and
  // the router takes every request it is sent. Reads and writes alternate
  // when both can go. The choice is made a cycle ahead from the next state,
  // so the request leaves flops and a one-level select.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      credit_nxt[s] = credit_r[s] + CREDIT_W'(i_req_credit[s]) -
                      CREDIT_W'(take_r && (take_slice_r == 1'(s)));
    end
  end

  assign prefer_write_nxt = take_r ? !pick_write_r : prefer_write_r;
  assign rd_ok_nxt        = rd_valid_nxt && (credit_nxt[rd_slice_nxt] != '0);
  assign wr_ok_nxt        = wr_valid_nxt && (credit_nxt[wr_slice_nxt] != '0);
  assign pick_write_nxt   = (rd_ok_nxt && wr_ok_nxt) ? prefer_write_nxt : wr_ok_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r         <= 1'b0;
      pick_write_r   <= 1'b0;
      take_slice_r   <= 1'b0;
      send_read_r    <= 1'b0;
      send_write_r   <= 1'b0;
      req_r          <= '0;
      prefer_write_r <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) credit_r[s] <= CREDIT_W'(REQ_CREDITS);
    end else begin
      take_r         <= rd_ok_nxt || wr_ok_nxt;
      pick_write_r   <= pick_write_nxt;
      take_slice_r   <= pick_write_nxt ? wr_slice_nxt : rd_slice_nxt;
      send_read_r    <= rd_ok_nxt && !pick_write_nxt;
      send_write_r   <= pick_write_nxt;
      req_r          <= pick_write_nxt ? wr_req_nxt : (rd_ok_nxt ? rd_req_nxt : '0);
      prefer_write_r <= prefer_write_nxt;
      credit_r       <= credit_nxt;
    end
  end

  assign o_req_valid  = take_r;
  assign o_req_slice  = take_slice_r;

  // A read's channel is told in its AR cycle, ahead of the request itself.
  assign o_hint_valid = i_arvalid && o_arready;
  assign o_hint_saddr = i_araddr[ADDR_W-1:6];
  assign o_req        = req_r;
  assign o_req_data   = send_write_r ? wr_data : '0;
  assign o_req_strb   = send_write_r ? wr_strb : '0;

  // Exclusive accesses are performed as normal ones and answered OKAY, and
  // only the allocate bit of AxCACHE matters to the cache.
  logic unused_attr;
  assign unused_attr = ^{i_awlock, i_arlock, i_awcache[2:0], i_arcache[3], i_arcache[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_credit_check
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[s] <= CREDIT_W'(REQ_CREDITS));
  end

  // the choice made a cycle ahead is the one the current state gives
  a_take_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r == ((rd_valid && (credit_r[rd_slice] != '0)) ||
               (wr_valid && (credit_r[wr_slice] != '0))));

  a_pick_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r |-> (pick_write_r ? (wr_valid && (credit_r[wr_slice] != '0)) &&
                             (prefer_write_r || !rd_valid || (credit_r[rd_slice] == '0)) :
                             (rd_valid && (credit_r[rd_slice] != '0)) &&
                             (!prefer_write_r || !wr_valid || (credit_r[wr_slice] == '0))));

  a_req_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r == (({$bits(
      sreq_t
  ) {send_read_r}} & rd_req) | ({$bits(
      sreq_t
  ) {send_write_r}} & wr_req)));

  a_send_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (send_read_r == (take_r && !pick_write_r)) && (send_write_r == (take_r && pick_write_r)));

  a_req_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (take_slice_r == slice_of(
      sb_of(o_req.saddr)
  )));

  a_aw_stable_in :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_awvalid && !o_awready) |=> i_awvalid);

  a_ar_stable_in :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_arvalid && !o_arready) |=> i_arvalid);

  // The outputs are defined from the first edge that samples reset low, so
  // each attempt starts at such an edge and checks the following one.
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) (!i_rst_n ##1 !i_rst_n) |->
      !(o_arready || o_awready || o_wready || o_rvalid || o_bvalid || o_req_valid));
`endif

endmodule
