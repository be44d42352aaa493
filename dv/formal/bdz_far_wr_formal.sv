// =============================================================================
// bdz_far_wr_formal.sv : far write ordering proof harness
// =============================================================================

module bdz_far_wr_formal
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int RD_N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // write sources
    input logic                                  i_ev_valid,
    input ev_burst_t                             i_ev,
    input logic                                  i_da_valid,
    input logic [      SADDR_W-1:0]              i_da_saddr,
    input logic [    BURST_N_W-1:0]              i_da_count,
    input logic [FAR_BURST_MAX-1:0][WSLOT_W-1:0] i_da_wslot,
    input logic                                  i_fa_valid,
    input logic [      SADDR_W-1:0]              i_fa_saddr,
    input logic [      WSLOT_W-1:0]              i_fa_wslot,

    // far reads queued or outstanding
    input logic [RD_N-1:0]              i_rd_valid,
    input logic [RD_N-1:0][SADDR_W-1:0] i_rd_saddr,

    // buffers
    input logic                       i_wbuf_gnt,
    input logic [  SECTOR_BITS-1:0]   i_wbuf_data,
    input logic [SECTOR_STRB_W-1:0]   i_wbuf_strb,
    input logic [       DATA_W-1:0]   i_evbuf_rdata,
    input logic [EV_RING*BEATS-1:0]   i_ev_poison,

    // far memory
    input logic                i_far_awready,
    input logic                i_far_wready,
    input logic                i_far_bvalid,
    input logic [FAR_ID_W-1:0] i_far_bid,
    input logic [         1:0] i_far_bresp,

    // watched sector, held constant
    input logic [SADDR_W-1:0] i_watch
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                    ev_take;
  logic                    da_take;
  logic                    fa_take;
  logic                    wbuf_req;
  logic [ WSLOT_W-1:0]     wbuf_slot;
  logic                    evbuf_re;
  logic [  RING_W:0]       evbuf_raddr;
  logic                    ev_free_valid;
  logic [RING_W-1:0]       ev_free_slot;
  logic                    ev_ack_valid;
  logic [EV_TRACK_W-1:0]   ev_ack_desc;
  logic [ BURST_N_W-1:0]   ev_ack_count;
  logic [    WSLOTS-1:0]   rel_mask;
  logic                    far_awvalid;
  logic [  FAR_ID_W-1:0]   far_awid;
  logic [    ADDR_W-1:0]   far_awaddr;
  logic [     LEN_W-1:0]   far_awlen;
  logic [           2:0]   far_awsize;
  logic [           1:0]   far_awburst;
  logic                    far_wvalid;
  logic [    DATA_W-1:0]   far_wdata;
  logic [    STRB_W-1:0]   far_wstrb;
  logic                    far_wlast;
  logic                    far_wuser;
  logic                    far_bready;
  logic                    wid_scarce;
  logic                    event_wr;
  err_event_t              err;

  bdz_far_wr #(
      .RD_N(RD_N)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ev_valid     (i_ev_valid),
      .i_ev           (i_ev),
      .o_ev_take      (ev_take),
      .i_da_valid     (i_da_valid),
      .i_da_saddr     (i_da_saddr),
      .i_da_count     (i_da_count),
      .i_da_wslot     (i_da_wslot),
      .o_da_take      (da_take),
      .i_fa_valid     (i_fa_valid),
      .i_fa_saddr     (i_fa_saddr),
      .i_fa_wslot     (i_fa_wslot),
      .o_fa_take      (fa_take),
      .i_rd_valid     (i_rd_valid),
      .i_rd_saddr     (i_rd_saddr),
      .o_wbuf_req     (wbuf_req),
      .o_wbuf_slot    (wbuf_slot),
      .i_wbuf_gnt     (i_wbuf_gnt),
      .i_wbuf_data    (i_wbuf_data),
      .i_wbuf_strb    (i_wbuf_strb),
      .o_evbuf_re     (evbuf_re),
      .o_evbuf_raddr  (evbuf_raddr),
      .i_evbuf_rdata  (i_evbuf_rdata),
      .i_ev_poison    (i_ev_poison),
      .o_ev_free_valid(ev_free_valid),
      .o_ev_free_slot (ev_free_slot),
      .o_ev_ack_valid (ev_ack_valid),
      .o_ev_ack_desc  (ev_ack_desc),
      .o_ev_ack_count (ev_ack_count),
      .o_rel_mask     (rel_mask),
      .o_far_awvalid  (far_awvalid),
      .i_far_awready  (i_far_awready),
      .o_far_awid     (far_awid),
      .o_far_awaddr   (far_awaddr),
      .o_far_awlen    (far_awlen),
      .o_far_awsize   (far_awsize),
      .o_far_awburst  (far_awburst),
      .o_far_wvalid   (far_wvalid),
      .i_far_wready   (i_far_wready),
      .o_far_wdata    (far_wdata),
      .o_far_wstrb    (far_wstrb),
      .o_far_wlast    (far_wlast),
      .o_far_wuser    (far_wuser),
      .i_far_bvalid   (i_far_bvalid),
      .o_far_bready   (far_bready),
      .i_far_bid      (i_far_bid),
      .i_far_bresp    (i_far_bresp),
      .o_wid_scarce   (wid_scarce),
      .o_event_wr     (event_wr),
      .o_err          (err)
  );

  bdz_far_wr_props #(
      .RD_N(RD_N)
  ) u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (i_rd_valid),
      .i_rd_saddr   (i_rd_saddr),
      .o_far_awvalid(far_awvalid),
      .i_far_awready(i_far_awready),
      .o_far_awid   (far_awid),
      .o_far_awaddr (far_awaddr),
      .o_far_awlen  (far_awlen),
      .i_far_bvalid (i_far_bvalid),
      .o_far_bready (far_bready),
      .i_far_bid    (i_far_bid),
      .i_watch      (i_watch)
  );

  // ===========================================================================
  // Watched sector
  // ===========================================================================

  localparam int WID_W = $clog2(FAR_WR_OUT);

  logic                  past_valid = 1'b0;
  logic [ SADDR_W-1:0]   watch_r;
  logic [         2:0]   enter_watch;
  logic                  aw_watch;
  logic                  read_watch;
  logic                  read_watch_r;
  logic [         2:0]   entered_r;
  logic [FAR_WR_OUT-1:0] open_watch_r;
  logic                  write_busy;

  function automatic logic covers(input logic [SADDR_W-1:0] first, input int count,
                                  input logic [SADDR_W-1:0] saddr);
    return (saddr >= first) && (saddr < first + SADDR_W'(count));
  endfunction

  assign enter_watch[0] = ev_take && covers({i_ev.sb, i_ev.first}, int'(i_ev.count), i_watch);
  assign enter_watch[1] = da_take && covers(i_da_saddr, int'(i_da_count), i_watch);
  assign enter_watch[2] = fa_take && (i_fa_saddr == i_watch);
  assign aw_watch = far_awvalid && i_far_awready &&
                    covers(far_awaddr[ADDR_W-1:6], int'((far_awlen + 1'b1) >> 1), i_watch);
  assign write_busy = (entered_r != '0) || (open_watch_r != '0) || (enter_watch != '0);

  always_comb begin
    read_watch = 1'b0;
    for (int r = 0; r < RD_N; r++) read_watch |= i_rd_valid[r] && (i_rd_saddr[r] == i_watch);
  end

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    watch_r    <= i_watch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r    <= '0;
      open_watch_r <= '0;
      read_watch_r <= 1'b0;
    end else begin
      entered_r    <= entered_r + 3'(enter_watch[0]) + 3'(enter_watch[1]) + 3'(enter_watch[2]) -
                      3'(aw_watch);
      read_watch_r <= read_watch;
      if (i_far_bvalid && far_bready) open_watch_r[WID_W'(i_far_bid)] <= 1'b0;
      if (aw_watch) open_watch_r[WID_W'(far_awid)] <= 1'b1;
    end
  end

  // ===========================================================================
  // Far manager and far memory behaviour
  // ===========================================================================

  ev_burst_t ev_r;
  logic      ev_wait_r;
  logic [FAR_WR_OUT-1:0] w_done_r;
  logic [FAR_WR_OUT-1:0] aw_open_r;
  logic [FAR_WR_OUT-1:0][WID_W-1:0] wq_r;
  logic [WID_W-1:0] wq_rd_r;
  logic [WID_W-1:0] wq_wr_r;
  logic [WID_W:0]   wq_count_r;
  logic [WID_W-1:0] w_owner;

  assign w_owner = (wq_count_r == '0) ? WID_W'(far_awid) : wq_r[wq_rd_r];

  always_ff @(posedge i_clk) begin
    ev_r <= i_ev;
    if (!i_rst_n) begin
      ev_wait_r  <= 1'b0;
      aw_open_r  <= '0;
      w_done_r   <= '0;
      wq_rd_r    <= '0;
      wq_wr_r    <= '0;
      wq_count_r <= '0;
    end else begin
      ev_wait_r <= i_ev_valid && !ev_take;
      if (i_far_bvalid && far_bready) begin
        aw_open_r[WID_W'(i_far_bid)] <= 1'b0;
        w_done_r[WID_W'(i_far_bid)]  <= 1'b0;
      end
      if (far_awvalid && i_far_awready) begin
        aw_open_r[WID_W'(far_awid)] <= 1'b1;
        wq_r[wq_wr_r]               <= WID_W'(far_awid);
        wq_wr_r                     <= wq_wr_r + 1'b1;
      end
      if (far_wvalid && i_far_wready && far_wlast) begin
        w_done_r[w_owner] <= 1'b1;
        wq_rd_r           <= wq_rd_r + 1'b1;
      end
      wq_count_r <= wq_count_r + (WID_W + 1)'(far_awvalid && i_far_awready) -
                    (WID_W + 1)'(far_wvalid && i_far_wready && far_wlast);
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end

    // bursts of one to four sectors inside a superblock, near the watch
    assume (i_watch[SADDR_W-1:3] == '0);
    assume (!i_ev_valid || ((i_ev.sb == '0) && (i_ev.count != '0) &&
                            (i_ev.count <= BURST_N_W'(FAR_BURST_MAX)) &&
                            ((32'(i_ev.first) + 32'(i_ev.count)) <= SECTORS)));
    assume (!i_da_valid || ((i_da_saddr[SADDR_W-1:3] == '0) && (i_da_count != '0) &&
                            (i_da_count <= BURST_N_W'(FAR_BURST_MAX)) &&
                            ((32'(sector_of(i_da_saddr)) + 32'(i_da_count)) <= SECTORS)));
    assume (!i_fa_valid || (i_fa_saddr[SADDR_W-1:3] == '0));
    for (int r = 0; r < RD_N; r++) assume (i_rd_saddr[r][SADDR_W-1:3] == '0);
    if (ev_wait_r) assume (i_ev_valid && (i_ev == ev_r));
    assume (!i_wbuf_gnt || wbuf_req);

    // B only for an open ID whose W beats are all sent
    assume (!i_far_bvalid || ((i_far_bid < FAR_ID_W'(FAR_WR_OUT)) &&
                              aw_open_r[WID_W'(i_far_bid)] && w_done_r[WID_W'(i_far_bid)]));

    // a read of the watched sector does not appear while a write of it is
    // in flight, because the hazard table or the owner holds it
    assume (!(read_watch && !read_watch_r && write_busy));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      if (write_busy && read_watch) held_r <= 1'b1;
    end
  end

  always_comb begin
    if (past_valid && i_rst_n) begin
      cover (held_r && aw_watch);
    end
  end

endmodule
