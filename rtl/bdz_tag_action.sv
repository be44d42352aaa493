// =============================================================================
// bdz_tag_action.sv : outcome of one lookup
// =============================================================================

module bdz_tag_action
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int SLICE_ID       = 0
) (
    // clock and reset serve the assertions only
    input logic i_clk,
    input logic i_rst_n,

    // lookup and its forwarded view of the set
    input logic                       i_valid,
    input lookup_t                    i_lk,
    input tag_entry_t [ NUM_WAYS-1:0] i_view,
    input logic       [ NUM_WAYS-1:0] i_ce,
    input logic       [ NUM_WAYS-1:0] i_ue,
    input logic       [ NUM_WAYS-1:0] i_hit_vec,
    input logic       [ NUM_WAYS-1:0] i_en,
    input logic       [TAG_W_MAX-1:0] i_tag,
    input logic       [   PLRU_W-1:0] i_plru_bits,
    input logic                       i_touched,
    input logic                       i_retry_match,
    input logic                       i_evict_ok,
    input logic                       i_evict_spare,
    input logic                       i_rowwr_ok,
    // the prefetch threshold is read by the prefetcher
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_cfg_t                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ NUM_WAYS-1:0] i_way_alloc_en,
    input logic                       i_farq_pf_space,

    // miss tracker
    input  logic                                i_own_hit,
    input  logic       [    MT_W-1:0]           i_own_id,
    input  logic       [NUM_WAYS-1:0]           i_owned_ways,
    // the set and way of the entry are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mt_state_t                           i_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [         1:0]           i_free_ok,
    input  logic       [         1:0][MT_W-1:0] i_free_id,
    input  logic                                i_node_ok,
    input  logic                                i_free_three,
    input  logic                                i_node_spare,
    input  resource_t                           i_kept,
    output resource_t                           o_wait_for,
    output logic                                o_alloc_valid,
    output mt_alloc_t                           o_alloc,
    output logic                                o_victim_valid,
    output mt_alloc_t                           o_victim,
    output logic                                o_merge_valid,
    output logic       [    MT_W-1:0]           o_merge_id,
    output logic       [ SECTORS-1:0]           o_merge_mask,
    output logic                                o_join_valid,
    output logic       [    MT_W-1:0]           o_join_id,
    output wait_word_t                          o_join_word,

    // tag cache
    input  logic        [ NUM_WAYS-1:0] i_line_match,
    input  line_state_t                 i_line_state,
    input  logic                        i_line_holds,
    input  line_op_e                    i_line_op,
    input  logic                        i_line_own_hit,
    input  logic        [     MT_W-1:0] i_line_own_id,
    input  logic                        i_line_own_rearm,
    input  logic                        i_line_free_ok,
    input  logic        [     MT_W-1:0] i_line_free_id,
    input  logic                        i_line_free_two,
    output logic                        o_line_alloc_valid,
    output line_alloc_t                 o_line_alloc,
    output logic                        o_line_keep,
    output logic                        o_line_holds,
    output logic                        o_line_wr_valid,
    output line_state_t                 o_line_wr_state,
    output logic                        o_line_use,
    output logic                        o_line_lost,
    output logic        [SET_W_MAX-1:0] o_line_set,

    // tag write, allocation and victim against the lookup behind
    input  logic [TAG_W_MAX-1:0] i_next_tag,
    output logic                 o_tag_wr_own,
    output logic                 o_tag_wr_own_next,
    output logic [ NUM_WAYS-1:0] o_tag_wr_way_next,
    input  logic [     SB_W-1:0] i_next_sb,
    input  logic [SET_W_MAX-1:0] i_next_set,
    output logic                 o_alloc_next_set,
    output logic                 o_alloc_next_sb,
    output logic                 o_victim_next_set,
    output logic                 o_victim_next_sb,

    // prefetcher
    input  logic                    i_pf_cand_valid,
    input  logic [SECTOR_IDX_W-1:0] i_pf_cand_sector,
    input  logic                    i_pf_allow,
    input  logic                    i_pf_slot_ok,
    output logic                    o_pf_access,
    output logic                    o_pf_ok,
    output logic                    o_pf_issue,

    // tag and pseudo-LRU updates
    output logic                       o_tag_wr_valid,
    output logic       [SET_W_MAX-1:0] o_tag_wr_set,
    output logic       [    WAY_W-1:0] o_tag_wr_way,
    output tag_entry_t                 o_tag_wr_entry,
    output logic                       o_plru_hit,
    output logic       [    WAY_W-1:0] o_plru_way,

    // commands
    output logic                  o_chq_valid,
    output chq_t                  o_chq,
    output logic    [        1:0] o_farq_valid,
    output farq_t   [        1:0] o_farq,
    output logic                  o_rowwr_valid,
    output rowwr_t                o_rowwr,
    output logic                  o_evict_valid,
    output evict_t                o_evict,
    output logic                  o_errrsp_valid,
    output errrsp_t               o_errrsp,
    output logic                  o_drop_valid,
    output logic    [WSLOT_W-1:0] o_drop_wslot,
    output logic                  o_touch_upd_valid,
    output logic    [   SB_W-1:0] o_touch_upd_sb,

    // outcome summary
    output logic       o_cancel,
    output logic       o_is_req,
    output logic       o_ch,
    output logic       o_used_chq,
    output logic       o_used_farq,
    output logic       o_wdone,
    output logic       o_wdone_err,
    output logic       o_rd_hit,
    output logic       o_ev_lookup,
    output logic       o_ev_hit,
    output logic       o_ev_miss,
    output logic       o_ev_alloc,
    output logic       o_ev_evict,
    output err_event_t o_err_event
);

  localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS;
  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = DRAM_TAGS ? $clog2(TAG_CACHE_SETS) : SET_W;
  localparam int LTAG_W = SET_W - LINE_W;
  localparam int TAG_W = 32 - LINE_W;
  localparam int LINE_ID0 = MT_ENTRIES - LINE_ENTRIES;

  // line outcome
  logic                            line_slot;
  logic                            line_entry_rp;
  logic                            owner_lookup;
  logic                            holds;
  logic                            line_case;
  logic                            probe_ok;
  action_e                         line_action;
  logic                            clean_any;
  logic       [         WAY_W-1:0] clean_way;
  logic       [     SET_W_MAX-1:0] held_set;
  logic                            parity_ok;
  logic       [LINE_TAG_W_MAX-1:0] held_tag;

  // lookup fields
  logic                            is_req;
  logic       [  SECTOR_IDX_W-1:0] sector;
  logic       [       SECTORS-1:0] sector_bit;
  logic                            wr;
  logic                            full_sector;
  logic                            whole;
  logic                            ch;
  logic                            hit_any;
  logic       [         WAY_W-1:0] hit_way;
  tag_entry_t                      cur;
  logic                            ue_any;
  logic       [         WAY_W-1:0] ue_way;
  logic                            ce_any;
  logic       [         WAY_W-1:0] ce_way;
  logic                            ce_fix;
  logic                            replay_ok;
  logic                            fix_ok;
  logic                            owned;
  logic                            alloc_ok;
  logic       [      NUM_WAYS-1:0] allowed;
  logic       [      NUM_WAYS-1:0] invalid_allowed;
  logic       [         WAY_W-1:0] victim_way;
  // present bits of the victim are dropped with it
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t                      victim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [         WAY_W-1:0] maint_way;
  tag_entry_t                      maint_entry;
  logic       [          SB_W-1:0] maint_sb;
  logic       [          SB_W-1:0] victim_sb;

  always_comb begin
    is_req      = i_lk.kind == LK_REQ;
    sector      = sector_of(i_lk.req.req.saddr);
    sector_bit  = SECTORS'(1) << sector;
    wr          = i_lk.req.req.write;
    full_sector = &i_lk.req.strb;
    whole       = whole_words(i_lk.req.strb);
    ch          = chan_of(i_lk.set, SET_W);

    hit_any     = |i_hit_vec;
    hit_way     = '0;
    ue_any      = |i_ue && !(DRAM_TAGS && (i_lk.kind == LK_LINE));
    ue_way      = '0;
    ce_any      = |i_ce && !(DRAM_TAGS && (i_lk.kind == LK_LINE));
    ce_way      = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (i_hit_vec[w]) hit_way = WAY_W'(w);
      if (i_ue[w]) ue_way = WAY_W'(w);
      if (i_ce[w]) ce_way = WAY_W'(w);
    end
    cur = i_view[hit_way];
    ce_fix = i_valid && ce_any && !ue_any;

    // A replay stays at the head of its list until it passes here. Replays
    // behind one that was cancelled are cancelled too, to keep arrival order.
    replay_ok = i_sel.valid && i_sel.done && !i_sel.fixup && !i_sel.list_empty
        && (i_sel.head == i_lk.node);
    fix_ok = i_sel.valid && i_sel.done && i_sel.fixup;
    // A replay is only issued once its owner is done, so it acts as if the
    // superblock were free. If it needs an entry it takes its own owner back.
    owned = i_own_hit && (!i_lk.from_replay || line_entry_rp);

    // allocation choice
    alloc_ok = (i_lk.req.req.alloc && i_cfg.alloc_on_hint) || (i_cfg.alloc_on_touch && i_touched);
    allowed = i_cfg.part_mask[i_lk.req.req.part] & i_way_alloc_en & i_en & ~i_owned_ways;
    for (int w = 0; w < NUM_WAYS; w++) invalid_allowed[w] = allowed[w] && !i_view[w].valid;
    victim_way = plru_victim(i_plru_bits, allowed);
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (invalid_allowed[w]) victim_way = WAY_W'(w);
    end
    victim    = i_view[victim_way];
    victim_sb = sb_from(victim.tag, i_lk.set, 1'(SLICE_ID), SET_W);

    // maintenance target
    maint_way   = i_lk.by_way ? i_lk.way : hit_way;
    maint_entry = i_view[maint_way];
    maint_sb    = sb_from(maint_entry.tag, i_lk.set, 1'(SLICE_ID), SET_W);
  end

  // ===========================================================================
  // Line outcome
  // ===========================================================================

  // The line holds the lookup's set when it is valid and its line tag is the
  // lookup's. Only when the parity of the line tag fails is the copy of an
  // entry that checks clean taken instead. Replays and fix-ups of data
  // entries belong to owners of the set that the line holds, so they are
  // performed on it. A replay of a line entry's waiter that finds another
  // set is joined again behind the pass, or re-arms the entry once the pass
  // has ended.
  always_comb begin
    line_slot     = DRAM_TAGS && (i_lk.kind == LK_LINE);
    line_entry_rp = DRAM_TAGS && i_lk.from_replay && (i_lk.rp_entry >= MT_W'(LINE_ID0));
    owner_lookup  = (i_lk.from_replay && !line_entry_rp) || (i_lk.kind == LK_FIXUP);
    clean_any     = 1'b0;
    clean_way     = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (i_en[w] && !i_ue[w]) begin
        clean_any = 1'b1;
        clean_way = WAY_W'(w);
      end
    end
    parity_ok = !(^{i_line_state.tag, i_line_state.parity});
    held_tag  = i_line_state.tag;
    if (!parity_ok) held_tag = stored_line_tag(i_view[clean_way].tag, SET_W, LINE_W);
    held_set = set_from_line(line_of(i_lk.set, LINE_W), held_tag, SET_W, LINE_W);
    if (parity_ok) holds = i_line_holds;
    else holds = i_line_state.valid && ((i_line_match & i_en & ~i_ue) != '0);
    holds = holds || !DRAM_TAGS;
    probe_ok = !holds && !i_line_own_hit && i_line_free_two && !i_kept.line;

    line_case = 1'b0;
    line_action = A_LINE_JOIN;
    if (DRAM_TAGS && !line_slot) begin
      if (!owner_lookup && !line_entry_rp) begin
        line_case   = i_line_own_hit || !holds;
        line_action = i_line_own_hit ? A_LINE_JOIN : A_LINE_ALLOC;
      end else if (line_entry_rp) begin
        line_case   = !holds;
        line_action = i_line_own_rearm ? A_LINE_REARM : A_LINE_REJOIN;
      end
    end
  end

  assign o_line_holds = holds;
  assign o_line_set   = held_set;
  assign o_line_lost  = line_slot && !parity_ok && !clean_any;

  // ===========================================================================
  // Outcome
  // ===========================================================================

  action_e action;

  always_comb begin
    action = A_NONE;
    if (i_valid) begin
      unique case (i_lk.kind)
        LK_REQ: begin
          if (i_lk.from_replay && !replay_ok) action = A_CANCEL;
          else if (!i_lk.from_replay && !i_lk.from_retry && i_retry_match) action = A_CANCEL;
          else if (line_case) action = line_action;
          else if (ue_any) action = A_UE;
          else if (owned) begin
            // a waiter of a line entry sees the state of its own entry, not the owner's
            if (i_sel.done || line_entry_rp) action = A_JOIN;
            else if (!wr && hit_any && cur.present[sector] && !i_sel.pending[sector]
                     && !i_sel.err[sector]) begin
              action = A_READ_HIT;
            end else if (!wr && hit_any && !cur.present[sector] && (i_sel.kind == MT_FILL)
                         && i_sel.has_way && (i_sel.way == hit_way)) begin
              action = A_MERGE;
            end else begin
              action = A_JOIN;
            end
          end else if (hit_any) begin
            if (!wr) action = cur.present[sector] ? A_READ_HIT : A_FILL;
            else if (cur.present[sector]) action = whole ? A_WRITE_HIT : A_RMW;
            else action = full_sector ? A_WRITE_DIRECT : A_FILL;
          end else if (alloc_ok && (allowed != '0)) begin
            action = A_ALLOC;
          end else begin
            action = wr ? A_AROUND : A_BYPASS;
          end
        end
        LK_MAINT: begin
          if (i_lk.from_replay && !replay_ok) action = A_CANCEL;
          else if (line_case) action = line_action;
          else if (i_lk.maint.op == MOP_INIT) action = A_M_INIT;
          else if (ue_any) action = A_UE;
          else if (owned) action = A_JOIN;
          else if (!i_lk.by_way && !hit_any) action = A_NONE;
          else if (!i_en[maint_way] || !maint_entry.valid) action = A_NONE;
          else if (maint_entry.dirty != '0) action = A_M_CLEAN;
          else if (i_lk.maint.op == MOP_CLEAN_INV) action = A_M_INV;
          else action = A_NONE;
        end
        LK_FIXUP: begin
          if (!fix_ok) action = A_CANCEL;
          else if (ue_any) action = A_UE;
          else action = A_FIX;
        end
        LK_LINE: begin
          if (!DRAM_TAGS) action = A_NONE;
          else if (i_line_op == LOP_READ) action = A_LINE_READ;
          else if (i_line_op == LOP_INSTALL) action = A_INSTALL;
          else if (probe_ok) action = A_LINE_PROBE;
          else action = A_NONE;
        end
        default: action = A_NONE;
      endcase
    end
  end

  // ===========================================================================
  // Resources
  // ===========================================================================

  logic                 rearm_lk;
  logic                 rearm_maint;
  logic                 new_ok_lk;
  logic                 new_ok_maint;
  logic                 vic_ok_lk;
  logic                 rearm;
  logic      [MT_W-1:0] new_id;
  logic      [MT_W-1:0] vic_id;
  logic                 evict_ok;
  logic                 rowwr_ok;
  logic                 node_ok;
  logic                 line_ok;
  resource_t            hidden;
  resource_t            short_of;
  resource_t            needs;
  logic                 short;

  // A replay takes its owner back when the owner holds the superblock it
  // needs, the lookup's own one or, for a clean, the one in the target way.
  // Both compares and the entries they give are made before the action is
  // known, which only picks among them, to keep the superblock compare off
  // the path from the action to the cancel.
  // A unit kept for a waiting maintenance lookup is hidden from every other
  // lookup, which then needs one unit more than it takes. The kept flags come
  // from flops, so they only steer the choice between two ready counts.
  always_comb begin
    hidden       = (i_lk.kind == LK_MAINT) ? '0 : i_kept;
    rearm_lk     = i_lk.from_replay && !line_entry_rp && i_sel.valid && (i_sel.sb == i_lk.sb);
    rearm_maint  = i_lk.from_replay && !line_entry_rp && i_sel.valid && (i_sel.sb == maint_sb);
    new_ok_lk    = rearm_lk || (hidden.entry ? i_free_ok[1] : i_free_ok[0]);
    new_ok_maint = rearm_maint || i_free_ok[0];
    if (rearm_lk) vic_ok_lk = hidden.entry ? i_free_ok[1] : i_free_ok[0];
    else vic_ok_lk = hidden.entry ? i_free_three : i_free_ok[1];
    rearm    = (action == A_M_CLEAN) ? rearm_maint : rearm_lk;
    new_id   = rearm ? i_lk.rp_entry : i_free_id[0];
    vic_id   = rearm ? i_free_id[0] : i_free_id[1];
    evict_ok = hidden.evict ? i_evict_spare : i_evict_ok;
    rowwr_ok = i_rowwr_ok;
    node_ok  = hidden.node ? i_node_spare : i_node_ok;
    line_ok  = hidden.line ? i_line_free_two : i_line_free_ok;

    short_of = '0;
    needs    = '0;
    unique case (action)
      A_RMW, A_FILL: begin
        short_of.entry = !new_ok_lk;
        needs.entry    = !rearm_lk;
      end
      A_ALLOC: begin
        short_of.entry = !new_ok_lk || (victim.valid && !vic_ok_lk);
        short_of.evict = victim.valid && !evict_ok;
        needs.entry    = 1'b1;
        needs.evict    = victim.valid;
      end
      A_M_CLEAN: begin
        short_of.entry = !new_ok_maint;
        short_of.evict = !evict_ok;
        needs.entry    = !rearm_maint;
        needs.evict    = 1'b1;
      end
      A_JOIN, A_LINE_JOIN: begin
        short_of.node = !node_ok;
        needs.node    = 1'b1;
      end
      A_LINE_ALLOC: begin
        short_of.line = !line_ok;
        short_of.node = !node_ok;
        needs.line    = 1'b1;
        needs.node    = 1'b1;
      end
      default: begin
        short_of = '0;
        needs    = '0;
      end
    endcase
    short = (short_of != '0) || ((action == A_ALLOC) && wr && full_sector && !rowwr_ok);

    // A short lookup waits for every resource its action takes, not only the
    // missing ones, so units already back stay kept while the others return.
    o_wait_for = short ? needs : '0;
    o_cancel = (action == A_CANCEL) || short || ((action == A_UE) && !is_req);
  end

  // ===========================================================================
  // Prefetch choice
  // ===========================================================================

  logic               pf_demand;
  logic [SECTORS-1:0] pf_present;
  logic [  WAY_W-1:0] pf_way;
  logic [   MT_W-1:0] pf_entry;
  logic               pf_fits;
  logic               pf_ok;
  logic               pf_issue;
  logic [SECTORS-1:0] pf_bit;
  logic [SECTORS-1:0] pf_kept_bit;

  always_comb begin
    pf_demand  = 1'b0;
    pf_present = cur.present | sector_bit;
    pf_way     = hit_way;
    pf_entry   = new_id;
    unique case (action)
      A_FILL:  pf_demand = 1'b1;
      A_MERGE: begin
        pf_demand = 1'b1;
        pf_entry  = i_own_id;
      end
      A_ALLOC: begin
        pf_demand  = !(wr && full_sector);
        pf_present = sector_bit;
        pf_way     = victim_way;
      end
      default: pf_demand = 1'b0;
    endcase
    pf_fits = pf_demand && i_pf_cand_valid && i_cfg.pf_enable && i_farq_pf_space && i_pf_slot_ok
        && !pf_present[i_pf_cand_sector];
    pf_ok = !short && pf_fits;
    pf_issue = pf_ok && i_pf_allow;
    pf_bit = pf_issue ? (SECTORS'(1) << i_pf_cand_sector) : '0;
  end

  // Effects that are kept never come from a short lookup, so they take the
  // prefetch bit without the short check, which settles late.
  assign pf_kept_bit = (pf_fits && i_pf_allow) ? (SECTORS'(1) << i_pf_cand_sector) : '0;

  assign o_pf_access = i_valid && is_req && !o_cancel && (action != A_UE);
  assign o_pf_ok     = pf_ok;
  assign o_pf_issue  = pf_issue;

  // ===========================================================================
  // Commands
  // ===========================================================================

  bdz_tag_command #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_command (
      .i_action         (action),
      .i_cancel         (o_cancel),
      .i_lk             (i_lk),
      .i_is_req         (is_req),
      .i_wr             (wr),
      .i_full_sector    (full_sector),
      .i_sector         (sector),
      .i_sector_bit     (sector_bit),
      .i_ch             (ch),
      .i_hit_way        (hit_way),
      .i_ue             (i_ue),
      .i_ue_way         (ue_way),
      .i_ce             (i_ce),
      .i_ce_way         (ce_way),
      .i_ce_fix         (ce_fix),
      .i_alloc_on_touch (i_cfg.alloc_on_touch),
      .i_own_id         (i_own_id),
      .i_new_id         (new_id),
      .i_vic_id         (vic_id),
      .i_rearm          (rearm),
      .i_line_own_id    (i_line_own_id),
      .i_line_free_id   (i_line_free_id),
      .i_victim_way     (victim_way),
      .i_victim_valid   (victim.valid),
      .i_victim_dirty   (victim.dirty),
      .i_victim_sb      (victim_sb),
      .i_maint_way      (maint_way),
      .i_maint_dirty    (maint_entry.dirty),
      .i_maint_sb       (maint_sb),
      .i_held_set       (held_set),
      .i_line_lost      (o_line_lost),
      .i_pf_cand_sector (i_pf_cand_sector),
      .i_pf_way         (pf_way),
      .i_pf_entry       (pf_entry),
      .i_pf_bit         (pf_bit),
      .i_pf_kept_bit    (pf_kept_bit),
      .i_pf_issue       (pf_issue),
      .o_plru_hit       (o_plru_hit),
      .o_plru_way       (o_plru_way),
      .o_chq_valid      (o_chq_valid),
      .o_chq            (o_chq),
      .o_farq_valid     (o_farq_valid),
      .o_farq           (o_farq),
      .o_rowwr_valid    (o_rowwr_valid),
      .o_rowwr          (o_rowwr),
      .o_evict_valid    (o_evict_valid),
      .o_evict          (o_evict),
      .o_errrsp_valid   (o_errrsp_valid),
      .o_errrsp         (o_errrsp),
      .o_drop_valid     (o_drop_valid),
      .o_drop_wslot     (o_drop_wslot),
      .o_touch_upd_valid(o_touch_upd_valid),
      .o_touch_upd_sb   (o_touch_upd_sb),
      .o_alloc_valid    (o_alloc_valid),
      .o_alloc          (o_alloc),
      .o_victim_valid   (o_victim_valid),
      .o_victim         (o_victim),
      .o_merge_valid    (o_merge_valid),
      .o_merge_id       (o_merge_id),
      .o_merge_mask     (o_merge_mask),
      .o_join_valid     (o_join_valid),
      .o_join_id        (o_join_id),
      .o_join_word      (o_join_word),
      .o_used_chq       (o_used_chq),
      .o_used_farq      (o_used_farq),
      .o_wdone          (o_wdone),
      .o_wdone_err      (o_wdone_err),
      .o_ev_alloc       (o_ev_alloc),
      .o_err_event      (o_err_event)
  );

  // ===========================================================================
  // Tag write
  // ===========================================================================

  // Present bits are set when a fill is issued, not when it lands. The
  // superblock stays owned until then, and reads of a sector still pending
  // wait in the owner's list.
  logic                   keep;
  logic                   act_wr_valid;
  logic       [WAY_W-1:0] act_wr_way;
  tag_entry_t             act_wr_entry;
  logic                   kept_first;

  // The write of each action is formed as if the lookup went ahead, and the
  // cancel only picks at the end, because it settles last.
  assign keep = !o_cancel || (action == A_UE);

  always_comb begin
    act_wr_valid = 1'b0;
    act_wr_way   = hit_way;
    act_wr_entry = cur;
    unique case (action)
      A_UE: begin
        act_wr_valid = 1'b1;
        act_wr_way   = ue_way;
        act_wr_entry = '0;
      end
      A_WRITE_HIT, A_RMW: begin
        act_wr_valid       = !cur.dirty[sector];
        act_wr_entry.dirty = cur.dirty | sector_bit;
      end
      A_WRITE_DIRECT: begin
        act_wr_valid         = 1'b1;
        act_wr_entry.present = cur.present | sector_bit;
        act_wr_entry.dirty   = cur.dirty | sector_bit;
      end
      A_FILL: begin
        act_wr_valid         = 1'b1;
        act_wr_entry.present = cur.present | sector_bit | pf_kept_bit;
        act_wr_entry.dirty   = wr ? (cur.dirty | sector_bit) : cur.dirty;
      end
      A_MERGE: begin
        act_wr_valid         = 1'b1;
        act_wr_entry.present = cur.present | sector_bit | pf_kept_bit;
      end
      A_ALLOC: begin
        act_wr_valid         = 1'b1;
        act_wr_way           = victim_way;
        act_wr_entry.tag     = i_tag;
        act_wr_entry.valid   = 1'b1;
        act_wr_entry.present = sector_bit | pf_kept_bit;
        act_wr_entry.dirty   = wr ? sector_bit : '0;
      end
      A_M_INIT: begin
        act_wr_valid = 1'b1;
        act_wr_way   = i_lk.way;
        act_wr_entry = '0;
      end
      A_M_CLEAN: begin
        act_wr_valid       = 1'b1;
        act_wr_way         = maint_way;
        act_wr_entry       = maint_entry;
        act_wr_entry.dirty = '0;
        if (i_lk.maint.op == MOP_CLEAN_INV) act_wr_entry = '0;
      end
      A_M_INV: begin
        act_wr_valid = 1'b1;
        act_wr_way   = maint_way;
        act_wr_entry = '0;
      end
      A_FIX: begin
        act_wr_valid         = i_view[i_lk.way].valid && (i_view[i_lk.way].tag == i_tag);
        act_wr_way           = i_lk.way;
        act_wr_entry         = i_view[i_lk.way];
        act_wr_entry.present = i_view[i_lk.way].present & ~i_sel.err;
        act_wr_entry.dirty   = i_view[i_lk.way].dirty & ~i_sel.err;
      end
      default: ;
    endcase
  end

  // A single error is corrected in the same pass. The corrected entry is
  // written back when the lookup writes no tag of its own, and the lookup is
  // never parked for it, so a stuck bit cannot hold a lookup forever.
  assign kept_first = act_wr_valid || !ce_fix;

  // A written entry keeps the line tag of the set that the line holds,
  // which an invalidation would otherwise clear.
  always_comb begin
    o_tag_wr_set = i_lk.set;
    if (keep) begin
      o_tag_wr_valid = act_wr_valid || ce_fix;
      o_tag_wr_way   = kept_first ? act_wr_way : ce_way;
      o_tag_wr_entry = kept_first ? act_wr_entry : i_view[ce_way];
    end else begin
      o_tag_wr_valid = ce_fix;
      o_tag_wr_way   = ce_fix ? ce_way : hit_way;
      o_tag_wr_entry = ce_fix ? i_view[ce_way] : cur;
    end
    for (int i = 0; i < LTAG_W; i++) o_tag_wr_entry.tag[TAG_W-LTAG_W+i] = held_tag[i];
  end

  // ===========================================================================
  // Line entries and line state
  // ===========================================================================

  always_comb begin
    o_line_alloc_valid     = keep && ((action == A_LINE_ALLOC) || (action == A_LINE_REARM)
        || (action == A_LINE_PROBE));
    o_line_alloc.id = (action == A_LINE_REARM) ? i_lk.rp_entry : i_line_free_id;
    o_line_alloc.rearm = action == A_LINE_REARM;
    o_line_alloc.set = i_lk.set;
    o_line_alloc.old_valid = i_line_state.valid && (parity_ok || clean_any);
    o_line_alloc.old_set = held_set;
    o_line_alloc.dirty = i_line_state.dirty || ce_fix;
    o_line_alloc.maint = i_lk.kind == LK_MAINT;
    o_line_alloc.next = action == A_LINE_PROBE;
    o_line_keep = keep && (action == A_LINE_REARM);
  end

  // A host lookup that finds its set in a line fetched ahead uses the fetch.
  // Every tag write other than an install makes the line dirty.
  assign o_line_use = DRAM_TAGS && i_valid && is_req && !o_cancel && holds && i_line_state.next;

  always_comb begin
    o_line_wr_valid        = DRAM_TAGS && !line_slot && (o_tag_wr_valid || o_line_use);
    o_line_wr_state        = i_line_state;
    o_line_wr_state.tag    = held_tag;
    o_line_wr_state.parity = ^held_tag;
    o_line_wr_state.dirty  = i_line_state.dirty || o_tag_wr_valid;
    o_line_wr_state.next   = i_line_state.next && !o_line_use;
  end

  // The tracker matches this lookup's allocation and victim against the
  // lookup behind it in the next cycle. The compares are made here per way
  // and chosen by the way, which keeps them off the tracker's answer path.
  // The tag that this lookup writes is compared the same way for the next
  // S2: it is the lookup's own tag for an allocation and otherwise the tag
  // already held in the written way.
  logic [NUM_WAYS-1:0] way_next_sb;
  logic                next_set;

  always_comb begin
    o_tag_wr_own      = (action == A_ALLOC) && !o_cancel;
    o_tag_wr_own_next = i_tag == i_next_tag;
    for (int w = 0; w < NUM_WAYS; w++) begin
      o_tag_wr_way_next[w] = i_view[w].tag == i_next_tag;
      way_next_sb[w] = sb_from(i_view[w].tag, i_lk.set, 1'(SLICE_ID), SET_W) == i_next_sb;
    end

    next_set          = i_lk.set == i_next_set;
    o_alloc_next_set  = o_alloc.has_way && next_set;
    o_alloc_next_sb   = (action == A_M_CLEAN) ? way_next_sb[maint_way] : (i_lk.sb == i_next_sb);
    o_victim_next_set = o_victim.has_way && next_set;
    o_victim_next_sb  = way_next_sb[victim_way];
  end

  // host lookups count once each pass, by the state of the sector they found
  assign o_ev_lookup = i_valid && is_req && !o_cancel;
  assign o_ev_hit    = o_ev_lookup && (action != A_UE) && hit_any && cur.present[sector];
  assign o_ev_miss   = o_ev_lookup && (action != A_UE) && !(hit_any && cur.present[sector]);
  assign o_ev_evict  = o_ev_alloc && victim.valid;

  assign o_rd_hit    = action == A_READ_HIT;
  assign o_is_req    = is_req;
  assign o_ch        = ch;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_replay_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_lk.from_replay && !line_entry_rp && (i_lk.kind != LK_FIXUP) && replay_ok
       && i_own_hit) |-> (i_own_id == i_lk.rp_entry));

  // the owners of a line's set finish before the line changes set
  a_owner_holds_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && owner_lookup && !o_cancel && (action != A_UE)) |-> holds);

  a_line_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_line_alloc_valid && !o_line_alloc.rearm) |-> (i_line_free_ok
      && (i_line_free_id >= MT_W'(LINE_ID0)) && !i_line_own_hit));

  a_line_slot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && line_slot) |-> !(o_tag_wr_valid || o_alloc_valid || o_join_valid || o_chq_valid));

  a_tag_wr_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tag_wr_valid && o_tag_wr_entry.valid) |-> ((o_tag_wr_own ? o_tag_wr_own_next
      : o_tag_wr_way_next[o_tag_wr_way]) == (o_tag_wr_entry.tag == i_next_tag)));

  a_alloc_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid |-> (o_alloc_next_sb == (o_alloc.sb == i_next_sb))
                        && (o_alloc_next_set == (o_alloc.has_way && (o_alloc.set == i_next_set))));

  a_victim_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid |-> (o_victim_next_sb == (o_victim.sb == i_next_sb))
                         && (o_victim_next_set == (o_victim.has_way && (o_victim.set == i_next_set))));

  a_alloc_outside_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (action == A_ALLOC) && !o_cancel) |-> !i_owned_ways[victim_way]);
`endif

endmodule
