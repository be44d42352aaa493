// =============================================================================
// bdz_far_mgr_formal.sv : far manager ID and ordering proof harness
// =============================================================================

module bdz_far_mgr_formal
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // far request queue and completions
    input logic      [           1:0] i_farq_valid,
    input farq_t     [           1:0] i_farq,
    input logic                       i_errrsp_credit,
    input logic      [MT_ENTRIES-1:0] i_row_ready,
    input logic      [CH_PER_SLICE-1:0] i_fill_take,
    input logic                       i_errdone_take,
    input logic                       i_fr_ready,
    input logic                       i_wbuf_gnt,
    input logic      [SECTOR_BITS-1:0] i_wbuf_data,
    input logic      [SECTOR_STRB_W-1:0] i_wbuf_strb,
    input logic                       i_evb_valid,
    input ev_burst_t                  i_evb,
    input logic      [DATA_W-1:0]     i_evbuf_rdata,
    input logic      [EV_RING*BEATS-1:0] i_ev_poison,

    // far memory
    input logic                i_far_awready,
    input logic                i_far_wready,
    input logic                i_far_bvalid,
    input logic [FAR_ID_W-1:0] i_far_bid,
    input logic [         1:0] i_far_bresp,
    input logic                i_far_arready,
    input logic                i_far_rvalid,
    input logic [FAR_ID_W-1:0] i_far_rid,
    input logic [  DATA_W-1:0] i_far_rdata,
    input logic [         1:0] i_far_rresp,
    input logic                i_far_rlast,
    input logic                i_far_ruser,

    // watched sector, held constant
    input logic [SADDR_W-1:0] i_watch
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                            farq_pf_space;
  logic                            farq_pop;
  logic       [CH_PER_SLICE-1:0]   fill_cand_valid;
  fill_cand_t [CH_PER_SLICE-1:0]   fill_cand;
  logic                            errdone_valid;
  mt_done_t                        errdone;
  logic                            fill_we;
  logic       [FILL_W-1:0]         fill_wslot;
  logic                            fill_wbeat;
  logic       [DATA_W-1:0]         fill_wdata;
  logic                            fr_valid;
  far_rsp_t                        fr;
  logic                            wbuf_req;
  logic       [WSLOT_W-1:0]        wbuf_slot;
  logic                            evb_take;
  logic                            evbuf_re;
  logic       [RING_W:0]           evbuf_raddr;
  logic                            ev_free_valid;
  logic       [RING_W-1:0]         ev_free_slot;
  logic                            ev_ack_valid;
  logic       [EV_TRACK_W-1:0]     ev_ack_desc;
  logic       [BURST_N_W-1:0]      ev_ack_count;
  logic       [WSLOTS-1:0]         rel_mask;
  logic                            far_awvalid;
  logic       [FAR_ID_W-1:0]       far_awid;
  logic       [ADDR_W-1:0]         far_awaddr;
  logic       [LEN_W-1:0]          far_awlen;
  logic       [2:0]                far_awsize;
  logic       [1:0]                far_awburst;
  logic                            far_wvalid;
  logic       [DATA_W-1:0]         far_wdata;
  logic       [STRB_W-1:0]         far_wstrb;
  logic                            far_wlast;
  logic                            far_wuser;
  logic                            far_bready;
  logic                            far_arvalid;
  logic       [FAR_ID_W-1:0]       far_arid;
  logic       [ADDR_W-1:0]         far_araddr;
  logic       [LEN_W-1:0]          far_arlen;
  logic       [2:0]                far_arsize;
  logic       [1:0]                far_arburst;
  logic                            far_rready;
  slice_event_t                    event_out;
  err_event_t                      err_rd;
  err_event_t                      err_wr;

  bdz_far_mgr u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_farq_valid     (i_farq_valid),
      .i_farq           (i_farq),
      .o_farq_pf_space  (farq_pf_space),
      .o_farq_pop       (farq_pop),
      .i_errrsp_credit  (i_errrsp_credit),
      .i_row_ready      (i_row_ready),
      .o_fill_cand_valid(fill_cand_valid),
      .o_fill_cand      (fill_cand),
      .i_fill_take      (i_fill_take),
      .o_errdone_valid  (errdone_valid),
      .o_errdone        (errdone),
      .i_errdone_take   (i_errdone_take),
      .o_fill_we        (fill_we),
      .o_fill_wslot     (fill_wslot),
      .o_fill_wbeat     (fill_wbeat),
      .o_fill_wdata     (fill_wdata),
      .o_fr_valid       (fr_valid),
      .i_fr_ready       (i_fr_ready),
      .o_fr             (fr),
      .o_wbuf_req       (wbuf_req),
      .o_wbuf_slot      (wbuf_slot),
      .i_wbuf_gnt       (i_wbuf_gnt),
      .i_wbuf_data      (i_wbuf_data),
      .i_wbuf_strb      (i_wbuf_strb),
      .i_evb_valid      (i_evb_valid),
      .i_evb            (i_evb),
      .o_evb_take       (evb_take),
      .o_evbuf_re       (evbuf_re),
      .o_evbuf_raddr    (evbuf_raddr),
      .i_evbuf_rdata    (i_evbuf_rdata),
      .i_ev_poison      (i_ev_poison),
      .o_ev_free_valid  (ev_free_valid),
      .o_ev_free_slot   (ev_free_slot),
      .o_ev_ack_valid   (ev_ack_valid),
      .o_ev_ack_desc    (ev_ack_desc),
      .o_ev_ack_count   (ev_ack_count),
      .o_rel_mask       (rel_mask),
      .o_far_awvalid    (far_awvalid),
      .i_far_awready    (i_far_awready),
      .o_far_awid       (far_awid),
      .o_far_awaddr     (far_awaddr),
      .o_far_awlen      (far_awlen),
      .o_far_awsize     (far_awsize),
      .o_far_awburst    (far_awburst),
      .o_far_wvalid     (far_wvalid),
      .i_far_wready     (i_far_wready),
      .o_far_wdata      (far_wdata),
      .o_far_wstrb      (far_wstrb),
      .o_far_wlast      (far_wlast),
      .o_far_wuser      (far_wuser),
      .i_far_bvalid     (i_far_bvalid),
      .o_far_bready     (far_bready),
      .i_far_bid        (i_far_bid),
      .i_far_bresp      (i_far_bresp),
      .o_far_arvalid    (far_arvalid),
      .i_far_arready    (i_far_arready),
      .o_far_arid       (far_arid),
      .o_far_araddr     (far_araddr),
      .o_far_arlen      (far_arlen),
      .o_far_arsize     (far_arsize),
      .o_far_arburst    (far_arburst),
      .i_far_rvalid     (i_far_rvalid),
      .o_far_rready     (far_rready),
      .i_far_rid        (i_far_rid),
      .i_far_rdata      (i_far_rdata),
      .i_far_rresp      (i_far_rresp),
      .i_far_rlast      (i_far_rlast),
      .i_far_ruser      (i_far_ruser),
      .o_event          (event_out),
      .o_err_rd         (err_rd),
      .o_err_wr         (err_wr)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [FAR_RD_OUT-1:0] rd_open;
  logic [FAR_RD_OUT-1:0] rd_second;
  logic [FAR_WR_OUT-1:0] aw_open;
  logic [FAR_WR_OUT-1:0] w_done;
  logic                  watch_read_push;
  logic                  watch_write_busy;
  logic [SADDR_W-1:0]    watch;

  bdz_far_mgr_props u_props (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_farq_valid      (i_farq_valid),
      .i_farq            (i_farq),
      .i_evb_valid       (i_evb_valid),
      .i_evb             (i_evb),
      .o_evb_take        (evb_take),
      .o_far_arvalid     (far_arvalid),
      .i_far_arready     (i_far_arready),
      .o_far_arid        (far_arid),
      .o_far_araddr      (far_araddr),
      .i_far_rvalid      (i_far_rvalid),
      .o_far_rready      (far_rready),
      .i_far_rid         (i_far_rid),
      .o_far_awvalid     (far_awvalid),
      .i_far_awready     (i_far_awready),
      .o_far_awid        (far_awid),
      .o_far_awaddr      (far_awaddr),
      .o_far_awlen       (far_awlen),
      .o_far_wvalid      (far_wvalid),
      .i_far_wready      (i_far_wready),
      .o_far_wlast       (far_wlast),
      .i_far_bvalid      (i_far_bvalid),
      .o_far_bready      (far_bready),
      .i_far_bid         (i_far_bid),
      .i_watch           (i_watch),
      .o_rd_open         (rd_open),
      .o_rd_second       (rd_second),
      .o_aw_open         (aw_open),
      .o_w_done          (w_done),
      .o_watch_read_push (watch_read_push),
      .o_watch_write_busy(watch_write_busy),
      .o_watch           (watch)
  );

  // ===========================================================================
  // Slice and far memory behaviour
  // ===========================================================================

  localparam int CREDIT_W = $clog2(FARQ_DEPTH + 1);

  logic                past_valid = 1'b0;
  logic [SADDR_W-1:0]  watch_r;
  logic [CREDIT_W-1:0] credit_r;
  logic                evb_wait_r;
  ev_burst_t           evb_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    watch_r    <= i_watch;
    evb_r      <= i_evb;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r   <= CREDIT_W'(FARQ_DEPTH);
      evb_wait_r <= 1'b0;
    end else begin
      credit_r   <= credit_r - CREDIT_W'(i_farq_valid[0]) + CREDIT_W'(farq_pop);
      evb_wait_r <= i_evb_valid && !evb_take;
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end

    // request queue credits and lane kinds
    assume (!i_errrsp_credit);
    assume (!i_farq_valid[0] || (credit_r != '0));
    assume (!i_farq_valid[0] || (i_farq[0].kind != FAR_PREFETCH));
    assume (!i_farq_valid[1] || (farq_pf_space && (i_farq[1].kind == FAR_PREFETCH)));

    // takes only of what is offered
    assume ((i_fill_take & ~fill_cand_valid) == '0);
    assume (!i_errdone_take || errdone_valid);
    assume (!i_wbuf_gnt || wbuf_req);

    // eviction bursts hold until taken, one to four sectors in a superblock
    if (evb_wait_r) begin
      assume (i_evb_valid && (i_evb == evb_r));
    end
    assume (!i_evb_valid || ((i_evb.count != '0) &&
                             (i_evb.count <= BURST_N_W'(FAR_BURST_MAX)) &&
                             ((32'(i_evb.first) + 32'(i_evb.count)) <= SECTORS)));

    // far memory answers only open transactions, reads in two beats, and
    // writes after their last W beat
    assume (!i_far_rvalid || (rd_open[i_far_rid] && (i_far_rlast == rd_second[i_far_rid])));
    assume (!i_far_bvalid || ((i_far_bid < FAR_ID_W'(FAR_WR_OUT)) &&
                              aw_open[i_far_bid[4:0]] && w_done[i_far_bid[4:0]]));

    // eight sectors of one superblock, so that sectors meet often
    assume (i_watch[SADDR_W-1:3] == '0);
    assume (i_farq[0].saddr[SADDR_W-1:3] == '0);
    assume (i_farq[1].saddr[SADDR_W-1:3] == '0);
    assume (i_evb.sb == '0);

    // the hazard table holds a read of a sector while a write of it is in flight
    assume (!(watch_read_push && watch_write_busy));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic [FAR_RD_OUT-1:0] ar_used_r;
  logic [FAR_WR_OUT-1:0] aw_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_used_r <= '0;
      aw_used_r <= '0;
    end else begin
      if (far_arvalid && i_far_arready) ar_used_r[far_arid] <= 1'b1;
      if (far_awvalid && i_far_awready) aw_used_r[far_awid[4:0]] <= 1'b1;
    end
  end

  always_comb begin
    if (past_valid && i_rst_n) begin
      cover (far_arvalid && i_far_arready && ar_used_r[far_arid]);
      cover (far_awvalid && i_far_awready && aw_used_r[far_awid[4:0]]);
    end
  end

endmodule
