// =============================================================================
// bdz_cov_tag_action.sv : tag pipeline outcome by lookup source
// =============================================================================

module bdz_cov_tag_action_points
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter bit DRAM_TAGS = 1'b0
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input lookup_t               i_lk,
    input logic                  o_ev_hit,
    input logic                  o_ev_miss,
    input logic                  o_alloc_valid,
    input mt_alloc_t             o_alloc,
    input logic                  o_victim_valid,
    input logic                  o_join_valid,
    input logic                  o_merge_valid,
    input logic                  o_chq_valid,
    input logic       [     1:0] o_farq_valid,
    input farq_t      [     1:0] o_farq,
    input logic                  o_evict_valid,
    input evict_t                o_evict,
    input logic                  o_errrsp_valid,
    input logic                  o_tag_wr_valid,
    input logic                  o_cancel
);

  // Sources
  logic new_req;
  logic replay;
  logic retry;
  logic maint;
  logic fixup;

  assign new_req = i_valid && (i_lk.kind == LK_REQ) && !i_lk.from_replay && !i_lk.from_retry;
  assign replay  = i_valid && (i_lk.kind == LK_REQ) && i_lk.from_replay;
  assign retry   = i_valid && (i_lk.kind == LK_REQ) && i_lk.from_retry;
  assign maint   = i_valid && (i_lk.kind == LK_MAINT);
  assign fixup   = i_valid && (i_lk.kind == LK_FIXUP);

  // Outcomes
  logic fill;
  logic rmw;
  logic far_kind_seen [4];
  logic dirty_evict;

  assign fill        = o_alloc_valid && (o_alloc.kind == MT_FILL);
  assign rmw         = o_alloc_valid && (o_alloc.kind == MT_RMW);
  assign dirty_evict = o_evict_valid && (o_evict.dirty != '0);
  for (genvar k = 0; k < 4; k++) begin : g_far
    assign far_kind_seen[k] = (o_farq_valid[0] && (o_farq[0].kind == far_kind_e'(k)))
                           || (o_farq_valid[1] && (o_farq[1].kind == far_kind_e'(k)));
  end

`define BDZ_COVER(name, source, outcome) \
  c_``name: cover property (@(posedge i_clk) disable iff (!i_rst_n) (source) && !o_cancel && (outcome));

  // New host lookups
  `BDZ_COVER(new_hit, new_req, o_ev_hit && o_chq_valid)
  `BDZ_COVER(new_fill, new_req, fill)
  `BDZ_COVER(new_rmw, new_req, rmw)
  `BDZ_COVER(new_victim, new_req, o_victim_valid)
  `BDZ_COVER(new_dirty_evict, new_req, dirty_evict)
  `BDZ_COVER(new_join, new_req, o_join_valid)
  `BDZ_COVER(new_merge, new_req, o_merge_valid)
  `BDZ_COVER(new_bypass, new_req, far_kind_seen[FAR_BYPASS])
  `BDZ_COVER(new_around, new_req, far_kind_seen[FAR_AROUND])
  `BDZ_COVER(new_prefetch, new_req, far_kind_seen[FAR_PREFETCH])
  `BDZ_COVER(new_error, new_req, o_errrsp_valid)

  // Replays from a wait list
  `BDZ_COVER(replay_hit, replay, o_ev_hit && o_chq_valid)
  `BDZ_COVER(replay_fill, replay, fill)
  `BDZ_COVER(replay_rearm, replay, o_alloc_valid && o_alloc.rearm)
  `BDZ_COVER(replay_around, replay, far_kind_seen[FAR_AROUND])

  // Re-issues from the retry queue
  `BDZ_COVER(retry_hit, retry, o_ev_hit && o_chq_valid)
  `BDZ_COVER(retry_fill, retry, fill)
  `BDZ_COVER(retry_join, retry, o_join_valid)
  `BDZ_COVER(retry_around, retry, far_kind_seen[FAR_AROUND])

  // Maintenance and fix-up lookups
  `BDZ_COVER(maint_evict, maint, dirty_evict)
  `BDZ_COVER(maint_tag_write, maint, o_tag_wr_valid)
  `BDZ_COVER(fixup_tag_write, fixup, o_tag_wr_valid)

`undef BDZ_COVER

  // Cancelled lookups
  c_new_cancel: cover property (@(posedge i_clk) disable iff (!i_rst_n) new_req && o_cancel);
  c_replay_cancel: cover property (@(posedge i_clk) disable iff (!i_rst_n) replay && o_cancel);
  c_retry_cancel: cover property (@(posedge i_clk) disable iff (!i_rst_n) retry && o_cancel);

  // A replay's own entry owns its superblock, so a replay re-arms that entry
  // and never joins a wait list. With tags in DRAM a waiter of a line entry
  // that finds the line holding another set joins that entry's list again.
  logic line_replay;
  assign line_replay = DRAM_TAGS && (i_lk.rp_entry >= MT_W'(MT_ENTRIES - LINE_ENTRIES));

  a_replay_never_joins: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay && !line_replay && !o_cancel |-> !o_join_valid);

endmodule

bind bdz_tag_action bdz_cov_tag_action_points #(
    .DRAM_TAGS(NUM_SETS > TAG_CACHE_SETS)
) u_cov_points (.*);
