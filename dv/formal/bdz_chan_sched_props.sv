// =============================================================================
// bdz_chan_sched_props.sv : channel request completion bound checker
// =============================================================================

module bdz_chan_sched_props
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
#(
    parameter int QUEUE_SLOTS = 32
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input chan_cfg_t                     cfg_r,
    input logic                          init_done_r,
    input logic        [QUEUE_SLOTS-1:0] valid_r,
    input logic                          o_rsp_valid,
    input logic                          i_rsp_ready,
    input logic                          refresh_grow,
    input logic signed [     OWED_W-1:0] owed_r      [NUM_BANKS]
);

  // ===========================================================================
  // Bound of the registers in use
  // ===========================================================================

  // T_CH of the interface specification (section 10.2), with the queue depth
  // of this build in place of Q_CH and the postponement P given. It is zero
  // where t_refi does not exceed T_REF, which the formula does not cover.
  function automatic int bound_of(input chan_cfg_t cfg, input int postpone);
    int span;
    int c_act;
    int c_cmd;
    int t_ref;
    int base;
    int free;
    span = int'(cfg.tm.t_wl) + 2 + int'(cfg.tm.t_wr);
    if (int'(cfg.tm.t_rtp) > span) span = int'(cfg.tm.t_rtp);
    c_act = ((int'(cfg.tm.t_rcd) > 3) ? int'(cfg.tm.t_rcd) : 3) + span + int'(cfg.tm.t_rp);
    if (int'(cfg.tm.t_ras) + int'(cfg.tm.t_rp) > c_act) begin
      c_act = int'(cfg.tm.t_ras) + int'(cfg.tm.t_rp);
    end
    if (int'(cfg.tm.t_rc) > c_act) c_act = int'(cfg.tm.t_rc);
    if (int'(cfg.tm.t_rtw) > int'(cfg.tm.t_wl) + 2 + int'(cfg.tm.t_wtr)) begin
      c_cmd = c_act + int'(cfg.tm.t_rtw);
    end else begin
      c_cmd = c_act + int'(cfg.tm.t_wl) + 2 + int'(cfg.tm.t_wtr);
    end
    t_ref = 2 * NUM_BANKS + c_act + ((int'(cfg.tm.t_rcd) > 3) ? int'(cfg.tm.t_rcd) : 3) +
        int'(cfg.tm.t_rfcpb) + int'(cfg.tm.t_rrd);
    if (int'(cfg.tm.t_rfcab) > t_ref) t_ref = int'(cfg.tm.t_rfcab);
    base = int'(cfg.age_cap) + QUEUE_SLOTS * c_cmd + int'(cfg.tm.t_cke) + int'(cfg.tm.t_xs);
    free = int'(cfg.tm.t_refi) - t_ref;
    if (free <= 0) return 0;
    return (base * int'(cfg.tm.t_refi) + free - 1) / free + (postpone + 1) * t_ref;
  endfunction

  int        postpone;
  int        bound;
  chan_cfg_t cfg_last_r;

  assign postpone = (int'(cfg_r.ref_postpone) > POSTPONE_MAX) ? POSTPONE_MAX :
      int'(cfg_r.ref_postpone);
  assign bound = bound_of(cfg_r, postpone);

  // ===========================================================================
  // Postponement after a lowering
  // ===========================================================================

  // A lowering of P opens a window that the first refresh tick finding no
  // count above the new P closes. A request queued in it is bound with the
  // highest P since just before the lowering, because its bank may still owe
  // that many refreshes.
  int   postpone_last_r;
  logic window_r;
  int   window_postpone_r;
  logic lowered;
  logic window;
  int   window_postpone;
  logic any_above;

  assign lowered = init_done_r && (postpone < postpone_last_r);
  assign window  = lowered || window_r;

  always_comb begin
    window_postpone = window_r ? window_postpone_r : postpone;
    if (lowered && (postpone_last_r > window_postpone)) window_postpone = postpone_last_r;
    if (postpone > window_postpone) window_postpone = postpone;
    any_above = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(owed_r[b]) > postpone) any_above = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      postpone_last_r   <= 0;
      window_r          <= 1'b0;
      window_postpone_r <= 0;
    end else begin
      postpone_last_r   <= postpone;
      window_r          <= window && !(refresh_grow && !any_above);
      window_postpone_r <= window_postpone;
    end
  end

  // ===========================================================================
  // Wait of every queue entry
  // ===========================================================================

  // An entry is timed from the cycle after its handshake to the cycle of its
  // column command. The bound holds only while the registers keep their
  // values, so an entry that sees a change is not checked.
  logic [QUEUE_SLOTS-1:0] valid_last_r;
  int                     wait_r       [QUEUE_SLOTS];
  int                     stall_r      [QUEUE_SLOTS];
  logic [QUEUE_SLOTS-1:0] exempt_r;
  int                     bound_r      [QUEUE_SLOTS];
  logic                   cfg_change;
  logic                   rsp_stall;

  assign cfg_change = (cfg_r != cfg_last_r) || !init_done_r || (bound == 0);
  assign rsp_stall  = o_rsp_valid && !i_rsp_ready;

  always_ff @(posedge i_clk) begin
    cfg_last_r <= cfg_r;
    if (!i_rst_n) begin
      valid_last_r <= '0;
      exempt_r     <= '0;
      for (int i = 0; i < QUEUE_SLOTS; i++) begin
        wait_r[i]  <= 0;
        stall_r[i] <= 0;
        bound_r[i] <= 0;
      end
    end else begin
      valid_last_r <= valid_r;
      for (int i = 0; i < QUEUE_SLOTS; i++) begin
        if (valid_r[i] && !valid_last_r[i]) begin
          wait_r[i]   <= 2;
          stall_r[i]  <= int'(rsp_stall);
          exempt_r[i] <= cfg_change;
          bound_r[i]  <= window ? bound_of(cfg_r, window_postpone) : bound;
        end else if (valid_r[i]) begin
          wait_r[i]   <= wait_r[i] + 1;
          stall_r[i]  <= stall_r[i] + int'(rsp_stall);
          exempt_r[i] <= exempt_r[i] || cfg_change;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar i = 0; i < QUEUE_SLOTS; i++) begin : g_entry
    a_chan_issue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[i] && valid_last_r[i] && !exempt_r[i]) |-> (wait_r[i] <= bound_r[i] + stall_r[i]));
  end

  // activity counts, printed so that a run that checked nothing is seen
  int unsigned checked = 0;
  int unsigned exempt = 0;
  int          peak = 0;
  int          peak_bound = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int i = 0; i < QUEUE_SLOTS; i++) begin
        if (valid_last_r[i] && !valid_r[i]) begin
          if (exempt_r[i]) begin
            exempt <= exempt + 1;
          end else begin
            checked <= checked + 1;
            if (wait_r[i] - 1 - stall_r[i] > peak) begin
              peak       <= wait_r[i] - 1 - stall_r[i];
              peak_bound <= bound_r[i];
            end
          end
        end
      end
    end
  end

  final $display("%m: %0d queued requests checked against the bound, %0d not (register change), longest wait %0d of bound %0d",
                 checked, exempt, peak, peak_bound);

endmodule
