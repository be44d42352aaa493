// =============================================================================
// bdz_host_read.sv : read burst split and return buffer
// =============================================================================

module bdz_host_read
  import bdz_pkg::*;
  import bdz_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // AXI read address
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [ LEN_W-1:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic              i_aralloc,
    input  logic [PART_W-1:0] i_aruser,

    // AXI read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // sector requests
    output logic  o_lane_valid,
    output sreq_t o_lane_req,
    input  logic  i_lane_take,

    // returned beats, two per cycle
    input logic   [1:0] i_rbeat_valid,
    input rbeat_t [1:0] i_rbeat
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int RQ_DEPTH = 4;
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int IN_LANES = 2;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [ID_W-1:0]   id;
    logic              err;
    logic              last;
  } rout_t;

  // acceptance
  logic       [     COUNT_W-1:0]              count_r;
  logic                                       ar_hs;
  beat_mode_t                                 ar_mode;
  logic       [SECT_COUNT_W-1:0]              ar_sectors;
  logic                                       alloc_ok;
  logic       [     BURST_W-1:0]              alloc_idx;

  // splitter
  logic                                       split_valid_r;
  logic       [     SADDR_W-1:0]              split_saddr_r;
  logic       [SECT_COUNT_W-1:0]              split_left_r;
  logic       [ SECT_PAGE_W-1:0]              split_wrap_r;
  logic       [     BURST_W-1:0]              split_entry_r;
  logic                                       split_alloc_r;
  logic       [      PART_W-1:0]              split_part_r;
  logic                                       split_free;

  // return slots
  logic       [      RING_W-1:0]              ptr_r;
  logic       [      RING_W-1:0]              ptr_nxt;
  logic       [      RSLOTS-1:0]              busy_r;
  logic       [      RSLOTS-1:0]              done_r;
  logic       [      RBEATS-1:0]              got_r;
  logic       [      RBEATS-1:0]              err_r;
  logic       [      RSLOTS-1:0]              busy_nxt;
  logic       [      RSLOTS-1:0]              done_nxt;
  logic       [      RBEATS-1:0]              got_nxt;
  logic       [      RBEATS-1:0]              err_nxt;
  logic       [      RSLOTS-1:0]              slot_free;
  logic       [    IN_LANES-1:0][RBEAT_W-1:0] arrive_beat;
  logic       [      RBEATS-1:0]              bank_r;
  logic       [      RBEATS-1:0]              bank_nxt;

  // burst table
  logic       [      BURSTS-1:0]              valid;
  logic       [      BURSTS-1:0]              head;
  logic       [      BURSTS-1:0][   ID_W-1:0] id;
  beat_mode_t [      BURSTS-1:0]              mode_r;
  logic       [      BURSTS-1:0][ PAGE_W-1:0] addr_r;
  logic       [      BURSTS-1:0][  LEN_W-1:0] beats_r;
  logic       [      BURSTS-1:0][ RING_W-1:0] slot_r;
  logic       [      BURSTS-1:0][ RING_W-1:0] next_slot_r;
  logic       [      BURSTS-1:0]              next_half_r;
  logic       [      PAGE_W-1:5]              ar_addr_next;
  logic       [      RING_W-1:0]              ar_slot_next;
  logic       [      BURSTS-1:0]              ready_r;
  logic       [      BURSTS-1:0]              ready_nxt;
  logic       [      BURSTS-1:0]              unalloc;
  logic       [      BURSTS-1:0]              arrive;
  logic       [      BURSTS-1:0]              arrive_second;
  logic       [      BURSTS-1:0]              eligible;

  // selected beat
  logic                                       sel_valid;
  logic       [     BURST_W-1:0]              sel_idx;
  logic       [      BURSTS-1:0]              sel_onehot;
  beat_mode_t                                 sel_mode;
  logic       [      PAGE_W-1:0]              sel_addr;
  logic       [       LEN_W-1:0]              sel_beats;
  logic       [      RING_W-1:0]              sel_slot;
  logic                                       sel_bypass;
  logic                                       sel_last;
  logic       [      PAGE_W-1:0]              sel_addr_next;
  logic                                       sel_change;
  logic       [      RING_W-1:0]              sel_slot_next;
  logic                                       sel_ready_next;
  logic       [     RBEAT_W-1:0]              sel_beat;
  logic       [     RBEAT_W-1:0]              sel_beat_next;
  logic       [      PAGE_W-1:5]              sel_addr_after;
  logic       [      RING_W-1:0]              sel_slot_after;
  logic                                       sel_second;

  // output pipeline
  logic                                       issue_ok;
  logic                                       bypass_ok;
  logic                                       pipe_valid_r;
  logic       [        ID_W-1:0]              pipe_id_r;
  logic                                       pipe_err_r;
  logic                                       pipe_last_r;
  logic                                       ram_re;
  logic       [    IN_LANES-1:0][ DATA_W-1:0] ram_rdata;
  logic       [     RBEAT_W-1:0]              pipe_beat_r;
  logic       [      DATA_W-1:0]              bypass_data;
  logic                                       bypass_err;
  logic                                       rq_push;
  rout_t                                      rq_in;
  rout_t                                      rq_out;
  logic                                       rq_empty;
  logic       [    RQ_CNT_W-1:0]              rq_count;
  logic                                       r_hs;
  logic                                       unused_rq_full;
  logic       [    IN_LANES-1:0][ PORT_W-1:0] unused_rbeat_port;

  // the router has already steered the beats to this port
  always_comb begin
    for (int l = 0; l < IN_LANES; l++) unused_rbeat_port[l] = i_rbeat[l].port;
  end

  // ===========================================================================
  // Read address acceptance
  // ===========================================================================

  assign split_free = !split_valid_r || (i_lane_take && (split_left_r == '0));
  assign o_arready  = i_run && (count_r < COUNT_W'(BURSTS)) && split_free;
  assign ar_hs      = i_arvalid && o_arready;
  assign ar_mode    = beat_mode(i_arburst, i_arsize, i_arlen);
  assign ar_sectors = sector_count(i_araddr[PAGE_W-1:0], ar_mode, i_arlen);

  bdz_host_order #(
      .ENTRIES(BURSTS)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (ar_hs),
      .i_alloc_id  (i_arid),
      .o_alloc_ok  (alloc_ok),
      .o_alloc_idx (alloc_idx),
      .i_retire    (sel_valid && sel_last),
      .i_retire_idx(sel_idx),
      .o_valid     (valid),
      .o_head      (head),
      .o_id        (id)
  );

  assign r_hs = o_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(ar_hs) - COUNT_W'(r_hs && o_rlast);
    end
  end

  // ===========================================================================
  // Sector split
  // ===========================================================================

  // A new burst loads in the cycle the previous one sends its last sector.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
    end else if (ar_hs) begin
      split_valid_r <= 1'b1;
    end else if (i_lane_take && (split_left_r == '0)) begin
      split_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      split_saddr_r <= i_araddr[ADDR_W-1:6];
      split_left_r  <= ar_sectors - SECT_COUNT_W'(1);
      split_wrap_r  <= sector_wrap(ar_mode.burst, ar_mode.wrap_mask[WRAP_MASK_W-1:6]);
      split_entry_r <= alloc_idx;
      split_alloc_r <= i_aralloc;
      split_part_r  <= i_aruser;
    end else if (i_lane_take) begin
      split_saddr_r <= sector_next(split_saddr_r, split_wrap_r);
      split_left_r  <= split_left_r - SECT_COUNT_W'(1);
    end
  end

  assign o_lane_valid = split_valid_r && !busy_r[ptr_r[RSLOT_W-1:0]];

  always_comb begin
    o_lane_req       = '0;
    o_lane_req.saddr = split_saddr_r;
    o_lane_req.alloc = split_alloc_r;
    o_lane_req.part  = split_part_r;
    o_lane_req.rslot = ptr_r[RSLOT_W-1:0];
  end

  // ===========================================================================
  // Return slots
  // ===========================================================================

  // Slots are taken in ring order, so the sectors of one burst sit in
  // consecutive slots. The ring pointer carries a wrap bit so that a burst
  // position equal to the pointer always means "not yet reserved".
  assign ptr_nxt = ptr_r + RING_W'(i_lane_take);

  always_comb begin
    for (int l = 0; l < IN_LANES; l++) arrive_beat[l] = {i_rbeat[l].rslot, i_rbeat[l].beat};
  end

  always_comb begin
    for (int s = 0; s < RSLOTS; s++) begin
      slot_free[s] = busy_r[s] && done_r[s] && got_r[2*s] && got_r[2*s+1];
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    done_nxt = done_r;
    got_nxt  = got_r;
    err_nxt  = err_r;

    // free after both beats are in and the burst has moved past
    for (int s = 0; s < RSLOTS; s++) begin
      if (slot_free[s]) begin
        busy_nxt[s]    = 1'b0;
        done_nxt[s]    = 1'b0;
        got_nxt[2*s]   = 1'b0;
        got_nxt[2*s+1] = 1'b0;
        err_nxt[2*s]   = 1'b0;
        err_nxt[2*s+1] = 1'b0;
      end
    end

    if (i_lane_take) begin
      busy_nxt[ptr_r[RSLOT_W-1:0]] = 1'b1;
    end

    for (int l = 0; l < IN_LANES; l++) begin
      if (i_rbeat_valid[l]) begin
        got_nxt[arrive_beat[l]] = 1'b1;
        err_nxt[arrive_beat[l]] = i_rbeat[l].err;
      end
    end

    if (sel_valid && (sel_last || sel_change)) begin
      done_nxt[sel_slot[RSLOT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r  <= '0;
      busy_r <= '0;
      done_r <= '0;
      got_r  <= '0;
      err_r  <= '0;
    end else begin
      ptr_r  <= ptr_nxt;
      busy_r <= busy_nxt;
      done_r <= done_nxt;
      got_r  <= got_nxt;
      err_r  <= err_nxt;
    end
  end

  // ===========================================================================
  // Return buffer banks
  // ===========================================================================

  // Each input lane writes its own bank, and one flop per beat records the
  // bank that holds it. Both banks are read and the flop is looked up in the
  // next cycle, when the data arrives. The beat cannot be rewritten by then,
  // because its slot is freed only after the read and reserved again later.
  always_comb begin
    bank_nxt = bank_r;
    if (i_rbeat_valid[1]) begin
      bank_nxt[arrive_beat[1]] = 1'b1;
    end
    if (i_rbeat_valid[0]) begin
      bank_nxt[arrive_beat[0]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
    end else begin
      bank_r <= bank_nxt;
    end
  end

  assign ram_re = sel_valid && !sel_bypass;

  for (genvar l = 0; l < IN_LANES; l++) begin : g_bank
    bdz_ram_1r1w #(
        .DEPTH(RBEATS),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re),
        .i_raddr(sel_beat),
        .o_rdata(ram_rdata[l]),
        .i_we   (i_rbeat_valid[l]),
        .i_waddr(arrive_beat[l]),
        .i_wdata(i_rbeat[l].data)
    );
  end

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  // The output queue keeps room for the beat in the RAM stage and the one
  // selected now, so the selection never looks at RREADY.
  assign issue_ok  = (rq_count + RQ_CNT_W'(pipe_valid_r)) <= RQ_CNT_W'(RQ_DEPTH - 1);
  assign bypass_ok = !pipe_valid_r;

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      unalloc[e] = split_valid_r && (split_entry_r == BURST_W'(e)) && (slot_r[e] == ptr_r);
      arrive_second[e] = i_rbeat_valid[1] && (i_rbeat[1].rslot == slot_r[e][RSLOT_W-1:0]) &&
                         (i_rbeat[1].beat == addr_r[e][5]) && !unalloc[e];
      arrive[e] = arrive_second[e] ||
                  (i_rbeat_valid[0] && (i_rbeat[0].rslot == slot_r[e][RSLOT_W-1:0]) &&
                   (i_rbeat[0].beat == addr_r[e][5]) && !unalloc[e]);
      eligible[e] = valid[e] && head[e] && issue_ok && (ready_r[e] || (arrive[e] && bypass_ok));
    end
  end

  bdz_rr_arb #(
      .N(BURSTS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_ack      (sel_valid),
      .o_grant    (sel_onehot),
      .o_grant_idx(sel_idx)
  );

  assign sel_valid = |eligible;

  // selected burst
  always_comb begin
    sel_mode  = mode_r[sel_idx];
    sel_addr  = addr_r[sel_idx];
    sel_beats = beats_r[sel_idx];
    sel_slot  = slot_r[sel_idx];
  end

  // A beat not yet in the RAM is being written this cycle and goes straight
  // to the output.
  assign sel_bypass = !ready_r[sel_idx];
  assign sel_second = |(sel_onehot & arrive_second);
  assign bypass_data = i_rbeat[sel_second].data;
  assign bypass_err = i_rbeat[sel_second].err;
  assign sel_last = (sel_beats == '0);
  assign sel_beat = {sel_slot[RSLOT_W-1:0], sel_addr[5]};
  assign sel_addr_next = beat_next(sel_addr, sel_mode);
  assign sel_change = (sel_addr_next[PAGE_W-1:6] != sel_addr[PAGE_W-1:6]);
  assign sel_slot_next = sel_slot + RING_W'(sel_change);

  // The beat after the selected one is kept per burst, one step ahead, so the
  // ready lookup below starts straight from the grant.
  assign sel_beat_next = {next_slot_r[sel_idx][RSLOT_W-1:0], next_half_r[sel_idx]};
  assign sel_addr_after = (PAGE_W - 5)'(beat_next(sel_addr_next, sel_mode) >> 5);
  assign sel_slot_after = sel_slot_next +
                          RING_W'(sel_addr_after[PAGE_W-1:6] != sel_addr_next[PAGE_W-1:6]);
  assign ar_addr_next = (PAGE_W - 5)'(beat_next(i_araddr[PAGE_W-1:0], ar_mode) >> 5);
  assign ar_slot_next = ptr_nxt + RING_W'(ar_addr_next[PAGE_W-1:6] != i_araddr[PAGE_W-1:6]);

  always_comb begin
    sel_ready_next = got_r[sel_beat_next] ||
                     (i_rbeat_valid[0] && (arrive_beat[0] == sel_beat_next)) ||
                     (i_rbeat_valid[1] && (arrive_beat[1] == sel_beat_next));
    if (split_valid_r && (split_entry_r == sel_idx) && (next_slot_r[sel_idx] == ptr_r)) begin
      sel_ready_next = 1'b0;
    end
  end

  // ===========================================================================
  // Burst table
  // ===========================================================================

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      ready_nxt[e] = ready_r[e] || arrive[e];
      if (ar_hs && (alloc_idx == BURST_W'(e))) begin
        ready_nxt[e] = 1'b0;
      end else if (sel_onehot[e]) begin
        ready_nxt[e] = sel_ready_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (ar_hs && (alloc_idx == BURST_W'(e))) begin
        mode_r[e] <= ar_mode;
        addr_r[e] <= i_araddr[PAGE_W-1:0];
        beats_r[e] <= i_arlen;
        slot_r[e] <= ptr_nxt;
        next_slot_r[e] <= ar_slot_next;
        next_half_r[e] <= ar_addr_next[5];
      end else if (sel_onehot[e]) begin
        addr_r[e] <= sel_addr_next;
        beats_r[e] <= sel_beats - LEN_W'(1);
        slot_r[e] <= sel_slot_next;
        next_slot_r[e] <= sel_slot_after;
        next_half_r[e] <= sel_addr_after[5];
      end
    end
  end

  // ===========================================================================
  // Output pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= 1'b0;
    end else begin
      pipe_valid_r <= sel_valid && !sel_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid) begin
      pipe_id_r   <= id[sel_idx];
      pipe_err_r  <= err_r[sel_beat];
      pipe_last_r <= sel_last;
      pipe_beat_r <= sel_beat;
    end
  end

  always_comb begin
    rq_push = pipe_valid_r || (sel_valid && sel_bypass);
    if (pipe_valid_r) begin
      rq_in = '{
          data: ram_rdata[bank_r[pipe_beat_r]],
          id: pipe_id_r,
          err: pipe_err_r,
          last: pipe_last_r
      };
    end else begin
      rq_in = '{data: bypass_data, id: id[sel_idx], err: bypass_err, last: sel_last};
    end
  end

  bdz_fifo #(
      .WIDTH($bits(rout_t)),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_data (rq_in),
      .o_full (unused_rq_full),
      .i_pop  (r_hs),
      .o_data (rq_out),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  // payload held at zero while idle so that nothing is unknown out of reset
  assign o_rvalid = !rq_empty;
  assign o_rid    = o_rvalid ? rq_out.id : '0;
  assign o_rdata  = o_rvalid ? rq_out.data : '0;
  assign o_rresp  = (o_rvalid && rq_out.err) ? RESP_SLVERR : RESP_OKAY;
  assign o_rlast  = o_rvalid && rq_out.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned id_outstanding[1<<ID_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < (1 << ID_W); i++) id_outstanding[i] <= 0;
    end else begin
      for (int i = 0; i < (1 << ID_W); i++) begin
        id_outstanding[i] <= id_outstanding[i] + ((ar_hs && (i_arid == ID_W'(i))) ? 1 : 0) -
                             (((r_hs && o_rlast) && (o_rid == ID_W'(i))) ? 1 : 0);
      end
    end
  end

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rvalid && !i_rready) |=> (o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  )));

  a_r_id_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid |-> (id_outstanding[o_rid] != 0));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BURSTS));

  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> alloc_ok);

  a_slot_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_take |-> (o_lane_valid && !busy_r[ptr_r[RSLOT_W-1:0]]));

  for (genvar l = 0; l < IN_LANES; l++) begin : g_lane_check
    a_beat_into_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rbeat_valid[l] |-> (busy_r[i_rbeat[l].rslot] && !got_r[arrive_beat[l]]));

    a_read_bank_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pipe_valid_r |-> !(i_rbeat_valid[l] && (arrive_beat[l] == pipe_beat_r)));
  end

  a_next_beat_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid |-> (next_slot_r[sel_idx] == sel_slot_next) &&
      (next_half_r[sel_idx] == sel_addr_next[5]));

  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_rbeat_valid) |-> (arrive_beat[0] != arrive_beat[1]));

  a_bypass_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid && sel_bypass) |-> i_rbeat_valid[sel_second] &&
      (arrive_beat[sel_second] == sel_beat));

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid && (sel_last || sel_change)) |->
      (busy_r[sel_slot[RSLOT_W-1:0]] && !done_r[sel_slot[RSLOT_W-1:0]]));

  a_selected_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid && sel_bypass) |-> (arrive[sel_idx] && !pipe_valid_r));

  a_ready_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid && !sel_bypass) |-> got_r[sel_beat]);

  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lane_valid && !i_lane_take) |=> (o_lane_valid && $stable(
      o_lane_req
  )));

  a_rq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_push |-> (rq_count < RQ_CNT_W'(RQ_DEPTH)) || r_hs);
`endif

endmodule
