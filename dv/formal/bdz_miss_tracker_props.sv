// =============================================================================
// bdz_miss_tracker_props.sv : miss tracker ownership and wait-list properties
// =============================================================================

module bdz_miss_tracker_props
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    // follow a new pair of joins once the last one has left
    parameter bit ROLL    = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry table, read from the tracker
    input logic [ENTRIES-1:0]                valid_r,
    input logic [ENTRIES-1:0][     SB_W-1:0] sb_r,
    input logic [ENTRIES-1:0][SET_W_MAX-1:0] set_r,
    input logic [ENTRIES-1:0][    WAY_W-1:0] way_r,
    input logic [ENTRIES-1:0]                has_way_r,

    // updates
    input logic                     i_alloc_valid,
    input mt_alloc_t                i_alloc,
    input logic                     i_victim_valid,
    input mt_alloc_t                i_victim,
    input logic                     i_merge_valid,
    input logic       [   MT_W-1:0] i_merge_id,
    input logic       [SECTORS-1:0] i_merge_mask,
    input logic                     i_join_valid,
    input logic       [   MT_W-1:0] i_join_id,
    input wait_word_t               i_join_word,
    input logic                     i_pop_valid,
    input logic       [   MT_W-1:0] i_pop_id,
    input logic                     i_fix_done_valid,
    input logic       [   MT_W-1:0] i_fix_done_id,
    input logic       [        1:0] i_mt_done_valid,
    input mt_done_t   [        1:0] i_mt_done,
    input logic                     i_pf_drop_valid,
    input mt_done_t                 i_pf_drop,
    input logic                     i_evict_readout_valid,
    input logic       [   MT_W-1:0] i_evict_readout_entry,
    input logic                     i_evict_wb_valid,
    input logic       [   MT_W-1:0] i_evict_wb_entry,

    // replays
    input logic    o_rp_valid,
    input lookup_t o_rp,
    input logic    i_rp_take,

    // joins followed: the first marked join, then the next join to its entry
    input logic i_mark,

    // two entries compared by the proof, which checks one pair at a time
    input logic [MT_W-1:0] i_pair_a,
    input logic [MT_W-1:0] i_pair_b
);

  // ===========================================================================
  // Work owed per entry
  // ===========================================================================

  // An entry may be released only when every pending sector has completed,
  // every awaited write-back and read-out has arrived, no fix-up is owed and
  // its list is empty.
  logic [ENTRIES-1:0][SECTORS-1:0] pend_r;
  logic [ENTRIES-1:0]              wb_r;
  logic [ENTRIES-1:0]              row_r;
  logic [ENTRIES-1:0]              err_r;
  logic [ENTRIES-1:0][NODE_W:0]    listed_r;
  logic [ENTRIES-1:0]              valid_q;
  logic [ENTRIES-1:0]              released;
  logic [ENTRIES-1:0][SECTORS-1:0] pend_nxt;

  assign released = valid_q & ~valid_r;

  // completions clear before a merge of the same cycle adds
  always_comb begin
    pend_nxt = pend_r;
    for (int l = 0; l < 2; l++) begin
      if (i_mt_done_valid[l]) pend_nxt[i_mt_done[l].mt_entry][i_mt_done[l].sector] = 1'b0;
    end
    if (i_pf_drop_valid) pend_nxt[i_pf_drop.mt_entry][i_pf_drop.sector] = 1'b0;
    if (i_merge_valid) pend_nxt[i_merge_id] = pend_nxt[i_merge_id] | i_merge_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r   <= '0;
      wb_r     <= '0;
      row_r    <= '0;
      err_r    <= '0;
      listed_r <= '0;
      valid_q  <= '0;
    end else begin
      valid_q <= valid_r;
      pend_r  <= pend_nxt;
      for (int l = 0; l < 2; l++) begin
        if (i_mt_done_valid[l] && i_mt_done[l].err) err_r[i_mt_done[l].mt_entry] <= 1'b1;
      end
      if (i_pf_drop_valid && i_pf_drop.err) err_r[i_pf_drop.mt_entry] <= 1'b1;
      if (i_fix_done_valid) err_r[i_fix_done_id] <= 1'b0;
      if (i_evict_wb_valid) wb_r[i_evict_wb_entry] <= 1'b0;
      if (i_evict_readout_valid) row_r[i_evict_readout_entry] <= 1'b0;
      if (i_join_valid) listed_r[i_join_id] <= listed_r[i_join_id] + 1'b1;
      if (i_pop_valid) listed_r[i_pop_id] <= listed_r[i_pop_id] - 1'b1;
      // a line waiter popped and joined again in one cycle
      if (i_join_valid && i_pop_valid && (i_join_id == i_pop_id)) begin
        listed_r[i_join_id] <= listed_r[i_join_id];
      end
      // a victim waits only for its write-backs, whatever pending it carries
      if (i_victim_valid) begin
        pend_r[i_victim.id] <= '0;
        wb_r[i_victim.id]   <= i_victim.wb_wait;
        row_r[i_victim.id]  <= i_victim.has_way && !i_victim.row_ok;
        err_r[i_victim.id]  <= 1'b0;
      end
      if (i_alloc_valid) begin
        pend_r[i_alloc.id] <= i_alloc.pending;
        wb_r[i_alloc.id]   <= i_alloc.wb_wait;
        row_r[i_alloc.id]  <= i_alloc.has_way && !i_alloc.row_ok;
        err_r[i_alloc.id]  <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Followed joins
  // ===========================================================================

  // Join A is the marked one, B the next join to the same entry. Each counts
  // its emissions on o_rp, and a pop of its entry while it is the emitted
  // head ends it.
  logic              a_live_r;
  logic              b_live_r;
  logic              a_done_r;
  logic              b_done_r;
  logic [  MT_W-1:0] entry_r;
  wait_word_t        a_word_r;
  wait_word_t        b_word_r;
  logic [       3:0] a_emits_r;
  logic [       3:0] b_emits_r;
  logic              a_emit;
  logic              b_emit;
  logic              a_head_r;
  logic              b_head_r;
  logic              rp_take;

  function automatic logic same_word(input lookup_t rp, input wait_word_t word);
    return (rp.req == word.req) && (rp.maint == word.maint);
  endfunction

  assign rp_take = o_rp_valid && i_rp_take;
  assign a_emit  = rp_take && a_live_r && (o_rp.rp_entry == entry_r) && same_word(o_rp, a_word_r);
  assign b_emit  = rp_take && b_live_r && (o_rp.rp_entry == entry_r) && same_word(o_rp, b_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_live_r  <= 1'b0;
      b_live_r  <= 1'b0;
      a_done_r  <= 1'b0;
      b_done_r  <= 1'b0;
      a_emits_r <= '0;
      b_emits_r <= '0;
    end else begin
      if (i_join_valid && !a_live_r && !a_done_r && i_mark) begin
        a_live_r <= 1'b1;
        entry_r  <= i_join_id;
        a_word_r <= i_join_word;
      end
      if (i_join_valid && a_live_r && !b_live_r && !b_done_r && (i_join_id == entry_r)) begin
        b_live_r <= 1'b1;
        b_word_r <= i_join_word;
      end
      if (ROLL && a_done_r && !b_live_r && !i_join_valid) begin
        a_done_r  <= 1'b0;
        b_done_r  <= 1'b0;
        a_emits_r <= '0;
        b_emits_r <= '0;
      end
      if (a_emit) a_emits_r <= a_emits_r + 1'b1;
      if (b_emit) b_emits_r <= b_emits_r + 1'b1;

      // the list head leaves first, so the first pop after A joined is A's
      if (i_pop_valid && a_live_r && (i_pop_id == entry_r) && a_head_r) begin
        a_live_r <= 1'b0;
        a_done_r <= 1'b1;
      end else if (i_pop_valid && b_live_r && (i_pop_id == entry_r) && b_head_r) begin
        b_live_r <= 1'b0;
        b_done_r <= 1'b1;
      end
    end
  end

  // Waiters ahead of A and of B, counted down by the pops of the entry
  logic [NODE_W:0] a_ahead_r;
  logic [NODE_W:0] b_ahead_r;

  assign a_head_r = a_ahead_r == '0;
  assign b_head_r = b_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (i_join_valid && !a_live_r && !a_done_r && i_mark) begin
      a_ahead_r <= listed_r[i_join_id] - NODE_W'(i_pop_valid && (i_pop_id == i_join_id));
    end else if (i_pop_valid && a_live_r && (i_pop_id == entry_r) && !a_head_r) begin
      a_ahead_r <= a_ahead_r - 1'b1;
    end
    if (i_join_valid && a_live_r && !b_live_r && !b_done_r && (i_join_id == entry_r)) begin
      b_ahead_r <= listed_r[i_join_id] - NODE_W'(i_pop_valid && (i_pop_id == i_join_id));
    end else if (i_pop_valid && b_live_r && (i_pop_id == entry_r) && !b_head_r) begin
      b_ahead_r <= b_ahead_r - 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic sb_single;
  logic way_single;

`ifdef FORMAL
  assign sb_single = (i_pair_a == i_pair_b) || !valid_r[i_pair_a] || !valid_r[i_pair_b] ||
                     (sb_r[i_pair_a] != sb_r[i_pair_b]);
  assign way_single = (i_pair_a == i_pair_b) || !valid_r[i_pair_a] || !valid_r[i_pair_b] ||
                      !has_way_r[i_pair_a] || !has_way_r[i_pair_b] ||
                      (set_r[i_pair_a] != set_r[i_pair_b]) || (way_r[i_pair_a] != way_r[i_pair_b]);
`else
  always_comb begin
    sb_single  = 1'b1;
    way_single = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (valid_r[e] && valid_r[f] && (sb_r[e] == sb_r[f])) sb_single = 1'b0;
        if (valid_r[e] && valid_r[f] && has_way_r[e] && has_way_r[f] &&
            (set_r[e] == set_r[f]) && (way_r[e] == way_r[f])) begin
          way_single = 1'b0;
        end
      end
    end
  end
`endif

  logic release_ok;
  logic kept_a;
  logic kept_b;
  logic a_popped_head;
  logic b_popped_head;
  logic order_ok;
  logic no_replay_after_pop;

  always_comb begin
    release_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (released[e] && ((pend_r[e] != '0) || wb_r[e] || row_r[e] || err_r[e] ||
                          (listed_r[e] != '0))) begin
        release_ok = 1'b0;
      end
    end
  end

  assign kept_a = !a_live_r || valid_r[entry_r];
  assign kept_b = !b_live_r || valid_r[entry_r];
  assign order_ok = !b_emit || a_done_r || (a_emits_r > b_emits_r);
  assign no_replay_after_pop =
      !(rp_take && a_done_r && (o_rp.rp_entry == entry_r) && same_word(o_rp, a_word_r) &&
        !(b_live_r && (b_word_r == a_word_r)));

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (sb_single);
      assert (way_single);
      assert (release_ok);
      assert (kept_a);
      assert (kept_b);
      assert (order_ok);
      assert (no_replay_after_pop);
    end
  end
`else
  a_mt_sb_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sb_single);

  a_mt_way_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) way_single);

  a_mt_release_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_ok);

  a_mt_waiter_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (a_live_r || b_live_r) |-> valid_r[entry_r]);

  a_mt_replay_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_emit |-> (a_done_r || (a_emits_r > b_emits_r)));

  a_mt_no_replay_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_replay_after_pop);

  c_mt_order_checked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_emit && !a_done_r);

  c_mt_pair_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_live_r && i_pop_valid &&
      (i_pop_id == entry_r) && b_head_r);

  c_mt_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) released != '0);

  // activity counts, printed so that a run that checked nothing is seen
  int unsigned order_checks = 0;
  int unsigned pairs_done = 0;
  int unsigned releases = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (b_emit && !a_done_r) order_checks <= order_checks + 1;
      if (b_live_r && i_pop_valid && (i_pop_id == entry_r) && b_head_r) pairs_done <= pairs_done + 1;
      releases <= releases + 32'($countones(released));
    end
  end

  final $display("%m: %0d replay order checks, %0d pairs popped, %0d releases",
                 order_checks, pairs_done, releases);
`endif

endmodule
