// =============================================================================
// bdz_prefetcher.sv : stride or next-hole sector prefetch with throttle
// =============================================================================

module bdz_prefetcher
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_pf_enable,
    input logic [3:0] i_pf_threshold,

    // compare stage
    input  logic                             i_q_valid,
    input  logic [ SADDR_W-1:0]              i_q_saddr,
    input  logic [NUM_WAYS-1:0]              i_q_hit,
    input  logic [NUM_WAYS-1:0][SECTORS-1:0] i_q_present,
    output logic                             o_probe_valid,
    output logic [ SADDR_W-1:0]              o_probe_saddr,

    // action stage
    output logic                    o_cand_valid,
    output logic [SECTOR_IDX_W-1:0] o_cand_sector,
    output logic                    o_allow,
    input  logic                    i_s3_access,
    input  logic                    i_s3_pf_ok,
    input  logic                    i_s3_issue,
    output logic                    o_throttled,

    // a prefetch issued two cycles ago was dropped by the hazard probe
    input logic i_pf_drop
);

  localparam int STRIDE_IDX_W = $clog2(STRIDE_ENTRIES);
  localparam int PF_IDX_W = $clog2(PF_ENTRIES);
  localparam int JUDGED = 16;

  typedef struct packed {
    logic                    valid;
    logic [SB_W-1:0]         sb;
    logic [SECTOR_IDX_W-1:0] last;
    logic [SECTOR_IDX_W-1:0] prev;
    logic                    two;
  } stride_t;

  // ===========================================================================
  // Stride tracker
  // ===========================================================================

  stride_t [STRIDE_ENTRIES-1:0] stride_r;
  logic    [  STRIDE_IDX_W-1:0] stride_ptr_r;

  logic    [          SB_W-1:0] q_sb;
  logic    [  SECTOR_IDX_W-1:0] q_sector;
  logic                         q_match;
  logic    [  STRIDE_IDX_W-1:0] q_idx;
  stride_t                      q_entry;

  // action-stage copy
  logic                         s3_valid_r;
  logic    [          SB_W-1:0] s3_sb_r;
  logic    [  SECTOR_IDX_W-1:0] s3_sector_r;
  logic                         s3_match_r;
  logic    [  STRIDE_IDX_W-1:0] s3_idx_r;
  stride_t                      s3_entry_r;
  stride_t                      s3_update;
  logic    [  STRIDE_IDX_W-1:0] s3_slot;

  assign q_sb     = sb_of(i_q_saddr);
  assign q_sector = sector_of(i_q_saddr);

  // The pointer steps a cycle after the action stage, and a step still
  // pending is added here, so that two new superblocks in a row get two
  // slots.
  logic step_r;

  // entry after the access in the action stage
  always_comb begin
    s3_update       = s3_entry_r;
    s3_update.valid = 1'b1;
    s3_update.sb    = s3_sb_r;
    s3_update.last  = s3_sector_r;
    s3_update.prev  = s3_entry_r.last;
    s3_update.two   = s3_match_r;
    s3_slot         = s3_match_r ? s3_idx_r : (stride_ptr_r + STRIDE_IDX_W'(step_r));
  end

  // The table is written a cycle after the action stage, which keeps the
  // access decision off its enables. That write and the access one stage
  // ahead are both forwarded, and the entry being replaced is hidden.
  logic                       wr_valid_r;
  logic    [STRIDE_IDX_W-1:0] wr_slot_r;
  stride_t                    wr_entry_r;

  always_comb begin
    q_match = 1'b0;
    q_idx   = '0;
    q_entry = '0;
    for (int i = 0; i < STRIDE_ENTRIES; i++) begin
      if (stride_r[i].valid && (stride_r[i].sb == q_sb) &&
          !(wr_valid_r && (wr_slot_r == STRIDE_IDX_W'(i)))) begin
        q_match = 1'b1;
        q_idx   = STRIDE_IDX_W'(i);
        q_entry = stride_r[i];
      end
    end
    if (wr_valid_r && (wr_entry_r.sb == q_sb)) begin
      q_match = 1'b1;
      q_idx   = wr_slot_r;
      q_entry = wr_entry_r;
    end
    if (s3_valid_r && (s3_sb_r == q_sb)) begin
      q_match = 1'b1;
      q_idx   = s3_slot;
      q_entry = s3_update;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_q_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_sb_r     <= q_sb;
    s3_sector_r <= q_sector;
    s3_match_r  <= q_match;
    s3_idx_r    <= q_idx;
    s3_entry_r  <= q_entry;
  end

  // The action stage's access signal arrives late, so it only reaches
  // flops here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      step_r       <= 1'b0;
      stride_ptr_r <= '0;
    end else begin
      wr_valid_r   <= s3_valid_r && i_s3_access;
      step_r       <= s3_valid_r && i_s3_access && !s3_match_r;
      stride_ptr_r <= stride_ptr_r + STRIDE_IDX_W'(step_r);
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r  <= s3_slot;
    wr_entry_r <= s3_update;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stride_r <= '0;
    end else if (wr_valid_r) begin
      stride_r[wr_slot_r] <= wr_entry_r;
    end
  end

  // ===========================================================================
  // Candidate
  // ===========================================================================

  logic signed [  SECTOR_IDX_W:0]                   step_old;
  logic signed [  SECTOR_IDX_W:0]                   step_new;
  logic signed [SECTOR_IDX_W+1:0]                   stride_target;
  logic                                             stride_ok;
  logic        [    NUM_WAYS-1:0]                   way_found;
  logic        [    NUM_WAYS-1:0][SECTOR_IDX_W-1:0] way_hole;
  logic                                             hole_found;
  logic        [SECTOR_IDX_W-1:0]                   hole_sector;
  logic                                             cand_valid;
  logic        [SECTOR_IDX_W-1:0]                   cand_sector;

  assign step_old = $signed({1'b0, q_entry.last}) - $signed({1'b0, q_entry.prev});
  assign step_new = $signed({1'b0, q_sector}) - $signed({1'b0, q_entry.last});
  assign stride_target = $signed({2'b00, q_sector}) + step_new;
  assign stride_ok = q_match && q_entry.two && (step_old == step_new) && (step_new != 0)
      && (stride_target >= 0) && (stride_target < $signed(
      (SECTOR_IDX_W + 2)'(SECTORS)
  ));

  // lowest set bit of a sector vector
  function automatic logic [SECTOR_IDX_W-1:0] lowest_sector(input logic [SECTORS-1:0] bits);
    logic [SECTOR_IDX_W-1:0] index;
    index = '0;
    for (int i = SECTORS - 1; i >= 0; i--) begin
      if (bits[i]) index = SECTOR_IDX_W'(i);
    end
    return index;
  endfunction

  // First hole after the demand sector, wrapping. The holes above the
  // sector and all holes are searched side by side, so no rotation sits in
  // front of the search.
  function automatic logic [SECTOR_IDX_W:0] hole_after(input logic [SECTORS-1:0] present,
                                                       input logic [SECTOR_IDX_W-1:0] sector);
    logic [SECTORS-1:0] holes;
    logic [SECTORS-1:0] above;
    holes         = ~present;
    holes[sector] = 1'b0;
    above         = holes & ~((SECTORS'(2) << sector) - SECTORS'(1));
    return {|holes, (above != '0) ? lowest_sector(above) : lowest_sector(holes)};
  endfunction

  // One search per way runs beside the tag compare, which then picks one.
  // A superblock that is not resident takes the next sector.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      {way_found[w], way_hole[w]} = hole_after(i_q_present[w], q_sector);
    end
    hole_found  = 1'b1;
    hole_sector = q_sector + SECTOR_IDX_W'(1);
    if (i_q_hit != '0) begin
      hole_found  = 1'b0;
      hole_sector = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        hole_found  = hole_found | (i_q_hit[w] & way_found[w]);
        hole_sector = hole_sector | (i_q_hit[w] ? way_hole[w] : '0);
      end
    end
  end

  always_comb begin
    cand_valid  = 1'b0;
    cand_sector = hole_sector;
    if (stride_ok) begin
      cand_valid  = 1'b1;
      cand_sector = SECTOR_IDX_W'(stride_target);
    end else if (hole_found) begin
      cand_valid = 1'b1;
    end
  end

  // The probe leaves from flops, so the router answers in the issue stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand_valid  <= 1'b0;
      o_probe_valid <= 1'b0;
    end else begin
      o_cand_valid  <= i_q_valid && cand_valid;
      o_probe_valid <= i_q_valid && cand_valid && i_pf_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cand_sector <= cand_sector;
    o_probe_saddr <= {q_sb, cand_sector};
  end

  // ===========================================================================
  // Recent prefetches
  // ===========================================================================

  logic [PF_ENTRIES-1:0]                pf_valid_r;
  logic [PF_ENTRIES-1:0][PF_HASH_W-1:0] pf_hash_r;
  logic [  PF_IDX_W-1:0]                pf_ptr_r;
  logic [ PF_HASH_W-1:0]                q_hash;
  logic                                 q_pf_hit;
  logic [  PF_IDX_W-1:0]                q_pf_idx;
  logic                                 s3_pf_hit_r;
  logic [  PF_IDX_W-1:0]                s3_pf_idx_r;
  logic [ PF_HASH_W-1:0]                s3_hash_r;
  logic                                 useful;
  logic                                 wasted;

  assign q_hash = pf_hash(i_q_saddr);

  logic [PF_ENTRIES-1:0] pf_match;
  logic [PF_IDX_W:0][PF_ENTRIES-1:0] pf_above;
  logic [PF_ENTRIES-1:0] pf_last;

  always_comb begin
    for (int i = 0; i < PF_ENTRIES; i++) begin
      pf_match[i] = pf_valid_r[i] && (pf_hash_r[i] == q_hash);
    end
  end

  // The highest match wins. The matches above each entry are ORed in
  // log2(PF_ENTRIES) levels, because a priority loop over the compares can be
  // mapped as a chain through every entry.
  assign pf_above[0] = pf_match >> 1;

  for (genvar l = 0; l < PF_IDX_W; l++) begin : g_above
    assign pf_above[l+1] = pf_above[l] | (pf_above[l] >> (1 << l));
  end

  assign pf_last  = pf_match & ~pf_above[PF_IDX_W];
  assign q_pf_hit = (pf_match != '0);

  always_comb begin
    q_pf_idx = '0;
    for (int i = 0; i < PF_ENTRIES; i++) begin
      if (pf_last[i]) begin
        q_pf_idx = q_pf_idx | PF_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pf_hit_r <= q_pf_hit;
    s3_pf_idx_r <= q_pf_idx;
    s3_hash_r   <= q_hash;
  end

  // The access is judged a cycle after the action stage
  logic                 s4_access_r;
  logic                 s4_pf_hit_r;
  logic [ PF_IDX_W-1:0] s4_pf_idx_r;
  logic [PF_HASH_W-1:0] s4_hash_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_access_r <= 1'b0;
    end else begin
      s4_access_r <= s3_valid_r && i_s3_access;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_pf_hit_r <= s3_pf_hit_r;
    s4_pf_idx_r <= s3_pf_idx_r;
    s4_hash_r   <= s3_hash_r;
  end

  // A prefetch enters the table once the hazard probe has let it go, two
  // cycles after its issue, so one that is dropped is never recorded or
  // judged. This also keeps the late issue off the table's enables.
  logic [1:0]                pend_valid_r;
  logic [1:0][PF_HASH_W-1:0] pend_hash_r;
  logic                      enter;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= {pend_valid_r[0], i_s3_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pend_hash_r <= {pend_hash_r[0], pf_hash({s3_sb_r, o_cand_sector})};
  end

  assign enter = pend_valid_r[1] && !i_pf_drop;

  // the entry may have been replaced since the compare stage
  assign useful = s4_access_r && s4_pf_hit_r && pf_valid_r[s4_pf_idx_r]
      && (pf_hash_r[s4_pf_idx_r] == s4_hash_r);
  assign wasted = enter && pf_valid_r[pf_ptr_r] && !(useful && (s4_pf_idx_r == pf_ptr_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_valid_r <= '0;
      pf_ptr_r   <= '0;
    end else begin
      if (useful) pf_valid_r[s4_pf_idx_r] <= 1'b0;
      if (enter) begin
        pf_valid_r[pf_ptr_r] <= 1'b1;
        pf_ptr_r             <= pf_ptr_r + PF_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) pf_hash_r[pf_ptr_r] <= pend_hash_r[1];
  end

  // ===========================================================================
  // Accuracy throttle
  // ===========================================================================

  // Outcomes of the last 16 judged prefetches, one bit each, all useful
  // after reset. A cycle can judge two, one useful and one replaced.
  logic [JUDGED-1:0] judged_r;
  logic [JUDGED-1:0] judged_nxt;
  logic              throttled_r;
  logic [       3:0] skip;

  // Outcomes are judged a cycle after the action stage, and the throttle
  // follows the judged bits a cycle later still, which keeps the shift and
  // the count off the action stage.
  logic              useful_r;
  logic              wasted_r;

  always_comb begin
    judged_nxt = judged_r;
    if (useful_r) judged_nxt = {judged_nxt[JUDGED-2:0], 1'b1};
    if (wasted_r) judged_nxt = {judged_nxt[JUDGED-2:0], 1'b0};
  end

  // The action stage's prefetch choice arrives late, so the skip count
  // takes it from a flop. The count of this cycle is its registered value
  // of the last cycle stepped by last cycle's choice, which gives the same
  // counts as a count stepped in the action stage.
  logic       pf_ok_r;
  logic       skip_clear_r;
  logic [3:0] skip_last_r;
  logic       blocked_r;

  assign skip = skip_clear_r ? 4'd0 : (skip_last_r + 4'(pf_ok_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      useful_r     <= 1'b0;
      wasted_r     <= 1'b0;
      judged_r     <= '1;
      throttled_r  <= 1'b0;
      pf_ok_r      <= 1'b0;
      skip_clear_r <= 1'b1;
      skip_last_r  <= '0;
      blocked_r    <= 1'b0;
    end else begin
      useful_r     <= useful;
      wasted_r     <= wasted;
      judged_r     <= judged_nxt;
      throttled_r  <= $countones(judged_r) < int'(i_pf_threshold);
      pf_ok_r      <= i_s3_pf_ok;
      skip_clear_r <= !throttled_r;
      skip_last_r  <= skip;
      blocked_r    <= i_pf_enable && !o_allow;
    end
  end

  // every 16th candidate goes out while throttled
  assign o_allow     = i_pf_enable && (!throttled_r || (skip == 4'd15));

  // a candidate held back, a cycle after the action stage
  assign o_throttled = pf_ok_r && blocked_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_drop_follows_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_drop |-> pend_valid_r[1]);

  a_issue_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s3_issue |-> (o_allow && o_cand_valid));

  // the recent-prefetch pick is the highest matching entry
  always_comb begin
    if (!$isunknown(pf_match)) begin
      assert ($onehot0(pf_last));
      assert (q_pf_hit == (pf_last != '0));
      for (int i = 0; i < PF_ENTRIES; i++) begin
        if (pf_match[i]) begin
          assert (int'(q_pf_idx) >= i);
        end
      end
      assert (!q_pf_hit || pf_match[q_pf_idx]);
    end
  end

`endif

endmodule
