// =============================================================================
// bdz_tag_pipe.sv : four-stage tag lookup and action
// =============================================================================

module bdz_tag_pipe
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS = 16384,
    parameter int SLICE_ID = 0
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
    input  logic                      i_tag_inj_valid,
    input  logic                      i_tag_inj_double,

    // miss tracker
    output logic                                 o_q_valid,
    output logic                                 o_q_by_way,
    output logic       [     SB_W-1:0]           o_q_sb,
    output logic       [SET_W_MAX-1:0]           o_q_set,
    output logic       [    WAY_W-1:0]           o_q_way,
    input  logic                                 i_own_hit,
    input  logic       [     MT_W-1:0]           i_own_id,
    input  logic       [ NUM_WAYS-1:0]           i_owned_ways,
    output logic                                 o_sel_replay,
    output logic       [     MT_W-1:0]           o_sel_entry,
    // the set and way of the entry are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mt_state_t                            i_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [          1:0]           i_free_ok,
    input  logic       [          1:0][MT_W-1:0] i_free_id,
    input  logic                                 i_node_ok,
    input  logic                                 i_admit_ok,
    output logic                                 o_alloc_valid,
    output mt_alloc_t                            o_alloc,
    output logic                                 o_victim_valid,
    output mt_alloc_t                            o_victim,
    output logic                                 o_merge_valid,
    output logic       [     MT_W-1:0]           o_merge_id,
    output logic       [  SECTORS-1:0]           o_merge_mask,
    output logic                                 o_join_valid,
    output logic       [     MT_W-1:0]           o_join_id,
    output wait_word_t                           o_join_word,
    output logic                                 o_pop_valid,
    output logic       [     MT_W-1:0]           o_pop_id,
    output logic                                 o_pop_maint,
    output logic                                 o_retire_valid,
    output logic                                 o_retire_squash,
    output logic       [     MT_W-1:0]           o_retire_id,
    output logic                                 o_fix_done_valid,
    output logic       [     MT_W-1:0]           o_fix_done_id,
    input  logic                                 i_rp_valid,
    input  lookup_t                              i_rp,
    output logic                                 o_rp_take,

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

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int TAG_W = 32 - SET_W;
  localparam int DATA_BITS = TAG_W + 1 + 2 * SECTORS;
  localparam int RAM_W = DATA_BITS + CHECK_W;
  localparam int PLRU_DEPTH = NUM_SETS / PLRU_PACK;
  localparam int PLRU_ADDR_W = $clog2(PLRU_DEPTH);
  localparam int PLRU_WORD_W = PLRU_PACK * PLRU_W;
  localparam int EVICT_CRED_W = $clog2(EVQ_DEPTH + 1);
  localparam int ROWWR_CRED_W = $clog2(ROWWR_DEPTH + 1);

  // tag_of leaves the bits above TAG_W clear
  function automatic logic [TAG_W_MAX-1:0] tag_bits(input logic [SB_W-1:0] sb);
    return tag_of(sb, SET_W);
  endfunction

  function automatic logic [PLRU_ADDR_W-1:0] plru_addr(input logic [SET_W_MAX-1:0] set);
    return PLRU_ADDR_W'(set >> $clog2(PLRU_PACK));
  endfunction

  // ===========================================================================
  // Tag RAMs and update buffer
  // ===========================================================================

  logic                                  s1_valid_r;
  lookup_t                               s1_r;
  logic       [ NUM_WAYS-1:0]            s1_en_r;
  logic       [ NUM_WAYS-1:0][RAM_W-1:0] ram_rdata;
  logic       [ NUM_WAYS-1:0]            fwd_hit;
  tag_entry_t [ NUM_WAYS-1:0]            fwd_entry;
  logic                                  tag_wr_valid;
  logic       [SET_W_MAX-1:0]            tag_wr_set;
  logic       [    WAY_W-1:0]            tag_wr_way;
  tag_entry_t                            tag_wr_entry;
  logic                                  ub_stall;
  logic                                  ub_stall_nxt;
  logic                                  init_busy;
  logic       [SET_W_MAX-1:0]            init_set;
  logic                                  s2_valid_r;
  lookup_t                               s2_r;
  logic       [ NUM_WAYS-1:0]            s2_en_r;

  bdz_tag_ubuf #(
      .NUM_SETS(NUM_SETS)
  ) u_ubuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (s1_valid_r),
      .i_rd_set    (s1_r.set),
      .i_rd_en     (s1_en_r),
      .o_rdata     (ram_rdata),
      .i_q_set     (s2_r.set),
      .o_fwd_hit   (fwd_hit),
      .o_fwd_entry (fwd_entry),
      .i_wr_valid  (tag_wr_valid),
      .i_wr_set    (tag_wr_set),
      .i_wr_way    (tag_wr_way),
      .i_wr_entry  (tag_wr_entry),
      .o_stall     (ub_stall),
      .o_stall_nxt (ub_stall_nxt),
      .o_init_busy (init_busy),
      .o_init_set  (init_set),
      .o_init_done (o_init_done),
      .i_inj_valid (i_tag_inj_valid),
      .i_inj_double(i_tag_inj_double)
  );

  // ===========================================================================
  // Retry queue
  // ===========================================================================

  logic    retry_push;
  lookup_t retry_push_lookup;
  logic    retry_head_valid;
  lookup_t retry_head;
  logic    retry_issue;
  logic    retry_retire;
  logic    retry_retire_pop;
  logic    retry_match;
  logic    retry_empty;
  logic    retry_empty_nxt;
  logic    retry_has_maint;
  logic    s3_valid_r;
  lookup_t s3_r;

  bdz_tag_retry u_retry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (retry_push),
      .i_push_lookup(retry_push_lookup),
      .o_head_valid (retry_head_valid),
      .o_head       (retry_head),
      .i_issue      (retry_issue),
      .i_retire     (retry_retire),
      .i_retire_pop (retry_retire_pop),
      .i_match_sb   (s2_r.sb),
      .o_match      (retry_match),
      .o_empty      (retry_empty),
      .o_empty_nxt  (retry_empty_nxt),
      .o_has_maint  (retry_has_maint)
  );

  // ===========================================================================
  // S0 arbitration
  // ===========================================================================

  logic          ready_r;
  logic          take_router;
  logic          take_replay;
  logic          take_retry;
  logic          take_maint;
  logic          s0_valid;
  lookup_t       s0;
  logic    [2:0] maint_wait_r;
  logic          maint_turn;
  logic          s0_open;

  assign o_req_ready = ready_r;
  assign s0_open = o_init_done && !init_busy && !ub_stall && !i_touch_stall;
  assign maint_turn = i_maint_valid && (maint_wait_r >= 3'(MAINT_SHARE - 2));

  always_comb begin
    take_router = s0_open && ready_r && i_req_valid;
    take_replay = s0_open && !take_router && i_rp_valid;
    take_retry = s0_open && !take_router && !take_replay && retry_head_valid;
    take_maint  = s0_open && !take_router && !take_replay && !take_retry && i_maint_valid
        && retry_empty;
  end

  assign o_rp_take     = take_replay;
  assign retry_issue   = take_retry;
  assign o_maint_ready = take_maint;
  assign s0_valid      = take_router || take_replay || take_retry || take_maint;

  always_comb begin
    s0 = '0;
    if (take_router) begin
      s0.kind = LK_REQ;
      s0.req  = i_req;
      s0.sb   = sb_of(i_req.req.saddr);
    end else if (take_replay) begin
      s0 = i_rp;
    end else if (take_retry) begin
      s0 = retry_head;
    end else begin
      s0.kind   = LK_MAINT;
      s0.maint  = i_maint;
      s0.sb     = i_maint.sb;
      s0.set    = i_maint.set;
      s0.way    = i_maint.way;
      s0.by_way = !i_maint.by_sb;
    end
    if (!s0.by_way) s0.set = set_of(s0.sb, SET_W);
  end

  // Router admission comes from a flop. Replays, retries, a maintenance turn
  // and drain stalls all close it one cycle ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      maint_wait_r <= '0;
    end else begin
      ready_r <= o_init_done && !init_busy && !ub_stall_nxt && !i_touch_stall_nxt && !i_rp_valid
          && retry_empty_nxt
          && !maint_turn && i_admit_ok;
      if (take_maint || !i_maint_valid) maint_wait_r <= '0;
      else if (maint_wait_r != 3'(MAINT_SHARE - 1)) maint_wait_r <= maint_wait_r + 3'd1;
    end
  end

  // ===========================================================================
  // S1 RAM read
  // ===========================================================================

  logic [PLRU_WORD_W-1:0] plru_rdata;
  logic                   plru_we;
  logic [PLRU_ADDR_W-1:0] plru_waddr;
  logic [PLRU_WORD_W-1:0] plru_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r    <= s0;
    s1_en_r <= i_way_lookup_en;
  end

  bdz_ram_1r1w #(
      .DEPTH(PLRU_DEPTH),
      .WIDTH(PLRU_WORD_W)
  ) u_plru (
      .i_clk  (i_clk),
      .i_re   (s1_valid_r),
      .i_raddr(plru_addr(s1_r.set)),
      .o_rdata(plru_rdata),
      .i_we   (plru_we),
      .i_waddr(plru_waddr),
      .i_wdata(plru_wdata)
  );

  assign o_touch_rd_valid = s1_valid_r && (s1_r.kind == LK_REQ);
  assign o_touch_rd_sb    = s1_r.sb;

  // ===========================================================================
  // S2 compare
  // ===========================================================================

  tag_entry_t [   NUM_WAYS-1:0] s2_view;
  logic       [   NUM_WAYS-1:0] s2_ce;
  logic       [   NUM_WAYS-1:0] s2_ue;
  logic       [   NUM_WAYS-1:0] s2_hit;
  logic       [PLRU_WORD_W-1:0] s2_plru;
  logic                         lastw_valid_r;
  logic       [PLRU_ADDR_W-1:0] lastw_addr_r;
  logic       [PLRU_WORD_W-1:0] lastw_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r    <= s1_r;
    s2_en_r <= s1_en_r;
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_check
    logic [DATA_BITS-1:0] fixed;
    logic                 single;
    logic                 double;

    bdz_secded_dec #(
        .DATA_W(DATA_BITS)
    ) u_dec (
        .i_data            (ram_rdata[w][DATA_BITS-1:0]),
        .i_check           (ram_rdata[w][RAM_W-1:DATA_BITS]),
        .o_data            (fixed),
        .o_check_err_single(single),
        .o_check_err_double(double)
    );

    always_comb begin
      s2_view[w] = '0;
      s2_ce[w]   = 1'b0;
      s2_ue[w]   = 1'b0;
      if (fwd_hit[w]) begin
        s2_view[w] = fwd_entry[w];
      end else if (s2_en_r[w]) begin
        s2_view[w].tag     = TAG_W_MAX'(fixed[DATA_BITS-1-:TAG_W]);
        s2_view[w].valid   = fixed[2*SECTORS];
        s2_view[w].present = fixed[2*SECTORS-1-:SECTORS];
        s2_view[w].dirty   = fixed[SECTORS-1:0];
        s2_ce[w]           = single;
        s2_ue[w]           = double;
      end
      s2_hit[w] = s2_en_r[w] && s2_view[w].valid && (s2_view[w].tag == tag_bits(s2_r.sb));
    end
  end

  always_comb begin
    s2_plru = plru_rdata;
    if (lastw_valid_r && (lastw_addr_r == plru_addr(s2_r.set))) s2_plru = lastw_data_r;
  end

  // tracker, filter and prefetcher queries
  assign o_q_valid  = s2_valid_r;
  assign o_q_by_way = s2_r.by_way;
  assign o_q_sb     = s2_r.sb;
  assign o_q_set    = s2_r.set;
  assign o_q_way    = s2_r.way;

  // The candidate is chosen from the RAM bits as read, without the check.
  // A lookup with a tag error is cancelled or prefetches nothing, and the
  // action stage checks the sector again against its own view.
  always_comb begin
    o_pf_q_valid = s2_valid_r && (s2_r.kind == LK_REQ);
    o_pf_q_saddr = s2_r.req.req.saddr;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (fwd_hit[w]) begin
        o_pf_q_hit[w]     = fwd_entry[w].valid && (fwd_entry[w].tag == tag_bits(s2_r.sb));
        o_pf_q_present[w] = fwd_entry[w].present;
      end else begin
        o_pf_q_hit[w] = s2_en_r[w] && ram_rdata[w][2*SECTORS]
            && (ram_rdata[w][DATA_BITS-1-:TAG_W] == TAG_W'(tag_bits(s2_r.sb)));
        o_pf_q_present[w] = ram_rdata[w][2*SECTORS-1-:SECTORS];
      end
    end
  end

  // ===========================================================================
  // S3 registers and forwarding
  // ===========================================================================

  logic       [   NUM_WAYS-1:0] s3_en_r;
  tag_entry_t [   NUM_WAYS-1:0] s3_way_r;
  logic       [   NUM_WAYS-1:0] s3_ce_r;
  logic       [   NUM_WAYS-1:0] s3_ue_r;
  logic       [PLRU_WORD_W-1:0] s3_plru_r;
  logic       [   NUM_WAYS-1:0] s3_hit_r;
  logic                         tag_wr_new;
  logic       [   NUM_WAYS-1:0] next_hit;
  logic                         next_fwd;
  logic                         next_fwd_r;
  logic       [      WAY_W-1:0] next_fwd_way_r;
  logic       [   NUM_WAYS-1:0] next_hit_r;
  logic                         prevw_valid_r;
  logic       [  SET_W_MAX-1:0] prevw_set_r;
  logic       [      WAY_W-1:0] prevw_way_r;
  tag_entry_t                   prevw_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_r      <= s2_r;
    s3_en_r   <= s2_en_r;
    s3_way_r  <= s2_view;
    s3_ce_r   <= s2_ce & s2_en_r;
    s3_ue_r   <= s2_ue & s2_en_r;
    s3_plru_r <= s2_plru;
    s3_hit_r  <= s2_hit;
  end

  // The lookup in S2 compares its tags there. Only a write by the action
  // stage in the same cycle can still change a hit, and it either installs
  // this lookup's superblock, removes the entry, or keeps its tag.
  always_comb begin
    next_fwd = tag_wr_valid && (tag_wr_set == s2_r.set);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (!tag_wr_entry.valid) next_hit[w] = 1'b0;
      else if (tag_wr_new) next_hit[w] = s2_en_r[w] && (s3_r.sb == s2_r.sb);
      else next_hit[w] = s2_hit[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_fwd_r <= 1'b0;
    end else begin
      next_fwd_r <= next_fwd;
    end
  end

  always_ff @(posedge i_clk) begin
    next_fwd_way_r <= tag_wr_way;
    next_hit_r     <= next_hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prevw_valid_r <= 1'b0;
      lastw_valid_r <= 1'b0;
    end else begin
      prevw_valid_r <= tag_wr_valid;
      lastw_valid_r <= plru_we;
    end
  end

  always_ff @(posedge i_clk) begin
    prevw_set_r   <= tag_wr_set;
    prevw_way_r   <= tag_wr_way;
    prevw_entry_r <= tag_wr_entry;
    lastw_addr_r  <= plru_waddr;
    lastw_data_r  <= plru_wdata;
  end

  // the lookup one stage ahead wrote last cycle
  tag_entry_t [   NUM_WAYS-1:0] view;
  logic       [   NUM_WAYS-1:0] ce;
  logic       [   NUM_WAYS-1:0] ue;
  logic       [   NUM_WAYS-1:0] hit_vec;
  logic       [PLRU_WORD_W-1:0] plru_word;
  logic       [     PLRU_W-1:0] plru_bits;
  logic       [  TAG_W_MAX-1:0] s3_tag;

  assign s3_tag = tag_bits(s3_r.sb);

  always_comb begin
    view = s3_way_r;
    ce   = s3_ce_r;
    ue   = s3_ue_r;
    if (prevw_valid_r && (prevw_set_r == s3_r.set)) begin
      view[prevw_way_r] = prevw_entry_r;
      ce[prevw_way_r]   = 1'b0;
      ue[prevw_way_r]   = 1'b0;
    end
    hit_vec = s3_hit_r;
    if (next_fwd_r) hit_vec[next_fwd_way_r] = next_hit_r[next_fwd_way_r];
    plru_word = s3_plru_r;
    if (lastw_valid_r && (lastw_addr_r == plru_addr(s3_r.set))) plru_word = lastw_data_r;
    plru_bits = plru_word[PLRU_W*s3_r.set[3:0]+:PLRU_W];
  end

  // ===========================================================================
  // S3 action
  // ===========================================================================

  logic                     plru_hit;
  logic  [       WAY_W-1:0] plru_way;
  logic                     cancel;
  logic                     is_req;
  logic                     ch;
  logic                     used_chq;
  logic                     used_farq;
  logic                     wdone;
  logic                     wdone_err;
  logic                     ev_hit;
  logic                     ev_miss;
  logic                     ev_alloc;
  logic                     ev_lookup;
  logic                     ev_evict;
  logic                     keep_credits;
  logic  [EVICT_CRED_W-1:0] evict_cred_r;
  logic  [ROWWR_CRED_W-1:0] rowwr_cred_r;
  logic  [             1:0] act_farq_valid;
  farq_t [             1:0] act_farq;
  logic                     pf_slot_ok;
  logic                     drop_valid;
  logic  [     WSLOT_W-1:0] drop_wslot;

  bdz_tag_action #(
      .NUM_SETS(NUM_SETS),
      .SLICE_ID(SLICE_ID)
  ) u_action (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (s3_valid_r),
      .i_lk             (s3_r),
      .i_view           (view),
      .i_ce             (ce),
      .i_ue             (ue),
      .i_hit_vec        (hit_vec),
      .i_en             (s3_en_r),
      .i_tag            (s3_tag),
      .i_plru_bits      (plru_bits),
      .i_touched        (i_touched),
      .i_retry_match    (retry_match),
      .i_evict_ok       (evict_cred_r != '0),
      .i_rowwr_ok       (rowwr_cred_r != '0),
      .i_cfg            (i_cfg),
      .i_way_alloc_en   (i_way_alloc_en),
      .i_farq_pf_space  (i_farq_pf_space),
      .i_own_hit        (i_own_hit),
      .i_own_id         (i_own_id),
      .i_owned_ways     (i_owned_ways),
      .i_sel            (i_sel),
      .i_free_ok        (i_free_ok),
      .i_free_id        (i_free_id),
      .i_node_ok        (i_node_ok),
      .o_alloc_valid    (o_alloc_valid),
      .o_alloc          (o_alloc),
      .o_victim_valid   (o_victim_valid),
      .o_victim         (o_victim),
      .o_merge_valid    (o_merge_valid),
      .o_merge_id       (o_merge_id),
      .o_merge_mask     (o_merge_mask),
      .o_join_valid     (o_join_valid),
      .o_join_id        (o_join_id),
      .o_join_word      (o_join_word),
      .i_pf_cand_valid  (i_pf_cand_valid),
      .i_pf_cand_sector (i_pf_cand_sector),
      .i_pf_allow       (i_pf_allow),
      .i_pf_slot_ok     (pf_slot_ok),
      .o_pf_access      (o_pf_access),
      .o_pf_ok          (o_pf_ok),
      .o_pf_issue       (o_pf_issue),
      .o_tag_wr_valid   (tag_wr_valid),
      .o_tag_wr_set     (tag_wr_set),
      .o_tag_wr_way     (tag_wr_way),
      .o_tag_wr_entry   (tag_wr_entry),
      .o_tag_wr_new     (tag_wr_new),
      .o_plru_hit       (plru_hit),
      .o_plru_way       (plru_way),
      .o_chq_valid      (o_chq_valid),
      .o_chq            (o_chq),
      .o_farq_valid     (act_farq_valid),
      .o_farq           (act_farq),
      .o_rowwr_valid    (o_rowwr_valid),
      .o_rowwr          (o_rowwr),
      .o_evict_valid    (o_evict_valid),
      .o_evict          (o_evict),
      .o_errrsp_valid   (o_errrsp_valid),
      .o_errrsp         (o_errrsp),
      .o_drop_valid     (drop_valid),
      .o_drop_wslot     (drop_wslot),
      .o_touch_upd_valid(o_touch_upd_valid),
      .o_touch_upd_sb   (o_touch_upd_sb),
      .o_cancel         (cancel),
      .o_is_req         (is_req),
      .o_ch             (ch),
      .o_used_chq       (used_chq),
      .o_used_farq      (used_farq),
      .o_wdone          (wdone),
      .o_wdone_err      (wdone_err),
      .o_ev_lookup      (ev_lookup),
      .o_ev_hit         (ev_hit),
      .o_ev_miss        (ev_miss),
      .o_ev_alloc       (ev_alloc),
      .o_ev_evict       (ev_evict),
      .o_err_event      (o_err_event)
  );

  // ===========================================================================
  // S4 prefetch issue
  // ===========================================================================

  // The action stage commits a prefetch, with its sector present and
  // pending, and this stage sends it once the hazard probe has answered.
  // A probe hit drops it as a failed sector, and the owner's fix-up then
  // clears the present bit.
  logic  pf_valid_r;
  logic  pf_first_r;
  farq_t pf_far_r;
  logic  pf_push;

  assign o_pf_drop_valid = pf_valid_r && pf_first_r && i_probe_hit;
  assign pf_push         = pf_valid_r && !o_pf_drop_valid && i_farq_pf_space;
  assign pf_slot_ok      = !pf_valid_r || o_pf_drop_valid || pf_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_valid_r <= 1'b0;
      pf_first_r <= 1'b0;
    end else begin
      pf_first_r <= act_farq_valid[1];
      if (act_farq_valid[1]) pf_valid_r <= 1'b1;
      else if (o_pf_drop_valid || pf_push) pf_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_farq_valid[1]) pf_far_r <= act_farq[1];
  end

  assign o_pf_drop = '{
          mt_entry: pf_far_r.mt_entry,
          sector: sector_of(pf_far_r.saddr),
          err: 1'b1
      };

  always_comb begin
    o_farq_valid = {pf_push, act_farq_valid[0]};
    o_farq       = act_farq;
    o_farq[1]    = pf_far_r;
  end

  // ===========================================================================
  // Credits, queues and replay bookkeeping
  // ===========================================================================

  assign keep_credits = cancel || o_join_valid;

  // Unused credits go back a cycle late, from flops, because the outcome
  // settles too close to the edge for the router's counters.
  logic return_r;
  logic return_ch_r;
  logic return_chq_r;
  logic return_farq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= 1'b0;
    end else begin
      return_r <= s3_valid_r && is_req && !keep_credits;
    end
  end

  always_ff @(posedge i_clk) begin
    return_ch_r   <= ch;
    return_chq_r  <= !used_chq;
    return_farq_r <= !used_farq;
  end

  always_comb begin
    o_chq_unused              = '0;
    o_chq_unused[return_ch_r] = return_r && return_chq_r;
    o_farq_unused             = return_r && return_farq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_cred_r <= EVICT_CRED_W'(EVQ_DEPTH);
      rowwr_cred_r <= ROWWR_CRED_W'(ROWWR_DEPTH);
    end else begin
      evict_cred_r <= evict_cred_r - EVICT_CRED_W'(o_evict_valid) + EVICT_CRED_W'(i_evict_credit);
      rowwr_cred_r <= rowwr_cred_r - ROWWR_CRED_W'(o_rowwr_valid) + ROWWR_CRED_W'(i_rowwr_credit);
    end
  end

  assign retry_push        = s3_valid_r && cancel && !s3_r.from_replay && !s3_r.from_retry
      && (s3_r.kind != LK_FIXUP);
  assign retry_push_lookup = s3_r;
  assign retry_retire = s3_valid_r && s3_r.from_retry;
  assign retry_retire_pop = !cancel;

  assign o_sel_replay = s3_r.from_replay;
  assign o_sel_entry = s3_r.rp_entry;
  assign o_retire_valid = s3_valid_r && s3_r.from_replay;
  assign o_retire_squash = cancel;
  assign o_retire_id = s3_r.rp_entry;
  assign o_pop_valid = o_retire_valid && !cancel && (s3_r.kind != LK_FIXUP);
  assign o_pop_id = s3_r.rp_entry;
  assign o_pop_maint = s3_r.kind == LK_MAINT;
  assign o_fix_done_valid = o_retire_valid && !cancel && (s3_r.kind == LK_FIXUP);
  assign o_fix_done_id = s3_r.rp_entry;

  // a parked write gets its wdone at its final lookup, after the replay
  // Write completions and drops leave from flops one cycle after the outcome.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wdone_valid <= 1'b0;
      o_drop_valid  <= 1'b0;
    end else begin
      o_wdone_valid <= s3_valid_r && wdone;
      o_drop_valid  <= drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wdone      <= '{port: s3_r.req.port, wtag: s3_r.req.req.wtag, err: wdone_err};
    o_drop_wslot <= drop_wslot;
  end

  // pseudo-LRU write, or clear during tag init
  always_comb begin
    plru_we    = init_busy || (s3_valid_r && plru_hit);
    plru_waddr = init_busy ? PLRU_ADDR_W'(init_set >> 4) : plru_addr(s3_r.set);
    plru_wdata = '0;
    if (!init_busy) begin
      plru_wdata = plru_word;
      plru_wdata[PLRU_W*s3_r.set[3:0]+:PLRU_W] = plru_touch(plru_bits, plru_way);
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  logic [2:0] maint_inflight;

  always_comb begin
    o_event = '0;
    o_event.lookup = ev_lookup;
    o_event.hit = s3_valid_r && ev_hit;
    o_event.miss = s3_valid_r && ev_miss;
    o_event.alloc = s3_valid_r && ev_alloc;
    o_event.evict = s3_valid_r && ev_evict;
    maint_inflight = {
      s1_valid_r && (s1_r.kind == LK_MAINT),
      s2_valid_r && (s2_r.kind == LK_MAINT),
      s3_valid_r && (s3_r.kind == LK_MAINT)
    };
    o_maint_busy = (maint_inflight != '0) || retry_has_maint;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  function automatic logic tags_unique(input tag_entry_t [NUM_WAYS-1:0] v,
                                       input logic [NUM_WAYS-1:0] en);
    for (int i = 0; i < NUM_WAYS; i++) begin
      for (int j = i + 1; j < NUM_WAYS; j++) begin
        if (en[i] && en[j] && v[i].valid && v[j].valid && (v[i].tag == v[j].tag)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> tags_unique(
      s2_view, s2_en_r & ~s2_ce & ~s2_ue
  ));

  a_evict_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(evict_cred_r) <= EVQ_DEPTH) && (!o_evict_valid || (evict_cred_r != '0)));

  a_rowwr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(rowwr_cred_r) <= ROWWR_DEPTH) && (!o_rowwr_valid || (rowwr_cred_r != '0)));

  function automatic logic [NUM_WAYS-1:0] direct_hits();
    logic [NUM_WAYS-1:0] hits;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hits[w] = s3_en_r[w] && view[w].valid && (view[w].tag == s3_tag);
    end
    return hits;
  endfunction

  a_hit_precomputed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> (hit_vec == direct_hits()));

  a_pf_commit_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_farq_valid[1] |-> pf_slot_ok);

  a_pf_push_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_farq_valid[1] |-> i_farq_pf_space);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_router, take_replay, take_retry, take_maint}
  ));

  a_ready_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |-> s0_open);

`endif

endmodule
