// =============================================================================
// bdz_far_mgr.sv : far request queue, fill slots and AXI4 manager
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
  localparam int R_W = FAR_ID_W + DATA_W + 2 + 1 + 1;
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
  // Fill slots
  // ===========================================================================

  // Slot s is far read ID s. Addresses and tracker entries stay in flops
  // because every slot is compared each cycle.
  logic       [FILL_SLOTS-1:0]              reading_r;
  logic       [FILL_SLOTS-1:0]              wait_wr_r;
  logic       [FILL_SLOTS-1:0]              errdone_r;
  logic       [FILL_SLOTS-1:0]              around_r;
  logic       [FILL_SLOTS-1:0]              slot_err_r;
  logic       [FILL_SLOTS-1:0]              rsp_pend_r;
  logic       [FILL_SLOTS-1:0]              rsp_err_r;
  logic       [FILL_SLOTS-1:0]              slot_beat_r;
  logic       [FILL_SLOTS-1:0]              rowok_r;
  logic       [FILL_SLOTS-1:0][SADDR_W-1:0] slot_saddr_r;
  logic       [FILL_SLOTS-1:0][   MT_W-1:0] slot_mt_r;
  far_kind_e  [FILL_SLOTS-1:0]              slot_kind_r;
  near_addr_t [FILL_SLOTS-1:0]              slot_near_r;
  logic       [FILL_SLOTS-1:0]              slot_dread_r;
  logic       [FILL_SLOTS-1:0]              slot_dwrite_r;
  logic       [FILL_SLOTS-1:0][ PORT_W-1:0] slot_port_r;
  logic       [FILL_SLOTS-1:0][RSLOT_W-1:0] slot_rslot_r;
  logic       [FILL_SLOTS-1:0][WSLOT_W-1:0] slot_wslot_r;

  logic       [FILL_SLOTS-1:0]              slot_busy;
  logic                                     free_valid;
  logic       [    FILL_W-1:0]              free_idx;
  // verilator lint_off UNUSEDSIGNAL
  logic       [FILL_SLOTS-1:0]              free_onehot;
  // verilator lint_on UNUSEDSIGNAL

  assign slot_busy = reading_r | wait_wr_r | errdone_r | around_r | rsp_pend_r;

  bdz_ffs #(
      .N(FILL_SLOTS)
  ) u_free (
      .i_vec   (~slot_busy),
      .o_valid (free_valid),
      .o_idx   (free_idx),
      .o_onehot(free_onehot)
  );

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < FILL_SLOTS; s++) begin
      rowok_r[s] <= i_row_ready[slot_mt_r[s]];
    end
  end

  // ===========================================================================
  // Read address channel
  // ===========================================================================

  logic  ar_free;
  logic  dq_read;
  logic  pick_pf;
  logic  ar_issue;
  logic  ar_pf_turn_r;
  logic  ar_pf_r;
  farq_t ar_entry;

  assign ar_free  = !o_far_arvalid || i_far_arready;
  assign dq_read  = (dq_count_r != '0) && (dq_head.kind != FAR_AROUND);
  assign pick_pf  = (pq_count_r != '0) && (!dq_read || ar_pf_turn_r);
  assign ar_issue = ar_free && free_valid && (dq_read || pick_pf);
  assign ar_entry = pick_pf ? pq_head : dq_head;
  assign pq_pop   = ar_issue && pick_pf;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_far_arvalid <= 1'b0;
      ar_pf_turn_r  <= 1'b0;
    end else begin
      if (ar_issue) begin
        o_far_arvalid <= 1'b1;
      end else if (i_far_arready) begin
        o_far_arvalid <= 1'b0;
      end
      if (ar_issue && dq_read && (pq_count_r != '0)) begin
        ar_pf_turn_r <= !pick_pf;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_issue) begin
      o_far_arid   <= FAR_ID_W'(free_idx);
      o_far_araddr <= {ar_entry.saddr, 6'b0};
      ar_pf_r      <= ar_entry.kind == FAR_PREFETCH;
    end
  end

  assign o_far_arlen   = LEN_W'(BEATS - 1);
  assign o_far_arsize  = 3'd5;
  assign o_far_arburst = BURST_INCR;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic              rready_en_r;
  logic              rs_valid;
  logic              rs_take;
  logic [   R_W-1:0] rs_bits;
  logic [FILL_W-1:0] rs_id;
  logic [DATA_W-1:0] rs_data;
  logic [       1:0] rs_resp;
  logic              rs_last;
  logic              rs_user;
  logic              rs_beat_err;
  logic              rs_err;
  logic              rs_demand;
  logic              rs_done;

  // R is never held back. Every beat lands in the fill buffer, and a demand
  // response is read back from there once both beats are in.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_en_r <= 1'b0;
      rs_valid    <= 1'b0;
    end else begin
      rready_en_r <= 1'b1;
      rs_valid    <= i_far_rvalid && o_far_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_far_rvalid && o_far_rready) begin
      rs_bits <= {i_far_rid, i_far_rdata, i_far_rresp, i_far_rlast, i_far_ruser};
    end
  end

  // The held beat's ID is also kept one-hot, and zero when no beat is held,
  // so each slot updates from its own bit with no decode and no wide fan-out.
  logic [FILL_SLOTS-1:0] rs_onehot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_onehot_r <= '0;
    end else begin
      rs_onehot_r <= (i_far_rvalid && o_far_rready) ? (FILL_SLOTS'(1) << i_far_rid) : '0;
    end
  end

  assign o_far_rready = rready_en_r;
  assign rs_take = rs_valid;

  assign rs_id = rs_bits[R_W-1-:FILL_W];
  assign rs_data = rs_bits[4+:DATA_W];
  assign rs_resp = rs_bits[3:2];
  assign rs_last = rs_bits[1];
  assign rs_user = rs_bits[0];
  // per-slot view of the held beat
  logic [FILL_SLOTS-1:0] slot_bypass;
  logic [FILL_SLOTS-1:0] slot_demand;
  logic [FILL_SLOTS-1:0] slot_around;
  logic [FILL_SLOTS-1:0] slot_done;
  logic [FILL_SLOTS-1:0] slot_failed;

  assign rs_beat_err = (rs_resp != RESP_OKAY) || rs_user;

  always_comb begin
    for (int s = 0; s < FILL_SLOTS; s++) begin
      slot_bypass[s] = slot_kind_r[s] == FAR_BYPASS;
      slot_demand[s] = slot_bypass[s] || ((slot_kind_r[s] == FAR_FILL) && slot_dread_r[s]);
      slot_around[s] = (slot_kind_r[s] == FAR_FILL) && slot_dwrite_r[s];
      slot_done[s]   = rs_onehot_r[s] && slot_beat_r[s];
      slot_failed[s] = slot_err_r[s] || rs_beat_err;
    end
  end

  assign rs_done   = |slot_done;
  assign rs_err    = |(slot_done & slot_err_r) || (rs_done && rs_beat_err);
  assign rs_demand = |(slot_done & slot_demand);

  // Demand responses in arrival order. The push waits a cycle, which keeps
  // the slot lookups off the queue's flags.
  logic              rq_push_r;
  logic [FILL_W-1:0] rq_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_push_r <= 1'b0;
    end else begin
      rq_push_r <= rs_demand;
    end
  end

  always_ff @(posedge i_clk) begin
    rq_id_r <= rs_id;
  end

  logic [              FILL_W-1:0] rspq_head;
  logic                            rspq_empty;
  logic                            rspq_full;
  logic                            rspq_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FILL_SLOTS+1)-1:0] rspq_count;
  // verilator lint_on UNUSEDSIGNAL

  bdz_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_SLOTS)
  ) u_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push_r),
      .i_data (rq_id_r),
      .o_full (rspq_full),
      .i_pop  (rspq_pop),
      .o_data (rspq_head),
      .o_empty(rspq_empty),
      .o_count(rspq_count)
  );

  assign o_fr_valid = !rspq_empty;
  assign rspq_pop   = o_fr_valid && i_fr_ready;

  always_comb begin
    o_fr.port  = slot_port_r[rspq_head];
    o_fr.rslot = slot_rslot_r[rspq_head];
    o_fr.err   = rsp_err_r[rspq_head];
    o_fr.slot  = rspq_head;
  end

  assign o_fill_we    = rs_take;
  assign o_fill_wslot = rs_id;
  assign o_fill_wbeat = rs_done;
  assign o_fill_wdata = rs_data;

  // ===========================================================================
  // Fill write candidates
  // ===========================================================================

  logic [  FILL_SLOTS-1:0]                 taken;
  logic [CH_PER_SLICE-1:0][FILL_SLOTS-1:0] fc_req_r;
  logic [CH_PER_SLICE-1:0][FILL_SLOTS-1:0] fc_grant;
  logic [CH_PER_SLICE-1:0][FILL_SLOTS-1:0] fc_held_r;
  logic [CH_PER_SLICE-1:0][    FILL_W-1:0] fc_idx;
  logic [CH_PER_SLICE-1:0]                 fc_load;
  logic [CH_PER_SLICE-1:0][    FILL_W-1:0] fc_slot_r;

  always_comb begin
    taken = '0;
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (i_fill_take[c]) taken[fc_slot_r[c]] = 1'b1;
    end
  end

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_fc
    // Requests are registered, so a slot reaches the arbiter a cycle after it
    // is ready. The held candidate is left out, so it is not chosen again in
    // the cycle after its take.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fc_req_r[c] <= '0;
      end else begin
        for (int s = 0; s < FILL_SLOTS; s++) begin
          fc_req_r[c][s] <= wait_wr_r[s] && rowok_r[s] && (slot_near_r[s].ch == 1'(c)) &&
                            !fc_held_r[c][s];
        end
      end
    end

    // A new candidate is loaded only into an empty register, a cycle after
    // the last one was taken, so the take of the channel stays off the
    // arbiter.
    assign fc_load[c] = !o_fill_cand_valid[c] && (|fc_req_r[c]);

    bdz_rr_arb #(
        .N(FILL_SLOTS)
    ) u_fc_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (fc_req_r[c]),
        .i_ack      (fc_load[c]),
        .o_grant    (fc_grant[c]),
        .o_grant_idx(fc_idx[c])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_fill_cand_valid[c] <= 1'b0;
        fc_held_r[c]         <= '0;
      end else if (fc_load[c]) begin
        o_fill_cand_valid[c] <= 1'b1;
        fc_held_r[c]         <= fc_grant[c];
      end else if (i_fill_take[c]) begin
        o_fill_cand_valid[c] <= 1'b0;
        fc_held_r[c]         <= '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (fc_load[c]) fc_slot_r[c] <= fc_idx[c];
    end

    always_comb begin
      o_fill_cand[c].slot         = fc_slot_r[c];
      o_fill_cand[c].near         = slot_near_r[fc_slot_r[c]];
      o_fill_cand[c].mt_entry     = slot_mt_r[fc_slot_r[c]];
      o_fill_cand[c].sector       = sector_of(slot_saddr_r[fc_slot_r[c]]);
      o_fill_cand[c].demand_write = slot_dwrite_r[fc_slot_r[c]];
      o_fill_cand[c].wslot        = slot_wslot_r[fc_slot_r[c]];
    end
  end

  // ===========================================================================
  // Failed fills
  // ===========================================================================

  logic                  ed_valid;
  logic                  fa_valid;
  logic                  fa_take;
  logic [FILL_SLOTS-1:0] ed_onehot;
  logic [FILL_SLOTS-1:0] fa_onehot;
  // verilator lint_off UNUSEDSIGNAL
  logic [    FILL_W-1:0] ed_idx;
  logic [    FILL_W-1:0] fa_idx;
  // verilator lint_on UNUSEDSIGNAL

  bdz_ffs #(
      .N(FILL_SLOTS)
  ) u_ed (
      .i_vec   (errdone_r),
      .o_valid (ed_valid),
      .o_idx   (ed_idx),
      .o_onehot(ed_onehot)
  );

  bdz_ffs #(
      .N(FILL_SLOTS)
  ) u_fa (
      .i_vec   (around_r),
      .o_valid (fa_valid),
      .o_idx   (fa_idx),
      .o_onehot(fa_onehot)
  );

  // Both are copied into output registers, which free their slots, and a
  // new one is loaded only into an empty register. This keeps the 64-slot
  // search and its field muxes off the data path's done lanes and off the
  // write path's source choice.
  logic                  ed_load;
  logic                  fa_load;
  logic                  fa_valid_r;
  logic [   SADDR_W-1:0] fa_saddr_r;
  logic [   WSLOT_W-1:0] fa_wslot_r;

  assign ed_load = ed_valid && !o_errdone_valid;
  assign fa_load = fa_valid && !fa_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_errdone_valid <= 1'b0;
      fa_valid_r      <= 1'b0;
    end else begin
      o_errdone_valid <= ed_load || (o_errdone_valid && !i_errdone_take);
      fa_valid_r      <= fa_load || (fa_valid_r && !fa_take);
    end
  end

  // Fields picked by AND-OR on the one-hot choice
  logic [   MT_W-1:0] ed_mt;
  logic [SADDR_W-1:0] ed_saddr;
  logic [SADDR_W-1:0] fa_saddr;
  logic [WSLOT_W-1:0] fa_wslot;

  always_comb begin
    ed_mt    = '0;
    ed_saddr = '0;
    fa_saddr = '0;
    fa_wslot = '0;
    for (int s = 0; s < FILL_SLOTS; s++) begin
      ed_mt    = ed_mt | (ed_onehot[s] ? slot_mt_r[s] : '0);
      ed_saddr = ed_saddr | (ed_onehot[s] ? slot_saddr_r[s] : '0);
      fa_saddr = fa_saddr | (fa_onehot[s] ? slot_saddr_r[s] : '0);
      fa_wslot = fa_wslot | (fa_onehot[s] ? slot_wslot_r[s] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ed_load) begin
      o_errdone.mt_entry <= ed_mt;
      o_errdone.sector   <= sector_of(ed_saddr);
      o_errdone.err      <= 1'b1;
    end
    if (fa_load) begin
      fa_saddr_r <= fa_saddr;
      fa_wslot_r <= fa_wslot;
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r   <= '0;
      wait_wr_r   <= '0;
      errdone_r   <= '0;
      around_r    <= '0;
      slot_err_r  <= '0;
      slot_beat_r <= '0;
      rsp_pend_r  <= '0;
    end else begin
      for (int s = 0; s < FILL_SLOTS; s++) begin
        if (ed_load && ed_onehot[s]) errdone_r[s] <= 1'b0;
        if (fa_load && fa_onehot[s]) around_r[s] <= 1'b0;
        if (rs_onehot_r[s]) begin
          slot_beat_r[s] <= !slot_beat_r[s];
          slot_err_r[s]  <= slot_beat_r[s] ? 1'b0 : rs_beat_err;
        end
        if (slot_done[s]) begin
          reading_r[s] <= 1'b0;
          if (slot_demand[s]) rsp_pend_r[s] <= 1'b1;
          if (!slot_bypass[s] && slot_failed[s]) begin
            errdone_r[s] <= 1'b1;
            around_r[s]  <= slot_around[s];
          end
        end
        wait_wr_r[s] <= (wait_wr_r[s] && !taken[s]) ||
                        (slot_done[s] && !slot_failed[s] && !slot_bypass[s]);
      end
      if (rspq_pop) rsp_pend_r[rspq_head] <= 1'b0;
      if (ar_issue) begin
        reading_r[free_idx]   <= 1'b1;
        slot_beat_r[free_idx] <= 1'b0;
        slot_err_r[free_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (slot_done[s]) rsp_err_r[s] <= slot_failed[s];
    end
  end

  // The slot fields are written a cycle after the AR is chosen, which keeps
  // the queue heads off the enables of every slot. The first beat cannot
  // return before then.
  logic               st_valid_r;
  logic  [FILL_W-1:0] st_idx_r;
  farq_t              st_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= 1'b0;
    end else begin
      st_valid_r <= ar_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    st_idx_r   <= free_idx;
    st_entry_r <= ar_entry;
  end

  always_ff @(posedge i_clk) begin
    if (st_valid_r) begin
      slot_saddr_r[st_idx_r]  <= st_entry_r.saddr;
      slot_mt_r[st_idx_r]     <= st_entry_r.mt_entry;
      slot_kind_r[st_idx_r]   <= st_entry_r.kind;
      slot_near_r[st_idx_r]   <= st_entry_r.near;
      slot_dread_r[st_idx_r]  <= st_entry_r.demand_read;
      slot_dwrite_r[st_idx_r] <= st_entry_r.demand_write;
      slot_port_r[st_idx_r]   <= st_entry_r.port;
      slot_rslot_r[st_idx_r]  <= st_entry_r.rslot;
      slot_wslot_r[st_idx_r]  <= st_entry_r.wslot;
    end
  end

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
          ga_saddr_r[p]    <= dq_head.saddr;
          ga_count_r[p]    <= BURST_N_W'(1);
          ga_wslot_r[p][0] <= dq_head.wslot;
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
  assign dq_pop_n = DQ_CNT_W'((ar_issue && !pick_pf) || ga_push);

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

  // A slot staged last cycle still holds its previous address, so it is left
  // out here and its new read is shown by the staging entry instead.
  always_comb begin
    for (int s = 0; s < FILL_SLOTS; s++) begin
      rd_valid[s] = reading_r[s] && !(st_valid_r && (st_idx_r == FILL_W'(s)));
      rd_saddr[s] = slot_saddr_r[s];
    end
    for (int e = 0; e < FARQ_DEPTH; e++) begin
      rd_valid[FILL_SLOTS+e] = dq_valid[e] && (dq_r[e].kind != FAR_AROUND);
      rd_saddr[FILL_SLOTS+e] = dq_r[e].saddr;
    end
    for (int e = 0; e < PFQ_DEPTH; e++) begin
      rd_valid[FILL_SLOTS+FARQ_DEPTH+e] = pq_valid[e];
      rd_saddr[FILL_SLOTS+FARQ_DEPTH+e] = pq_r[e].saddr;
    end
    rd_valid[RD_N-1] = st_valid_r;
    rd_saddr[RD_N-1] = st_entry_r.saddr;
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
      .i_fa_valid     (fa_valid_r),
      .i_fa_saddr     (fa_saddr_r),
      .i_fa_wslot     (fa_wslot_r),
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
  // Events and read errors
  // ===========================================================================

  always_comb begin
    o_event                 = '0;
    o_event.far_rd_demand   = o_far_arvalid && i_far_arready && !ar_pf_r;
    o_event.far_rd_prefetch = o_far_arvalid && i_far_arready && ar_pf_r;
    o_event.far_wr          = event_wr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_rd <= '0;
    end else begin
      o_err_rd.valid <= rs_done && rs_err;
      o_err_rd.kind  <= ERR_FAR_RD;
      o_err_rd.saddr <= slot_saddr_r[rs_id];
    end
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

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_arvalid && !i_far_arready) |=>
      (o_far_arvalid && $stable(
      {o_far_arid, o_far_araddr}
  )));

  a_ar_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_issue |-> !slot_busy[free_idx]);

  a_rid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rs_valid |-> reading_r[rs_id]);

  a_rid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_onehot_r == (rs_valid ? (FILL_SLOTS'(1) << rs_id) : '0));

  a_staged_slot_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st_valid_r |-> reading_r[st_idx_r]);

  a_rspq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push_r |-> !rspq_full);

  a_rready_outside_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_far_rready);

  a_rlast_second_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rs_valid |-> (rs_last == slot_beat_r[rs_id]));

  a_fill_take_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (taken & ~wait_wr_r) == '0);

  a_errdone_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_errdone_take |-> o_errdone_valid);

  a_slot_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((reading_r & (wait_wr_r | errdone_r | around_r | rsp_pend_r)) == '0) &&
      ((wait_wr_r & errdone_r) == '0));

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
