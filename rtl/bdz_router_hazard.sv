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

    // table contents for the request compares
    output logic [WSLOTS-1:0]              o_busy,
    output logic [WSLOTS-1:0]              o_rel,
    output logic [WSLOTS-1:0][SADDR_W-1:0] o_saddr,

    // prefetch probe
    input  logic               i_probe_valid,
    input  logic [SADDR_W-1:0] i_probe_saddr,
    output logic               o_probe_hit
);

  // ===========================================================================
  // Table
  // ===========================================================================

  logic [WSLOTS-1:0]              busy_r;
  logic [WSLOTS-1:0][SADDR_W-1:0] saddr_r;
  logic [WSLOTS-1:0]              rel;
  logic [WSLOTS-1:0]              alloc_onehot;
  logic [WSLOTS-1:0]              unused_free_onehot;
  logic [WSLOTS-1:0]              probe_match;
  logic                           probe_hit_r;

  always_comb begin
    rel = i_slc_rel_mask;
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (i_chan_rel_valid[c]) begin
        rel[i_chan_rel_wslot[c]] = 1'b1;
      end
    end
  end

  assign alloc_onehot = i_alloc ? (WSLOTS'(1) << i_alloc_idx) : '0;

  bdz_ffs #(
      .N(WSLOTS)
  ) u_free (
      .i_vec   (~busy_r),
      .o_valid (o_free_ok),
      .o_idx   (o_free_idx),
      .o_onehot(unused_free_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r & ~rel) | alloc_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      saddr_r[i_alloc_idx] <= i_alloc_saddr;
    end
  end

  assign o_busy  = busy_r;
  assign o_rel   = rel;
  assign o_saddr = saddr_r;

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
                     ((|probe_match) || (i_alloc && (i_alloc_saddr == i_probe_saddr)));
    end
  end

  assign o_probe_hit = probe_hit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !busy_r[i_alloc_idx]);

  a_release_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel & ~busy_r) == '0);

  a_channel_releases_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_chan_rel_valid) |-> (i_chan_rel_wslot[0] != i_chan_rel_wslot[1]));

  a_channel_slice_release_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_chan_rel_valid[0] && i_slc_rel_mask[i_chan_rel_wslot[0]]) ||
       (i_chan_rel_valid[1] && i_slc_rel_mask[i_chan_rel_wslot[1]])) == 1'b0);

  a_free_offer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_ok |-> !busy_r[o_free_idx]);

  a_free_offer_when_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_ok == (busy_r != '1));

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
      saddr_differs[k] = (saddr_r[k] != shadow_saddr_r[k]);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == shadow_busy_r);

  a_saddr_matches_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (shadow_busy_r & saddr_differs) == '0);

  a_probe_matches_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_hit == shadow_probe_hit_r);
`endif

endmodule
