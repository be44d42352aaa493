// =============================================================================
// bdz_chan_sched_formal.sv : channel scheduler completion bound harness
// =============================================================================

module bdz_chan_sched_formal
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
#(
    parameter int QUEUE_SLOTS  = 2,
    parameter int AGE_CAP      = 2,
    parameter int REF_POSTPONE = 0,
    parameter int T_REFI       = 40,

    // bound checked, zero for the specification's T_CH
    parameter int BOUND        = 0,

    // check only waits that meet no forced refresh
    parameter bit NOT_FORCED   = 1'b0,

    // one read stream to the last bank
    parameter bit WITNESS      = 1'b0,

    // corners to reach: refresh and age cap (0), or stalls and long waits
    // (1) with requests to bank 0 only and the first tick late
    parameter bit WAIT_CORNERS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests, two rows and two columns per bank
    input logic              i_req_valid,
    input logic              i_req_write,
    input logic [BANK_W-1:0] i_req_bank,
    input logic              i_req_row,
    input logic              i_req_col,

    // slice side
    input logic                 i_rsp_ready,
    input logic [NUM_BANKS-1:0] i_row_hold,
    input logic                 i_wake,

    // refresh interval while the DRAM initializes, which sets the tick phase
    input logic [REFI_W-1:0] i_init_refi,

    // request followed by the bound check
    input logic i_watch
);

  // ===========================================================================
  // Register values
  // ===========================================================================

  localparam dram_timing_t TIMING = '{
      t_rcd   : 6'd1,
      t_rp    : 6'd1,
      t_ras   : 6'd1,
      t_rc    : 7'd2,
      t_rl    : 5'd2,
      t_wl    : 5'd2,
      t_ccd   : 4'd2,
      t_rrd   : 4'd1,
      t_faw   : 6'd4,
      t_wr    : 6'd1,
      t_rtp   : 5'd1,
      t_wtr   : 5'd1,
      t_rtw   : 5'd2,
      t_refi  : 12'(T_REFI),
      t_rfcab : 9'd1,
      t_rfcpb : 8'd1,
      t_xp    : 5'd1,
      t_xs    : 9'd1,
      t_cke   : 4'd1,
      t_init  : 10'd1
  };

  localparam chan_cfg_t CFG = '{
      tm          : TIMING,
      age_cap     : 10'(AGE_CAP),
      row_idle    : 8'd2,
      wr_hi       : 6'd1,
      wr_lo       : 6'd0,
      ref_postpone: 4'(REF_POSTPONE),
      pd_enable   : 1'b0,
      pd_idle     : 10'd0,
      sr_enable   : 1'b0,
      sr_idle     : 16'd0
  };

  // Completion bound of the interface specification (section 10.2), with the
  // queue depth of this build in place of Q_CH
  localparam int P_REF = (REF_POSTPONE > POSTPONE_MAX) ? POSTPONE_MAX : REF_POSTPONE;
  localparam int T_RCD_SEEN = (int'(TIMING.t_rcd) > 3) ? int'(TIMING.t_rcd) : 3;
  localparam int T_WR_SPAN = int'(TIMING.t_wl) + 2 + int'(TIMING.t_wr);
  localparam int T_CLOSE = T_RCD_SEEN + ((T_WR_SPAN > int'(TIMING.t_rtp)) ? T_WR_SPAN :
                                        int'(TIMING.t_rtp)) + int'(TIMING.t_rp);
  localparam int T_CYCLE = (int'(TIMING.t_rc) > int'(TIMING.t_ras) + int'(TIMING.t_rp)) ?
      int'(TIMING.t_rc) : (int'(TIMING.t_ras) + int'(TIMING.t_rp));
  localparam int C_ACT = (T_CYCLE > T_CLOSE) ? T_CYCLE : T_CLOSE;
  localparam int C_CMD = C_ACT +
      ((int'(TIMING.t_rtw) > int'(TIMING.t_wl) + 2 + int'(TIMING.t_wtr)) ? int'(TIMING.t_rtw) :
       (int'(TIMING.t_wl) + 2 + int'(TIMING.t_wtr)));
  localparam int T_BURST = 2 * NUM_BANKS + C_ACT + T_RCD_SEEN + int'(TIMING.t_rfcpb) +
      int'(TIMING.t_rrd);
  localparam int T_REF = (int'(TIMING.t_rfcab) > T_BURST) ? int'(TIMING.t_rfcab) : T_BURST;
  localparam int T_BASE = AGE_CAP + QUEUE_SLOTS * C_CMD + int'(TIMING.t_cke) + int'(TIMING.t_xs);
  localparam int T_REFI_FREE = int'(TIMING.t_refi) - T_REF;

  // T_CH is defined only while t_refi exceeds T_REF
  localparam int T_CH = (T_REFI_FREE <= 0) ? 0 :
      (T_BASE * int'(TIMING.t_refi) + T_REFI_FREE - 1) / T_REFI_FREE + (P_REF + 1) * T_REF;
  localparam int LIMIT = (BOUND > 0) ? BOUND : T_CH;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  creq_t                      req;
  logic                       req_ready;
  logic                       rsp_valid;
  crsp_t                      rsp;
  logic                       wr_rel_valid;
  logic  [       WSLOT_W-1:0] wr_rel_wslot;
  chan_event_t                events;
  logic                       dram_rst_n;
  logic  [         CMD_W-1:0] dram_cmd;
  logic  [        BANK_W-1:0] dram_bank;
  logic  [         ROW_W-1:0] dram_row;
  logic  [         COL_W-1:0] dram_col;
  logic                       dram_wvalid;
  logic  [        DATA_W-1:0] dram_wdata;
  logic  [  BEAT_CHECK_W-1:0] dram_wcheck;
  logic  [WORDS_PER_BEAT-1:0] dram_wmask;
  logic                       dram_rvalid;

  // The interval register may hold another value until the DRAM is
  // initialized, so the first tick can fall at any point of the proof.
  chan_cfg_t cfg;

  always_comb begin
    cfg = CFG;
    if (!u_dut.init_done_r) begin
      cfg.tm.t_refi = i_init_refi;
    end
  end

  always_comb begin
    req       = '0;
    req.write = i_req_write;
    req.bank  = i_req_bank;
    req.row   = ROW_W'(i_req_row);
    req.col   = COL_W'(i_req_col);
    req.wmask = '1;
  end

  bdz_chan_sched #(
      .QUEUE_SLOTS(QUEUE_SLOTS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .i_req         (req),
      .i_req_data    ('0),
      .i_req_check   ('0),
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp         (rsp),
      .o_wr_rel_valid(wr_rel_valid),
      .o_wr_rel_wslot(wr_rel_wslot),
      .i_row_hold    (i_row_hold),
      .i_wake        (i_wake),
      .i_inj_valid   (1'b0),
      .i_inj_double  (1'b0),
      .o_event       (events),
      .o_dram_rst_n  (dram_rst_n),
      .o_dram_cmd    (dram_cmd),
      .o_dram_bank   (dram_bank),
      .o_dram_row    (dram_row),
      .o_dram_col    (dram_col),
      .o_dram_wvalid (dram_wvalid),
      .o_dram_wdata  (dram_wdata),
      .o_dram_wcheck (dram_wcheck),
      .o_dram_wmask  (dram_wmask),
      .i_dram_rvalid (dram_rvalid),
      .i_dram_rdata  ('0),
      .i_dram_rcheck ('0)
  );

  // ===========================================================================
  // Stacked DRAM
  // ===========================================================================

  // Two read beats t_rl cycles after each RD on the pins
  logic [WL_MAX+1:0] read_beats_r;

  always_ff @(posedge i_clk) begin
    if (!dram_rst_n) begin
      read_beats_r <= '0;
    end else begin
      read_beats_r <= (read_beats_r >> 1) |
          ((dram_cmd == CMD_RD) ? ((WL_MAX + 2)'(3) << (TIMING.t_rl - 5'd1)) : '0);
    end
  end

  assign dram_rvalid = read_beats_r[0];

  // ===========================================================================
  // Watched request
  // ===========================================================================

  // A queue entry is followed from the cycle after its handshake until its
  // column command is issued, which is the cycle before the entry is free.
  // The wait counts the cycles from the handshake.
  logic                   past_valid = 1'b0;
  logic [QUEUE_SLOTS-1:0] entry_valid;
  logic [QUEUE_SLOTS-1:0] entry_valid_r;
  logic [QUEUE_SLOTS-1:0] entry_new;
  logic                   watch_r;
  logic                   watched_r;
  logic [QUEUE_SLOTS-1:0] watch_slot_r;
  logic [            7:0] wait_r;
  logic [            7:0] stall_r;
  logic                   forced_seen_r;
  logic                   watch_live;
  logic                   rsp_stall;

  // a bank forced in the handshake cycle counts for the new entry
  logic forced_before_r;

  always_ff @(posedge i_clk) begin
    forced_before_r <= (u_dut.forced != '0);
  end

  assign entry_valid = u_dut.u_queue.valid_r;
  assign entry_new   = entry_valid & ~entry_valid_r;
  assign watch_live  = watch_r && ((entry_valid & watch_slot_r) != '0);
  assign rsp_stall   = rsp_valid && !i_rsp_ready;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    if (!i_rst_n) begin
      entry_valid_r <= '0;
      watch_r       <= 1'b0;
      watched_r     <= 1'b0;
      watch_slot_r  <= '0;
      wait_r        <= '0;
      stall_r       <= '0;
      forced_seen_r <= 1'b0;
    end else begin
      entry_valid_r <= entry_valid;
      if (!watched_r && i_watch && (entry_new != '0)) begin
        watch_r      <= 1'b1;
        watched_r    <= 1'b1;
        watch_slot_r <= entry_new;
        wait_r        <= 8'd2;
        stall_r       <= 8'(rsp_stall);
        forced_seen_r <= forced_before_r || (u_dut.forced != '0);
      end else if (watch_live) begin
        wait_r        <= wait_r + 8'd1;
        stall_r       <= stall_r + 8'(rsp_stall);
        forced_seen_r <= forced_seen_r || (u_dut.forced != '0);
      end else begin
        watch_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Refresh against requests
  // ===========================================================================

  // Cycles since the last wake hint, counted up to past the hold
  logic [WAKE_W:0] since_wake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_wake_r <= '1;
    end else if (i_wake) begin
      since_wake_r <= '0;
    end else if (since_wake_r != '1) begin
      since_wake_r <= since_wake_r + 1'b1;
    end
  end

  // A refresh that could still be postponed, as picked
  logic unforced_refresh;

  assign unforced_refresh = u_dut.decoded.refab || ((u_dut.decoded.refpb & ~u_dut.forced) != '0);

  // Queued requests whose row is not open, in banks that are not forced
  logic [QUEUE_SLOTS-1:0] entry_wants_row;

  always_comb begin
    for (int i = 0; i < QUEUE_SLOTS; i++) begin
      entry_wants_row[i] = u_dut.u_queue.valid_r[i] &&
          !u_dut.forced[u_dut.u_queue.entry_r[i].bank] &&
          !(u_dut.bank_open[u_dut.u_queue.entry_r[i].bank] &&
            (u_dut.open_row[u_dut.u_queue.entry_r[i].bank] == u_dut.u_queue.entry_r[i].row));
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle only
  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    assume ((i_init_refi >= REFI_W'(REFI_LEAD + 1)) && (i_init_refi <= REFI_W'(T_REFI)));

    if (WAIT_CORNERS) begin
      assume ((i_req_bank == '0) && (i_row_hold == '0) && !i_wake);
      assume (i_init_refi == REFI_W'(T_REFI));
    end

    if (WITNESS) begin
      assume (i_req_valid && !i_req_write && (i_req_bank == BANK_W'(NUM_BANKS - 1)));
      assume (!i_req_row && !i_req_col && i_rsp_ready && (i_row_hold == '0) && !i_wake);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      // no power-down or self-refresh in the proof
      assert (u_dut.power == PWR_UP);

      // at most one new entry per cycle
      assert ((entry_new & (entry_new - 1'b1)) == '0);

      // no postponable refresh while a request wants its row, or while an
      // empty queue has had a hint in the hold time
      if (unforced_refresh) begin
        assert (!u_dut.queue_empty || (!i_wake && (since_wake_r >= (WAKE_W + 1)'(WAKE_HOLD))));
        assert (entry_wants_row == '0);
      end

      // rows close for a request, an idle time or a forced refresh only
      assert ((u_dut.decoded.pre & ~(u_dut.forced | u_dut.bank_busy | u_dut.idle_close)) == '0);

      // queued request issued within the bound
      if (watch_live && !(NOT_FORCED && forced_seen_r)) begin
        assert (int'(wait_r) <= LIMIT + int'(stall_r));
      end
    end
  end

  // ===========================================================================
  // Corners
  // ===========================================================================

  always_comb begin
    if (past_valid && i_rst_n) begin
      if (!WAIT_CORNERS) begin
        cover (watch_live && u_dut.u_queue.cap_r);
        cover (watch_live && ((u_dut.forced & (NUM_BANKS'(1) << u_dut.u_queue.entry_r[0].bank))
                              != '0) && watch_slot_r[0]);
      end else begin
        cover (watch_live && !forced_seen_r && (wait_r >= 8'd8));
        cover (watch_live && (stall_r >= 8'd2));
      end
    end
  end

endmodule
