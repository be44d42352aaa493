// =============================================================================
// bdz_far_mgr.sv : far request queues, write-around gathering, AXI4 manager
// =============================================================================

module bdz_far_mgr
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // far request queue
    input  logic  [           1:0] i_farq_valid,
    input  farq_t [           1:0] i_farq,
    output logic                   o_farq_pf_space,
    output logic                   o_farq_pop,
    input  logic                   i_errrsp_credit,
    input  logic  [MT_ENTRIES-1:0] i_row_ready,

    // fill writes and failed fills
    output logic       [CH_PER_SLICE-1:0] o_fill_cand_valid,
    output fill_cand_t [CH_PER_SLICE-1:0] o_fill_cand,
    input  logic       [CH_PER_SLICE-1:0] i_fill_take,
    output logic                          o_errdone_valid,
    output mt_done_t                      o_errdone,
    input  logic                          i_errdone_take,

    // fill buffer and demand responses
    output logic                  o_fill_we,
    output logic     [FILL_W-1:0] o_fill_wslot,
    output logic                  o_fill_wbeat,
    output logic     [DATA_W-1:0] o_fill_wdata,
    output logic                  o_fr_valid,
    input  logic                  i_fr_ready,
    output far_rsp_t              o_fr,

    // write buffer
    output logic                     o_wbuf_req,
    output logic [      WSLOT_W-1:0] o_wbuf_slot,
    input  logic                     i_wbuf_gnt,
    input  logic [  SECTOR_BITS-1:0] i_wbuf_data,
    input  logic [SECTOR_STRB_W-1:0] i_wbuf_strb,

    // eviction engine
    input  logic                          i_evb_valid,
    input  ev_burst_t                     i_evb,
    output logic                          o_evb_take,
    output logic                          o_evbuf_re,
    output logic      [         RING_W:0] o_evbuf_raddr,
    input  logic      [       DATA_W-1:0] i_evbuf_rdata,
    input  logic      [EV_RING*BEATS-1:0] i_ev_poison,
    output logic                          o_ev_free_valid,
    output logic      [       RING_W-1:0] o_ev_free_slot,
    output logic                          o_ev_ack_valid,
    output logic      [   EV_TRACK_W-1:0] o_ev_ack_desc,
    output logic      [    BURST_N_W-1:0] o_ev_ack_count,

    // hazard release
    output logic [WSLOTS-1:0] o_rel_mask,

    // AXI4 manager
    output logic                o_far_awvalid,
    input  logic                i_far_awready,
    output logic [FAR_ID_W-1:0] o_far_awid,
    output logic [  ADDR_W-1:0] o_far_awaddr,
    output logic [   LEN_W-1:0] o_far_awlen,
    output logic [         2:0] o_far_awsize,
    output logic [         1:0] o_far_awburst,
    output logic                o_far_wvalid,
    input  logic                i_far_wready,
    output logic [  DATA_W-1:0] o_far_wdata,
    output logic [  STRB_W-1:0] o_far_wstrb,
    output logic                o_far_wlast,
    output logic                o_far_wuser,
    input  logic                i_far_bvalid,
    output logic                o_far_bready,
    input  logic [FAR_ID_W-1:0] i_far_bid,
    input  logic [         1:0] i_far_bresp,
    output logic                o_far_arvalid,
    input  logic                i_far_arready,
    output logic [FAR_ID_W-1:0] o_far_arid,
    output logic [  ADDR_W-1:0] o_far_araddr,
    output logic [   LEN_W-1:0] o_far_arlen,
    output logic [         2:0] o_far_arsize,
    output logic [         1:0] o_far_arburst,
    input  logic                i_far_rvalid,
    output logic                o_far_rready,
    input  logic [FAR_ID_W-1:0] i_far_rid,
    input  logic [  DATA_W-1:0] i_far_rdata,
    input  logic [         1:0] i_far_rresp,
    input  logic                i_far_rlast,
    input  logic                i_far_ruser,

    // counter events and error log
    output slice_event_t o_event,
    output err_event_t   o_err_rd,
    output err_event_t   o_err_wr
);

  localparam int DQ_W = $clog2(FARQ_DEPTH);
  localparam int DQ_CNT_W = $clog2(FARQ_DEPTH + 1);
  localparam int PQ_W = $clog2(PFQ_DEPTH);
  localparam int PQ_CNT_W = $clog2(PFQ_DEPTH + 1);
  localparam int RD_N = FILL_SLOTS + FARQ_DEPTH + PFQ_DEPTH + 1;
  localparam int OWED_W = DQ_CNT_W + 1;
  localparam int RUN_IDX_W = $clog2(FAR_BURST_MAX);

  // ===========================================================================
  // Demand queue
  // ===========================================================================

  farq_t [FARQ_DEPTH-1:0] dq_r;
  logic  [      DQ_W-1:0] dq_rd_r;
  logic  [      DQ_W-1:0] dq_wr_r;
  logic  [  DQ_CNT_W-1:0] dq_count_r;
  logic  [FARQ_DEPTH-1:0] dq_valid;
  farq_t                  dq_head;
  logic  [  DQ_CNT_W-1:0] dq_pop_n;

  always_comb begin
    for (int e = 0; e < FARQ_DEPTH; e++) begin
      logic [DQ_W-1:0] offset;
      offset      = DQ_W'(e) - dq_rd_r;
      dq_valid[e] = {1'b0, offset} < dq_count_r;
    end
  end

  assign dq_head = dq_r[dq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_rd_r    <= '0;
      dq_wr_r    <= '0;
      dq_count_r <= '0;
    end else begin
      dq_wr_r    <= dq_wr_r + DQ_W'(i_farq_valid[0]);
      dq_rd_r    <= dq_rd_r + DQ_W'(dq_pop_n);
      dq_count_r <= dq_count_r + DQ_CNT_W'(i_farq_valid[0]) - dq_pop_n;
    end
  end

  // The entry at the write pointer is free unless the queue is full and
  // keeps its head, so it is written every cycle and the late valid only
  // moves the pointer.
  always_ff @(posedge i_clk) begin
    if ((dq_count_r != DQ_CNT_W'(FARQ_DEPTH)) || (dq_pop_n != '0)) dq_r[dq_wr_r] <= i_farq[0];
  end

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================

  farq_t [PFQ_DEPTH-1:0] pq_r;
  logic  [     PQ_W-1:0] pq_rd_r;
  logic  [     PQ_W-1:0] pq_wr_r;
  logic  [ PQ_CNT_W-1:0] pq_count_r;
  logic  [ PQ_CNT_W-1:0] pq_count_nxt;
  logic  [PFQ_DEPTH-1:0] pq_valid;
  farq_t                 pq_head;
  logic                  pq_pop;

  always_comb begin
    for (int e = 0; e < PFQ_DEPTH; e++) begin
      logic [PQ_W-1:0] offset;
      offset      = PQ_W'(e) - pq_rd_r;
      pq_valid[e] = {1'b0, offset} < pq_count_r;
    end
  end

  assign pq_head      = pq_r[pq_rd_r];
  assign pq_count_nxt = pq_count_r + PQ_CNT_W'(i_farq_valid[1]) - PQ_CNT_W'(pq_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pq_rd_r         <= '0;
      pq_wr_r         <= '0;
      pq_count_r      <= '0;
      o_farq_pf_space <= 1'b0;
    end else begin
      pq_wr_r         <= pq_wr_r + PQ_W'(i_farq_valid[1]);
      pq_rd_r         <= pq_rd_r + PQ_W'(pq_pop);
      pq_count_r      <= pq_count_nxt;
      o_farq_pf_space <= pq_count_nxt < PQ_CNT_W'(PFQ_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pq_count_r != PQ_CNT_W'(PFQ_DEPTH)) pq_r[pq_wr_r] <= i_farq[1];
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                               dq_read;
  logic                               dq_pop_rd;
  logic                               pq_read;
  logic                               fa_valid;
  logic [   SADDR_W-1:0]              fa_saddr;
  logic [   WSLOT_W-1:0]              fa_wslot;
  logic                               fa_take;
  logic [FILL_SLOTS-1:0]              slot_rd_valid;
  logic [FILL_SLOTS-1:0][SADDR_W-1:0] slot_rd_saddr;
  logic                               stage_valid;
  logic [   SADDR_W-1:0]              stage_saddr;
  logic                               event_rd_demand;
  logic                               event_rd_prefetch;

  assign dq_read = (dq_count_r != '0) && (dq_head.kind != FAR_AROUND);
  assign pq_read = pq_count_r != '0;

  bdz_far_rd u_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dq_valid       (dq_read),
      .i_dq_head        (dq_head),
      .o_dq_pop         (dq_pop_rd),
      .i_pq_valid       (pq_read),
      .i_pq_head        (pq_head),
      .o_pq_pop         (pq_pop),
      .i_row_ready      (i_row_ready),
      .o_fill_cand_valid(o_fill_cand_valid),
      .o_fill_cand      (o_fill_cand),
      .i_fill_take      (i_fill_take),
      .o_errdone_valid  (o_errdone_valid),
      .o_errdone        (o_errdone),
      .i_errdone_take   (i_errdone_take),
      .o_fa_valid       (fa_valid),
      .o_fa_saddr       (fa_saddr),
      .o_fa_wslot       (fa_wslot),
      .i_fa_take        (fa_take),
      .o_fill_we        (o_fill_we),
      .o_fill_wslot     (o_fill_wslot),
      .o_fill_wbeat     (o_fill_wbeat),
      .o_fill_wdata     (o_fill_wdata),
      .o_fr_valid       (o_fr_valid),
      .i_fr_ready       (i_fr_ready),
      .o_fr             (o_fr),
      .o_slot_rd_valid  (slot_rd_valid),
      .o_slot_rd_saddr  (slot_rd_saddr),
      .o_stage_valid    (stage_valid),
      .o_stage_saddr    (stage_saddr),
      .o_far_arvalid    (o_far_arvalid),
      .i_far_arready    (i_far_arready),
      .o_far_arid       (o_far_arid),
      .o_far_araddr     (o_far_araddr),
      .o_far_arlen      (o_far_arlen),
      .o_far_arsize     (o_far_arsize),
      .o_far_arburst    (o_far_arburst),
      .i_far_rvalid     (i_far_rvalid),
      .o_far_rready     (o_far_rready),
      .i_far_rid        (i_far_rid),
      .i_far_rdata      (i_far_rdata),
      .i_far_rresp      (i_far_rresp),
      .i_far_rlast      (i_far_rlast),
      .i_far_ruser      (i_far_ruser),
      .o_event_demand   (event_rd_demand),
      .o_event_prefetch (event_rd_prefetch),
      .o_err            (o_err_rd)
  );

  // ===========================================================================
  // Write-around gathering
  // ===========================================================================

  // Each host port gets a gather buffer of its own. A port sends the sectors
  // of a burst in address order, but sectors of other ports land between
  // them in the queue.
  logic [NUM_PORTS-1:0]                                 ga_valid_r;
  logic [NUM_PORTS-1:0]                                 ga_closed_r;
  logic [NUM_PORTS-1:0][      SADDR_W-1:0]              ga_saddr_r;
  logic [NUM_PORTS-1:0][   SECTOR_IDX_W:0]              ga_next_r;
  logic [NUM_PORTS-1:0][    BURST_N_W-1:0]              ga_count_r;
  logic [NUM_PORTS-1:0][FAR_BURST_MAX-1:0][WSLOT_W-1:0] ga_wslot_r;
  logic [NUM_PORTS-1:0][ GATHER_AGE_W-1:0]              ga_age_r;

  logic                                                 da_head;
  logic [   PORT_W-1:0]                                 da_port;
  logic                                                 da_same_sb;
  logic                                                 da_follows;
  logic                                                 da_extends;
  logic                                                 da_last;
  logic                                                 da_cut;
  logic                                                 ga_push;
  logic [NUM_PORTS-1:0]                                 ga_expire;
  logic [NUM_PORTS-1:0]                                 ga_grant;
  logic [   PORT_W-1:0]                                 ga_idx;
  logic                                                 da_valid;
  logic                                                 da_take;
  logic                                                 wid_scarce;

  assign da_head = (dq_count_r != '0) && (dq_head.kind == FAR_AROUND);
  assign da_port = dq_head.port;
  assign da_same_sb = sb_of(ga_saddr_r[da_port]) == sb_of(dq_head.saddr);
  assign da_follows = {1'b0, sector_of(dq_head.saddr)} == ga_next_r[da_port];
  assign da_extends = ga_valid_r[da_port] && !ga_closed_r[da_port] && da_same_sb && da_follows;
  assign da_last = sector_of(dq_head.saddr) == SECTOR_IDX_W'(SECTORS - 1);

  // A head that cannot join its port's buffer closes it and waits for it to
  // drain.
  assign ga_push = da_head && (!ga_valid_r[da_port] || da_extends);
  assign da_cut = da_head && ga_valid_r[da_port] && !ga_closed_r[da_port] && !da_extends;

  // A buffer is held open only while write IDs are short, because merging
  // saves IDs and not W beats, and every held cycle keeps its sectors' hazard
  // entries busy. The hold adds at most GATHER_WINDOW + NUM_PORTS cycles to a
  // write-around, once, because nothing behind it in the queue waits on it.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ga
    assign ga_expire[p] = ga_valid_r[p] && !ga_closed_r[p] &&
                          (!wid_scarce || (ga_age_r[p] == GATHER_AGE_W'(GATHER_WINDOW - 1)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ga_valid_r[p]  <= 1'b0;
        ga_closed_r[p] <= 1'b0;
        ga_age_r[p]    <= '0;
      end else begin
        if (ga_valid_r[p] && !ga_closed_r[p]) ga_age_r[p] <= ga_age_r[p] + 1'b1;
        if (ga_expire[p] || (da_cut && (da_port == PORT_W'(p)))) ga_closed_r[p] <= 1'b1;
        if (da_take && ga_grant[p]) begin
          ga_valid_r[p]  <= 1'b0;
          ga_closed_r[p] <= 1'b0;
        end

        // Four sectors, or the last sector of the superblock, end the burst
        if (ga_push && (da_port == PORT_W'(p))) begin
          ga_valid_r[p] <= 1'b1;
          if (!ga_valid_r[p]) ga_age_r[p] <= '0;
          if (da_last || (ga_valid_r[p] && (ga_count_r[p] == BURST_N_W'(FAR_BURST_MAX - 1)))) begin
            ga_closed_r[p] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (ga_push && (da_port == PORT_W'(p))) begin
        ga_next_r[p] <= {1'b0, sector_of(dq_head.saddr)} + 1'b1;
        if (ga_valid_r[p]) begin
          ga_count_r[p]                               <= ga_count_r[p] + 1'b1;
          ga_wslot_r[p][ga_count_r[p][RUN_IDX_W-1:0]] <= dq_head.wslot;
        end else begin
          // Lanes past the count are cleared so the burst queue never holds
          // unknown bits after reset.
          ga_saddr_r[p] <= dq_head.saddr;
          ga_count_r[p] <= BURST_N_W'(1);
          ga_wslot_r[p] <= {{((FAR_BURST_MAX - 1) * WSLOT_W) {1'b0}}, dq_head.wslot};
        end
      end
    end
  end

  bdz_rr_arb #(
      .N(NUM_PORTS)
  ) u_ga_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ga_closed_r),
      .i_ack      (da_take),
      .o_grant    (ga_grant),
      .o_grant_idx(ga_idx)
  );

  assign da_valid = |ga_closed_r;
  assign dq_pop_n = DQ_CNT_W'(dq_pop_rd || ga_push);

  // Credits go back one per cycle
  logic [OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(dq_pop_n) + OWED_W'(i_errrsp_credit) - OWED_W'(owed_r != '0);
    end
  end

  assign o_farq_pop = owed_r != '0;

  // ===========================================================================
  // Write path
  // ===========================================================================

  logic [RD_N-1:0]              rd_valid;
  logic [RD_N-1:0][SADDR_W-1:0] rd_saddr;

  always_comb begin
    rd_valid[FILL_SLOTS-1:0] = slot_rd_valid;
    rd_saddr[FILL_SLOTS-1:0] = slot_rd_saddr;
    for (int e = 0; e < FARQ_DEPTH; e++) begin
      rd_valid[FILL_SLOTS+e] = dq_valid[e] && (dq_r[e].kind != FAR_AROUND);
      rd_saddr[FILL_SLOTS+e] = dq_r[e].saddr;
    end
    for (int e = 0; e < PFQ_DEPTH; e++) begin
      rd_valid[FILL_SLOTS+FARQ_DEPTH+e] = pq_valid[e];
      rd_saddr[FILL_SLOTS+FARQ_DEPTH+e] = pq_r[e].saddr;
    end
    rd_valid[RD_N-1] = stage_valid;
    rd_saddr[RD_N-1] = stage_saddr;
  end

  logic event_wr;

  bdz_far_wr #(
      .RD_N(RD_N)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ev_valid     (i_evb_valid),
      .i_ev           (i_evb),
      .o_ev_take      (o_evb_take),
      .i_da_valid     (da_valid),
      .i_da_saddr     (ga_saddr_r[ga_idx]),
      .i_da_count     (ga_count_r[ga_idx]),
      .i_da_wslot     (ga_wslot_r[ga_idx]),
      .o_da_take      (da_take),
      .i_fa_valid     (fa_valid),
      .i_fa_saddr     (fa_saddr),
      .i_fa_wslot     (fa_wslot),
      .o_fa_take      (fa_take),
      .i_rd_valid     (rd_valid),
      .i_rd_saddr     (rd_saddr),
      .o_wbuf_req     (o_wbuf_req),
      .o_wbuf_slot    (o_wbuf_slot),
      .i_wbuf_gnt     (i_wbuf_gnt),
      .i_wbuf_data    (i_wbuf_data),
      .i_wbuf_strb    (i_wbuf_strb),
      .o_evbuf_re     (o_evbuf_re),
      .o_evbuf_raddr  (o_evbuf_raddr),
      .i_evbuf_rdata  (i_evbuf_rdata),
      .i_ev_poison    (i_ev_poison),
      .o_ev_free_valid(o_ev_free_valid),
      .o_ev_free_slot (o_ev_free_slot),
      .o_ev_ack_valid (o_ev_ack_valid),
      .o_ev_ack_desc  (o_ev_ack_desc),
      .o_ev_ack_count (o_ev_ack_count),
      .o_rel_mask     (o_rel_mask),
      .o_far_awvalid  (o_far_awvalid),
      .i_far_awready  (i_far_awready),
      .o_far_awid     (o_far_awid),
      .o_far_awaddr   (o_far_awaddr),
      .o_far_awlen    (o_far_awlen),
      .o_far_awsize   (o_far_awsize),
      .o_far_awburst  (o_far_awburst),
      .o_far_wvalid   (o_far_wvalid),
      .i_far_wready   (i_far_wready),
      .o_far_wdata    (o_far_wdata),
      .o_far_wstrb    (o_far_wstrb),
      .o_far_wlast    (o_far_wlast),
      .o_far_wuser    (o_far_wuser),
      .i_far_bvalid   (i_far_bvalid),
      .o_far_bready   (o_far_bready),
      .i_far_bid      (i_far_bid),
      .i_far_bresp    (i_far_bresp),
      .o_wid_scarce   (wid_scarce),
      .o_event_wr     (event_wr),
      .o_err          (o_err_wr)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    o_event                 = '0;
    o_event.far_rd_demand   = event_rd_demand;
    o_event.far_rd_prefetch = event_rd_prefetch;
    o_event.far_wr          = event_wr;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_dq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_farq_valid[0] |-> (int'(dq_count_r) < FARQ_DEPTH) || (dq_pop_n != '0));

  a_pq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_farq_valid[1] |-> (int'(pq_count_r) < PFQ_DEPTH));

  a_dq_lane_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_farq_valid[1] |-> (i_farq[1].kind == FAR_PREFETCH));

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_far_rready && !o_far_bready);

  a_ga_closed_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ga_closed_r & ~ga_valid_r) == '0);

  a_ga_take_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) da_take |-> ga_closed_r[ga_idx]);

  a_ga_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ga_push |-> (!ga_valid_r[da_port] ||
                   (ga_count_r[da_port] < BURST_N_W'(FAR_BURST_MAX))));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ga_check
    a_ga_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ga_valid_r[p] && !ga_closed_r[p]) |-> ##[1:GATHER_WINDOW] ga_closed_r[p]);
  end

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r) <= FARQ_DEPTH);
`endif

endmodule
