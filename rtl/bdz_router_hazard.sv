// =============================================================================
// bdz_router_hazard.sv : write hazard table of one slice
// =============================================================================

module bdz_router_hazard
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admitted write takes an entry
    input  logic               i_alloc,
    input  logic [WSLOT_W-1:0] i_alloc_idx,
    input  logic [SADDR_W-1:0] i_alloc_saddr,
    output logic               o_free_ok,
    output logic [WSLOT_W-1:0] o_free_idx,

    // release from the slice's channels and from the slice
    input logic [CH_PER_SLICE-1:0]              i_chan_rel_valid,
    input logic [CH_PER_SLICE-1:0][WSLOT_W-1:0] i_chan_rel_wslot,
    input logic [      WSLOTS-1:0]              i_slc_rel_mask,

    // table contents, the pending entry merged in
    output logic [WSLOTS-1:0]              o_busy,
    output logic [WSLOTS-1:0]              o_rel,
    output logic [WSLOTS-1:0][SADDR_W-1:0] o_saddr,

    // the same for the request compares, the pending entry apart
    output logic [ WSLOTS-1:0]              o_stored,
    output logic [ WSLOTS-1:0][SADDR_W-1:0] o_stored_saddr,
    output logic [ WSLOTS-1:0]              o_pend,
    output logic [SADDR_W-1:0]              o_pend_saddr,

    // prefetch probe; the router compares the write admitted in the probe
    // cycle
    input  logic               i_probe_valid,
    input  logic [SADDR_W-1:0] i_probe_saddr,
    input  logic               i_alloc_probe,
    output logic               o_probe_hit
);

  // ===========================================================================
  // Table
  // ===========================================================================

  localparam int GROUP = 8;

  logic [      WSLOTS-1:0]              busy_r;
  logic [      WSLOTS-1:0][SADDR_W-1:0] saddr_r;
  logic [      WSLOTS-1:0]              pend_r;
  logic [     SADDR_W-1:0]              pend_saddr_r;
  logic [      WSLOTS-1:0]              busy;
  logic [      WSLOTS-1:0][SADDR_W-1:0] saddr;
  logic [      WSLOTS-1:0]              rel;
  logic [WSLOTS/GROUP-1:0]              group_free;
  logic [      WSLOTS-1:0]              free_onehot;
  logic [      WSLOTS-1:0]              probe_match;
  logic                                 probe_hit_r;
  logic                                 free_any;
  logic                                 free_two;
  logic [WSLOTS/GROUP-1:0]              group_two;
  logic                                 free_ok_nxt;
  logic                                 free_ok_r;

  // at least two bits of a group set
  function automatic logic two_of(input logic [GROUP-1:0] vec);
    logic two;
    two = 1'b0;
    for (int i = 0; i < GROUP; i++) begin
      for (int k = i + 1; k < GROUP; k++) two = two | (vec[i] && vec[k]);
    end
    return two;
  endfunction

  always_comb begin
    rel = i_slc_rel_mask;
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (i_chan_rel_valid[c]) begin
        rel[i_chan_rel_wslot[c]] = 1'b1;
      end
    end
  end

  // The admitted write is written into the table one cycle later, from
  // flops, and is shown as occupied while it waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= i_alloc ? (WSLOTS'(1) << i_alloc_idx) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_saddr_r <= i_alloc_saddr;
  end

  always_comb begin
    busy = busy_r | pend_r;
    for (int k = 0; k < WSLOTS; k++) begin
      saddr[k] = pend_r[k] ? pend_saddr_r : saddr_r[k];
    end
  end

  // Lowest free entry, from the free entries below it in its group of eight
  // and from the lower groups, so no chain runs through the table.
  always_comb begin
    for (int g = 0; g < WSLOTS / GROUP; g++) group_free[g] = ~&busy[g*GROUP+:GROUP];
    for (int k = 0; k < WSLOTS; k++) begin
      logic below;
      below = 1'b0;
      for (int i = 0; i < WSLOTS; i++) begin
        if ((i < k) && (i / GROUP == k / GROUP)) below = below | !busy[i];
      end
      for (int g = 0; g < WSLOTS / GROUP; g++) begin
        if (g < k / GROUP) below = below | group_free[g];
      end
      free_onehot[k] = !busy[k] && !below;
    end
  end

  always_comb begin
    o_free_idx = '0;
    for (int k = 0; k < WSLOTS; k++) begin
      if (free_onehot[k]) begin
        o_free_idx = o_free_idx | WSLOT_W'(k);
      end
    end
  end

  // Whether an entry is free is known a cycle ahead and kept in a flop, so
  // the admission grant never waits for the search. Next cycle has a free
  // entry if two are free now, or one is and no write takes it, or any entry
  // is released, because only occupied entries are released.
  always_comb begin
    for (int g = 0; g < WSLOTS / GROUP; g++) group_two[g] = two_of(~busy[g*GROUP+:GROUP]);
  end

  assign free_any    = |group_free;
  assign free_two    = (|group_two) || two_of(GROUP'(group_free));
  assign free_ok_nxt = free_two || (|i_slc_rel_mask) || (|i_chan_rel_valid) || (free_any && !i_alloc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ok_r <= 1'b1;
    end else begin
      free_ok_r <= free_ok_nxt;
    end
  end

  assign o_free_ok = free_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy & ~rel;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WSLOTS; k++) begin
      if (pend_r[k]) begin
        saddr_r[k] <= pend_saddr_r;
      end
    end
  end

  assign o_busy         = busy;
  assign o_rel          = rel;
  assign o_saddr        = saddr;
  assign o_stored       = busy_r;
  assign o_stored_saddr = saddr_r;
  assign o_pend         = pend_r;
  assign o_pend_saddr   = pend_saddr_r;

  // ===========================================================================
  // Prefetch probe
  // ===========================================================================

  // A write admitted in the probe cycle counts as occupied.
  always_comb begin
    for (int k = 0; k < WSLOTS; k++) begin
      probe_match[k] = busy_r[k] && (saddr_r[k] == i_probe_saddr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_hit_r <= 1'b0;
    end else begin
      probe_hit_r <= i_probe_valid &&
                     ((|probe_match) || ((pend_r != '0) && (pend_saddr_r == i_probe_saddr)) ||
                      i_alloc_probe);
    end
  end

  assign o_probe_hit = probe_hit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The group level of the free search reuses two_of, which is GROUP wide
  if ((WSLOTS % GROUP != 0) || (WSLOTS / GROUP > GROUP)) begin : g_group_check
    $fatal(1, "bdz_router_hazard: %0d entries do not split into at most %0d groups of %0d",
           WSLOTS, GROUP, GROUP);
  end

`ifndef SYNTHESIS
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !busy[i_alloc_idx]);

  a_release_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel & ~busy) == '0);

  a_channel_releases_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_chan_rel_valid) |-> (i_chan_rel_wslot[0] != i_chan_rel_wslot[1]));

  a_channel_slice_release_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_chan_rel_valid[0] && i_slc_rel_mask[i_chan_rel_wslot[0]]) ||
       (i_chan_rel_valid[1] && i_slc_rel_mask[i_chan_rel_wslot[1]])) == 1'b0);

  a_pend_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_r));

  a_free_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_ok |-> (free_onehot == (WSLOTS'(1) << o_free_idx)) &&
                    ((~busy & ((WSLOTS'(1) << o_free_idx) - WSLOTS'(1))) == '0));

  a_free_offer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_ok |-> !busy[o_free_idx]);

  a_free_offer_when_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_ok == (busy != '1));

  // Shadow table from the allocation and release history
  logic [WSLOTS-1:0]              shadow_busy_r;
  logic [WSLOTS-1:0][SADDR_W-1:0] shadow_saddr_r;
  logic [WSLOTS-1:0]              shadow_rel;
  logic [WSLOTS-1:0]              saddr_differs;
  logic                           shadow_probe_hit;
  logic                           shadow_probe_hit_r;

  always_comb begin
    shadow_rel = i_slc_rel_mask;
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      shadow_rel |= i_chan_rel_valid[c] ? (WSLOTS'(1) << i_chan_rel_wslot[c]) : '0;
    end
  end

  always_comb begin
    shadow_probe_hit = i_alloc && (i_alloc_saddr == i_probe_saddr);
    for (int k = 0; k < WSLOTS; k++) begin
      saddr_differs[k] = (saddr[k] != shadow_saddr_r[k]);
      shadow_probe_hit |= shadow_busy_r[k] && (shadow_saddr_r[k] == i_probe_saddr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_busy_r      <= '0;
      shadow_probe_hit_r <= 1'b0;
    end else begin
      for (int k = 0; k < WSLOTS; k++) begin
        if (i_alloc && (int'(i_alloc_idx) == k)) begin
          shadow_busy_r[k]  <= 1'b1;
          shadow_saddr_r[k] <= i_alloc_saddr;
        end else if (shadow_rel[k]) begin
          shadow_busy_r[k] <= 1'b0;
        end
      end
      shadow_probe_hit_r <= i_probe_valid && shadow_probe_hit;
    end
  end

  a_busy_matches_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == shadow_busy_r);

  a_saddr_matches_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (shadow_busy_r & saddr_differs) == '0);

  a_alloc_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_valid |-> (i_alloc_probe == (i_alloc && (i_alloc_saddr == i_probe_saddr))));

  a_probe_matches_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_hit == shadow_probe_hit_r);
`endif

endmodule
