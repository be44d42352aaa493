// =============================================================================
// bdz_chan_refresh.sv : refresh owed counters and refresh choice
// =============================================================================

module bdz_chan_refresh
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [REFI_W-1:0] i_t_refi,
    input logic [       7:0] i_t_rfcpb,
    input logic [       3:0] i_ref_postpone,
    input logic              i_init_done,
    input logic              i_self_refresh,

    // command issued this cycle
    input dram_cmd_e              i_issue_cmd,
    input logic      [BANK_W-1:0] i_issue_bank,
    input logic                   i_opp_take,

    // bank state
    input logic [NUM_BANKS-1:0] i_bank_open,
    input logic [NUM_BANKS-1:0] i_bank_act_ok,
    input logic [NUM_BANKS-1:0] i_bank_pre_ok,
    input logic [NUM_BANKS-1:0] i_bank_busy,
    input logic [NUM_BANKS-1:0] i_row_hold,

    // refresh wanted
    output logic [NUM_BANKS-1:0] o_forced,
    output logic                 o_force_pre_valid,
    output logic [   BANK_W-1:0] o_force_pre_bank,
    output logic                 o_force_ref_valid,
    output logic [   BANK_W-1:0] o_force_ref_bank,
    output logic                 o_opp_ref_pending,
    output logic                 o_opp_ref_valid,
    output logic [   BANK_W-1:0] o_opp_ref_bank,
    output logic                 o_refab_ok,
    output logic                 o_postpone
);

  // ===========================================================================
  // Refresh interval
  // ===========================================================================

  logic [REFI_W-1:0] refi_r;
  logic              tick;

  assign tick = i_init_done && (refi_r == '0);

  // first interval shortened by the lead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refi_r <= '0;
    end else if (!i_init_done) begin
      refi_r <= (i_t_refi > REFI_W'(REFI_LEAD)) ? i_t_refi - REFI_W'(REFI_LEAD) : '0;
    end else if (tick) begin
      refi_r <= (i_t_refi != '0) ? i_t_refi - REFI_W'(1) : '0;
    end else begin
      refi_r <= refi_r - REFI_W'(1);
    end
  end

  // ===========================================================================
  // Owed counters
  // ===========================================================================

  localparam logic signed [OWED_W-1:0] OWED_ZERO = '0;
  localparam logic signed [OWED_W-1:0] OWED_ONE = OWED_W'(1);
  localparam logic signed [OWED_W-1:0] OWED_CEIL = OWED_W'(POSTPONE_MAX + 1);
  localparam logic signed [OWED_W-1:0] OWED_FLOOR = -OWED_W'(1);

  logic signed [   OWED_W-1:0] owed_r    [NUM_BANKS];
  logic signed [   OWED_W-1:0] limit;
  logic        [NUM_BANKS-1:0] owes;
  logic        [NUM_BANKS-1:0] not_ahead;
  logic                        grow;

  assign limit = (i_ref_postpone > 4'(POSTPONE_MAX)) ? OWED_W'(POSTPONE_MAX) :
      OWED_W'(i_ref_postpone);
  assign grow = tick && !i_self_refresh;

  // The per-bank flags are kept in flops beside the counts, so the compares
  // stay off the command pick. Each flag is found for both outcomes of this
  // cycle's refresh command, which then only selects one. A change of
  // ref_postpone reaches them a cycle later.
  logic [NUM_BANKS-1:0] owes_r;
  logic [NUM_BANKS-1:0] not_ahead_r;
  logic [NUM_BANKS-1:0] forced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        owed_r[b] <= OWED_ZERO;
      end
      owes_r      <= '0;
      not_ahead_r <= '1;
      forced_r    <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic signed [OWED_W-1:0] kept;
        logic signed [OWED_W-1:0] paid;
        logic                     refreshed;
        kept = grow ? owed_r[b] + OWED_ONE : owed_r[b];
        paid = kept - OWED_ONE;
        refreshed = (i_issue_cmd == CMD_REFAB) ||
                    ((i_issue_cmd == CMD_REFPB) && (i_issue_bank == BANK_W'(b)));
        if (i_issue_cmd == CMD_SRX) begin
          owed_r[b]      <= OWED_ZERO;
          owes_r[b]      <= 1'b0;
          not_ahead_r[b] <= 1'b1;
          forced_r[b]    <= 1'b0;
        end else if (refreshed) begin
          owed_r[b]      <= paid;
          owes_r[b]      <= paid > OWED_ZERO;
          not_ahead_r[b] <= paid >= OWED_ZERO;
          forced_r[b]    <= paid > limit;
        end else begin
          owed_r[b]      <= kept;
          owes_r[b]      <= kept > OWED_ZERO;
          not_ahead_r[b] <= kept >= OWED_ZERO;
          forced_r[b]    <= kept > limit;
        end
      end
    end
  end

  assign owes      = owes_r;
  assign not_ahead = not_ahead_r;
  assign o_forced  = forced_r;

  // ===========================================================================
  // Choice of bank
  // ===========================================================================

  logic [NUM_BANKS-1:0] force_pre;
  logic [NUM_BANKS-1:0] force_ref;
  logic [NUM_BANKS-1:0] opp_pending;
  logic [NUM_BANKS-1:0] opp_ref;

  // A held bank is passed over until its refresh is forced, because a REFPB
  // started just before the fill's data would hold its WR for t_rfcpb. Only a
  // forced refresh closes a row, so an open bank postpones until its row
  // closes by itself or the limit is reached.
  assign force_pre         = o_forced & i_bank_open & i_bank_pre_ok;
  assign force_ref         = o_forced & i_bank_act_ok;
  assign opp_pending       = owes & ~i_bank_open & ~i_bank_busy & ~i_row_hold;
  assign opp_ref           = opp_pending & i_bank_act_ok;

  assign o_force_pre_valid = (force_pre != '0);
  assign o_force_pre_bank  = lowest_bank(force_pre);

  // Forced refreshes rotate on a pointer of their own. With a short t_rfcpb
  // the lowest forced banks would otherwise be ready again before the others
  // get a turn, and after ref_postpone is lowered they would starve them.
  logic [BANK_W-1:0] force_rotate_r;
  logic              force_take;

  assign o_force_ref_valid = (force_ref != '0);
  assign o_force_ref_bank  = next_bank(force_ref, force_rotate_r);
  assign force_take        = (i_issue_cmd == CMD_REFPB) && !i_opp_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_rotate_r <= '0;
    end else if (force_take) begin
      force_rotate_r <= o_force_ref_bank + BANK_W'(1);
    end
  end

  // Refreshes under traffic rotate through the banks
  logic [BANK_W-1:0] rotate_r;

  assign o_opp_ref_pending = (opp_pending != '0);
  assign o_opp_ref_valid   = (opp_ref != '0);
  assign o_opp_ref_bank    = next_bank(opp_ref, rotate_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_r <= '0;
    end else if (i_opp_take) begin
      rotate_r <= o_opp_ref_bank + BANK_W'(1);
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  assign o_refab_ok = (|owes) && (&not_ahead);
  assign o_postpone = grow && (|owes);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A lowered postpone register can leave counts above the new limit. The
  // allowance that excuses them runs from the lowering, a tick in its cycle
  // included, to the first tick that finds no count above the limit. Where
  // t_refi is at least 4 x t_rfcpb + 256 it also ends after its third tick.
  // From its second tick on, a count above the limit must have been repaid
  // since the previous tick, and no count may pass the ceiling in force before
  // the lowering. A second lowering restarts it with the higher ceiling, and
  // SRX clears it with the counts.
  localparam int ALLOW_TICKS = 3;
  localparam int ALLOW_W = $clog2(ALLOW_TICKS + 1);
  localparam int TIMED_FACTOR = 4;
  localparam int TIMED_BASE = 256;

  logic signed [   OWED_W-1:0] last_limit_r;
  logic                        allow_r;
  logic        [  ALLOW_W-1:0] allow_ticks_r;
  logic signed [   OWED_W-1:0] allow_ceiling_r;
  logic        [NUM_BANKS-1:0] repaid_r;
  logic                        lowered;
  logic                        timed;
  logic                        excused;
  logic                        first_tick;
  logic        [  ALLOW_W-1:0] allow_ticks;
  logic        [NUM_BANKS-1:0] above;
  logic        [NUM_BANKS-1:0] refreshed_now;
  logic signed [   OWED_W-1:0] allow_ceiling;
  logic signed [   OWED_W-1:0] ceiling;

  assign lowered = limit < last_limit_r;
  assign timed = int'(i_t_refi) >= TIMED_FACTOR * int'(i_t_rfcpb) + TIMED_BASE;
  assign excused = lowered || allow_r;
  assign first_tick = lowered || (allow_ticks_r == '0);

  // ticks of the allowance, this one included
  assign allow_ticks = first_tick ? ALLOW_W'(1) :
      (allow_ticks_r == ALLOW_W'(ALLOW_TICKS)) ? allow_ticks_r : allow_ticks_r + ALLOW_W'(1);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      above[b] = owed_r[b] > limit;
      refreshed_now[b] = (i_issue_cmd == CMD_REFAB) ||
          ((i_issue_cmd == CMD_REFPB) && (i_issue_bank == BANK_W'(b)));
    end
  end

  // A lowering within a running allowance keeps its higher ceiling
  always_comb begin
    allow_ceiling = allow_ceiling_r;
    if (lowered) begin
      allow_ceiling = last_limit_r + OWED_ONE;
      if (allow_r && (allow_ceiling_r > allow_ceiling)) begin
        allow_ceiling = allow_ceiling_r;
      end
    end
  end

  // ceiling of a count that grows this cycle
  assign ceiling = (excused && (allow_ceiling > limit + OWED_ONE)) ? allow_ceiling :
      limit + OWED_ONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_limit_r    <= OWED_ZERO;
      allow_r         <= 1'b0;
      allow_ticks_r   <= '0;
      allow_ceiling_r <= OWED_ONE;
      repaid_r        <= '0;
    end else begin
      last_limit_r    <= limit;
      allow_ceiling_r <= allow_ceiling;
      if (i_issue_cmd == CMD_SRX) begin
        allow_r       <= 1'b0;
        allow_ticks_r <= '0;
      end else if (grow && excused) begin
        allow_r       <= (above != '0) && !(timed && (allow_ticks == ALLOW_W'(ALLOW_TICKS)));
        allow_ticks_r <= allow_ticks;
      end else if (lowered) begin
        allow_r       <= 1'b1;
        allow_ticks_r <= '0;
      end
      repaid_r <= grow ? '0 : (repaid_r | refreshed_now);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_owed_below_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[b] <= OWED_CEIL);

    a_owed_above_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[b] >= OWED_FLOOR);

    a_flags_match_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (owes[b] == (owed_r[b] > OWED_ZERO)) && (not_ahead[b] == (owed_r[b] >= OWED_ZERO)));

    a_forced_matches_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        limit
    ) |-> (o_forced[b] == (owed_r[b] > limit)));

    a_forced_refreshed_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_forced[b] && !excused |-> !grow);

    // a tick of the same cycle and its refresh are applied together
    a_lowered_repaid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grow && excused && !first_tick && above[b] |-> (repaid_r[b] || refreshed_now[b]));
  end

  a_refpb_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_cmd == CMD_REFPB) |-> owes[i_issue_bank]);

  a_refab_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_cmd == CMD_REFAB) |-> o_refab_ok);

  a_held_refreshed_when_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_issue_cmd == CMD_REFPB) && i_row_hold[i_issue_bank] |-> o_forced[i_issue_bank]);

  a_opp_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opp_take |-> (o_opp_ref_valid && (i_issue_cmd == CMD_REFPB)));

  a_force_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      force_take |-> (o_force_ref_valid && (i_issue_bank == o_force_ref_bank)));

  // A forced bank ready for its refresh is passed over by at most 15 forced
  // refreshes of other banks
  logic [BANK_W-1:0] passed_r[NUM_BANKS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || !force_ref[b] || refreshed_now[b]) begin
        passed_r[b] <= '0;
      end else if (force_take) begin
        passed_r[b] <= passed_r[b] + BANK_W'(1);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rotation
    a_forced_rotation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        force_ref[b] && force_take && (i_issue_bank != BANK_W'(b)) |->
        (passed_r[b] != BANK_W'(NUM_BANKS - 1)));
  end

  // The growth of every count is checked against the ceiling of its cycle
  logic signed [OWED_W-1:0] last_owed_r   [NUM_BANKS];
  logic signed [OWED_W-1:0] last_ceiling_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        last_owed_r[b] <= OWED_ZERO;
      end
      last_ceiling_r <= OWED_ONE;
    end else begin
      last_owed_r    <= owed_r;
      last_ceiling_r <= ceiling;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ceiling
    a_owed_within_postpone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (owed_r[b] > last_owed_r[b]) |-> (owed_r[b] <= last_ceiling_r));
  end

  // Interval tick spacing, from the t_refi loaded at the previous tick
  logic [REFI_W:0] since_tick_r;
  logic [REFI_W:0] spacing_r;
  logic            ticked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_init_done) begin
      since_tick_r <= '0;
      spacing_r    <= '0;
      ticked_r     <= 1'b0;
    end else if (tick) begin
      since_tick_r <= '0;
      spacing_r    <= (i_t_refi != '0) ? (REFI_W + 1)'(i_t_refi) : (REFI_W + 1)'(1);
      ticked_r     <= 1'b1;
    end else if (since_tick_r != '1) begin
      since_tick_r <= since_tick_r + (REFI_W + 1)'(1);
    end
  end

  a_tick_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ticked_r |-> (tick == ((since_tick_r + (REFI_W + 1)'(1)) == spacing_r)));
`endif

endmodule
