// =============================================================================
// bdz_miss_tracker.sv : superblock owners, wait lists and replay
// =============================================================================

module bdz_miss_tracker
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ownership query from the compare stage
    input logic                 i_q_valid,
    input logic                 i_q_by_way,
    input logic [     SB_W-1:0] i_q_sb,
    input logic [SET_W_MAX-1:0] i_q_set,
    input logic [    WAY_W-1:0] i_q_way,

    // answer in the action stage
    output logic                     o_own_hit,
    output logic      [    MT_W-1:0] o_own_id,
    output logic      [NUM_WAYS-1:0] o_owned_ways,
    input  logic                     i_sel_replay,
    input  logic      [    MT_W-1:0] i_sel_entry,
    output mt_state_t                o_sel,

    // free resources
    output logic [1:0]           o_free_ok,
    output logic [1:0][MT_W-1:0] o_free_id,
    output logic                 o_node_ok,
    output logic                 o_admit_ok,

    // updates from the action stage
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
    input logic                     i_pop_maint,
    input logic                     i_retire_valid,
    input logic                     i_retire_squash,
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

    output logic [  MT_ENTRIES-1:0]                o_row_ready,
    output logic [CH_PER_SLICE-1:0][NUM_BANKS-1:0] o_row_hold,
    input  logic                                   i_maint_mark,
    output logic                                   o_maint_busy
);

  localparam int COUNT_W = NODE_W + 1;
  localparam int STORE_W = $bits(wait_word_t);

  // ===========================================================================
  // Entry table
  // ===========================================================================

  logic     [  MT_ENTRIES-1:0]                valid_r;
  logic     [  MT_ENTRIES-1:0]                done_r;
  mt_kind_e [  MT_ENTRIES-1:0]                kind_r;
  logic     [  MT_ENTRIES-1:0][     SB_W-1:0] sb_r;
  logic     [  MT_ENTRIES-1:0][SET_W_MAX-1:0] set_r;
  logic     [  MT_ENTRIES-1:0][    WAY_W-1:0] way_r;
  logic     [  MT_ENTRIES-1:0]                has_way_r;
  logic     [  MT_ENTRIES-1:0][  SECTORS-1:0] pending_r;
  logic     [  MT_ENTRIES-1:0][  SECTORS-1:0] err_r;
  logic     [  MT_ENTRIES-1:0]                fixup_r;
  logic     [  MT_ENTRIES-1:0]                row_ok_r;
  logic     [  MT_ENTRIES-1:0]                wb_wait_r;
  logic     [  MT_ENTRIES-1:0]                ch_r;
  logic     [  MT_ENTRIES-1:0][   BANK_W-1:0] bank_r;

  // wait lists
  logic     [  MT_ENTRIES-1:0][   NODE_W-1:0] head_r;
  logic     [  MT_ENTRIES-1:0][   NODE_W-1:0] tail_r;
  logic     [  MT_ENTRIES-1:0][  COUNT_W-1:0] count_r;
  logic     [WAIT_ENTRIES-1:0][   NODE_W-1:0] next_r;
  logic     [WAIT_ENTRIES-1:0]                node_free_r;

  logic     [  MT_ENTRIES-1:0]                free_now;
  logic     [  MT_ENTRIES-1:0][  SECTORS-1:0] pending_nxt;
  logic     [  MT_ENTRIES-1:0][  SECTORS-1:0] err_nxt;
  logic     [  MT_ENTRIES-1:0]                wb_wait_nxt;
  logic     [  MT_ENTRIES-1:0]                row_ok_nxt;
  logic     [  MT_ENTRIES-1:0]                s3_ref;

  // ===========================================================================
  // Free entries and nodes
  // ===========================================================================

  logic     [  MT_ENTRIES-1:0]                free_vec;
  logic     [  MT_ENTRIES-1:0]                first_onehot;
  logic     [      NODE_W-1:0]                node_id;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  MT_ENTRIES-1:0]                second_onehot;
  logic     [WAIT_ENTRIES-1:0]                node_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [        NODE_W:0]                node_count_r;
  logic     [          MT_W:0]                free_count_r;

  assign free_vec = ~valid_r;

  // one-hot outputs other than the first are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MT_ENTRIES-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  bdz_ffs #(
      .N(MT_ENTRIES)
  ) u_free_first (
      .i_vec   (free_vec),
      .o_valid (o_free_ok[0]),
      .o_idx   (o_free_id[0]),
      .o_onehot(first_onehot)
  );

  bdz_ffs #(
      .N(MT_ENTRIES)
  ) u_free_second (
      .i_vec   (free_vec & ~first_onehot),
      .o_valid (o_free_ok[1]),
      .o_idx   (o_free_id[1]),
      .o_onehot(second_onehot)
  );

  bdz_ffs #(
      .N(WAIT_ENTRIES)
  ) u_node_free (
      .i_vec   (node_free_r),
      .o_valid (o_node_ok),
      .o_idx   (node_id),
      .o_onehot(node_onehot)
  );

  // Admission counts lag one cycle, which the margins absorb
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= (MT_W + 1)'(MT_ENTRIES);
      node_count_r <= (NODE_W + 1)'(WAIT_ENTRIES);
    end else begin
      free_count_r <= (MT_W + 1)'($countones(free_vec));
      node_count_r <= (NODE_W + 1)'($countones(node_free_r));
    end
  end

  assign o_admit_ok = (int'(free_count_r) >= ADMIT_ENTRIES) && (int'(node_count_r) >= ADMIT_NODES);

  // ===========================================================================
  // Ownership compare
  // ===========================================================================

  logic [      MT_W-1:0]           q_id;
  logic [  NUM_WAYS-1:0]           q_ways;
  logic [  NUM_WAYS-1:0][MT_W-1:0] q_way_id;
  logic [MT_ENTRIES-1:0]           q_match;
  logic [MT_ENTRIES-1:0]           q_vec;

  always_comb begin
    q_id     = '0;
    q_ways   = '0;
    q_way_id = '0;
    for (int e = 0; e < MT_ENTRIES; e++) begin
      q_match[e] = valid_r[e] && (sb_r[e] == i_q_sb);
      if (q_match[e]) q_id = MT_W'(e);
      if (valid_r[e] && has_way_r[e] && (set_r[e] == i_q_set)) begin
        q_ways[way_r[e]]   = 1'b1;
        q_way_id[way_r[e]] = MT_W'(e);
      end
    end
  end

  // The owner is also kept one-hot, so the action stage reads its state
  // through an AND-OR rather than a wide binary mux.
  always_comb begin
    q_vec = q_match;
    if (i_q_by_way) begin
      q_vec = '0;
      if (q_ways[i_q_way]) q_vec[q_way_id[i_q_way]] = 1'b1;
    end
  end

  // registered answer, then patched with last cycle's allocations
  logic                                 s3_valid_r;
  logic                                 s3_by_way_r;
  logic      [      SB_W-1:0]           s3_sb_r;
  logic      [ SET_W_MAX-1:0]           s3_set_r;
  logic      [     WAY_W-1:0]           s3_way_r;
  logic      [MT_ENTRIES-1:0]           s3_vec_r;
  logic      [      MT_W-1:0]           s3_id_r;
  logic      [  NUM_WAYS-1:0]           s3_ways_r;
  logic      [  NUM_WAYS-1:0][MT_W-1:0] s3_way_id_r;
  logic                                 prev_alloc_r;
  logic                                 prev_victim_r;
  // the data-side fields of last cycle's allocations are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  mt_alloc_t                            prev_a_r;
  mt_alloc_t                            prev_v_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r    <= 1'b0;
      prev_alloc_r  <= 1'b0;
      prev_victim_r <= 1'b0;
    end else begin
      s3_valid_r    <= i_q_valid;
      prev_alloc_r  <= i_alloc_valid;
      prev_victim_r <= i_victim_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_by_way_r <= i_q_by_way;
    s3_sb_r     <= i_q_sb;
    s3_set_r    <= i_q_set;
    s3_way_r    <= i_q_way;
    s3_vec_r    <= q_vec;
    s3_id_r     <= i_q_by_way ? q_way_id[i_q_way] : q_id;
    s3_ways_r   <= q_ways;
    s3_way_id_r <= q_way_id;
    prev_a_r    <= i_alloc;
    prev_v_r    <= i_victim;
  end

  // Last cycle's allocations may take over the answer. Their states are
  // read in parallel with the registered owner, so the superblock compare
  // only picks among finished states.
  logic patch_alloc;
  logic patch_victim;

  always_comb begin
    patch_alloc  = 1'b0;
    patch_victim = 1'b0;
    if (s3_by_way_r) begin
      patch_alloc = prev_alloc_r && prev_a_r.has_way && (prev_a_r.set == s3_set_r)
          && (prev_a_r.way == s3_way_r);
    end else begin
      patch_alloc  = prev_alloc_r && (prev_a_r.sb == s3_sb_r);
      patch_victim = prev_victim_r && (prev_v_r.sb == s3_sb_r);
    end
  end

  always_comb begin
    o_own_hit = (s3_vec_r & valid_r) != '0;
    o_own_id  = s3_id_r;
    for (int w = 0; w < NUM_WAYS; w++) begin
      o_owned_ways[w] = s3_ways_r[w] && valid_r[s3_way_id_r[w]];
    end
    if (prev_alloc_r && prev_a_r.has_way && (prev_a_r.set == s3_set_r)) begin
      o_owned_ways[prev_a_r.way] = 1'b1;
    end
    if (patch_alloc) begin
      o_own_hit = 1'b1;
      o_own_id  = prev_a_r.id;
    end
    if (patch_victim) begin
      o_own_hit = 1'b1;
      o_own_id  = prev_v_r.id;
    end
  end

  // state of every entry as the action stage sees it
  mt_state_t [MT_ENTRIES-1:0] entry_state;

  always_comb begin
    for (int e = 0; e < MT_ENTRIES; e++) begin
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
      entry_state[e].list_empty = (count_r[e] == '0);
      entry_state[e].head       = head_r[e];
    end
  end

  // An entry written last cycle holds what the allocation carried. The id,
  // row and bank fields are not part of the state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mt_state_t state_new(input mt_alloc_t a, input mt_state_t stored);
    mt_state_t st;
    st         = stored;
    st.valid   = 1'b1;
    st.done    = 1'b0;
    st.kind    = a.kind;
    st.sb      = a.sb;
    st.set     = a.set;
    st.way     = a.way;
    st.has_way = a.has_way;
    st.pending = a.pending;
    st.err     = '0;
    st.fixup   = 1'b0;
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [MT_W-1:0] sel_id;
  mt_state_t            sel_base;
  mt_state_t            sel_replay;

  always_comb begin
    sel_base = '0;
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (s3_vec_r[e]) sel_base = sel_base | entry_state[e];
    end
  end

  assign sel_replay = entry_state[i_sel_entry];
  assign sel_id     = i_sel_replay ? i_sel_entry : o_own_id;

  always_comb begin
    if (i_sel_replay) o_sel = sel_replay;
    else if (patch_victim) o_sel = state_new(prev_v_r, entry_state[prev_v_r.id]);
    else if (patch_alloc) o_sel = state_new(prev_a_r, entry_state[prev_a_r.id]);
    else o_sel = sel_base;
  end

  // An entry the action stage may join this cycle is not freed
  always_comb begin
    s3_ref = '0;
    if (s3_valid_r) begin
      s3_ref[o_own_id] = 1'b1;
      s3_ref[sel_id]   = 1'b1;
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // Completions are applied before merges, and the done check looks only at
  // them. A merge always adds a sector, so it just blocks done.
  logic [MT_ENTRIES-1:0][SECTORS-1:0] pending_left;
  logic [MT_ENTRIES-1:0][SECTORS-1:0] err_seen;
  logic [MT_ENTRIES-1:0]              merge_hit;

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
    merge_hit   = '0;
    if (i_merge_valid) begin
      pending_nxt[i_merge_id] = pending_left[i_merge_id] | i_merge_mask;
      merge_hit[i_merge_id]   = 1'b1;
    end
    if (i_fix_done_valid) err_nxt[i_fix_done_id] = '0;
  end

  always_comb begin
    for (int e = 0; e < MT_ENTRIES; e++) begin
      free_now[e] = valid_r[e] && done_r[e] && (count_r[e] == '0) && !fixup_r[e] && !s3_ref[e];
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
      for (int e = 0; e < MT_ENTRIES; e++) begin
        pending_r[e] <= pending_nxt[e];
        err_r[e]     <= err_nxt[e];
        wb_wait_r[e] <= wb_wait_nxt[e];
        if (free_now[e]) valid_r[e] <= 1'b0;
        // An entry that owns a row stays undone until its victim is read out.
        // Its sectors can all fail in far memory before that, and a free
        // entry would let the late read-out mark a reused entry ready.
        if (valid_r[e] && !done_r[e] && (pending_left[e] == '0) && !merge_hit[e]
            && !wb_wait_nxt[e] && (row_ok_nxt[e] || !has_way_r[e])) begin
          done_r[e]  <= 1'b1;
          fixup_r[e] <= (err_seen[e] != '0);
        end
      end
      if (i_fix_done_valid) fixup_r[i_fix_done_id] <= 1'b0;
      row_ok_r <= row_ok_nxt;
      if (i_victim_valid) begin
        valid_r[i_victim.id]   <= 1'b1;
        done_r[i_victim.id]    <= 1'b0;
        fixup_r[i_victim.id]   <= 1'b0;
        row_ok_r[i_victim.id]  <= i_victim.row_ok;
        wb_wait_r[i_victim.id] <= i_victim.wb_wait;
        pending_r[i_victim.id] <= '0;
        err_r[i_victim.id]     <= '0;
      end
      if (i_alloc_valid) begin
        valid_r[i_alloc.id]   <= 1'b1;
        done_r[i_alloc.id]    <= 1'b0;
        fixup_r[i_alloc.id]   <= 1'b0;
        row_ok_r[i_alloc.id]  <= i_alloc.row_ok;
        wb_wait_r[i_alloc.id] <= i_alloc.wb_wait;
        pending_r[i_alloc.id] <= i_alloc.pending;
        err_r[i_alloc.id]     <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_victim_valid) begin
      kind_r[i_victim.id]    <= i_victim.kind;
      sb_r[i_victim.id]      <= i_victim.sb;
      set_r[i_victim.id]     <= i_victim.set;
      way_r[i_victim.id]     <= i_victim.way;
      has_way_r[i_victim.id] <= i_victim.has_way;
      ch_r[i_victim.id]      <= i_victim.ch;
      bank_r[i_victim.id]    <= i_victim.bank;
    end
    if (i_alloc_valid) begin
      kind_r[i_alloc.id]    <= i_alloc.kind;
      sb_r[i_alloc.id]      <= i_alloc.sb;
      set_r[i_alloc.id]     <= i_alloc.set;
      way_r[i_alloc.id]     <= i_alloc.way;
      has_way_r[i_alloc.id] <= i_alloc.has_way;
      ch_r[i_alloc.id]      <= i_alloc.ch;
      bank_r[i_alloc.id]    <= i_alloc.bank;
    end
  end

  assign o_row_ready = row_ok_r;

  // rows with fills outstanding stay open
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_hold <= '0;
    end else begin
      o_row_hold <= '0;
      for (int e = 0; e < MT_ENTRIES; e++) begin
        if (valid_r[e] && has_way_r[e] && (pending_r[e] != '0)) begin
          o_row_hold[ch_r[e]][bank_r[e]] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Wait lists
  // ===========================================================================

  logic                     ram_re;
  logic       [ NODE_W-1:0] ram_raddr;
  wait_word_t               ram_rdata;
  logic       [STORE_W-1:0] ram_rdata_bits;
  logic       [ NODE_W-1:0] join_node;
  logic       [ NODE_W-1:0] pop_node;
  logic       [       15:0] maint_wait_r;
  logic       [       15:0] maint_wait_step;
  logic       [       15:0] maint_wait_up;
  logic       [       15:0] maint_wait_down;

  assign join_node = node_id;

  // Both sums are formed from the flop, and the late step only selects one.
  assign maint_wait_step = 16'(i_join_valid && i_join_word.is_maint)
          - 16'(i_pop_valid && i_pop_maint);
  assign maint_wait_up = maint_wait_r + 16'd1;
  assign maint_wait_down = maint_wait_r - 16'd1;
  assign pop_node = head_r[i_pop_id];

  bdz_ram_1r1w #(
      .DEPTH(WAIT_ENTRIES),
      .WIDTH(STORE_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata_bits),
      .i_we   (i_join_valid),
      .i_waddr(join_node),
      .i_wdata(i_join_word)
  );

  assign ram_rdata = wait_word_t'(ram_rdata_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      node_free_r  <= '1;
      maint_wait_r <= '0;
    end else begin
      if (i_join_valid) begin
        node_free_r[join_node] <= 1'b0;
        count_r[i_join_id]     <= count_r[i_join_id] + COUNT_W'(1);
      end
      if (i_pop_valid) begin
        node_free_r[pop_node] <= 1'b1;
        count_r[i_pop_id]     <= count_r[i_pop_id] - COUNT_W'(1);
      end
      if (maint_wait_step == 16'd1) maint_wait_r <= maint_wait_up;
      else if (maint_wait_step == '1) maint_wait_r <= maint_wait_down;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_join_valid) begin
      tail_r[i_join_id] <= join_node;
      if (count_r[i_join_id] == '0) head_r[i_join_id] <= join_node;
      else next_r[tail_r[i_join_id]] <= join_node;
    end
    if (i_pop_valid) begin
      head_r[i_pop_id] <= next_r[pop_node];
    end
  end

  // ===========================================================================
  // Replay engine
  // ===========================================================================

  // One entry is replayed at a time, and a new one starts only when no
  // replay is left in the pipeline, so a node is never in flight twice.
  logic [MT_ENTRIES-1:0] eligible;
  logic [      MT_W-1:0] pick_id;
  logic                  eng_active_r;
  logic [      MT_W-1:0] eng_id_r;
  logic                  eng_fix_r;
  logic [    NODE_W-1:0] eng_node_r;
  logic [           2:0] inflight_r;
  logic                  rp_valid_r;
  logic                  rp_fix_r;
  logic [    NODE_W-1:0] rp_node_r;
  logic [      MT_W-1:0] rp_id_r;
  logic                  slot_free;
  logic                  start;
  logic                  emit_fix;
  logic                  emit_node;
  logic                  stop;
  logic [    NODE_W-1:0] start_head;

  always_comb begin
    for (int e = 0; e < MT_ENTRIES; e++) begin
      eligible[e] = valid_r[e] && done_r[e] && ((count_r[e] != '0) || fixup_r[e]);
    end
  end

  bdz_rr_arb #(
      .N(MT_ENTRIES)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_ack      (start),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_id)
  );

  assign slot_free = !rp_valid_r || i_rp_take;
  assign start = !eng_active_r && (inflight_r == '0) && !rp_valid_r && (eligible != '0);
  assign stop = eng_active_r && (!done_r[eng_id_r] || !valid_r[eng_id_r]
      || (i_retire_valid && i_retire_squash && (i_retire_id == eng_id_r)));
  assign emit_fix = eng_active_r && !stop && slot_free && eng_fix_r;
  assign emit_node = eng_active_r && !stop && slot_free && !eng_fix_r && (count_r[eng_id_r] != '0);
  assign ram_re = emit_node;
  assign ram_raddr = eng_node_r;

  // An entry that owes only a fix-up can start with an empty list while a
  // join to it writes the head at the same edge. The run then takes the
  // joined node, because head_r still holds a stale pointer.
  assign start_head = (i_join_valid && (i_join_id == pick_id) && (count_r[pick_id] == '0))
      ? join_node : head_r[pick_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_active_r <= 1'b0;
      inflight_r   <= '0;
      rp_valid_r   <= 1'b0;
    end else begin
      inflight_r <= inflight_r + 3'(i_rp_take) - 3'(i_retire_valid);
      if (i_rp_take) rp_valid_r <= 1'b0;
      if (emit_fix || emit_node) rp_valid_r <= 1'b1;
      if (start) begin
        eng_active_r <= 1'b1;
      end else if (stop) begin
        eng_active_r <= 1'b0;
      end else if (emit_fix && (count_r[eng_id_r] == '0)) begin
        eng_active_r <= 1'b0;
      end else if (emit_node && (eng_node_r == tail_r[eng_id_r])) begin
        eng_active_r <= 1'b0;
      end else if (eng_active_r && !eng_fix_r && (count_r[eng_id_r] == '0)) begin
        eng_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      eng_id_r   <= pick_id;
      eng_fix_r  <= fixup_r[pick_id];
      eng_node_r <= start_head;
    end else begin
      if (emit_fix) eng_fix_r <= 1'b0;
      if (emit_node) eng_node_r <= next_r[eng_node_r];
    end
    if (emit_fix || emit_node) begin
      rp_fix_r  <= emit_fix;
      rp_node_r <= eng_node_r;
      rp_id_r   <= eng_id_r;
    end
  end

  always_comb begin
    o_rp             = '0;
    o_rp.from_replay = 1'b1;
    o_rp.node        = rp_node_r;
    o_rp.rp_entry    = rp_id_r;
    if (rp_fix_r) begin
      o_rp.kind   = LK_FIXUP;
      o_rp.sb     = sb_r[rp_id_r];
      o_rp.set    = set_r[rp_id_r];
      o_rp.way    = way_r[rp_id_r];
      o_rp.by_way = 1'b1;
    end else if (ram_rdata.is_maint) begin
      o_rp.kind   = LK_MAINT;
      o_rp.maint  = ram_rdata.maint;
      o_rp.sb     = ram_rdata.maint.sb;
      o_rp.set    = ram_rdata.maint.set;
      o_rp.way    = ram_rdata.maint.way;
      o_rp.by_way = !ram_rdata.maint.by_sb;
    end else begin
      o_rp.kind = LK_REQ;
      o_rp.req  = ram_rdata.req;
      o_rp.sb   = sb_of(ram_rdata.req.req.saddr);
    end
  end

  assign o_rp_valid = rp_valid_r;

  // ===========================================================================
  // Maintenance completion
  // ===========================================================================

  // Victims still writing back whenever a maintenance lookup is in flight are
  // marked, and the command waits for them too. A victim may hold a write
  // acknowledged before the command, and the walk no longer finds it in the
  // tags.
  logic [MT_ENTRIES-1:0] clean_open;
  logic [MT_ENTRIES-1:0] victim_open;
  logic [MT_ENTRIES-1:0] marked_r;

  always_comb begin
    for (int e = 0; e < MT_ENTRIES; e++) begin
      clean_open[e]  = valid_r[e] && (kind_r[e] == MT_CLEAN);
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

  assign o_maint_busy = (maint_wait_r != '0) || (|clean_open) || (|(marked_r & victim_open));

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Module state reaches these functions only through arguments. A function
  // that reads a flop directly sees its value after the clock edge, while the
  // rest of the property sees the sampled value.
  function automatic logic sb_unique(input logic [MT_ENTRIES-1:0] valid,
                                     input logic [MT_ENTRIES-1:0][SB_W-1:0] sb);
    for (int e = 0; e < MT_ENTRIES; e++) begin
      for (int f = e + 1; f < MT_ENTRIES; f++) begin
        if (valid[e] && valid[f] && (sb[e] == sb[f])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int listed_nodes(input logic [MT_ENTRIES-1:0][COUNT_W-1:0] count);
    int n;
    n = 0;
    for (int e = 0; e < MT_ENTRIES; e++) n += int'(count[e]);
    return n;
  endfunction

  a_one_owner_per_sb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sb_unique(valid_r, sb_r));

  int listed_total;
  int free_total;

  always_comb begin
    listed_total = listed_nodes(count_r);
    free_total   = $countones(node_free_r);
  end

  a_wait_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) listed_total + free_total == WAIT_ENTRIES);

  a_join_has_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join_valid |-> o_node_ok);

  a_join_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join_valid |-> valid_r[i_join_id]);

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> (count_r[i_pop_id] != '0));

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

  a_emit_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_node |-> !node_free_r[eng_node_r]);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= 3'd5);

  a_marked_victims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marked_r & ~valid_r) == '0);

  // Case equality, because the head pointer of an empty list can be X in
  // four-state simulation.
  a_sel_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s3_valid_r && (i_sel_replay || o_own_hit)) |-> (o_sel === entry_state[sel_id]));

  a_own_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(s3_vec_r));

  a_merge_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid |-> (valid_r[i_merge_id] && !done_r[i_merge_id]));
`endif

endmodule
