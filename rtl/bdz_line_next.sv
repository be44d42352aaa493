// =============================================================================
// bdz_line_next.sv : next-line tag block fetch with throttle
// =============================================================================

module bdz_line_next
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS = 262144,
    localparam int SET_W    = $clog2(NUM_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0] i_pf_threshold,

    // line allocations and next-bit outcomes from the effects stage
    input logic            i_ln_alloc_valid,
    input logic [SB_W-1:0] i_ln_alloc_sb,
    input logic            i_ln_use,
    input logic            i_ln_waste,

    // probe of the next line, lowest S0 priority
    output logic                 o_probe_valid,
    output logic [SET_W_MAX-1:0] o_probe_set,
    input  logic                 i_probe_ready
);

  localparam int JUDGED = 16;
  localparam int AGE_W = 6;
  localparam int AGE_LIMIT = 63;
  localparam int SKIP_W = 4;
  localparam logic [SKIP_W-1:0] SKIP_PASS = '1;

  // ===========================================================================
  // Next superblock of the slice
  // ===========================================================================

  logic            cand_valid_r;
  logic [SB_W-1:0] cand_sb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= i_ln_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ln_alloc_valid) cand_sb_r <= next_line_sb(i_ln_alloc_sb);
  end

  // ===========================================================================
  // Accuracy throttle
  // ===========================================================================

  // Outcomes of the last 16 judged next-line fills, all used after reset. A
  // cycle can judge two, one used and one replaced.
  logic [JUDGED-1:0] judged_r;
  logic [JUDGED-1:0] judged_nxt;
  logic              use_r;
  logic              waste_r;
  logic              throttled_r;
  logic [SKIP_W-1:0] skip_r;
  logic              pass;

  always_comb begin
    judged_nxt = judged_r;
    if (waste_r) judged_nxt = {judged_nxt[JUDGED-2:0], 1'b0};
    if (use_r) judged_nxt = {judged_nxt[JUDGED-2:0], 1'b1};
  end

  // every 16th candidate goes out while throttled
  assign pass = !throttled_r || (skip_r == SKIP_PASS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judged_r    <= '1;
      use_r       <= 1'b0;
      waste_r     <= 1'b0;
      throttled_r <= 1'b0;
      skip_r      <= '0;
    end else begin
      judged_r    <= judged_nxt;
      use_r       <= i_ln_use;
      waste_r     <= i_ln_waste;
      throttled_r <= $countones(judged_r) < int'(i_pf_threshold);
      if (!throttled_r) skip_r <= '0;
      else if (cand_valid_r) skip_r <= skip_r + 1'b1;
    end
  end

  // ===========================================================================
  // Probe slot
  // ===========================================================================

  // A candidate that finds the slot taken is dropped, and a probe that S0
  // has not taken within 64 cycles is dropped too.
  logic                 probe_valid_r;
  logic [SET_W_MAX-1:0] probe_set_r;
  logic [    AGE_W-1:0] probe_age_r;
  logic                 probe_load;
  logic                 probe_drop;

  assign probe_load = cand_valid_r && pass && (!probe_valid_r || i_probe_ready);
  assign probe_drop = probe_valid_r && !i_probe_ready && (probe_age_r == AGE_W'(AGE_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= 1'b0;
      probe_age_r   <= '0;
    end else if (probe_load) begin
      probe_valid_r <= 1'b1;
      probe_age_r   <= '0;
    end else if (i_probe_ready || probe_drop) begin
      probe_valid_r <= 1'b0;
    end else if (probe_valid_r) begin
      probe_age_r <= probe_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_load) probe_set_r <= set_of(cand_sb_r, SET_W);
  end

  assign o_probe_valid = probe_valid_r;
  assign o_probe_set   = probe_set_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_probe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_probe_valid && !i_probe_ready && !probe_drop && !probe_load |=> o_probe_valid
        && $stable(
      o_probe_set
  ));

  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_ready |-> o_probe_valid);
`endif

endmodule
