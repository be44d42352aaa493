// =============================================================================
// bdz_far_rd.sv : far read slots, AR and R channels
// =============================================================================

module bdz_far_rd
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // request queue heads
    input  logic                   i_dq_valid,
    input  farq_t                  i_dq_head,
    output logic                   o_dq_pop,
    input  logic                   i_pq_valid,
    input  farq_t                  i_pq_head,
    output logic                   o_pq_pop,
    input  logic  [MT_ENTRIES-1:0] i_row_ready,

    // fill writes and failed fills
    output logic       [CH_PER_SLICE-1:0] o_fill_cand_valid,
    output fill_cand_t [CH_PER_SLICE-1:0] o_fill_cand,
    input  logic       [CH_PER_SLICE-1:0] i_fill_take,
    output logic                          o_errdone_valid,
    output mt_done_t                      o_errdone,
    input  logic                          i_errdone_take,
    output logic                          o_fa_valid,
    output logic       [     SADDR_W-1:0] o_fa_saddr,
    output logic       [     WSLOT_W-1:0] o_fa_wslot,
    input  logic                          i_fa_take,

    // fill buffer and demand responses
    output logic                  o_fill_we,
    output logic     [FILL_W-1:0] o_fill_wslot,
    output logic                  o_fill_wbeat,
    output logic     [DATA_W-1:0] o_fill_wdata,
    output logic                  o_fr_valid,
    input  logic                  i_fr_ready,
    output far_rsp_t              o_fr,

    // reads in flight, for the write ordering check
    output logic [FILL_SLOTS-1:0]              o_slot_rd_valid,
    output logic [FILL_SLOTS-1:0][SADDR_W-1:0] o_slot_rd_saddr,
    output logic                               o_stage_valid,
    output logic [   SADDR_W-1:0]              o_stage_saddr,

    // AXI4 read channels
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
    output logic       o_event_demand,
    output logic       o_event_prefetch,
    output err_event_t o_err
);

  localparam int R_W = FAR_ID_W + DATA_W + 2 + 1 + 1;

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
  logic  pick_pf;
  logic  ar_issue;
  logic  ar_pf_turn_r;
  logic  ar_pf_r;
  farq_t ar_entry;

  assign ar_free  = !o_far_arvalid || i_far_arready;
  assign pick_pf  = i_pq_valid && (!i_dq_valid || ar_pf_turn_r);
  assign ar_issue = ar_free && free_valid && (i_dq_valid || pick_pf);
  assign ar_entry = pick_pf ? i_pq_head : i_dq_head;
  assign o_dq_pop = ar_issue && !pick_pf;
  assign o_pq_pop = ar_issue && pick_pf;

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
      if (ar_issue && i_dq_valid && i_pq_valid) begin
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
                            !(o_fill_cand_valid[c] && fc_held_r[c][s]);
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
      end else if (fc_load[c]) begin
        o_fill_cand_valid[c] <= 1'b1;
      end else if (i_fill_take[c]) begin
        o_fill_cand_valid[c] <= 1'b0;
      end
    end

    // The held vector is loaded with the candidate and never cleared by the
    // take, which arrives late from the channel's issue choice. The valid
    // flag qualifies it where it is read.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fc_held_r[c] <= '0;
      end else if (fc_load[c]) begin
        fc_held_r[c] <= fc_grant[c];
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
  logic               ed_load;
  logic               fa_load;
  logic               fa_valid_r;
  logic [SADDR_W-1:0] fa_saddr_r;
  logic [WSLOT_W-1:0] fa_wslot_r;

  assign ed_load = ed_valid && !o_errdone_valid;
  assign fa_load = fa_valid && !fa_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_errdone_valid <= 1'b0;
      fa_valid_r      <= 1'b0;
    end else begin
      o_errdone_valid <= ed_load || (o_errdone_valid && !i_errdone_take);
      fa_valid_r      <= fa_load || (fa_valid_r && !i_fa_take);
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

  assign o_fa_valid = fa_valid_r;
  assign o_fa_saddr = fa_saddr_r;
  assign o_fa_wslot = fa_wslot_r;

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
  // Reads in flight
  // ===========================================================================

  // A slot staged last cycle still holds its previous address, so it is left
  // out here and its new read is shown by the staging entry instead.
  always_comb begin
    for (int s = 0; s < FILL_SLOTS; s++) begin
      o_slot_rd_valid[s] = reading_r[s] && !(st_valid_r && (st_idx_r == FILL_W'(s)));
      o_slot_rd_saddr[s] = slot_saddr_r[s];
    end
  end

  assign o_stage_valid = st_valid_r;
  assign o_stage_saddr = st_entry_r.saddr;

  // ===========================================================================
  // Events and read errors
  // ===========================================================================

  assign o_event_demand = o_far_arvalid && i_far_arready && !ar_pf_r;
  assign o_event_prefetch = o_far_arvalid && i_far_arready && ar_pf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err.valid <= rs_done && rs_err;
      o_err.kind  <= ERR_FAR_RD;
      o_err.saddr <= slot_saddr_r[rs_id];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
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

  a_fa_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fa_take |-> o_fa_valid);
`endif

endmodule
