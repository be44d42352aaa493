// =============================================================================
// bdz_mt_replay.sv : tracker replay engine, one entry per run
// =============================================================================

module bdz_mt_replay
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    parameter int NODES   = WAIT_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry state
    input logic [ENTRIES-1:0]                i_eligible,
    input logic [ENTRIES-1:0]                i_live,
    input logic [ENTRIES-1:0]                i_fixup,
    input logic [ENTRIES-1:0]                i_listed,
    input logic [ENTRIES-1:0][   NODE_W-1:0] i_head,
    input logic [ENTRIES-1:0][   NODE_W-1:0] i_tail,
    input logic [  NODES-1:0][   NODE_W-1:0] i_next,
    input logic [ENTRIES-1:0][     SB_W-1:0] i_sb,
    input logic [ENTRIES-1:0][SET_W_MAX-1:0] i_set,
    input logic [ENTRIES-1:0][    WAY_W-1:0] i_way,

    // retire from the effects stage
    input logic            i_retire_valid,
    input logic            i_retire_squash,
    input logic            i_retire_turn,
    input logic [MT_W-1:0] i_retire_id,

    // wait store read
    output logic                    o_ram_re,
    output logic       [NODE_W-1:0] o_ram_raddr,
    input  wait_word_t              i_ram_rdata,

    // replay into the arbitration stage
    output logic    o_rp_valid,
    output lookup_t o_rp,
    output logic    o_rp_turn,
    input  logic    i_rp_take
);

  localparam int PICK_W = $clog2(ENTRIES);

  // ===========================================================================
  // Runs
  // ===========================================================================

  // One entry is replayed at a time, and a new one starts only when no
  // replay is left in the pipeline, so a node is never in flight twice.
  logic [     MT_W-1:0] pick_id;
  logic [  ENTRIES-1:0] pick_grant;
  logic                 eng_active_r;
  logic [     MT_W-1:0] eng_id_r;
  logic [  ENTRIES-1:0] eng_vec_r;
  logic                 eng_listed;
  logic                 eng_live;
  logic [   NODE_W-1:0] eng_tail;
  logic                 eng_fix_r;
  logic [   NODE_W-1:0] eng_node_r;
  logic [          2:0] inflight_r;
  logic                 rp_valid_r;
  logic                 rp_fix_r;
  logic [   NODE_W-1:0] rp_node_r;
  logic [     MT_W-1:0] rp_id_r;
  logic [     SB_W-1:0] rp_sb_r;
  logic [SET_W_MAX-1:0] rp_set_r;
  logic [    WAY_W-1:0] rp_way_r;
  logic                 slot_free;
  logic                 start;
  logic                 emit_fix;
  logic                 emit_node;
  logic                 stop;
  logic                 eng_fresh_r;
  logic [   NODE_W-1:0] eng_cur;

  // Round-robin pick. Entries at or above the pointer go first, and the
  // pointer is kept as a thermometer mask. The mask moves past the entry of
  // a run in the cycle after the run starts, which is before the next start
  // can come.
  logic [  ENTRIES-1:0] rr_mask_r;
  logic                 started_r;
  logic                 upper_ok;
  logic [   PICK_W-1:0] upper_id;
  logic [  ENTRIES-1:0] upper_vec;
  logic                 lower_ok;
  logic [   PICK_W-1:0] lower_id;
  logic [  ENTRIES-1:0] lower_vec;

  bdz_mt_pick #(
      .N(ENTRIES)
  ) u_pick_upper (
      .i_vec   (i_eligible & rr_mask_r),
      .o_valid (upper_ok),
      .o_idx   (upper_id),
      .o_onehot(upper_vec)
  );

  bdz_mt_pick #(
      .N(ENTRIES)
  ) u_pick_lower (
      .i_vec   (i_eligible),
      .o_valid (lower_ok),
      .o_idx   (lower_id),
      .o_onehot(lower_vec)
  );

  assign pick_grant = upper_ok ? upper_vec : lower_vec;
  assign pick_id    = MT_W'(upper_ok ? upper_id : lower_id);

  function automatic logic [ENTRIES-1:0] above_of(input logic [ENTRIES-1:0] onehot);
    logic [ENTRIES-1:0] above;
    above = onehot << 1;
    for (int step = 1; step < ENTRIES; step = step * 2) above = above | (above << step);
    return above;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      rr_mask_r <= '1;
    end else begin
      started_r <= start;
      if (started_r) rr_mask_r <= above_of(eng_vec_r);
    end
  end

  // entry of the run, read through its one-hot vector
  assign eng_listed = (eng_vec_r & i_listed) != '0;
  assign eng_live   = (eng_vec_r & i_live) != '0;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(NODE_W)
  ) u_tail_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (eng_vec_r),
      .i_data (i_tail),
      .o_data (eng_tail)
  );

  assign slot_free = !rp_valid_r || i_rp_take;
  assign start = !eng_active_r && (inflight_r == '0) && !rp_valid_r && lower_ok;
  assign stop = eng_active_r && (!eng_live
      || (i_retire_valid && i_retire_squash && (i_retire_id == eng_id_r)));
  assign emit_fix = eng_active_r && !stop && slot_free && eng_fix_r;
  assign emit_node = eng_active_r && !stop && slot_free && !eng_fix_r && eng_listed;
  assign o_ram_re = emit_node;
  assign o_ram_raddr = eng_cur;

  // The first node of a run is read from the head when it is emitted, not
  // when the run starts. A waiter that joins an empty list at the start edge
  // is then the head that the run reads after its fix-up.
  logic [NODE_W-1:0] eng_head;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(NODE_W)
  ) u_head_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (eng_vec_r),
      .i_data (i_head),
      .o_data (eng_head)
  );

  assign eng_cur = eng_fresh_r ? eng_head : eng_node_r;

  // superblock, set and way of a fix-up
  logic [     SB_W-1:0] eng_sb;
  logic [SET_W_MAX-1:0] eng_set;
  logic [    WAY_W-1:0] eng_way;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(SB_W)
  ) u_sb_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (eng_vec_r),
      .i_data (i_sb),
      .o_data (eng_sb)
  );

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(SET_W_MAX)
  ) u_set_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (eng_vec_r),
      .i_data (i_set),
      .o_data (eng_set)
  );

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(WAY_W)
  ) u_way_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (eng_vec_r),
      .i_data (i_way),
      .o_data (eng_way)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_active_r <= 1'b0;
      inflight_r   <= '0;
      rp_valid_r   <= 1'b0;
    end else begin
      inflight_r <= inflight_r + 3'(i_rp_take) - 3'(i_retire_valid);
      if (i_rp_take) rp_valid_r <= 1'b0;
      if (emit_fix || emit_node) rp_valid_r <= 1'b1;
      if (start) begin
        eng_active_r <= 1'b1;
      end else if (stop) begin
        eng_active_r <= 1'b0;
      end else if (emit_fix && !eng_listed) begin
        eng_active_r <= 1'b0;
      end else if (emit_node && (eng_cur == eng_tail)) begin
        eng_active_r <= 1'b0;
      end else if (eng_active_r && !eng_fix_r && !eng_listed) begin
        eng_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The run's registers follow the pick while the engine is idle, so a
    // start only has to set eng_active_r.
    if (!eng_active_r) begin
      eng_id_r    <= pick_id;
      eng_fix_r   <= (pick_grant & i_fixup) != '0;
      eng_fresh_r <= 1'b1;
    end else begin
      if (emit_fix) eng_fix_r <= 1'b0;
      if (emit_node) begin
        eng_fresh_r <= 1'b0;
        eng_node_r  <= i_next[eng_cur];
      end
    end
    if (emit_fix || emit_node) begin
      rp_fix_r  <= emit_fix;
      rp_node_r <= eng_cur;
      rp_id_r   <= eng_id_r;
    end
    if (emit_fix) begin
      rp_sb_r  <= eng_sb;
      rp_set_r <= eng_set;
      rp_way_r <= eng_way;
    end
  end

  // The run's vector drives one-hot selects, so it is reset to empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_vec_r <= '0;
    end else if (!eng_active_r) begin
      eng_vec_r <= pick_grant;
    end
  end

  always_comb begin
    o_rp             = '0;
    o_rp.from_replay = 1'b1;
    o_rp.node        = rp_node_r;
    o_rp.rp_entry    = rp_id_r;
    if (rp_fix_r) begin
      o_rp.kind   = LK_FIXUP;
      o_rp.sb     = rp_sb_r;
      o_rp.set    = rp_set_r;
      o_rp.way    = rp_way_r;
      o_rp.by_way = 1'b1;
    end else if (i_ram_rdata.is_maint) begin
      o_rp.kind   = LK_MAINT;
      o_rp.maint  = i_ram_rdata.maint;
      o_rp.sb     = i_ram_rdata.maint.sb;
      o_rp.set    = i_ram_rdata.maint.set;
      o_rp.way    = i_ram_rdata.maint.way;
      o_rp.by_way = !i_ram_rdata.maint.by_sb;
    end else begin
      o_rp.kind = LK_REQ;
      o_rp.req  = i_ram_rdata.req;
      o_rp.sb   = sb_of(i_ram_rdata.req.req.saddr);
    end
  end

  assign o_rp_valid = rp_valid_r;

  // ===========================================================================
  // Maintenance replays held to turns
  // ===========================================================================

  // A maintenance replay short of a resource stays at the head of its list,
  // and the entry is marked so that this head is offered only in maintenance
  // turns. It is the first node of the entry's next run. The mark clears
  // when a replay of the entry passes or the entry is released.
  logic [ENTRIES-1:0] turn_held_r;
  logic               rp_turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_held_r <= '0;
      rp_turn_r   <= 1'b0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!i_live[e]) begin
          turn_held_r[e] <= 1'b0;
        end else if (i_retire_valid && (i_retire_id == MT_W'(e))) begin
          if (i_retire_turn) turn_held_r[e] <= 1'b1;
          else if (!i_retire_squash) turn_held_r[e] <= 1'b0;
        end
      end
      if (emit_fix || emit_node) begin
        rp_turn_r <= emit_node && eng_fresh_r && ((eng_vec_r & turn_held_r) != '0);
      end
    end
  end

  assign o_rp_turn = rp_turn_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_turn_squashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_turn |-> (i_retire_valid && i_retire_squash));

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= 3'd5);

  a_emit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (emit_fix || emit_node) |-> eng_live);

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick_grant
  ) && ((pick_grant & ~i_eligible) == '0) && ((i_eligible != '0) == (pick_grant != '0)));

  // Runs started for other entries while each entry stays i_eligible
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fair
    logic [MT_W:0] waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waited_r <= '0;
      end else if (!i_eligible[e] || (start && pick_grant[e])) begin
        waited_r <= '0;
      end else if (start) begin
        waited_r <= waited_r + (MT_W + 1)'(1);
      end
    end

    a_started_within_entries :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(waited_r) <= ENTRIES - 1);
  end

`endif

endmodule
