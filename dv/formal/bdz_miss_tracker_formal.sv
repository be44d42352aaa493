// =============================================================================
// bdz_miss_tracker_formal.sv : miss tracker ownership and replay proof harness
// =============================================================================

module bdz_miss_tracker_formal
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = 4,
    parameter int NODES   = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // new lookup in the compare stage
    input logic                 i_q_valid,
    input logic [     SB_W-1:0] i_q_sb,
    input logic [SET_W_MAX-1:0] i_q_set,

    // outcome-stage choices
    input logic             i_do_alloc,
    input logic             i_do_victim,
    input logic             i_do_join,
    input logic [WAY_W-1:0] i_way,
    input logic             i_squash,
    input logic [      5:0] i_seq,
    input logic             i_mark,

    // completions
    input logic            i_done_valid,
    input logic [MT_W-1:0] i_done_id,
    input logic            i_wb_valid,
    input logic [MT_W-1:0] i_wb_id,
    input logic            i_rp_take,

    // entry pair compared, held constant
    input logic [MT_W-1:0] i_pair_a,
    input logic [MT_W-1:0] i_pair_b
);

  // ===========================================================================
  // Pipeline stages around the tracker
  // ===========================================================================

  // S1 carries a new lookup's query or a taken replay's select. S2 decides
  // on the answer and S3 presents the update.
  logic                    s1_valid_r;
  lookup_t                 s1_rp_r;
  logic                    s2_valid_r;
  logic                    s2_replay_r;
  logic [        SB_W-1:0] s2_sb_r;
  logic [   SET_W_MAX-1:0] s2_set_r;
  lookup_t                 s2_rp_r;

  logic                     q_valid;
  logic                     q_replay;
  logic [         MT_W-1:0] q_entry;
  logic [         SB_W-1:0] q_sb;
  logic [    SET_W_MAX-1:0] q_set;
  logic                     own_hit;
  logic [         MT_W-1:0] own_id;
  logic [     NUM_WAYS-1:0] owned_ways;
  mt_state_t                sel;
  logic [              1:0] free_ok;
  logic [              1:0][MT_W-1:0] free_id;
  logic                     node_ok;
  logic                     admit_ok;
  logic                     rp_valid;
  lookup_t                  rp;
  logic [      ENTRIES-1:0] row_ready;
  logic [ CH_PER_SLICE-1:0][NUM_BANKS-1:0] row_hold;
  logic                     maint_busy;

  // S3 updates, registered from the S2 decision
  logic       alloc_valid_r;
  mt_alloc_t  alloc_r;
  logic       victim_valid_r;
  mt_alloc_t  victim_r;
  logic       join_valid_r;
  logic [MT_W-1:0] join_id_r;
  wait_word_t join_word_r;
  logic       pop_valid_r;
  logic [MT_W-1:0] pop_id_r;
  logic [NODE_W-1:0] pop_node_r;
  logic       retire_valid_r;
  logic       retire_squash_r;
  logic [MT_W-1:0] retire_id_r;
  logic [3:0] victim_count_r;

  // A taken replay owns the query slot of the next cycle
  assign q_replay = s1_valid_r;
  assign q_valid  = q_replay || i_q_valid;
  assign q_entry  = s1_rp_r.rp_entry;
  assign q_sb     = q_replay ? s1_rp_r.sb : i_q_sb;
  assign q_set    = q_replay ? s1_rp_r.set : i_q_set;

  // query of the cycle before, compared with the update as the effects stage does
  logic [     SB_W-1:0] q_sb_d;
  logic [SET_W_MAX-1:0] q_set_d;

  always_ff @(posedge i_clk) begin
    q_sb_d  <= q_sb;
    q_set_d <= q_set;
  end

  bdz_miss_tracker #(
      .ENTRIES(ENTRIES),
      .NODES  (NODES)
  ) u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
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
      .i_alloc_valid        (alloc_valid_r),
      .i_alloc              (alloc_r),
      .i_victim_valid       (victim_valid_r),
      .i_victim             (victim_r),
      .i_alloc_q_set        (alloc_r.has_way && (alloc_r.set == q_set_d)),
      .i_alloc_q_sb         (alloc_r.sb == q_sb_d),
      .i_victim_q_set       (victim_r.has_way && (victim_r.set == q_set_d)),
      .i_victim_q_sb        (victim_r.sb == q_sb_d),
      .i_merge_valid        (1'b0),
      .i_merge_id           ('0),
      .i_merge_mask         ('0),
      .i_join_valid         (join_valid_r),
      .i_join_id            (join_id_r),
      .i_join_word          (join_word_r),
      .i_pop_valid          (pop_valid_r),
      .i_pop_id             (pop_id_r),
      .i_pop_node           (pop_node_r),
      .i_pop_maint          (1'b0),
      .i_retire_valid       (retire_valid_r),
      .i_retire_squash      (retire_squash_r),
      .i_retire_turn        (1'b0),
      .i_retire_id          (retire_id_r),
      .i_fix_done_valid     (1'b0),
      .i_fix_done_id        ('0),
      .i_mt_done_valid      ({1'b0, i_done_valid}),
      .i_mt_done            ({{$bits(mt_done_t){1'b0}}, i_done_id, SECTOR_IDX_W'(0), 1'b0}),
      .i_evict_readout_valid(1'b0),
      .i_evict_readout_entry('0),
      .i_evict_wb_valid     (i_wb_valid),
      .i_evict_wb_entry     (i_wb_id),
      .i_pf_drop_valid      (1'b0),
      .i_pf_drop            ('0),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (i_rp_take),
      .o_row_ready          (row_ready),
      .o_row_hold           (row_hold),
      .i_maint_mark         (1'b0),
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
  // Properties
  // ===========================================================================

  bdz_miss_tracker_props #(
      .ENTRIES(ENTRIES)
  ) u_props (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .valid_r              (u_dut.valid_r),
      .sb_r                 (u_dut.sb_r),
      .set_r                (u_dut.set_r),
      .way_r                (u_dut.way_r),
      .has_way_r            (u_dut.has_way_r),
      .i_alloc_valid        (alloc_valid_r),
      .i_alloc              (alloc_r),
      .i_victim_valid       (victim_valid_r),
      .i_victim             (victim_r),
      .i_merge_valid        (1'b0),
      .i_merge_id           ('0),
      .i_merge_mask         ('0),
      .i_join_valid         (join_valid_r),
      .i_join_id            (join_id_r),
      .i_join_word          (join_word_r),
      .i_pop_valid          (pop_valid_r),
      .i_pop_id             (pop_id_r),
      .i_fix_done_valid     (1'b0),
      .i_fix_done_id        ('0),
      .i_mt_done_valid      ({1'b0, i_done_valid}),
      .i_mt_done            ({{$bits(mt_done_t){1'b0}}, i_done_id, SECTOR_IDX_W'(0), 1'b0}),
      .i_pf_drop_valid      (1'b0),
      .i_pf_drop            ('0),
      .i_evict_readout_valid(1'b0),
      .i_evict_readout_entry('0),
      .i_evict_wb_valid     (i_wb_valid),
      .i_evict_wb_entry     (i_wb_id),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (i_rp_take),
      .i_mark               (i_mark),
      .i_pair_a             (i_pair_a),
      .i_pair_b             (i_pair_b)
  );

  // ===========================================================================
  // Outcome stage
  // ===========================================================================

  logic       s2_new;
  logic       s2_pass;
  logic       alloc_ok;
  logic       victim_ok;
  logic       join_ok;
  mt_alloc_t  alloc_next;
  mt_alloc_t  victim_next;
  wait_word_t word_next;

  assign s2_new    = s2_valid_r && !s2_replay_r;
  assign alloc_ok  = s2_new && !own_hit && free_ok[0] && !owned_ways[i_way] && i_do_alloc;
  assign victim_ok = alloc_ok && free_ok[1] && i_do_victim;
  assign join_ok   = s2_new && own_hit && node_ok && i_do_join;

  // A waiter passes only as the head of its done entry
  assign s2_pass = s2_valid_r && s2_replay_r && sel.valid && sel.done && !sel.fixup &&
                   !sel.list_empty && (sel.head == s2_rp_r.node) && !i_squash;

  always_comb begin
    alloc_next         = '0;
    alloc_next.id      = free_id[0];
    alloc_next.kind    = MT_FILL;
    alloc_next.sb      = s2_sb_r;
    alloc_next.set     = s2_set_r;
    alloc_next.way     = i_way;
    alloc_next.has_way = 1'b1;
    alloc_next.pending = SECTORS'(1);
    alloc_next.row_ok  = 1'b1;

    // Victims are superblocks that no entry owns, which the tags guarantee.
    // Each gets a number of its own above the range of the queries.
    victim_next         = '0;
    victim_next.id      = free_id[1];
    victim_next.kind    = MT_VICTIM;
    victim_next.sb      = {1'b1, (SB_W - 5)'(0), victim_count_r};
    victim_next.wb_wait = 1'b1;
    victim_next.row_ok  = 1'b1;

    word_next                = '0;
    word_next.req.req.saddr  = {s2_sb_r, SECTOR_IDX_W'(0)};
    word_next.req.req.rslot  = RSLOT_W'(i_seq);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r      <= 1'b0;
      s2_valid_r      <= 1'b0;
      alloc_valid_r   <= 1'b0;
      victim_valid_r  <= 1'b0;
      join_valid_r    <= 1'b0;
      pop_valid_r     <= 1'b0;
      retire_valid_r  <= 1'b0;
      victim_count_r  <= '0;
    end else begin
      s1_valid_r     <= i_rp_take && rp_valid;
      s2_valid_r     <= q_valid;
      alloc_valid_r  <= alloc_ok;
      victim_valid_r <= victim_ok;
      join_valid_r   <= join_ok;
      pop_valid_r    <= s2_pass;
      retire_valid_r <= s2_valid_r && s2_replay_r;
      if (victim_ok) victim_count_r <= victim_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_rp_r         <= rp;
    s2_replay_r     <= q_replay;
    s2_sb_r         <= q_sb;
    s2_set_r        <= q_set;
    s2_rp_r         <= s1_rp_r;
    alloc_r         <= alloc_next;
    victim_r        <= victim_next;
    join_id_r       <= own_id;
    join_word_r     <= word_next;
    pop_id_r        <= s2_rp_r.rp_entry;
    pop_node_r      <= s2_rp_r.node;
    retire_squash_r <= !s2_pass;
    retire_id_r     <= s2_rp_r.rp_entry;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic             past_valid = 1'b0;
  logic [ENTRIES-1:0] owes_done_r;
  logic [ENTRIES-1:0] owes_wb_r;
  logic [       63:0] seq_used_r;

  logic [MT_W-1:0] pair_a_r;
  logic [MT_W-1:0] pair_b_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    pair_a_r   <= i_pair_a;
    pair_b_r   <= i_pair_b;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owes_done_r <= '0;
      owes_wb_r   <= '0;
      seq_used_r  <= '0;
    end else begin
      if (i_done_valid) owes_done_r[i_done_id] <= 1'b0;
      if (i_wb_valid) owes_wb_r[i_wb_id] <= 1'b0;
      if (alloc_valid_r) owes_done_r[alloc_r.id] <= 1'b1;
      if (victim_valid_r) owes_wb_r[victim_r.id] <= 1'b1;
      if (join_ok) seq_used_r[i_seq] <= 1'b1;
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume ((i_pair_a == pair_a_r) && (i_pair_b == pair_b_r));
    end

    // queries over a few superblocks of two sets, each in the set it maps to
    assume (i_q_sb[SB_W-1:2] == '0);
    assume (i_q_set == SET_W_MAX'(i_q_sb[0]));

    // completions name only work that is owed
    assume (!i_done_valid || ((i_done_id < MT_W'(ENTRIES)) && owes_done_r[i_done_id]));
    assume (!i_wb_valid || ((i_wb_id < MT_W'(ENTRIES)) && owes_wb_r[i_wb_id]));
    assume ((i_pair_a < MT_W'(ENTRIES)) && (i_pair_b < MT_W'(ENTRIES)));

    // every joined word is distinct
    assume (!join_ok || !seq_used_r[i_seq]);
  end

  // ===========================================================================
  // Allocated entries
  // ===========================================================================

  // The tracker writes the allocated entries through one-hot vectors that it
  // keeps in registers. This harness never re-arms an entry.
  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (!alloc_valid_r || (u_dut.alloc_vec == (ENTRIES'(1) << alloc_r.id)));
      assert (!victim_valid_r || (u_dut.victim_vec == (ENTRIES'(1) << victim_r.id)));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      cover (u_props.b_emit && (u_props.a_emits_r != '0));
      cover (u_props.b_done_r);
      cover (u_props.released != '0);
      cover (alloc_valid_r && victim_valid_r);
    end
  end

endmodule
