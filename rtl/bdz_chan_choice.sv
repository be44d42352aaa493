// =============================================================================
// bdz_chan_choice.sv : command choice and power state
// =============================================================================

module bdz_chan_choice
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // timers
    input logic [NUM_BANKS-1:0] i_bank_act_ok,
    input logic                 i_all_pre_ok,
    input logic                 i_act_ok,
    input logic                 i_nop_ok,
    input logic                 i_refpb_ok,
    input logic                 i_cke_ok,

    // queue
    input logic                 i_col_valid,
    input logic                 i_col_write,
    input logic [   BANK_W-1:0] i_col_bank,
    input logic [    COL_W-1:0] i_col_col,
    input logic [NUM_BANKS-1:0] i_col_banks,
    input logic                 i_act_valid,
    input logic [NUM_BANKS-1:0] i_act_banks,
    input logic [   BANK_W-1:0] i_act_bank,
    input logic [    ROW_W-1:0] i_act_row,
    input logic                 i_pre_valid,
    input logic [   BANK_W-1:0] i_pre_bank,

    // refresh
    input logic              i_force_pre_valid,
    input logic [BANK_W-1:0] i_force_pre_bank,
    input logic              i_force_ref_valid,
    input logic [BANK_W-1:0] i_force_ref_bank,
    input logic              i_opp_ref_pending,
    input logic              i_opp_ref_valid,
    input logic [BANK_W-1:0] i_opp_ref_bank,
    input logic              i_refab_ok,
    input logic              i_refresh_forced,
    input logic              i_refresh_yield,

    // idle state, and the row hold a cycle late
    input logic                 i_activity,
    input logic                 i_sr_want,
    input logic                 i_pd_want,
    input logic                 i_all_closed,
    input logic                 i_held_open,
    input logic                 i_hold_any,
    input logic                 i_hold_late,
    input logic                 i_idle_close_found,
    input logic [   BANK_W-1:0] i_idle_close_bank,
    input logic [NUM_BANKS-1:0] i_idle_close_banks,

    // request arriving this cycle
    input logic i_idle_spare,
    input logic i_refresh_spare,

    // command sent from the bypass a cycle ago
    input logic        i_late,
    input chan_issue_t i_late_issue,

    // chosen command
    output chan_issue_t                o_issue,
    output chan_decoded_t              o_decoded,
    output logic          [ ROW_W-1:0] o_issue_row,
    output dram_cmd_e                  o_refresh_cmd,
    output logic          [BANK_W-1:0] o_refresh_bank,
    output logic                       o_col_take,
    output logic                       o_opp_take,
    output chan_power_e                o_power
);

  chan_power_e power_r;

  // ===========================================================================
  // Command choice
  // ===========================================================================

  // Each command is picked as a flag of its own, in this order of priority:
  // column command, forced PRE, forced REFPB, ACT, PRE on conflict, then the
  // idle-time commands. The flags are exclusive, so the pins, timers, queue and
  // refresh counters each take only the commands they need, with the banks
  // one-hot, and no decode follows the pick.
  logic awake;
  logic act_go;
  logic row_quiet;
  logic quiet_prea;
  logic quiet_sre;
  logic quiet_refab;
  logic quiet_opp_ref;
  logic quiet_idle_pre;
  logic quiet_pde;
  logic pick_col;
  logic pick_force_pre;
  logic pick_force_ref;
  logic pick_act;
  logic pick_pre;
  logic pick_prea;
  logic pick_sre;
  logic pick_refab;
  logic pick_opp_ref;
  logic pick_idle_pre;
  logic pick_pde;
  logic pick_pdx;
  logic pick_srx;
  logic late_act;
  logic late_rd;

  assign awake  = i_init_done && (power_r != PWR_PD) && (power_r != PWR_SR) && i_nop_ok && !i_late;
  assign act_go = i_act_valid && i_act_ok;

  // idle-time commands, from flops and timers only
  always_comb begin
    quiet_prea     = 1'b0;
    quiet_sre      = 1'b0;
    quiet_refab    = 1'b0;
    quiet_opp_ref  = 1'b0;
    quiet_idle_pre = 1'b0;
    quiet_pde      = 1'b0;
    if (i_sr_want && !i_all_closed) begin
      quiet_prea = i_all_pre_ok && !i_hold_any;
    end else if (i_sr_want) begin
      quiet_sre = (i_bank_act_ok == '1) && i_refpb_ok && !i_hold_any;
    end else if (!i_activity && !i_refresh_yield && i_all_closed && i_refab_ok && !i_hold_any) begin
      quiet_refab = (i_bank_act_ok == '1) && i_refpb_ok;
    end else if (!i_refresh_yield && (i_activity ? i_opp_ref_valid :
                 (i_opp_ref_pending && (i_held_open || i_all_closed)))) begin
      // REFPB serves a held row, and banks that owe more than the rest, which
      // REFAB would take below zero. An idle channel stays here through the
      // tRP or tRFCpb of a bank that owes, so PDE cannot overtake its refresh.
      quiet_opp_ref = i_opp_ref_valid;
    end else if (i_idle_close_found) begin
      quiet_idle_pre = 1'b1;
    end else begin
      quiet_pde = i_pd_want && i_refpb_ok;
    end
  end

  assign row_quiet = !i_col_valid && !i_force_pre_valid && !i_force_ref_valid && !act_go && !i_pre_valid;

  // Banks that PREA or an idle PRE would close, formed ahead of the queue's
  // late flags, so that row_quiet alone gates them on their way to the timers
  logic [NUM_BANKS-1:0] quiet_pre_banks;

  always_comb begin
    quiet_pre_banks = '0;
    if (awake && quiet_prea) begin
      quiet_pre_banks = '1;
    end else if (awake && quiet_idle_pre && !i_idle_spare) begin
      quiet_pre_banks = i_idle_close_banks;
    end
  end

  assign pick_col = awake && i_col_valid;
  assign pick_force_pre = awake && !i_col_valid && i_force_pre_valid;
  assign pick_force_ref = awake && !i_col_valid && !i_force_pre_valid && i_force_ref_valid;
  assign pick_act = awake && !i_col_valid && !i_force_pre_valid && !i_force_ref_valid && act_go;
  assign pick_pre       = awake && !i_col_valid && !i_force_pre_valid && !i_force_ref_valid && !act_go &&
      i_pre_valid;
  assign pick_prea = awake && row_quiet && quiet_prea;
  assign pick_sre = awake && row_quiet && quiet_sre;
  assign pick_refab = awake && row_quiet && quiet_refab;
  // A request arriving in this cycle can still hold back an unforced REFPB or
  // an idle PRE. Its bank comes late from the input, so these two picks are
  // gated last and the cycle then stays NOP.
  assign pick_opp_ref = awake && row_quiet && quiet_opp_ref && !i_refresh_spare;
  assign pick_idle_pre = awake && row_quiet && quiet_idle_pre && !i_idle_spare;
  assign pick_pde = awake && row_quiet && quiet_pde;
  assign pick_pdx       = i_init_done && (power_r == PWR_PD) && i_cke_ok &&
      (i_activity || i_refresh_forced || i_sr_want);
  assign pick_srx = i_init_done && (power_r == PWR_SR) && i_cke_ok && (i_activity || i_hold_late);

  assign late_act = i_late && (i_late_issue.cmd == CMD_ACT);
  assign late_rd = i_late && (i_late_issue.cmd == CMD_RD);

  assign o_col_take = pick_col;
  assign o_opp_take = pick_opp_ref;

  // command for the pins
  always_comb begin
    o_issue = i_late ? i_late_issue : '{cmd: CMD_NOP, default: '0};
    if (pick_col) begin
      o_issue.cmd  = i_col_write ? CMD_WR : CMD_RD;
      o_issue.bank = i_col_bank;
      o_issue.col  = i_col_col;
    end else if (pick_force_pre) begin
      o_issue.cmd  = CMD_PRE;
      o_issue.bank = i_force_pre_bank;
    end else if (pick_force_ref) begin
      o_issue.cmd  = CMD_REFPB;
      o_issue.bank = i_force_ref_bank;
    end else if (pick_act) begin
      o_issue.cmd  = CMD_ACT;
      o_issue.bank = i_act_bank;
      o_issue.row  = i_act_row;
    end else if (pick_pre) begin
      o_issue.cmd  = CMD_PRE;
      o_issue.bank = i_pre_bank;
    end else if (pick_prea) begin
      o_issue.cmd = CMD_PREA;
    end else if (pick_sre) begin
      o_issue.cmd = CMD_SRE;
    end else if (pick_refab) begin
      o_issue.cmd = CMD_REFAB;
    end else if (pick_opp_ref) begin
      o_issue.cmd  = CMD_REFPB;
      o_issue.bank = i_opp_ref_bank;
    end else if (pick_idle_pre) begin
      o_issue.cmd  = CMD_PRE;
      o_issue.bank = i_idle_close_bank;
    end else if (pick_pde) begin
      o_issue.cmd = CMD_PDE;
    end else if (pick_pdx) begin
      o_issue.cmd = CMD_PDX;
    end else if (pick_srx) begin
      o_issue.cmd = CMD_SRX;
    end
  end

  // the same command for the timers and the queue
  always_comb begin
    o_decoded.act = pick_act ? i_act_banks : '0;
    if (late_act) begin
      o_decoded.act = NUM_BANKS'(1) << i_late_issue.bank;
    end
    o_decoded.rd = (pick_col && !i_col_write) ? i_col_banks : '0;
    if (late_rd) begin
      o_decoded.rd = NUM_BANKS'(1) << i_late_issue.bank;
    end
    o_decoded.wr = (pick_col && i_col_write) ? i_col_banks : '0;
    o_decoded.pre = (pick_force_pre ? (NUM_BANKS'(1) << i_force_pre_bank) : '0) |
        (pick_pre ? (NUM_BANKS'(1) << i_pre_bank) : '0) | (row_quiet ? quiet_pre_banks : '0);
    o_decoded.refpb = (pick_force_ref ? (NUM_BANKS'(1) << i_force_ref_bank) : '0) |
        (pick_opp_ref ? (NUM_BANKS'(1) << i_opp_ref_bank) : '0);
    o_decoded.any_act = pick_act || late_act;
    o_decoded.any_rd = (pick_col && !i_col_write) || late_rd;
    o_decoded.any_wr = pick_col && i_col_write;
    o_decoded.any_refpb = pick_force_ref || pick_opp_ref;
    o_decoded.prea = pick_prea;
    o_decoded.refab = pick_refab;
    o_decoded.pdx = pick_pdx;
    o_decoded.srx = pick_srx;
    o_decoded.power_entry = pick_pde || pick_sre;
  end

  assign o_issue_row = i_late ? i_late_issue.row : i_act_row;

  // the refresh counters see only refresh commands and SRX
  always_comb begin
    o_refresh_cmd  = CMD_NOP;
    o_refresh_bank = pick_force_ref ? i_force_ref_bank : i_opp_ref_bank;
    if (pick_refab) begin
      o_refresh_cmd = CMD_REFAB;
    end else if (pick_force_ref || pick_opp_ref) begin
      o_refresh_cmd = CMD_REFPB;
    end else if (pick_srx) begin
      o_refresh_cmd = CMD_SRX;
    end
  end

  // ===========================================================================
  // Power state
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_r <= PWR_UP;
    end else begin
      if (pick_pde) begin
        power_r <= PWR_PD;
      end else if (pick_sre) begin
        power_r <= PWR_SR;
      end else if (pick_pdx || pick_srx) begin
        power_r <= PWR_UP;
      end
    end
  end


  assign o_power = power_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        pick_col,
        pick_force_pre,
        pick_force_ref,
        pick_act,
        pick_pre,
        pick_prea,
        pick_sre,
        pick_refab,
        pick_opp_ref,
        pick_idle_pre,
        pick_pde,
        pick_pdx,
        pick_srx,
        i_late
      }
  ));

  a_decoded_matches_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_decoded.any_act == (o_issue.cmd == CMD_ACT)) && (o_decoded.any_rd == (o_issue.cmd == CMD_RD)) &&
      (o_decoded.any_wr == (o_issue.cmd == CMD_WR)) && (o_decoded.any_refpb == (o_issue.cmd == CMD_REFPB)) &&
      (o_decoded.prea == (o_issue.cmd == CMD_PREA)) && (o_decoded.refab == (o_issue.cmd == CMD_REFAB)) &&
      (o_decoded.pdx == (o_issue.cmd == CMD_PDX)) && (o_decoded.srx == (o_issue.cmd == CMD_SRX)) &&
      (o_decoded.power_entry == (o_issue.cmd inside {CMD_PDE, CMD_SRE})) &&
      (o_decoded.act == ((o_issue.cmd == CMD_ACT) ? (NUM_BANKS'(1) << o_issue.bank) : '0)) &&
      (o_decoded.rd == ((o_issue.cmd == CMD_RD) ? (NUM_BANKS'(1) << o_issue.bank) : '0)) &&
      (o_decoded.wr == ((o_issue.cmd == CMD_WR) ? (NUM_BANKS'(1) << o_issue.bank) : '0)) &&
      (o_decoded.refpb == ((o_issue.cmd == CMD_REFPB) ? (NUM_BANKS'(1) << o_issue.bank) : '0)) &&
      (o_decoded.pre == ((o_issue.cmd == CMD_PREA) ? '1 :
                         (o_issue.cmd == CMD_PRE) ? (NUM_BANKS'(1) << o_issue.bank) : '0)));

  a_refresh_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_refresh_cmd == ((o_issue.cmd inside {CMD_REFAB, CMD_REFPB, CMD_SRX}) ? o_issue.cmd : CMD_NOP)) &&
      ((o_refresh_cmd != CMD_REFPB) || (o_refresh_bank == o_issue.bank)));

  a_unforced_refresh_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick_refab || pick_opp_ref) |-> !i_refresh_yield);

  a_idle_close_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_idle_pre |-> (i_idle_close_banks == (NUM_BANKS'(1) << i_idle_close_bank)));

  a_act_row_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_issue.cmd == CMD_ACT) |-> (o_issue_row == o_issue.row));
`endif

endmodule
