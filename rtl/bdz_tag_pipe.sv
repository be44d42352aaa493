// =============================================================================
// bdz_tag_pipe.sv : four-stage tag lookup, outcome and effects
// =============================================================================

module bdz_tag_pipe
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int SLICE_ID       = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // the prefetch threshold is read by the prefetcher
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // admission
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  lreq_t                     i_req,
    output logic   [CH_PER_SLICE-1:0] o_chq_unused,
    output logic                      o_farq_unused,
    output logic                      o_wdone_valid,
    output wdone_t                    o_wdone,
    output logic                      o_drop_valid,
    output logic   [     WSLOT_W-1:0] o_drop_wslot,
    output logic                      o_init_done,

    // data side
    output logic          o_chq_valid,
    output chq_t          o_chq,
    output logic    [1:0] o_farq_valid,
    output farq_t   [1:0] o_farq,
    input  logic          i_farq_pf_space,
    output logic          o_rowwr_valid,
    output rowwr_t        o_rowwr,
    output logic          o_evict_valid,
    output evict_t        o_evict,
    output logic          o_errrsp_valid,
    output errrsp_t       o_errrsp,
    input  logic          i_evict_credit,
    input  logic          i_rowwr_credit,

    // maintenance and way power
    input  logic                      i_maint_valid,
    output logic                      o_maint_ready,
    input  maint_req_t                i_maint,
    output logic                      o_maint_busy,
    input  logic       [NUM_WAYS-1:0] i_way_lookup_en,
    input  logic       [NUM_WAYS-1:0] i_way_alloc_en,
    input  logic       [NUM_WAYS-1:0] i_way_inst_en,
    input  logic                      i_tag_inj_valid,
    input  logic                      i_tag_inj_double,
    output logic                      o_tag_inj_done,

    // miss tracker
    output logic                                 o_q_valid,
    output logic                                 o_q_hint,
    output logic                                 o_q_replay,
    output logic       [     MT_W-1:0]           o_q_entry,
    output logic                                 o_q_by_way,
    output logic       [     SB_W-1:0]           o_q_sb,
    output logic       [SET_W_MAX-1:0]           o_q_set,
    output logic       [    WAY_W-1:0]           o_q_way,
    input  logic                                 i_own_hit,
    input  logic       [     MT_W-1:0]           i_own_id,
    input  logic       [ NUM_WAYS-1:0]           i_owned_ways,
    // the set and way of the entry are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mt_state_t                            i_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [          1:0]           i_free_ok,
    input  logic       [          1:0][MT_W-1:0] i_free_id,
    input  logic                                 i_free_three,
    input  logic                                 i_node_ok,
    input  logic                                 i_node_spare,
    input  logic                                 i_admit_ok,
    output logic                                 o_alloc_valid,
    output mt_alloc_t                            o_alloc,
    output logic                                 o_victim_valid,
    output mt_alloc_t                            o_victim,
    output logic                                 o_alloc_s2_set,
    output logic                                 o_alloc_s2_sb,
    output logic                                 o_victim_s2_set,
    output logic                                 o_victim_s2_sb,
    output logic                                 o_merge_valid,
    output logic       [     MT_W-1:0]           o_merge_id,
    output logic       [  SECTORS-1:0]           o_merge_mask,
    output logic                                 o_join_valid,
    output logic       [     MT_W-1:0]           o_join_id,
    output wait_word_t                           o_join_word,
    output logic                                 o_pop_valid,
    output logic       [     MT_W-1:0]           o_pop_id,
    output logic       [   NODE_W-1:0]           o_pop_node,
    output logic                                 o_pop_maint,
    output logic                                 o_retire_valid,
    output logic                                 o_retire_squash,
    output logic                                 o_retire_turn,
    output logic       [     MT_W-1:0]           o_retire_id,
    output logic                                 o_fix_done_valid,
    output logic       [     MT_W-1:0]           o_fix_done_id,
    input  logic                                 i_rp_valid,
    input  lookup_t                              i_rp,
    input  logic                                 i_rp_turn,
    output logic                                 o_rp_take,

    // line owners in the miss tracker; the tag-cache inputs are used only
    // in a build with DRAM tags
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                          i_line_own_hit,
    input  logic        [        MT_W-1:0]                i_line_own_id,
    input  logic                                          i_line_own_rearm,
    input  logic                                          i_line_free_ok,
    input  logic        [        MT_W-1:0]                i_line_free_id,
    input  logic                                          i_line_free_two,
    output logic                                          o_line_alloc_valid,
    output line_alloc_t                                   o_line_alloc,
    output logic                                          o_line_dirty_valid,
    output logic        [        MT_W-1:0]                o_line_dirty_id,
    input  logic                                          i_line_rd_valid,
    input  logic        [        MT_W-1:0]                i_line_rd_id,
    input  logic        [   SET_W_MAX-1:0]                i_line_rd_old_set,
    input  logic        [   SET_W_MAX-1:0]                i_line_rd_new_set,
    output logic                                          o_line_rd_take,
    output logic                                          o_line_rd_done_valid,
    output logic        [        MT_W-1:0]                o_line_rd_done_id,
    input  logic        [LINE_ENTRIES-1:0][SET_W_MAX-1:0] i_line_target,
    input  logic        [LINE_ENTRIES-1:0]                i_line_next_flag,
    input  logic        [LINE_ENTRIES-1:0]                i_line_maint_flag,
    output logic                                          o_line_inst_valid,
    output logic        [        MT_W-1:0]                o_line_inst_id,

    // tag blocks to and from the data side
    output logic                         o_blk_fetch_valid,
    output blk_fetch_t                   o_blk_fetch,
    output logic       [SECTOR_BITS-1:0] o_blk_wb_data,
    input  logic                         i_blk_ret_valid,
    input  blk_ret_t                     i_blk_ret,
    input  logic       [SECTOR_BITS-1:0] i_blk_ret_data,
    output logic                         o_blk_ret_ready,
    input  logic                         i_home_init_done,

    // next-line fetch
    input  logic                 i_probe_valid,
    input  logic [SET_W_MAX-1:0] i_probe_set,
    output logic                 o_probe_ready,
    output logic                 o_ln_alloc_valid,
    output logic [     SB_W-1:0] o_ln_alloc_sb,
    output logic                 o_ln_use,
    output logic                 o_ln_waste,
    /* verilator lint_on UNUSEDSIGNAL */

    // power-down exit of a line's home channel
    output logic o_home_wake_valid,
    output logic o_home_wake_ch,

    // allocation filter
    output logic            o_touch_rd_valid,
    output logic [SB_W-1:0] o_touch_rd_sb,
    input  logic            i_touched,
    input  logic            i_touch_stall,
    input  logic            i_touch_stall_nxt,
    output logic            o_touch_upd_valid,
    output logic [SB_W-1:0] o_touch_upd_sb,

    // prefetcher
    output logic                                     o_pf_q_valid,
    output logic     [     SADDR_W-1:0]              o_pf_q_saddr,
    output logic     [    NUM_WAYS-1:0]              o_pf_q_hit,
    output logic     [    NUM_WAYS-1:0][SECTORS-1:0] o_pf_q_present,
    input  logic                                     i_pf_cand_valid,
    input  logic     [SECTOR_IDX_W-1:0]              i_pf_cand_sector,
    input  logic                                     i_pf_allow,
    input  logic                                     i_probe_hit,
    output logic                                     o_pf_access,
    output logic                                     o_pf_ok,
    output logic                                     o_pf_issue,
    output logic                                     o_pf_drop_valid,
    output mt_done_t                                 o_pf_drop,

    // events
    output slice_event_t o_event,
    output err_event_t   o_err_event
);

  localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS;
  localparam int LINES = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS;
  localparam int LINE_W = $clog2(LINES);
  localparam int TAG_W = 32 - LINE_W;
  localparam int DATA_BITS = TAG_W + 1 + 2 * SECTORS;
  localparam int RAM_W = DATA_BITS + CHECK_W;
  localparam int PLRU_DEPTH = LINES / PLRU_PACK;
  localparam int LINE_ID0 = MT_ENTRIES - LINE_ENTRIES;
  localparam int PLRU_ADDR_W = $clog2(PLRU_DEPTH);
  localparam int PLRU_WORD_W = PLRU_PACK * PLRU_W;

  function automatic logic [PLRU_ADDR_W-1:0] plru_addr(input logic [SET_W_MAX-1:0] set);
    return PLRU_ADDR_W'(set >> $clog2(PLRU_PACK));
  endfunction

  // ===========================================================================
  // Stage registers and effects taps
  // ===========================================================================

  logic                                    s0_valid;
  lookup_t                                 s0;
  logic       [  SET_W_MAX-1:0]            s0_set;
  logic                                    s1_valid_r;
  lookup_t                                 s1_r;
  logic       [   NUM_WAYS-1:0]            s1_en_r;
  logic                                    s2_valid_r;
  lookup_t                                 s2_r;
  logic       [   NUM_WAYS-1:0]            s2_en_r;

  // effects stage, one lookup ahead of S2
  logic                                    e_valid;
  lookup_t                                 e_lk;
  logic                                    e_tw_valid;
  logic       [  SET_W_MAX-1:0]            e_tw_set;
  logic       [      WAY_W-1:0]            e_tw_way;
  tag_entry_t                              e_tw_entry;
  logic                                    e_tw_own;
  logic                                    e_tw_own_s2;
  logic       [   NUM_WAYS-1:0]            e_tw_way_s2;
  logic                                    e_same_set_s2;
  logic                                    e_plru_we;
  logic       [PLRU_ADDR_W-1:0]            e_plru_addr;
  logic       [PLRU_WORD_W-1:0]            e_plru_data;
  logic                                    e_touch_valid;
  logic       [       SB_W-1:0]            e_touch_sb;
  logic                                    e_retry_push;
  logic                                    e_retry_retire;
  logic                                    e_retry_retire_pop;
  logic                                    e_park_push;
  logic                                    e_park_retire;

  // tag-cache slots in S0
  logic                                    inst_take;
  logic       [   NUM_WAYS-1:0][RAM_W-1:0] inst_word;
  logic       [  SET_W_MAX-1:0]            inst_set;
  line_op_e                                s0_line_op;
  line_slot_t                              s0_slot;
  line_slot_t                              s1_slot_r;
  line_slot_t                              s2_slot_r;

  // ===========================================================================
  // Tag RAMs and update buffer
  // ===========================================================================

  logic       [   NUM_WAYS-1:0][RAM_W-1:0] ram_rdata;
  logic       [   NUM_WAYS-1:0]            fwd_hit;
  tag_entry_t [   NUM_WAYS-1:0]            fwd_entry;
  logic                                    ub_stall;
  logic                                    ub_stall_nxt;
  logic                                    ub_maint_drain;
  logic                                    maint_drain;
  logic                                    init_busy;
  logic       [  SET_W_MAX-1:0]            init_set;

  bdz_tag_ubuf #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_ubuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (s0_valid && !inst_take),
      .i_rd_set     (s0_set),
      .i_rd_en      (i_way_lookup_en),
      .o_rdata      (ram_rdata),
      .i_q_set      (s1_r.set),
      .o_fwd_hit    (fwd_hit),
      .o_fwd_entry  (fwd_entry),
      .i_wr_valid   (e_tw_valid),
      .i_wr_set     (e_tw_set),
      .i_wr_way     (e_tw_way),
      .i_wr_entry   (e_tw_entry),
      .i_wr_init    ((e_lk.kind == LK_MAINT) && (e_lk.maint.op == MOP_INIT)),
      .i_wr_maint   (e_lk.kind == LK_MAINT),
      .i_maint_drain(maint_drain),
      .i_inst_valid (inst_take),
      .i_inst_set   (inst_set),
      .i_inst_en    (i_way_inst_en),
      .i_inst_word  (inst_word),
      .o_stall      (ub_stall),
      .o_stall_nxt  (ub_stall_nxt),
      .o_maint_drain(ub_maint_drain),
      .o_init_busy  (init_busy),
      .o_init_set   (init_set),
      .o_init_done  (o_init_done),
      .i_inj_arm    (i_tag_inj_valid),
      .i_inj_double (i_tag_inj_double),
      .o_inj_done   (o_tag_inj_done)
  );

  // ===========================================================================
  // Retry queue
  // ===========================================================================

  logic    retry_head_valid;
  lookup_t retry_head;
  logic    retry_issue;
  logic    retry_match;
  logic    retry_empty;
  logic    retry_empty_nxt;
  logic    retry_has_maint;
  logic    park_valid;
  lookup_t park_head;
  logic    park_issue;
  logic    park_empty;

  bdz_tag_retry u_retry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (e_retry_push),
      .i_push_lookup(e_lk),
      .o_head_valid (retry_head_valid),
      .o_head       (retry_head),
      .i_issue      (retry_issue),
      .i_retire     (e_retry_retire),
      .i_retire_pop (e_retry_retire_pop),
      .i_match_sb   (s1_r.sb),
      .o_match      (retry_match),
      .o_empty      (retry_empty),
      .o_empty_nxt  (retry_empty_nxt),
      .i_park       (e_park_push),
      .o_park_valid (park_valid),
      .o_park_head  (park_head),
      .i_park_issue (park_issue),
      .i_park_retire(e_park_retire),
      .o_park_empty (park_empty),
      .o_has_maint  (retry_has_maint)
  );

  // ===========================================================================
  // S0 arbitration and RAM read
  // ===========================================================================

  logic inst_maint;
  logic rd_maint;
  logic probe_take;
  logic line_rd_take;

  bdz_tag_arb #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (i_req_valid),
      .o_req_ready       (o_req_ready),
      .i_req             (i_req),
      .i_admit_ok        (i_admit_ok),
      .i_rp_valid        (i_rp_valid),
      .i_rp              (i_rp),
      .i_rp_turn         (i_rp_turn),
      .o_rp_take         (o_rp_take),
      .i_retry_head_valid(retry_head_valid),
      .i_retry_head      (retry_head),
      .i_retry_empty     (retry_empty),
      .i_retry_empty_nxt (retry_empty_nxt),
      .o_retry_issue     (retry_issue),
      .i_maint_valid     (i_maint_valid),
      .o_maint_ready     (o_maint_ready),
      .i_maint           (i_maint),
      .i_maint_owed      (ub_maint_drain),
      .o_maint_drain     (maint_drain),
      .i_park_valid      (park_valid),
      .i_park_head       (park_head),
      .i_park_empty      (park_empty),
      .o_park_issue      (park_issue),
      .i_inst_valid      (i_blk_ret_valid),
      .i_inst_maint      (inst_maint),
      .i_inst_set        (inst_set),
      .i_inst_id         (MT_W'(LINE_ID0) + MT_W'(i_blk_ret.id)),
      .o_inst_take       (inst_take),
      .i_line_rd_valid   (i_line_rd_valid),
      .i_line_rd_id      (i_line_rd_id),
      .i_line_rd_set     (i_line_rd_old_set),
      .i_line_rd_maint   (rd_maint),
      .o_line_rd_take    (line_rd_take),
      .i_probe_valid     (i_probe_valid),
      .i_probe_set       (i_probe_set),
      .o_probe_take      (probe_take),
      .o_line_op         (s0_line_op),
      .i_home_init_done  (i_home_init_done),
      .i_init_done       (o_init_done),
      .i_init_busy       (init_busy),
      .i_ub_stall        (ub_stall),
      .i_ub_stall_nxt    (ub_stall_nxt),
      .i_touch_stall     (i_touch_stall),
      .i_touch_stall_nxt (i_touch_stall_nxt),
      .o_valid           (s0_valid),
      .o_lk              (s0),
      .o_set             (s0_set)
  );

  // pseudo-LRU array, written by the effects stage or cleared during tag init
  logic [PLRU_WORD_W-1:0] plru_rdata;
  logic                   plru_we;
  logic [PLRU_ADDR_W-1:0] plru_waddr;
  logic [PLRU_WORD_W-1:0] plru_wdata;

  assign plru_we    = init_busy || e_plru_we;
  assign plru_waddr = init_busy ? PLRU_ADDR_W'(init_set >> $clog2(PLRU_PACK)) : e_plru_addr;
  assign plru_wdata = init_busy ? '0 : e_plru_data;

  bdz_ram_1r1w #(
      .DEPTH(PLRU_DEPTH),
      .WIDTH(PLRU_WORD_W)
  ) u_plru (
      .i_clk  (i_clk),
      .i_re   (s0_valid),
      .i_raddr(plru_addr(s0_set)),
      .o_rdata(plru_rdata),
      .i_we   (plru_we),
      .i_waddr(plru_waddr),
      .i_wdata(plru_wdata)
  );

  assign o_touch_rd_valid = s0_valid && (s0.kind == LK_REQ);
  assign o_touch_rd_sb    = s0.sb;

  // ===========================================================================
  // S1 compare
  // ===========================================================================

  tag_entry_t [   NUM_WAYS-1:0] s1_view;
  logic       [   NUM_WAYS-1:0] s1_ce;
  logic       [   NUM_WAYS-1:0] s1_ue;
  logic       [   NUM_WAYS-1:0] s1_hit;
  logic       [PLRU_WORD_W-1:0] s1_plru;

  logic       [   NUM_WAYS-1:0] s1_line_match;

  bdz_tag_compare #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_compare (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (s1_valid_r),
      .i_lk            (s1_r),
      .i_en            (s1_en_r),
      .i_rdata         (ram_rdata),
      .i_fwd_hit       (fwd_hit),
      .i_fwd_entry     (fwd_entry),
      .i_tw_valid      (e_tw_valid),
      .i_tw_set        (e_tw_set),
      .i_tw_way        (e_tw_way),
      .i_tw_entry      (e_tw_entry),
      .i_plru_rdata    (plru_rdata),
      .i_plru_ram_we   (plru_we),
      .i_plru_ram_waddr(plru_waddr),
      .i_plru_ram_wdata(plru_wdata),
      .i_plru_we       (e_plru_we),
      .i_plru_addr     (e_plru_addr),
      .i_plru_data     (e_plru_data),
      .o_view          (s1_view),
      .o_ce            (s1_ce),
      .o_ue            (s1_ue),
      .o_hit           (s1_hit),
      .o_plru          (s1_plru),
      .o_line_match    (s1_line_match),
      .o_q_hint        (o_q_hint),
      .o_pf_hit        (o_pf_q_hit),
      .o_pf_present    (o_pf_q_present)
  );

  // tracker and prefetcher queries
  // installs and line reads ask the tracker nothing
  assign o_q_valid    = s1_valid_r && !((s1_r.kind == LK_LINE) && (s1_slot_r.op != LOP_PROBE));
  assign o_q_by_way   = s1_r.by_way;
  assign o_q_sb       = s1_r.sb;
  assign o_q_set      = s1_r.set;
  assign o_q_way      = s1_r.way;
  assign o_q_replay   = s1_r.from_replay;
  assign o_q_entry    = s1_r.rp_entry;

  assign o_pf_q_valid = s1_valid_r && (s1_r.kind == LK_REQ);
  assign o_pf_q_saddr = s1_r.req.req.saddr;

  // ===========================================================================
  // Stage registers and S2 forwarding
  // ===========================================================================

  tag_entry_t  [   NUM_WAYS-1:0] view;
  logic        [   NUM_WAYS-1:0] ce;
  logic        [   NUM_WAYS-1:0] ue;
  logic        [   NUM_WAYS-1:0] hit_vec;
  logic        [PLRU_WORD_W-1:0] plru_word;
  logic        [     PLRU_W-1:0] plru_bits;
  logic        [  TAG_W_MAX-1:0] s2_tag;
  logic                          touched;
  logic                          early_hit;
  chq_t                          early_chq;
  logic                          retry_match_all;
  logic        [   NUM_WAYS-1:0] line_match;
  line_state_t                   line_state;
  logic                          line_holds;
  logic                          line_ok;

  bdz_tag_stage #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s0_valid     (s0_valid),
      .i_s0           (s0),
      .i_way_en       (i_way_lookup_en),
      .o_s1_valid     (s1_valid_r),
      .o_s1           (s1_r),
      .o_s1_en        (s1_en_r),
      .i_s1_view      (s1_view),
      .i_s1_ce        (s1_ce),
      .i_s1_ue        (s1_ue),
      .i_s1_hit       (s1_hit),
      .i_s1_plru      (s1_plru),
      .i_s1_line_match(s1_line_match),
      .o_s2_valid     (s2_valid_r),
      .o_s2           (s2_r),
      .o_s2_en        (s2_en_r),
      .i_tw_valid     (e_tw_valid),
      .i_tw_set       (e_tw_set),
      .i_tw_way       (e_tw_way),
      .i_tw_entry     (e_tw_entry),
      .i_tw_own       (e_tw_own),
      .i_tw_own_s2    (e_tw_own_s2),
      .i_tw_way_s2    (e_tw_way_s2),
      .i_same_set_s2  (e_same_set_s2),
      .i_plru_we      (e_plru_we),
      .i_plru_addr    (e_plru_addr),
      .i_plru_data    (e_plru_data),
      .i_touch_valid  (e_touch_valid),
      .i_touch_sb     (e_touch_sb),
      .i_touched      (i_touched),
      .i_retry_match  (retry_match_all),
      .i_own_hit      (i_own_hit),
      .i_line_ok      (line_ok),
      .o_view         (view),
      .o_ce           (ce),
      .o_ue           (ue),
      .o_hit          (hit_vec),
      .o_plru_word    (plru_word),
      .o_plru_bits    (plru_bits),
      .o_tag          (s2_tag),
      .o_touched      (touched),
      .o_line_match   (line_match),
      .o_early_hit    (early_hit),
      .o_early_chq    (early_chq)
  );

  // retry match with the lookup that the effects stage parks
  assign retry_match_all = retry_match || (e_retry_push && !e_lk.by_way && (e_lk.sb == s2_r.sb));

  // ===========================================================================
  // S2 outcome and S3 effects
  // ===========================================================================

  logic                        s2_install;
  logic                        s2_line_read;
  logic                        act_tw_valid;
  logic                        act_line_alloc_valid;
  line_alloc_t                 act_line_alloc;
  logic                        act_line_holds;
  logic                        act_line_wr_valid;
  line_state_t                 act_line_wr_state;
  logic                        act_line_use;
  logic                        act_line_lost;
  logic        [SET_W_MAX-1:0] act_line_set;

  bdz_tag_outcome #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_outcome (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_valid           (s2_valid_r),
      .i_lk              (s2_r),
      .i_view            (view),
      .i_ce              (ce),
      .i_ue              (ue),
      .i_hit_vec         (hit_vec),
      .i_en              (s2_en_r),
      .i_tag             (s2_tag),
      .i_plru_word       (plru_word),
      .i_plru_bits       (plru_bits),
      .i_touched         (touched),
      .i_retry_match     (retry_match_all),
      .i_early_hit       (early_hit),
      .i_early_chq       (early_chq),
      .i_way_alloc_en    (i_way_alloc_en),
      .i_next_sb         (s1_r.sb),
      .i_next_set        (s1_r.set),
      .i_own_hit         (i_own_hit),
      .i_own_id          (i_own_id),
      .i_owned_ways      (i_owned_ways),
      .i_sel             (i_sel),
      .i_free_ok         (i_free_ok),
      .i_free_id         (i_free_id),
      .i_free_three      (i_free_three),
      .i_node_ok         (i_node_ok),
      .i_node_spare      (i_node_spare),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc           (o_alloc),
      .o_victim_valid    (o_victim_valid),
      .o_victim          (o_victim),
      .o_alloc_s2_set    (o_alloc_s2_set),
      .o_alloc_s2_sb     (o_alloc_s2_sb),
      .o_victim_s2_set   (o_victim_s2_set),
      .o_victim_s2_sb    (o_victim_s2_sb),
      .o_merge_valid     (o_merge_valid),
      .o_merge_id        (o_merge_id),
      .o_merge_mask      (o_merge_mask),
      .o_join_valid      (o_join_valid),
      .o_join_id         (o_join_id),
      .o_join_word       (o_join_word),
      .o_pop_valid       (o_pop_valid),
      .o_pop_id          (o_pop_id),
      .o_pop_maint       (o_pop_maint),
      .o_retire_valid    (o_retire_valid),
      .o_retire_squash   (o_retire_squash),
      .o_retire_turn     (o_retire_turn),
      .o_retire_id       (o_retire_id),
      .o_fix_done_valid  (o_fix_done_valid),
      .o_fix_done_id     (o_fix_done_id),
      .i_line_match      (line_match),
      .i_line_state      (line_state),
      .i_line_holds      (line_holds),
      .i_line_op         (s2_slot_r.op),
      .i_line_plru       (s2_slot_r.plru),
      .i_line_maint_flag (i_line_maint_flag),
      .i_line_own_hit    (i_line_own_hit),
      .i_line_own_id     (i_line_own_id),
      .i_line_own_rearm  (i_line_own_rearm),
      .i_line_free_ok    (i_line_free_ok),
      .i_line_free_id    (i_line_free_id),
      .i_line_free_two   (i_line_free_two),
      .o_install         (s2_install),
      .o_line_read       (s2_line_read),
      .o_s2_tag_wr_valid (act_tw_valid),
      .o_line_alloc_valid(act_line_alloc_valid),
      .o_line_alloc      (act_line_alloc),
      .o_line_holds      (act_line_holds),
      .o_line_wr_valid   (act_line_wr_valid),
      .o_line_wr_state   (act_line_wr_state),
      .o_line_use        (act_line_use),
      .o_line_lost       (act_line_lost),
      .o_line_set        (act_line_set),
      .i_pf_cand_valid   (i_pf_cand_valid),
      .i_pf_cand_sector  (i_pf_cand_sector),
      .i_pf_allow        (i_pf_allow),
      .i_farq_pf_space   (i_farq_pf_space),
      .i_probe_hit       (i_probe_hit),
      .o_pf_access       (o_pf_access),
      .o_pf_ok           (o_pf_ok),
      .o_pf_issue        (o_pf_issue),
      .o_pf_drop_valid   (o_pf_drop_valid),
      .o_pf_drop         (o_pf_drop),
      .o_valid           (e_valid),
      .o_lk              (e_lk),
      .o_tag_wr_valid    (e_tw_valid),
      .o_tag_wr_set      (e_tw_set),
      .o_tag_wr_way      (e_tw_way),
      .o_tag_wr_entry    (e_tw_entry),
      .o_tag_wr_own      (e_tw_own),
      .o_tag_wr_own_s2   (e_tw_own_s2),
      .o_tag_wr_way_s2   (e_tw_way_s2),
      .o_same_set_s2     (e_same_set_s2),
      .o_plru_we         (e_plru_we),
      .o_plru_addr       (e_plru_addr),
      .o_plru_data       (e_plru_data),
      .o_touch_upd_valid (e_touch_valid),
      .o_touch_upd_sb    (e_touch_sb),
      .o_retry_push      (e_retry_push),
      .o_retry_retire    (e_retry_retire),
      .o_retry_retire_pop(e_retry_retire_pop),
      .o_park_push       (e_park_push),
      .o_park_retire     (e_park_retire),
      .o_chq_valid       (o_chq_valid),
      .o_chq             (o_chq),
      .o_farq_valid      (o_farq_valid),
      .o_farq            (o_farq),
      .o_rowwr_valid     (o_rowwr_valid),
      .o_rowwr           (o_rowwr),
      .o_evict_valid     (o_evict_valid),
      .o_evict           (o_evict),
      .o_errrsp_valid    (o_errrsp_valid),
      .o_errrsp          (o_errrsp),
      .i_evict_credit    (i_evict_credit),
      .i_rowwr_credit    (i_rowwr_credit),
      .o_chq_unused      (o_chq_unused),
      .o_farq_unused     (o_farq_unused),
      .o_wdone_valid     (o_wdone_valid),
      .o_wdone           (o_wdone),
      .o_drop_valid      (o_drop_valid),
      .o_drop_wslot      (o_drop_wslot),
      .o_event           (o_event),
      .o_err_event       (o_err_event)
  );

  assign o_pop_node        = e_lk.node;
  assign o_touch_upd_valid = e_touch_valid;
  assign o_touch_upd_sb    = e_touch_sb;

  // ===========================================================================
  // Tag cache
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    s1_slot_r <= s0_slot;
    s2_slot_r <= s1_slot_r;
  end

  assign o_blk_ret_ready = inst_take;
  assign o_line_rd_take  = line_rd_take;
  assign o_probe_ready   = probe_take;

  bdz_tag_cache #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_cache (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_line_target         (i_line_target),
      .i_line_next_flag      (i_line_next_flag),
      .i_line_maint_flag     (i_line_maint_flag),
      .i_blk_ret             (i_blk_ret),
      .i_blk_ret_data        (i_blk_ret_data),
      .i_line_rd_id          (i_line_rd_id),
      .i_line_rd_new_set     (i_line_rd_new_set),
      .i_line_own_hit        (i_line_own_hit),
      .i_line_own_id         (i_line_own_id),
      .i_line_op             (s0_line_op),
      .i_init_busy           (init_busy),
      .i_init_set            (init_set),
      .i_rd_valid            (s0_valid),
      .i_rd_set              (s0_set),
      .i_s2_valid            (s2_valid_r),
      .i_s2                  (s2_r),
      .i_s2_slot             (s2_slot_r),
      .i_view                (view),
      .i_ue                  (ue),
      .i_en                  (s2_en_r),
      .i_plru_bits           (plru_bits),
      .i_effect_lk           (e_lk),
      .i_install             (s2_install),
      .i_line_read           (s2_line_read),
      .i_act_tag_wr_valid    (act_tw_valid),
      .i_act_line_alloc_valid(act_line_alloc_valid),
      .i_act_line_alloc      (act_line_alloc),
      .i_act_line_holds      (act_line_holds),
      .i_act_line_wr_valid   (act_line_wr_valid),
      .i_act_line_wr_state   (act_line_wr_state),
      .i_act_line_use        (act_line_use),
      .i_act_line_lost       (act_line_lost),
      .i_act_line_set        (act_line_set),
      .o_slot                (s0_slot),
      .o_inst_word           (inst_word),
      .o_inst_set            (inst_set),
      .o_inst_maint          (inst_maint),
      .o_rd_maint            (rd_maint),
      .o_line_state          (line_state),
      .o_line_holds          (line_holds),
      .o_line_ok             (line_ok),
      .o_line_alloc_valid    (o_line_alloc_valid),
      .o_line_alloc          (o_line_alloc),
      .o_line_dirty_valid    (o_line_dirty_valid),
      .o_line_dirty_id       (o_line_dirty_id),
      .o_line_rd_done_valid  (o_line_rd_done_valid),
      .o_line_rd_done_id     (o_line_rd_done_id),
      .o_line_inst_valid     (o_line_inst_valid),
      .o_line_inst_id        (o_line_inst_id),
      .o_blk_fetch_valid     (o_blk_fetch_valid),
      .o_blk_fetch           (o_blk_fetch),
      .o_blk_wb_data         (o_blk_wb_data),
      .o_ln_alloc_valid      (o_ln_alloc_valid),
      .o_ln_alloc_sb         (o_ln_alloc_sb),
      .o_ln_use              (o_ln_use),
      .o_ln_waste            (o_ln_waste),
      .o_home_wake_valid     (o_home_wake_valid),
      .o_home_wake_ch        (o_home_wake_ch)
  );

  // ===========================================================================
  // Maintenance status
  // ===========================================================================

  logic [2:0] maint_inflight;

  always_comb begin
    maint_inflight = {
      s1_valid_r && (s1_r.kind == LK_MAINT),
      s2_valid_r && (s2_r.kind == LK_MAINT),
      e_valid && (e_lk.kind == LK_MAINT)
    };
    o_maint_busy = (maint_inflight != '0) || retry_has_maint;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DRAM_TAGS) begin : g_line_checks
    a_install_line_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inst_take |-> !$isunknown(inst_set));
  end
`endif

endmodule
