// =============================================================================
// bdz_far_wr.sv : far-memory write bursts, write-backs and write-arounds
// =============================================================================

module bdz_far_wr
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int RD_N = 84
) (
    input logic i_clk,
    input logic i_rst_n,

    // write-back bursts
    input  logic      i_ev_valid,
    input  ev_burst_t i_ev,
    output logic      o_ev_take,

    // write-around runs from the demand queue
    input  logic                                  i_da_valid,
    input  logic [      SADDR_W-1:0]              i_da_saddr,
    input  logic [    BURST_N_W-1:0]              i_da_count,
    input  logic [FAR_BURST_MAX-1:0][WSLOT_W-1:0] i_da_wslot,
    output logic                                  o_da_take,

    // write-arounds of failed fills
    input  logic               i_fa_valid,
    input  logic [SADDR_W-1:0] i_fa_saddr,
    input  logic [WSLOT_W-1:0] i_fa_wslot,
    output logic               o_fa_take,

    // far reads queued or outstanding
    input logic [RD_N-1:0]              i_rd_valid,
    input logic [RD_N-1:0][SADDR_W-1:0] i_rd_saddr,

    // write buffer
    output logic                     o_wbuf_req,
    output logic [      WSLOT_W-1:0] o_wbuf_slot,
    input  logic                     i_wbuf_gnt,
    input  logic [  SECTOR_BITS-1:0] i_wbuf_data,
    input  logic [SECTOR_STRB_W-1:0] i_wbuf_strb,

    // eviction buffer
    output logic                     o_evbuf_re,
    output logic [         RING_W:0] o_evbuf_raddr,
    input  logic [       DATA_W-1:0] i_evbuf_rdata,
    input  logic [EV_RING*BEATS-1:0] i_ev_poison,
    output logic                     o_ev_free_valid,
    output logic [       RING_W-1:0] o_ev_free_slot,
    output logic                     o_ev_ack_valid,
    output logic [   EV_TRACK_W-1:0] o_ev_ack_desc,
    output logic [    BURST_N_W-1:0] o_ev_ack_count,

    // hazard release of acknowledged write-arounds
    output logic [WSLOTS-1:0] o_rel_mask,

    // AXI4 write channels
    output logic                o_far_awvalid,
    input  logic                i_far_awready,
    output logic [FAR_ID_W-1:0] o_far_awid,
    output logic [  ADDR_W-1:0] o_far_awaddr,
    output logic [   LEN_W-1:0] o_far_awlen,
    output logic [         2:0] o_far_awsize,
    output logic [         1:0] o_far_awburst,
    output logic                o_far_wvalid,
    input  logic                i_far_wready,
    output logic [  DATA_W-1:0] o_far_wdata,
    output logic [  STRB_W-1:0] o_far_wstrb,
    output logic                o_far_wlast,
    output logic                o_far_wuser,
    input  logic                i_far_bvalid,
    output logic                o_far_bready,
    input  logic [FAR_ID_W-1:0] i_far_bid,
    input  logic [         1:0] i_far_bresp,

    // write IDs running short
    output logic o_wid_scarce,

    // one per written sector, and write errors
    output logic       o_event_wr,
    output err_event_t o_err
);

  localparam int NUM_SRC = 3;
  localparam int SRC_EV = 0;
  localparam int SRC_DA = 1;
  localparam int SRC_FA = 2;
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int WOUT_CNT_W = $clog2(WOUT_DEPTH + 1);
  localparam int WID_CNT_W = $clog2(FAR_WIDS + 1);

  typedef struct packed {
    logic                                  evict;
    logic [BURST_N_W-1:0]                  count;
    logic [RING_W-1:0]                     slot;
    logic [EV_TRACK_W-1:0]                 desc;
    logic [FAR_BURST_MAX-1:0][WSLOT_W-1:0] wslot;
    logic [SADDR_W-1:0]                    saddr;
  } wburst_t;

  // burst as the data pump sees it
  typedef struct packed {
    logic                                  evict;
    logic [BURST_N_W-1:0]                  count;
    logic [RING_W-1:0]                     slot;
    logic [FAR_BURST_MAX-1:0][WSLOT_W-1:0] wslot;
  } wq_t;

  // burst as its response sees it
  typedef struct packed {
    logic                                  evict;
    logic [BURST_N_W-1:0]                  count;
    logic [EV_TRACK_W-1:0]                 desc;
    logic [FAR_BURST_MAX-1:0][WSLOT_W-1:0] wslot;
    logic [SADDR_W-1:0]                    saddr;
  } wid_info_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              user;
    logic              last;
    logic              sector_end;
  } wbeat_t;

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // Each source hands its next burst to a candidate register of its own, so
  // a burst held by the far ordering check never holds up the others.
  logic    [  NUM_SRC-1:0] src_req;
  wburst_t [  NUM_SRC-1:0] src_burst;
  logic    [  NUM_SRC-1:0] cand_valid_r;
  wburst_t [  NUM_SRC-1:0] cand_r;
  logic    [  NUM_SRC-1:0] cand_load;
  logic    [  NUM_SRC-1:0] cand_issue;
  wburst_t                 cand;
  logic                    aw_free;
  logic                    wid_valid;
  logic    [FAR_WID_W-1:0] wid_idx;
  // verilator lint_off UNUSEDSIGNAL
  logic    [ FAR_WIDS-1:0] wid_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic    [ FAR_WIDS-1:0] wid_busy_r;
  logic                    wq_full;
  logic                    aw_issue;

  assign src_req = {i_fa_valid, i_da_valid, i_ev_valid};
  assign aw_free = !o_far_awvalid || i_far_awready;

  always_comb begin
    src_burst                  = '0;
    src_burst[SRC_EV].evict    = 1'b1;
    src_burst[SRC_EV].count    = i_ev.count;
    src_burst[SRC_EV].slot     = i_ev.slot;
    src_burst[SRC_EV].desc     = i_ev.desc;
    src_burst[SRC_EV].saddr    = {i_ev.sb, i_ev.first};
    src_burst[SRC_DA].count    = i_da_count;
    src_burst[SRC_DA].wslot    = i_da_wslot;
    src_burst[SRC_DA].saddr    = i_da_saddr;
    src_burst[SRC_FA].count    = BURST_N_W'(1);
    src_burst[SRC_FA].wslot[0] = i_fa_wslot;
    src_burst[SRC_FA].saddr    = i_fa_saddr;
  end

  assign cand_load = src_req & (~cand_valid_r | cand_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= (cand_valid_r & ~cand_issue) | cand_load;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SRC; k++) begin
      if (cand_load[k]) cand_r[k] <= src_burst[k];
    end
  end

  assign o_ev_take = cand_load[SRC_EV];
  assign o_da_take = cand_load[SRC_DA];
  assign o_fa_take = cand_load[SRC_FA];

  // ===========================================================================
  // Far ordering
  // ===========================================================================

  // A write is held while a far read of any of its sectors is queued or
  // outstanding, so that read never sees the newer data. One candidate is
  // checked per cycle and issued in the next. A read that joins the queues
  // in between is later than the write and cannot target its sectors,
  // because the write still holds its hazard entry or its superblock.
  logic [     NUM_SRC-1:0] chk_sel_r;
  logic [     NUM_SRC-1:0] chk_next;
  logic [     NUM_SRC-1:0] chk_busy;
  logic                    chk_valid_r;
  logic [     NUM_SRC-1:0] chk_idx_r;
  logic                    blocked_r;
  logic [     SADDR_W-1:0] chk_saddr;
  logic [   BURST_N_W-1:0] chk_count;
  logic [        RD_N-1:0] rd_hit;
  logic [        SB_W-1:0] chk_sb;
  logic [SECTOR_IDX_W-1:0] chk_first;

  // one-hot selects
  always_comb begin
    chk_saddr = '0;
    chk_count = '0;
    cand      = '0;
    for (int k = 0; k < NUM_SRC; k++) begin
      if (chk_sel_r[k]) begin
        chk_saddr = chk_saddr | cand_r[k].saddr;
        chk_count = chk_count | cand_r[k].count;
      end
      if (chk_idx_r[k]) cand = cand | cand_r[k];
    end
  end

  assign chk_sb    = sb_of(chk_saddr);
  assign chk_first = sector_of(chk_saddr);

  always_comb begin
    for (int r = 0; r < RD_N; r++) begin
      logic [SECTOR_IDX_W-1:0] offset;
      offset = sector_of(i_rd_saddr[r]) - chk_first;
      rd_hit[r] = i_rd_valid[r] && (sb_of(i_rd_saddr[r]) == chk_sb) &&
          ({2'b00, offset} < {{(SECTOR_IDX_W - BURST_N_W + 2) {1'b0}}, chk_count});
    end
  end

  // next candidate to check, in turn
  assign chk_busy = cand_valid_r | cand_load;

  always_comb begin
    chk_next = chk_sel_r;
    for (int k = NUM_SRC - 1; k >= 1; k--) begin
      logic [NUM_SRC-1:0] turned;
      turned = NUM_SRC'({chk_sel_r, chk_sel_r} >> (NUM_SRC - k));
      if (|(turned & chk_busy)) chk_next = turned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_sel_r   <= NUM_SRC'(1);
      chk_valid_r <= 1'b0;
    end else begin
      chk_sel_r   <= chk_next;
      chk_valid_r <= |(chk_sel_r & cand_valid_r & ~cand_issue);
    end
  end

  always_ff @(posedge i_clk) begin
    chk_idx_r <= chk_sel_r;
    blocked_r <= |rd_hit;
  end

  assign aw_issue   = chk_valid_r && !blocked_r && aw_free && wid_valid && !wq_full;
  assign cand_issue = aw_issue ? chk_idx_r : '0;

  // ===========================================================================
  // Write IDs
  // ===========================================================================

  wid_info_t [FAR_WIDS-1:0] wid_info_r;
  wid_info_t                cand_info;
  wq_t                      cand_wq;

  assign cand_info = '{
          evict: cand.evict,
          count: cand.count,
          desc: cand.desc,
          wslot: cand.wslot,
          saddr: cand.saddr
      };
  assign cand_wq = '{evict: cand.evict, count: cand.count, slot: cand.slot, wslot: cand.wslot};
  logic                 b_take;
  logic [FAR_WID_W-1:0] b_wid;

  bdz_ffs #(
      .N(FAR_WIDS)
  ) u_wid (
      .i_vec   (~wid_busy_r),
      .o_valid (wid_valid),
      .o_idx   (wid_idx),
      .o_onehot(wid_onehot)
  );

  assign b_take = i_far_bvalid && o_far_bready;
  assign b_wid  = i_far_bid[FAR_WID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wid_busy_r <= '0;
    end else begin
      if (b_take) wid_busy_r[b_wid] <= 1'b0;
      if (aw_issue) wid_busy_r[wid_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_issue) wid_info_r[wid_idx] <= cand_info;
  end

  // Open bursts, for write-around gathering
  logic [WID_CNT_W-1:0] wid_open_r;
  logic [WID_CNT_W-1:0] wid_open_nxt;

  assign wid_open_nxt = wid_open_r + WID_CNT_W'(aw_issue) - WID_CNT_W'(b_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wid_open_r   <= '0;
      o_wid_scarce <= 1'b0;
    end else begin
      wid_open_r   <= wid_open_nxt;
      o_wid_scarce <= wid_open_nxt >= WID_CNT_W'(GATHER_WIDS);
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_far_awvalid <= 1'b0;
    end else if (aw_issue) begin
      o_far_awvalid <= 1'b1;
    end else if (i_far_awready) begin
      o_far_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_issue) begin
      o_far_awid   <= FAR_ID_W'(wid_idx);
      o_far_awaddr <= {cand.saddr, 6'b0};
      o_far_awlen  <= LEN_W'({cand.count, 1'b0} - 1'b1);
    end
  end

  assign o_far_awsize  = 3'd5;
  assign o_far_awburst = BURST_INCR;

  // ===========================================================================
  // Data beat fetch
  // ===========================================================================

  wq_t                 wq_head;
  logic                wq_empty;
  logic                wq_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic [WQ_CNT_W-1:0] wq_count;
  // verilator lint_on UNUSEDSIGNAL

  bdz_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_issue),
      .i_data (cand_wq),
      .o_full (wq_full),
      .i_pop  (wq_pop),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  logic   [           1:0] pk_r;
  logic                    pb_r;
  logic                    p1_valid_r;
  logic                    p1_evict_r;
  logic   [    RING_W-1:0] p1_slot_r;
  logic                    p1_beat_r;
  logic                    p1_last_r;
  logic                    hold_valid_r;
  wbeat_t                  hold_r;
  logic   [WOUT_CNT_W-1:0] wout_count;
  logic                    pump_can;
  logic                    pump_go;
  logic                    pump_last;
  logic   [    RING_W-1:0] pump_slot;

  // Data of a burst starts only after its address is accepted, because some
  // subordinates cannot take W ahead of AW.
  logic   [  WQ_CNT_W-1:0] aw_ahead_r;
  logic                    pump_start;

  assign pump_start = pump_go && (pk_r == '0) && !pb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ahead_r <= '0;
    end else begin
      aw_ahead_r <= aw_ahead_r + WQ_CNT_W'(o_far_awvalid && i_far_awready) - WQ_CNT_W'(pump_start);
    end
  end

  // An around sector is read whole and leaves as two beats, so no read is
  // made in the cycle its first beat lands.
  assign pump_can  = !wq_empty && ((aw_ahead_r != '0) || (pk_r != '0) || pb_r) &&
                     (int'(wout_count) + int'(p1_valid_r) + int'(hold_valid_r) <= WOUT_DEPTH - 2) &&
                     !(p1_valid_r && !p1_evict_r);
  assign pump_slot = wq_head.slot + RING_W'(pk_r);
  assign pump_last = ({1'b0, pk_r} == (wq_head.count - 1'b1)) && (!wq_head.evict || pb_r);

  assign o_wbuf_req = pump_can && !wq_head.evict;
  assign o_wbuf_slot = wq_head.wslot[pk_r];
  assign o_evbuf_re = pump_can && wq_head.evict;
  assign o_evbuf_raddr = {pump_slot, pb_r};
  assign pump_go = pump_can && (wq_head.evict || i_wbuf_gnt);
  assign wq_pop = pump_go && pump_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_r       <= '0;
      pb_r       <= 1'b0;
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= pump_go;
      if (pump_go) begin
        if (pump_last) begin
          pk_r <= '0;
          pb_r <= 1'b0;
        end else if (wq_head.evict && !pb_r) begin
          pb_r <= 1'b1;
        end else begin
          pk_r <= pk_r + 1'b1;
          pb_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pump_go) begin
      p1_evict_r <= wq_head.evict;
      p1_slot_r  <= pump_slot;
      p1_beat_r  <= pb_r;
      p1_last_r  <= pump_last;
    end
  end

  // Beats into the output queue
  wbeat_t wout_push_data;
  logic   wout_push;
  wbeat_t wout_head;
  logic   wout_full;
  logic   wout_empty;
  logic   wout_pop;

  always_comb begin
    wout_push      = 1'b0;
    wout_push_data = hold_r;
    if (p1_valid_r && p1_evict_r) begin
      wout_push                 = 1'b1;
      wout_push_data.data       = i_evbuf_rdata;
      wout_push_data.strb       = '1;
      wout_push_data.user       = i_ev_poison[{p1_slot_r, p1_beat_r}];
      wout_push_data.last       = p1_last_r;
      wout_push_data.sector_end = p1_beat_r;
    end else if (p1_valid_r) begin
      wout_push                 = 1'b1;
      wout_push_data.data       = i_wbuf_data[DATA_W-1:0];
      wout_push_data.strb       = i_wbuf_strb[STRB_W-1:0];
      wout_push_data.user       = 1'b0;
      wout_push_data.last       = 1'b0;
      wout_push_data.sector_end = 1'b0;
    end else if (hold_valid_r) begin
      wout_push = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= p1_valid_r && !p1_evict_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r && !p1_evict_r) begin
      hold_r.data       <= i_wbuf_data[SECTOR_BITS-1:DATA_W];
      hold_r.strb       <= i_wbuf_strb[SECTOR_STRB_W-1:STRB_W];
      hold_r.user       <= 1'b0;
      hold_r.last       <= p1_last_r;
      hold_r.sector_end <= 1'b1;
    end
  end

  assign o_ev_free_valid = p1_valid_r && p1_evict_r && p1_beat_r;
  assign o_ev_free_slot  = p1_slot_r;

  bdz_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wout_push),
      .i_data (wout_push_data),
      .o_full (wout_full),
      .i_pop  (wout_pop),
      .o_data (wout_head),
      .o_empty(wout_empty),
      .o_count(wout_count)
  );

  assign o_far_wvalid = !wout_empty;
  assign o_far_wdata  = wout_head.data;
  assign o_far_wstrb  = wout_head.strb;
  assign o_far_wuser  = wout_head.user;
  assign o_far_wlast  = wout_head.last;
  assign wout_pop     = o_far_wvalid && i_far_wready;
  assign o_event_wr   = wout_pop && wout_head.sector_end;

  // ===========================================================================
  // Write responses
  // ===========================================================================

  wid_info_t b_info;

  assign b_info = wid_info_r[b_wid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_far_bready   <= 1'b0;
      o_rel_mask     <= '0;
      o_ev_ack_valid <= 1'b0;
      o_err          <= '0;
    end else begin
      o_far_bready   <= 1'b1;
      o_ev_ack_valid <= b_take && b_info.evict;
      o_rel_mask     <= '0;
      if (b_take && !b_info.evict) begin
        for (int k = 0; k < FAR_BURST_MAX; k++) begin
          if (BURST_N_W'(k) < b_info.count) o_rel_mask[b_info.wslot[k]] <= 1'b1;
        end
      end
      o_err.valid <= b_take && (i_far_bresp != RESP_OKAY);
      o_err.kind  <= ERR_FAR_WR;
      o_err.saddr <= b_info.saddr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ev_ack_desc  <= b_info.desc;
    o_ev_ack_count <= b_info.count;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_awvalid && !i_far_awready) |=>
      (o_far_awvalid && $stable(
      {o_far_awid, o_far_awaddr, o_far_awlen}
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_wvalid && !i_far_wready) |=>
      (o_far_wvalid && $stable(
      {o_far_wdata, o_far_wstrb, o_far_wlast, o_far_wuser}
  )));

  a_bid_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_take |-> ((i_far_bid < FAR_ID_W'(FAR_WIDS)) && wid_busy_r[b_wid]));

  a_wid_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wid_open_r) == $countones(
      wid_busy_r
  ));

  a_wid_free_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_issue |-> !wid_busy_r[wid_idx]);

  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_issue |-> ((cand.count != '0) && (cand.count <= BURST_N_W'(FAR_BURST_MAX)) &&
                    ((32'(sector_of(
      cand.saddr
  )) + 32'(cand.count)) <= SECTORS)));

  a_issue_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_issue |-> ((chk_idx_r & cand_valid_r) != '0));

  a_check_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(chk_sel_r));

  a_wout_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wout_push |-> !wout_full);

  a_one_beat_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_valid_r && hold_valid_r));
`endif

endmodule
