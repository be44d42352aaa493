// =============================================================================
// bdz_miss_tracker.sv : superblock owners, wait lists and replay
// =============================================================================

module bdz_miss_tracker
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    // smaller sizes serve the formal proofs, and ENTRIES must be at least 4
    parameter int ENTRIES        = MT_ENTRIES,
    parameter int NODES          = WAIT_ENTRIES,
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int LINES          = LINE_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // ownership query from the compare stage (S1)
    input logic                 i_q_valid,
    input logic                 i_q_hint,
    input logic                 i_q_replay,
    input logic [     MT_W-1:0] i_q_entry,
    input logic                 i_q_by_way,
    input logic [     SB_W-1:0] i_q_sb,
    input logic [SET_W_MAX-1:0] i_q_set,
    input logic [    WAY_W-1:0] i_q_way,

    // answer in the outcome stage (S2)
    output logic                     o_own_hit,
    output logic      [    MT_W-1:0] o_own_id,
    output logic      [NUM_WAYS-1:0] o_owned_ways,
    output mt_state_t                o_sel,

    // free resources
    output logic [1:0]           o_free_ok,
    output logic [1:0][MT_W-1:0] o_free_id,
    output logic                 o_free_three,
    output logic                 o_node_ok,
    output logic                 o_node_spare,
    output logic                 o_admit_ok,

    // updates from the effects stage (S3)
    input logic                     i_alloc_valid,
    input mt_alloc_t                i_alloc,
    input logic                     i_victim_valid,
    input mt_alloc_t                i_victim,
    // matches of both against this cycle's S2 query, registered in S2
    input logic                     i_alloc_q_set,
    input logic                     i_alloc_q_sb,
    input logic                     i_victim_q_set,
    input logic                     i_victim_q_sb,
    input logic                     i_merge_valid,
    input logic       [   MT_W-1:0] i_merge_id,
    input logic       [SECTORS-1:0] i_merge_mask,
    input logic                     i_join_valid,
    input logic       [   MT_W-1:0] i_join_id,
    input wait_word_t               i_join_word,
    input logic                     i_pop_valid,
    input logic       [   MT_W-1:0] i_pop_id,
    input logic       [ NODE_W-1:0] i_pop_node,
    input logic                     i_pop_maint,
    input logic                     i_retire_valid,
    input logic                     i_retire_squash,
    input logic                     i_retire_turn,
    input logic       [   MT_W-1:0] i_retire_id,
    input logic                     i_fix_done_valid,
    input logic       [   MT_W-1:0] i_fix_done_id,

    // completions from the data side
    input logic     [     1:0] i_mt_done_valid,
    input mt_done_t [     1:0] i_mt_done,
    input logic                i_evict_readout_valid,
    input logic     [MT_W-1:0] i_evict_readout_entry,
    input logic                i_evict_wb_valid,
    input logic     [MT_W-1:0] i_evict_wb_entry,

    // prefetch dropped after its sector was made pending
    input logic     i_pf_drop_valid,
    input mt_done_t i_pf_drop,

    // replay into the arbitration stage
    output logic    o_rp_valid,
    output lookup_t o_rp,
    input  logic    i_rp_take,

    output logic [     ENTRIES-1:0]                o_row_ready,
    output logic [CH_PER_SLICE-1:0][NUM_BANKS-1:0] o_row_hold,
    input  logic                                   i_maint_mark,
    output logic                                   o_maint_busy,

    // line owners of the tag cache: answer to the S1 query in S2
    output logic            o_line_own_hit,
    output logic [MT_W-1:0] o_line_own_id,
    output logic            o_line_own_rearm,
    output logic            o_line_free_ok,
    output logic [MT_W-1:0] o_line_free_id,
    output logic            o_line_free_two,

    // line updates from S3
    input logic                   i_line_alloc_valid,
    input line_alloc_t            i_line_alloc,
    input logic                   i_line_dirty_valid,
    input logic        [MT_W-1:0] i_line_dirty_id,

    // read slot of a dirty line
    output logic                 o_line_rd_valid,
    output logic [     MT_W-1:0] o_line_rd_id,
    output logic [SET_W_MAX-1:0] o_line_rd_old_set,
    output logic [SET_W_MAX-1:0] o_line_rd_new_set,
    input  logic                 i_line_rd_take,
    input  logic                 i_line_rd_done_valid,
    input  logic [     MT_W-1:0] i_line_rd_done_id,

    // fetch of a clean line to the data side
    output logic       o_blk_fetch_valid,
    output blk_fetch_t o_blk_fetch,

    // install
    output logic [LINES-1:0][SET_W_MAX-1:0] o_line_target,
    output logic [LINES-1:0]                o_line_next_flag,
    output logic [LINES-1:0]                o_line_maint_flag,
    input  logic                            i_line_inst_valid,
    input  logic [ MT_W-1:0]                i_line_inst_id,

    // the offered replay is served only in a maintenance turn
    output logic o_rp_turn
);

  // A build with more sets than tag-cache lines keeps its tags in DRAM, and
  // its last LINES entries own lines. Otherwise the line logic is left out.
  localparam bit DRAM_TAGS = dram_tags_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = line_w_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int LINE_BASE = DRAM_TAGS ? ENTRIES - LINES : ENTRIES;
  localparam logic [ENTRIES-1:0] DATA_MASK = {ENTRIES{1'b1}} >> (ENTRIES - LINE_BASE);

  function automatic logic [MT_W-1:0] onehot_index(input logic [ENTRIES-1:0] vec);
    logic [MT_W-1:0] index;
    index = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (vec[e]) index = index | MT_W'(e);
    end
    return index;
  endfunction

  // ===========================================================================
  // Entry table
  // ===========================================================================

  logic     [ENTRIES-1:0]                valid_r;
  logic     [ENTRIES-1:0]                done_r;
  mt_kind_e [ENTRIES-1:0]                kind_r;
  logic     [ENTRIES-1:0][     SB_W-1:0] sb_r;
  logic     [ENTRIES-1:0][SET_W_MAX-1:0] set_r;
  logic     [ENTRIES-1:0][    WAY_W-1:0] way_r;
  logic     [ENTRIES-1:0]                has_way_r;
  logic     [ENTRIES-1:0][  SECTORS-1:0] pending_r;
  logic     [ENTRIES-1:0][  SECTORS-1:0] err_r;
  logic     [ENTRIES-1:0]                fixup_r;
  logic     [ENTRIES-1:0]                row_ok_r;
  logic     [ENTRIES-1:0]                wb_wait_r;
  logic     [ENTRIES-1:0]                ch_r;
  logic     [ENTRIES-1:0][   BANK_W-1:0] bank_r;

  // wait lists
  logic     [ENTRIES-1:0]                listed;
  logic     [ENTRIES-1:0]                single;
  logic     [ENTRIES-1:0][   NODE_W-1:0] head;
  logic     [ENTRIES-1:0][   NODE_W-1:0] head_next;
  logic     [ENTRIES-1:0][   NODE_W-1:0] tail;
  logic     [  NODES-1:0][   NODE_W-1:0] link;
  logic     [  NODES-1:0]                node_free;
  logic     [ NODE_W-1:0]                join_node;
  logic     [ NODE_W-1:0]                rejoin_after;
  logic                                  rejoin_head;
  logic                                  maint_waiting;

  logic     [ENTRIES-1:0]                free_now;
  logic     [ENTRIES-1:0][  SECTORS-1:0] pending_nxt;
  logic     [ENTRIES-1:0][  SECTORS-1:0] err_nxt;
  logic     [ENTRIES-1:0]                wb_wait_nxt;
  logic     [ENTRIES-1:0]                row_ok_nxt;

  // ===========================================================================
  // Effects-stage writes
  // ===========================================================================

  logic     [        1:0][  ENTRIES-1:0] offered_vec;
  logic     [ENTRIES-1:0]                rearm_vec_r;
  logic     [ENTRIES-1:0]                alloc_vec;
  logic     [ENTRIES-1:0]                victim_vec;
  logic     [ENTRIES-1:0]                write_vec;
  logic     [ENTRIES-1:0]                merge_vec;
  logic     [ENTRIES-1:0]                fix_vec;
  logic     [ENTRIES-1:0]                join_vec;
  logic     [ENTRIES-1:0]                pop_vec;

  // A merge names the owner of the answer a cycle before. That id is
  // registered here again, so the entry writes and the selected state read
  // a copy with few loads instead of the effects-stage register, which fans
  // out across the pipeline. The copy must survive synthesis as a register
  // of its own.
  (* keep *)logic     [   MT_W-1:0]                merge_id_r;

  always_ff @(posedge i_clk) begin
    merge_id_r <= o_own_id;
  end

  // A new owner takes the first entry of the pair offered last cycle and its
  // victim the second, or the first when the owner is re-armed. The entries
  // are chosen among registered one-hot vectors, because a decode of the
  // registered ids is too slow ahead of the answer.
  assign alloc_vec  = i_alloc_valid ? (i_alloc.rearm ? rearm_vec_r : offered_vec[0]) : '0;
  assign victim_vec = i_victim_valid ? (i_alloc.rearm ? offered_vec[0] : offered_vec[1]) : '0;
  assign write_vec  = alloc_vec | victim_vec;
  assign merge_vec  = i_merge_valid ? (ENTRIES'(1) << merge_id_r) : '0;
  assign fix_vec    = i_fix_done_valid ? (ENTRIES'(1) << i_fix_done_id) : '0;

  // ===========================================================================
  // Free entries
  // ===========================================================================

  logic [ENTRIES-1:0] free_vec;

  // data misses never take a line entry
  assign free_vec = ~valid_r & DATA_MASK;

  bdz_mt_free #(
      .ENTRIES(ENTRIES),
      .NODES  (NODES)
  ) u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_free        (free_vec),
      .i_release     (free_now),
      .i_node_free   (node_free),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc_id    (i_alloc.id),
      .i_alloc_vec   (alloc_vec),
      .i_victim_valid(i_victim_valid),
      .i_victim_id   (i_victim.id),
      .i_victim_vec  (victim_vec),
      .o_free_ok     (o_free_ok),
      .o_free_three  (o_free_three),
      .o_free_id     (o_free_id),
      .o_offered_vec (offered_vec),
      .o_admit_ok    (o_admit_ok)
  );

  // ===========================================================================
  // Ownership compare
  // ===========================================================================

  // The query is compared with the entries as they will be after this
  // cycle's effects-stage writes, and the owner is kept as a one-hot vector.
  logic [ ENTRIES-1:0]              q_sb_match;
  logic [ ENTRIES-1:0]              q_way_match;
  logic [NUM_WAYS-1:0][ENTRIES-1:0] q_ways;
  logic [ ENTRIES-1:0]              q_vec;
  logic [ ENTRIES-1:0]              q_sel;

  function automatic logic set_hit(input logic has_way, input logic [SET_W_MAX-1:0] set,
                                   input logic [SET_W_MAX-1:0] query_set);
    return has_way && (set == query_set);
  endfunction

  always_comb begin
    logic alloc_set;
    logic victim_set;
    logic alloc_sb;
    logic victim_sb;
    alloc_set  = set_hit(i_alloc.has_way, i_alloc.set, i_q_set);
    victim_set = set_hit(i_victim.has_way, i_victim.set, i_q_set);
    alloc_sb   = i_alloc.sb == i_q_sb;
    victim_sb  = i_victim.sb == i_q_sb;
    for (int e = 0; e < ENTRIES; e++) begin
      logic stored_set;
      stored_set = valid_r[e] && !write_vec[e] && set_hit(has_way_r[e], set_r[e], i_q_set);
      q_sb_match[e] = (valid_r[e] && !write_vec[e] && (sb_r[e] == i_q_sb))
          || (alloc_vec[e] && alloc_sb) || (victim_vec[e] && victim_sb);
      q_way_match[e] = (stored_set && (way_r[e] == i_q_way))
          || (alloc_vec[e] && alloc_set && (i_alloc.way == i_q_way))
          || (victim_vec[e] && victim_set && (i_victim.way == i_q_way));
      for (int w = 0; w < NUM_WAYS; w++) begin
        q_ways[w][e] = (stored_set && (way_r[e] == WAY_W'(w)))
            || (alloc_vec[e] && alloc_set && (i_alloc.way == WAY_W'(w)))
            || (victim_vec[e] && victim_set && (i_victim.way == WAY_W'(w)));
      end
    end
    q_vec = i_q_by_way ? q_way_match : q_sb_match;
    q_sel = i_q_replay ? (ENTRIES'(1) << i_q_entry) : q_vec;
  end

  // registered answer
  logic                              s2_valid_r;
  logic                              s2_hint_r;
  logic                              s2_replay_r;
  logic                              s2_by_way_r;
  logic [     SB_W-1:0]              s2_sb_r;
  logic [SET_W_MAX-1:0]              s2_set_r;
  logic [    WAY_W-1:0]              s2_way_r;
  logic [  ENTRIES-1:0]              s2_vec_r;
  logic [     MT_W-1:0]              s2_id_r;
  logic [ NUM_WAYS-1:0][ENTRIES-1:0] s2_ways_r;
  logic [  ENTRIES-1:0]              s2_sel_r;
  logic [     MT_W-1:0]              s2_sel_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_sel_r   <= '0;
    end else begin
      s2_valid_r <= i_q_valid;
      s2_sel_r   <= q_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_hint_r   <= i_q_hint;
    s2_replay_r <= i_q_replay;
    s2_by_way_r <= i_q_by_way;
    s2_sb_r     <= i_q_sb;
    s2_set_r    <= i_q_set;
    s2_way_r    <= i_q_way;
    s2_vec_r    <= q_vec;
    s2_id_r     <= onehot_index(q_vec);
    s2_ways_r   <= q_ways;
    s2_sel_id_r <= i_q_replay ? i_q_entry : onehot_index(q_vec);
  end

  // entry of the replay in S3, which a re-arm names
  always_ff @(posedge i_clk) begin
    rearm_vec_r <= s2_sel_r;
  end

  // This cycle's allocations may take over the answer, and an entry they
  // rewrite drops its registered match. The superblock and set compares
  // against the S2 query arrive registered from the effects stage.
  logic patch_alloc;
  logic patch_victim;

  // The allocation, victim and re-arm flags are S3 flops. Ahead of a
  // reduction over the entries they would fan out to every entry, so each
  // match vector is reduced once for every pair of entries that the writes
  // can take, and the flags only pick one result.
  localparam int KEPT_CASES = 6;

  // any match left when nothing, the first offered entry, the re-armed
  // entry, the second offered entry, both offered entries, or the re-armed
  // and the first offered entry are written
  function automatic logic [KEPT_CASES-1:0] kept_cases(input logic [ENTRIES-1:0] vec,
                                                       input logic [ENTRIES-1:0] rearm_vec,
                                                       input logic [1:0][ENTRIES-1:0] offered);
    logic [KEPT_CASES-1:0] kept;
    kept[0] = vec != '0;
    kept[1] = (vec & ~offered[0]) != '0;
    kept[2] = (vec & ~rearm_vec) != '0;
    kept[3] = (vec & ~offered[1]) != '0;
    kept[4] = (vec & ~offered[0] & ~offered[1]) != '0;
    kept[5] = (vec & ~rearm_vec & ~offered[0]) != '0;
    return kept;
  endfunction

  // writes = {allocation, victim, re-arm}
  function automatic logic kept_pick(input logic [KEPT_CASES-1:0] kept, input logic [2:0] writes);
    logic pick;
    unique case (writes)
      3'b110:  pick = kept[4];
      3'b111:  pick = kept[5];
      3'b100:  pick = kept[1];
      3'b101:  pick = kept[2];
      3'b010:  pick = kept[3];
      3'b011:  pick = kept[1];
      default: pick = kept[0];
    endcase
    return pick;
  endfunction

  logic [           2:0]                 writes;
  logic [  NUM_WAYS-1:0][KEPT_CASES-1:0] ways_kept;
  logic [KEPT_CASES-1:0]                 own_kept;
  logic                                  alloc_any;
  logic                                  victim_any;

  always_comb begin
    writes = {i_alloc_valid, i_victim_valid, i_alloc.rearm};
    for (int w = 0; w < NUM_WAYS; w++) begin
      ways_kept[w] = kept_cases(s2_ways_r[w] & valid_r, rearm_vec_r, offered_vec);
    end
    own_kept   = kept_cases(s2_vec_r & valid_r, rearm_vec_r, offered_vec);
    alloc_any  = i_alloc.rearm ? (rearm_vec_r != '0) : (offered_vec[0] != '0);
    victim_any = i_alloc.rearm ? (offered_vec[0] != '0) : (offered_vec[1] != '0);
  end

  always_comb begin
    if (s2_by_way_r) begin
      patch_alloc  = i_alloc_valid && i_alloc_q_set && (i_alloc.way == s2_way_r);
      patch_victim = i_victim_valid && i_victim_q_set && (i_victim.way == s2_way_r);
    end else begin
      patch_alloc  = i_alloc_valid && i_alloc_q_sb;
      patch_victim = i_victim_valid && i_victim_q_sb;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      o_owned_ways[w] = kept_pick(ways_kept[w], writes) ||
          (i_alloc_valid && i_alloc_q_set && (i_alloc.way == WAY_W'(w))) ||
          (i_victim_valid && i_victim_q_set && (i_victim.way == WAY_W'(w)));
    end
  end

  always_comb begin
    o_own_hit = kept_pick(own_kept, writes) || (patch_alloc && alloc_any) ||
        (patch_victim && victim_any);
    o_own_id = s2_id_r;
    if (patch_alloc) o_own_id = i_alloc.id;
    if (patch_victim) o_own_id = i_victim.id;
  end

  // state of every entry as stored
  mt_state_t [ENTRIES-1:0] entry_state;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_state[e].valid      = valid_r[e];
      entry_state[e].done       = done_r[e];
      entry_state[e].kind       = kind_r[e];
      entry_state[e].sb         = sb_r[e];
      entry_state[e].set        = set_r[e];
      entry_state[e].way        = way_r[e];
      entry_state[e].has_way    = has_way_r[e];
      entry_state[e].pending    = pending_r[e];
      entry_state[e].err        = err_r[e];
      entry_state[e].fixup      = fixup_r[e];
      entry_state[e].list_empty = !listed[e];
      entry_state[e].head       = head[e];
    end
  end

  logic      [   MT_W-1:0] sel_id;
  mt_state_t [ENTRIES-1:0] table_state;

  bdz_mt_sel #(
      .ENTRIES (ENTRIES),
      .LINES_ON(DRAM_TAGS)
  ) u_sel (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (table_state),
      .i_listed        (listed),
      .i_single        (single),
      .i_head          (head),
      .i_head_next     (head_next),
      .i_sel_vec       (s2_sel_r),
      .i_sel_id        (s2_sel_id_r),
      .i_replay        (s2_replay_r),
      .i_patch_alloc   (patch_alloc),
      .i_patch_victim  (patch_victim),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .i_victim_valid  (i_victim_valid),
      .i_victim        (i_victim),
      .i_rearm_vec     (rearm_vec_r),
      .i_offered_vec   (offered_vec),
      .i_merge_valid   (i_merge_valid),
      .i_merge_id      (merge_id_r),
      .i_merge_mask    (i_merge_mask),
      .i_fix_done_valid(i_fix_done_valid),
      .i_fix_done_id   (i_fix_done_id),
      .i_join_valid    (i_join_valid),
      .i_join_id       (i_join_id),
      .i_join_node     (join_node),
      .i_pop_valid     (i_pop_valid),
      .i_pop_id        (i_pop_id),
      .i_rejoin_head   (rejoin_head),
      .i_rearm_valid   (i_line_alloc_valid && i_line_alloc.rearm),
      .i_rearm_id      (i_line_alloc.id),
      .o_sel           (o_sel),
      .o_sel_id        (sel_id)
  );

  // An entry that the outcome stage selects, or that an effects-stage write
  // names, is not freed at the end of the cycle.
  logic [ENTRIES-1:0] hold_vec;
  logic [ENTRIES-1:0] hint_vec;

  // Both use the registered match and leave out this cycle's patch. An
  // entry that the patch names is written this cycle, which holds it and
  // clears its done flag anyway.
  assign hold_vec = (s2_valid_r ? (s2_vec_r | (s2_replay_r ? s2_sel_r : '0)) : '0)
      | write_vec | merge_vec | fix_vec | join_vec | pop_vec;

  // A lookup that may merge into its owner keeps the owner from becoming
  // done, so the merge it sends next cycle still finds the entry busy.
  assign hint_vec = (s2_valid_r && s2_hint_r) ? s2_vec_r : '0;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // Completions are applied before merges, and the done check looks only at
  // them. A merge always adds a sector, so it just blocks done.
  logic [ENTRIES-1:0][SECTORS-1:0] pending_left;
  logic [ENTRIES-1:0][SECTORS-1:0] err_seen;

  always_comb begin
    pending_left = pending_r;
    err_seen     = err_r;
    for (int l = 0; l < 2; l++) begin
      if (i_mt_done_valid[l]) begin
        pending_left[i_mt_done[l].mt_entry][i_mt_done[l].sector] = 1'b0;
        if (i_mt_done[l].err) err_seen[i_mt_done[l].mt_entry][i_mt_done[l].sector] = 1'b1;
      end
    end
    if (i_pf_drop_valid) begin
      pending_left[i_pf_drop.mt_entry][i_pf_drop.sector] = 1'b0;
      if (i_pf_drop.err) err_seen[i_pf_drop.mt_entry][i_pf_drop.sector] = 1'b1;
    end
    wb_wait_nxt = wb_wait_r;
    if (i_evict_wb_valid) wb_wait_nxt[i_evict_wb_entry] = 1'b0;
    row_ok_nxt = row_ok_r;
    if (i_evict_readout_valid) row_ok_nxt[i_evict_readout_entry] = 1'b1;
  end

  always_comb begin
    pending_nxt = pending_left;
    err_nxt     = err_seen;
    if (i_merge_valid) begin
      pending_nxt[merge_id_r] = pending_left[merge_id_r] | i_merge_mask;
    end
    if (i_fix_done_valid) err_nxt[i_fix_done_id] = '0;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      free_now[e] = valid_r[e] && done_r[e] && !listed[e] && !fixup_r[e] && !hold_vec[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      done_r    <= '0;
      fixup_r   <= '0;
      row_ok_r  <= '0;
      wb_wait_r <= '0;
      pending_r <= '0;
      err_r     <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        pending_r[e] <= pending_nxt[e];
        err_r[e]     <= err_nxt[e];
        wb_wait_r[e] <= wb_wait_nxt[e];
        if (free_now[e]) valid_r[e] <= 1'b0;
        // An entry that owns a row stays undone until its victim is read out.
        // Its sectors can all fail in far memory before that, and a free
        // entry would let the late read-out mark a reused entry ready.
        if (valid_r[e] && !done_r[e] && (pending_left[e] == '0) && !merge_vec[e] && !hint_vec[e]
            && !wb_wait_nxt[e] && (row_ok_nxt[e] || !has_way_r[e])) begin
          done_r[e]  <= 1'b1;
          fixup_r[e] <= (err_seen[e] != '0);
        end
      end
      if (i_fix_done_valid) fixup_r[i_fix_done_id] <= 1'b0;
      row_ok_r <= row_ok_nxt;
      for (int e = 0; e < ENTRIES; e++) begin
        if (victim_vec[e]) begin
          valid_r[e]   <= 1'b1;
          done_r[e]    <= 1'b0;
          fixup_r[e]   <= 1'b0;
          row_ok_r[e]  <= i_victim.row_ok;
          wb_wait_r[e] <= i_victim.wb_wait;
          pending_r[e] <= '0;
          err_r[e]     <= '0;
        end
        if (alloc_vec[e]) begin
          valid_r[e]   <= 1'b1;
          done_r[e]    <= 1'b0;
          fixup_r[e]   <= 1'b0;
          row_ok_r[e]  <= i_alloc.row_ok;
          wb_wait_r[e] <= i_alloc.wb_wait;
          pending_r[e] <= i_alloc.pending;
          err_r[e]     <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (victim_vec[e]) begin
        kind_r[e]    <= i_victim.kind;
        sb_r[e]      <= i_victim.sb;
        set_r[e]     <= i_victim.set;
        way_r[e]     <= i_victim.way;
        has_way_r[e] <= i_victim.has_way;
        ch_r[e]      <= i_victim.ch;
        bank_r[e]    <= i_victim.bank;
      end
      if (alloc_vec[e]) begin
        kind_r[e]    <= i_alloc.kind;
        sb_r[e]      <= i_alloc.sb;
        set_r[e]     <= i_alloc.set;
        way_r[e]     <= i_alloc.way;
        has_way_r[e] <= i_alloc.has_way;
        ch_r[e]      <= i_alloc.ch;
        bank_r[e]    <= i_alloc.bank;
      end
    end
  end

  assign o_row_ready = row_ok_r;

  // rows with fills outstanding stay open
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_hold <= '0;
    end else begin
      o_row_hold <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_r[e] && has_way_r[e] && (pending_r[e] != '0)) begin
          o_row_hold[ch_r[e]][bank_r[e]] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Wait lists
  // ===========================================================================

  logic                    ram_re;
  logic       [NODE_W-1:0] ram_raddr;
  wait_word_t              ram_rdata;

  bdz_mt_wait #(
      .ENTRIES(ENTRIES),
      .NODES  (NODES),
      .REJOIN (DRAM_TAGS)
  ) u_wait (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_join_valid   (i_join_valid),
      .i_join_id      (i_join_id),
      .i_join_word    (i_join_word),
      .i_pop_valid    (i_pop_valid),
      .i_pop_id       (i_pop_id),
      .i_pop_node     (i_pop_node),
      .i_pop_maint    (i_pop_maint),
      .i_rejoin_after (rejoin_after),
      .i_rejoin_head  (rejoin_head),
      .o_join_vec     (join_vec),
      .o_pop_vec      (pop_vec),
      .o_listed       (listed),
      .o_single       (single),
      .o_head         (head),
      .o_head_next    (head_next),
      .o_tail         (tail),
      .o_link         (link),
      .o_node_free    (node_free),
      .o_join_node    (join_node),
      .o_node_ok      (o_node_ok),
      .o_node_spare   (o_node_spare),
      .i_read         (ram_re),
      .i_read_node    (ram_raddr),
      .o_read_word    (ram_rdata),
      .o_maint_waiting(maint_waiting)
  );

  // ===========================================================================
  // Replay engine
  // ===========================================================================

  logic [ENTRIES-1:0]             eligible;
  logic [ENTRIES-1:0]             live;
  logic [ENTRIES-1:0][NODE_W-1:0] run_tail;
  logic                           rp_turn_held;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      eligible[e] = valid_r[e] && done_r[e] && (listed[e] || fixup_r[e]);
    end
  end

  bdz_mt_replay #(
      .ENTRIES(ENTRIES),
      .NODES  (NODES)
  ) u_replay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eligible     (eligible | (live & listed)),
      .i_live         (valid_r & done_r | live),
      .i_fixup        (fixup_r),
      .i_listed       (listed),
      .i_head         (head),
      .i_tail         (run_tail),
      .i_next         (link),
      .i_sb           (sb_r),
      .i_set          (set_r),
      .i_way          (way_r),
      .i_retire_valid (i_retire_valid),
      .i_retire_squash(i_retire_squash),
      .i_retire_turn  (i_retire_turn),
      .i_retire_id    (i_retire_id),
      .o_ram_re       (ram_re),
      .o_ram_raddr    (ram_raddr),
      .i_ram_rdata    (ram_rdata),
      .o_rp_valid     (o_rp_valid),
      .o_rp           (o_rp),
      .o_rp_turn      (rp_turn_held),
      .i_rp_take      (i_rp_take)
  );

  // ===========================================================================
  // Line owners
  // ===========================================================================

  if (DRAM_TAGS) begin : g_line
    logic line_turn;

    bdz_mt_line #(
        .ENTRIES(ENTRIES),
        .LINES  (LINES),
        .SET_W  (SET_W),
        .LINE_W (LINE_W)
    ) u_line (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_q_valid          (i_q_valid),
        .i_q_set            (i_q_set),
        .o_own_hit          (o_line_own_hit),
        .o_own_id           (o_line_own_id),
        .o_own_rearm        (o_line_own_rearm),
        .o_free_ok          (o_line_free_ok),
        .o_free_id          (o_line_free_id),
        .o_free_two         (o_line_free_two),
        .i_alloc_valid      (i_line_alloc_valid),
        .i_alloc            (i_line_alloc),
        .i_dirty_valid      (i_line_dirty_valid),
        .i_dirty_id         (i_line_dirty_id),
        .i_inst_valid       (i_line_inst_valid),
        .i_inst_id          (i_line_inst_id),
        .i_join_all         (join_vec),
        .i_join_node        (join_node),
        .i_pop_all          (pop_vec),
        .i_pop_node         (i_pop_node),
        .o_rejoin_after     (rejoin_after),
        .o_rejoin_head      (rejoin_head),
        .i_sel_hold         ((s2_valid_r && s2_replay_r) ? s2_sel_r[ENTRIES-1:LINE_BASE] : '0),
        .i_data_valid       (valid_r),
        .i_data_set         (set_r),
        .i_data_alloc_valid (i_alloc_valid && !i_alloc.rearm),
        .i_data_alloc_set   (i_alloc.set),
        .i_data_victim_valid(i_victim_valid),
        .i_data_victim_set  (i_victim.set),
        .i_listed           (listed[ENTRIES-1:LINE_BASE]),
        .i_tail_all         (tail),
        .o_rd_valid         (o_line_rd_valid),
        .o_rd_id            (o_line_rd_id),
        .o_rd_old_set       (o_line_rd_old_set),
        .o_rd_new_set       (o_line_rd_new_set),
        .i_rd_take          (i_line_rd_take),
        .i_rd_done_valid    (i_line_rd_done_valid),
        .i_rd_done_id       (i_line_rd_done_id),
        .o_fetch_valid      (o_blk_fetch_valid),
        .o_fetch            (o_blk_fetch),
        .o_target           (o_line_target),
        .o_next             (o_line_next_flag),
        .o_maint            (o_line_maint_flag),
        .i_state            (entry_state),
        .o_state            (table_state),
        .o_live             (live),
        .o_run_tail         (run_tail),
        .i_rp_entry         (o_rp.rp_entry),
        .o_rp_turn          (line_turn)
    );

    assign o_rp_turn = o_rp_valid && (line_turn || rp_turn_held);
  end else begin : g_no_line
    assign table_state  = entry_state;
    assign live         = '0;
    assign run_tail     = tail;
    assign rejoin_after = '0;
    assign rejoin_head  = 1'b0;
    logic unused_line;
    assign unused_line = ^{i_line_alloc, i_line_dirty_valid, i_line_dirty_id, i_line_rd_take,
                           i_line_rd_done_valid, i_line_rd_done_id, i_line_inst_valid,
                           i_line_inst_id};
    assign {o_line_own_hit, o_line_own_id, o_line_own_rearm, o_line_free_ok, o_line_free_id,
            o_line_free_two, o_line_rd_valid, o_line_rd_id, o_line_rd_old_set, o_line_rd_new_set,
            o_blk_fetch_valid, o_blk_fetch, o_line_target, o_line_next_flag,
            o_line_maint_flag} = '0;
    assign o_rp_turn = o_rp_valid && rp_turn_held;
  end

  // ===========================================================================
  // Maintenance completion
  // ===========================================================================

  // Victims still writing back whenever a maintenance lookup is in flight are
  // marked, and the command waits for them too. A victim may hold a write
  // acknowledged before the command, and the walk no longer finds it in the
  // tags.
  // A clean counts until its write-backs are acknowledged, not until its
  // entry is released. Lookups of its superblock hold a done entry and refill
  // its wait list, so under a stream of them the release may never come.
  logic [ENTRIES-1:0] clean_open;
  logic [ENTRIES-1:0] victim_open;
  logic [ENTRIES-1:0] marked_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      clean_open[e]  = valid_r[e] && !done_r[e] && (kind_r[e] == MT_CLEAN);
      victim_open[e] = valid_r[e] && !done_r[e] && (kind_r[e] == MT_VICTIM);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_r <= '0;
    end else begin
      marked_r <= (marked_r | (i_maint_mark ? victim_open : '0)) & victim_open;
    end
  end

  assign o_maint_busy = maint_waiting || (|clean_open) || (|(marked_r & victim_open));

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Module state reaches these functions only through arguments. A function
  // that reads a flop directly sees its value after the clock edge, while the
  // rest of the property sees the sampled value.
  function automatic logic sb_unique(input logic [ENTRIES-1:0] valid,
                                     input logic [ENTRIES-1:0][SB_W-1:0] sb);
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (valid[e] && valid[f] && (sb[e] == sb[f])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_one_owner_per_sb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sb_unique(valid_r, sb_r));

  a_join_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_join_valid |-> (table_state[i_join_id].valid || (i_line_alloc_valid && (i_line_alloc.id == i_join_id))));

  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (alloc_vec == (ENTRIES'(1) << i_alloc.id)));

  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_victim_valid |-> (victim_vec == (ENTRIES'(1) << i_victim.id)));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_valid && !i_alloc.rearm) |-> !valid_r[i_alloc.id]);

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_victim_valid |-> !valid_r[i_victim.id]);

  a_rearm_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_valid && i_alloc.rearm) |-> (valid_r[i_alloc.id] && done_r[i_alloc.id]));

  a_done_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mt_done_valid[0] |-> (valid_r[i_mt_done[0].mt_entry] && pending_r[i_mt_done[0].mt_entry][i_mt_done[0].sector]));

  a_done_known_entry_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mt_done_valid[1] |-> (valid_r[i_mt_done[1].mt_entry] && pending_r[i_mt_done[1].mt_entry][i_mt_done[1].sector]));

  a_pf_drop_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_drop_valid |-> (valid_r[i_pf_drop.mt_entry] && pending_r[i_pf_drop.mt_entry][i_pf_drop.sector]));

  a_pf_drop_own_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_drop_valid |-> !((i_mt_done_valid[0] && (i_mt_done[0].mt_entry == i_pf_drop.mt_entry)
                             && (i_mt_done[0].sector == i_pf_drop.sector))
                            || (i_mt_done_valid[1] && (i_mt_done[1].mt_entry == i_pf_drop.mt_entry)
                             && (i_mt_done[1].sector == i_pf_drop.sector))));

  a_wb_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evict_wb_valid |-> (valid_r[i_evict_wb_entry] && wb_wait_r[i_evict_wb_entry]));

  a_readout_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evict_readout_valid |-> valid_r[i_evict_readout_entry]);

  a_done_row_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r & done_r & has_way_r & ~row_ok_r) == '0);

  a_marked_victims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marked_r & ~valid_r) == '0);

  // The selected state is what the entry holds one cycle later, but for the
  // fields that completions change. The head of an empty list is not
  // compared, because it can be X in four-state simulation.
  logic                 check_sel_r;
  logic      [MT_W-1:0] check_id_r;
  // the fields that completions change are not compared
  /* verilator lint_off UNUSEDSIGNAL */
  mt_state_t            check_state_r;
  mt_state_t            check_now;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sel_r <= 1'b0;
    end else begin
      check_sel_r <= s2_valid_r && (s2_replay_r ? o_sel.valid : o_own_hit);
    end
  end

  always_ff @(posedge i_clk) begin
    check_id_r    <= sel_id;
    check_state_r <= o_sel;
  end

  assign check_now = table_state[check_id_r];

  a_sel_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_sel_r |-> (check_now.valid && (check_now.kind == check_state_r.kind)
                       && (check_now.sb == check_state_r.sb) && (check_now.set == check_state_r.set)
                       && (check_now.way == check_state_r.way)
                       && (check_now.has_way == check_state_r.has_way)
                       && (check_now.list_empty == check_state_r.list_empty)
                       && (check_now.list_empty || (check_now.head == check_state_r.head))));

  // owner vector and owned ways as the writes leave them, entry by entry
  logic [ ENTRIES-1:0] own_vec;
  logic [NUM_WAYS-1:0] owned_ways_ref;

  always_comb begin
    own_vec = s2_vec_r & valid_r & ~write_vec;
    if (patch_alloc) own_vec = own_vec | alloc_vec;
    if (patch_victim) own_vec = own_vec | victim_vec;
    for (int w = 0; w < NUM_WAYS; w++) begin
      owned_ways_ref[w] = ((s2_ways_r[w] & valid_r & ~write_vec) != '0)
          || (i_alloc_valid && i_alloc_q_set && (i_alloc.way == WAY_W'(w)))
          || (i_victim_valid && i_victim_q_set && (i_victim.way == WAY_W'(w)));
    end
  end

  a_own_cases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_own_hit == (own_vec != '0)) && (o_owned_ways == owned_ways_ref));

  a_own_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(s2_vec_r) && $onehot0(own_vec));

  a_own_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_own_hit |-> (own_vec == (ENTRIES'(1) << o_own_id)));

  a_patch_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_alloc_valid || ((i_alloc_q_sb == (i_alloc.sb == s2_sb_r))
                          && (i_alloc_q_set == set_hit(
      i_alloc.has_way, i_alloc.set, s2_set_r
  )))) && (!i_victim_valid ||
           ((i_victim_q_sb == (i_victim.sb == s2_sb_r)) && (i_victim_q_set == set_hit(
      i_victim.has_way, i_victim.set, s2_set_r
  )))));

  a_merge_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid |-> (valid_r[i_merge_id] && !done_r[i_merge_id]));

  a_merge_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid |-> (merge_id_r == i_merge_id));
`endif

endmodule
