// =============================================================================
// tb_mt.sv : miss tracker test with slice and data-side models
// =============================================================================

module tb_mt;
  import bdz_pkg::*;
  import bdz_tag_pkg::*;

  localparam int MAX_REPORTS = 40;
  localparam int ELIGIBLE_LIMIT = 3000;
  localparam int RUN_BOUND = 64;
  localparam int POOL_SETS = 8;
  localparam int POOL_TAGS = 8;
  localparam int MAX_IN_FLIGHT = 5;

  // lookup sources
  localparam int SRC_REQ = 0;
  localparam int SRC_MAINT_SB = 1;
  localparam int SRC_MAINT_WAY = 2;
  localparam int SRC_REPLAY = 3;

  // forced actions of directed lookups
  localparam int ACT_AUTO = 0;
  localparam int ACT_ALLOC = 1;
  localparam int ACT_JOIN = 2;
  localparam int ACT_NONE = 3;
  localparam int ACT_CLEAN = 4;
  localparam int ACT_MT1_PROBE = 5;

  // ===========================================================================
  // Clock, seed and tallies
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = !clk;

  string           test_name;
  string           run_name;
  int unsigned     seed;
  longint unsigned rng_state;
  longint          cycle_count = 0;
  int              passed = 0;
  int              failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle_count, what);
    end
  endfunction

  int unsigned covered[string];

  function automatic void hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic void require(string name);
    check(covered.exists(name), {"cover point never reached: ", name});
  endfunction

  // xorshift, so both simulators see the same stimulus
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int below(int n);
    return (n <= 0) ? 0 : int'(rand32() % n);
  endfunction

  function automatic int pick(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                         rst_n;
  logic                                         q_valid;
  logic                                         q_hint;
  logic                                         q_replay;
  logic       [        MT_W-1:0]                q_entry;
  logic                                         q_by_way;
  logic       [        SB_W-1:0]                q_sb;
  logic       [   SET_W_MAX-1:0]                q_set;
  logic       [       WAY_W-1:0]                q_way;
  logic                                         own_hit;
  logic       [        MT_W-1:0]                own_id;
  logic       [    NUM_WAYS-1:0]                owned_ways;
  mt_state_t                                    sel;
  logic       [             1:0]                free_ok;
  logic       [             1:0][     MT_W-1:0] free_id;
  logic                                         node_ok;
  logic                                         admit_ok;
  logic                                         alloc_valid;
  mt_alloc_t                                    alloc;
  logic                                         victim_valid;
  mt_alloc_t                                    victim;
  logic                                         merge_valid;
  logic       [        MT_W-1:0]                merge_id;
  logic       [     SECTORS-1:0]                merge_mask;
  logic                                         join_valid;
  logic       [        MT_W-1:0]                join_id;
  wait_word_t                                   join_word;
  logic                                         pop_valid;
  logic       [        MT_W-1:0]                pop_id;
  logic       [      NODE_W-1:0]                pop_node;
  logic                                         pop_maint;
  logic                                         retire_valid;
  logic                                         retire_squash;
  logic       [        MT_W-1:0]                retire_id;
  logic                                         fix_done_valid;
  logic       [        MT_W-1:0]                fix_done_id;
  logic       [             1:0]                done_valid;
  mt_done_t   [             1:0]                done_lane;
  logic                                         readout_valid;
  logic       [        MT_W-1:0]                readout_entry;
  logic                                         wb_valid;
  logic       [        MT_W-1:0]                wb_entry;
  logic                                         pf_drop_valid;
  mt_done_t                                     pf_drop;
  logic                                         rp_valid;
  lookup_t                                      rp;
  logic                                         rp_take;
  logic       [  MT_ENTRIES-1:0]                row_ready;
  logic       [CH_PER_SLICE-1:0][NUM_BANKS-1:0] row_hold;
  logic                                         maint_mark;
  logic                                         maint_busy;

  // query as the tracker registered it, for the effects-stage match flags
  logic       [        SB_W-1:0]                q_sb_d;
  logic       [   SET_W_MAX-1:0]                q_set_d;

  always @(posedge clk) begin
    q_sb_d  <= q_sb;
    q_set_d <= q_set;
  end

  bdz_miss_tracker dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_q_valid            (q_valid),
      .i_q_hint             (q_hint),
      .i_q_replay           (q_replay),
      .i_q_entry            (q_entry),
      .i_q_by_way           (q_by_way),
      .i_q_sb               (q_sb),
      .i_q_set              (q_set),
      .i_q_way              (q_way),
      .o_own_hit            (own_hit),
      .o_own_id             (own_id),
      .o_owned_ways         (owned_ways),
      .o_sel                (sel),
      .o_free_ok            (free_ok),
      .o_free_id            (free_id),
      .o_free_three         (),
      .o_node_ok            (node_ok),
      .o_node_spare         (),
      .o_admit_ok           (admit_ok),
      .i_alloc_valid        (alloc_valid),
      .i_alloc              (alloc),
      .i_victim_valid       (victim_valid),
      .i_victim             (victim),
      .i_alloc_q_set        (alloc.has_way && (alloc.set == q_set_d)),
      .i_alloc_q_sb         (alloc.sb == q_sb_d),
      .i_victim_q_set       (victim.has_way && (victim.set == q_set_d)),
      .i_victim_q_sb        (victim.sb == q_sb_d),
      .i_merge_valid        (merge_valid),
      .i_merge_id           (merge_id),
      .i_merge_mask         (merge_mask),
      .i_join_valid         (join_valid),
      .i_join_id            (join_id),
      .i_join_word          (join_word),
      .i_pop_valid          (pop_valid),
      .i_pop_id             (pop_id),
      .i_pop_node           (pop_node),
      .i_pop_maint          (pop_maint),
      .i_retire_valid       (retire_valid),
      .i_retire_squash      (retire_squash),
      .i_retire_turn        (1'b0),
      .i_retire_id          (retire_id),
      .i_fix_done_valid     (fix_done_valid),
      .i_fix_done_id        (fix_done_id),
      .i_mt_done_valid      (done_valid),
      .i_mt_done            (done_lane),
      .i_evict_readout_valid(readout_valid),
      .i_evict_readout_entry(readout_entry),
      .i_evict_wb_valid     (wb_valid),
      .i_evict_wb_entry     (wb_entry),
      .i_pf_drop_valid      (pf_drop_valid),
      .i_pf_drop            (pf_drop),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (rp_take),
      .o_row_ready          (row_ready),
      .o_row_hold           (row_hold),
      .i_maint_mark         (maint_mark),
      .o_maint_busy         (maint_busy),
      .o_line_own_hit       (),
      .o_line_own_id        (),
      .o_line_own_rearm     (),
      .o_line_free_ok       (),
      .o_line_free_id       (),
      .o_line_free_two      (),
      .i_line_alloc_valid   (1'b0),
      .i_line_alloc         ('0),
      .i_line_dirty_valid   (1'b0),
      .i_line_dirty_id      ('0),
      .o_line_rd_valid      (),
      .o_line_rd_id         (),
      .o_line_rd_old_set    (),
      .o_line_rd_new_set    (),
      .i_line_rd_take       (1'b0),
      .i_line_rd_done_valid (1'b0),
      .i_line_rd_done_id    ('0),
      .o_blk_fetch_valid    (),
      .o_blk_fetch          (),
      .o_line_target        (),
      .o_line_next_flag     (),
      .o_line_maint_flag    (),
      .i_line_inst_valid    (1'b0),
      .i_line_inst_id       ('0),
      .o_rp_turn            ()
  );

  // ===========================================================================
  // Reference model of the entries
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic                 done;
    logic                 fixup;
    logic                 wb_wait;
    logic                 row_ready;
    logic                 marked;
    mt_kind_e             kind;
    logic [SB_W-1:0]      sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 has_way;
    logic [SECTORS-1:0]   pending;
    logic [SECTORS-1:0]   err;
    logic                 ch;
    logic [BANK_W-1:0]    bank;
  } model_entry_t;

  model_entry_t                                   ent           [  MT_ENTRIES];
  model_entry_t                                   ent_prev      [  MT_ENTRIES];
  int                                             generation    [  MT_ENTRIES];
  int                                             list_q        [  MT_ENTRIES] [$];
  longint                                         eligible_for  [  MT_ENTRIES];
  int                                             runs_passed   [  MT_ENTRIES];
  longint                                         done_seen_at  [  MT_ENTRIES];
  int                                             maint_waiters;

  // entries and lists as the outcome stage sees them, after the effects
  // stage's writes of the cycle
  model_entry_t                                   view_ent      [  MT_ENTRIES];
  int                                             view_q        [  MT_ENTRIES] [$];

  logic                                           admit_exp;
  logic         [CH_PER_SLICE-1:0][NUM_BANKS-1:0] hold_exp;

  // waiters by serial
  wait_word_t                                     waiter_word   [int];
  int                                             waiter_node   [int];
  int                                             waiter_pops   [int];
  bit                                             waiter_dead   [int];
  int                                             node_owner    [WAIT_ENTRIES];
  int                                             serial_next;

  function automatic int free_entries();
    int count = 0;
    for (int e = 0; e < MT_ENTRIES; e++) if (!ent[e].valid) count++;
    return count;
  endfunction

  function automatic int free_nodes();
    int used = 0;
    for (int e = 0; e < MT_ENTRIES; e++) used += list_q[e].size();
    return WAIT_ENTRIES - used;
  endfunction

  function automatic int owner_of_sb(logic [SB_W-1:0] sb);
    for (int e = 0; e < MT_ENTRIES; e++) if (ent[e].valid && ent[e].sb == sb) return e;
    return -1;
  endfunction

  function automatic int owner_of_way(logic [SET_W_MAX-1:0] set, logic [WAY_W-1:0] way);
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid && ent[e].has_way && ent[e].set == set && ent[e].way == way) return e;
    end
    return -1;
  endfunction

  function automatic logic [NUM_WAYS-1:0] ways_owned(logic [SET_W_MAX-1:0] set);
    logic [NUM_WAYS-1:0] ways = '0;
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid && ent[e].has_way && ent[e].set == set) ways[ent[e].way] = 1'b1;
    end
    return ways;
  endfunction

  function automatic logic busy_expected();
    if (maint_waiters > 0) return 1'b1;
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid && ent[e].kind == MT_CLEAN && !ent[e].done) return 1'b1;
      if (ent[e].valid && ent[e].kind == MT_VICTIM && ent[e].marked && !ent[e].done) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void reset_model();
    for (int e = 0; e < MT_ENTRIES; e++) begin
      ent[e]      = '0;
      ent_prev[e] = '0;
      view_ent[e] = '0;
      view_q[e].delete();
      eligible_for[e] = 0;
      runs_passed[e]  = 0;
      done_seen_at[e] = -1;
      list_q[e].delete();
    end
    foreach (waiter_pops[serial]) if (waiter_pops[serial] == 0) waiter_dead[serial] = 1'b1;
    for (int n = 0; n < WAIT_ENTRIES; n++) node_owner[n] = -1;
    maint_waiters = 0;
    admit_exp     = 1'b1;
    hold_exp      = '0;
  endfunction

  // ===========================================================================
  // Cache tags as the slice keeps them
  // ===========================================================================

  typedef struct packed {
    logic [NUM_WAYS-1:0]           valid;
    logic [NUM_WAYS-1:0][SB_W-1:0] sb;
  } set_tags_t;

  set_tags_t                 tags    [int];
  logic      [SET_W_MAX-1:0] pool_set[POOL_SETS];

  function automatic set_tags_t tags_of(logic [SET_W_MAX-1:0] set);
    return tags.exists(int'(set)) ? tags[int'(set)] : '0;
  endfunction

  function automatic int resident_way(logic [SB_W-1:0] sb, logic [SET_W_MAX-1:0] set);
    set_tags_t t = tags_of(set);
    for (int w = 0; w < NUM_WAYS; w++) if (t.valid[w] && t.sb[w] == sb) return w;
    return -1;
  endfunction

  function automatic void install(logic [SB_W-1:0] sb, logic [SET_W_MAX-1:0] set, int way);
    set_tags_t t = tags_of(set);
    t.valid[way]    = 1'b1;
    t.sb[way]       = sb;
    tags[int'(set)] = t;
  endfunction

  function automatic logic [SB_W-1:0] make_sb(logic [SET_W_MAX-1:0] set, int tag);
    return sb_from(TAG_W_MAX'(tag), set, 1'b0, SET_W_MAX);
  endfunction

  function automatic logic [SB_W-1:0] pool_sb();
    return make_sb(pool_set[below(POOL_SETS)], pick(1, POOL_TAGS));
  endfunction

  function automatic logic [SB_W-1:0] fresh_sb();
    return make_sb(SET_W_MAX'(rand32()), pick(POOL_TAGS + 1, 1 << 16));
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================

  bit traffic_on;
  int req_pct;
  int maint_pct;
  int hot_pct;
  int fresh_pct;
  int rp_take_pct;
  int squash_pct;
  int rearm_pct;
  int merge_pct;
  int join_pct;
  int alloc_pct;
  int clean_pct;
  int done_pct;
  int err_pct;
  int readout_lo;
  int readout_hi;
  int wb_lo;
  int wb_hi;
  int mark_pct;
  int pf_drop_pct;
  bit squash_next_fixup;
  int scan_pin;

  bit hold_sb[logic [SB_W-1:0]];
  bit err_sb[logic [SB_W-1:0]];
  int slow_readout_next;

  function automatic void default_knobs();
    traffic_on        = 1'b0;
    req_pct           = 60;
    maint_pct         = 10;
    hot_pct           = 50;
    fresh_pct         = 10;
    rp_take_pct       = 80;
    squash_pct        = 10;
    rearm_pct         = 20;
    merge_pct         = 30;
    join_pct          = 60;
    alloc_pct         = 70;
    clean_pct         = 50;
    done_pct          = 40;
    err_pct           = 0;
    readout_lo        = 1;
    readout_hi        = 12;
    wb_lo             = 1;
    wb_hi             = 20;
    mark_pct          = 5;
    pf_drop_pct       = 15;
    squash_next_fixup = 1'b0;
    scan_pin          = -1;
    slow_readout_next = 0;
    hold_sb.delete();
    err_sb.delete();
  endfunction

  // ===========================================================================
  // Slice pipeline and data side
  // ===========================================================================

  typedef struct {
    bit                   valid;
    int                   src;
    int                   action;
    int                   forced_way;
    logic [SB_W-1:0]      sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    bit                   by_way;
    lk_kind_e             rp_kind;
    int                   rp_entry;
    int                   serial;
    bit                   is_maint;
    bit                   hint;
  } lookup_m;

  lookup_m stage   [4];
  lookup_m inject_q[$];

  typedef struct {
    int     row_entry;
    int     row_gen;
    int     owner;
    longint readout_due;
    longint wb_due;
    bit     read_out;
  } evict_m;

  evict_m evq[$];

  // Effects-stage writes, decided in the outcome stage one cycle earlier
  typedef struct {
    logic               alloc_valid;
    mt_alloc_t          alloc;
    logic               victim_valid;
    mt_alloc_t          victim;
    logic               merge_valid;
    logic [MT_W-1:0]    merge_id;
    logic [SECTORS-1:0] merge_mask;
    logic               join_valid;
    logic [MT_W-1:0]    join_id;
    wait_word_t         join_word;
    int                 join_serial;
    logic               pop_valid;
    logic [MT_W-1:0]    pop_id;
    logic [NODE_W-1:0]  pop_node;
    logic               pop_maint;
    int                 pop_serial;
    logic               retire_valid;
    logic               retire_squash;
    logic [MT_W-1:0]    retire_id;
    logic               fix_done_valid;
    logic [MT_W-1:0]    fix_done_id;
    int                 commit_entry;
    logic [SECTORS-1:0] commit_mask;
  } writes_m;

  writes_m                 s3_writes;
  writes_m                 s3_next;
  int                      s2_nodes_free;

  // side information of the cycle, used by the model at the next edge
  int                      join_serial;
  int                      pop_serial;
  bit                      readout_stale;
  int                      last_alloc_id;
  int                      commit_entry;
  logic    [  SECTORS-1:0] commit_mask;
  int                      commit_entry_prev;
  logic    [  SECTORS-1:0] commit_mask_prev;
  int                      mt1_entry;
  bit                      mt1_landed;

  // answer bookkeeping
  bit                      q_last;
  bit                      q_last_hint;
  bit                      q_last_replay;
  int                      q_last_entry;
  bit                      q_last_by_way;
  logic    [     SB_W-1:0] q_last_sb;
  logic    [SET_W_MAX-1:0] q_last_set;
  logic    [    WAY_W-1:0] q_last_way;
  bit                      ref_query;
  int                      ref_own;
  int                      ref_sel;
  bit                      ref_hint;
  int                      sel_shown;
  int                      scan_ptr;

  // replay runs as seen on o_rp
  bit                      rp_held;
  lookup_t                 rp_last;
  int                      rp_last_serial;
  bit                      run_active;
  int                      run_entry;
  int                      run_last;
  longint                  run_squash_at;
  longint                  rp_last_new_at;

  function automatic lookup_m no_lookup();
    lookup_m lk;
    lk.valid      = 1'b0;
    lk.src        = SRC_REQ;
    lk.action     = ACT_AUTO;
    lk.forced_way = -1;
    lk.sb         = '0;
    lk.set        = '0;
    lk.way        = '0;
    lk.by_way     = 1'b0;
    lk.rp_kind    = LK_REQ;
    lk.rp_entry   = 0;
    lk.serial     = -1;
    lk.is_maint   = 1'b0;
    lk.hint       = 1'b0;
    return lk;
  endfunction

  function automatic lookup_m new_lookup(int src, logic [SB_W-1:0] sb, int action);
    lookup_m lk = no_lookup();
    lk.valid    = 1'b1;
    lk.src      = src;
    lk.action   = action;
    lk.sb       = sb;
    lk.set      = set_of(sb, SET_W_MAX);
    lk.by_way   = 1'b0;
    lk.is_maint = src != SRC_REQ;
    lk.hint     = src == SRC_REQ && chance(70);
    return lk;
  endfunction

  function automatic lookup_m way_lookup(logic [SET_W_MAX-1:0] set, logic [WAY_W-1:0] way,
                                         int action);
    lookup_m lk = no_lookup();
    lk.valid    = 1'b1;
    lk.src      = SRC_MAINT_WAY;
    lk.action   = action;
    lk.sb       = {rand32(), 1'b0};
    lk.set      = set;
    lk.way      = way;
    lk.by_way   = 1'b1;
    lk.is_maint = 1'b1;
    return lk;
  endfunction

  function automatic bit replay_in_flight(int from_stage);
    for (int s = from_stage; s < 4; s++) if (stage[s].valid && stage[s].src == SRC_REPLAY) return 1;
    return 0;
  endfunction

  function automatic int replays_in_flight();
    int count = 0;
    for (int s = 0; s < 4; s++) if (stage[s].valid && stage[s].src == SRC_REPLAY) count++;
    return count;
  endfunction

  function automatic logic [SECTORS-1:0] random_mask(logic [SECTORS-1:0] exclude, int most);
    logic [SECTORS-1:0] mask = '0;
    int count = pick(1, most);
    for (int i = 0; i < 8 * count && $countones(mask) < count; i++) begin
      int s = below(SECTORS);
      if (!exclude[s]) mask[s] = 1'b1;
    end
    return mask;
  endfunction

  // ===========================================================================
  // Wait words
  // ===========================================================================

  function automatic int make_waiter(lookup_m lk);
    wait_word_t word;
    int         serial = serial_next++;
    word = '0;
    if (lk.src == SRC_REQ) begin
      word.is_maint      = 1'b0;
      word.req.req.saddr = {lk.sb, SECTOR_IDX_W'(rand32())};
      word.req.req.write = rand32() & 1;
      word.req.req.alloc = rand32() & 1;
      word.req.req.part  = PART_W'(rand32());
      word.req.req.rslot = RSLOT_W'(rand32());
      word.req.req.wtag  = WTAG_W'(rand32());
      word.req.port      = PORT_W'(rand32());
      word.req.wslot     = WSLOT_W'(rand32());
      word.req.strb      = {32'(rand32()), 32'(serial)};
    end else begin
      word.is_maint = 1'b1;
      word.maint.op = maint_op_e'(rand32() & 1);
      if (lk.src == SRC_MAINT_SB) begin
        word.maint.by_sb = 1'b1;
        word.maint.sb    = lk.sb;
        word.maint.set   = SET_W_MAX'(serial);
        word.maint.way   = WAY_W'(serial >> SET_W_MAX);
      end else begin
        word.maint.by_sb = 1'b0;
        word.maint.set   = lk.set;
        word.maint.way   = lk.way;
        word.maint.sb    = SB_W'(serial);
      end
    end
    waiter_word[serial] = word;
    waiter_node[serial] = -1;
    waiter_pops[serial] = 0;
    waiter_dead[serial] = 1'b0;
    return serial;
  endfunction

  function automatic lookup_t replay_of(int serial, int entry);
    lookup_t    lk;
    wait_word_t word = waiter_word[serial];
    lk             = '0;
    lk.from_replay = 1'b1;
    lk.rp_entry    = MT_W'(entry);
    lk.node        = NODE_W'(waiter_node[serial]);
    if (!word.is_maint) begin
      lk.kind = LK_REQ;
      lk.req  = word.req;
      lk.sb   = sb_of(word.req.req.saddr);
    end else begin
      lk.kind   = LK_MAINT;
      lk.maint  = word.maint;
      lk.sb     = word.maint.sb;
      lk.set    = word.maint.set;
      lk.way    = word.maint.way;
      lk.by_way = !word.maint.by_sb;
    end
    return lk;
  endfunction

  function automatic void learn_node(int serial, int node, string where);
    if (waiter_node[serial] == -1) begin
      check(node_owner[node] == -1, $sformatf(
            "%s: node %0d of waiter %0d is already held by waiter %0d",
            where,
            node,
            serial,
            node_owner[node]
            ));
      waiter_node[serial] = node;
      node_owner[node]    = serial;
    end else begin
      check(waiter_node[serial] == node, $sformatf(
            "%s: waiter %0d shows node %0d, earlier %0d", where, serial, node, waiter_node[serial]
            ));
    end
  endfunction

  // ===========================================================================
  // Allocation helpers
  // ===========================================================================

  function automatic mt_alloc_t alloc_word(int id, bit rearm, mt_kind_e kind, logic [SB_W-1:0] sb,
                                           logic [SET_W_MAX-1:0] set, int way, bit has_way,
                                           logic [SECTORS-1:0] pending, bit row_ok, bit wb_wait);
    mt_alloc_t a;
    a         = '0;
    a.id      = MT_W'(id);
    a.rearm   = rearm;
    a.kind    = kind;
    a.sb      = sb;
    a.set     = set;
    a.way     = WAY_W'(way);
    a.has_way = has_way;
    a.pending = pending;
    a.row_ok  = row_ok;
    a.wb_wait = wb_wait;
    a.ch      = chan_of(set, SET_W_MAX);
    a.bank    = bank_of(set, WAY_W'(way), SET_W_MAX);
    return a;
  endfunction

  function automatic bit free_usable(int index);
    if (!free_ok[index]) return 0;
    check(!ent[free_id[index]].valid, $sformatf(
          "o_free_id[%0d] = %0d names a valid entry", index, free_id[index]));
    return !ent[free_id[index]].valid;
  endfunction

  function automatic int readout_delay();
    int delay;
    if (slow_readout_next > 0) begin
      delay             = slow_readout_next;
      slow_readout_next = 0;
      return delay;
    end
    return pick(readout_lo, readout_hi);
  endfunction

  function automatic void schedule_evict(int row_entry, int owner);
    evict_m ev;
    ev.row_entry   = row_entry;
    ev.row_gen     = generation[row_entry] + 1;
    ev.owner       = owner;
    ev.readout_due = cycle_count + 1 + readout_delay();
    ev.wb_due      = 0;
    ev.read_out    = 1'b0;
    evq.push_back(ev);
  endfunction

  // FILL of a superblock that is not resident, with a victim when the way holds one
  function automatic bit alloc_fill_new(logic [SB_W-1:0] sb, logic [SET_W_MAX-1:0] set,
                                        int forced_way, int owner_id, bit rearm);
    logic      [NUM_WAYS-1:0] allowed = ~ways_owned(set);
    set_tags_t                t = tags_of(set);
    int                       way;
    int                       victim_id;
    bit                       has_victim;
    logic      [ SECTORS-1:0] pending;

    if (forced_way >= 0) allowed &= NUM_WAYS'(1) << forced_way;
    if (allowed == '0) return 0;
    do way = below(NUM_WAYS); while (!allowed[way]);
    has_victim = t.valid[way];
    if (has_victim) begin
      if (owner_of_sb(t.sb[way]) != -1) begin
        check(0, "testbench: victim superblock already owned");
        return 0;
      end
      victim_id = rearm ?
          (free_usable(0) ? int'(free_id[0]) : -1) : (free_usable(1) ? int'(free_id[1]) : -1);
      if (victim_id < 0) return 0;
    end
    pending = random_mask('0, 3);
    commit_entry = owner_id;
    commit_mask = pending;
    alloc_valid = 1'b1;
    alloc = alloc_word(owner_id, rearm, MT_FILL, sb, set, way, 1'b1, pending, !has_victim, 1'b0);
    if (has_victim) begin
      victim_valid = 1'b1;
      victim = alloc_word(victim_id, 1'b0, MT_VICTIM, t.sb[way], set, way, 1'b0, '0, 1'b0, 1'b1);
      schedule_evict(owner_id, victim_id);
      hit("alloc VICTIM");
      if (rearm) hit("re-arm with victim");
    end
    install(sb, set, way);
    last_alloc_id = owner_id;
    hit("alloc FILL new superblock");
    return 1;
  endfunction

  function automatic void alloc_resident(int id, bit rearm, int kind, logic [SB_W-1:0] sb,
                                         logic [SET_W_MAX-1:0] set, int way);
    alloc_valid = 1'b1;
    case (kind)
      0: begin
        alloc = alloc_word(id, rearm, MT_FILL, sb, set, way, 1'b1, random_mask('0, 3), 1'b1, 1'b0);
        commit_entry = id;
        commit_mask = alloc.pending;
        hit("alloc FILL resident");
      end
      1: begin
        alloc = alloc_word(id, rearm, MT_RMW, sb, set, way, 1'b1, random_mask('0, 1), 1'b1, 1'b0);
        hit("alloc RMW");
      end
      default: begin
        alloc = alloc_word(id, rearm, MT_CLEAN, sb, set, way, 1'b1, '0, 1'b1, 1'b1);
        schedule_evict(id, id);
        hit("alloc CLEAN");
      end
    endcase
    last_alloc_id = id;
  endfunction

  // ===========================================================================
  // Action stage
  // ===========================================================================

  function automatic void join_to(int e, lookup_m lk);
    if (s2_nodes_free == 0) begin
      hit("join refused, store full");
      return;
    end
    join_serial = make_waiter(lk);
    join_valid  = 1'b1;
    join_id     = MT_W'(e);
    join_word   = waiter_word[join_serial];
    hit(ent[e].done ? "join to done owner" : "join to busy owner");
    if (run_active && run_entry == e) hit("join during a run of the owner");
  endfunction

  function automatic void act_replay(lookup_m lk);
    int e = lk.rp_entry;
    retire_valid = 1'b1;
    retire_id    = MT_W'(e);
    if (lk.rp_kind == LK_FIXUP) begin
      if (ent[e].valid && ent[e].done && ent[e].fixup && !squash_next_fixup && !chance(
              squash_pct
          )) begin
        retire_squash  = 1'b0;
        fix_done_valid = 1'b1;
        fix_done_id    = MT_W'(e);
        hit("fix-up passed");
        if (list_q[e].size() == 0) hit("fix-up with no waiters");
      end else begin
        retire_squash     = 1'b1;
        squash_next_fixup = 1'b0;
        hit("fix-up squashed");
      end
      return;
    end

    if (ent[e].valid && ent[e].done && !ent[e].fixup && list_q[e].size() != 0 &&
        list_q[e][0] == lk.serial && !chance(
            squash_pct
        )) begin
      retire_squash = 1'b0;
      pop_valid     = 1'b1;
      pop_id        = MT_W'(e);
      pop_node      = NODE_W'(waiter_node[lk.serial]);
      pop_maint     = waiter_word[lk.serial].is_maint;
      pop_serial    = lk.serial;
      hit(pop_maint ? "maintenance waiter popped" : "request waiter popped");
      if (chance(rearm_pct)) rearm(e, lk);
    end else begin
      retire_squash = 1'b1;
      if (ent[e].valid && ent[e].fixup) hit("waiter squashed behind a fix-up");
      else if (list_q[e].size() != 0 && list_q[e][0] != lk.serial) hit("waiter squashed, not head");
      else hit("waiter squashed");
    end
  endfunction

  function automatic void rearm(int e, lookup_m lk);
    if (!lk.is_maint) begin
      if (ent[e].has_way) alloc_resident(e, 1'b1, below(2), ent[e].sb, ent[e].set, ent[e].way);
      else if (!alloc_fill_new(ent[e].sb, ent[e].set, -1, e, 1'b1)) return;
    end else begin
      if (!ent[e].has_way) return;
      alloc_resident(e, 1'b1, 2, ent[e].sb, ent[e].set, ent[e].way);
    end
    hit("re-arm");
  endfunction

  function automatic void act_request(lookup_m lk, int owner);
    int way;
    if (owner >= 0) begin
      int roll = below(100);
      if (lk.action == ACT_JOIN) begin
        join_to(owner, lk);
      end else if (lk.action == ACT_AUTO && lk.hint && ent[owner].kind == MT_FILL &&
                   !ent[owner].done && roll < merge_pct && ~ent[owner].pending != '0) begin
        merge_valid = 1'b1;
        merge_id    = MT_W'(owner);
        merge_mask  = random_mask(ent[owner].pending, 2);
        commit_entry = owner;
        commit_mask  = merge_mask;
        hit("merge");
      end else if (lk.action == ACT_AUTO && roll < merge_pct + join_pct) begin
        join_to(owner, lk);
      end
      return;
    end

    if (lk.action == ACT_JOIN || lk.action == ACT_NONE) return;
    if (!free_usable(0)) begin
      hit("lookup lacks an entry");
      return;
    end
    way = resident_way(lk.sb, lk.set);
    if (way >= 0 && lk.action != ACT_ALLOC) begin
      int roll = below(100);
      if (roll < 40) alloc_resident(free_id[0], 1'b0, 0, lk.sb, lk.set, way);
      else if (roll < 70) alloc_resident(free_id[0], 1'b0, 1, lk.sb, lk.set, way);
    end else if (way < 0 && (lk.action == ACT_ALLOC || chance(alloc_pct))) begin
      if (!alloc_fill_new(lk.sb, lk.set, lk.forced_way, free_id[0], 1'b0)) begin
        hit("allocation cancelled");
      end
    end
  endfunction

  function automatic void act_maint(lookup_m lk, int owner);
    logic [SB_W-1:0] sb;
    int              way;
    if (owner >= 0) begin
      if (lk.action != ACT_NONE) join_to(owner, lk);
      return;
    end
    if (lk.action == ACT_JOIN || lk.action == ACT_NONE) return;
    if (lk.by_way) begin
      set_tags_t t = tags_of(lk.set);
      if (!t.valid[lk.way]) return;
      sb  = t.sb[lk.way];
      way = lk.way;
      if (owner_of_sb(sb) != -1) begin
        check(0, "testbench: resident superblock owned without its way");
        return;
      end
    end else begin
      sb  = lk.sb;
      way = resident_way(sb, lk.set);
      if (way < 0) return;
    end
    if (!free_usable(0)) return;
    if (lk.action == ACT_CLEAN || chance(clean_pct))
      alloc_resident(free_id[0], 1'b0, 2, sb, lk.set, way);
  endfunction

  // Lands a FILL over a victim on the entry index that an earlier failed fill used,
  // and spends other free entries on held fills in fresh sets until it can.
  function automatic void act_mt1_probe(lookup_m lk);
    logic [SB_W-1:0] sb;
    if (mt1_landed) return;
    if (free_usable(0) && free_usable(1) && int'(free_id[0]) == mt1_entry) begin
      if (alloc_fill_new(lk.sb, lk.set, lk.forced_way, free_id[0], 1'b0)) begin
        mt1_landed = 1'b1;
        hit("MT-1 index reused by a fill over a victim");
      end
      return;
    end
    if (!free_usable(0)) return;
    sb = fresh_sb();
    hold_sb[sb] = 1'b1;
    if (resident_way(sb, set_of(sb, SET_W_MAX)) < 0) begin
      void'(alloc_fill_new(sb, set_of(sb, SET_W_MAX), -1, free_id[0], 1'b0));
    end
  endfunction

  function automatic void act_s2();
    lookup_m lk = stage[2];
    int      owner;
    if (!lk.valid) return;
    if (lk.src == SRC_REPLAY) begin
      act_replay(lk);
      return;
    end
    owner = lk.by_way ? owner_of_way(lk.set, lk.way) : owner_of_sb(lk.sb);
    if (lk.action == ACT_MT1_PROBE) act_mt1_probe(lk);
    else if (lk.src == SRC_REQ) act_request(lk, owner);
    else act_maint(lk, owner);
  endfunction

  // ===========================================================================
  // Data side: sector completions and evictions
  // ===========================================================================

  function automatic bit busy_this_cycle(int e);
    return (alloc_valid && int'(alloc.id) == e) || (victim_valid && int'(victim.id) == e);
  endfunction

  function automatic void complete_sectors();
    int candidates[$];
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid && ent[e].pending != '0 && !busy_this_cycle(e) && !hold_sb.exists(ent[e].sb))
        candidates.push_back(e);
    end
    for (int lane = 0; lane < 2; lane++) begin
      int                 e;
      int                 s;
      bit                 err;
      logic [SECTORS-1:0] left;
      if (candidates.size() == 0 || !chance(done_pct)) continue;
      e    = candidates[below(candidates.size())];
      left = ent[e].pending;
      if (lane == 1 && done_valid[0] && int'(done_lane[0].mt_entry) == e) begin
        left[done_lane[0].sector] = 1'b0;
      end
      if (left == '0) continue;
      do s = below(SECTORS); while (!left[s]);
      err = ent[e].kind == MT_FILL && (err_sb.exists(ent[e].sb) || chance(err_pct));

      // A fill into a row that is not ready yet writes nothing, and only a far
      // error may finish a sector of it early.
      if (!err && !ent[e].row_ready) continue;
      if (err && !ent[e].row_ready) hit("far error before the victim read-out");

      done_valid[lane]         = 1'b1;
      done_lane[lane].mt_entry = MT_W'(e);
      done_lane[lane].sector   = SECTOR_IDX_W'(s);
      done_lane[lane].err      = err;
      if (err) hit("sector completed with a far error");
      if (lane == 1 && done_valid[0] && int'(done_lane[0].mt_entry) == e)
        hit("two lanes, one entry");
      if (merge_valid && int'(merge_id) == e) hit("merge and completion on one entry");
    end
  endfunction

  // A prefetch committed in the last cycle is dropped by the issue stage. The
  // lowest committed sector stands for the demand sector and is never dropped.
  function automatic void drop_prefetch();
    int                 e = commit_entry_prev;
    int                 s;
    logic [SECTORS-1:0] left;
    if (e < 0 || !chance(pf_drop_pct)) return;
    if (!ent[e].valid || ent[e].kind != MT_FILL || busy_this_cycle(e)) return;
    left = commit_mask_prev & (commit_mask_prev - 1) & ent[e].pending;
    for (int lane = 0; lane < 2; lane++) begin
      if (done_valid[lane] && int'(done_lane[lane].mt_entry) == e) begin
        left[done_lane[lane].sector] = 1'b0;
      end
    end
    if (left == '0) return;
    do s = below(SECTORS); while (!left[s]);
    pf_drop_valid    = 1'b1;
    pf_drop.mt_entry = MT_W'(e);
    pf_drop.sector   = SECTOR_IDX_W'(s);
    pf_drop.err      = 1'b1;
    hit("prefetch dropped");
    if (!ent[e].row_ready) hit("prefetch dropped before the read-out");
    for (int lane = 0; lane < 2; lane++) begin
      if (done_valid[lane] && int'(done_lane[lane].mt_entry) == e)
        hit("prefetch drop and completion on one entry");
    end
    if (merge_valid && int'(merge_id) == e) hit("prefetch drop and merge on one entry");
  endfunction

  function automatic void evict_steps();
    int read_index = -1;
    for (int i = 0; i < evq.size(); i++) begin
      if (!evq[i].read_out && evq[i].readout_due <= cycle_count && !busy_this_cycle(
              evq[i].row_entry
          )) begin
        read_index = i;
        break;
      end
    end
    if (read_index >= 0) begin
      int r = evq[read_index].row_entry;
      readout_valid = 1'b1;
      readout_entry = MT_W'(r);
      readout_stale = !(ent[r].valid && generation[r] == evq[read_index].row_gen);
      check(!readout_stale, $sformatf("read-out for entry %0d after it was released or reused", r));
      if (!readout_stale && !ent[r].row_ready) hit("read-out opens a row");
      if (!readout_stale && !ent[r].row_ready && ent[r].pending == '0 && ent[r].err != '0)
        hit("read-out releases a failed fill");
      evq[read_index].read_out = 1'b1;
      evq[read_index].wb_due   = cycle_count + pick(wb_lo, wb_hi);
    end
    for (int i = 0; i < evq.size(); i++) begin
      if (evq[i].read_out && evq[i].wb_due <= cycle_count && i != read_index) begin
        int o = evq[i].owner;
        check(ent[o].valid && ent[o].wb_wait, $sformatf(
              "testbench: write-back for entry %0d that does not wait for one", o));
        wb_valid = 1'b1;
        wb_entry = MT_W'(o);
        evq.delete(i);
        hit("write-back acknowledged");
        break;
      end
    end
  endfunction

  // ===========================================================================
  // Arbitration stage
  // ===========================================================================

  function automatic lookup_m random_lookup();
    lookup_m lk;
    int      owned[$];
    if (chance(maint_pct)) begin
      if (chance(50)) return way_lookup(pool_set[below(POOL_SETS)], WAY_W'(rand32()), ACT_AUTO);
      lk = new_lookup(SRC_MAINT_SB, pool_sb(), ACT_AUTO);
    end else begin
      lk = new_lookup(SRC_REQ, chance(fresh_pct) ? fresh_sb() : pool_sb(), ACT_AUTO);
    end
    if (chance(hot_pct)) begin
      for (int e = 0; e < MT_ENTRIES; e++) if (ent[e].valid) owned.push_back(e);
      if (owned.size() != 0) begin
        lk.sb  = ent[owned[below(owned.size())]].sb;
        lk.set = set_of(lk.sb, SET_W_MAX);
      end
    end
    return lk;
  endfunction

  function automatic void arbitrate();
    lookup_m lk = no_lookup();
    if (rp_valid && replays_in_flight() < MAX_IN_FLIGHT && chance(rp_take_pct)) begin
      rp_take = 1'b1;
      return;
    end
    if (inject_q.size() != 0) begin
      if (inject_q[0].src != SRC_REQ || inject_q[0].action == ACT_MT1_PROBE || admit_ok_expected())
        lk = inject_q.pop_front();
    end else if (traffic_on && chance(req_pct)) begin
      lk = random_lookup();
      if (lk.src == SRC_REQ && !admit_ok_expected()) begin
        hit("request held by the admission limit");
        lk.valid = 1'b0;
      end
    end
    stage[0] = lk;
  endfunction

  function automatic bit admit_ok_expected();
    return admit_exp;
  endfunction

  // ===========================================================================
  // Per-cycle drive
  // ===========================================================================

  function automatic void drive_idle();
    q_valid        = 1'b0;
    q_hint         = 1'b0;
    q_replay       = 1'b0;
    q_entry        = '0;
    q_by_way       = 1'b0;
    q_sb           = '0;
    q_set          = '0;
    q_way          = '0;
    alloc_valid    = 1'b0;
    alloc          = '0;
    victim_valid   = 1'b0;
    victim         = '0;
    merge_valid    = 1'b0;
    merge_id       = '0;
    merge_mask     = '0;
    join_valid     = 1'b0;
    join_id        = '0;
    join_word      = '0;
    pop_valid      = 1'b0;
    pop_id         = '0;
    pop_node       = '0;
    pop_maint      = 1'b0;
    retire_valid   = 1'b0;
    retire_squash  = 1'b0;
    retire_id      = '0;
    fix_done_valid = 1'b0;
    fix_done_id    = '0;
    done_valid     = '0;
    done_lane      = '0;
    readout_valid  = 1'b0;
    readout_entry  = '0;
    wb_valid       = 1'b0;
    wb_entry       = '0;
    pf_drop_valid  = 1'b0;
    pf_drop        = '0;
    rp_take        = 1'b0;
    maint_mark     = 1'b0;
    join_serial    = -1;
    pop_serial     = -1;
    readout_stale  = 1'b0;
  endfunction

  function automatic writes_m idle_writes();
    writes_m w;
    w.alloc_valid    = 1'b0;
    w.alloc          = '0;
    w.victim_valid   = 1'b0;
    w.victim         = '0;
    w.merge_valid    = 1'b0;
    w.merge_id       = '0;
    w.merge_mask     = '0;
    w.join_valid     = 1'b0;
    w.join_id        = '0;
    w.join_word      = '0;
    w.join_serial    = -1;
    w.pop_valid      = 1'b0;
    w.pop_id         = '0;
    w.pop_node       = '0;
    w.pop_maint      = 1'b0;
    w.pop_serial     = -1;
    w.retire_valid   = 1'b0;
    w.retire_squash  = 1'b0;
    w.retire_id      = '0;
    w.fix_done_valid = 1'b0;
    w.fix_done_id    = '0;
    w.commit_entry   = -1;
    w.commit_mask    = '0;
    return w;
  endfunction

  function automatic writes_m capture_writes();
    writes_m w;
    w.alloc_valid    = alloc_valid;
    w.alloc          = alloc;
    w.victim_valid   = victim_valid;
    w.victim         = victim;
    w.merge_valid    = merge_valid;
    w.merge_id       = merge_id;
    w.merge_mask     = merge_mask;
    w.join_valid     = join_valid;
    w.join_id        = join_id;
    w.join_word      = join_word;
    w.join_serial    = join_serial;
    w.pop_valid      = pop_valid;
    w.pop_id         = pop_id;
    w.pop_node       = pop_node;
    w.pop_maint      = pop_maint;
    w.pop_serial     = pop_serial;
    w.retire_valid   = retire_valid;
    w.retire_squash  = retire_squash;
    w.retire_id      = retire_id;
    w.fix_done_valid = fix_done_valid;
    w.fix_done_id    = fix_done_id;
    w.commit_entry   = commit_entry;
    w.commit_mask    = commit_mask;
    return w;
  endfunction

  function automatic void apply_writes(writes_m w);
    alloc_valid    = w.alloc_valid;
    alloc          = w.alloc;
    victim_valid   = w.victim_valid;
    victim         = w.victim;
    merge_valid    = w.merge_valid;
    merge_id       = w.merge_id;
    merge_mask     = w.merge_mask;
    join_valid     = w.join_valid;
    join_id        = w.join_id;
    join_word      = w.join_word;
    join_serial    = w.join_serial;
    pop_valid      = w.pop_valid;
    pop_id         = w.pop_id;
    pop_node       = w.pop_node;
    pop_maint      = w.pop_maint;
    pop_serial     = w.pop_serial;
    retire_valid   = w.retire_valid;
    retire_squash  = w.retire_squash;
    retire_id      = w.retire_id;
    fix_done_valid = w.fix_done_valid;
    fix_done_id    = w.fix_done_id;
    commit_entry   = w.commit_entry;
    commit_mask    = w.commit_mask;
  endfunction

  // Entries and lists after the effects-stage writes w, without the
  // completions and releases of the cycle
  function automatic void build_view(writes_m w);
    view_ent = ent;
    view_q   = list_q;
    if (w.pop_valid) void'(view_q[w.pop_id].pop_front());
    if (w.join_valid) view_q[w.join_id].push_back(w.join_serial);
    if (w.merge_valid) view_ent[w.merge_id].pending |= w.merge_mask;
    if (w.fix_done_valid) begin
      view_ent[w.fix_done_id].err   = '0;
      view_ent[w.fix_done_id].fixup = 1'b0;
    end
    if (w.alloc_valid) view_ent[w.alloc.id] = load_entry(w.alloc);
    if (w.victim_valid) view_ent[w.victim.id] = load_entry(w.victim);
  endfunction

  // The outcome stage decides on the view, and its writes are held for the
  // effects stage of the next cycle.
  function automatic writes_m decide_outcome();
    writes_m      driven = capture_writes();
    writes_m      decided;
    model_entry_t saved                     [MT_ENTRIES];
    int           saved_q                   [MT_ENTRIES] [$];
    s2_nodes_free = free_nodes() - int'(driven.join_valid);
    build_view(driven);
    saved  = ent;
    saved_q = list_q;
    ent    = view_ent;
    list_q = view_q;
    apply_writes(idle_writes());
    act_s2();
    decided = capture_writes();
    ent    = saved;
    list_q = saved_q;
    apply_writes(driven);
    return decided;
  endfunction

  function automatic int written_entry(writes_m w);
    int named[$];
    if (w.alloc_valid) named.push_back(int'(w.alloc.id));
    if (w.victim_valid) named.push_back(int'(w.victim.id));
    if (w.merge_valid) named.push_back(int'(w.merge_id));
    if (w.join_valid) named.push_back(int'(w.join_id));
    if (w.pop_valid) named.push_back(int'(w.pop_id));
    if (w.fix_done_valid) named.push_back(int'(w.fix_done_id));
    return (named.size() == 0) ? -1 : named[below(named.size())];
  endfunction

  function automatic void decide();
    stage[0]          = no_lookup();
    commit_entry_prev = commit_entry;
    commit_mask_prev  = commit_mask;
    s3_next           = decide_outcome();

    // compare stage query, or an entry shown on o_sel when it has no lookup
    if (stage[1].valid) begin
      q_valid  = 1'b1;
      q_hint   = stage[1].hint;
      q_replay = stage[1].src == SRC_REPLAY;
      q_entry  = MT_W'(stage[1].rp_entry);
      q_by_way = stage[1].by_way;
      q_sb     = stage[1].sb;
      q_set    = stage[1].set;
      q_way    = stage[1].way;
    end else begin
      int target = written_entry(s3_next);
      q_replay = 1'b1;
      if (scan_pin >= 0) begin
        q_entry = MT_W'(scan_pin);
      end else if (target >= 0 && chance(50)) begin
        // the entry that the effects stage writes while the answer is shown
        q_entry = MT_W'(target);
      end else begin
        q_entry  = MT_W'(scan_ptr);
        scan_ptr = (scan_ptr + 1) % MT_ENTRIES;
      end
    end

    arbitrate();
    complete_sectors();
    drop_prefetch();
    evict_steps();

    // maintenance in flight
    maint_mark = chance(mark_pct);
    for (int s = 1; s < 4; s++) if (stage[s].valid && stage[s].is_maint) maint_mark = 1'b1;
    if (stage[0].valid && stage[0].is_maint) maint_mark = 1'b1;
    if (rp_take && rp.kind == LK_MAINT) maint_mark = 1'b1;
  endfunction

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================

  function automatic void model_step();
    model_entry_t nxt                       [MT_ENTRIES];
    int           free_now = free_entries();
    int           nodes_now = free_nodes();

    ent_prev = ent;
    hold_exp = '0;
    for (int e = 0; e < MT_ENTRIES; e++) begin
      nxt[e] = ent[e];
      if (ent[e].valid && ent[e].has_way && ent[e].pending != '0) begin
        hold_exp[ent[e].ch][ent[e].bank] = 1'b1;
      end
    end
    admit_exp = free_now >= ADMIT_ENTRIES && nodes_now >= ADMIT_NODES;
    if (free_now < ADMIT_ENTRIES) hit("entries below the admission limit");
    if (nodes_now < ADMIT_NODES) hit("nodes below the admission limit");

    // release
    for (int e = 0; e < MT_ENTRIES; e++) begin
      bit referenced = (ref_query && (e == ref_own || e == ref_sel)) || named_by_writes(e);
      if (ent[e].valid && ent[e].done && list_q[e].size() == 0 && !ent[e].fixup) begin
        if (!referenced) nxt[e].valid = 1'b0;
        else hit("release held by a reference");
      end
    end

    // sector and eviction progress
    for (int lane = 0; lane < 2; lane++) begin
      if (done_valid[lane]) begin
        nxt[done_lane[lane].mt_entry].pending[done_lane[lane].sector] = 1'b0;
        if (done_lane[lane].err) nxt[done_lane[lane].mt_entry].err[done_lane[lane].sector] = 1'b1;
      end
    end
    if (pf_drop_valid) begin
      nxt[pf_drop.mt_entry].pending[pf_drop.sector] = 1'b0;
      nxt[pf_drop.mt_entry].err[pf_drop.sector]     = 1'b1;
    end
    if (merge_valid) nxt[merge_id].pending |= merge_mask;
    if (wb_valid) nxt[wb_entry].wb_wait = 1'b0;

    if (readout_valid && !readout_stale) nxt[readout_entry].row_ready = 1'b1;
    if (fix_done_valid) begin
      nxt[fix_done_id].err   = '0;
      nxt[fix_done_id].fixup = 1'b0;
    end

    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (!ent[e].valid || !nxt[e].valid) continue;
      if (!ent[e].done && nxt[e].pending == '0 && !nxt[e].wb_wait &&
          (!nxt[e].has_way || nxt[e].row_ready)) begin
        // the owner answered to a lookup with the merge hint stays busy
        if (ref_query && ref_hint && e == ref_own) begin
          hit("done held by a merge hint");
        end else begin
          nxt[e].done  = 1'b1;
          nxt[e].fixup = nxt[e].err != '0;
          if (nxt[e].fixup) hit("entry done with far errors");
        end
      end
      if (ent[e].kind == MT_VICTIM && !ent[e].done && maint_mark) begin
        nxt[e].marked = 1'b1;
        hit("victim marked by maintenance");
      end
      if (nxt[e].done) nxt[e].marked = 1'b0;
    end

    // wait lists
    if (pop_valid) begin
      int serial = list_q[pop_id].pop_front();
      check(serial == pop_serial, "testbench: popped waiter is not the head");
      waiter_pops[serial]++;
      if (waiter_node[serial] >= 0) node_owner[waiter_node[serial]] = -1;
      if (pop_maint) maint_waiters--;
    end
    if (join_valid) begin
      list_q[join_id].push_back(join_serial);
      if (join_word.is_maint) maint_waiters++;
    end

    // allocations
    if (alloc_valid) begin
      if (alloc.rearm && (alloc.set != ent[alloc.id].set || alloc.way != ent[alloc.id].way ||
                          alloc.has_way != ent[alloc.id].has_way)) begin
        hit("re-arm to another set or way");
      end
      nxt[alloc.id] = load_entry(alloc);
      generation[alloc.id]++;
    end
    if (victim_valid) begin
      nxt[victim.id] = load_entry(victim);
      generation[victim.id]++;
    end

    ent = nxt;

    // pipeline advance
    s3_writes = s3_next;
    stage[3] = stage[2];
    stage[2] = stage[1];
    stage[1] = stage[0];
    stage[0] = no_lookup();
  endfunction

  function automatic bit named_by_writes(int e);
    return (alloc_valid && int'(alloc.id) == e) || (victim_valid && int'(victim.id) == e) ||
        (merge_valid && int'(merge_id) == e) || (join_valid && int'(join_id) == e) ||
        (pop_valid && int'(pop_id) == e) || (fix_done_valid && int'(fix_done_id) == e);
  endfunction

  function automatic model_entry_t load_entry(mt_alloc_t a);
    model_entry_t m;
    m           = '0;
    m.valid     = 1'b1;
    m.kind      = a.kind;
    m.sb        = a.sb;
    m.set       = a.set;
    m.way       = a.way;
    m.has_way   = a.has_way;
    m.pending   = a.pending;
    m.row_ready = a.row_ok;
    m.wb_wait   = a.wb_wait;
    m.ch        = a.ch;
    m.bank      = a.bank;
    return m;
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================

  function automatic string entry_text(model_entry_t m);
    return $sformatf(
        "valid %0d done %0d kind %0d sb %h set %h way %0d has_way %0d pending %h err %h fixup %0d",
        m.valid,
        m.done,
        m.kind,
        m.sb,
        m.set,
        m.way,
        m.has_way,
        m.pending,
        m.err,
        m.fixup
    );
  endfunction

  function automatic void check_sel(int e);
    model_entry_t m = ent[e];
    if (merge_valid && int'(merge_id) == e) hit("o_sel forwards a merge");
    if (join_valid && int'(join_id) == e) hit("o_sel forwards a join");
    if (pop_valid && int'(pop_id) == e) hit("o_sel forwards a pop");
    if (fix_done_valid && int'(fix_done_id) == e) hit("o_sel forwards a fix-up done");
    if (alloc_valid && int'(alloc.id) == e) hit("o_sel forwards an allocation");
    if (victim_valid && int'(victim.id) == e) hit("o_sel forwards a victim");
    check(sel.valid == m.valid, $sformatf(
          "o_sel of entry %0d: valid %0d, expected %0d", e, sel.valid, m.valid));
    if (!m.valid || !sel.valid) return;
    check(
        sel.done == m.done && sel.kind == m.kind && sel.sb == m.sb && sel.set == m.set &&
              sel.way == m.way && sel.has_way == m.has_way && sel.pending == m.pending &&
              sel.err == m.err && sel.fixup == m.fixup &&
              sel.list_empty == (list_q[e].size() == 0),
        $sformatf(
        "o_sel of entry %0d:\n    seen     done %0d kind %0d sb %h set %h way %0d has_way %0d pending %h err %h fixup %0d empty %0d\n    expected %s empty %0d",
        e,
        sel.done,
        sel.kind,
        sel.sb,
        sel.set,
        sel.way,
        sel.has_way,
        sel.pending,
        sel.err,
        sel.fixup,
        sel.list_empty,
        entry_text(
            m
        ),
        list_q[e].size() == 0
        ));
    if (list_q[e].size() != 0 && !sel.list_empty) learn_node(list_q[e][0], sel.head, "o_sel.head");
  endfunction

  function automatic void check_answer();
    int                  exp_id;
    logic [NUM_WAYS-1:0] ways_min;
    logic [NUM_WAYS-1:0] ways_max;
    ways_min = ways_owned(q_last_set);
    ways_max = ways_min;
    exp_id   = q_last_by_way ? owner_of_way(q_last_set, q_last_way) : owner_of_sb(q_last_sb);
    if (exp_id >= 0) begin
      check(own_hit && int'(own_id) == exp_id, $sformatf(
            "%s query (sb %h set %h way %0d): hit %0d id %0d, expected entry %0d",
            q_last_by_way ? "by-way" : "by-superblock",
            q_last_sb,
            q_last_set,
            q_last_way,
            own_hit,
            own_id,
            exp_id
            ));
    end else begin
      check(!own_hit, $sformatf(
            "%s query (sb %h set %h way %0d): hit entry %0d, expected no owner",
            q_last_by_way ? "by-way" : "by-superblock",
            q_last_sb,
            q_last_set,
            q_last_way,
            own_id
            ));
    end
    check((owned_ways & ~ways_max) == '0 && (ways_min & ~owned_ways) == '0, $sformatf(
          "o_owned_ways of set %h: %b, expected %b", q_last_set, owned_ways, ways_min));
  endfunction

  // Free entries and nodes are offered to the outcome stage net of what the
  // effects stage takes in the same cycle.
  function automatic void check_state_outputs();
    int free_now = 0;
    int ok_count = int'(free_ok[0]) + int'(free_ok[1]);
    int nodes_left = free_nodes() - int'(join_valid);
    for (int e = 0; e < MT_ENTRIES; e++) if (!view_ent[e].valid) free_now++;
    check(node_ok == (nodes_left > 0), $sformatf(
          "o_node_ok %0d with %0d free nodes after the join", node_ok, nodes_left));
    check(admit_ok == admit_exp, $sformatf("o_admit_ok %0d, expected %0d", admit_ok, admit_exp));
    for (int i = 0; i < 2; i++) begin
      if (free_ok[i])
        check(!view_ent[free_id[i]].valid, $sformatf(
              "o_free_id[%0d] = %0d names an entry that is valid or allocated now", i, free_id[i]));
    end
    if (free_ok == 2'b11) check(free_id[0] != free_id[1], "o_free_id names one entry twice");
    check(ok_count >= ((free_now < 2) ? free_now : 2), $sformatf(
          "o_free_ok %b with %0d free entries", free_ok, free_now));
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid) begin
        check(row_ready[e] == ent[e].row_ready, $sformatf(
              "o_row_ready[%0d] = %0d, expected %0d (%s)",
              e,
              row_ready[e],
              ent[e].row_ready,
              entry_text(
                  ent[e]
              )
              ));
      end
    end
    check(row_hold == hold_exp, $sformatf("o_row_hold %h, expected %h", row_hold, hold_exp));
    check(maint_busy == busy_expected(), $sformatf(
          "o_maint_busy %0d, expected %0d", maint_busy, busy_expected()));
  endfunction

  // one owner per superblock and per set and way
  function automatic void check_invariants();
    for (int a = 0; a < MT_ENTRIES; a++) begin
      if (!ent[a].valid) continue;
      for (int b = a + 1; b < MT_ENTRIES; b++) begin
        if (!ent[b].valid) continue;
        check(ent[a].sb != ent[b].sb, $sformatf(
              "entries %0d and %0d own superblock %h", a, b, ent[a].sb));
        if (ent[a].has_way && ent[b].has_way) begin
          check(ent[a].set != ent[b].set || ent[a].way != ent[b].way, $sformatf(
                "entries %0d and %0d own set %h way %0d", a, b, ent[a].set, ent[a].way));
        end
      end
    end
  endfunction

  function automatic int next_in_run(int e, int last);
    if (list_q[e].size() == 0) return -1;
    if (last < 0) return list_q[e][0];
    for (int i = 0; i < list_q[e].size(); i++) begin
      if (list_q[e][i] == last) return (i + 1 < list_q[e].size()) ? list_q[e][i+1] : -1;
    end
    return list_q[e][0];
  endfunction

  // Every other eligible entry must start within RUN_BOUND runs.
  function automatic void run_started(int e);
    eligible_for[e] = 0;
    runs_passed[e]  = 0;
    for (int other = 0; other < MT_ENTRIES; other++) begin
      if (other == e || !(ent[other].valid && ent[other].done &&
                          (list_q[other].size() != 0 || ent[other].fixup)))
        continue;
      runs_passed[other]++;
      if (runs_passed[other] > 16) hit("entry waits over 16 runs");
      check(runs_passed[other] <= RUN_BOUND, $sformatf(
            "entry %0d eligible through %0d runs of other entries", other, runs_passed[other]));
    end
  endfunction

  function automatic void check_new_replay();
    int      e = rp.rp_entry;
    int      expected;
    bit      fresh_run;
    lookup_t want;

    check(rp.from_replay && !rp.from_retry, "o_rp: from_replay must be 1 and from_retry 0");
    check(ent_prev[e].valid && ent_prev[e].done, $sformatf(
          "replay for entry %0d emitted while it was not valid and done (%s)",
          e,
          entry_text(
              ent_prev[e]
          )
          ));
    rp_last_new_at = cycle_count;

    if (rp.kind == LK_FIXUP) begin
      check(!replay_in_flight(1), "fix-up replay starts a run while replays are in flight");
      check(ent_prev[e].fixup, $sformatf("fix-up replay for entry %0d that owes none", e));
      check(
          rp.sb == ent_prev[e].sb && rp.set == ent_prev[e].set && rp.way == ent_prev[e].way &&
                rp.by_way,
          $sformatf(
          "fix-up replay fields of entry %0d: sb %h set %h way %0d by_way %0d",
          e,
          rp.sb,
          rp.set,
          rp.way,
          rp.by_way
          ));
      run_started(e);
      run_active     = 1'b1;
      run_entry      = e;
      run_last       = -1;
      run_squash_at  = -1;
      rp_last_serial = -1;
      hit("fix-up replay");
      return;
    end

    check(rp.kind == LK_REQ || rp.kind == LK_MAINT, $sformatf("o_rp kind %0d", rp.kind));
    expected  = (run_active && run_entry == e) ? next_in_run(e, run_last) : -1;
    fresh_run = 1'b0;
    if (expected >= 0) begin
      want      = replay_of(expected, e);
      want.node = rp.node;
      if (rp == want) begin
        hit("replay continues a run");
      end else if (replay_in_flight(1)) begin
        // no new run can start yet, so this must have been the next node
        check(0, $sformatf(
              "replay for entry %0d is not the next waiter %0d of its run:\n    seen     %h\n    expected %h",
              e,
              expected,
              rp,
              want
              ));
        rp_last_serial = -1;
        return;
      end else begin
        expected = -1;
      end
    end
    if (expected < 0) begin
      fresh_run = 1'b1;
      check(!replay_in_flight(1), $sformatf(
            "replay for entry %0d starts a run while replays are in flight", e));
      check(!ent_prev[e].fixup, $sformatf("waiter of entry %0d replayed before its fix-up", e));
      expected = (list_q[e].size() != 0) ? list_q[e][0] : -1;
      if (expected < 0) begin
        check(0, $sformatf("replay for entry %0d, whose list is empty", e));
        rp_last_serial = -1;
        return;
      end
      want      = replay_of(expected, e);
      want.node = rp.node;
      check(rp == want, $sformatf(
            "replay for entry %0d is not its expected waiter %0d:\n    seen     %h\n    expected %h",
            e,
            expected,
            rp,
            want
            ));
      run_started(e);
      run_active    = 1'b1;
      run_entry     = e;
      run_squash_at = -1;
      hit("replay starts a run");
    end else if (run_squash_at >= 0) begin
      check(cycle_count < run_squash_at + 3, $sformatf(
            "entry %0d: run goes on after a squash at cycle %0d", e, run_squash_at));
    end
    for (int s = 1; s < 4; s++) begin
      if (stage[s].valid && stage[s].src == SRC_REPLAY && stage[s].serial == expected) begin
        check(0, $sformatf("waiter %0d replayed while its earlier replay is in flight", expected));
      end
    end
    learn_node(expected, rp.node, "o_rp.node");
    run_last       = expected;
    rp_last_serial = expected;
  endfunction

  // the node, req and maint fields of a fix-up lookup carry no meaning
  function automatic bit same_replay(lookup_t a, lookup_t b);
    if (a.kind != LK_FIXUP) return a === b;
    return a.kind == b.kind && a.rp_entry == b.rp_entry && a.sb == b.sb && a.set == b.set &&
        a.way == b.way && a.by_way == b.by_way && a.from_replay == b.from_replay &&
        a.from_retry == b.from_retry;
  endfunction

  function automatic void watch_replays();
    if (rp_valid) begin
      if (rp_held) begin
        check(same_replay(rp, rp_last), $sformatf(
              "o_rp changed while it was not taken:\n    before %h\n    now    %h", rp_last, rp));
      end else begin
        longint previous = rp_last_new_at;
        check_new_replay();
        if (previous == cycle_count - 1) hit("replays in consecutive cycles");
      end
      rp_last = rp;
    end
    if (rp_take) begin
      lookup_m lk = no_lookup();
      check(rp_valid, "testbench: replay taken while none is offered");
      lk.valid    = 1'b1;
      lk.src      = SRC_REPLAY;
      lk.rp_kind  = rp.kind;
      lk.rp_entry = rp.rp_entry;
      lk.serial   = (rp.kind == LK_FIXUP) ? -1 : rp_last_serial;
      lk.sb       = rp.sb;
      lk.set      = (rp.kind == LK_REQ) ? set_of(rp.sb, SET_W_MAX) : rp.set;
      lk.way      = rp.way;
      lk.by_way   = rp.by_way;
      lk.is_maint = rp.kind == LK_MAINT;
      if (rp.kind == LK_MAINT && !rp.by_way) lk.set = set_of(rp.sb, SET_W_MAX);
      stage[0] = lk;
    end
    rp_held = rp_valid && !rp_take;
  endfunction

  longint trace_from;
  longint trace_to;

  function automatic void trace_cycle();
    if (cycle_count < trace_from || cycle_count > trace_to) return;
    $display(
        "%0d: q %0d/%0d sb %h set %h way %0d | hit %0d id %0d | alloc %0d id %0d r %0d k %0d pend %h | vic %0d id %0d",
        cycle_count, q_valid, q_by_way, q_sb, q_set, q_way, own_hit, own_id, alloc_valid, alloc.id,
        alloc.rearm, alloc.kind, alloc.pending, victim_valid, victim.id);
    $display(
        "    join %0d id %0d m %0d | pop %0d id %0d m %0d | retire %0d sq %0d id %0d | fix %0d id %0d | take %0d rp %0d k %0d e %0d node %0d | done %b %0d.%0d.%0d %0d.%0d.%0d | ro %0d %0d | wb %0d %0d | nodes %0d",
        join_valid, join_id, join_word.is_maint, pop_valid, pop_id, pop_maint, retire_valid,
        retire_squash, retire_id, fix_done_valid, fix_done_id, rp_take, rp_valid, rp.kind,
        rp.rp_entry, rp.node, done_valid, done_lane[0].mt_entry, done_lane[0].sector,
        done_lane[0].err, done_lane[1].mt_entry, done_lane[1].sector, done_lane[1].err,
        readout_valid, readout_entry, wb_valid, wb_entry, free_nodes());
    if (rp_valid) begin
      string text = "";
      for (int i = 0; i < list_q[rp.rp_entry].size(); i++) begin
        text = {
          text, $sformatf(" %0d@%0d", list_q[rp.rp_entry][i], waiter_node[list_q[rp.rp_entry][i]])
        };
      end
      $display("    list of entry %0d (done %0d fixup %0d):%s", rp.rp_entry, ent[rp.rp_entry].done,
               ent[rp.rp_entry].fixup, text);
    end
  endfunction

  function automatic void sample_and_check();
    int selected = -1;

    trace_cycle();

    check_state_outputs();
    check_invariants();

    // The answer shows the entries after this cycle's effects-stage writes.
    // o_sel of an owner is defined only while o_own_hit is high.
    begin
      model_entry_t saved  [MT_ENTRIES];
      int           saved_q[MT_ENTRIES] [$];
      saved   = ent;
      saved_q = list_q;
      ent     = view_ent;
      list_q  = view_q;
      if (q_last) check_answer();
      if (q_last_replay) begin
        selected = q_last_entry;
      end else if (q_last && own_hit) begin
        selected = q_last_by_way ? owner_of_way(q_last_set, q_last_way) : owner_of_sb(q_last_sb);
      end
      if (selected >= 0) check_sel(selected);
      ent    = saved;
      list_q = saved_q;
    end
    sel_shown = selected;

    watch_replays();
    if (retire_valid && retire_squash && run_active && int'(retire_id) == run_entry &&
        run_squash_at < 0) begin
      run_squash_at = cycle_count;
    end

    // progress of eligible entries
    for (int e = 0; e < MT_ENTRIES; e++) begin
      if (ent[e].valid && ent[e].done && (list_q[e].size() != 0 || ent[e].fixup)) begin
        eligible_for[e]++;
        if (eligible_for[e] == ELIGIBLE_LIMIT) begin
          check(0, $sformatf("entry %0d eligible for %0d cycles without a run", e, ELIGIBLE_LIMIT));
        end
      end else begin
        eligible_for[e] = 0;
        runs_passed[e]  = 0;
      end
      if (ent[e].valid && ent[e].done && !ent_prev[e].done) done_seen_at[e] = cycle_count;
    end

    // references for the release at the next edge
    ref_query     = q_last;
    ref_hint      = q_last_hint;
    ref_own       = own_hit ? int'(own_id) : -1;
    ref_sel       = q_last_replay ? q_last_entry : ref_own;
    q_last        = q_valid;
    q_last_hint   = q_hint;
    q_last_replay = q_replay;
    q_last_entry  = int'(q_entry);
    q_last_by_way = q_by_way;
    q_last_sb     = q_sb;
    q_last_set    = q_set;
    q_last_way    = q_way;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit   in_reset;
  event cycle_done;

  // Inputs change one unit after the edge and settle for a unit before the
  // free-entry outputs are read. Outputs are checked just before the next edge.
  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (in_reset) begin
        rst_n = 1'b0;
        drive_idle();
        cycle_count++;
        #8;
        ->cycle_done;
        continue;
      end
      if (rst_n) model_step();
      rst_n = 1'b1;
      cycle_count++;
      drive_idle();
      apply_writes(s3_writes);
      #1;
      decide();
      #6;
      sample_and_check();
      ->cycle_done;
    end
  end

  task automatic cycle();
    @(cycle_done);
  endtask

  task automatic run_cycles(int count);
    for (int i = 0; i < count; i++) cycle();
  endtask

  function automatic void clear_slice();
    for (int s = 0; s < 4; s++) stage[s] = no_lookup();
    inject_q.delete();
    evq.delete();
    commit_entry      = -1;
    commit_mask       = '0;
    commit_entry_prev = -1;
    commit_mask_prev  = '0;
    tags.delete();
    reset_model();
    rp_held       = 1'b0;
    run_active    = 1'b0;
    run_squash_at = -1;
    q_last        = 1'b0;
    q_last_replay = 1'b0;
    ref_query     = 1'b0;
    sel_shown     = -1;
    s3_writes     = idle_writes();
    s3_next       = idle_writes();
  endfunction

  // The lookup given is placed in the compare stage, so the tracker sees a
  // query in the first cycle after reset.
  task automatic reset_dut(int cycles, lookup_m first);
    in_reset = 1'b1;
    run_cycles(cycles);
    clear_slice();
    stage[1] = first;
    in_reset = 1'b0;
    cycle();
  endtask

  function automatic bit slice_idle();
    if (inject_q.size() != 0 || evq.size() != 0) return 0;
    for (int s = 0; s < 4; s++) if (stage[s].valid) return 0;
    for (int e = 0; e < MT_ENTRIES; e++) if (ent[e].valid) return 0;
    return !rp_valid;
  endfunction

  task automatic drain(int limit);
    int start = int'(cycle_count);
    traffic_on = 1'b0;
    hold_sb.delete();
    err_sb.delete();
    done_pct    = 90;
    rp_take_pct = 100;
    squash_pct  = 0;
    readout_hi  = readout_lo + 4;
    wb_hi       = wb_lo + 4;
    while (!slice_idle() && cycle_count - start < limit) cycle();
    check(slice_idle(), $sformatf(
          "tracker not empty %0d cycles after traffic stopped: %0d free entries, %0d free nodes",
          limit,
          free_entries(),
          free_nodes()
          ));
    run_cycles(2);
    check(admit_ok && node_ok && free_ok == 2'b11, "free counts not back to full after the drain");
  endtask

  task automatic wait_until_injected(int limit);
    int start = int'(cycle_count);
    while ((inject_q.size() != 0 || stage[0].valid || stage[1].valid || stage[2].valid ||
            stage[3].valid) &&
           cycle_count - start < limit)
      cycle();
  endtask

  function automatic void final_checks();
    int lost = 0;
    int duplicated = 0;
    foreach (waiter_pops[serial]) begin
      if (waiter_dead[serial]) continue;
      if (waiter_pops[serial] == 0) lost++;
      if (waiter_pops[serial] > 1) duplicated++;
    end
    check(lost == 0, $sformatf("%0d waiters never replayed", lost));
    check(duplicated == 0, $sformatf("%0d waiters popped more than once", duplicated));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_alloc_release();
    logic [SB_W-1:0] sb;
    int              e;

    // first-cycle query after reset allocates a fill
    sb = fresh_sb();
    reset_dut(4, new_lookup(SRC_REQ, sb, ACT_ALLOC));
    check(admit_ok, "o_admit_ok low in the first cycle after reset");
    check(free_ok == 2'b11 && node_ok, "free outputs not full in the first cycle after reset");
    run_cycles(3);
    check(owner_of_sb(sb) >= 0, "fill from the first cycle after reset not allocated");

    // one entry watched through o_sel until it is released
    e        = owner_of_sb(sb);
    scan_pin = e;
    while (ent[e].valid && ent[e].sb == sb) cycle();
    hit("watched entry released");
    scan_pin   = -1;

    // every kind, then the admission limit with all sectors held
    traffic_on = 1'b1;
    maint_pct  = 25;
    hot_pct    = 20;
    run_cycles(1500);
    done_pct  = 0;
    hot_pct   = 0;
    join_pct  = 20;
    fresh_pct = 70;
    run_cycles(600);
    fresh_pct = 10;
    require("entries below the admission limit");
    require("request held by the admission limit");
    done_pct = 50;
    hot_pct  = 30;
    run_cycles(800);

    // reset in mid-traffic, with a lookup in the first cycle after it
    reset_dut(3, new_lookup(SRC_REQ, fresh_sb(), ACT_ALLOC));
    check(admit_ok && free_ok == 2'b11 && !rp_valid && row_hold == '0 && !maint_busy,
          "outputs not at their reset values in the first cycle after reset");
    hit("first-cycle query after reset");
    run_cycles(800);
    drain(3000);

    require("alloc FILL new superblock");
    require("alloc FILL resident");
    require("alloc RMW");
    require("alloc VICTIM");
    require("alloc CLEAN");
    require("merge");
    require("watched entry released");
  endtask

  task automatic test_wait_replay_order();
    logic   [SB_W-1:0] sb;
    int                e;
    longint            done_at;
    bit                seen;

    rp_take_pct = 100;
    squash_pct  = 0;
    rearm_pct   = 0;
    sb          = fresh_sb();
    hold_sb[sb] = 1'b1;
    inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_ALLOC));
    wait_until_injected(20);
    e = owner_of_sb(sb);
    check(e >= 0, "held fill not allocated");
    if (e < 0) return;

    // waiters of both kinds on the busy owner
    for (int i = 0; i < 24; i++) begin
      lookup_m lk = new_lookup((i % 3 == 2) ? SRC_MAINT_SB : SRC_REQ, sb, ACT_JOIN);
      if (i % 5 == 4) lk = way_lookup(ent[e].set, ent[e].way, ACT_JOIN);
      inject_q.push_back(lk);
    end
    wait_until_injected(200);
    check(list_q[e].size() == 24, $sformatf("%0d of 24 waiters joined", list_q[e].size()));

    // first replay two cycles after done, with the engine idle
    hold_sb.delete(sb);
    done_pct = 100;
    done_at  = -1;
    seen     = 1'b0;
    for (int i = 0; i < 200 && !seen; i++) begin
      cycle();
      if (done_at < 0 && ent[e].done) done_at = cycle_count;
      if (rp_valid) begin
        seen = 1'b1;
        check(done_at >= 0 && cycle_count == done_at + 2, $sformatf(
              "first replay in cycle %0d, entry done in cycle %0d", cycle_count, done_at));
      end
    end
    check(seen, "no replay after the owner was done");

    // late joins land behind the waiters being replayed
    for (int i = 0; i < 6; i++) inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_JOIN));
    run_cycles(150);

    // cancelled replays, re-arms and takes with gaps
    squash_pct  = 30;
    rearm_pct   = 30;
    rp_take_pct = 60;
    for (int round = 0; round < 6; round++) begin
      sb          = fresh_sb();
      hold_sb[sb] = 1'b1;
      inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_ALLOC));
      for (int i = 0; i < 12; i++) begin
        lookup_m lk = new_lookup(chance(25) ? SRC_MAINT_SB : SRC_REQ, sb, ACT_JOIN);
        inject_q.push_back(lk);
      end
      wait_until_injected(100);
      hold_sb.delete(sb);
      run_cycles(100);
    end

    // random collisions on a few superblocks
    traffic_on = 1'b1;
    hot_pct    = 80;
    done_pct   = 20;
    run_cycles(4000);
    drain(4000);
    require("replays in consecutive cycles");
    require("replay continues a run");
    require("join during a run of the owner");
    require("join to done owner");
    require("waiter squashed, not head");
    require("maintenance waiter popped");
    require("re-arm");
  endtask

  task automatic test_victim_row_ready();
    logic [SET_W_MAX-1:0] set = pool_set[0];
    logic [     SB_W-1:0] sb;

    // a full set, then fills over victims with slow read-outs
    for (int w = 0; w < NUM_WAYS; w++) begin
      lookup_m lk = new_lookup(SRC_REQ, make_sb(set, w + 1), ACT_ALLOC);
      lk.forced_way = w;
      inject_q.push_back(lk);
    end
    wait_until_injected(50);
    run_cycles(40);
    readout_lo = 30;
    readout_hi = 60;
    mark_pct   = 0;
    for (int i = 0; i < 3; i++) begin
      sb = make_sb(set, 10 + i);
      inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_ALLOC));
    end
    wait_until_injected(50);
    run_cycles(10);
    mark_pct = 100;
    run_cycles(3);
    mark_pct = 0;
    run_cycles(150);

    // walk cleans over the set and joins on them
    for (int w = 0; w < NUM_WAYS; w++) inject_q.push_back(way_lookup(set, w, ACT_CLEAN));
    for (int w = 0; w < NUM_WAYS; w++) inject_q.push_back(way_lookup(set, w, ACT_JOIN));
    wait_until_injected(50);
    run_cycles(200);

    // random traffic in few sets, many victims
    traffic_on = 1'b1;
    maint_pct  = 20;
    mark_pct   = 20;
    readout_lo = 1;
    readout_hi = 40;
    run_cycles(5000);
    drain(4000);
    require("alloc VICTIM");
    require("read-out opens a row");
    require("victim marked by maintenance");
    require("alloc CLEAN");
    require("write-back acknowledged");
    require("maintenance waiter popped");
  endtask

  task automatic test_far_error_fixup();
    logic [SB_W-1:0] sb;

    rp_take_pct = 100;
    squash_pct  = 0;
    for (int round = 0; round < 4; round++) begin
      sb          = fresh_sb();
      hold_sb[sb] = 1'b1;
      err_sb[sb]  = 1'b1;
      inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_ALLOC));
      for (int i = 0; i < round * 2; i++) inject_q.push_back(new_lookup(SRC_REQ, sb, ACT_JOIN));
      wait_until_injected(50);
      squash_next_fixup = round % 2;
      hold_sb.delete(sb);
      run_cycles(120);
      err_sb.delete(sb);
    end

    // errors on some sectors only, with cancelled replays
    traffic_on = 1'b1;
    err_pct    = 25;
    squash_pct = 20;
    hot_pct    = 60;
    run_cycles(5000);
    drain(4000);
    require("entry done with far errors");
    require("fix-up replay");
    require("fix-up passed");
    require("fix-up squashed");
    require("fix-up with no waiters");
    require("waiter squashed behind a fix-up");
  endtask

  task automatic test_fill_fail_over_dirty_victim();
    logic    [SET_W_MAX-1:0] set_a = pool_set[0];
    logic    [SET_W_MAX-1:0] set_b = pool_set[1];
    logic    [     SB_W-1:0] old_a = make_sb(set_a, 1);
    logic    [     SB_W-1:0] old_b = make_sb(set_b, 1);
    logic    [     SB_W-1:0] failing = make_sb(set_a, 2);
    logic    [     SB_W-1:0] reused = make_sb(set_b, 2);
    lookup_m                 lk;
    int                      fill_entry;
    int                      probes;
    longint                  failed_at;
    longint                  readout_at;

    rp_take_pct   = 100;
    squash_pct    = 0;
    mark_pct      = 0;
    pf_drop_pct   = 0;

    // dirty superblocks resident in way 0 of two sets
    lk            = new_lookup(SRC_REQ, old_a, ACT_ALLOC);
    lk.forced_way = 0;
    inject_q.push_back(lk);
    lk            = new_lookup(SRC_REQ, old_b, ACT_ALLOC);
    lk.forced_way = 0;
    inject_q.push_back(lk);
    wait_until_injected(50);
    run_cycles(60);

    // a fill over the first victim whose sectors all fail, read-out slow
    slow_readout_next = 200;
    err_sb[failing]   = 1'b1;
    lk                = new_lookup(SRC_REQ, failing, ACT_ALLOC);
    lk.forced_way     = 0;
    inject_q.push_back(lk);
    wait_until_injected(50);
    fill_entry = owner_of_sb(failing);
    check(fill_entry >= 0 && !ent[fill_entry].row_ready,
          "fill over the dirty victim not allocated");
    if (fill_entry < 0) return;
    scan_pin   = fill_entry;

    // every sector fails, and the entry is held until its read-out
    failed_at  = -1;
    readout_at = -1;
    for (int i = 0; i < 400 && readout_at < 0; i++) begin
      cycle();
      if (failed_at < 0 && ent[fill_entry].pending == '0) failed_at = cycle_count;
      if (readout_valid && int'(readout_entry) == fill_entry) readout_at = cycle_count;
      if (failed_at >= 0 && readout_at < 0) begin
        if (sel_shown == fill_entry) begin
          check(sel.valid && !sel.done, $sformatf(
                "failed fill %0d shows valid %0d done %0d before its read-out",
                fill_entry,
                sel.valid,
                sel.done
                ));
        end
        for (int k = 0; k < 2; k++) begin
          check(!(free_ok[k] && int'(free_id[k]) == fill_entry), $sformatf(
                "o_free_id[%0d] offers the failed fill %0d before its read-out", k, fill_entry));
        end
      end
    end
    check(failed_at >= 0 && readout_at > failed_at + 50, $sformatf(
          "sectors of the fill failed in cycle %0d, read-out in cycle %0d", failed_at, readout_at));
    if (failed_at >= 0 && readout_at > failed_at) hit("failed fill held until its read-out");
    inject_q.push_back(new_lookup(SRC_REQ, failing, ACT_NONE));

    // done one cycle after the read-out, then the fix-up and the release
    cycle();
    if (sel_shown == fill_entry)
      check(sel.valid && sel.done && sel.fixup, $sformatf(
            "failed fill %0d after its read-out: valid %0d done %0d fixup %0d",
            fill_entry,
            sel.valid,
            sel.done,
            sel.fixup
            ));
    for (int i = 0; i < 100 && ent[fill_entry].valid && ent[fill_entry].sb == failing; i++) cycle();
    check(!ent[fill_entry].valid, "failed fill not released after its read-out and fix-up");
    scan_pin          = -1;

    // reuse the index for a failing fill over the second victim
    mt1_entry         = fill_entry;
    mt1_landed        = 1'b0;
    slow_readout_next = 300;
    err_sb[reused]    = 1'b1;
    for (probes = 0; probes < 70 && !mt1_landed; probes++) begin
      lk            = new_lookup(SRC_REQ, reused, ACT_MT1_PROBE);
      lk.forced_way = 0;
      inject_q.push_back(lk);
      wait_until_injected(10);
    end
    check(mt1_landed, "entry index of the failed fill was not reused");

    // the new owner sees no row ready and stays held until its own read-out
    readout_at = -1;
    for (int i = 0; i < 400 && readout_at < 0; i++) begin
      cycle();
      if (readout_valid && int'(readout_entry) == fill_entry) readout_at = cycle_count;
      if (mt1_landed && readout_at < 0 && ent[fill_entry].valid && ent[fill_entry].sb == reused) begin
        check(!row_ready[fill_entry], $sformatf(
              "entry %0d shows o_row_ready before its own victim's read-out", fill_entry));
        if (sel_shown == fill_entry) begin
          check(sel.valid && !sel.done, $sformatf(
                "reused entry %0d done before its own read-out", fill_entry));
        end
      end
    end
    check(readout_at >= 0, "read-out of the reused entry never came");
    drain(2000);
    require("far error before the victim read-out");
    require("read-out releases a failed fill");
    require("failed fill held until its read-out");
    require("MT-1 index reused by a fill over a victim");
  endtask

  task automatic test_rand();
    traffic_on = 1'b1;
    for (int phase = 0; phase < 12; phase++) begin
      req_pct     = pick(30, 100);
      maint_pct   = pick(0, 30);
      hot_pct     = pick(10, 80);
      rp_take_pct = pick(40, 100);
      squash_pct  = pick(0, 30);
      rearm_pct   = pick(0, 40);
      merge_pct   = pick(10, 40);
      join_pct    = pick(30, 60);
      done_pct    = (phase % 4 == 1) ? 0 : pick(10, 90);
      err_pct     = chance(40) ? pick(1, 30) : 0;
      readout_lo  = pick(1, 10);
      readout_hi  = readout_lo + pick(0, 60);
      wb_hi       = wb_lo + pick(0, 40);
      mark_pct    = pick(0, 30);
      run_cycles(pick(1000, 2500));
    end
    drain(5000);
    require("merge");
    require("join to busy owner");
    require("replay starts a run");
    require("re-arm");
    require("alloc VICTIM");
    require("done held by a merge hint");
    require("o_sel forwards a merge");
    require("o_sel forwards a join");
    require("o_sel forwards a pop");
    require("o_sel forwards a fix-up done");
    require("o_sel forwards an allocation");
    require("o_sel forwards a victim");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("name=%s", run_name)) run_name = {"mt_", test_name};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'(seed), 32'(seed * 32'h9e37_79b1)};
    for (int i = 0; i < 16; i++) void'(rand32());
    for (int s = 0; s < POOL_SETS; s++) pool_set[s] = SET_W_MAX'(rand32());

    rst_n         = 1'b0;
    in_reset      = 1'b1;
    serial_next   = 0;
    scan_ptr      = 0;
    last_alloc_id = -1;
    mt1_entry     = -1;
    mt1_landed    = 1'b0;
    for (int e = 0; e < MT_ENTRIES; e++) generation[e] = 0;
    drive_idle();
    default_knobs();
    clear_slice();
    reset_dut(5, no_lookup());

    case (test_name)
      "alloc_release":               test_alloc_release();
      "wait_replay_order":           test_wait_replay_order();
      "victim_row_ready":            test_victim_row_ready();
      "far_error_fixup":             test_far_error_fixup();
      "fill_fail_over_dirty_victim": test_fill_fail_over_dirty_victim();
      "rand":                        test_rand();
      default:                       check(1'b0, {"unknown test ", test_name});
    endcase
    final_checks();

    foreach (covered[name]) $display("cover %8d  %s", covered[name], name);
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", run_name);
    $finish;
  end

endmodule
