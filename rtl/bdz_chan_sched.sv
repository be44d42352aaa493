// =============================================================================
// bdz_chan_sched.sv : stacked-DRAM channel scheduler
// =============================================================================

module bdz_chan_sched
  import bdz_pkg::*;
#(
    parameter int QUEUE_SLOTS = bdz_chan_pkg::QUEUE_DEPTH
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input chan_cfg_t i_cfg,

    // requests from the slice, write data beside them
    input  logic                       i_req_valid,
    output logic                       o_req_ready,
    input  creq_t                      i_req,
    input  logic  [   SECTOR_BITS-1:0] i_req_data,
    input  logic  [SECTOR_CHECK_W-1:0] i_req_check,

    // read beats to the slice
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output crsp_t o_rsp,

    // hazard release at write issue
    output logic               o_wr_rel_valid,
    output logic [WSLOT_W-1:0] o_wr_rel_wslot,

    // rows held open, exit hint, error injection
    input logic [NUM_BANKS-1:0] i_row_hold,
    input logic                 i_wake,
    input logic                 i_inj_valid,
    input logic                 i_inj_double,

    // counter events
    output chan_event_t o_event,

    // stacked-DRAM channel
    output logic                      o_dram_rst_n,
    output logic [         CMD_W-1:0] o_dram_cmd,
    output logic [        BANK_W-1:0] o_dram_bank,
    output logic [         ROW_W-1:0] o_dram_row,
    output logic [         COL_W-1:0] o_dram_col,
    output logic                      o_dram_wvalid,
    output logic [        DATA_W-1:0] o_dram_wdata,
    output logic [  BEAT_CHECK_W-1:0] o_dram_wcheck,
    output logic [WORDS_PER_BEAT-1:0] o_dram_wmask,
    input  logic                      i_dram_rvalid,
    input  logic [        DATA_W-1:0] i_dram_rdata,
    input  logic [  BEAT_CHECK_W-1:0] i_dram_rcheck
);

  import bdz_chan_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  chan_cfg_t cfg_r;

  // Taken a cycle late so that register writes stay off the pick path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '{tm: DRAM_TIMING_DEFAULT, default: '0};
    end else begin
      cfg_r <= i_cfg;
    end
  end

  // ===========================================================================
  // Reset and initialisation
  // ===========================================================================

  logic                  dram_rst_n_r;
  logic [CHAN_CNT_W-1:0] init_count_r;
  logic                  init_done_r;

  logic                  dram_rvalid;

  // The DRAM reset follows the block's own reset one cycle later
  always_ff @(posedge i_clk) begin
    dram_rst_n_r <= i_rst_n;
  end

  // A read beat sampled while the DRAM reset is still low belongs to a RD
  // issued before the reset, so it is dropped. A one-cycle reset leaves
  // exactly one such beat.
  assign dram_rvalid = i_dram_rvalid && dram_rst_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else if (!init_done_r) begin
      init_count_r <= init_count_r + CHAN_CNT_W'(1);
      init_done_r  <= (init_count_r >= CHAN_CNT_W'(cfg_r.tm.t_init));
    end
  end

  // ===========================================================================
  // Timer loads
  // ===========================================================================

  chan_waits_t waits_nxt;
  chan_waits_t waits_r;
  chan_waits_t waits_late_r;
  chan_waits_t waits;

  // Registered so the sums stay off the pick path. The column gap is at
  // least two cycles, because the data beats of two commands would overlap.
  always_comb begin
    waits_nxt.rcd    = wait_of(int'(cfg_r.tm.t_rcd));
    waits_nxt.rp     = wait_of(int'(cfg_r.tm.t_rp));
    waits_nxt.ras    = wait_of(int'(cfg_r.tm.t_ras));
    waits_nxt.rc     = wait_of(int'(cfg_r.tm.t_rc));
    waits_nxt.ccd    = (cfg_r.tm.t_ccd < 4'd2) ? CHAN_CNT_W'(1) : wait_of(int'(cfg_r.tm.t_ccd));
    waits_nxt.rrd    = wait_of(int'(cfg_r.tm.t_rrd));
    waits_nxt.faw    = wait_of(int'(cfg_r.tm.t_faw));
    waits_nxt.wr_pre = wait_of(int'(cfg_r.tm.t_wl) + 2 + int'(cfg_r.tm.t_wr));
    waits_nxt.rtp    = wait_of(int'(cfg_r.tm.t_rtp));
    waits_nxt.wr_rd  = wait_of(int'(cfg_r.tm.t_wl) + 2 + int'(cfg_r.tm.t_wtr));
    waits_nxt.rtw    = wait_of(int'(cfg_r.tm.t_rtw));
    waits_nxt.rfcab  = wait_of(int'(cfg_r.tm.t_rfcab));
    waits_nxt.rfcpb  = wait_of(int'(cfg_r.tm.t_rfcpb));
    waits_nxt.xp     = wait_of(int'(cfg_r.tm.t_xp));
    waits_nxt.xs     = wait_of(int'(cfg_r.tm.t_xs));
    waits_nxt.cke    = wait_of(int'(cfg_r.tm.t_cke));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waits_r      <= '0;
      waits_late_r <= '0;
    end else begin
      waits_r      <= waits_nxt;
      waits_late_r <= sooner(waits_nxt);
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  chan_issue_t                                issue;
  chan_decoded_t                              decoded;
  logic                                       col_take;
  logic                                       opp_take;
  chan_power_e                                power;

  logic                                       arrival;
  logic                                       accept_write;
  logic          [WBUF_SLOT_W-1:0]            alloc_slot;
  logic                                       col_valid;
  chan_entry_t                                col_entry;
  logic                                       col_write;
  logic          [  NUM_BANKS-1:0]            col_banks;
  logic                                       act_valid;
  logic          [  NUM_BANKS-1:0]            act_banks;
  logic          [     BANK_W-1:0]            act_bank;
  logic          [      ROW_W-1:0]            act_row;
  logic                                       pre_valid;
  logic          [     BANK_W-1:0]            pre_bank;
  logic          [  NUM_BANKS-1:0]            bank_busy;
  logic                                       queue_empty;
  logic                                       row_wanted;
  logic                                       new_hit;
  logic                                       bypass_read;
  logic                                       bypass_act;
  logic                                       late_r;
  chan_issue_t                                late_issue_r;
  logic          [  CH_RTAG_W-1:0]            late_rtag_r;
  logic                                       late_lookup_hit_r;
  logic          [      ROW_W-1:0]            issue_act_row;
  logic                                       late_rd;
  dram_cmd_e                                  refresh_cmd;
  logic          [     BANK_W-1:0]            refresh_bank;

  logic          [  NUM_BANKS-1:0]            bank_open;
  logic          [  NUM_BANKS-1:0][ROW_W-1:0] open_row;
  logic          [  NUM_BANKS-1:0]            bank_act_ok;
  logic          [  NUM_BANKS-1:0]            bank_col_ok;
  logic          [  NUM_BANKS-1:0]            bank_pre_ok;
  logic          [  NUM_BANKS-1:0]            idle_close;
  logic                                       all_pre_ok;
  logic                                       rd_ok;
  logic                                       wr_ok;
  logic                                       act_ok;
  logic                                       nop_ok;
  logic                                       refpb_ok;
  logic                                       cke_ok;

  logic          [  NUM_BANKS-1:0]            forced;
  logic                                       force_pre_valid;
  logic          [     BANK_W-1:0]            force_pre_bank;
  logic                                       force_ref_valid;
  logic          [     BANK_W-1:0]            force_ref_bank;
  logic                                       opp_ref_pending;
  logic                                       opp_ref_valid;
  logic          [     BANK_W-1:0]            opp_ref_bank;
  logic                                       refab_ok;
  logic                                       refresh_forced;
  logic                                       held_open;
  logic                                       hold_any;
  logic                                       postpone;

  logic                                       credit_ok;
  logic                                       read_busy;
  logic                                       rsp_pending;
  logic                                       write_busy;

  assign arrival      = i_req_valid && o_req_ready;
  assign accept_write = arrival && i_req.write;

  bdz_chan_queue #(
      .DEPTH(QUEUE_SLOTS)
  ) u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_age_cap       (cfg_r.age_cap),
      .i_wr_hi         (cfg_r.wr_hi),
      .i_wr_lo         (cfg_r.wr_lo),
      .i_init_done     (init_done_r),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req           (i_req),
      .i_bypass        (bypass_read),
      .o_new_hit       (new_hit),
      .i_alloc_slot    (alloc_slot),
      .i_bank_open     (bank_open),
      .i_open_row      (open_row),
      .i_bank_col_ready(bank_col_ok & ~forced),
      .i_bank_act_ready(bank_act_ok & ~forced),
      .i_bank_pre_ready(bank_pre_ok),
      .i_rd_ready      (rd_ok && credit_ok),
      .i_wr_ready      (wr_ok),
      .i_act_banks     (decoded.act),
      .i_pre_banks     (decoded.pre),
      .i_act_row       (issue_act_row),
      .i_col_take      (col_take),
      .o_col_valid     (col_valid),
      .o_col_entry     (col_entry),
      .o_col_write     (col_write),
      .o_col_banks     (col_banks),
      .o_act_valid     (act_valid),
      .o_act_banks     (act_banks),
      .o_act_bank      (act_bank),
      .o_act_row       (act_row),
      .o_pre_valid     (pre_valid),
      .o_pre_bank      (pre_bank),
      .o_bank_busy     (bank_busy),
      .o_row_wanted    (row_wanted),
      .o_empty         (queue_empty)
  );

  // Banks with requests, and the bank of a bypassed read, which is never
  // queued. Every other ACT, RD and WR serves a queued request, so its bank is
  // already busy, and the row idle counts need nothing from the pick.
  logic [NUM_BANKS-1:0] timing_busy;

  assign timing_busy = bank_busy | (late_rd ? (NUM_BANKS'(1) << late_issue_r.bank) : '0);

  bdz_chan_timing u_timing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_waits      (waits),
      .i_row_idle   (cfg_r.row_idle),
      .i_issue      (decoded),
      .i_issue_row  (issue_act_row),
      .i_bank_busy  (timing_busy),
      .i_row_hold   (i_row_hold),
      .o_bank_open  (bank_open),
      .o_open_row   (open_row),
      .o_bank_act_ok(bank_act_ok),
      .o_bank_col_ok(bank_col_ok),
      .o_bank_pre_ok(bank_pre_ok),
      .o_idle_close (idle_close),
      .o_all_pre_ok (all_pre_ok),
      .o_rd_ok      (rd_ok),
      .o_wr_ok      (wr_ok),
      .o_act_ok     (act_ok),
      .o_nop_ok     (nop_ok),
      .o_refpb_ok   (refpb_ok),
      .o_cke_ok     (cke_ok)
  );

  bdz_chan_refresh u_refresh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_t_refi         (cfg_r.tm.t_refi),
      .i_t_rfcpb        (cfg_r.tm.t_rfcpb),
      .i_ref_postpone   (cfg_r.ref_postpone),
      .i_init_done      (init_done_r),
      .i_self_refresh   (power == PWR_SR),
      .i_issue_cmd      (refresh_cmd),
      .i_issue_bank     (refresh_bank),
      .i_opp_take       (opp_take),
      .i_bank_open      (bank_open),
      .i_bank_act_ok    (bank_act_ok),
      .i_bank_pre_ok    (bank_pre_ok),
      .i_bank_busy      (bank_busy),
      .i_row_hold       (i_row_hold),
      .o_forced         (forced),
      .o_force_pre_valid(force_pre_valid),
      .o_force_pre_bank (force_pre_bank),
      .o_force_ref_valid(force_ref_valid),
      .o_force_ref_bank (force_ref_bank),
      .o_opp_ref_pending(opp_ref_pending),
      .o_opp_ref_valid  (opp_ref_valid),
      .o_opp_ref_bank   (opp_ref_bank),
      .o_refab_ok       (refab_ok),
      .o_postpone       (postpone)
  );

  bdz_chan_wdata u_wdata (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_t_wl       (cfg_r.tm.t_wl),
      .i_alloc      (accept_write),
      .i_data       (i_req_data),
      .i_check      (i_req_check),
      .o_slot       (alloc_slot),
      .i_issue      (decoded.any_wr),
      .i_issue_slot (col_entry.slot),
      .i_issue_mask (col_entry.wmask),
      .i_inj_valid  (i_inj_valid),
      .i_inj_double (i_inj_double),
      .o_dram_wvalid(o_dram_wvalid),
      .o_dram_wdata (o_dram_wdata),
      .o_dram_wcheck(o_dram_wcheck),
      .o_dram_wmask (o_dram_wmask),
      .o_busy       (write_busy)
  );

  bdz_chan_rdata u_rdata (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (decoded.any_rd),
      .i_issue_rtag (late_r ? late_rtag_r : col_entry.rtag),
      .i_dram_rvalid(dram_rvalid),
      .i_dram_rdata (i_dram_rdata),
      .i_dram_rcheck(i_dram_rcheck),
      .o_rsp_valid  (o_rsp_valid),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp        (o_rsp),
      .o_credit_ok  (credit_ok),
      .o_busy       (read_busy),
      .o_pending    (rsp_pending)
  );

  // ===========================================================================
  // Idle tracking
  // ===========================================================================

  logic              activity;
  logic [IDLE_W-1:0] idle_r;
  logic              pd_want;
  logic              sr_want;
  logic              all_closed;

  // Refresh commands do not count as activity, so the idle time that leads
  // to self-refresh runs on across them.
  assign activity = !queue_empty || i_req_valid || i_wake || read_busy || write_busy || rsp_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (activity) begin
      idle_r <= '0;
    end else if (idle_r != '1) begin
      idle_r <= idle_r + IDLE_W'(1);
    end
  end

  assign all_closed = (bank_open == '0);
  assign refresh_forced = (forced != '0);
  assign held_open = ((bank_open & i_row_hold) != '0);
  assign hold_any = (i_row_hold != '0);
  // A held bank keeps the channel out of self-refresh, because the exit time
  // would fall on the fill's write. Power-down is still entered. The hold
  // reaches the idle choice a cycle late to keep the input off its priority
  // chain, so PREA and SRE are also gated by the hold of their own cycle.
  logic hold_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_any_r <= 1'b0;
    end else begin
      hold_any_r <= hold_any;
    end
  end

  assign sr_want = cfg_r.sr_enable && !activity && !hold_any_r && (idle_r >= cfg_r.sr_idle);
  assign pd_want    = cfg_r.pd_enable && !activity && !sr_want && !refresh_forced &&
      (idle_r >= IDLE_W'(cfg_r.pd_idle));

  // ===========================================================================
  // Refresh yield
  // ===========================================================================

  logic [WAKE_W-1:0] wake_left_r;
  logic              wake_held_r;
  logic              refresh_yield;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_left_r <= '0;
    end else if (i_wake) begin
      wake_left_r <= WAKE_W'(WAKE_HOLD);
    end else if (wake_left_r != '0) begin
      wake_left_r <= wake_left_r - WAKE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_held_r <= 1'b0;
    end else begin
      wake_held_r <= i_wake || (wake_left_r > WAKE_W'(1));
    end
  end

  // A refresh that may still be postponed waits while a queued request needs
  // an ACT, because REFPB holds every ACT for t_rrd, and while an empty queue
  // expects a request, because REFAB would hold it for t_rfcab and REFPB for
  // t_rfcpb. Column commands and ACTs already rank above unforced refresh in
  // the choice. The hint counts in its own cycle too, ahead of its flop, and
  // so does a request that arrives at an empty queue, which then takes the
  // bypass. Hints are not followed under traffic, where they come every few
  // cycles and would leave every refresh to be forced.
  assign refresh_yield = row_wanted || (queue_empty && (arrival || i_wake || wake_held_r));

  // A request for a closed bank is in row_wanted only from the next cycle, so
  // in its own cycle it holds back the REFPB, which could be to its bank. The
  // bank comes late from the input, so this gates the pick last.
  logic refresh_spare;

  assign refresh_spare = arrival && !bank_open[i_req.bank];

  // ===========================================================================
  // Idle row close
  // ===========================================================================

  logic [ROW_WAKE_W-1:0] row_wake_left_r;
  logic                  row_wake_held_r;
  logic                  idle_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wake_left_r <= '0;
    end else if (i_wake) begin
      row_wake_left_r <= ROW_WAKE_W'(ROW_WAKE_HOLD);
    end else if (row_wake_left_r != '0) begin
      row_wake_left_r <= row_wake_left_r - ROW_WAKE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wake_held_r <= 1'b0;
    end else begin
      row_wake_held_r <= i_wake || (row_wake_left_r > ROW_WAKE_W'(1));
    end
  end

  // The bank of a hinted request is not known, so an empty queue keeps every
  // row open through the hold. Queued requests keep their own banks busy.
  assign idle_hold = queue_empty && (i_wake || row_wake_held_r);

  localparam int BANK_LEVELS = $clog2(NUM_BANKS);

  logic                                idle_close_found;
  logic [BANK_LEVELS:0][NUM_BANKS-1:0] idle_below;
  logic [BANK_LEVELS:0][NUM_BANKS-1:0] idle_above;
  logic [NUM_BANKS-1:0]                idle_low_hot;
  logic [NUM_BANKS-1:0]                idle_high_hot;
  logic [   BANK_W-1:0]                idle_low_bank;
  logic [   BANK_W-1:0]                idle_high_bank;
  logic                                idle_single;
  logic                                arrival_low;
  logic                                idle_spare;
  logic [NUM_BANKS-1:0]                idle_close_banks;
  logic [   BANK_W-1:0]                idle_close_bank;

  assign idle_close_found = (idle_close != '0) && !idle_hold;

  // Lowest and highest bank due, one-hot, with the banks below and above each
  // bank ORed in log2 levels
  assign idle_below[0] = idle_close << 1;
  assign idle_above[0] = idle_close >> 1;

  for (genvar l = 0; l < BANK_LEVELS; l++) begin : g_idle_level
    assign idle_below[l+1] = idle_below[l] | (idle_below[l] << (1 << l));
    assign idle_above[l+1] = idle_above[l] | (idle_above[l] >> (1 << l));
  end

  assign idle_low_hot     = idle_close & ~idle_below[BANK_LEVELS];
  assign idle_high_hot    = idle_close & ~idle_above[BANK_LEVELS];
  assign idle_low_bank    = lowest_bank(idle_close);
  assign idle_high_bank   = highest_bank(idle_close);
  assign idle_single      = (idle_low_hot == idle_high_hot);

  // A request keeps its row open from the cycle in which it arrives. When its
  // bank is the one due to close, the highest bank due closes instead, or
  // none if there is no other, so no other row waits for the request. The
  // request's bank arrives late from the input and only selects.
  assign arrival_low      = arrival && idle_low_hot[i_req.bank];
  assign idle_close_banks = arrival_low ? idle_high_hot : idle_low_hot;
  assign idle_close_bank  = arrival_low ? idle_high_bank : idle_low_bank;
  assign idle_spare       = arrival_low && idle_single;

  // ===========================================================================
  // Empty-queue bypass
  // ===========================================================================

  logic bypass_window;
  logic bypass_bank_ok;

  // A read that meets an empty queue and an open row goes from the input
  // straight to the pin register, and a request to a closed bank sends its
  // ACT the same way and is queued as usual. The choice below stays NOP in
  // such a cycle, since the window holds only when it has nothing to send.
  // An unforced refresh always waits for the request.
  assign bypass_window = queue_empty && !late_r && init_done_r && (power == PWR_UP) && nop_ok &&
      !force_pre_valid && !force_ref_valid;

  // Bank conditions are formed for every bank ahead of the request's bank,
  // which arrives late from the input and only selects. An idle close gives
  // way only to a request for its own bank, so the window stays open for
  // that bank alone when it is the only one due.
  logic [NUM_BANKS-1:0] bypass_idle_banks;
  logic [NUM_BANKS-1:0] bypass_col_banks;
  logic [NUM_BANKS-1:0] bypass_act_banks;

  assign bypass_idle_banks = !idle_close_found ? '1 : (idle_single ? idle_close : '0);
  assign bypass_col_banks = bank_col_ok & ~forced & bypass_idle_banks;
  assign bypass_act_banks = bank_act_ok & ~forced & bypass_idle_banks;

  assign bypass_bank_ok = bypass_window && i_req_valid && o_req_ready;

  assign bypass_read = bypass_bank_ok && !i_req.write && new_hit &&
      bypass_col_banks[i_req.bank] && rd_ok && credit_ok;

  assign bypass_act = bypass_bank_ok && bypass_act_banks[i_req.bank] && act_ok;

  // The bypassed command reaches the bank state, timers and queue a cycle
  // late, which keeps the input off the pick path. That cycle sends nothing
  // else, and its timers load one cycle short so every later command keeps
  // its exact distance from the bypassed one.
  assign waits = late_r ? waits_late_r : waits_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r            <= 1'b0;
      late_issue_r      <= '0;
      late_rtag_r       <= '0;
      late_lookup_hit_r <= 1'b0;
    end else begin
      late_r            <= bypass_read || bypass_act;
      late_issue_r.cmd  <= bypass_read ? CMD_RD : CMD_ACT;
      late_issue_r.bank <= i_req.bank;
      late_issue_r.row  <= i_req.row;
      late_issue_r.col  <= i_req.col;
      late_rtag_r       <= i_req.rtag;
      late_lookup_hit_r <= i_req.lookup_hit;
    end
  end

  assign late_rd = late_r && (late_issue_r.cmd == CMD_RD);

  // ===========================================================================
  // Command choice
  // ===========================================================================

  bdz_chan_choice u_choice (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done_r),
      .i_bank_act_ok     (bank_act_ok),
      .i_all_pre_ok      (all_pre_ok),
      .i_act_ok          (act_ok),
      .i_nop_ok          (nop_ok),
      .i_refpb_ok        (refpb_ok),
      .i_cke_ok          (cke_ok),
      .i_col_valid       (col_valid),
      .i_col_write       (col_write),
      .i_col_bank        (col_entry.bank),
      .i_col_col         (col_entry.col),
      .i_col_banks       (col_banks),
      .i_act_valid       (act_valid),
      .i_act_banks       (act_banks),
      .i_act_bank        (act_bank),
      .i_act_row         (act_row),
      .i_pre_valid       (pre_valid),
      .i_pre_bank        (pre_bank),
      .i_force_pre_valid (force_pre_valid),
      .i_force_pre_bank  (force_pre_bank),
      .i_force_ref_valid (force_ref_valid),
      .i_force_ref_bank  (force_ref_bank),
      .i_opp_ref_pending (opp_ref_pending),
      .i_opp_ref_valid   (opp_ref_valid),
      .i_opp_ref_bank    (opp_ref_bank),
      .i_refab_ok        (refab_ok),
      .i_refresh_forced  (refresh_forced),
      .i_refresh_yield   (refresh_yield),
      .i_activity        (activity),
      .i_sr_want         (sr_want),
      .i_pd_want         (pd_want),
      .i_all_closed      (all_closed),
      .i_held_open       (held_open),
      .i_hold_any        (hold_any),
      .i_hold_late       (hold_any_r),
      .i_idle_close_found(idle_close_found),
      .i_idle_close_bank (idle_close_bank),
      .i_idle_close_banks(idle_close_banks),
      .i_idle_spare      (idle_spare),
      .i_refresh_spare   (refresh_spare),
      .i_late            (late_r),
      .i_late_issue      (late_issue_r),
      .o_issue           (issue),
      .o_decoded         (decoded),
      .o_issue_row       (issue_act_row),
      .o_refresh_cmd     (refresh_cmd),
      .o_refresh_bank    (refresh_bank),
      .o_col_take        (col_take),
      .o_opp_take        (opp_take),
      .o_power           (power)
  );

  // ===========================================================================
  // Command pins and events
  // ===========================================================================

  dram_cmd_e                 cmd_r;
  logic        [ BANK_W-1:0] bank_r;
  logic        [  ROW_W-1:0] row_r;
  logic        [  COL_W-1:0] col_r;
  logic                      rel_valid_r;
  logic        [WSLOT_W-1:0] rel_wslot_r;
  chan_event_t               event_r;
  logic                      lookup_row_hit;

  // Only a lookup hit counts, by the row state it met on entry
  assign lookup_row_hit = (col_take && col_entry.opened && col_entry.lookup_hit) ||
      (late_rd && late_lookup_hit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r       <= CMD_NOP;
      bank_r      <= '0;
      row_r       <= '0;
      col_r       <= '0;
      rel_valid_r <= 1'b0;
      rel_wslot_r <= '0;
      event_r     <= '0;
    end else begin
      if (bypass_read || bypass_act) begin
        cmd_r  <= bypass_read ? CMD_RD : CMD_ACT;
        bank_r <= i_req.bank;
        row_r  <= i_req.row;
        col_r  <= i_req.col;
      end else if (late_r) begin
        cmd_r <= CMD_NOP;
      end else begin
        cmd_r  <= issue.cmd;
        bank_r <= issue.bank;
        row_r  <= issue.row;
        col_r  <= issue.col;
      end
      rel_valid_r      <= decoded.any_wr && col_entry.hz_valid;
      rel_wslot_r      <= col_entry.wslot;

      event_r.act      <= decoded.any_act;
      event_r.rd       <= decoded.any_rd;
      event_r.wr       <= decoded.any_wr;
      event_r.refab    <= decoded.refab;
      event_r.refpb    <= decoded.any_refpb;
      event_r.postpone <= postpone;
      event_r.idle_up  <= init_done_r && (power == PWR_UP) && !activity && !late_r;
      event_r.pd       <= (power == PWR_PD);
      event_r.sr       <= (power == PWR_SR);
      event_r.row_hit  <= lookup_row_hit;
    end
  end

  assign o_dram_rst_n   = dram_rst_n_r;
  assign o_dram_cmd     = cmd_r;
  assign o_dram_bank    = bank_r;
  assign o_dram_row     = row_r;
  assign o_dram_col     = col_r;
  assign o_wr_rel_valid = rel_valid_r;
  assign o_wr_rel_wslot = rel_wslot_r;
  assign o_event        = event_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [WL_MAX+1:0] beat_expect_r;

  // write beats expected from the WRs on the pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_expect_r <= '0;
    end else begin
      beat_expect_r <= (beat_expect_r >> 1) |
          ((cmd_r == CMD_WR) ? ((WL_MAX + 2)'(3) << (cfg_r.tm.t_wl - 5'd1)) : '0);
    end
  end

  logic [WL_MAX+1:0] read_expect_r;

  // read beats expected from the RDs on the pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_expect_r <= '0;
    end else begin
      read_expect_r <= (read_expect_r >> 1) |
          ((cmd_r == CMD_RD) ? ((WL_MAX + 2)'(3) << (cfg_r.tm.t_rl - 5'd1)) : '0);
    end
  end

  a_read_beats_at_rl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dram_rvalid == read_expect_r[0]);

  a_col_row_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_take |-> (bank_open[col_entry.bank] && (open_row[col_entry.bank] == col_entry.row)));

  a_write_beats_at_wl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dram_wvalid == beat_expect_r[0]);

  a_nop_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> (issue.cmd == CMD_NOP));

  a_nop_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |=> (!dram_rst_n_r && (cmd_r == CMD_NOP) && !o_dram_wvalid && !o_req_ready));

  a_power_down_exit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (power == PWR_PD) |-> (issue.cmd inside {CMD_NOP, CMD_PDX}));

  a_self_refresh_exit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (power == PWR_SR) |-> (issue.cmd inside {CMD_NOP, CMD_SRX}));

  a_pde_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue.cmd == CMD_PDE) |-> (!read_busy && !write_busy && refpb_ok && nop_ok));

  a_sre_all_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue.cmd == CMD_SRE) |-> all_closed);

  a_sr_entry_none_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue.cmd inside {CMD_PREA, CMD_SRE}) |-> (!hold_any && !hold_any_r));

  a_refab_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue.cmd == CMD_REFAB) |-> (all_closed && queue_empty));

  a_col_bank_not_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((issue.cmd inside {CMD_RD, CMD_WR, CMD_ACT}) && !late_r) |-> !forced[issue.bank]);

  a_bypass_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass_read && bypass_act));

  a_bypass_choice_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bypass_read || bypass_act) |-> ((issue.cmd == CMD_NOP) && !col_take && !opp_take));

  a_bypass_read_row_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_read |-> (bank_open[i_req.bank] && (open_row[i_req.bank] == i_req.row)));

  a_late_sends_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_r |-> ((issue == late_issue_r) && !col_take && !opp_take && !bypass_read && !bypass_act));

  a_late_on_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_r |-> ((o_dram_cmd == late_issue_r.cmd) && (o_dram_bank == late_issue_r.bank)));

  a_rd_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((issue.cmd == CMD_RD) && !late_r) || bypass_read |-> credit_ok);

  a_release_only_on_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_rel_valid |-> (o_dram_cmd == CMD_WR));

  a_rdata_idle_powered_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (power != PWR_UP) |-> (!dram_rvalid && !o_rsp_valid && !rsp_pending && !read_busy &&
                               (issue.cmd != CMD_RD)));

  a_col_write_is_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_valid |-> (col_write == col_entry.write));

  a_no_column_after_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_take |=> !col_valid);

  a_rsp_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid && !i_rsp_ready) |=> o_rsp_valid);

  a_arrival_keeps_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (arrival && decoded.pre[i_req.bank]) |-> (bank_busy[i_req.bank] || forced[i_req.bank]));

  a_arrival_not_refreshed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (arrival && decoded.refpb[i_req.bank]) |-> forced[i_req.bank]);

  // cycles since the last wake hint, saturating past the refresh yield
  logic [WAKE_W:0] hint_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_age_r <= '1;
    end else if (i_wake) begin
      hint_age_r <= '0;
    end else if (hint_age_r != '1) begin
      hint_age_r <= hint_age_r + (WAKE_W + 1)'(1);
    end
  end

  a_no_idle_close_after_hint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_empty && (i_wake || (hint_age_r < (WAKE_W + 1)'(ROW_WAKE_HOLD))) && !decoded.prea)
      |-> ((decoded.pre & ~forced) == '0));

  // ---------------------------------------------------------------------------
  // Idle refresh ahead of power-down
  // ---------------------------------------------------------------------------

  // bank rows and owed refreshes, from the commands chosen
  logic [NUM_BANKS-1:0] model_open_r;
  int                   model_owed_r [NUM_BANKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_open_r <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        model_owed_r[b] <= 0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((issue.cmd == CMD_ACT) && (issue.bank == BANK_W'(b))) begin
          model_open_r[b] <= 1'b1;
        end else if ((issue.cmd == CMD_PREA) ||
                     ((issue.cmd == CMD_PRE) && (issue.bank == BANK_W'(b)))) begin
          model_open_r[b] <= 1'b0;
        end
        if (issue.cmd == CMD_SRX) begin
          model_owed_r[b] <= 0;
        end else begin
          model_owed_r[b] <= model_owed_r[b] + int'(u_refresh.grow) -
              int'((issue.cmd == CMD_REFAB) ||
                   ((issue.cmd == CMD_REFPB) && (issue.bank == BANK_W'(b))));
        end
      end
    end
  end

  // Unheld precharged banks without requests that owe a refresh. They may be
  // refreshed while every row is closed or a held row is open, and no hint
  // came within the refresh yield.
  logic [NUM_BANKS-1:0] model_pending;
  logic                 rows_quiet;
  logic                 hinted;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      model_pending[b] = (model_owed_r[b] > 0) && !model_open_r[b] && !bank_busy[b] &&
          !i_row_hold[b];
    end
  end

  assign rows_quiet = (model_open_r == '0) || ((model_open_r & i_row_hold) != '0);
  assign hinted = i_wake || (hint_age_r < (WAKE_W + 1)'(WAKE_HOLD));

  a_model_rows_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_open_r == bank_open);

  a_pde_after_idle_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue.cmd == CMD_PDE) |-> !(rows_quiet && !hinted && (model_pending != '0)));

  // A wait of T cycles leaves T - 1 NOP cycles, and two more are margin. A
  // wait loaded before a timing change runs on, so the ceiling falls by one
  // a cycle and rises at once.
  localparam int NOP_SLACK = 2;

  int   longest_wait;
  int   wait_ceiling_r;
  int   nop_run_r;
  int   nop_limit_r;
  logic pd_due;

  always_comb begin
    longest_wait = int'(cfg_r.tm.t_rfcab);
    if (int'(cfg_r.tm.t_rfcpb) > longest_wait) longest_wait = int'(cfg_r.tm.t_rfcpb);
    if (int'(cfg_r.tm.t_rp) > longest_wait) longest_wait = int'(cfg_r.tm.t_rp);
    if (int'(cfg_r.tm.t_rc) > longest_wait) longest_wait = int'(cfg_r.tm.t_rc);
    if (int'(cfg_r.tm.t_xp) > longest_wait) longest_wait = int'(cfg_r.tm.t_xp);
    if (int'(cfg_r.tm.t_xs) > longest_wait) longest_wait = int'(cfg_r.tm.t_xs);
  end

  assign pd_due = init_done_r && (power == PWR_UP) && !activity && cfg_r.pd_enable &&
      (idle_r >= IDLE_W'(cfg_r.pd_idle)) && !refresh_forced && !sr_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_ceiling_r <= 0;
      nop_run_r      <= 0;
      nop_limit_r    <= 0;
    end else begin
      wait_ceiling_r <= (longest_wait >= wait_ceiling_r) ? longest_wait : wait_ceiling_r - 1;
      if (pd_due && (issue.cmd == CMD_NOP)) begin
        nop_run_r <= nop_run_r + 1;
        if (nop_run_r == 0) nop_limit_r <= wait_ceiling_r + NOP_SLACK;
      end else begin
        nop_run_r <= 0;
      end
    end
  end

  // only a tRFCab, tRFCpb, tRP, tRC, tXP or tXS begun earlier holds back PDE or an idle refresh
  a_pd_due_nop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (nop_run_r != 0) |-> (nop_run_r <= nop_limit_r));
`endif

endmodule
