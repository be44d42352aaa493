// =============================================================================
// tb_mt_line.sv : miss tracker line owners in a DRAM-tag build
// =============================================================================

module tb_mt_line;
  import bdz_pkg::*;
  import bdz_tag_pkg::*;

  // small tag-cache build
  localparam int NUM_SETS = 4096;
  localparam int TAG_CACHE_SETS = 256;
  localparam int SET_W = 12;
  localparam int LINE_W = 8;
  localparam int FIRST_LINE = MT_ENTRIES - LINE_ENTRIES;
  localparam int WAIT_LIMIT = 200;

  // lookup kinds of the slice model
  localparam int LK_NONE = 0;
  localparam int LK_HOST = 1;
  localparam int LK_DATA = 2;
  localparam int LK_PROBE = 3;
  localparam int LK_RP = 4;

  // ===========================================================================
  // Clock and tallies
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = !clk;

  string  test_name;
  string  run_name;
  longint cycle_count = 0;
  int     passed = 0;
  int     failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                rst_n;
  logic                                                q_valid;
  logic                                                q_replay;
  logic        [        MT_W-1:0]                      q_entry;
  logic        [        SB_W-1:0]                      q_sb;
  logic        [   SET_W_MAX-1:0]                      q_set;
  logic                                                own_hit;
  logic        [        MT_W-1:0]                      own_id;
  logic        [    NUM_WAYS-1:0]                      owned_ways;
  mt_state_t                                           sel;
  logic        [             1:0]                      free_ok;
  logic        [             1:0][              MT_W-1:0] free_id;
  logic                                                node_ok;
  logic                                                admit_ok;
  logic                                                alloc_valid;
  mt_alloc_t                                           alloc;
  logic                                                join_valid;
  logic        [        MT_W-1:0]                      join_id;
  wait_word_t                                          join_word;
  logic                                                pop_valid;
  logic        [        MT_W-1:0]                      pop_id;
  logic        [      NODE_W-1:0]                      pop_node;
  logic                                                pop_maint;
  logic                                                retire_valid;
  logic                                                retire_squash;
  logic        [        MT_W-1:0]                      retire_id;
  logic        [             1:0]                      done_valid;
  mt_done_t    [             1:0]                      done_lane;
  logic                                                rp_valid;
  lookup_t                                             rp;
  logic                                                rp_take;
  logic        [  MT_ENTRIES-1:0]                      row_ready;
  logic        [CH_PER_SLICE-1:0][         NUM_BANKS-1:0] row_hold;
  logic                                                maint_busy;
  logic                                                line_own_hit;
  logic        [        MT_W-1:0]                      line_own_id;
  logic                                                line_own_rearm;
  logic                                                line_free_ok;
  logic        [        MT_W-1:0]                      line_free_id;
  logic                                                line_free_two;
  logic                                                line_alloc_valid;
  line_alloc_t                                         line_alloc;
  logic                                                line_dirty_valid;
  logic        [        MT_W-1:0]                      line_dirty_id;
  logic                                                line_rd_valid;
  logic        [        MT_W-1:0]                      line_rd_id;
  logic        [   SET_W_MAX-1:0]                      line_rd_old_set;
  logic        [   SET_W_MAX-1:0]                      line_rd_new_set;
  logic                                                line_rd_take;
  logic                                                line_rd_done_valid;
  logic        [        MT_W-1:0]                      line_rd_done_id;
  logic                                                blk_fetch_valid;
  blk_fetch_t                                          blk_fetch;
  logic        [LINE_ENTRIES-1:0][         SET_W_MAX-1:0] line_target;
  logic        [LINE_ENTRIES-1:0]                      line_next_flag;
  logic        [LINE_ENTRIES-1:0]                      line_maint_flag;
  logic                                                line_inst_valid;
  logic        [        MT_W-1:0]                      line_inst_id;
  logic                                                rp_turn;

  logic        [        SB_W-1:0]                      q_sb_d;
  logic        [   SET_W_MAX-1:0]                      q_set_d;

  always @(posedge clk) begin
    q_sb_d  <= q_sb;
    q_set_d <= q_set;
  end

  bdz_miss_tracker #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_q_valid            (q_valid),
      .i_q_hint             (1'b0),
      .i_q_replay           (q_replay),
      .i_q_entry            (q_entry),
      .i_q_by_way           (1'b0),
      .i_q_sb               (q_sb),
      .i_q_set              (q_set),
      .i_q_way              ('0),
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
      .i_victim_valid       (1'b0),
      .i_victim             ('0),
      .i_alloc_q_set        (alloc.has_way && (alloc.set == q_set_d)),
      .i_alloc_q_sb         (alloc.sb == q_sb_d),
      .i_victim_q_set       (1'b0),
      .i_victim_q_sb        (1'b0),
      .i_merge_valid        (1'b0),
      .i_merge_id           ('0),
      .i_merge_mask         ('0),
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
      .i_fix_done_valid     (1'b0),
      .i_fix_done_id        ('0),
      .i_mt_done_valid      (done_valid),
      .i_mt_done            (done_lane),
      .i_evict_readout_valid(1'b0),
      .i_evict_readout_entry('0),
      .i_evict_wb_valid     (1'b0),
      .i_evict_wb_entry     ('0),
      .i_pf_drop_valid      (1'b0),
      .i_pf_drop            ('0),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (rp_take),
      .o_row_ready          (row_ready),
      .o_row_hold           (row_hold),
      .i_maint_mark         (1'b0),
      .o_maint_busy         (maint_busy),
      .o_line_own_hit       (line_own_hit),
      .o_line_own_id        (line_own_id),
      .o_line_own_rearm     (line_own_rearm),
      .o_line_free_ok       (line_free_ok),
      .o_line_free_id       (line_free_id),
      .o_line_free_two      (line_free_two),
      .i_line_alloc_valid   (line_alloc_valid),
      .i_line_alloc         (line_alloc),
      .i_line_dirty_valid   (line_dirty_valid),
      .i_line_dirty_id      (line_dirty_id),
      .o_line_rd_valid      (line_rd_valid),
      .o_line_rd_id         (line_rd_id),
      .o_line_rd_old_set    (line_rd_old_set),
      .o_line_rd_new_set    (line_rd_new_set),
      .i_line_rd_take       (line_rd_take),
      .i_line_rd_done_valid (line_rd_done_valid),
      .i_line_rd_done_id    (line_rd_done_id),
      .o_blk_fetch_valid    (blk_fetch_valid),
      .o_blk_fetch          (blk_fetch),
      .o_line_target        (line_target),
      .o_line_next_flag     (line_next_flag),
      .o_line_maint_flag    (line_maint_flag),
      .i_line_inst_valid    (line_inst_valid),
      .i_line_inst_id       (line_inst_id),
      .o_rp_turn            (rp_turn)
  );

  // ===========================================================================
  // Tag-cache model
  // ===========================================================================

  // set held by each line, or -1 for an invalid line
  int         line_holds      [1<<LINE_W];
  bit         line_dirty      [1<<LINE_W];

  // the test's own view of each line entry
  typedef struct {
    bit owned;
    int line;
    int target;
    int old_set;
    bit installed;
    bit maint;
  } line_entry_m;

  line_entry_m lent[LINE_ENTRIES];
  bit          fetched[LINE_ENTRIES];

  // waiters by serial
  int          waiter_set     [int];
  bit          waiter_maint   [int];
  int          serial_next;

  // performed replays, in order, and replays seen per entry
  int          performed      [$];
  int          rejoined       [$];
  int          rearms;

  // data entries owned by set, from the data lookups of the test
  int          data_owner_set [int];

  function automatic int line_of(int set);
    return set % (1 << LINE_W);
  endfunction

  // Home of a set's block from the placement rules of the tag block
  // (specification, section 4): way 3 of the reserved set that shares
  // set[S-1:6], in the other channel of the slice.
  function automatic near_addr_t expected_home(int set);
    near_addr_t           home;
    logic       [SET_W-1:0] s;
    logic       [SET_W-1:0] r;
    logic                   h;
    logic       [      3:0] fold;
    s    = SET_W'(set);
    h    = !(s[0] ^ s[1] ^ s[3] ^ s[5] ^ s[7] ^ s[9] ^ s[11]);
    r    = {5'b11111, s[11:6], 1'b0};
    r[0] = h ^ r[1] ^ r[3] ^ r[5] ^ r[7] ^ r[9] ^ r[11];
    fold = '0;
    for (int i = 5; i < SET_W; i++) fold[(i-5)%4] ^= r[i];
    home      = '0;
    home.ch   = h;
    home.bank = (r[4:1] ^ fold) + 4'd12;
    home.row  = ROW_W'({2'b11, r[11:5]});
    home.col  = s[5:1];
    return home;
  endfunction

  // ===========================================================================
  // Slice model: S0 to S3
  // ===========================================================================

  typedef struct {
    int kind;
    int set;
    int serial;
    bit maint;
    int node;
    int entry;
  } lookup_m;

  lookup_m s0;
  lookup_m s1;
  lookup_m s2;
  lookup_m host_q[$];
  bit      replay_enable;
  bit      maint_turn;
  int      turn_violations;

  // effects of the outcome stage, presented in the next cycle
  typedef struct {
    bit          alloc_valid;
    mt_alloc_t   alloc;
    bit          line_alloc_valid;
    line_alloc_t line_alloc;
    bit          join_valid;
    int          join_id;
    int          join_serial;
    bit          pop_valid;
    int          pop_id;
    int          pop_node;
    bit          pop_maint;
    bit          retire_valid;
    bit          retire_squash;
    int          retire_id;
  } effects_m;

  effects_m next_fx;
  effects_m applied_fx;
  bit       applied_inst;
  int       applied_inst_id;

  // outside events of the next cycle
  bit       ev_inst;
  int       ev_inst_id;
  bit       ev_rd_take;
  bit       ev_rd_done;
  int       ev_rd_done_id;
  bit       ev_dirty;
  int       ev_dirty_id;
  int       ev_done_entry;

  // last o_line_free_id, which an allocation must use
  logic     line_free_ok_r;
  int       line_free_id_r;
  logic     free_ok0_r;
  int       free_id0_r;

  function automatic lookup_m no_lookup();
    lookup_m lk;
    lk.kind   = LK_NONE;
    lk.set    = 0;
    lk.serial = -1;
    lk.maint  = 1'b0;
    lk.node   = 0;
    lk.entry  = 0;
    return lk;
  endfunction

  function automatic void clear_fx();
    next_fx = '{default: 0};
    next_fx.alloc = '0;
    next_fx.line_alloc = '0;
  endfunction

  function automatic wait_word_t word_of(int serial);
    wait_word_t w;
    w                = '0;
    w.is_maint       = waiter_maint[serial];
    w.req.req.saddr  = SADDR_W'(serial) << SECTOR_IDX_W;
    w.maint.sb       = SB_W'(serial);
    return w;
  endfunction

  function automatic int serial_of(lookup_t l);
    return (l.kind == LK_MAINT) ? int'(l.maint.sb) : int'(sb_of(l.req.req.saddr));
  endfunction

  function automatic int index_of(int id);
    return id - FIRST_LINE;
  endfunction

  // a new lookup of the line (host or maintenance), or a probe
  function automatic void lookup_new(lookup_m lk);
    int b;
    int line;
    line = line_of(lk.set);
    if (lk.kind == LK_PROBE) begin
      if (!line_own_hit && (line_holds[line] != lk.set) && line_free_two) begin
        next_fx.line_alloc_valid     = 1'b1;
        next_fx.line_alloc.id        = line_free_id;
        next_fx.line_alloc.set       = SET_W_MAX'(lk.set);
        next_fx.line_alloc.old_valid = line_holds[line] >= 0;
        next_fx.line_alloc.old_set   = SET_W_MAX'((line_holds[line] >= 0) ? line_holds[line] : 0);
        next_fx.line_alloc.dirty     = line_dirty[line];
        next_fx.line_alloc.next      = 1'b1;
      end
      return;
    end
    if (line_own_hit) begin
      check(line_own_id >= FIRST_LINE, "line owner is a line entry");
      // the owner may be allocated by the lookup now in S3
      check((lent[index_of(line_own_id)].owned && (lent[index_of(line_own_id)].line == line))
            || (applied_fx.line_alloc_valid && (int'(applied_fx.line_alloc.id) == line_own_id)
                && (line_of(int'(applied_fx.line_alloc.set)) == line)),
            $sformatf("line owner %0d of line %0d", line_own_id, line));
      next_fx.join_valid  = 1'b1;
      next_fx.join_id     = line_own_id;
      next_fx.join_serial = lk.serial;
      return;
    end
    check(!line_own_hit, "line not owned");
    if (line_holds[line] == lk.set) begin
      // a data lookup of a resident line takes a data entry
      if (lk.kind == LK_DATA) begin
        check(free_ok[0] && (free_id[0] < FIRST_LINE), "data entry offered below the line entries");
        next_fx.alloc_valid     = 1'b1;
        next_fx.alloc.id        = free_id[0];
        next_fx.alloc.kind      = MT_FILL;
        next_fx.alloc.sb        = SB_W'(lk.serial);
        next_fx.alloc.set       = SET_W_MAX'(lk.set);
        next_fx.alloc.has_way   = 1'b1;
        next_fx.alloc.pending   = SECTORS'(1);
        next_fx.alloc.row_ok    = 1'b1;
        data_owner_set[int'(free_id[0])] = lk.set;
      end
      return;
    end
    check(line_free_ok, "a line entry is free");
    if (!line_free_ok) return;
    next_fx.line_alloc_valid     = 1'b1;
    next_fx.line_alloc.id        = line_free_id;
    next_fx.line_alloc.set       = SET_W_MAX'(lk.set);
    next_fx.line_alloc.old_valid = line_holds[line] >= 0;
    next_fx.line_alloc.old_set   = SET_W_MAX'((line_holds[line] >= 0) ? line_holds[line] : 0);
    next_fx.line_alloc.dirty     = line_dirty[line];
    next_fx.line_alloc.maint     = lk.maint;
    next_fx.join_valid           = 1'b1;
    next_fx.join_id              = line_free_id;
    next_fx.join_serial          = lk.serial;
  endfunction

  // replay of a line entry's waiter
  function automatic void lookup_replay(lookup_m lk);
    int line;
    int b;
    line = line_of(lk.set);
    b    = index_of(lk.entry);
    next_fx.retire_valid = 1'b1;
    next_fx.retire_id    = lk.entry;
    next_fx.retire_squash = 1'b1;
    if (!(sel.valid && sel.done && !sel.list_empty && (sel.head == NODE_W'(lk.node)))) return;
    check(lent[b].installed, "replay passes only after the install");
    if (line_holds[line] == lk.set) begin
      next_fx.retire_squash = 1'b0;
      next_fx.pop_valid     = 1'b1;
      next_fx.pop_id        = lk.entry;
      next_fx.pop_node      = lk.node;
      next_fx.pop_maint     = lk.maint;
      performed.push_back(lk.serial);
    end else if (line_own_rearm) begin
      next_fx.line_alloc_valid     = 1'b1;
      next_fx.line_alloc.id        = lk.entry;
      next_fx.line_alloc.rearm     = 1'b1;
      next_fx.line_alloc.set       = SET_W_MAX'(lk.set);
      next_fx.line_alloc.old_valid = 1'b1;
      next_fx.line_alloc.old_set   = SET_W_MAX'(line_holds[line]);
      next_fx.line_alloc.dirty     = line_dirty[line];
      next_fx.line_alloc.maint     = lk.maint;
      rearms++;
    end else begin
      next_fx.retire_squash = 1'b0;
      next_fx.pop_valid     = 1'b1;
      next_fx.pop_id        = lk.entry;
      next_fx.pop_node      = lk.node;
      next_fx.pop_maint     = lk.maint;
      next_fx.join_valid    = 1'b1;
      next_fx.join_id       = lk.entry;
      next_fx.join_serial   = lk.serial;
      rejoined.push_back(lk.serial);
    end
  endfunction

  // S2 decision, made just before the edge
  function automatic void decide();
    clear_fx();
    case (s2.kind)
      LK_HOST, LK_DATA, LK_PROBE: lookup_new(s2);
      LK_RP:                      lookup_replay(s2);
      default:                    ;
    endcase
  endfunction

  // Inputs of the cycle: S3 effects, the S1 query and the S0 choice
  function automatic void drive();
    applied_fx       = next_fx;
    applied_inst     = ev_inst;
    applied_inst_id  = ev_inst_id;
    s2               = s1;
    s1               = s0;
    alloc_valid      = next_fx.alloc_valid;
    alloc            = next_fx.alloc;
    line_alloc_valid = next_fx.line_alloc_valid;
    line_alloc       = next_fx.line_alloc;
    join_valid       = next_fx.join_valid;
    join_id          = MT_W'(next_fx.join_id);
    join_word        = next_fx.join_valid ? word_of(next_fx.join_serial) : '0;
    pop_valid        = next_fx.pop_valid;
    pop_id           = MT_W'(next_fx.pop_id);
    pop_node         = NODE_W'(next_fx.pop_node);
    pop_maint        = next_fx.pop_maint;
    retire_valid     = next_fx.retire_valid;
    retire_squash    = next_fx.retire_squash;
    retire_id        = MT_W'(next_fx.retire_id);

    line_inst_valid    = ev_inst;
    line_inst_id       = MT_W'(ev_inst_id);
    line_rd_take       = ev_rd_take;
    line_rd_done_valid = ev_rd_done;
    line_rd_done_id    = MT_W'(ev_rd_done_id);
    line_dirty_valid   = ev_dirty;
    line_dirty_id      = MT_W'(ev_dirty_id);
    done_valid         = '0;
    done_lane          = '0;
    if (ev_done_entry >= 0) begin
      done_valid[0]         = 1'b1;
      done_lane[0].mt_entry = MT_W'(ev_done_entry);
      done_lane[0].sector   = '0;
    end

    // S1 query
    q_valid  = s1.kind != LK_NONE;
    q_replay = s1.kind == LK_RP;
    q_entry  = MT_W'(s1.entry);
    q_set    = SET_W_MAX'(s1.set);
    q_sb     = SB_W'(s1.serial);

    // S0: a replay first, unless the line entry's replays wait for a turn
    rp_take = 1'b0;
    s0      = no_lookup();
    if (rp_valid && replay_enable) begin
      if (rp_turn && !maint_turn) begin
        turn_violations += 0;
      end else begin
        rp_take   = 1'b1;
        s0.kind   = LK_RP;
        s0.serial = serial_of(rp);
        s0.set    = waiter_set[s0.serial];
        s0.maint  = waiter_maint[s0.serial];
        s0.node   = int'(rp.node);
        s0.entry  = int'(rp.rp_entry);
      end
    end
    if (!rp_take && (host_q.size() != 0)) s0 = host_q.pop_front();
  endfunction

  // model bookkeeping at the edge
  // The test follows releases from the tracker, and checks them where the
  // rules fix the cycle.
  function automatic void model_edge();
    int b;
    for (int e = 0; e < LINE_ENTRIES; e++) begin
      if (!dut.g_line.u_line.valid_r[e]) lent[e].owned = 1'b0;
    end
    if (applied_fx.line_alloc_valid) begin
      b = index_of(int'(applied_fx.line_alloc.id));
      lent[b].owned   = 1'b1;
      lent[b].line    = line_of(int'(applied_fx.line_alloc.set));
      lent[b].target  = int'(applied_fx.line_alloc.set);
      lent[b].old_set = applied_fx.line_alloc.old_valid ? int'(applied_fx.line_alloc.old_set) : -1;
      lent[b].maint   = applied_fx.line_alloc.maint;
      lent[b].installed = 1'b0;
      fetched[b] = 1'b0;
    end
    if (applied_inst) begin
      b = index_of(applied_inst_id);
      lent[b].installed         = 1'b1;
      line_holds[lent[b].line]  = lent[b].target;
      line_dirty[lent[b].line]  = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  int last_fetch_id;
  near_addr_t last_fetch_home;
  int fetches;

  task automatic cycle();
    @(posedge clk);
    cycle_count++;
    #1;
    model_edge();
    drive();
    ev_inst       = 1'b0;
    ev_rd_take    = 1'b0;
    ev_rd_done    = 1'b0;
    ev_dirty      = 1'b0;
    ev_done_entry = -1;
    #7;
    if (!rst_n) return;
    // every cycle: data misses never take a line entry
    check(!free_ok[0] || (free_id[0] < FIRST_LINE), "o_free_id[0] below the line entries");
    check(!free_ok[1] || (free_id[1] < FIRST_LINE), "o_free_id[1] below the line entries");
    check(!line_free_ok || (line_free_id >= FIRST_LINE), "o_line_free_id is a line entry");
    if (blk_fetch_valid) begin
      fetches++;
      last_fetch_id   = FIRST_LINE + int'(blk_fetch.id);
      last_fetch_home = blk_fetch.new_home;
      fetched[blk_fetch.id] = 1'b1;
      check(!blk_fetch.wb, "a tracker fetch carries no write-back");
      foreach (data_owner_set[e]) begin
        check(dut.valid_r[e] == 1'b0 || (data_owner_set[e] != lent[blk_fetch.id].old_set),
              "fetch while a data entry owns the old set");
      end
    end
    decide();
    line_free_ok_r = line_free_ok;
    line_free_id_r = int'(line_free_id);
  endtask

  task automatic run_cycles(int count);
    repeat (count) cycle();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    s0 = no_lookup();
    s1 = no_lookup();
    s2 = no_lookup();
    clear_fx();
    applied_fx = next_fx;
    applied_inst = 1'b0;
    repeat (4) cycle();
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic int add_waiter(int set, bit maint);
    int serial;
    serial               = serial_next++;
    waiter_set[serial]   = set;
    waiter_maint[serial] = maint;
    return serial;
  endfunction

  task automatic send(int kind, int set, bit maint = 1'b0);
    lookup_m lk;
    lk        = no_lookup();
    lk.kind   = kind;
    lk.set    = set;
    lk.maint  = maint;
    lk.serial = add_waiter(set, maint);
    host_q.push_back(lk);
  endtask

  // A fetch seen since the entry's last allocation counts
  task automatic wait_fetch(int id, int limit, output bit seen);
    seen = fetched[id-FIRST_LINE];
    for (int i = 0; i < limit && !seen; i++) begin
      cycle();
      if (blk_fetch_valid && (FIRST_LINE + int'(blk_fetch.id) == id)) seen = 1'b1;
    end
  endtask

  // the tag pipeline installs the entry's block
  task automatic install(int id);
    ev_inst    = 1'b1;
    ev_inst_id = id;
    cycle();
  endtask

  function automatic int owner_index(int line);
    for (int b = 0; b < LINE_ENTRIES; b++) if (lent[b].owned && lent[b].line == line) return b;
    return -1;
  endfunction

  function automatic bit entry_free(int b);
    return !dut.g_line.u_line.valid_r[b];
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  localparam int LINE_A = 8'h21;
  localparam int SET_A = 12'h121;
  localparam int SET_B = 12'h021;
  localparam int SET_C = 12'h321;

  // A line miss takes a line entry and joins it; a lookup behind it in S2
  // sees the new owner through the allocation of the same cycle, and every
  // later lookup of the line joins the same entry.
  task automatic test_alloc_join();
    int b;
    line_holds[LINE_A] = SET_B;
    send(LK_HOST, SET_A);
    send(LK_HOST, SET_C);
    send(LK_HOST, SET_A);
    run_cycles(8);
    b = owner_index(LINE_A);
    check(b >= 0, "line entry allocated");
    check(lent[b].old_set == SET_B, "old set recorded");
    check(int'(dut.u_wait.count_r[FIRST_LINE+b]) == 3, $sformatf(
          "three waiters joined the line entry, not %0d", dut.u_wait.count_r[FIRST_LINE+b]));
    check(!rp_valid, "no replay before the install");
    check(line_target[b] == SET_A, "target set shown for the install");
    check(line_free_ok && line_free_two, "three line entries stay free");
  endtask

  // The fill of a line waits while a data entry owns a set of the old set,
  // and the clean fetch then goes out with the target's home.
  task automatic test_wait_old();
    int b;
    int data_id;
    bit seen;
    line_holds[LINE_A] = SET_B;
    send(LK_DATA, SET_B);
    run_cycles(6);
    data_id = -1;
    foreach (data_owner_set[e]) data_id = e;
    check(data_id >= 0 && dut.valid_r[data_id], "data entry owns the old set");
    send(LK_HOST, SET_A);
    run_cycles(30);
    b = owner_index(LINE_A);
    check(b >= 0, "line entry allocated");
    check(fetches == 0, "no fetch while the old set is owned");
    check(!line_rd_valid, "no read slot while the old set is owned");
    ev_done_entry = data_id;
    wait_fetch(FIRST_LINE + b, 10, seen);
    check(seen, "fetch after the data owner left");
    check(!dut.valid_r[data_id], "data owner released before the fetch");
    check(last_fetch_home == expected_home(SET_A), $sformatf(
          "fetch home %p, expected %p", last_fetch_home, expected_home(SET_A)));
  endtask

  // A line written while its entry waits for the old set becomes dirty, so
  // the entry asks for the read slot instead of fetching, holds the request
  // until it is taken and goes on at the read slot's S3.
  task automatic test_dirty_read();
    int b;
    int data_id;
    bit seen;
    line_holds[LINE_A] = SET_B;
    send(LK_DATA, SET_B);
    run_cycles(6);
    data_id = -1;
    foreach (data_owner_set[e]) data_id = e;
    send(LK_HOST, SET_A);
    run_cycles(6);
    b = owner_index(LINE_A);
    check(b >= 0, "line entry allocated");
    ev_dirty    = 1'b1;
    ev_dirty_id = FIRST_LINE + b;
    run_cycles(4);
    check(!line_rd_valid && fetches == 0, "waiting for the old set");
    ev_done_entry = data_id;
    seen          = 1'b0;
    for (int i = 0; i < 10 && !seen; i++) begin
      cycle();
      seen = line_rd_valid;
    end
    check(seen, "read slot requested for a dirty line");
    check(line_rd_id == FIRST_LINE + b, "read slot id");
    check(line_rd_old_set == SET_B && line_rd_new_set == SET_A, "read slot sets");
    run_cycles(3);
    check(line_rd_valid, "request held until taken");
    ev_rd_take = 1'b1;
    cycle();
    run_cycles(2);
    check(!line_rd_valid, "one read slot per fill");
    ev_rd_done    = 1'b1;
    ev_rd_done_id = FIRST_LINE + b;
    run_cycles(4);
    check(fetches == 0, "a dirty line's fetch comes from the read slot");
    replay_enable = 1'b1;
    install(FIRST_LINE + b);
    run_cycles(20);
    check(performed.size() == 1, "waiter performed after the install");
    check(entry_free(b), "entry released");
  endtask

  // Waiters of two sets: the pass after the install performs the set that
  // was installed in arrival order and puts the other set behind, the entry
  // re-arms for the other set, fetches and installs it, and is released
  // when its list is empty.
  task automatic test_pass_two_sets();
    int b;
    bit seen;
    int expect_a[$];
    line_holds[LINE_A] = SET_B;
    send(LK_HOST, SET_A);
    send(LK_HOST, SET_C);
    send(LK_HOST, SET_A);
    send(LK_HOST, SET_C);
    expect_a = '{0, 2};
    run_cycles(6);
    b = owner_index(LINE_A);
    check(b >= 0, "line entry allocated");
    wait_fetch(FIRST_LINE + b, 10, seen);
    check(seen, "clean fetch");
    replay_enable = 1'b1;
    run_cycles(10);
    check(!rp_valid && performed.size() == 0, "no replay before the install");
    install(FIRST_LINE + b);
    for (int i = 0; i < 40 && rearms == 0; i++) cycle();
    check(performed == expect_a, $sformatf("set A performed in arrival order: %p", performed));
    check(rejoined.size() == 2 && rejoined[0] == 1 && rejoined[1] == 3,
          $sformatf("set C joined again in order: %p", rejoined));
    check(rearms == 1, "entry re-armed by the first replay after the pass");
    run_cycles(2);
    check(lent[b].target == SET_C && lent[b].old_set == SET_A, "re-armed for set C over set A");
    wait_fetch(FIRST_LINE + b, 10, seen);
    check(seen && (last_fetch_home == expected_home(SET_C)), "fetch of set C");
    install(FIRST_LINE + b);
    run_cycles(30);
    check(performed.size() == 4 && performed[2] == 1 && performed[3] == 3,
          $sformatf("set C performed in arrival order: %p", performed));
    check(entry_free(b), "entry released with its list empty");
    check(dut.u_wait.count_r[FIRST_LINE+b] == 0, "released entry has an empty list");
  endtask

  // A lookup that joins after the pass has ended is replayed, and a probe
  // entry without waiters is released after its install.
  task automatic test_next_probe();
    int b;
    bit seen;
    line_holds[LINE_A] = SET_B;
    send(LK_PROBE, SET_A);
    run_cycles(6);
    b = owner_index(LINE_A);
    check(b >= 0, "probe took a line entry");
    check(line_next_flag[b], "next flag of the probe entry");
    check(int'(dut.u_wait.count_r[FIRST_LINE+b]) == 0, "probe entry has no waiter");
    wait_fetch(FIRST_LINE + b, 10, seen);
    check(seen, "probe fetch");
    install(FIRST_LINE + b);
    run_cycles(3);
    check(entry_free(b), "probe entry released after its install");
    send(LK_PROBE, SET_C);
    send(LK_PROBE, SET_C);
    run_cycles(6);
    check(owner_index(LINE_A) >= 0, "second probe took an entry");
    check(int'(dut.u_wait.count_r[FIRST_LINE+owner_index(LINE_A)]) == 0,
          "a probe of an owned line takes nothing");
  endtask

  // Replays of an entry whose first waiter is maintenance are offered with
  // the turn flag, and are taken only in a maintenance turn.
  task automatic test_maint_turn();
    int b;
    bit seen;
    line_holds[LINE_A] = SET_B;
    send(LK_HOST, SET_A, 1'b1);
    send(LK_HOST, SET_A);
    run_cycles(6);
    b = owner_index(LINE_A);
    check(b >= 0 && line_maint_flag[b], "maintenance flag of the entry");
    wait_fetch(FIRST_LINE + b, 10, seen);
    replay_enable = 1'b1;
    install(FIRST_LINE + b);
    seen = 1'b0;
    for (int i = 0; i < 10; i++) begin
      cycle();
      if (rp_valid) seen = 1'b1;
      if (rp_valid) check(rp_turn, "offered replay carries the turn flag");
    end
    check(seen, "replay offered");
    check(performed.size() == 0, "not taken outside a turn");
    maint_turn = 1'b1;
    run_cycles(20);
    check(performed.size() == 2, "both waiters performed in turns");
    check(entry_free(b), "entry released");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc_join";
    if (!$value$plusargs("name=%s", run_name)) run_name = {"mt_line_", test_name};
    for (int l = 0; l < (1 << LINE_W); l++) begin
      line_holds[l] = -1;
      line_dirty[l] = 1'b0;
    end
    foreach (lent[b]) lent[b] = '{owned: 0, line: -1, target: 0, old_set: -1, installed: 0,
                                  maint: 0};
    serial_next    = 0;
    rearms         = 0;
    fetches        = 0;
    replay_enable  = 1'b0;
    maint_turn     = 1'b0;
    turn_violations = 0;
    ev_inst        = 1'b0;
    ev_rd_take     = 1'b0;
    ev_rd_done     = 1'b0;
    ev_dirty       = 1'b0;
    ev_done_entry  = -1;
    reset_dut();

    case (test_name)
      "alloc_join":     test_alloc_join();
      "wait_old":       test_wait_old();
      "dirty_read":     test_dirty_read();
      "pass_two_sets":  test_pass_two_sets();
      "next_probe":     test_next_probe();
      "maint_turn":     test_maint_turn();
      default:          check(1'b0, {"unknown test ", test_name});
    endcase

    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", run_name);
    $finish;
  end

endmodule
