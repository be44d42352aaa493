// =============================================================================
// bdz_tag_outcome.sv : S2 outcome and S3 effects of the tag pipeline
// =============================================================================

module bdz_tag_outcome
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    parameter  int SLICE_ID       = 0,
    localparam bit DRAM_TAGS      = NUM_SETS > TAG_CACHE_SETS,
    localparam int LINES          = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS,
    localparam int PLRU_ADDR_W    = $clog2(LINES / PLRU_PACK),
    localparam int PLRU_WORD_W    = PLRU_PACK * PLRU_W
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input slice_cfg_t i_cfg,

    // lookup in S2 and its forwarded view of the set
    input logic                         i_valid,
    input lookup_t                      i_lk,
    input tag_entry_t [   NUM_WAYS-1:0] i_view,
    input logic       [   NUM_WAYS-1:0] i_ce,
    input logic       [   NUM_WAYS-1:0] i_ue,
    input logic       [   NUM_WAYS-1:0] i_hit_vec,
    input logic       [   NUM_WAYS-1:0] i_en,
    input logic       [  TAG_W_MAX-1:0] i_tag,
    input logic       [PLRU_WORD_W-1:0] i_plru_word,
    input logic       [     PLRU_W-1:0] i_plru_bits,
    input logic                         i_touched,
    input logic                         i_retry_match,
    input logic                         i_early_hit,
    input chq_t                         i_early_chq,
    input logic       [   NUM_WAYS-1:0] i_way_alloc_en,

    // lookup behind it in S1
    input logic [     SB_W-1:0] i_next_sb,
    input logic [SET_W_MAX-1:0] i_next_set,

    // miss tracker
    input  logic                                i_own_hit,
    input  logic       [    MT_W-1:0]           i_own_id,
    input  logic       [NUM_WAYS-1:0]           i_owned_ways,
    input  mt_state_t                           i_sel,
    input  logic       [         1:0]           i_free_ok,
    input  logic       [         1:0][MT_W-1:0] i_free_id,
    input  logic                                i_free_three,
    input  logic                                i_node_ok,
    input  logic                                i_node_spare,
    output logic                                o_alloc_valid,
    output mt_alloc_t                           o_alloc,
    output logic                                o_victim_valid,
    output mt_alloc_t                           o_victim,
    output logic                                o_alloc_s2_set,
    output logic                                o_alloc_s2_sb,
    output logic                                o_victim_s2_set,
    output logic                                o_victim_s2_sb,
    output logic                                o_merge_valid,
    output logic       [    MT_W-1:0]           o_merge_id,
    output logic       [ SECTORS-1:0]           o_merge_mask,
    output logic                                o_join_valid,
    output logic       [    MT_W-1:0]           o_join_id,
    output wait_word_t                          o_join_word,
    output logic                                o_pop_valid,
    output logic       [    MT_W-1:0]           o_pop_id,
    output logic                                o_pop_maint,
    output logic                                o_retire_valid,
    output logic                                o_retire_squash,
    output logic                                o_retire_turn,
    output logic       [    MT_W-1:0]           o_retire_id,
    output logic                                o_fix_done_valid,
    output logic       [    MT_W-1:0]           o_fix_done_id,

    // tag cache
    input  logic        [    NUM_WAYS-1:0] i_line_match,
    input  line_state_t                    i_line_state,
    input  logic                           i_line_holds,
    input  line_op_e                       i_line_op,
    input  logic        [      PLRU_W-1:0] i_line_plru,
    input  logic        [LINE_ENTRIES-1:0] i_line_maint_flag,
    input  logic                           i_line_own_hit,
    input  logic        [        MT_W-1:0] i_line_own_id,
    input  logic                           i_line_own_rearm,
    input  logic                           i_line_free_ok,
    input  logic        [        MT_W-1:0] i_line_free_id,
    input  logic                           i_line_free_two,
    output logic                           o_install,
    output logic                           o_line_read,
    output logic                           o_s2_tag_wr_valid,
    output logic                           o_line_alloc_valid,
    output line_alloc_t                    o_line_alloc,
    output logic                           o_line_holds,
    output logic                           o_line_wr_valid,
    output line_state_t                    o_line_wr_state,
    output logic                           o_line_use,
    output logic                           o_line_lost,
    output logic        [   SET_W_MAX-1:0] o_line_set,

    // prefetcher
    input  logic                        i_pf_cand_valid,
    input  logic     [SECTOR_IDX_W-1:0] i_pf_cand_sector,
    input  logic                        i_pf_allow,
    input  logic                        i_farq_pf_space,
    input  logic                        i_probe_hit,
    output logic                        o_pf_access,
    output logic                        o_pf_ok,
    output logic                        o_pf_issue,
    output logic                        o_pf_drop_valid,
    output mt_done_t                    o_pf_drop,

    // effects stage, one lookup ahead of S2
    output logic                         o_valid,
    output lookup_t                      o_lk,
    output logic                         o_tag_wr_valid,
    output logic       [  SET_W_MAX-1:0] o_tag_wr_set,
    output logic       [      WAY_W-1:0] o_tag_wr_way,
    output tag_entry_t                   o_tag_wr_entry,
    output logic                         o_tag_wr_own,
    output logic                         o_tag_wr_own_s2,
    output logic       [   NUM_WAYS-1:0] o_tag_wr_way_s2,
    output logic                         o_same_set_s2,
    output logic                         o_plru_we,
    output logic       [PLRU_ADDR_W-1:0] o_plru_addr,
    output logic       [PLRU_WORD_W-1:0] o_plru_data,
    output logic                         o_touch_upd_valid,
    output logic       [       SB_W-1:0] o_touch_upd_sb,
    output logic                         o_retry_push,
    output logic                         o_retry_retire,
    output logic                         o_retry_retire_pop,
    output logic                         o_park_push,
    output logic                         o_park_retire,

    // data side
    output logic                       o_chq_valid,
    output chq_t                       o_chq,
    output logic    [             1:0] o_farq_valid,
    output farq_t   [             1:0] o_farq,
    output logic                       o_rowwr_valid,
    output rowwr_t                     o_rowwr,
    output logic                       o_evict_valid,
    output evict_t                     o_evict,
    output logic                       o_errrsp_valid,
    output errrsp_t                    o_errrsp,
    input  logic                       i_evict_credit,
    input  logic                       i_rowwr_credit,
    output logic    [CH_PER_SLICE-1:0] o_chq_unused,
    output logic                       o_farq_unused,
    output logic                       o_wdone_valid,
    output wdone_t                     o_wdone,
    output logic                       o_drop_valid,
    output logic    [     WSLOT_W-1:0] o_drop_wslot,

    // events
    output slice_event_t o_event,
    output err_event_t   o_err_event
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = $clog2(LINES);
  localparam int LTAG_W = SET_W - LINE_W;

  localparam logic [SET_W_MAX-1:0] KEY_MASK = DRAM_TAGS ? SET_W_MAX'(LINES - 1) : '1;

  // stored tag: the line tag above the superblock tag
  function automatic logic [TAG_W_MAX-1:0] stored_tag(input logic [SB_W-1:0] sb,
                                                      input logic [SET_W_MAX-1:0] set);
    logic [TAG_W_MAX-1:0] tag;
    tag = tag_of(sb, SET_W);
    for (int i = 0; i < LTAG_W; i++) tag[32-SET_W+i] = set[LINE_W+i];
    return tag;
  endfunction

  // RAMs, update buffer and forwarding are kept by line
  function automatic logic [SET_W_MAX-1:0] key(input logic [SET_W_MAX-1:0] set);
    return set & KEY_MASK;
  endfunction

  function automatic logic [PLRU_ADDR_W-1:0] plru_addr(input logic [SET_W_MAX-1:0] set);
    return PLRU_ADDR_W'(set >> $clog2(PLRU_PACK));
  endfunction

  // ===========================================================================
  // Effects taps
  // ===========================================================================

  logic                        e_cancel;
  logic                        e_evict_ok;
  logic                        e_evict_spare;
  resource_t                   e_kept;
  resource_t                   kept_used;
  logic                        maint_line_held_r;
  logic                        e_rowwr_ok;
  logic                        e_pf_slot_ok;

  // ===========================================================================
  // S2 outcome
  // ===========================================================================

  logic                        plru_hit;
  logic        [    WAY_W-1:0] plru_way;
  logic                        cancel;
  resource_t                   act_wait_for;
  logic                        is_req;
  logic                        ch;
  logic                        used_chq;
  logic                        used_farq;
  logic                        wdone;
  logic                        wdone_err;
  logic                        rd_hit;
  logic                        ev_hit;
  logic                        ev_miss;
  logic                        ev_alloc;
  logic                        ev_lookup;
  logic                        ev_evict;
  logic                        act_tw_valid;
  logic        [SET_W_MAX-1:0] act_tw_set;
  logic        [    WAY_W-1:0] act_tw_way;
  tag_entry_t                  act_tw_entry;
  logic                        act_chq_valid;
  chq_t                        act_chq;
  logic        [          1:0] act_farq_valid;
  farq_t       [          1:0] act_farq;
  logic                        act_rowwr_valid;
  rowwr_t                      act_rowwr;
  logic                        act_evict_valid;
  evict_t                      act_evict;
  logic                        act_errrsp_valid;
  errrsp_t                     act_errrsp;
  logic                        act_drop_valid;
  logic        [  WSLOT_W-1:0] act_drop_wslot;
  logic                        act_touch_valid;
  logic        [     SB_W-1:0] act_touch_sb;
  logic                        act_alloc_valid;
  mt_alloc_t                   act_alloc;
  logic                        act_victim_valid;
  mt_alloc_t                   act_victim;
  logic                        act_merge_valid;
  logic        [     MT_W-1:0] act_merge_id;
  logic        [  SECTORS-1:0] act_merge_mask;
  logic                        act_join_valid;
  logic        [     MT_W-1:0] act_join_id;
  wait_word_t                  act_join_word;
  logic                        act_tw_own;
  logic                        act_tw_own_next;
  logic        [ NUM_WAYS-1:0] act_tw_way_next;
  logic                        act_alloc_next_set;
  logic                        act_alloc_next_sb;
  logic                        act_victim_next_set;
  logic                        act_victim_next_sb;
  err_event_t                  act_err_event;
  logic                        act_line_alloc_valid;
  line_alloc_t                 act_line_alloc;
  logic                        act_line_keep;
  logic                        act_line_holds;
  logic                        act_line_wr_valid;
  line_state_t                 act_line_wr_state;
  logic                        act_line_use;
  logic                        act_line_lost;
  logic        [SET_W_MAX-1:0] act_line_set;

  // Maintenance keeps a line entry only while it holds none, so walk fills
  // cannot take the tag cache from the host. A walk lookup short of a line
  // entry still waits at most for the fill that maintenance holds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) maint_line_held_r <= 1'b0;
    else maint_line_held_r <= DRAM_TAGS && (i_line_maint_flag != '0);
  end

  always_comb begin
    kept_used      = e_kept;
    kept_used.line = e_kept.line && !maint_line_held_r;
  end

  bdz_tag_action #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_action (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_valid),
      .i_lk              (i_lk),
      .i_view            (i_view),
      .i_ce              (i_ce),
      .i_ue              (i_ue),
      .i_hit_vec         (i_hit_vec),
      .i_en              (i_en),
      .i_tag             (i_tag),
      .i_plru_bits       (i_plru_bits),
      .i_touched         (i_touched),
      .i_retry_match     (i_retry_match),
      .i_evict_ok        (e_evict_ok),
      .i_evict_spare     (e_evict_spare),
      .i_rowwr_ok        (e_rowwr_ok),
      .i_cfg             (i_cfg),
      .i_way_alloc_en    (i_way_alloc_en),
      .i_farq_pf_space   (i_farq_pf_space),
      .i_own_hit         (i_own_hit),
      .i_own_id          (i_own_id),
      .i_owned_ways      (i_owned_ways),
      .i_sel             (i_sel),
      .i_free_ok         (i_free_ok),
      .i_free_id         (i_free_id),
      .i_node_ok         (i_node_ok),
      .i_free_three      (i_free_three),
      .i_node_spare      (i_node_spare),
      .i_kept            (kept_used),
      .o_wait_for        (act_wait_for),
      .o_alloc_valid     (act_alloc_valid),
      .o_alloc           (act_alloc),
      .o_victim_valid    (act_victim_valid),
      .o_victim          (act_victim),
      .o_merge_valid     (act_merge_valid),
      .o_merge_id        (act_merge_id),
      .o_merge_mask      (act_merge_mask),
      .o_join_valid      (act_join_valid),
      .o_join_id         (act_join_id),
      .o_join_word       (act_join_word),
      .i_line_match      (i_line_match),
      .i_line_state      (i_line_state),
      .i_line_holds      (i_line_holds),
      .i_line_op         (i_line_op),
      .i_line_own_hit    (i_line_own_hit),
      .i_line_own_id     (i_line_own_id),
      .i_line_own_rearm  (i_line_own_rearm),
      .i_line_free_ok    (i_line_free_ok),
      .i_line_free_id    (i_line_free_id),
      .i_line_free_two   (i_line_free_two),
      .o_line_alloc_valid(act_line_alloc_valid),
      .o_line_alloc      (act_line_alloc),
      .o_line_keep       (act_line_keep),
      .o_line_holds      (act_line_holds),
      .o_line_wr_valid   (act_line_wr_valid),
      .o_line_wr_state   (act_line_wr_state),
      .o_line_use        (act_line_use),
      .o_line_lost       (act_line_lost),
      .o_line_set        (act_line_set),
      .i_next_tag        (stored_tag(i_next_sb, i_next_set)),
      .o_tag_wr_own      (act_tw_own),
      .o_tag_wr_own_next (act_tw_own_next),
      .o_tag_wr_way_next (act_tw_way_next),
      .i_next_sb         (i_next_sb),
      .i_next_set        (i_next_set),
      .o_alloc_next_set  (act_alloc_next_set),
      .o_alloc_next_sb   (act_alloc_next_sb),
      .o_victim_next_set (act_victim_next_set),
      .o_victim_next_sb  (act_victim_next_sb),
      .i_pf_cand_valid   (i_pf_cand_valid),
      .i_pf_cand_sector  (i_pf_cand_sector),
      .i_pf_allow        (i_pf_allow),
      .i_pf_slot_ok      (e_pf_slot_ok),
      .o_pf_access       (o_pf_access),
      .o_pf_ok           (o_pf_ok),
      .o_pf_issue        (o_pf_issue),
      .o_tag_wr_valid    (act_tw_valid),
      .o_tag_wr_set      (act_tw_set),
      .o_tag_wr_way      (act_tw_way),
      .o_tag_wr_entry    (act_tw_entry),
      .o_plru_hit        (plru_hit),
      .o_plru_way        (plru_way),
      .o_chq_valid       (act_chq_valid),
      .o_chq             (act_chq),
      .o_farq_valid      (act_farq_valid),
      .o_farq            (act_farq),
      .o_rowwr_valid     (act_rowwr_valid),
      .o_rowwr           (act_rowwr),
      .o_evict_valid     (act_evict_valid),
      .o_evict           (act_evict),
      .o_errrsp_valid    (act_errrsp_valid),
      .o_errrsp          (act_errrsp),
      .o_drop_valid      (act_drop_valid),
      .o_drop_wslot      (act_drop_wslot),
      .o_touch_upd_valid (act_touch_valid),
      .o_touch_upd_sb    (act_touch_sb),
      .o_cancel          (cancel),
      .o_is_req          (is_req),
      .o_ch              (ch),
      .o_used_chq        (used_chq),
      .o_used_farq       (used_farq),
      .o_wdone           (wdone),
      .o_wdone_err       (wdone_err),
      .o_rd_hit          (rd_hit),
      .o_ev_lookup       (ev_lookup),
      .o_ev_hit          (ev_hit),
      .o_ev_miss         (ev_miss),
      .o_ev_alloc        (ev_alloc),
      .o_ev_evict        (ev_evict),
      .o_err_event       (act_err_event)
  );

  // pseudo-LRU word with this lookup's touch
  logic                   act_plru_we;
  logic [PLRU_WORD_W-1:0] act_plru_data;

  // An install writes the block's bits in place of a touch.
  logic                   s2_install;
  logic                   s2_line_read;

  assign s2_install   = DRAM_TAGS && (i_lk.kind == LK_LINE) && (i_line_op == LOP_INSTALL);
  assign s2_line_read = DRAM_TAGS && (i_lk.kind == LK_LINE) && (i_line_op == LOP_READ);

  always_comb begin
    act_plru_we = i_valid && (plru_hit || s2_install);
    act_plru_data = i_plru_word;
    act_plru_data[PLRU_W*i_lk.set[3:0]+:PLRU_W] = s2_install ? i_line_plru :
        plru_touch(i_plru_bits, plru_way);
  end

  slice_event_t act_event;

  always_comb begin
    act_event        = '0;
    act_event.lookup = ev_lookup;
    act_event.hit    = i_valid && ev_hit;
    act_event.miss   = i_valid && ev_miss;
    act_event.alloc  = i_valid && ev_alloc;
    act_event.evict  = i_valid && ev_evict;
    if (DRAM_TAGS) begin
      act_event.line_hit  = i_valid && (i_lk.kind == LK_REQ) && !cancel && act_line_holds;
      act_event.line_miss = i_valid && act_line_alloc_valid && !act_line_alloc.next;
      act_event.line_wb   = i_valid && s2_line_read && !act_line_lost;
      act_event.line_next = i_valid && act_line_alloc_valid && act_line_alloc.next;
    end
  end

  // ===========================================================================
  // S3 effects
  // ===========================================================================

  bdz_tag_effect #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_effect (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_valid),
      .i_lk              (i_lk),
      .i_cancel          (cancel),
      .i_wait_for        (act_wait_for),
      .i_keep            (act_line_keep),
      .i_is_req          (is_req),
      .i_ch              (ch),
      .i_used_chq        (used_chq),
      .i_used_farq       (used_farq),
      .i_wdone           (wdone),
      .i_wdone_err       (wdone_err),
      .i_rd_hit          (i_early_hit),
      .i_rd_hit_chq      (i_early_chq),
      .i_tag_wr_valid    (act_tw_valid),
      .i_tag_wr_set      (act_tw_set),
      .i_tag_wr_way      (act_tw_way),
      .i_tag_wr_entry    (act_tw_entry),
      .i_tag_wr_own      (act_tw_own),
      .i_tag_wr_own_next (act_tw_own_next),
      .i_tag_wr_way_next (act_tw_way_next),
      .i_same_set_next   (key(i_lk.set) == key(i_next_set)),
      .i_plru_we         (act_plru_we),
      .i_plru_addr       (plru_addr(i_lk.set)),
      .i_plru_data       (act_plru_data),
      .i_chq_valid       (act_chq_valid),
      .i_chq             (act_chq),
      .i_farq_valid      (act_farq_valid),
      .i_farq            (act_farq),
      .i_rowwr_valid     (act_rowwr_valid),
      .i_rowwr           (act_rowwr),
      .i_evict_valid     (act_evict_valid),
      .i_evict           (act_evict),
      .i_errrsp_valid    (act_errrsp_valid),
      .i_errrsp          (act_errrsp),
      .i_drop_valid      (act_drop_valid),
      .i_drop_wslot      (act_drop_wslot),
      .i_touch_upd_valid (act_touch_valid),
      .i_touch_upd_sb    (act_touch_sb),
      .i_alloc_valid     (act_alloc_valid),
      .i_alloc           (act_alloc),
      .i_victim_valid    (act_victim_valid),
      .i_victim          (act_victim),
      .i_alloc_next_set  (act_alloc_next_set),
      .i_alloc_next_sb   (act_alloc_next_sb),
      .i_victim_next_set (act_victim_next_set),
      .i_victim_next_sb  (act_victim_next_sb),
      .i_merge_valid     (act_merge_valid),
      .i_merge_id        (act_merge_id),
      .i_merge_mask      (act_merge_mask),
      .i_join_valid      (act_join_valid),
      .i_join_id         (act_join_id),
      .i_join_word       (act_join_word),
      .i_event           (act_event),
      .i_err_event       (act_err_event),
      .o_valid           (o_valid),
      .o_lk              (o_lk),
      .o_cancel          (e_cancel),
      .o_tag_wr_valid    (o_tag_wr_valid),
      .o_tag_wr_set      (o_tag_wr_set),
      .o_tag_wr_way      (o_tag_wr_way),
      .o_tag_wr_entry    (o_tag_wr_entry),
      .o_tag_wr_own      (o_tag_wr_own),
      .o_tag_wr_own_s2   (o_tag_wr_own_s2),
      .o_tag_wr_way_s2   (o_tag_wr_way_s2),
      .o_same_set_s2     (o_same_set_s2),
      .o_plru_we         (o_plru_we),
      .o_plru_addr       (o_plru_addr),
      .o_plru_data       (o_plru_data),
      .o_touch_upd_valid (o_touch_upd_valid),
      .o_touch_upd_sb    (o_touch_upd_sb),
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
      .o_retry_push      (o_retry_push),
      .o_retry_retire    (o_retry_retire),
      .o_retry_retire_pop(o_retry_retire_pop),
      .o_park_push       (o_park_push),
      .o_park_retire     (o_park_retire),
      .o_evict_ok        (e_evict_ok),
      .o_evict_spare     (e_evict_spare),
      .o_kept            (e_kept),
      .o_rowwr_ok        (e_rowwr_ok),
      .o_pf_slot_ok      (e_pf_slot_ok),
      .o_chq_valid       (o_chq_valid),
      .o_chq             (o_chq),
      .o_farq_valid      (o_farq_valid),
      .o_farq            (o_farq),
      .i_farq_pf_space   (i_farq_pf_space),
      .i_probe_hit       (i_probe_hit),
      .o_pf_drop_valid   (o_pf_drop_valid),
      .o_pf_drop         (o_pf_drop),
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

  // ===========================================================================
  // Tag cache
  // ===========================================================================

  assign o_install          = s2_install;
  assign o_line_read        = s2_line_read;
  assign o_s2_tag_wr_valid  = act_tw_valid;
  assign o_line_alloc_valid = act_line_alloc_valid;
  assign o_line_alloc       = act_line_alloc;
  assign o_line_holds       = act_line_holds;
  assign o_line_wr_valid    = act_line_wr_valid;
  assign o_line_wr_state    = act_line_wr_state;
  assign o_line_use         = act_line_use;
  assign o_line_lost        = act_line_lost;
  assign o_line_set         = act_line_set;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_early_is_read_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_early_hit |-> rd_hit);

  // the compare flags agree with the tracker's own compare of this cycle
  a_alloc_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid |-> (o_alloc_s2_sb == (o_alloc.sb == i_lk.sb))
                        && (o_alloc_s2_set == (o_alloc.has_way && (o_alloc.set == i_lk.set))));

  a_victim_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid |-> (o_victim_s2_sb == (o_victim.sb == i_lk.sb))
                         && (o_victim_s2_set == (o_victim.has_way && (o_victim.set == i_lk.set))));

  a_cancel_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && e_cancel) |-> !(o_alloc_valid || o_victim_valid || o_merge_valid || o_join_valid
                                  || o_plru_we || o_rowwr_valid || o_evict_valid));
`endif

endmodule
