// =============================================================================
// bdz_miss_tracker_line_formal.sv : line owner proof harness of the tracker
// =============================================================================

module bdz_miss_tracker_line_formal
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES        = 6,
    parameter int NODES          = 6,
    parameter int LINES          = 2,
    parameter int NUM_SETS       = 4096,
    parameter int TAG_CACHE_SETS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // new lookup in the compare stage: set choice and superblock choice
    input logic       i_q_valid,
    input logic [1:0] i_q_pick,
    input logic       i_q_half,
    input logic       i_probe,

    // outcome-stage choices
    input logic       i_do_alloc,
    input logic       i_do_join,
    input logic       i_squash,
    input logic [5:0] i_seq,
    input logic       i_line_dirty,

    // completions and tag-pipeline events
    input logic            i_done_valid,
    input logic [MT_W-1:0] i_done_id,
    input logic            i_rp_take,
    input logic            i_inst_valid,
    input logic [     1:0] i_inst_pick,
    input logic            i_rd_take,
    input logic            i_rd_done,
    input logic            i_dirty_valid,
    input logic [     1:0] i_dirty_pick
);

  localparam int LINE_W = $clog2(TAG_CACHE_SETS);
  localparam int BASE = ENTRIES - LINES;

  // Sets 0, 256 and 512 share line 0, and set 1 has line 1. A superblock
  // is {pick, half}, so its set follows from it.
  function automatic logic [SET_W_MAX-1:0] set_of_pick(input logic [1:0] pick);
    case (pick)
      2'd0:    return SET_W_MAX'(0);
      2'd1:    return SET_W_MAX'(256);
      2'd2:    return SET_W_MAX'(512);
      default: return SET_W_MAX'(1);
    endcase
  endfunction

  function automatic logic line_of_pick(input logic [1:0] pick);
    return pick == 2'd3;
  endfunction

  function automatic logic [1:0] pick_of_sb(input logic [SB_W-1:0] sb);
    return sb[2:1];
  endfunction

  // ===========================================================================
  // Pipeline stages around the tracker
  // ===========================================================================

  logic                 s1_valid_r;
  logic                 s1_replay_r;
  logic                 s1_probe_r;
  lookup_t              s1_rp_r;
  logic [     SB_W-1:0] s1_sb_r;
  logic                 s2_valid_r;
  logic                 s2_replay_r;
  logic                 s2_probe_r;
  lookup_t              s2_rp_r;
  logic [     SB_W-1:0] s2_sb_r;

  logic                 q_valid;
  logic [     SB_W-1:0] q_sb;
  logic [SET_W_MAX-1:0] q_set;
  logic [     SB_W-1:0] q_sb_d;
  logic [SET_W_MAX-1:0] q_set_d;

  // a taken replay owns the query slot of the next cycle
  assign q_valid = s1_valid_r;
  assign q_sb    = s1_sb_r;
  assign q_set   = set_of_pick(pick_of_sb(s1_sb_r));

  always_ff @(posedge i_clk) begin
    q_sb_d  <= q_sb;
    q_set_d <= q_set;
  end

  logic                                       own_hit;
  logic        [        MT_W-1:0]             own_id;
  logic        [    NUM_WAYS-1:0]             owned_ways;
  mt_state_t                                  sel;
  logic        [             1:0]             free_ok;
  logic        [             1:0][  MT_W-1:0] free_id;
  logic                                       node_ok;
  logic                                       admit_ok;
  logic                                       rp_valid;
  lookup_t                                    rp;
  logic        [     ENTRIES-1:0]             row_ready;
  logic        [CH_PER_SLICE-1:0][NUM_BANKS-1:0] row_hold;
  logic                                       maint_busy;
  logic                                       line_own_hit;
  logic        [        MT_W-1:0]             line_own_id;
  logic                                       line_own_rearm;
  logic                                       line_free_ok;
  logic        [        MT_W-1:0]             line_free_id;
  logic                                       line_free_two;
  logic                                       line_rd_valid;
  logic        [        MT_W-1:0]             line_rd_id;
  logic        [   SET_W_MAX-1:0]             line_rd_old_set;
  logic        [   SET_W_MAX-1:0]             line_rd_new_set;
  logic                                       blk_fetch_valid;
  blk_fetch_t                                 blk_fetch;
  logic        [       LINES-1:0][SET_W_MAX-1:0] line_target;
  logic        [       LINES-1:0]             line_next_flag;
  logic        [       LINES-1:0]             line_maint_flag;
  logic                                       rp_turn;

  // S3 updates, registered from the S2 decision
  logic                                       alloc_valid_r;
  mt_alloc_t                                  alloc_r;
  logic                                       line_alloc_valid_r;
  line_alloc_t                                line_alloc_r;
  logic                                       join_valid_r;
  logic        [        MT_W-1:0]             join_id_r;
  wait_word_t                                 join_word_r;
  logic                                       pop_valid_r;
  logic        [        MT_W-1:0]             pop_id_r;
  logic        [      NODE_W-1:0]             pop_node_r;
  logic                                       retire_valid_r;
  logic                                       retire_squash_r;
  logic        [        MT_W-1:0]             retire_id_r;
  logic                                       inst_valid;
  logic        [        MT_W-1:0]             inst_id;
  logic                                       rd_done_valid;
  logic        [        MT_W-1:0]             rd_done_id;
  logic        [        MT_W-1:0]             dirty_id;

  bdz_miss_tracker #(
      .ENTRIES       (ENTRIES),
      .NODES         (NODES),
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .LINES         (LINES)
  ) u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_q_valid            (q_valid),
      .i_q_hint             (1'b0),
      .i_q_replay           (s1_replay_r),
      .i_q_entry            (s1_rp_r.rp_entry),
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
      .i_victim_valid       (1'b0),
      .i_victim             ('0),
      .i_alloc_q_set        (alloc_r.has_way && (alloc_r.set == q_set_d)),
      .i_alloc_q_sb         (alloc_r.sb == q_sb_d),
      .i_victim_q_set       (1'b0),
      .i_victim_q_sb        (1'b0),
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
      .i_evict_wb_valid     (1'b0),
      .i_evict_wb_entry     ('0),
      .i_pf_drop_valid      (1'b0),
      .i_pf_drop            ('0),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (i_rp_take),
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
      .i_line_alloc_valid   (line_alloc_valid_r),
      .i_line_alloc         (line_alloc_r),
      .i_line_dirty_valid   (i_dirty_valid),
      .i_line_dirty_id      (dirty_id),
      .o_line_rd_valid      (line_rd_valid),
      .o_line_rd_id         (line_rd_id),
      .o_line_rd_old_set    (line_rd_old_set),
      .o_line_rd_new_set    (line_rd_new_set),
      .i_line_rd_take       (i_rd_take),
      .i_line_rd_done_valid (rd_done_valid),
      .i_line_rd_done_id    (rd_done_id),
      .o_blk_fetch_valid    (blk_fetch_valid),
      .o_blk_fetch          (blk_fetch),
      .o_line_target        (line_target),
      .o_line_next_flag     (line_next_flag),
      .o_line_maint_flag    (line_maint_flag),
      .i_line_inst_valid    (inst_valid),
      .i_line_inst_id       (inst_id),
      .o_rp_turn            (rp_turn)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  bdz_miss_tracker_line_props #(
      .ENTRIES(ENTRIES),
      .LINES  (LINES),
      .LINE_W (LINE_W)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .valid_r     (u_dut.g_line.u_line.valid_r),
      .step_r      (u_dut.g_line.u_line.step_r),
      .line_r      (u_dut.g_line.u_line.line_r),
      .old_valid_r (u_dut.g_line.u_line.old_valid_r),
      .old_set_r   (u_dut.g_line.u_line.old_set_r),
      .join_vec    (u_dut.g_line.u_line.join_vec),
      .pop_vec     (u_dut.g_line.u_line.pop_vec),
      .i_tail_all  (u_dut.g_line.u_line.i_tail_all),
      .i_data_valid(u_dut.valid_r),
      .i_data_set  (u_dut.set_r),
      .i_inst_valid(inst_valid),
      .i_inst_id   (inst_id)
  );

  // ===========================================================================
  // Tag cache and line entries as the tag pipeline sees them
  // ===========================================================================

  // set pick held by each valid line
  logic [1:0][1:0]       holds_r;
  logic [1:0]            holds_ok_r;
  logic [1:0]            line_alloc_pick_r;
  logic [LINES-1:0][1:0] target_pick_r;
  logic [LINES-1:0]      fetched_r;
  logic [LINES-1:0]      taken_r;
  logic [ENTRIES-1:0]    owes_done_r;

  assign inst_valid    = i_inst_valid && fetched_r[i_inst_pick[0]] && (LINES > int'(i_inst_pick));
  assign inst_id       = MT_W'(BASE) + MT_W'(i_inst_pick);
  assign rd_done_valid = i_rd_done && (taken_r != '0);
  assign rd_done_id    = MT_W'(BASE) + MT_W'(taken_r[1]);
  assign dirty_id      = MT_W'(BASE) + MT_W'(i_dirty_pick[0]);

  // ===========================================================================
  // Outcome stage
  // ===========================================================================

  logic        s2_new;
  logic [1:0]  s2_pick;
  logic        s2_line;
  logic        s2_line_holds;
  logic        s2_pass;
  logic        s2_rp_line;
  logic        line_alloc_ok;
  logic        probe_ok;
  logic        data_alloc_ok;
  logic        join_line_ok;
  logic        join_data_ok;
  logic        rp_perform;
  logic        rp_rearm;
  logic        rp_rejoin;
  line_alloc_t line_alloc_next;
  mt_alloc_t   alloc_next;
  wait_word_t  word_next;

  assign s2_new        = s2_valid_r && !s2_replay_r;
  assign s2_pick       = pick_of_sb(s2_sb_r);
  assign s2_line       = line_of_pick(s2_pick);
  assign s2_line_holds = holds_ok_r[s2_line] && (holds_r[s2_line] == s2_pick);

  assign join_line_ok  = s2_new && !s2_probe_r && line_own_hit && node_ok && i_do_join;
  assign line_alloc_ok = s2_new && !s2_probe_r && !line_own_hit && !s2_line_holds && line_free_ok
      && node_ok && i_do_alloc;
  assign probe_ok      = s2_new && s2_probe_r && !line_own_hit && !s2_line_holds && line_free_two;
  assign join_data_ok  = s2_new && !s2_probe_r && !line_own_hit && s2_line_holds && own_hit
      && node_ok && i_do_join;
  assign data_alloc_ok = s2_new && !s2_probe_r && !line_own_hit && s2_line_holds && !own_hit
      && free_ok[0] && i_do_alloc;

  // A waiter passes only as the head of its done entry
  assign s2_pass = s2_valid_r && s2_replay_r && sel.valid && sel.done && !sel.fixup &&
                   !sel.list_empty && (sel.head == s2_rp_r.node) && !i_squash;
  assign s2_rp_line = s2_rp_r.rp_entry >= MT_W'(BASE);
  assign rp_perform = s2_pass && (!s2_rp_line || s2_line_holds);
  assign rp_rearm   = s2_pass && s2_rp_line && !s2_line_holds && line_own_rearm;
  assign rp_rejoin  = s2_pass && s2_rp_line && !s2_line_holds && !line_own_rearm;

  always_comb begin
    line_alloc_next           = '0;
    line_alloc_next.id        = rp_rearm ? s2_rp_r.rp_entry : line_free_id;
    line_alloc_next.rearm     = rp_rearm;
    line_alloc_next.set       = set_of_pick(s2_pick);
    line_alloc_next.old_valid = holds_ok_r[s2_line];
    line_alloc_next.old_set   = set_of_pick(holds_r[s2_line]);
    line_alloc_next.dirty     = i_line_dirty;
    line_alloc_next.next      = probe_ok;

    alloc_next         = '0;
    alloc_next.id      = free_id[0];
    alloc_next.kind    = MT_FILL;
    alloc_next.sb      = s2_sb_r;
    alloc_next.set     = set_of_pick(s2_pick);
    alloc_next.has_way = 1'b1;
    alloc_next.pending = SECTORS'(1);
    alloc_next.row_ok  = 1'b1;

    word_next               = '0;
    word_next.req.req.saddr = {s2_sb_r, SECTOR_IDX_W'(0)};
    word_next.req.req.rslot = RSLOT_W'(i_seq);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r         <= 1'b0;
      s2_valid_r         <= 1'b0;
      alloc_valid_r      <= 1'b0;
      line_alloc_valid_r <= 1'b0;
      join_valid_r       <= 1'b0;
      pop_valid_r        <= 1'b0;
      retire_valid_r     <= 1'b0;
    end else begin
      s1_valid_r         <= (i_rp_take && rp_valid) || i_q_valid;
      s2_valid_r         <= s1_valid_r;
      alloc_valid_r      <= data_alloc_ok;
      line_alloc_valid_r <= line_alloc_ok || probe_ok || rp_rearm;
      join_valid_r       <= join_line_ok || join_data_ok || line_alloc_ok || rp_rejoin;
      pop_valid_r        <= rp_perform || rp_rejoin;
      retire_valid_r     <= s2_valid_r && s2_replay_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_replay_r     <= i_rp_take && rp_valid;
    s1_probe_r      <= !(i_rp_take && rp_valid) && i_probe;
    s1_rp_r         <= rp;
    s1_sb_r         <= (i_rp_take && rp_valid) ? rp.sb : SB_W'({i_q_pick, i_q_half});
    s2_replay_r     <= s1_replay_r;
    s2_probe_r      <= s1_probe_r;
    s2_rp_r         <= s1_rp_r;
    s2_sb_r         <= s1_sb_r;
    alloc_r         <= alloc_next;
    line_alloc_r    <= line_alloc_next;
    join_id_r       <= rp_rejoin ? s2_rp_r.rp_entry : (line_alloc_ok ? line_free_id
                                                                     : (join_line_ok ? line_own_id
                                                                                     : own_id));
    join_word_r     <= word_next;
    line_alloc_pick_r <= s2_pick;
    pop_id_r        <= s2_rp_r.rp_entry;
    pop_node_r      <= s2_rp_r.node;
    retire_squash_r <= !(rp_perform || rp_rejoin);
    retire_id_r     <= s2_rp_r.rp_entry;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic past_valid = 1'b0;
  logic [63:0] seq_used_r;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r     <= '0;
      holds_ok_r  <= 2'b01;
      fetched_r   <= '0;
      taken_r     <= '0;
      owes_done_r <= '0;
      seq_used_r  <= '0;
    end else begin
      if (i_done_valid) owes_done_r[i_done_id] <= 1'b0;
      if (alloc_valid_r) owes_done_r[alloc_r.id] <= 1'b1;
      if (line_alloc_valid_r) begin
        fetched_r[line_alloc_r.id[0]]     <= 1'b0;
        target_pick_r[line_alloc_r.id[0]] <= line_alloc_pick_r;
      end
      if (blk_fetch_valid) fetched_r[blk_fetch.id[0]] <= 1'b1;
      if (i_rd_take && line_rd_valid) taken_r[line_rd_id[0]] <= 1'b1;
      if (rd_done_valid) begin
        taken_r[rd_done_id[0]]   <= 1'b0;
        fetched_r[rd_done_id[0]] <= 1'b1;
      end
      if (inst_valid) begin
        fetched_r[inst_id[0]] <= 1'b0;
        holds_r[line_of_pick(target_pick_r[inst_id[0]])]    <= target_pick_r[inst_id[0]];
        holds_ok_r[line_of_pick(target_pick_r[inst_id[0]])] <= 1'b1;
      end
      if (join_line_ok || join_data_ok || line_alloc_ok) seq_used_r[i_seq] <= 1'b1;
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end

    // completions name only work that is owed, and one read slot is open
    assume (!i_done_valid || ((i_done_id < MT_W'(BASE)) && owes_done_r[i_done_id]));
    assume (!i_rd_take || line_rd_valid);
    assume (!i_rd_take || (taken_r == '0));
    assume ($countones(taken_r) <= 1);
    assume (!i_inst_valid || (int'(i_inst_pick) < LINES));
    assume (!i_dirty_valid || (int'(i_dirty_pick) < LINES));
    assume (!i_dirty_valid || u_dut.g_line.u_line.valid_r[i_dirty_pick[0]]);

    // every new joined word is distinct, and a new lookup does not meet a replay
    assume (!(join_line_ok || join_data_ok || line_alloc_ok) || !seq_used_r[i_seq]);
    assume (!(i_q_valid && i_rp_take && rp_valid));
  end

  // ===========================================================================
  // Order within each set
  // ===========================================================================

  // Every node listed by a line entry carries its set pick and its age
  // against the other listed nodes. A waiter put back keeps its node, and so
  // its age. A waiter is performed on its line only while no older waiter of
  // its set is listed in the same entry.
  logic [        1:0]            join_pick_r;
  logic [  NODES-1:0]            node_line_r;
  logic [  NODES-1:0]            node_entry_r;
  logic [  NODES-1:0][      1:0] node_pick_r;
  logic [  NODES-1:0][NODES-1:0] older_r;
  logic                          line_join;
  logic                          line_perform;
  logic [ NODE_W-1:0]            new_node;
  logic                          set_in_order;

  always_ff @(posedge i_clk) join_pick_r <= s2_pick;

  assign new_node     = u_dut.u_wait.node_id_r;
  assign line_join    = join_valid_r && (join_id_r >= MT_W'(BASE))
      && !(pop_valid_r && (pop_id_r == join_id_r));
  assign line_perform = pop_valid_r && (pop_id_r >= MT_W'(BASE))
      && !(join_valid_r && (join_id_r == pop_id_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_line_r <= '0;
    end else begin
      if (line_perform) node_line_r[pop_node_r] <= 1'b0;
      if (line_join) begin
        node_line_r[new_node]  <= 1'b1;
        node_entry_r[new_node] <= join_id_r[0];
        node_pick_r[new_node]  <= join_pick_r;
        for (int n = 0; n < NODES; n++) begin
          older_r[n][new_node] <= node_line_r[n] && !(line_perform && (pop_node_r == NODE_W'(n)));
          older_r[new_node][n] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    set_in_order = 1'b1;
    for (int n = 0; n < NODES; n++) begin
      if (line_perform && node_line_r[n] && (pop_node_r != NODE_W'(n))
          && (node_entry_r[n] == pop_id_r[0]) && (node_pick_r[n] == node_pick_r[pop_node_r])
          && older_r[n][pop_node_r]) begin
        set_in_order = 1'b0;
      end
    end
  end

  // The node ages make each step slower still, so this check has a task of
  // its own.
`ifdef LINE_SET_ORDER
  always_comb begin
    if (past_valid && i_rst_n) assert (set_in_order);
  end
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      cover (inst_valid);
      cover (rp_rejoin);
      cover (rp_rejoin && !node_ok);
      cover ((u_props.rejoin_vec & u_props.late_r) != '0);
      cover (rp_rearm);
      cover (u_props.left_wait != '0 && (u_dut.valid_r != '0));
      cover ((u_props.waiting_q & u_props.old_owned) != '0);
    end
  end

endmodule
