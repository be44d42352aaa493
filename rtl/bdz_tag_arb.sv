// =============================================================================
// bdz_tag_arb.sv : S0 arbitration and maintenance turns
// =============================================================================

module bdz_tag_arb
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    localparam int SET_W          = $clog2(NUM_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // router admission
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  lreq_t i_req,
    input  logic  i_admit_ok,

    // replays and retries
    input  logic    i_rp_valid,
    input  lookup_t i_rp,
    input  logic    i_rp_turn,
    output logic    o_rp_take,
    input  logic    i_retry_head_valid,
    input  lookup_t i_retry_head,
    input  logic    i_retry_empty,
    input  logic    i_retry_empty_nxt,
    output logic    o_retry_issue,

    // maintenance, with a turn left empty for an owed drain
    input  logic       i_maint_valid,
    output logic       o_maint_ready,
    input  maint_req_t i_maint,
    input  logic       i_maint_owed,
    output logic       o_maint_drain,
    input  logic       i_park_valid,
    input  lookup_t    i_park_head,
    input  logic       i_park_empty,
    output logic       o_park_issue,

    // tag-cache slots: install, read of a dirty line, next-line probe
    input  logic                     i_inst_valid,
    input  logic                     i_inst_maint,
    input  logic     [SET_W_MAX-1:0] i_inst_set,
    input  logic     [     MT_W-1:0] i_inst_id,
    output logic                     o_inst_take,
    input  logic                     i_line_rd_valid,
    input  logic     [     MT_W-1:0] i_line_rd_id,
    input  logic     [SET_W_MAX-1:0] i_line_rd_set,
    input  logic                     i_line_rd_maint,
    output logic                     o_line_rd_take,
    input  logic                     i_probe_valid,
    input  logic     [SET_W_MAX-1:0] i_probe_set,
    output logic                     o_probe_take,
    output line_op_e                 o_line_op,

    // stalls
    input logic i_home_init_done,
    input logic i_init_done,
    input logic i_init_busy,
    input logic i_ub_stall,
    input logic i_ub_stall_nxt,
    input logic i_touch_stall,
    input logic i_touch_stall_nxt,

    // chosen lookup and its set, for the RAM read
    output logic                    o_valid,
    output lookup_t                 o_lk,
    output logic    [SET_W_MAX-1:0] o_set
);

  localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS;
  localparam int MAINT_PEND_MAX = 2;
  localparam int MAINT_PEND_W = $clog2(MAINT_PEND_MAX + 1);

  logic                    ready_r;
  logic                    take_router;
  logic                    take_replay;
  logic                    take_retry;
  logic                    take_maint;
  logic                    take_park;
  logic                    take_inst;
  logic                    take_line_rd;
  logic                    take_probe;
  logic                    take_minst;
  logic                    take_turn;
  logic                    inst_host;
  logic                    inst_maint;
  logic                    line_rd;
  logic                    line_rd_maint;
  logic                    maint_line;
  logic                    maint_urgent;
  logic                    urgent_turn;
  logic                    take_mread;
  logic                    rp_host;
  logic                    rp_turn;
  logic                    maint_lookup;
  logic                    maint_want;
  logic                    home_ok;
  logic                    maint_slot;
  logic [             2:0] maint_phase_r;
  logic                    maint_used_r;
  logic [MAINT_PEND_W-1:0] maint_pend_r;
  logic [MAINT_PEND_W-1:0] maint_pend_nxt;
  logic                    maint_count_run;
  logic                    maint_due_now;
  logic                    maint_due;
  logic                    maint_served;
  logic                    maint_turn_ahead;
  logic                    maint_turn_nxt;
  logic                    s0_open;
  logic [   SET_W_MAX-1:0] router_set;
  logic [   SET_W_MAX-1:0] replay_set;
  logic [   SET_W_MAX-1:0] retry_set;
  logic [   SET_W_MAX-1:0] maint_set;
  logic [   SET_W_MAX-1:0] park_set;

  assign o_req_ready = ready_r;

  // The read slots and installs of maintenance fills, the replays of their
  // waiters and maintenance replays held to turns count as maintenance and
  // take its turns. A turn owed to one of them, or to the park head, is taken
  // past a busy retry queue, because host lookups short of the same resource
  // would otherwise keep that queue busy for as long as traffic lasts.
  // Parked maintenance lookups go ahead of new ones from the maintenance unit.
  always_comb begin
    inst_host  = DRAM_TAGS && i_inst_valid && !i_inst_maint;
    inst_maint = DRAM_TAGS && i_inst_valid && i_inst_maint;
    line_rd    = DRAM_TAGS && i_line_rd_valid && !i_line_rd_maint;
    line_rd_maint = DRAM_TAGS && i_line_rd_valid && i_line_rd_maint;
    rp_turn    = i_rp_valid && i_rp_turn;
    rp_host    = i_rp_valid && !rp_turn;
    maint_line = inst_maint || line_rd_maint || rp_turn;
    maint_urgent = maint_line || i_park_valid;
    maint_lookup = i_park_valid || (i_maint_valid && i_park_empty);
    maint_want = maint_lookup || maint_line;
    home_ok    = !DRAM_TAGS || i_home_init_done;
  end

  assign s0_open = i_init_done && !i_init_busy && !i_ub_stall && !i_touch_stall && home_ok;

  // ===========================================================================
  // Maintenance turns
  // ===========================================================================

  // Maintenance turns fall due on a count of MAINT_SHARE cycles. A turn that
  // meets a closed S0, a replay or a retry stays pending. A slot that
  // maintenance took in the period without a pending turn stands for that
  // period's turn. The count stops while MAINT_PEND_MAX turns are pending and
  // none is served, so no turn falls due that could not be held.
  assign maint_due_now = maint_want && (maint_phase_r == 3'(MAINT_SHARE - 1)) && !maint_used_r;
  assign maint_count_run = (maint_pend_r != MAINT_PEND_W'(MAINT_PEND_MAX)) || maint_slot;
  assign maint_due = maint_due_now && maint_count_run;
  assign maint_turn_ahead = maint_want && (maint_phase_r == 3'(MAINT_SHARE - 2)) && !maint_used_r;

  // ===========================================================================
  // Source choice
  // ===========================================================================

  // A maintenance slot with a drain owed for an earlier maintenance write
  // is left empty, so the drain takes no slot from host lookups.
  // An install goes ahead of replays, and a next-line probe takes only a
  // slot that nothing else wants.
  always_comb begin
    take_router = s0_open && ready_r && i_req_valid;
    take_inst = s0_open && !take_router && inst_host;
    take_line_rd = s0_open && !take_router && !take_inst && line_rd;
    take_replay = s0_open && !take_router && !take_inst && !take_line_rd && rp_host;
    // With no kept turn the count runs, so maint_due equals maint_due_now
    // here. Taking it from maint_due would close a loop through maint_slot.
    urgent_turn = maint_urgent && ((maint_pend_r != '0) || maint_due_now);
    take_retry = s0_open && !take_router && !take_inst && !take_line_rd && !take_replay
        && !urgent_turn && i_retry_head_valid;
    maint_slot = s0_open && !take_router && !take_inst && !take_line_rd && !take_replay
        && maint_want && (urgent_turn || (!take_retry && i_retry_empty));
    o_maint_drain = maint_slot && i_maint_owed;
    take_minst = maint_slot && !i_maint_owed && inst_maint;
    take_mread = maint_slot && !i_maint_owed && !inst_maint && line_rd_maint;
    take_turn = maint_slot && !i_maint_owed && !inst_maint && !line_rd_maint && rp_turn;
    take_park = maint_slot && !i_maint_owed && !maint_line && i_park_valid;
    take_maint = maint_slot && !i_maint_owed && !maint_line && !i_park_valid;
    take_probe = DRAM_TAGS && s0_open && !take_router && !take_inst && !take_line_rd
        && !take_replay && !take_retry && !maint_slot && i_probe_valid;
    maint_served = maint_slot && ((maint_pend_r != '0) || maint_due);
    maint_pend_nxt = maint_pend_r + MAINT_PEND_W'(maint_due) - MAINT_PEND_W'(maint_served);
  end

  // The turn of the next cycle is formed for both outcomes of the slot, so
  // the late slot only selects one on its way to the admission flop.
  always_comb begin
    if (maint_slot) begin
      maint_turn_nxt = (maint_pend_r > MAINT_PEND_W'(1))
          || ((maint_pend_r != '0) && (maint_due_now || maint_turn_ahead));
    end else begin
      maint_turn_nxt = ((maint_pend_r != '0) && maint_want) || maint_due_now || maint_turn_ahead;
    end
  end

  assign o_rp_take = take_replay || take_turn;
  assign o_retry_issue = take_retry;
  assign o_maint_ready = take_maint;
  assign o_park_issue = take_park;
  assign o_inst_take = take_inst || take_minst;
  assign o_line_rd_take = take_line_rd || take_mread;
  assign o_probe_take = take_probe;
  assign o_valid        = take_router || take_replay || take_retry || take_maint || take_park
            || take_inst || take_line_rd || take_minst || take_mread || take_turn || take_probe;

  always_comb begin
    o_line_op = LOP_PROBE;
    if (take_inst || take_minst) o_line_op = LOP_INSTALL;
    else if (take_line_rd || take_mread) o_line_op = LOP_READ;
  end

  always_comb begin
    o_lk = '0;
    if (take_router) begin
      o_lk.kind = LK_REQ;
      o_lk.req  = i_req;
      o_lk.sb   = sb_of(i_req.req.saddr);
    end else if (take_inst || take_minst) begin
      o_lk.kind     = LK_LINE;
      o_lk.rp_entry = i_inst_id;
    end else if (take_line_rd || take_mread) begin
      o_lk.kind     = LK_LINE;
      o_lk.rp_entry = i_line_rd_id;
    end else if (take_probe) begin
      o_lk.kind = LK_LINE;
    end else if (take_replay || take_turn) begin
      o_lk = i_rp;
    end else if (take_retry) begin
      o_lk = i_retry_head;
    end else if (take_park) begin
      o_lk = i_park_head;
    end else begin
      o_lk.kind   = LK_MAINT;
      o_lk.maint  = i_maint;
      o_lk.sb     = i_maint.sb;
      o_lk.set    = i_maint.set;
      o_lk.way    = i_maint.way;
      o_lk.by_way = !i_maint.by_sb;
    end
    o_lk.set       = o_set;
    o_lk.maint.set = set_trim(o_lk.maint.set, SET_W);
  end

  // The set of each source is formed before the choice, so only an AND-OR of
  // one-hot selects lies between the arbitration and the RAM address.
  always_comb begin
    router_set = set_of(sb_of(i_req.req.saddr), SET_W);
    replay_set = i_rp.by_way ? set_trim(i_rp.set, SET_W) : set_of(i_rp.sb, SET_W);
    retry_set = i_retry_head.by_way ? set_trim(i_retry_head.set, SET_W) :
        set_of(i_retry_head.sb, SET_W);
    maint_set = i_maint.by_sb ? set_of(i_maint.sb, SET_W) : set_trim(i_maint.set, SET_W);
    park_set = i_park_head.by_way ? set_trim(i_park_head.set, SET_W) :
        set_of(i_park_head.sb, SET_W);
    o_set      = ({SET_W_MAX{take_router}} & router_set)
        | ({SET_W_MAX{take_replay || take_turn}} & replay_set)
        | ({SET_W_MAX{take_retry}} & retry_set)
        | ({SET_W_MAX{take_park}} & park_set)
        | ({SET_W_MAX{take_inst || take_minst}} & i_inst_set)
                | ({SET_W_MAX{take_line_rd || take_mread}} & i_line_rd_set)
        | ({SET_W_MAX{take_probe}} & i_probe_set)
        | ({SET_W_MAX{!take_router && !take_replay && !take_retry && !take_park && !take_inst
                        && !take_minst && !take_line_rd && !take_mread && !take_turn
                        && !take_probe}} & maint_set);
  end

  // ===========================================================================
  // Router admission and turn registers
  // ===========================================================================

  // Router admission comes from a flop. Replays, retries, a maintenance turn
  // and buffer stalls all close it one cycle ahead. A turn closes admission
  // for the one slot that maintenance uses.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      maint_phase_r <= '0;
      maint_used_r  <= 1'b0;
      maint_pend_r  <= '0;
    end else begin
      ready_r <= i_init_done && !i_init_busy && !i_ub_stall_nxt && !i_touch_stall_nxt && !rp_host
          && !inst_host && !line_rd && home_ok && i_retry_empty_nxt
          && !maint_turn_nxt && i_admit_ok;
      maint_pend_r <= maint_pend_nxt;
      if (maint_count_run) begin
        maint_phase_r <= (maint_phase_r == 3'(MAINT_SHARE - 1)) ? '0 : maint_phase_r + 3'd1;
        if (maint_phase_r == 3'(MAINT_SHARE - 1)) maint_used_r <= 1'b0;
        else if (maint_slot && (maint_pend_r == '0)) maint_used_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        take_router,
        take_replay,
        take_retry,
        take_maint,
        take_park,
        take_inst,
        take_line_rd,
        take_minst,
        take_mread,
        take_turn,
        take_probe
      }
  ));

  // at most one install per cycle, and only into an open S0
  a_one_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inst_take |-> (s0_open && i_inst_valid && !(take_inst && take_minst)));

  a_home_init_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> home_ok);

  a_turn_in_maint_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_turn || take_minst || take_mread) |-> maint_slot);

  a_maint_drain_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_drain |-> !o_valid);

  // parked maintenance lookups go first, and only in maintenance slots
  a_park_in_maint_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_park |-> maint_slot);

  a_maint_after_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_maint |-> i_maint_valid && i_park_empty);

  // A pending turn keeps the router out and is served in the first free
  // slot. Turns kept while maintenance offered nothing close admission from
  // the second cycle of the next offer.
  logic maint_offered_r;

  always_ff @(posedge i_clk) maint_offered_r <= i_rst_n && maint_want;

  a_maint_pend_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (maint_pend_r != '0) && maint_offered_r |-> !take_router);

  a_maint_pend_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (maint_pend_r != '0) && maint_offered_r && maint_want && s0_open && !rp_host && !inst_host
            && !line_rd && (i_retry_empty || urgent_turn) |-> maint_slot);

  // pending turns stay within their bound, and every turn that falls due is kept
  a_maint_pend_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(maint_pend_r) <= MAINT_PEND_MAX);

  a_maint_turn_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(maint_pend_r) + int'(maint_due) - int'(maint_served) <= MAINT_PEND_MAX);

  a_maint_turn_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_turn_nxt == (maint_want && ((maint_pend_nxt != '0)
      || (maint_turn_ahead && !(maint_slot && (maint_pend_r == '0))))));

  // a stopped count costs maintenance no slot that the router takes
  a_maint_count_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !maint_count_run && maint_want && maint_offered_r |-> !take_router && !maint_slot);

  a_ready_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |-> s0_open);
`endif

endmodule
