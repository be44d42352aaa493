// =============================================================================
// bdz_chan_timing.sv : bank state and DRAM timing counters
// =============================================================================

module bdz_chan_timing
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input chan_waits_t                  i_waits,
    input logic        [ROW_IDLE_W-1:0] i_row_idle,

    // command issued this cycle, decoded
    input chan_decoded_t             i_issue,
    input logic          [ROW_W-1:0] i_issue_row,

    // bank use
    input logic [NUM_BANKS-1:0] i_bank_busy,
    input logic [NUM_BANKS-1:0] i_row_hold,

    // bank state
    output logic [NUM_BANKS-1:0]            o_bank_open,
    output logic [NUM_BANKS-1:0][ROW_W-1:0] o_open_row,
    output logic [NUM_BANKS-1:0]            o_bank_act_ok,
    output logic [NUM_BANKS-1:0]            o_bank_col_ok,
    output logic [NUM_BANKS-1:0]            o_bank_pre_ok,
    output logic [NUM_BANKS-1:0]            o_idle_close,
    output logic                            o_all_pre_ok,

    // channel-wide windows
    output logic o_rd_ok,
    output logic o_wr_ok,
    output logic o_act_ok,
    output logic o_nop_ok,
    output logic o_refpb_ok,
    output logic o_cke_ok
);

  localparam int W = CHAN_CNT_W;

  // ===========================================================================
  // Command decode
  // ===========================================================================

  logic is_act;
  logic is_rd;
  logic is_wr;
  logic is_prea;
  logic is_refab;
  logic is_refpb;
  logic is_pdx;
  logic is_srx;
  logic is_power_entry;

  assign is_act         = i_issue.any_act;
  assign is_rd          = i_issue.any_rd;
  assign is_wr          = i_issue.any_wr;
  assign is_prea        = i_issue.prea;
  assign is_refab       = i_issue.refab;
  assign is_refpb       = i_issue.any_refpb;
  assign is_pdx         = i_issue.pdx;
  assign is_srx         = i_issue.srx;
  assign is_power_entry = i_issue.power_entry;

  // ===========================================================================
  // Per-bank state
  // ===========================================================================

  logic [NUM_BANKS-1:0]                 open_r;
  logic [NUM_BANKS-1:0][     ROW_W-1:0] row_r;
  logic [NUM_BANKS-1:0][         W-1:0] act_wait_r;
  logic [NUM_BANKS-1:0][         W-1:0] col_wait_r;
  logic [NUM_BANKS-1:0][         W-1:0] pre_wait_r;
  logic [NUM_BANKS-1:0][ROW_IDLE_W-1:0] idle_r;

  // Each wait's end is kept in a flop beside its count, so the command pick
  // starts from flops. The flag is found from the count before this cycle's
  // command, which then only selects.
  logic [NUM_BANKS-1:0]                 act_done_r;
  logic [NUM_BANKS-1:0]                 col_done_r;
  logic [NUM_BANKS-1:0]                 pre_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= '0;
      row_r      <= '0;
      act_wait_r <= '0;
      col_wait_r <= '0;
      pre_wait_r <= '0;
      idle_r     <= '0;
      act_done_r <= '1;
      col_done_r <= '1;
      pre_done_r <= '1;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_done_r[b] <= wait_done_next(act_wait_r[b], 1'b0, '0);
        if (i_issue.act[b]) begin
          act_done_r[b] <= wait_done_next(act_wait_r[b], 1'b1, i_waits.rc);
        end else if (i_issue.pre[b]) begin
          act_done_r[b] <= wait_done_next(act_wait_r[b], 1'b1, i_waits.rp);
        end else if (i_issue.refpb[b]) begin
          act_done_r[b] <= wait_done_next(act_wait_r[b], 1'b1, i_waits.rfcpb);
        end
        col_done_r[b] <= wait_done_next(col_wait_r[b], i_issue.act[b], i_waits.rcd);
        pre_done_r[b] <= wait_done_next(pre_wait_r[b], 1'b0, '0);
        if (i_issue.act[b]) begin
          pre_done_r[b] <= wait_done_next(pre_wait_r[b], 1'b1, i_waits.ras);
        end else if (i_issue.rd[b]) begin
          pre_done_r[b] <= wait_done_next(pre_wait_r[b], 1'b1, i_waits.rtp);
        end else if (i_issue.wr[b]) begin
          pre_done_r[b] <= wait_done_next(pre_wait_r[b], 1'b1, i_waits.wr_pre);
        end

        // Each possible load is compared with the running count ahead of the
        // command decode, so that only a select follows the pick.

        // ACT wait: tRC, tRP, tRFCpb
        if (i_issue.act[b]) begin
          act_wait_r[b] <= wait_next(act_wait_r[b], 1'b1, i_waits.rc);
        end else if (i_issue.pre[b]) begin
          act_wait_r[b] <= wait_next(act_wait_r[b], 1'b1, i_waits.rp);
        end else if (i_issue.refpb[b]) begin
          act_wait_r[b] <= wait_next(act_wait_r[b], 1'b1, i_waits.rfcpb);
        end else begin
          act_wait_r[b] <= wait_next(act_wait_r[b], 1'b0, '0);
        end

        // column wait: tRCD
        col_wait_r[b] <= wait_next(col_wait_r[b], i_issue.act[b], i_waits.rcd);

        // PRE wait: tRAS, tRTP, write recovery
        if (i_issue.act[b]) begin
          pre_wait_r[b] <= wait_next(pre_wait_r[b], 1'b1, i_waits.ras);
        end else if (i_issue.rd[b]) begin
          pre_wait_r[b] <= wait_next(pre_wait_r[b], 1'b1, i_waits.rtp);
        end else if (i_issue.wr[b]) begin
          pre_wait_r[b] <= wait_next(pre_wait_r[b], 1'b1, i_waits.wr_pre);
        end else begin
          pre_wait_r[b] <= wait_next(pre_wait_r[b], 1'b0, '0);
        end

        // open row
        if (i_issue.act[b]) begin
          open_r[b] <= 1'b1;
          row_r[b]  <= i_issue_row;
        end else if (i_issue.pre[b]) begin
          open_r[b] <= 1'b0;
        end

        // cycles without a request
        if (i_bank_busy[b]) begin
          idle_r[b] <= '0;
        end else if (idle_r[b] != '1) begin
          idle_r[b] <= idle_r[b] + ROW_IDLE_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_act_ok[b] = !open_r[b] && act_done_r[b];
      o_bank_col_ok[b] = open_r[b] && col_done_r[b];
      o_bank_pre_ok[b] = open_r[b] && pre_done_r[b];
      o_idle_close[b]  = open_r[b] && pre_done_r[b] && !i_bank_busy[b] &&
          !i_row_hold[b] && (idle_r[b] >= i_row_idle);
    end
  end

  assign o_all_pre_ok = (pre_done_r == '1);

  assign o_bank_open  = open_r;
  assign o_open_row   = row_r;

  // ===========================================================================
  // Channel-wide windows
  // ===========================================================================

  logic [W-1:0] ccd_r;
  logic [W-1:0] wtr_r;
  logic [W-1:0] rtw_r;
  logic [W-1:0] rrd_r;
  logic [W-1:0] nop_r;
  logic [W-1:0] refpb_r;
  logic [W-1:0] cke_r;
  logic [W-1:0] faw_r          [4];
  logic [  1:0] faw_ptr_r;
  logic         rd_done_r;
  logic         wr_done_r;
  logic         act_done_all_r;
  logic         nop_done_r;
  logic         refpb_done_r;
  logic         cke_done_r;
  logic         ccd_done;
  logic         faw_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ccd_r     <= '0;
      wtr_r     <= '0;
      rtw_r     <= '0;
      rrd_r     <= '0;
      nop_r     <= '0;
      refpb_r   <= '0;
      cke_r     <= '0;
      faw_ptr_r <= '0;
      for (int k = 0; k < 4; k++) begin
        faw_r[k] <= '0;
      end
      rd_done_r      <= 1'b1;
      wr_done_r      <= 1'b1;
      act_done_all_r <= 1'b1;
      nop_done_r     <= 1'b1;
      refpb_done_r   <= 1'b1;
      cke_done_r     <= 1'b1;
    end else begin
      ccd_r <= wait_next(ccd_r, is_rd || is_wr, i_waits.ccd);
      wtr_r <= wait_next(wtr_r, is_wr, i_waits.wr_rd);
      rtw_r <= wait_next(rtw_r, is_rd, i_waits.rtw);
      rrd_r <= wait_next(rrd_r, is_act || is_refpb, i_waits.rrd);
      if (is_pdx) begin
        nop_r <= wait_next(nop_r, 1'b1, i_waits.xp);
      end else if (is_srx) begin
        nop_r <= wait_next(nop_r, 1'b1, i_waits.xs);
      end else begin
        nop_r <= wait_next(nop_r, is_refab, i_waits.rfcab);
      end
      refpb_r <= wait_next(refpb_r, is_refpb, i_waits.rfcpb);
      cke_r   <= wait_next(cke_r, is_power_entry, i_waits.cke);

      // last four ACTs
      for (int k = 0; k < 4; k++) begin
        faw_r[k] <= wait_next(faw_r[k], is_act && (faw_ptr_r == 2'(k)), i_waits.faw);
      end
      if (is_act) begin
        faw_ptr_r <= faw_ptr_r + 2'd1;
      end

      // window ends, as flags
      rd_done_r      <= ccd_done && wait_done_next(wtr_r, is_wr, i_waits.wr_rd);
      wr_done_r      <= ccd_done && wait_done_next(rtw_r, is_rd, i_waits.rtw);
      act_done_all_r <= wait_done_next(rrd_r, is_act || is_refpb, i_waits.rrd) && faw_done;
      nop_done_r     <= wait_done_next(nop_r, is_refab, i_waits.rfcab);
      if (is_pdx) begin
        nop_done_r <= wait_done_next(nop_r, 1'b1, i_waits.xp);
      end else if (is_srx) begin
        nop_done_r <= wait_done_next(nop_r, 1'b1, i_waits.xs);
      end
      refpb_done_r <= wait_done_next(refpb_r, is_refpb, i_waits.rfcpb);
      cke_done_r   <= wait_done_next(cke_r, is_power_entry, i_waits.cke);
    end
  end

  // An ACT loads the tFAW slot under the pointer and moves on to the next one
  assign ccd_done = wait_done_next(ccd_r, is_rd || is_wr, i_waits.ccd);
  assign faw_done = is_act ? (faw_r[faw_ptr_r+2'd1] <= W'(1)) : (faw_r[faw_ptr_r] <= W'(1));

  assign o_rd_ok    = rd_done_r;
  assign o_wr_ok    = wr_done_r;
  assign o_act_ok   = act_done_all_r;
  assign o_nop_ok   = nop_done_r;
  assign o_refpb_ok = refpb_done_r;
  assign o_cke_ok   = cke_done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_decoded_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_issue.act
  ) && (is_act == (i_issue.act != '0)) && $onehot0(
      i_issue.rd
  ) && (is_rd == (i_issue.rd != '0)) && $onehot0(
      i_issue.wr
  ) && (is_wr == (i_issue.wr != '0)) && $onehot0(
      i_issue.refpb
  ) && (is_refpb == (i_issue.refpb != '0)) && (!is_prea || (i_issue.pre == '1)) &&
      (is_prea || $onehot0(
      i_issue.pre
  )));

  a_act_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_act |-> (((i_issue.act & ~o_bank_act_ok) == '0) && o_act_ok && o_nop_ok));

  a_col_open_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (is_rd || is_wr) |-> ((((i_issue.rd | i_issue.wr) & ~o_bank_col_ok) == '0) && o_nop_ok));

  a_rd_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_rd |-> o_rd_ok);

  a_wr_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_wr |-> o_wr_ok);

  a_pre_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_issue.pre & ~pre_done_r) == '0);

  a_prea_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_prea |-> o_all_pre_ok);

  a_refpb_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_issue.refpb & ~o_bank_act_ok) == '0);

  a_refab_all_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_refab |-> (o_bank_act_ok == '1));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_done_check
    a_bank_flags_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (act_done_r[b] == (act_wait_r[b] == '0)) && (col_done_r[b] == (col_wait_r[b] == '0)) &&
        (pre_done_r[b] == (pre_wait_r[b] == '0)));
  end

  a_window_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_ok == ((ccd_r == '0) && (wtr_r == '0))) &&
      (o_wr_ok == ((ccd_r == '0) && (rtw_r == '0))) &&
      (o_act_ok == ((rrd_r == '0) && (faw_r[faw_ptr_r] == '0))) && (o_nop_ok == (nop_r == '0)) &&
      (o_refpb_ok == (refpb_r == '0)) && (o_cke_ok == (cke_r == '0)));

  a_command_bank_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_issue.act | i_issue.rd | i_issue.wr) & ~i_bank_busy) == '0);

  a_exit_after_cke :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (is_pdx || is_srx) |-> o_cke_ok);
`endif

endmodule
