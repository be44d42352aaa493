// =============================================================================
// bdz_router.sv : slice routing, hazard tables and response network
// =============================================================================

module bdz_router
  import bdz_pkg::*;
#(
    parameter int NUM_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // sector requests from the host ports, sent against queue credits
    input  logic  [NUM_PORTS-1:0]                    i_req_valid,
    output logic  [NUM_PORTS-1:0][   NUM_SLICES-1:0] o_req_credit,
    input  logic  [NUM_PORTS-1:0]                    i_req_slice,
    input  sreq_t [NUM_PORTS-1:0]                    i_req,
    input  logic  [NUM_PORTS-1:0][  SECTOR_BITS-1:0] i_req_data,
    input  logic  [NUM_PORTS-1:0][SECTOR_STRB_W-1:0] i_req_strb,

    // responses to the host ports, up to two read beats each
    output logic   [NUM_PORTS-1:0][           1:0] o_rbeat_valid,
    output rbeat_t [NUM_PORTS-1:0][           1:0] o_rbeat,
    output logic   [NUM_PORTS-1:0][NUM_SLICES-1:0] o_wdone_valid,
    output wdone_t [NUM_PORTS-1:0][NUM_SLICES-1:0] o_wdone,

    // admission into the slices
    output logic  [NUM_SLICES-1:0]                  o_slc_valid,
    input  logic  [NUM_SLICES-1:0]                  i_slc_ready,
    output lreq_t [NUM_SLICES-1:0]                  o_slc_req,
    output logic  [NUM_SLICES-1:0][SECTOR_BITS-1:0] o_slc_data,

    // credits returned by the slices
    input logic [NUM_SLICES-1:0][CH_PER_SLICE-1:0][1:0] i_chq_credit,
    input logic [NUM_SLICES-1:0][             1:0]      i_farq_credit,

    // responses from the slices, two lanes each
    input  logic   [NUM_SLICES-1:0][1:0] i_rsp_valid,
    output logic   [NUM_SLICES-1:0][1:0] o_rsp_ready,
    input  rbeat_t [NUM_SLICES-1:0][1:0] i_rsp,
    input  logic   [NUM_SLICES-1:0]      i_wdone_valid,
    input  wdone_t [NUM_SLICES-1:0]      i_wdone,

    // hazard release
    input logic [NUM_CHANNELS-1:0]              i_chan_rel_valid,
    input logic [NUM_CHANNELS-1:0][WSLOT_W-1:0] i_chan_rel_wslot,
    input logic [  NUM_SLICES-1:0][ WSLOTS-1:0] i_slc_rel_mask,

    // prefetch probe, answered one cycle later
    input  logic [NUM_SLICES-1:0]              i_probe_valid,
    input  logic [NUM_SLICES-1:0][SADDR_W-1:0] i_probe_saddr,
    output logic [NUM_SLICES-1:0]              o_probe_hit,

    // hazard occupancy for the maintenance snapshot
    output logic [NUM_SLICES-1:0][WSLOTS-1:0] o_haz_busy,

    // power-down exit hint per channel, also from the read bursts' first
    // sectors in their AR cycle
    input  logic [   NUM_PORTS-1:0]              i_hint_valid,
    input  logic [   NUM_PORTS-1:0][SADDR_W-1:0] i_hint_saddr,
    output logic [NUM_CHANNELS-1:0]              o_chan_wake
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int QDEPTH = REQ_CREDITS;
  localparam int QIDX_W = $clog2(QDEPTH);
  localparam int WAITERS = NUM_PORTS * QDEPTH;
  localparam int CHQ_CNT_W = $clog2(CHQ_DEPTH + 1);
  localparam int FARQ_CNT_W = $clog2(FARQ_DEPTH + 1);

  // queued request; write data is kept beside it
  typedef struct packed {
    sreq_t                    req;
    logic                     ch;
    logic [SECTOR_STRB_W-1:0] strb;
  } qent_t;

  // incoming requests
  logic  [   NUM_PORTS-1:0]                                                     in_slice;
  logic  [   NUM_PORTS-1:0]                                                     in_ch;
  logic  [   NUM_PORTS-1:0]                                                     push;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   arrive;
  logic  [   NUM_PORTS-1:0]                                                     in_older;
  qent_t [   NUM_PORTS-1:0]                                                     in_ent;
  logic  [   NUM_PORTS-1:0][      WSLOTS-1:0]                                   table_hit;
  logic  [   NUM_PORTS-1:0][     WAITERS-1:0]                                   in_dep;

  // queues per port and slice
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QDEPTH-1:0]                  q_valid_r;
  qent_t [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QDEPTH-1:0]                  q_ent_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QDEPTH-1:0][SECTOR_BITS-1:0] q_data_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QDEPTH-1:0][     WSLOTS-1:0] q_vec_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QDEPTH-1:0][    WAITERS-1:0] q_dep_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QIDX_W-1:0]                  q_head_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0][     QIDX_W-1:0]                  q_tail_r;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   q_empty;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   pop;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   pop_queue;
  logic  [   NUM_PORTS-1:0]                                                     bypass_take;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   credit_r;

  // hazard tables
  logic  [  NUM_SLICES-1:0]                                                     haz_free_ok;
  logic  [  NUM_SLICES-1:0][     WSLOT_W-1:0]                                   haz_free_idx;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0]                                   haz_busy;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0]                                   haz_rel;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0][    SADDR_W-1:0]                  haz_saddr;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0][    SADDR_W-1:0]                  unused_haz_saddr;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0]                                   haz_stored;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0]                                   haz_pend;
  logic  [  NUM_SLICES-1:0][     SADDR_W-1:0]                                   haz_pend_saddr;
  logic  [   NUM_PORTS-1:0][  NUM_SLICES-1:0]                                   pend_hit;
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   probe_src;
  logic  [  NUM_SLICES-1:0]                                                     alloc_probe;

  // admission per slice
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   cand;
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   bypass_cand;
  qent_t [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   src_ent;
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0][SECTOR_BITS-1:0]                  src_data;
  logic  [  NUM_SLICES-1:0][     WAITERS-1:0]                                   dep_block;
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   arb_req;
  logic  [  NUM_SLICES-1:0][   NUM_PORTS-1:0]                                   arb_grant;
  logic  [  NUM_SLICES-1:0][      PORT_W-1:0]                                   adm_port;
  logic  [  NUM_SLICES-1:0]                                                     adm;
  logic  [  NUM_SLICES-1:0]                                                     adm_write;
  qent_t [  NUM_SLICES-1:0]                                                     adm_ent;
  logic  [  NUM_SLICES-1:0][     WSLOT_W-1:0]                                   adm_wslot;
  logic  [  NUM_SLICES-1:0][     WAITERS-1:0]                                   adm_mask;
  logic  [  NUM_SLICES-1:0][     WAITERS-1:0]                                   adm_mask_r;
  logic  [  NUM_SLICES-1:0]                                                     adm_write_r;
  logic  [  NUM_SLICES-1:0][      WSLOTS-1:0]                                   adm_onehot_r;
  logic  [  NUM_SLICES-1:0]                                                     out_free;
  logic  [  NUM_SLICES-1:0]                                                     out_valid_r;
  lreq_t [  NUM_SLICES-1:0]                                                     out_req_r;
  lreq_t [  NUM_SLICES-1:0]                                                     out_req;
  logic  [  NUM_SLICES-1:0][ SECTOR_BITS-1:0]                                   out_data_r;
  logic  [  NUM_SLICES-1:0][ SECTOR_BITS-1:0]                                   out_data;
  logic  [NUM_CHANNELS-1:0]                                                     wake;
  logic  [NUM_CHANNELS-1:0]                                                     wake_r;

  // credits
  logic  [  NUM_SLICES-1:0][CH_PER_SLICE-1:0][  CHQ_CNT_W-1:0]                  chq_cnt_r;
  logic  [  NUM_SLICES-1:0][  FARQ_CNT_W-1:0]                                   farq_cnt_r;
  logic  [  NUM_SLICES-1:0][CH_PER_SLICE-1:0]                                   chq_take_r;
  logic  [  NUM_SLICES-1:0]                                                     farq_take_r;
  logic  [  NUM_SLICES-1:0][CH_PER_SLICE-1:0]                                   chq_ok;
  logic  [  NUM_SLICES-1:0]                                                     farq_ok;

  // ===========================================================================
  // Incoming requests
  // ===========================================================================

  // A port sends only against a credit of the target queue, so a request is
  // always taken. It goes straight to admission when its queue is empty and
  // is queued otherwise. The port names the slice, which it keeps in a flop.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_slice[p] = i_req_slice[p];
      in_ch[p]    = chan_of(set_of(sb_of(i_req[p].saddr), SET_W), SET_W);
      push[p]     = i_req_valid[p] && !bypass_take[p];
      in_ent[p]   = '{req: i_req[p], ch: in_ch[p], strb: i_req_strb[p]};
    end
  end

  // Both tables are compared, because an entry can only match a request of
  // its own slice, which keeps the slice hash out of the compare path. The
  // pending entry has a compare of its own.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        pend_hit[p][s] = (haz_pend_saddr[s] == i_req[p].saddr);
      end
      for (int k = 0; k < WSLOTS; k++) begin
        table_hit[p][k] = 1'b0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          table_hit[p][k] |= !haz_rel[s][k] &&
                             ((haz_stored[s][k] && (haz_saddr[s][k] == i_req[p].saddr)) ||
                              (haz_pend[s][k] && pend_hit[p][s]));
        end
      end
    end
  end

  // Older requests to the same sector, queued in either port or arriving now
  // from a lower port. A request admitted this cycle still counts, and its
  // record is dropped or turned into a table match one cycle later, which
  // keeps the arbitration out of this term.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_dep[p] = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int j = 0; j < QDEPTH; j++) begin
          if (q_valid_r[o][in_slice[p]][j] &&
              (q_ent_r[o][in_slice[p]][j].req.saddr == i_req[p].saddr)) begin
            in_dep[p][o*QDEPTH+j] = 1'b1;
          end
          if ((o < p) && i_req_valid[o] && (in_slice[o] == in_slice[p]) &&
              (q_tail_r[o][in_slice[p]] == QIDX_W'(j)) &&
              (i_req[o].saddr == i_req[p].saddr)) begin
            in_dep[p][o*QDEPTH+j] = 1'b1;
          end
        end
      end
    end
  end

  // Any older request to the sector, popped this cycle or not, keeps the new
  // one from going straight to admission. Leaving out the pop keeps the
  // arbitration out of this term.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_older[p] = 1'b0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int j = 0; j < QDEPTH; j++) begin
          if (o != p) begin
            in_older[p] |= q_valid_r[o][in_slice[p]][j] &&
                           (q_ent_r[o][in_slice[p]][j].req.saddr == i_req[p].saddr);
          end
        end
        if (o < p) begin
          in_older[p] |= i_req_valid[o] && (in_slice[o] == in_slice[p]) &&
                         (i_req[o].saddr == i_req[p].saddr);
        end
      end
    end
  end

  // ===========================================================================
  // Queues
  // ===========================================================================

  // Every arriving request is written at its queue's tail. It becomes valid
  // there only if it is not admitted at once, so the arbitration reaches only
  // the valid flops and the tail pointers.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        arrive[p][s] = i_req_valid[p] && (in_slice[p] == 1'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= '0;
      q_head_r  <= '0;
      q_tail_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int j = 0; j < QDEPTH; j++) begin
            if (push[p] && (in_slice[p] == 1'(s)) && (q_tail_r[p][s] == QIDX_W'(j))) begin
              q_valid_r[p][s][j] <= 1'b1;
            end else if (pop_queue[p][s] && (q_head_r[p][s] == QIDX_W'(j))) begin
              q_valid_r[p][s][j] <= 1'b0;
            end
          end
          q_head_r[p][s] <= q_head_r[p][s] + QIDX_W'(pop_queue[p][s]);
          q_tail_r[p][s] <= q_tail_r[p][s] + QIDX_W'(push[p] && (in_slice[p] == 1'(s)));
        end
      end
    end
  end

  // Hazard match and older requests of each entry. A record of a request
  // admitted last cycle is dropped, and becomes a match of the table entry if
  // that request was a write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_vec_r <= '0;
      q_dep_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int j = 0; j < QDEPTH; j++) begin
            if (arrive[p][s] && (q_tail_r[p][s] == QIDX_W'(j))) begin
              q_vec_r[p][s][j] <= table_hit[p];
              q_dep_r[p][s][j] <= in_dep[p];
            end else begin
              q_vec_r[p][s][j] <= (q_vec_r[p][s][j] & ~haz_rel[s]) |
                  (((q_dep_r[p][s][j] & adm_mask_r[s]) != '0) && adm_write_r[s] ?
                   (adm_onehot_r[s] & ~haz_rel[s]) : '0);
              q_dep_r[p][s][j] <= q_dep_r[p][s][j] & ~adm_mask_r[s];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int j = 0; j < QDEPTH; j++) begin
          if (arrive[p][s] && (q_tail_r[p][s] == QIDX_W'(j))) begin
            q_ent_r[p][s][j]  <= in_ent[p];
            q_data_r[p][s][j] <= i_req_data[p];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Hazard tables
  // ===========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_hazard
    bdz_router_hazard u_hazard (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_alloc         (adm_write[s]),
        .i_alloc_idx     (adm_wslot[s]),
        .i_alloc_saddr   (adm_ent[s].req.saddr),
        .o_free_ok       (haz_free_ok[s]),
        .o_free_idx      (haz_free_idx[s]),
        .i_chan_rel_valid(i_chan_rel_valid[s*CH_PER_SLICE+:CH_PER_SLICE]),
        .i_chan_rel_wslot(i_chan_rel_wslot[s*CH_PER_SLICE+:CH_PER_SLICE]),
        .i_slc_rel_mask  (i_slc_rel_mask[s]),
        .o_busy          (haz_busy[s]),
        .o_rel           (haz_rel[s]),
        .o_saddr         (unused_haz_saddr[s]),
        .o_stored        (haz_stored[s]),
        .o_stored_saddr  (haz_saddr[s]),
        .o_pend          (haz_pend[s]),
        .o_pend_saddr    (haz_pend_saddr[s]),
        .i_probe_valid   (i_probe_valid[s]),
        .i_probe_saddr   (i_probe_saddr[s]),
        .i_alloc_probe   (alloc_probe[s]),
        .o_probe_hit     (o_probe_hit[s])
    );
  end

  assign o_haz_busy = haz_busy;

  // ===========================================================================
  // Admission
  // ===========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_admit
    // An older read admitted last cycle no longer holds a request back. An
    // older write does until its record becomes a table match.
    assign dep_block[s] = adm_write_r[s] ? '1 : ~adm_mask_r[s];

    // queue heads that may go this cycle
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [QIDX_W-1:0] h;
        h = q_head_r[p][s];
        cand[s][p] = q_valid_r[p][s][h] && !(|q_vec_r[p][s][h]) &&
                     !(|(q_dep_r[p][s][h] & dep_block[s])) &&
                     chq_ok[s][q_ent_r[p][s][h].ch] && farq_ok[s] &&
                     (!q_ent_r[p][s][h].req.write || haz_free_ok[s]);
      end
    end

    // A request that finds its queue empty competes in the cycle it arrives.
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        q_empty[p][s] = !q_valid_r[p][s][q_head_r[p][s]];
        bypass_cand[s][p] = i_req_valid[p] && (in_slice[p] == 1'(s)) && q_empty[p][s] &&
                            !(|table_hit[p]) && !in_older[p] &&
                            chq_ok[s][in_ch[p]] && farq_ok[s] &&
                            (!i_req[p].write || haz_free_ok[s]);
      end
    end

    assign arb_req[s] = cand[s] | bypass_cand[s];

    bdz_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (arb_req[s]),
        .i_ack      (adm[s]),
        .o_grant    (arb_grant[s]),
        .o_grant_idx(adm_port[s])
    );

    // The admitted request is written into the output register, so the slice
    // sees only router flops. The register loads whenever it is free, from a
    // one-hot select that gives zero when nothing is admitted.
    assign out_free[s] = !out_valid_r[s] || i_slc_ready[s];
    assign adm[s]      = out_free[s] && (|arb_req[s]);

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        pop[p][s]       = adm[s] && arb_grant[s][p];
        pop_queue[p][s] = pop[p][s] && !q_empty[p][s];
      end
    end

    // offered entry of each port
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        src_ent[s][p]  = q_empty[p][s] ? in_ent[p] : q_ent_r[p][s][q_head_r[p][s]];
        src_data[s][p] = q_empty[p][s] ? i_req_data[p] : q_data_r[p][s][q_head_r[p][s]];
      end
    end

    always_comb begin
      adm_ent[s]  = '0;
      out_data[s] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arb_grant[s][p]) begin
          adm_ent[s]  = adm_ent[s] | src_ent[s][p];
          out_data[s] = out_data[s] | src_data[s][p];
        end
      end
    end

    assign adm_write[s] = adm[s] && adm_ent[s].req.write;

    // The prefetch probe meets each offered write before the grant.
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        probe_src[s][p] = src_ent[s][p].req.write && (src_ent[s][p].req.saddr == i_probe_saddr[s]);
      end
    end

    assign alloc_probe[s] = |(arb_grant[s] & probe_src[s]) && adm[s];
    assign adm_wslot[s]   = haz_free_idx[s];

    always_comb begin
      out_req[s]       = '0;
      out_req[s].req   = adm_ent[s].req;
      out_req[s].port  = adm_port[s];
      out_req[s].wslot = adm_ent[s].req.write ? adm_wslot[s] : '0;
      out_req[s].strb  = adm_ent[s].strb;
    end

    // admitted queue slot, a bypass naming its tail
    always_comb begin
      adm_mask[s] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int j = 0; j < QDEPTH; j++) begin
          adm_mask[s][p*QDEPTH+j] = pop[p][s] && (q_head_r[p][s] == QIDX_W'(j));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r[s] <= 1'b0;
        adm_mask_r[s]  <= '0;
        adm_write_r[s] <= 1'b0;
      end else begin
        if (out_free[s]) begin
          out_valid_r[s] <= adm[s];
        end
        adm_mask_r[s]  <= adm_mask[s];
        adm_write_r[s] <= adm_write[s];
      end
    end

    always_ff @(posedge i_clk) begin
      adm_onehot_r[s] <= WSLOTS'(1) << adm_wslot[s];
    end

    always_ff @(posedge i_clk) begin
      if (out_free[s]) begin
        out_req_r[s]  <= out_req[s];
        out_data_r[s] <= out_data[s];
      end
    end

    assign o_slc_valid[s] = out_valid_r[s];
    assign o_slc_req[s]   = out_req_r[s];
    assign o_slc_data[s]  = out_data_r[s];
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bypass_take[p] = 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        bypass_take[p] |= pop[p][s] && q_empty[p][s];
      end
    end
  end

  // ===========================================================================
  // Queue credits and power-down exit
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= pop;
    end
  end

  assign o_req_credit = credit_r;

  // The wake hint leaves a flop. A read's hint comes from its AR cycle, a
  // cycle ahead of its admission, and every admission gives one as well.
  always_comb begin
    wake = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_hint_valid[p]) begin
        wake[{
          slice_of(sb_of(i_hint_saddr[p])), chan_of(set_of(sb_of(i_hint_saddr[p]), SET_W), SET_W)
        }] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (adm[s]) wake[{1'(s), adm_ent[s].ch}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r <= '0;
    end else begin
      wake_r <= wake;
    end
  end

  assign o_chan_wake = wake_r;

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A credit taken by an admission is subtracted in the next cycle, from a
  // flop, so the grant reaches no adder. Until then the check discounts it.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        chq_ok[s][c] = chq_cnt_r[s][c] > CHQ_CNT_W'(chq_take_r[s][c]);
      end
      farq_ok[s] = farq_cnt_r[s] > FARQ_CNT_W'(farq_take_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chq_take_r  <= '0;
      farq_take_r <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int c = 0; c < CH_PER_SLICE; c++) begin
          chq_cnt_r[s][c] <= CHQ_CNT_W'(CHQ_DEPTH);
        end
        farq_cnt_r[s] <= FARQ_CNT_W'(FARQ_DEPTH);
      end
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int c = 0; c < CH_PER_SLICE; c++) begin
          chq_take_r[s][c] <= adm[s] && (adm_ent[s].ch == 1'(c));
          chq_cnt_r[s][c]  <= chq_cnt_r[s][c] + CHQ_CNT_W'(i_chq_credit[s][c]) -
                              CHQ_CNT_W'(chq_take_r[s][c]);
        end
        farq_take_r[s] <= adm[s];
        farq_cnt_r[s]  <= farq_cnt_r[s] + FARQ_CNT_W'(i_farq_credit[s]) - FARQ_CNT_W'(farq_take_r[s]);
      end
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  bdz_router_rsp u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rsp_valid  (i_rsp_valid),
      .o_rsp_ready  (o_rsp_ready),
      .i_rsp        (i_rsp),
      .i_wdone_valid(i_wdone_valid),
      .i_wdone      (i_wdone),
      .o_rbeat_valid(o_rbeat_valid),
      .o_rbeat      (o_rbeat),
      .o_wdone_valid(o_wdone_valid),
      .o_wdone      (o_wdone)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_check
    for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_chq
      a_chq_credit_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chq_cnt_r[s][c] <= CHQ_CNT_W'(CHQ_DEPTH));
    end

    a_farq_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        farq_cnt_r[s] <= FARQ_CNT_W'(FARQ_DEPTH));

    a_one_admission :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(arb_grant[s]));
    a_admitted_unblocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        adm[s] |-> (q_empty[adm_port[s]][s] ? bypass_cand[s][adm_port[s]] :
                                              cand[s][adm_port[s]]));

    a_bypass_not_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (adm[s] && q_empty[adm_port[s]][s]) |-> (i_req_valid[adm_port[s]] && !push[adm_port[s]]));

    a_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_slc_valid[s] && !i_slc_ready[s]) |=>
        (o_slc_valid[s] && $stable(
        o_slc_req[s]
    ) && $stable(
        o_slc_data[s]
    )));

    a_write_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        adm_write[s] |-> !haz_busy[s][adm_wslot[s]]);

    a_admitted_right_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) adm[s] |-> (slice_of(
        sb_of(adm_ent[s].req.saddr)
    ) == 1'(s)));
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_named_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] |-> (i_req_slice[p] == slice_of(
        sb_of(i_req[p].saddr)
    )));

    a_push_has_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[p] |-> !q_valid_r[p][in_slice[p]][q_tail_r[p][in_slice[p]]]);
  end
`endif

endmodule
