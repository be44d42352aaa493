// =============================================================================
// bdz_slice_ctrl.sv : tag pipeline, miss tracker, filter and prefetcher
// =============================================================================

module bdz_slice_ctrl
  import bdz_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int SLICE_ID       = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input slice_cfg_t i_cfg,

    // admission from the router
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  lreq_t i_req,

    // credits the action stage did not use
    output logic [CH_PER_SLICE-1:0] o_chq_unused,
    output logic                    o_farq_unused,

    // write sectors past lookup
    output logic   o_wdone_valid,
    output wdone_t o_wdone,

    // dropped writes release their hazard entry
    output logic               o_drop_valid,
    output logic [WSLOT_W-1:0] o_drop_wslot,

    // prefetch hazard probe, answered one cycle later
    output logic               o_probe_valid,
    output logic [SADDR_W-1:0] o_probe_saddr,
    input  logic               i_probe_hit,

    output logic o_init_done,

    // to the data side
    output logic                                      o_chq_valid,
    output chq_t                                      o_chq,
    output logic    [             1:0]                o_farq_valid,
    output farq_t   [             1:0]                o_farq,
    input  logic                                      i_farq_pf_space,
    output logic                                      o_rowwr_valid,
    output rowwr_t                                    o_rowwr,
    output logic                                      o_evict_valid,
    output evict_t                                    o_evict,
    output logic                                      o_errrsp_valid,
    output errrsp_t                                   o_errrsp,
    output logic    [  MT_ENTRIES-1:0]                o_row_ready,
    output logic    [CH_PER_SLICE-1:0][NUM_BANKS-1:0] o_row_hold,

    // from the data side
    input logic     [     1:0] i_mt_done_valid,
    input mt_done_t [     1:0] i_mt_done,
    input logic                i_evict_readout_valid,
    input logic     [MT_W-1:0] i_evict_readout_entry,
    input logic                i_evict_wb_valid,
    input logic     [MT_W-1:0] i_evict_wb_entry,
    input logic                i_evict_credit,
    input logic                i_rowwr_credit,

    // tag blocks; lane 0 of the fetch carries a dirty line's block, lane 1
    // fetches a clean line
    output logic                    [            1:0] o_blk_fetch_valid,
    output bdz_tag_pkg::blk_fetch_t [            1:0] o_blk_fetch,
    output logic                    [SECTOR_BITS-1:0] o_blk_wb_data,
    // the returned block is taken only in a build with DRAM tags
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      i_blk_ret_valid,
    input  bdz_tag_pkg::blk_ret_t                     i_blk_ret,
    input  logic                    [SECTOR_BITS-1:0] i_blk_ret_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      o_blk_ret_ready,
    input  logic                                      i_home_init_done,
    output logic                                      o_home_wake_valid,
    output logic                                      o_home_wake_ch,

    // maintenance and way power
    input  logic                      i_maint_valid,
    output logic                      o_maint_ready,
    input  maint_req_t                i_maint,
    output logic                      o_maint_pending,
    input  logic                      i_maint_start,
    input  logic       [NUM_WAYS-1:0] i_way_lookup_en,
    input  logic       [NUM_WAYS-1:0] i_way_alloc_en,
    input  logic       [NUM_WAYS-1:0] i_way_inst_en,

    // tag error injection
    input  logic i_tag_inj_valid,
    input  logic i_tag_inj_double,
    output logic o_tag_inj_done,

    // counter events and error log
    output slice_event_t o_event,
    output err_event_t   o_err_event
);

  import bdz_tag_pkg::*;

  // The settings are taken a cycle late, so the port delay stays off the
  // action stage. Software never sees the lag.
  slice_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_r <= '0;
    else cfg_r <= i_cfg;
  end

  // ===========================================================================
  // Pipeline to tracker
  // ===========================================================================

  logic                                           q_valid;
  logic                                           q_hint;
  logic                                           q_replay;
  logic         [        MT_W-1:0]                q_entry;
  logic         [      NODE_W-1:0]                pop_node;
  logic                                           q_by_way;
  logic         [        SB_W-1:0]                q_sb;
  logic         [   SET_W_MAX-1:0]                q_set;
  logic         [       WAY_W-1:0]                q_way;
  logic                                           own_hit;
  logic         [        MT_W-1:0]                own_id;
  logic         [    NUM_WAYS-1:0]                owned_ways;
  mt_state_t                                      sel;
  logic         [             1:0]                free_ok;
  logic         [             1:0][     MT_W-1:0] free_id;
  logic                                           node_ok;
  logic                                           free_three;
  logic                                           node_spare;
  logic                                           admit_ok;
  logic                                           alloc_valid;
  mt_alloc_t                                      alloc;
  logic                                           victim_valid;
  mt_alloc_t                                      victim;
  logic                                           alloc_q_set;
  logic                                           alloc_q_sb;
  logic                                           victim_q_set;
  logic                                           victim_q_sb;
  logic                                           merge_valid;
  logic         [        MT_W-1:0]                merge_id;
  logic         [     SECTORS-1:0]                merge_mask;
  logic                                           join_valid;
  logic         [        MT_W-1:0]                join_id;
  wait_word_t                                     join_word;
  logic                                           pop_valid;
  logic         [        MT_W-1:0]                pop_id;
  logic                                           pop_maint;
  logic                                           retire_valid;
  logic                                           retire_squash;
  logic                                           retire_turn;
  logic         [        MT_W-1:0]                retire_id;
  logic                                           fix_done_valid;
  logic         [        MT_W-1:0]                fix_done_id;
  logic                                           rp_valid;
  lookup_t                                        rp;
  logic                                           rp_take;
  logic                                           pipe_maint_busy;
  logic                                           mt_maint_busy;
  logic                                           maint_mark;

  // ===========================================================================
  // Pipeline to tracker, line owners
  // ===========================================================================

  logic                                           rp_turn;
  logic                                           line_own_hit;
  logic         [        MT_W-1:0]                line_own_id;
  logic                                           line_own_rearm;
  logic                                           line_free_ok;
  logic         [        MT_W-1:0]                line_free_id;
  logic                                           line_free_two;
  logic                                           line_rd_valid;
  logic         [        MT_W-1:0]                line_rd_id;
  logic         [   SET_W_MAX-1:0]                line_rd_old_set;
  logic         [   SET_W_MAX-1:0]                line_rd_new_set;
  logic         [LINE_ENTRIES-1:0][SET_W_MAX-1:0] line_target;
  logic         [LINE_ENTRIES-1:0]                line_next_flag;
  logic         [LINE_ENTRIES-1:0]                line_maint_flag;
  logic                                           tracker_fetch_valid;
  blk_fetch_t                                     tracker_fetch;
  // the tracker takes these once it keeps line owners
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           line_alloc_valid;
  line_alloc_t                                    line_alloc;
  logic                                           line_dirty_valid;
  logic         [        MT_W-1:0]                line_dirty_id;
  logic                                           line_rd_take;
  logic                                           line_rd_done_valid;
  logic         [        MT_W-1:0]                line_rd_done_id;
  logic                                           line_inst_valid;
  logic         [        MT_W-1:0]                line_inst_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Pipeline to next-line fetch
  // ===========================================================================

  logic                                           ln_probe_valid;
  logic         [   SET_W_MAX-1:0]                ln_probe_set;
  // the next-line fetch unit exists only in a build with DRAM tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           ln_probe_ready;
  logic                                           ln_alloc_valid;
  logic         [        SB_W-1:0]                ln_alloc_sb;
  logic                                           ln_use;
  logic                                           ln_waste;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Pipeline to filter and prefetcher
  // ===========================================================================

  logic                                           touch_rd_valid;
  logic         [        SB_W-1:0]                touch_rd_sb;
  logic                                           touched;
  logic                                           touch_stall;
  logic                                           touch_stall_nxt;
  logic                                           touch_upd_valid;
  logic         [        SB_W-1:0]                touch_upd_sb;
  logic                                           pf_q_valid;
  logic         [     SADDR_W-1:0]                pf_q_saddr;
  logic         [    NUM_WAYS-1:0]                pf_q_hit;
  logic         [    NUM_WAYS-1:0][  SECTORS-1:0] pf_q_present;
  logic                                           pf_drop_valid;
  mt_done_t                                       pf_drop;
  logic                                           pf_cand_valid;
  logic         [SECTOR_IDX_W-1:0]                pf_cand_sector;
  logic                                           pf_allow;
  logic                                           pf_access;
  logic                                           pf_ok;
  logic                                           pf_issue;
  logic                                           pf_throttled;
  slice_event_t                                   pipe_event;

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  bdz_tag_pipe #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_pipe (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (cfg_r),
      .i_req_valid         (i_req_valid),
      .o_req_ready         (o_req_ready),
      .i_req               (i_req),
      .o_chq_unused        (o_chq_unused),
      .o_farq_unused       (o_farq_unused),
      .o_wdone_valid       (o_wdone_valid),
      .o_wdone             (o_wdone),
      .o_drop_valid        (o_drop_valid),
      .o_drop_wslot        (o_drop_wslot),
      .o_init_done         (o_init_done),
      .o_chq_valid         (o_chq_valid),
      .o_chq               (o_chq),
      .o_farq_valid        (o_farq_valid),
      .o_farq              (o_farq),
      .i_farq_pf_space     (i_farq_pf_space),
      .o_rowwr_valid       (o_rowwr_valid),
      .o_rowwr             (o_rowwr),
      .o_evict_valid       (o_evict_valid),
      .o_evict             (o_evict),
      .o_errrsp_valid      (o_errrsp_valid),
      .o_errrsp            (o_errrsp),
      .i_evict_credit      (i_evict_credit),
      .i_rowwr_credit      (i_rowwr_credit),
      .i_maint_valid       (i_maint_valid),
      .o_maint_ready       (o_maint_ready),
      .i_maint             (i_maint),
      .o_maint_busy        (pipe_maint_busy),
      .i_way_lookup_en     (i_way_lookup_en),
      .i_way_alloc_en      (i_way_alloc_en),
      .i_way_inst_en       (i_way_inst_en),
      .i_tag_inj_valid     (i_tag_inj_valid),
      .i_tag_inj_double    (i_tag_inj_double),
      .o_tag_inj_done      (o_tag_inj_done),
      .o_q_valid           (q_valid),
      .o_q_hint            (q_hint),
      .o_q_replay          (q_replay),
      .o_q_entry           (q_entry),
      .o_q_by_way          (q_by_way),
      .o_q_sb              (q_sb),
      .o_q_set             (q_set),
      .o_q_way             (q_way),
      .i_own_hit           (own_hit),
      .i_own_id            (own_id),
      .i_owned_ways        (owned_ways),
      .i_sel               (sel),
      .i_free_ok           (free_ok),
      .i_free_id           (free_id),
      .i_free_three        (free_three),
      .i_node_ok           (node_ok),
      .i_node_spare        (node_spare),
      .i_admit_ok          (admit_ok),
      .o_alloc_valid       (alloc_valid),
      .o_alloc             (alloc),
      .o_victim_valid      (victim_valid),
      .o_victim            (victim),
      .o_alloc_s2_set      (alloc_q_set),
      .o_alloc_s2_sb       (alloc_q_sb),
      .o_victim_s2_set     (victim_q_set),
      .o_victim_s2_sb      (victim_q_sb),
      .o_merge_valid       (merge_valid),
      .o_merge_id          (merge_id),
      .o_merge_mask        (merge_mask),
      .o_join_valid        (join_valid),
      .o_join_id           (join_id),
      .o_join_word         (join_word),
      .o_pop_valid         (pop_valid),
      .o_pop_id            (pop_id),
      .o_pop_node          (pop_node),
      .o_pop_maint         (pop_maint),
      .o_retire_valid      (retire_valid),
      .o_retire_squash     (retire_squash),
      .o_retire_turn       (retire_turn),
      .o_retire_id         (retire_id),
      .o_fix_done_valid    (fix_done_valid),
      .o_fix_done_id       (fix_done_id),
      .i_rp_valid          (rp_valid),
      .i_rp                (rp),
      .i_rp_turn           (rp_turn),
      .o_rp_take           (rp_take),
      .i_line_own_hit      (line_own_hit),
      .i_line_own_id       (line_own_id),
      .i_line_own_rearm    (line_own_rearm),
      .i_line_free_ok      (line_free_ok),
      .i_line_free_id      (line_free_id),
      .i_line_free_two     (line_free_two),
      .o_line_alloc_valid  (line_alloc_valid),
      .o_line_alloc        (line_alloc),
      .o_line_dirty_valid  (line_dirty_valid),
      .o_line_dirty_id     (line_dirty_id),
      .i_line_rd_valid     (line_rd_valid),
      .i_line_rd_id        (line_rd_id),
      .i_line_rd_old_set   (line_rd_old_set),
      .i_line_rd_new_set   (line_rd_new_set),
      .o_line_rd_take      (line_rd_take),
      .o_line_rd_done_valid(line_rd_done_valid),
      .o_line_rd_done_id   (line_rd_done_id),
      .i_line_target       (line_target),
      .i_line_next_flag    (line_next_flag),
      .i_line_maint_flag   (line_maint_flag),
      .o_line_inst_valid   (line_inst_valid),
      .o_line_inst_id      (line_inst_id),
      .o_blk_fetch_valid   (o_blk_fetch_valid[0]),
      .o_blk_fetch         (o_blk_fetch[0]),
      .o_blk_wb_data       (o_blk_wb_data),
      .i_blk_ret_valid     (i_blk_ret_valid),
      .i_blk_ret           (i_blk_ret),
      .i_blk_ret_data      (i_blk_ret_data),
      .o_blk_ret_ready     (o_blk_ret_ready),
      .i_home_init_done    (i_home_init_done),
      .i_probe_valid       (ln_probe_valid),
      .i_probe_set         (ln_probe_set),
      .o_probe_ready       (ln_probe_ready),
      .o_ln_alloc_valid    (ln_alloc_valid),
      .o_ln_alloc_sb       (ln_alloc_sb),
      .o_ln_use            (ln_use),
      .o_ln_waste          (ln_waste),
      .o_home_wake_valid   (o_home_wake_valid),
      .o_home_wake_ch      (o_home_wake_ch),
      .o_touch_rd_valid    (touch_rd_valid),
      .o_touch_rd_sb       (touch_rd_sb),
      .i_touched           (touched),
      .i_touch_stall       (touch_stall),
      .i_touch_stall_nxt   (touch_stall_nxt),
      .o_touch_upd_valid   (touch_upd_valid),
      .o_touch_upd_sb      (touch_upd_sb),
      .o_pf_q_valid        (pf_q_valid),
      .o_pf_q_saddr        (pf_q_saddr),
      .o_pf_q_hit          (pf_q_hit),
      .o_pf_q_present      (pf_q_present),
      .i_pf_cand_valid     (pf_cand_valid),
      .i_pf_cand_sector    (pf_cand_sector),
      .i_pf_allow          (pf_allow),
      .i_probe_hit         (i_probe_hit),
      .o_pf_access         (pf_access),
      .o_pf_ok             (pf_ok),
      .o_pf_issue          (pf_issue),
      .o_pf_drop_valid     (pf_drop_valid),
      .o_pf_drop           (pf_drop),
      .o_event             (pipe_event),
      .o_err_event         (o_err_event)
  );

  // ===========================================================================
  // Miss tracker
  // ===========================================================================

  bdz_miss_tracker #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_tracker (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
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
      .o_free_three         (free_three),
      .o_node_ok            (node_ok),
      .o_node_spare         (node_spare),
      .o_admit_ok           (admit_ok),
      .i_alloc_valid        (alloc_valid),
      .i_alloc              (alloc),
      .i_victim_valid       (victim_valid),
      .i_victim             (victim),
      .i_alloc_q_set        (alloc_q_set),
      .i_alloc_q_sb         (alloc_q_sb),
      .i_victim_q_set       (victim_q_set),
      .i_victim_q_sb        (victim_q_sb),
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
      .i_retire_turn        (retire_turn),
      .i_retire_id          (retire_id),
      .i_fix_done_valid     (fix_done_valid),
      .i_fix_done_id        (fix_done_id),
      .i_mt_done_valid      (i_mt_done_valid),
      .i_mt_done            (i_mt_done),
      .i_evict_readout_valid(i_evict_readout_valid),
      .i_evict_readout_entry(i_evict_readout_entry),
      .i_evict_wb_valid     (i_evict_wb_valid),
      .i_evict_wb_entry     (i_evict_wb_entry),
      .i_pf_drop_valid      (pf_drop_valid),
      .i_pf_drop            (pf_drop),
      .o_rp_valid           (rp_valid),
      .o_rp                 (rp),
      .i_rp_take            (rp_take),
      .o_row_ready          (o_row_ready),
      .o_row_hold           (o_row_hold),
      .i_maint_mark         (maint_mark),
      .o_maint_busy         (mt_maint_busy),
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
      .o_blk_fetch_valid    (tracker_fetch_valid),
      .o_blk_fetch          (tracker_fetch),
      .o_line_target        (line_target),
      .o_line_next_flag     (line_next_flag),
      .o_line_maint_flag    (line_maint_flag),
      .i_line_inst_valid    (line_inst_valid),
      .i_line_inst_id       (line_inst_id),
      .o_rp_turn            (rp_turn)
  );

  assign o_blk_fetch_valid[1] = tracker_fetch_valid;
  assign o_blk_fetch[1]       = tracker_fetch;

  // ===========================================================================
  // Next-line fetch
  // ===========================================================================

  if (dram_tags_of(NUM_SETS, TAG_CACHE_SETS)) begin : g_line_next
    bdz_line_next #(
        .NUM_SETS(NUM_SETS)
    ) u_line_next (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_pf_threshold  (cfg_r.pf_threshold),
        .i_ln_alloc_valid(ln_alloc_valid),
        .i_ln_alloc_sb   (ln_alloc_sb),
        .i_ln_use        (ln_use),
        .i_ln_waste      (ln_waste),
        .o_probe_valid   (ln_probe_valid),
        .o_probe_set     (ln_probe_set),
        .i_probe_ready   (ln_probe_ready)
    );
  end else begin : g_no_line_next
    assign ln_probe_valid = 1'b0;
    assign ln_probe_set   = '0;
  end

  // ===========================================================================
  // Allocation filter and prefetcher
  // ===========================================================================


  bdz_alloc_filter #(
      .NUM_SETS(NUM_SETS)
  ) u_filter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (touch_rd_valid),
      .i_rd_sb    (touch_rd_sb),
      .o_touched  (touched),
      .i_upd_valid(touch_upd_valid),
      .i_upd_sb   (touch_upd_sb),
      .o_stall    (touch_stall),
      .o_stall_nxt(touch_stall_nxt)
  );

  bdz_prefetcher u_prefetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pf_enable   (cfg_r.pf_enable),
      .i_pf_threshold(cfg_r.pf_threshold),
      .i_q_valid     (pf_q_valid),
      .i_q_saddr     (pf_q_saddr),
      .i_q_hit       (pf_q_hit),
      .i_q_present   (pf_q_present),
      .o_probe_valid (o_probe_valid),
      .o_probe_saddr (o_probe_saddr),
      .o_cand_valid  (pf_cand_valid),
      .o_cand_sector (pf_cand_sector),
      .o_allow       (pf_allow),
      .i_s3_access   (pf_access),
      .i_s3_pf_ok    (pf_ok),
      .i_s3_issue    (pf_issue),
      .o_throttled   (pf_throttled),
      .i_pf_drop     (pf_drop_valid)
  );

  // ===========================================================================
  // Status and events
  // ===========================================================================

  assign maint_mark      = i_maint_start || (i_maint_valid && o_maint_ready) || pipe_maint_busy;
  assign o_maint_pending = pipe_maint_busy || mt_maint_busy;

  // The prefetcher reports the throttle event a cycle after the outcome,
  // like the pipeline's own events.
  always_comb begin
    o_event              = pipe_event;
    o_event.pf_throttled = pf_throttled;
  end

endmodule
