// =============================================================================
// bdz_chan_refresh_formal.sv : refresh owed-count bounds proof harness
// =============================================================================

module bdz_chan_refresh_formal
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
#(
    parameter int REFI_MAX = 6
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [REFI_W-1:0] i_t_refi,
    input logic [       7:0] i_t_rfcpb,
    input logic [       3:0] i_ref_postpone,
    input logic              i_init_set,

    // channel choice
    input logic [    CMD_W-1:0] i_cmd,
    input logic [   BANK_W-1:0] i_bank,
    input logic                 i_opp_take,
    input logic [NUM_BANKS-1:0] i_bank_open,
    input logic [NUM_BANKS-1:0] i_bank_act_ok,
    input logic [NUM_BANKS-1:0] i_bank_pre_ok,
    input logic [NUM_BANKS-1:0] i_bank_busy,
    input logic [NUM_BANKS-1:0] i_row_hold
);

  // ===========================================================================
  // Channel state
  // ===========================================================================

  logic                   past_valid = 1'b0;
  logic                   init_done_r;
  logic                   self_refresh_r;
  logic      [REFI_W-1:0] t_refi_r;
  logic      [       3:0] ref_postpone_r;
  dram_cmd_e              cmd;

  assign cmd = dram_cmd_e'(i_cmd);

  always_ff @(posedge i_clk) begin
    past_valid     <= 1'b1;
    t_refi_r       <= i_t_refi;
    ref_postpone_r <= i_ref_postpone;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r    <= 1'b0;
      self_refresh_r <= 1'b0;
    end else begin
      init_done_r <= init_done_r || i_init_set;
      if (cmd == CMD_SRE) begin
        self_refresh_r <= 1'b1;
      end else if (cmd == CMD_SRX) begin
        self_refresh_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [NUM_BANKS-1:0] forced;
  logic                 force_pre_valid;
  logic [   BANK_W-1:0] force_pre_bank;
  logic                 force_ref_valid;
  logic [   BANK_W-1:0] force_ref_bank;
  logic                 opp_ref_pending;
  logic                 opp_ref_valid;
  logic [   BANK_W-1:0] opp_ref_bank;
  logic                 refab_ok;
  logic                 postpone;

  bdz_chan_refresh u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_t_refi         (i_t_refi),
      .i_t_rfcpb        (i_t_rfcpb),
      .i_ref_postpone   (i_ref_postpone),
      .i_init_done      (init_done_r),
      .i_self_refresh   (self_refresh_r),
      .i_issue_cmd      (cmd),
      .i_issue_bank     (i_bank),
      .i_opp_take       (i_opp_take),
      .i_bank_open      (i_bank_open),
      .i_bank_act_ok    (i_bank_act_ok),
      .i_bank_pre_ok    (i_bank_pre_ok),
      .i_bank_busy      (i_bank_busy),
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

  // ===========================================================================
  // Interval reference
  // ===========================================================================

  // Cycles since the last interval tick, to check the tick spacing
  logic [REFI_W-1:0] since_r;
  logic              ticked_r;
  logic              tick;

  assign tick = u_dut.tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !init_done_r) begin
      since_r  <= '0;
      ticked_r <= 1'b0;
    end else if (tick) begin
      since_r  <= '0;
      ticked_r <= 1'b1;
    end else if (since_r != '1) begin
      since_r <= since_r + REFI_W'(1);
    end
  end

  // Owed count per bank, from the interval ticks and the refreshes issued
  logic signed [NUM_BANKS-1:0][OWED_W-1:0] model_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_owed_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (cmd == CMD_SRX) begin
          model_owed_r[b] <= '0;
        end else begin
          model_owed_r[b] <= model_owed_r[b] + OWED_W'(u_dut.grow) -
              OWED_W'((cmd == CMD_REFAB) || ((cmd == CMD_REFPB) && (int'(i_bank) == b)));
        end
      end
    end
  end

  // ===========================================================================
  // Channel behaviour
  // ===========================================================================

  logic signed [OWED_W-1:0] ceiling;

  assign ceiling = (ref_postpone_r > 4'(POSTPONE_MAX)) ? OWED_W'(POSTPONE_MAX + 1) :
      OWED_W'(ref_postpone_r) + OWED_W'(1);

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_t_refi == t_refi_r);
      assume (i_ref_postpone == ref_postpone_r);
    end
    assume ((i_t_refi >= REFI_W'(2)) && (i_t_refi <= REFI_W'(REFI_MAX)));
    assume (i_cmd <= CMD_W'(CMD_SRX));

    // command legality as the scheduler issues it
    if (!init_done_r) begin
      assume (cmd == CMD_NOP);
    end
    if (self_refresh_r) begin
      assume ((cmd == CMD_NOP) || (cmd == CMD_SRX));
    end else begin
      assume (cmd != CMD_SRX);
    end
    if (cmd == CMD_REFPB) begin
      assume ((force_ref_valid && (i_bank == force_ref_bank)) ||
              (i_opp_take && opp_ref_valid && (i_bank == opp_ref_bank)));
    end
    assume (!i_opp_take || (cmd == CMD_REFPB));
    assume ((cmd != CMD_REFAB) || refab_ok);

    // A forced bank is refreshed before the next interval tick
    assume (!(u_dut.grow && (forced != '0)));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (u_dut.owed_r[b] == model_owed_r[b]);
        assert (u_dut.owed_r[b] >= -OWED_W'(1));
        assert (u_dut.owed_r[b] <= ceiling);
      end
      if (init_done_r) begin
        assert (since_r < t_refi_r);
        assert (!(tick && ticked_r) || (since_r == t_refi_r - REFI_W'(1)));
      end

      cover (u_dut.owed_r[3] == ceiling);
      cover (u_dut.owed_r[5] == -OWED_W'(1));
      cover (self_refresh_r && (cmd == CMD_SRX));
    end
  end

endmodule
