// =============================================================================
// bdz_tag_effect.sv : effects stage of the tag pipeline
// =============================================================================

module bdz_tag_effect
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    localparam int LINES          = (NUM_SETS > TAG_CACHE_SETS) ? TAG_CACHE_SETS : NUM_SETS,
    localparam int PLRU_ADDR_W    = $clog2(LINES / PLRU_PACK),
    localparam int PLRU_WORD_W    = PLRU_PACK * PLRU_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // outcome of the lookup in S2
    input logic                           i_valid,
    input lookup_t                        i_lk,
    input logic                           i_cancel,
    input resource_t                      i_wait_for,
    input logic                           i_keep,
    input logic                           i_is_req,
    input logic                           i_ch,
    input logic                           i_used_chq,
    input logic                           i_used_farq,
    input logic                           i_wdone,
    input logic                           i_wdone_err,
    input logic                           i_rd_hit,
    input chq_t                           i_rd_hit_chq,
    input logic                           i_tag_wr_valid,
    input logic         [  SET_W_MAX-1:0] i_tag_wr_set,
    input logic         [      WAY_W-1:0] i_tag_wr_way,
    input tag_entry_t                     i_tag_wr_entry,
    input logic                           i_tag_wr_own,
    input logic                           i_tag_wr_own_next,
    input logic         [   NUM_WAYS-1:0] i_tag_wr_way_next,
    input logic                           i_same_set_next,
    input logic                           i_plru_we,
    input logic         [PLRU_ADDR_W-1:0] i_plru_addr,
    input logic         [PLRU_WORD_W-1:0] i_plru_data,
    input logic                           i_chq_valid,
    input chq_t                           i_chq,
    input logic         [            1:0] i_farq_valid,
    input farq_t        [            1:0] i_farq,
    input logic                           i_rowwr_valid,
    input rowwr_t                         i_rowwr,
    input logic                           i_evict_valid,
    input evict_t                         i_evict,
    input logic                           i_errrsp_valid,
    input errrsp_t                        i_errrsp,
    input logic                           i_drop_valid,
    input logic         [    WSLOT_W-1:0] i_drop_wslot,
    input logic                           i_touch_upd_valid,
    input logic         [       SB_W-1:0] i_touch_upd_sb,
    input logic                           i_alloc_valid,
    input mt_alloc_t                      i_alloc,
    input logic                           i_victim_valid,
    input mt_alloc_t                      i_victim,
    input logic                           i_alloc_next_set,
    input logic                           i_alloc_next_sb,
    input logic                           i_victim_next_set,
    input logic                           i_victim_next_sb,
    input logic                           i_merge_valid,
    input logic         [       MT_W-1:0] i_merge_id,
    input logic         [    SECTORS-1:0] i_merge_mask,
    input logic                           i_join_valid,
    input logic         [       MT_W-1:0] i_join_id,
    input wait_word_t                     i_join_word,
    input slice_event_t                   i_event,
    input err_event_t                     i_err_event,

    // registered effects, also forwarded to S1 and S2
    output logic                         o_valid,
    output lookup_t                      o_lk,
    output logic                         o_cancel,
    output logic                         o_tag_wr_valid,
    output logic       [  SET_W_MAX-1:0] o_tag_wr_set,
    output logic       [      WAY_W-1:0] o_tag_wr_way,
    output tag_entry_t                   o_tag_wr_entry,
    output logic                         o_tag_wr_own,
    output logic                         o_tag_wr_own_s2,
    output logic       [   NUM_WAYS-1:0] o_tag_wr_way_s2,
    output logic                         o_same_set_s2,
    output logic                         o_plru_we,
    output logic       [PLRU_ADDR_W-1:0] o_plru_addr,
    output logic       [PLRU_WORD_W-1:0] o_plru_data,
    output logic                         o_touch_upd_valid,
    output logic       [       SB_W-1:0] o_touch_upd_sb,
    output logic                         o_alloc_valid,
    output mt_alloc_t                    o_alloc,
    output logic                         o_victim_valid,
    output mt_alloc_t                    o_victim,
    output logic                         o_alloc_s2_set,
    output logic                         o_alloc_s2_sb,
    output logic                         o_victim_s2_set,
    output logic                         o_victim_s2_sb,
    output logic                         o_merge_valid,
    output logic       [       MT_W-1:0] o_merge_id,
    output logic       [    SECTORS-1:0] o_merge_mask,
    output logic                         o_join_valid,
    output logic       [       MT_W-1:0] o_join_id,
    output wait_word_t                   o_join_word,
    output logic                         o_pop_valid,
    output logic       [       MT_W-1:0] o_pop_id,
    output logic                         o_pop_maint,
    output logic                         o_retire_valid,
    output logic                         o_retire_squash,
    output logic                         o_retire_turn,
    output logic       [       MT_W-1:0] o_retire_id,
    output logic                         o_fix_done_valid,
    output logic       [       MT_W-1:0] o_fix_done_id,
    output logic                         o_retry_push,
    output logic                         o_retry_retire,
    output logic                         o_retry_retire_pop,
    output logic                         o_park_push,
    output logic                         o_park_retire,

    // resources for the outcome in S2, and units kept for maintenance
    output logic      o_evict_ok,
    output logic      o_evict_spare,
    output resource_t o_kept,
    output logic      o_rowwr_ok,
    output logic      o_pf_slot_ok,

    // commands to the data side
    output logic           o_chq_valid,
    output chq_t           o_chq,
    output logic     [1:0] o_farq_valid,
    output farq_t    [1:0] o_farq,
    input  logic           i_farq_pf_space,
    input  logic           i_probe_hit,
    output logic           o_pf_drop_valid,
    output mt_done_t       o_pf_drop,
    output logic           o_rowwr_valid,
    output rowwr_t         o_rowwr,
    output logic           o_evict_valid,
    output evict_t         o_evict,
    output logic           o_errrsp_valid,
    output errrsp_t        o_errrsp,
    input  logic           i_evict_credit,
    input  logic           i_rowwr_credit,

    // credits, completions and drops to the router
    output logic   [CH_PER_SLICE-1:0] o_chq_unused,
    output logic                      o_farq_unused,
    output logic                      o_wdone_valid,
    output wdone_t                    o_wdone,
    output logic                      o_drop_valid,
    output logic   [     WSLOT_W-1:0] o_drop_wslot,

    output slice_event_t o_event,
    output err_event_t   o_err_event
);

  localparam int EVICT_CRED_W = $clog2(EVQ_DEPTH + 1);
  localparam int ROWWR_CRED_W = $clog2(ROWWR_DEPTH + 1);

  // ===========================================================================
  // Outcome registers
  // ===========================================================================

  logic    s3_is_req_r;
  logic    s3_ch_r;
  logic    s3_used_chq_r;
  logic    s3_used_farq_r;
  logic    s3_wdone_r;
  logic    s3_wdone_err_r;
  logic    s3_chq_valid_r;
  chq_t    s3_chq_r;
  logic    s3_far_valid_r;
  farq_t   s3_far_r;
  logic    s3_pf_valid_r;
  farq_t   s3_pf_r;
  logic    s3_errrsp_valid_r;
  errrsp_t s3_errrsp_r;
  logic    s3_drop_valid_r;
  logic    s3_keep_r;
  logic    chq_early;

  // A read hit leaves from S2 when this stage sends no command, so commands
  // keep lookup order. Its command comes from a short path beside the
  // outcome, which must agree with it.
  assign chq_early = i_rd_hit && !s3_chq_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid           <= 1'b0;
      o_cancel          <= 1'b0;
      o_tag_wr_valid    <= 1'b0;
      o_plru_we         <= 1'b0;
      o_touch_upd_valid <= 1'b0;
      o_alloc_valid     <= 1'b0;
      o_victim_valid    <= 1'b0;
      o_merge_valid     <= 1'b0;
      o_join_valid      <= 1'b0;
      s3_wdone_r        <= 1'b0;
      s3_chq_valid_r    <= 1'b0;
      s3_far_valid_r    <= 1'b0;
      s3_pf_valid_r     <= 1'b0;
      o_rowwr_valid     <= 1'b0;
      o_evict_valid     <= 1'b0;
      s3_errrsp_valid_r <= 1'b0;
      s3_drop_valid_r   <= 1'b0;
      s3_keep_r         <= 1'b0;
      o_event           <= '0;
      o_err_event       <= '0;
    end else begin
      o_valid           <= i_valid;
      o_cancel          <= i_valid && i_cancel;
      o_tag_wr_valid    <= i_tag_wr_valid;
      o_plru_we         <= i_plru_we;
      o_touch_upd_valid <= i_touch_upd_valid;
      o_alloc_valid     <= i_alloc_valid;
      o_victim_valid    <= i_victim_valid;
      o_merge_valid     <= i_merge_valid;
      o_join_valid      <= i_join_valid;
      s3_wdone_r        <= i_valid && i_wdone;
      s3_chq_valid_r    <= i_chq_valid && !chq_early;
      s3_far_valid_r    <= i_farq_valid[0];
      s3_pf_valid_r     <= i_farq_valid[1];
      o_rowwr_valid     <= i_rowwr_valid;
      o_evict_valid     <= i_evict_valid;
      s3_errrsp_valid_r <= i_errrsp_valid;
      s3_drop_valid_r   <= i_drop_valid;
      s3_keep_r         <= i_valid && i_keep;
      o_event           <= i_event;
      o_err_event       <= i_err_event;
    end
  end

  always_ff @(posedge i_clk) begin
    o_lk            <= i_lk;
    s3_is_req_r     <= i_is_req;
    s3_ch_r         <= i_ch;
    s3_used_chq_r   <= i_used_chq;
    s3_used_farq_r  <= i_used_farq;
    s3_wdone_err_r  <= i_wdone_err;
    o_tag_wr_set    <= i_tag_wr_set;
    o_tag_wr_way    <= i_tag_wr_way;
    o_tag_wr_entry  <= i_tag_wr_entry;
    o_tag_wr_own    <= i_tag_wr_own;
    o_tag_wr_own_s2 <= i_tag_wr_own_next;
    o_tag_wr_way_s2 <= i_tag_wr_way_next;
    o_same_set_s2   <= i_same_set_next;
    o_plru_addr     <= i_plru_addr;
    o_plru_data     <= i_plru_data;
    o_touch_upd_sb  <= i_touch_upd_sb;
    o_alloc         <= i_alloc;
    o_victim        <= i_victim;
    o_alloc_s2_set  <= i_alloc_next_set;
    o_alloc_s2_sb   <= i_alloc_next_sb;
    o_victim_s2_set <= i_victim_next_set;
    o_victim_s2_sb  <= i_victim_next_sb;
    o_merge_id      <= i_merge_id;
    o_merge_mask    <= i_merge_mask;
    o_join_id       <= i_join_id;
    o_join_word     <= i_join_word;
    s3_chq_r        <= i_chq;
    s3_far_r        <= i_farq[0];
    s3_pf_r         <= i_farq[1];
    o_rowwr         <= i_rowwr;
    o_evict         <= i_evict;
    s3_errrsp_r     <= i_errrsp;
    o_drop_wslot    <= i_drop_wslot;
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  assign o_chq_valid    = s3_chq_valid_r || chq_early;
  assign o_chq          = s3_chq_valid_r ? s3_chq_r : i_rd_hit_chq;
  assign o_errrsp_valid = s3_errrsp_valid_r;
  assign o_errrsp       = s3_errrsp_r;

  // Prefetch issue. The hazard probe answers in this stage, and a probe hit
  // drops the prefetch as a failed sector, whose fix-up clears the present
  // bit. The drop is reported a cycle later, once the tracker holds the entry
  // that this stage allocates. A prefetch that finds no space waits in the
  // hold register.
  logic     hold_r;
  farq_t    hold_far_r;
  logic     pf_drop;
  logic     pf_push_new;
  logic     pf_push_hold;
  logic     hold_nxt;
  logic     drop_r;
  mt_done_t drop_done_r;

  assign pf_drop      = s3_pf_valid_r && i_probe_hit;
  assign pf_push_new  = s3_pf_valid_r && !i_probe_hit && !hold_r && i_farq_pf_space;
  assign pf_push_hold = hold_r && i_farq_pf_space;
  assign hold_nxt     = (s3_pf_valid_r && !pf_drop && !pf_push_new) || (hold_r && !pf_push_hold);
  assign o_pf_slot_ok = !hold_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      drop_r <= pf_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold_r) hold_far_r <= s3_pf_r;
    drop_done_r <= '{mt_entry: s3_pf_r.mt_entry, sector: sector_of(s3_pf_r.saddr), err: 1'b1};
  end

  assign o_pf_drop_valid = drop_r;
  assign o_pf_drop       = drop_done_r;

  always_comb begin
    o_farq_valid = {pf_push_new || pf_push_hold, s3_far_valid_r};
    o_farq[0]    = s3_far_r;
    o_farq[1]    = hold_r ? hold_far_r : s3_pf_r;
  end

  // ===========================================================================
  // Units kept for maintenance
  // ===========================================================================

  // Every maintenance lookup that leaves S2 sets the kept flags to the
  // resources that it waits for, so the next unit of each goes to
  // maintenance. A waiting lookup always comes back through S2, so the flags
  // are held no longer than it waits.
  resource_t kept_r;
  logic      s3_short_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r     <= '0;
      s3_short_r <= 1'b0;
    end else begin
      if (i_valid && (i_lk.kind == LK_MAINT)) kept_r <= i_wait_for;
      s3_short_r <= i_valid && (i_wait_for != '0);
    end
  end

  assign o_kept = kept_r;

  // ===========================================================================
  // Credits, completions and tracker bookkeeping
  // ===========================================================================

  logic                    give_back;
  logic [EVICT_CRED_W-1:0] evict_cred_r;
  logic [ROWWR_CRED_W-1:0] rowwr_cred_r;

  assign give_back = o_valid && s3_is_req_r && !o_cancel && !o_join_valid && !s3_keep_r;

  always_comb begin
    o_chq_unused          = '0;
    o_chq_unused[s3_ch_r] = give_back && !s3_used_chq_r;
    o_farq_unused         = give_back && !s3_used_farq_r;
  end

  // a parked write gets its completion at its final lookup
  assign o_wdone_valid = s3_wdone_r;
  assign o_wdone       = '{port: o_lk.req.port, wtag: o_lk.req.req.wtag, err: s3_wdone_err_r};
  assign o_drop_valid  = s3_drop_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_cred_r <= EVICT_CRED_W'(EVQ_DEPTH);
      rowwr_cred_r <= ROWWR_CRED_W'(ROWWR_DEPTH);
    end else begin
      evict_cred_r <= evict_cred_r - EVICT_CRED_W'(o_evict_valid) + EVICT_CRED_W'(i_evict_credit);
      rowwr_cred_r <= rowwr_cred_r - ROWWR_CRED_W'(o_rowwr_valid) + ROWWR_CRED_W'(i_rowwr_credit);
    end
  end

  // the outcome in S2 sees the counters less this stage's use
  assign o_evict_ok = evict_cred_r > EVICT_CRED_W'(o_evict_valid);
  assign o_evict_spare = evict_cred_r > (EVICT_CRED_W'(o_evict_valid) + EVICT_CRED_W'(1));
  assign o_rowwr_ok = rowwr_cred_r > ROWWR_CRED_W'(o_rowwr_valid);

  // parked host lookups go to the retry queue, maintenance ones to the park
  assign o_retry_push = o_valid && o_cancel && !o_lk.from_replay && !o_lk.from_retry
      && (o_lk.kind != LK_FIXUP) && (o_lk.kind != LK_MAINT);
  assign o_retry_retire = o_valid && o_lk.from_retry && (o_lk.kind != LK_MAINT);
  assign o_retry_retire_pop = !o_cancel;
  assign o_park_push = o_valid && o_cancel && !o_lk.from_replay && !o_lk.from_retry
      && (o_lk.kind == LK_MAINT);
  assign o_park_retire = o_valid && o_lk.from_retry && (o_lk.kind == LK_MAINT);

  assign o_retire_valid = o_valid && o_lk.from_replay;
  // a replay that re-arms its line entry stays at the head of the list
  assign o_retire_squash = o_cancel || s3_keep_r;
  assign o_retire_turn = o_retire_valid && s3_short_r && (o_lk.kind == LK_MAINT);
  assign o_retire_id = o_lk.rp_entry;
  assign o_pop_valid = o_retire_valid && !o_cancel && !s3_keep_r && (o_lk.kind != LK_FIXUP);
  assign o_pop_id = o_lk.rp_entry;
  assign o_pop_maint = o_lk.kind == LK_MAINT;
  assign o_fix_done_valid = o_retire_valid && !o_cancel && (o_lk.kind == LK_FIXUP);
  assign o_fix_done_id = o_lk.rp_entry;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_evict_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(evict_cred_r) <= EVQ_DEPTH) && (!o_evict_valid || (evict_cred_r != '0)));

  a_rowwr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(rowwr_cred_r) <= ROWWR_DEPTH) && (!o_rowwr_valid || (rowwr_cred_r != '0)));

  a_pf_commit_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_farq_valid[1] |-> o_pf_slot_ok);

  a_pf_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hold_r && s3_pf_valid_r));

  a_pf_push_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_farq_valid[1] |-> i_farq_pf_space);

  a_short_cancels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_wait_for != '0)) |-> i_cancel);

  a_early_read_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_hit |-> (i_valid && i_chq_valid && (i_chq == i_rd_hit_chq)));

  a_effects_follow_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tag_wr_valid || o_alloc_valid || o_victim_valid || o_merge_valid || o_join_valid
       || s3_chq_valid_r || s3_far_valid_r || o_evict_valid || o_rowwr_valid) |-> o_valid);
`endif

endmodule
