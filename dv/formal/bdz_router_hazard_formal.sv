// =============================================================================
// bdz_router_hazard_formal.sv : hazard table occupancy proof harness
// =============================================================================

module bdz_router_hazard_formal
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // router side
    input logic               i_offer_write,
    input logic               i_alloc,
    input logic [WSLOT_W-1:0] i_alloc_idx,
    input logic [SADDR_W-1:0] i_alloc_saddr,
    input logic [        1:0] i_alloc_holder,

    // releases
    input logic [CH_PER_SLICE-1:0]              i_chan_rel_valid,
    input logic [CH_PER_SLICE-1:0][WSLOT_W-1:0] i_chan_rel_wslot,
    input logic [      WSLOTS-1:0]              i_slc_rel_mask,

    // prefetch probe
    input logic               i_probe_valid,
    input logic [SADDR_W-1:0] i_probe_saddr,

    // watched entry, held constant
    input logic [WSLOT_W-1:0] i_watch
);

  // ===========================================================================
  // Table under proof
  // ===========================================================================

  logic                            free_ok;
  logic [WSLOT_W-1:0]              free_idx;
  logic [ WSLOTS-1:0]              busy;
  logic [ WSLOTS-1:0]              rel;
  logic [ WSLOTS-1:0][SADDR_W-1:0] saddr;
  logic                            probe_hit;

  bdz_router_hazard u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (i_alloc),
      .i_alloc_idx     (i_alloc_idx),
      .i_alloc_saddr   (i_alloc_saddr),
      .o_free_ok       (free_ok),
      .o_free_idx      (free_idx),
      .i_chan_rel_valid(i_chan_rel_valid),
      .i_chan_rel_wslot(i_chan_rel_wslot),
      .i_slc_rel_mask  (i_slc_rel_mask),
      .o_busy          (busy),
      .o_rel           (rel),
      .o_saddr         (saddr),
      .i_probe_valid   (i_probe_valid),
      .i_probe_saddr   (i_probe_saddr),
      .i_alloc_probe   (i_alloc && (i_alloc_saddr == i_probe_saddr)),
      .o_probe_hit     (probe_hit)
  );

  // ===========================================================================
  // Watched entry reference
  // ===========================================================================

  // The watched entry is handed to one releaser at allocation, which returns
  // it once. Any entry can be watched, so this covers the whole table.
  localparam logic [1:0] HOLDER_NONE = 2'd0;
  localparam logic [1:0] HOLDER_SLICE = 2'd3;

  logic               past_valid = 1'b0;
  logic [WSLOT_W-1:0] watch_r;
  logic [        1:0] holder_r;
  logic [SADDR_W-1:0] model_saddr_r;
  logic               model_busy;
  logic               watch_alloc;
  logic               watch_rel;
  logic               watch_probe_r;
  logic               table_probe_r;
  logic               table_match;
  logic               held_r;
  logic [WSLOT_W-1:0] held_idx_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    watch_r    <= i_watch;
  end

  assign model_busy = (holder_r != HOLDER_NONE);
  assign watch_alloc = i_alloc && (i_alloc_idx == i_watch);
  assign watch_rel   = i_slc_rel_mask[i_watch] ||
                       (i_chan_rel_valid[0] && (i_chan_rel_wslot[0] == i_watch)) ||
                       (i_chan_rel_valid[1] && (i_chan_rel_wslot[1] == i_watch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holder_r <= HOLDER_NONE;
    end else if (watch_alloc) begin
      holder_r      <= i_alloc_holder;
      model_saddr_r <= i_alloc_saddr;
    end else if (watch_rel) begin
      holder_r <= HOLDER_NONE;
    end
  end

  // An offered write that the slice did not take keeps its slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= 1'b0;
      held_idx_r <= '0;
    end else begin
      held_r     <= i_offer_write && !i_alloc;
      held_idx_r <= held_r ? held_idx_r : free_idx;
    end
  end

  // Probe answers, from the watched entry and from the table outputs
  always_comb begin
    table_match = i_alloc && (i_alloc_saddr == i_probe_saddr);
    for (int k = 0; k < WSLOTS; k++) begin
      table_match |= busy[k] && (saddr[k] == i_probe_saddr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_probe_r <= 1'b0;
      table_probe_r <= 1'b0;
    end else begin
      watch_probe_r <= i_probe_valid && model_busy && (model_saddr_r == i_probe_saddr);
      table_probe_r <= i_probe_valid && table_match;
    end
  end

  // ===========================================================================
  // Router and releaser behaviour
  // ===========================================================================

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end

    assume (!i_alloc || i_offer_write);
    assume (!i_alloc || (i_alloc_holder != HOLDER_NONE));
    if (held_r) begin
      assume (i_offer_write);
      assume (!i_alloc || (i_alloc_idx == held_idx_r));
    end else begin
      assume (!i_offer_write || free_ok);
      assume (!i_alloc || (i_alloc_idx == free_idx));
    end

    // releasers return only entries they hold
    assume (!i_slc_rel_mask[i_watch] || (holder_r == HOLDER_SLICE));
    assume (!(i_chan_rel_valid[0] && (i_chan_rel_wslot[0] == i_watch)) || (holder_r == 2'd1));
    assume (!(i_chan_rel_valid[1] && (i_chan_rel_wslot[1] == i_watch)) || (holder_r == 2'd2));
    assume ((i_slc_rel_mask & ~busy) == '0);
    assume (!i_chan_rel_valid[0] || busy[i_chan_rel_wslot[0]]);
    assume (!i_chan_rel_valid[1] || busy[i_chan_rel_wslot[1]]);
    assume (!(&i_chan_rel_valid) || (i_chan_rel_wslot[0] != i_chan_rel_wslot[1]));
    assume (!i_chan_rel_valid[0] || !i_slc_rel_mask[i_chan_rel_wslot[0]]);
    assume (!i_chan_rel_valid[1] || !i_slc_rel_mask[i_chan_rel_wslot[1]]);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (busy[i_watch] == model_busy);
      assert (!model_busy || (saddr[i_watch] == model_saddr_r));
      assert (rel[i_watch] == watch_rel);
      assert (!rel[i_watch] || busy[i_watch]);
      assert (!i_alloc || !busy[i_alloc_idx]);
      assert (!free_ok || !busy[free_idx]);
      assert (free_ok == (busy != '1));
      assert (!held_r || !busy[held_idx_r]);
      assert (!watch_probe_r || probe_hit);
      assert (probe_hit == table_probe_r);

      // the entry written a cycle late is single and not yet stored
      assert ((u_dut.pend_r & (u_dut.pend_r - 1'b1)) == '0);
      assert ((u_dut.pend_r & u_dut.busy_r) == '0);

      cover (held_r && i_alloc && (i_alloc_idx == i_watch));
      cover (model_busy && watch_rel && (holder_r == 2'd2));
      cover (watch_probe_r);
    end
  end

endmodule
