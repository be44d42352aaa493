// =============================================================================
// bdz_mt_line.sv : tracker line owners of the tag cache
// =============================================================================

module bdz_mt_line
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    parameter int LINES   = LINE_ENTRIES,
    parameter int SET_W   = 12,
    parameter int LINE_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // query of the compare stage (S1)
    input logic                 i_q_valid,
    input logic [SET_W_MAX-1:0] i_q_set,

    // answer in the outcome stage (S2)
    output logic            o_own_hit,
    output logic [MT_W-1:0] o_own_id,
    output logic            o_own_rearm,
    output logic            o_free_ok,
    output logic [MT_W-1:0] o_free_id,
    output logic            o_free_two,

    // effects-stage updates (S3)
    input logic                      i_alloc_valid,
    input line_alloc_t               i_alloc,
    input logic                      i_dirty_valid,
    input logic        [   MT_W-1:0] i_dirty_id,
    input logic                      i_inst_valid,
    input logic        [   MT_W-1:0] i_inst_id,
    input logic        [ENTRIES-1:0] i_join_all,
    input logic        [ NODE_W-1:0] i_join_node,
    input logic        [ENTRIES-1:0] i_pop_all,
    input logic        [ NODE_W-1:0] i_pop_node,
    // line entries that the outcome stage selects for a replay
    input logic        [  LINES-1:0] i_sel_hold,

    // place of a waiter of the pass that is joined again
    output logic [NODE_W-1:0] o_rejoin_after,
    output logic              o_rejoin_head,

    // data entries and their allocations of this cycle
    input logic [  ENTRIES-1:0]                i_data_valid,
    input logic [  ENTRIES-1:0][SET_W_MAX-1:0] i_data_set,
    input logic                                i_data_alloc_valid,
    input logic [SET_W_MAX-1:0]                i_data_alloc_set,
    input logic                                i_data_victim_valid,
    input logic [SET_W_MAX-1:0]                i_data_victim_set,

    // wait lists of every entry
    input logic [  LINES-1:0]             i_listed,
    input logic [ENTRIES-1:0][NODE_W-1:0] i_tail_all,

    // read slot of a dirty line
    output logic                 o_rd_valid,
    output logic [     MT_W-1:0] o_rd_id,
    output logic [SET_W_MAX-1:0] o_rd_old_set,
    output logic [SET_W_MAX-1:0] o_rd_new_set,
    input  logic                 i_rd_take,
    input  logic                 i_rd_done_valid,
    input  logic [     MT_W-1:0] i_rd_done_id,

    // fetch of a clean or invalid line
    output logic       o_fetch_valid,
    output blk_fetch_t o_fetch,

    // per-entry flags of the install slot
    output logic [LINES-1:0][SET_W_MAX-1:0] o_target,
    output logic [LINES-1:0]                o_next,
    output logic [LINES-1:0]                o_maint,

    // entry table with the line entries filled in, for the selected state
    // and the replay engine
    input  mt_state_t [ENTRIES-1:0]             i_state,
    output mt_state_t [ENTRIES-1:0]             o_state,
    output logic      [ENTRIES-1:0]             o_live,
    output logic      [ENTRIES-1:0][NODE_W-1:0] o_run_tail,
    input  logic      [   MT_W-1:0]             i_rp_entry,
    output logic                                o_rp_turn
);

  localparam int BASE = ENTRIES - LINES;
  localparam int PICK_W = (LINES > 1) ? $clog2(LINES) : 1;

  // lists and list updates of the line entries
  logic [LINES-1:0][NODE_W-1:0] tail;
  logic [LINES-1:0]             join_vec;
  logic [LINES-1:0]             pop_vec;

  assign tail     = i_tail_all[ENTRIES-1:BASE];
  assign join_vec = i_join_all[ENTRIES-1:BASE];
  assign pop_vec  = i_pop_all[ENTRIES-1:BASE];

  typedef enum logic [1:0] {
    LN_WAIT_OLD = 2'd0,
    LN_READ     = 2'd1,
    LN_FETCH    = 2'd2,
    LN_PASS     = 2'd3
  } line_step_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_W-1:0] line_index(input logic [SET_W_MAX-1:0] set);
    return set[LINE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LINES-1:0] decode(input logic valid, input logic [MT_W-1:0] id);
    logic [LINES-1:0] vec;
    for (int b = 0; b < LINES; b++) vec[b] = valid && (id == MT_W'(BASE + b));
    return vec;
  endfunction

  function automatic logic [MT_W-1:0] id_of(input logic [LINES-1:0] onehot);
    logic [MT_W-1:0] id;
    id = MT_W'(BASE);
    for (int b = 0; b < LINES; b++) begin
      if (onehot[b]) id = id | MT_W'(b);
    end
    return id;
  endfunction

  // home of a set's tag block within the slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic near_addr_t block_home(input logic [SET_W_MAX-1:0] set);
    home_t      home;
    near_addr_t near;
    home      = home_of(set, 1'b0, SET_W);
    near.ch   = home.chan[0];
    near.bank = home.bank;
    near.row  = home.row;
    near.col  = home.col;
    return near;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic       [LINES-1:0]                valid_r;
  line_step_e [LINES-1:0]                step_r;
  logic       [LINES-1:0][   LINE_W-1:0] line_r;
  logic       [LINES-1:0][SET_W_MAX-1:0] target_r;
  logic       [LINES-1:0]                old_valid_r;
  logic       [LINES-1:0][SET_W_MAX-1:0] old_set_r;
  logic       [LINES-1:0]                dirty_r;
  logic       [LINES-1:0]                maint_r;
  logic       [LINES-1:0]                next_r;
  logic       [LINES-1:0]                rd_taken_r;
  logic       [LINES-1:0]                old_owned_r;
  logic       [LINES-1:0][   NODE_W-1:0] pass_end_r;
  logic       [LINES-1:0][   NODE_W-1:0] rejoin_at_r;
  logic       [LINES-1:0]                pass_over_r;

  logic       [LINES-1:0]                alloc_vec;
  logic       [LINES-1:0]                new_vec;
  logic       [LINES-1:0]                rearm_vec;
  logic       [LINES-1:0]                dirty_vec;
  logic       [LINES-1:0]                inst_vec;
  logic       [LINES-1:0]                rd_done_vec;
  logic       [LINES-1:0]                rp_vec;

  // A new entry is the one offered free in the cycle before, and a re-arm
  // names the entry of the replay that S2 selected then. Both are kept as
  // registered one-hot vectors, so no decode of the id reaches the answer.
  logic       [LINES-1:0]                offered_r;
  logic       [LINES-1:0]                replay_sel_r;

  always_comb begin
    new_vec     = (i_alloc_valid && !i_alloc.rearm) ? offered_r : '0;
    rearm_vec   = (i_alloc_valid && i_alloc.rearm) ? replay_sel_r : '0;
    alloc_vec   = new_vec | rearm_vec;
    dirty_vec   = decode(i_dirty_valid, i_dirty_id);
    inst_vec    = decode(i_inst_valid, i_inst_id);
    rd_done_vec = decode(i_rd_done_valid, i_rd_done_id);
    rp_vec      = decode(1'b1, i_rp_entry);
  end

  // ===========================================================================
  // Line query
  // ===========================================================================

  // The query's line is compared with the entries as this cycle's
  // allocation leaves them, and the match is registered for S2.
  logic [ LINES-1:0] q_match;
  logic              q_valid_r;
  logic [ LINES-1:0] match_r;
  logic [LINE_W-1:0] q_line_r;
  logic              same_line_r;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      q_match[b] = (valid_r[b] && !alloc_vec[b] && (line_r[b] == line_index(i_q_set))) ||
          (alloc_vec[b] && (line_index(i_alloc.set) == line_index(i_q_set)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r   <= 1'b0;
      match_r     <= '0;
      same_line_r <= 1'b0;
    end else begin
      q_valid_r   <= i_q_valid;
      match_r     <= i_q_valid ? q_match : '0;
      // the lookup now in S2 allocates in S3 next cycle, against the query behind it
      same_line_r <= i_q_valid && q_valid_r && (q_line_r == line_index(i_q_set));
    end
  end

  always_ff @(posedge i_clk) begin
    q_line_r <= line_index(i_q_set);
  end

  // A new entry allocated this cycle for the lookup ahead is patched in
  // through the registered line compare.
  logic [LINES-1:0] own_vec;
  logic [LINES-1:0] pass_end_pop;
  logic [LINES-1:0] pass_over_now;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      pass_end_pop[b] = pop_vec[b] && (step_r[b] == LN_PASS) && !pass_over_r[b]
          && (i_pop_node == pass_end_r[b]);
    end
    pass_over_now = (pass_over_r | pass_end_pop) & ~rearm_vec;
    own_vec = match_r & valid_r;
    if (same_line_r) own_vec = own_vec | new_vec;
  end

  assign o_own_hit   = own_vec != '0;
  assign o_own_id    = (same_line_r && (new_vec != '0)) ? i_alloc.id : id_of(match_r & valid_r);
  assign o_own_rearm = (own_vec & pass_over_now) != '0;

  // ===========================================================================
  // Free entry
  // ===========================================================================

  logic [LINES-1:0] free_vec;
  logic [LINES-1:0] free_pick;
  logic [LINES-1:0] free_below;

  always_comb begin
    free_vec   = ~valid_r & ~alloc_vec;
    free_below = '0;
    for (int b = 1; b < LINES; b++) free_below[b] = free_below[b-1] | free_vec[b-1];
    free_pick = free_vec & ~free_below;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r    <= '0;
      replay_sel_r <= '0;
    end else begin
      offered_r    <= free_pick;
      replay_sel_r <= i_sel_hold;
    end
  end

  assign o_free_ok  = free_vec != '0;
  assign o_free_id  = id_of(free_pick);
  assign o_free_two = (free_vec & ~free_pick) != '0;

  // ===========================================================================
  // Wait for the owners of the old set
  // ===========================================================================

  // Every data entry's set is compared with each old set, the one loaded
  // this cycle included, and the result is registered. Data allocations of
  // this cycle are counted because they are not yet in the table.
  logic [LINES-1:0]                owned_nxt;
  logic [LINES-1:0][SET_W_MAX-1:0] old_cmp;
  logic [LINES-1:0]                old_cmp_valid;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      old_cmp[b] = alloc_vec[b] ? i_alloc.old_set : old_set_r[b];
      old_cmp_valid[b] = alloc_vec[b] ? i_alloc.old_valid : old_valid_r[b];
      owned_nxt[b]     = (i_data_alloc_valid && (i_data_alloc_set == old_cmp[b]))
          || (i_data_victim_valid && (i_data_victim_set == old_cmp[b]));
      for (int e = 0; e < BASE; e++) begin
        if (i_data_valid[e] && (i_data_set[e] == old_cmp[b])) owned_nxt[b] = 1'b1;
      end
      owned_nxt[b] = owned_nxt[b] && old_cmp_valid[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_owned_r <= '0;
    end else begin
      old_owned_r <= owned_nxt;
    end
  end

  // A dirty line takes the read slot, and a clean one sends its fetch here,
  // one entry per cycle.
  logic [LINES-1:0] ready;
  logic [LINES-1:0] dirty_now;
  logic [LINES-1:0] go_read;
  logic [LINES-1:0] clean_ready;
  logic [LINES-1:0] clean_below;
  logic [LINES-1:0] go_fetch;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      ready[b] = valid_r[b] && (step_r[b] == LN_WAIT_OLD) && !old_owned_r[b];
    end
    dirty_now   = dirty_r | dirty_vec;
    go_read     = ready & dirty_now;
    clean_ready = ready & ~dirty_now;
    clean_below = '0;
    for (int b = 1; b < LINES; b++) clean_below[b] = clean_below[b-1] | clean_ready[b-1];
    go_fetch = clean_ready & ~clean_below;
  end

  // ===========================================================================
  // Read slot and fetch
  // ===========================================================================

  // The offer is held until S0 takes it. The next offer is picked from the
  // entries that want the slot and have not been taken.
  logic                 rd_valid_r;
  logic [    LINES-1:0] rd_vec_r;
  logic [SET_W_MAX-1:0] rd_old_r;
  logic [SET_W_MAX-1:0] rd_new_r;
  logic [    LINES-1:0] rd_want;
  logic [    LINES-1:0] rd_below;
  logic [    LINES-1:0] rd_pick;
  logic [SET_W_MAX-1:0] rd_pick_old;
  logic [SET_W_MAX-1:0] rd_pick_new;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      rd_want[b] = (valid_r[b] && (step_r[b] == LN_READ) && !rd_taken_r[b]) || go_read[b];
    end
    if (i_rd_take) rd_want = rd_want & ~rd_vec_r;
    rd_below = '0;
    for (int b = 1; b < LINES; b++) rd_below[b] = rd_below[b-1] | rd_want[b-1];
    rd_pick     = rd_want & ~rd_below;
    rd_pick_old = '0;
    rd_pick_new = '0;
    for (int b = 0; b < LINES; b++) begin
      if (rd_pick[b]) rd_pick_old = rd_pick_old | old_set_r[b];
      if (rd_pick[b]) rd_pick_new = rd_pick_new | target_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_vec_r   <= '0;
    end else if (!rd_valid_r || i_rd_take) begin
      rd_valid_r <= rd_pick != '0;
      rd_vec_r   <= rd_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rd_valid_r || i_rd_take) begin
      rd_old_r <= rd_pick_old;
      rd_new_r <= rd_pick_new;
    end
  end

  assign o_rd_valid   = rd_valid_r;
  assign o_rd_id      = id_of(rd_vec_r);
  assign o_rd_old_set = rd_old_r;
  assign o_rd_new_set = rd_new_r;

  logic                       fetch_valid_r;
  blk_fetch_t                 fetch_r;
  logic       [SET_W_MAX-1:0] fetch_set;

  always_comb begin
    fetch_set = '0;
    for (int b = 0; b < LINES; b++) begin
      if (go_fetch[b]) fetch_set = fetch_set | target_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= go_fetch != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_r.id       <= LINE_ID_W'(PICK_W'(id_of(go_fetch) - MT_W'(BASE)));
    fetch_r.wb       <= 1'b0;
    fetch_r.old_home <= '0;
    fetch_r.new_home <= block_home(fetch_set);
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch       = fetch_r;

  // ===========================================================================
  // Waiters of the pass joined again
  // ===========================================================================

  // A waiter of the pass that finds the line holding another set is linked
  // in behind the pass end, or behind the pass waiter placed there last,
  // rather than at the tail. Lookups that joined during the pass are already
  // at the tail, and the pass must stay ahead of them to keep each set in
  // arrival order.
  logic [LINES-1:0] rejoin_vec;
  logic [LINES-1:0] rejoin_at_pop;

  always_comb begin
    rejoin_vec     = join_vec & pop_vec;
    o_rejoin_after = '0;
    for (int b = 0; b < LINES; b++) begin
      if (pop_vec[b]) o_rejoin_after = o_rejoin_after | rejoin_at_r[b];
      rejoin_at_pop[b] = pop_vec[b] && (rejoin_at_r[b] == i_pop_node);
    end
  end

  // the popped head is the place, so it stays the head
  assign o_rejoin_head = rejoin_at_pop != '0;

  // ===========================================================================
  // Steps
  // ===========================================================================

  // A line entry is not released in a cycle in which S2 answers it or an
  // S3 update names it.
  logic [LINES-1:0] hold;
  logic [LINES-1:0] release_now;

  assign hold = (q_valid_r ? match_r : '0) | i_sel_hold | join_vec | pop_vec | alloc_vec
      | dirty_vec | inst_vec | rd_done_vec;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      release_now[b] = valid_r[b] && (step_r[b] == LN_PASS) && pass_over_r[b] && !i_listed[b]
          && !hold[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      dirty_r     <= '0;
      rd_taken_r  <= '0;
      pass_over_r <= '0;
      for (int b = 0; b < LINES; b++) step_r[b] <= LN_WAIT_OLD;
    end else begin
      for (int b = 0; b < LINES; b++) begin
        if (dirty_vec[b]) dirty_r[b] <= 1'b1;
        if (release_now[b]) valid_r[b] <= 1'b0;
        if (go_read[b]) step_r[b] <= LN_READ;
        if (go_fetch[b]) step_r[b] <= LN_FETCH;
        if (i_rd_take && rd_vec_r[b]) rd_taken_r[b] <= 1'b1;
        if (rd_done_vec[b]) begin
          step_r[b]     <= LN_FETCH;
          rd_taken_r[b] <= 1'b0;
        end
        if (inst_vec[b]) begin
          step_r[b]      <= LN_PASS;
          pass_over_r[b] <= !(i_listed[b] || join_vec[b]);
        end
        if (pass_end_pop[b]) pass_over_r[b] <= 1'b1;
        if (alloc_vec[b]) begin
          valid_r[b]     <= 1'b1;
          step_r[b]      <= LN_WAIT_OLD;
          dirty_r[b]     <= i_alloc.dirty || dirty_vec[b];
          rd_taken_r[b]  <= 1'b0;
          pass_over_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LINES; b++) begin
      if (inst_vec[b]) pass_end_r[b] <= join_vec[b] ? i_join_node : tail[b];
      if (inst_vec[b]) rejoin_at_r[b] <= join_vec[b] ? i_join_node : tail[b];
      if (rejoin_vec[b]) rejoin_at_r[b] <= i_pop_node;
      if (new_vec[b]) line_r[b] <= line_index(i_alloc.set);
      if (alloc_vec[b]) begin
        target_r[b]    <= i_alloc.set;
        old_valid_r[b] <= i_alloc.old_valid;
        old_set_r[b]   <= i_alloc.old_set;
        maint_r[b]     <= i_alloc.maint;
        next_r[b]      <= i_alloc.next;
      end
    end
  end

  // ===========================================================================
  // Outputs to the table and the replay engine
  // ===========================================================================

  // A line entry shows no superblock or set, because a re-arm changes its
  // target behind the selected state, and is done while it replays. A pass
  // ends at the tail recorded at the install, so the waiters that joined
  // behind it are replayed in a later run.
  logic [LINES-1:0] live;

  always_comb begin
    o_state    = i_state;
    o_live     = '0;
    o_run_tail = i_tail_all;
    for (int b = 0; b < LINES; b++) begin
      live[b] = valid_r[b] && (step_r[b] == LN_PASS);
      o_state[BASE+b].valid = valid_r[b];
      o_state[BASE+b].done = live[b];
      o_state[BASE+b].kind = MT_FILL;
      o_state[BASE+b].sb = '0;
      o_state[BASE+b].set = '0;
      o_state[BASE+b].way = '0;
      o_state[BASE+b].has_way = 1'b0;
      o_state[BASE+b].pending = '0;
      o_state[BASE+b].err = '0;
      o_state[BASE+b].fixup = 1'b0;
      o_live[BASE+b] = live[b];
      o_run_tail[BASE+b] = ((step_r[b] == LN_PASS) && !pass_over_r[b]) ? pass_end_r[b] : tail[b];
    end
  end

  assign o_target  = target_r;
  assign o_next    = next_r;
  assign o_maint   = maint_r & valid_r;
  assign o_rp_turn = (rp_vec & valid_r & maint_r) != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Module state reaches these functions only through arguments, so they
  // see the sampled values.
  function automatic logic line_unique(input logic [LINES-1:0] valid,
                                       input logic [LINES-1:0][LINE_W-1:0] line);
    for (int b = 0; b < LINES; b++) begin
      for (int c = b + 1; c < LINES; c++) begin
        if (valid[b] && valid[c] && (line[b] == line[c])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic set_owned(input logic [ENTRIES-1:0] valid,
                                     input logic [ENTRIES-1:0][SET_W_MAX-1:0] set,
                                     input logic [SET_W_MAX-1:0] old_set);
    for (int e = 0; e < BASE; e++) begin
      if (valid[e] && (set[e] == old_set)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // old sets of the entries past WAIT_OLD and not yet installed
  logic [LINES-1:0] fill_open;
  logic [LINES-1:0] old_held;
  logic [LINES-1:0] fetching;
  logic [LINES-1:0] in_pass;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      fetching[b] = step_r[b] == LN_FETCH;
      in_pass[b] = step_r[b] == LN_PASS;
      fill_open[b] = valid_r[b] && old_valid_r[b] && ((step_r[b] == LN_READ)
          || (step_r[b] == LN_FETCH));
      old_held[b] = set_owned(i_data_valid, i_data_set, old_set_r[b]) ||
          (i_data_alloc_valid && (i_data_alloc_set == old_set_r[b])) ||
          (i_data_victim_valid && (i_data_victim_set == old_set_r[b]));
    end
  end

  logic              alloc_q_valid_r;
  logic [LINE_W-1:0] alloc_q_line_r;
  logic              free_ok_r;
  logic [  MT_W-1:0] free_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_q_valid_r <= 1'b0;
      free_ok_r       <= 1'b0;
    end else begin
      alloc_q_valid_r <= q_valid_r;
      free_ok_r       <= o_free_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_q_line_r <= q_line_r;
    free_id_r      <= o_free_id;
  end

  a_line_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_unique(valid_r, line_r));

  a_line_leave_old_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((go_read | go_fetch) & old_valid_r & old_held) == '0);

  a_line_old_stays_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_open & old_held) == '0);

  a_line_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_valid && !i_alloc.rearm) |-> (free_ok_r && (i_alloc.id == free_id_r)));

  a_line_alloc_queried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_valid && !i_alloc.rearm) |-> (alloc_q_valid_r
                                             && (line_index(
      i_alloc.set
  ) == alloc_q_line_r)));

  a_line_rearm_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rearm_vec & ~(valid_r & pass_over_r)) == '0);

  a_line_rearm_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_valid && i_alloc.rearm) |-> (line_r[PICK_W'(i_alloc.id - MT_W'(BASE))]
                                            == line_index(
      i_alloc.set
  )));

  a_line_alloc_vec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_vec == decode(
      i_alloc_valid, i_alloc.id
  ));

  a_line_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_alloc_valid || (alloc_vec != '0)) && (!i_dirty_valid || (dirty_vec != '0))
      && (!i_inst_valid || (inst_vec != '0)) && (!i_rd_done_valid || (rd_done_vec != '0)));

  a_line_dirty_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dirty_vec & ~valid_r) == '0);

  a_line_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_done_vec & ~(valid_r & rd_taken_r)) == '0);

  a_line_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> rd_valid_r);

  a_line_install_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inst_vec & ~(valid_r & fetching)) == '0);

  a_line_replay_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_vec & ~live) == '0);

  a_line_join_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (join_vec & ~(valid_r | new_vec)) == '0);

  a_line_no_data_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid[ENTRIES-1:BASE] == '0);

  a_line_rejoin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_join_all[BASE-1:0] & i_pop_all[BASE-1:0]) == '0);

  a_line_rejoin_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rejoin_vec & ~(valid_r & in_pass & ~pass_over_r)) == '0);

  a_line_free_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_listed & ~valid_r) == '0);
`endif

endmodule
