// =============================================================================
// bdz_far_mgr_props.sv : far manager ID and sector-order properties
// =============================================================================

module bdz_far_mgr_props
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
#(
    // follow the sector of recent reads instead of i_watch
    parameter bit ROLL_WATCH = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // far request queue and eviction bursts
    input logic      [1:0] i_farq_valid,
    input farq_t     [1:0] i_farq,
    input logic            i_evb_valid,
    input ev_burst_t       i_evb,
    input logic            o_evb_take,

    // AXI4 manager
    input logic                o_far_arvalid,
    input logic                i_far_arready,
    input logic [FAR_ID_W-1:0] o_far_arid,
    input logic [  ADDR_W-1:0] o_far_araddr,
    input logic                i_far_rvalid,
    input logic                o_far_rready,
    input logic [FAR_ID_W-1:0] i_far_rid,
    input logic                o_far_awvalid,
    input logic                i_far_awready,
    input logic [FAR_ID_W-1:0] o_far_awid,
    input logic [  ADDR_W-1:0] o_far_awaddr,
    input logic [   LEN_W-1:0] o_far_awlen,
    input logic                o_far_wvalid,
    input logic                i_far_wready,
    input logic                o_far_wlast,
    input logic                i_far_bvalid,
    input logic                o_far_bready,
    input logic [FAR_ID_W-1:0] i_far_bid,

    // watched sector
    input logic [SADDR_W-1:0] i_watch,

    // bookkeeping for the proof harness
    output logic [FAR_RD_OUT-1:0] o_rd_open,
    output logic [FAR_RD_OUT-1:0] o_rd_second,
    output logic [FAR_WR_OUT-1:0] o_aw_open,
    output logic [FAR_WR_OUT-1:0] o_w_done,
    output logic                  o_watch_read_push,
    output logic                  o_watch_write_busy,
    output logic [SADDR_W-1:0]    o_watch
);

  localparam int COUNT_W = 7;
  localparam int WQ_W = $clog2(FAR_WR_OUT);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic                ar_take;
  logic                r_take;
  logic                aw_take;
  logic                w_take;
  logic                b_take;
  logic [SADDR_W-1:0]  ar_saddr;
  logic [SADDR_W-1:0]  aw_saddr;
  logic [LEN_W-1:0]    aw_sectors;
  logic [SADDR_W-1:0]  watch;
  logic                aw_watch;
  logic                push_read_watch;
  logic                push_write_watch;
  logic                read_push;
  logic [SADDR_W-1:0]  read_push_saddr;

  assign ar_take  = o_far_arvalid && i_far_arready;
  assign r_take   = i_far_rvalid && o_far_rready;
  assign aw_take  = o_far_awvalid && i_far_awready;
  assign w_take   = o_far_wvalid && i_far_wready;
  assign b_take   = i_far_bvalid && o_far_bready;
  assign ar_saddr = o_far_araddr[ADDR_W-1:6];
  assign aw_saddr = o_far_awaddr[ADDR_W-1:6];
  assign aw_sectors = (o_far_awlen + LEN_W'(1)) >> 1;
  assign aw_watch = (watch >= aw_saddr) && (watch < aw_saddr + SADDR_W'(aw_sectors));

  assign read_push = (i_farq_valid[0] && (i_farq[0].kind != FAR_AROUND)) || i_farq_valid[1];
  assign read_push_saddr = (i_farq_valid[0] && (i_farq[0].kind != FAR_AROUND)) ?
      i_farq[0].saddr : i_farq[1].saddr;

  assign push_read_watch =
      (i_farq_valid[0] && (i_farq[0].kind != FAR_AROUND) && (i_farq[0].saddr == watch)) ||
      (i_farq_valid[1] && (i_farq[1].saddr == watch));

  logic [1:0] write_enter;

  assign write_enter[0] =
      i_farq_valid[0] && (i_farq[0].kind == FAR_AROUND) && (i_farq[0].saddr == watch);
  assign write_enter[1] =
      o_evb_take && (i_evb.sb == sb_of(watch)) && (sector_of(watch) >= i_evb.first) &&
      ({1'b0, sector_of(watch)} < {1'b0, i_evb.first} + (SECTOR_IDX_W + 1)'(i_evb.count));
  assign push_write_watch = write_enter != '0;

  // ===========================================================================
  // Open reads
  // ===========================================================================

  logic [FAR_RD_OUT-1:0] rd_open_r;
  logic [FAR_RD_OUT-1:0] rd_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r   <= '0;
      rd_second_r <= '0;
    end else begin
      if (r_take) begin
        rd_second_r[i_far_rid] <= !rd_second_r[i_far_rid];
        if (rd_second_r[i_far_rid]) rd_open_r[i_far_rid] <= 1'b0;
      end
      if (ar_take) begin
        rd_open_r[o_far_arid]   <= 1'b1;
        rd_second_r[o_far_arid] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Open writes and W order
  // ===========================================================================

  logic [FAR_WR_OUT-1:0]           aw_open_r;
  logic [FAR_WR_OUT-1:0]           w_done_r;
  logic [FAR_WR_OUT-1:0][WQ_W-1:0] wq_r;
  logic [WQ_W-1:0]                 wq_rd_r;
  logic [WQ_W-1:0]                 wq_wr_r;
  logic [WQ_W:0]                   wq_count_r;
  logic [WQ_W-1:0]                 w_owner;

  assign w_owner = (wq_count_r == '0) ? WQ_W'(o_far_awid) : wq_r[wq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r  <= '0;
      w_done_r   <= '0;
      wq_rd_r    <= '0;
      wq_wr_r    <= '0;
      wq_count_r <= '0;
    end else begin
      if (b_take) begin
        aw_open_r[WQ_W'(i_far_bid)] <= 1'b0;
        w_done_r[WQ_W'(i_far_bid)]  <= 1'b0;
      end
      if (aw_take) begin
        aw_open_r[WQ_W'(o_far_awid)] <= 1'b1;
        wq_r[wq_wr_r]                <= WQ_W'(o_far_awid);
        wq_wr_r                      <= wq_wr_r + 1'b1;
      end
      if (w_take && o_far_wlast) begin
        w_done_r[w_owner] <= 1'b1;
        wq_rd_r           <= wq_rd_r + 1'b1;
      end
      wq_count_r <= wq_count_r + (WQ_W + 1)'(aw_take) - (WQ_W + 1)'(w_take && o_far_wlast);
    end
  end

  // ===========================================================================
  // Watched sector
  // ===========================================================================

  // Reads of the sector queued but not yet issued, issued and open, and the
  // writes of it that have entered and not yet been acknowledged
  logic [   COUNT_W-1:0] rd_queued_r;
  logic [FAR_RD_OUT-1:0] rd_watch_r;
  logic [   COUNT_W-1:0] wr_queued_r;
  logic [FAR_WR_OUT-1:0] wr_watch_r;
  logic                  read_busy;
  logic                  write_busy;
  logic [   SADDR_W-1:0] watch_r;

  assign read_busy  = (rd_queued_r != '0) || (rd_watch_r != '0);
  assign write_busy = (wr_queued_r != '0) || (wr_watch_r != '0) || push_write_watch;

  // In simulation the watch moves to a newly queued read whenever the
  // watched sector has nothing open
  logic               roll;
  logic [COUNT_W-1:0] roll_count;

  assign roll = ROLL_WATCH && !read_busy && !write_busy && read_push && !push_read_watch;
  assign roll_count =
      COUNT_W'(i_farq_valid[0] && (i_farq[0].kind != FAR_AROUND) &&
               (i_farq[0].saddr == read_push_saddr)) +
      COUNT_W'(i_farq_valid[1] && (i_farq[1].saddr == read_push_saddr));

  if (ROLL_WATCH) begin : g_roll
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        watch_r <= '0;
      end else if (roll) begin
        watch_r <= read_push_saddr;
      end
    end
    assign watch = watch_r;
  end else begin : g_fixed
    assign watch_r = i_watch;
    assign watch   = i_watch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_queued_r <= '0;
      rd_watch_r  <= '0;
      wr_queued_r <= '0;
      wr_watch_r  <= '0;
    end else begin
      if (roll) begin
        rd_queued_r <= roll_count;
      end else begin
        rd_queued_r <= rd_queued_r +
            COUNT_W'(i_farq_valid[0] && (i_farq[0].kind != FAR_AROUND) &&
                     (i_farq[0].saddr == watch)) +
            COUNT_W'(i_farq_valid[1] && (i_farq[1].saddr == watch)) -
            COUNT_W'(ar_take && (ar_saddr == watch));
      end
      if (r_take && rd_second_r[i_far_rid]) rd_watch_r[i_far_rid] <= 1'b0;
      if (ar_take) rd_watch_r[o_far_arid] <= ar_saddr == watch;

      // A failed fill goes around with no entry here, so the count stops at zero
      if ((wr_queued_r + COUNT_W'(write_enter[0]) + COUNT_W'(write_enter[1])) != '0) begin
        wr_queued_r <= wr_queued_r + COUNT_W'(write_enter[0]) + COUNT_W'(write_enter[1]) -
            COUNT_W'(aw_take && aw_watch);
      end
      if (b_take) wr_watch_r[WQ_W'(i_far_bid)] <= 1'b0;
      if (aw_take) wr_watch_r[WQ_W'(o_far_awid)] <= aw_watch;
    end
  end

  assign o_rd_open          = rd_open_r;
  assign o_rd_second        = rd_second_r;
  assign o_aw_open          = aw_open_r;
  assign o_w_done           = w_done_r;
  assign o_watch_read_push  = push_read_watch;
  assign o_watch_write_busy = write_busy;
  assign o_watch            = watch;

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic arid_free;
  logic awid_free;

  assign arid_free      = !o_far_arvalid || !rd_open_r[o_far_arid];
  assign awid_free      = !o_far_awvalid || (o_far_awid < FAR_ID_W'(FAR_WR_OUT) &&
                                             !aw_open_r[WQ_W'(o_far_awid)]);

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (arid_free);
      assert (awid_free);
    end
  end
`else
  a_far_arid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_far_arvalid |-> !rd_open_r[o_far_arid]);

  a_far_awid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_far_awvalid |-> (o_far_awid < FAR_ID_W'(FAR_WR_OUT)) && !aw_open_r[WQ_W'(o_far_awid)]);

  a_far_aw_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_awvalid && aw_watch) |-> !read_busy);

  // activity counts, printed so that a run that checked nothing is seen
  int unsigned held_writes = 0;
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (write_busy && read_busy) held_writes <= held_writes + 1;
      if (ar_take) ar_count <= ar_count + 1;
      if (aw_take) aw_count <= aw_count + 1;
    end
  end

  final $display("%m: %0d AR and %0d AW checked, %0d cycles of a write waiting behind a read",
                 ar_count, aw_count, held_writes);

  // The hazard table keeps reads of a sector out while a write of it is in
  // flight, which the proof assumes.
  a_far_read_not_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_read_watch |-> !write_busy);
`endif

endmodule
