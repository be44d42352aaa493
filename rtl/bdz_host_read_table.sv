// =============================================================================
// bdz_host_read_table.sv : read burst table and next-beat tracking
// =============================================================================

module bdz_host_read_table
  import bdz_pkg::*;
  import bdz_host_pkg::*;
#(
    parameter int IN_LANES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // burst accepted this cycle
    input logic                     i_load,
    input logic       [BURST_W-1:0] i_load_idx,
    input logic       [ PAGE_W-1:0] i_load_addr,
    input logic       [  LEN_W-1:0] i_load_len,
    input beat_mode_t               i_load_mode,

    // order table
    input logic [BURSTS-1:0] i_valid,
    input logic [BURSTS-1:0] i_head,

    // splitter and return slots
    input logic               i_split_valid,
    input logic               i_split_valid_nxt,
    input logic [BURST_W-1:0] i_split_entry,
    input logic [ RING_W-1:0] i_ptr,
    input logic [ RING_W-1:0] i_ptr_nxt,
    input logic [ RBEATS-1:0] i_got,

    // returned beats
    input logic [IN_LANES-1:0]              i_arrive_valid,
    input logic [IN_LANES-1:0][RBEAT_W-1:0] i_arrive_beat,

    // selection
    input logic [BURSTS-1:0] i_select,
    input logic [BURSTS-1:0] i_retire_pass,

    // bursts as the selection sees them
    output logic [BURSTS-1:0]              o_eligible,
    output logic [BURSTS-1:0]              o_pass_first,
    output logic [BURSTS-1:0]              o_pass_second,
    output logic [BURSTS-1:0]              o_arrive,
    output logic [BURSTS-1:0]              o_last,
    output logic [BURSTS-1:0]              o_change,
    output logic [BURSTS-1:0][RBEAT_W-1:0] o_beat
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // entries
  beat_mode_t [BURSTS-1:0]              mode_r;
  logic       [BURSTS-1:0][ PAGE_W-1:0] addr_r;
  logic       [BURSTS-1:0][  LEN_W-1:0] beats_r;
  logic       [BURSTS-1:0][ RING_W-1:0] slot_r;
  logic       [BURSTS-1:0][ RING_W-1:0] next_slot_r;
  logic       [BURSTS-1:0]              next_half_r;
  logic       [BURSTS-1:0][ PAGE_W-1:0] addr_next_r;
  logic       [BURSTS-1:0][ PAGE_W-1:0] addr_after_r;
  logic       [BURSTS-1:0][ RING_W-1:0] slot_after_r;
  logic       [BURSTS-1:0][RBEAT_W-1:0] beat_now_r;
  logic       [BURSTS-1:0]              ready_r;
  logic       [BURSTS-1:0]              ready_nxt;
  logic       [BURSTS-1:0]              unalloc_r;
  logic       [BURSTS-1:0]              unalloc_nxt;
  logic       [BURSTS-1:0]              advance_r;

  // load
  logic       [BURSTS-1:0]              load_r;
  logic       [PAGE_W-1:0]              load_addr_r;
  logic       [PAGE_W-1:0]              load_addr_next;
  logic       [PAGE_W-1:0]              load_addr_next_r;
  logic       [ LEN_W-1:0]              load_len_r;
  logic       [RING_W-1:0]              load_slot_r;
  logic       [RING_W-1:0]              load_slot_next;
  logic       [RING_W-1:0]              load_slot_next_r;
  logic       [PAGE_W-1:0]              load_addr_after;
  logic       [RING_W-1:0]              load_slot_after;
  beat_mode_t                           load_mode_r;

  // next beat
  logic       [BURSTS-1:0][ PAGE_W-1:0] addr_later;
  logic       [BURSTS-1:0][ RING_W-1:0] slot_now;
  logic       [BURSTS-1:0][ RING_W-1:0] slot_ahead;
  logic       [BURSTS-1:0][ RING_W-1:0] slot_later;
  logic       [BURSTS-1:0]              half_now;
  logic       [BURSTS-1:0]              half_ahead;
  logic       [BURSTS-1:0][RBEAT_W-1:0] beat_ahead;
  logic       [BURSTS-1:0]              next_ready;
  logic       [BURSTS-1:0]              arrive_first;
  logic       [BURSTS-1:0]              arrive_second;

  // ===========================================================================
  // Arrivals
  // ===========================================================================

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      arrive_first[e] = i_arrive_valid[0] && (i_arrive_beat[0] == beat_now_r[e]) &&
                        !unalloc_r[e] && !i_retire_pass[e];
      arrive_second[e] = i_arrive_valid[1] && (i_arrive_beat[1] == beat_now_r[e]) &&
                         !unalloc_r[e] && !i_retire_pass[e];
      o_arrive[e] = arrive_first[e] || arrive_second[e];
      o_eligible[e] = i_valid[e] && i_head[e] && ready_r[e];
      o_pass_first[e] = i_valid[e] && i_head[e] && arrive_first[e];
      o_pass_second[e] = i_valid[e] && i_head[e] && arrive_second[e];
    end
  end

  // ===========================================================================
  // Next beat
  // ===========================================================================

  // Each burst keeps its next beat's address, slot and readiness worked out
  // from its own flops, so the grant only steers one-hot AND-OR selects.
  // A selected burst's entry steps one cycle later, from a flop, which keeps
  // the grant off the enables of some fifty flops per burst. Until it steps,
  // the burst's current beat is the one its entry keeps as next.
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      addr_later[e] = beat_next(addr_after_r[e], mode_r[e]);
      slot_later[e] = slot_after_r[e] +
                      RING_W'(addr_later[e][PAGE_W-1:6] != addr_after_r[e][PAGE_W-1:6]);
      slot_now[e] = advance_r[e] ? next_slot_r[e] : slot_r[e];
      slot_ahead[e] = advance_r[e] ? slot_after_r[e] : next_slot_r[e];
      half_now[e] = advance_r[e] ? next_half_r[e] : addr_r[e][5];
      half_ahead[e] = advance_r[e] ? addr_after_r[e][5] : next_half_r[e];
      o_change[e] = (slot_ahead[e] != slot_now[e]);
      o_last[e] = (beats_r[e] == (advance_r[e] ? LEN_W'(1) : '0));
      beat_ahead[e] = {slot_ahead[e][RSLOT_W-1:0], half_ahead[e]};
    end
  end

  assign o_beat = beat_now_r;

  // The next beat is looked up in the arrival flags from flops alone, and
  // the arriving beats are compared with it beside the lookup, which keeps
  // them off the 256-way select. A slot ahead of a burst is never freed while
  // the burst still needs it.
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      next_ready[e] = i_got[beat_ahead[e]] ||
                      (i_arrive_valid[0] && (i_arrive_beat[0] == beat_ahead[e])) ||
                      (i_arrive_valid[1] && (i_arrive_beat[1] == beat_ahead[e]));
      if (i_split_valid && (i_split_entry == BURST_W'(e)) && (slot_ahead[e] == i_ptr)) begin
        next_ready[e] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Readiness
  // ===========================================================================

  // Whether a burst's current slot is still unreserved is kept in a flop, so
  // the ring pointer stays off the arrival compare.
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      unalloc_nxt[e] = !i_load && i_split_valid_nxt && (i_split_entry == BURST_W'(e)) &&
                       (load_r[e] ? (load_slot_r == i_ptr_nxt) :
                        i_select[e] ? (slot_ahead[e] == i_ptr_nxt) : (slot_now[e] == i_ptr_nxt));
      if (i_load && (i_load_idx == BURST_W'(e))) begin
        unalloc_nxt[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unalloc_r <= '0;
      advance_r <= '0;
    end else begin
      unalloc_r <= unalloc_nxt;
      advance_r <= i_select;
    end
  end

  // A burst being allocated is never selected, so the grant can come last.
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      ready_nxt[e] = ready_r[e] || o_arrive[e];
      if (i_select[e]) begin
        ready_nxt[e] = next_ready[e] && !o_last[e];
      end else if (i_load && (i_load_idx == BURST_W'(e))) begin
        ready_nxt[e] = 1'b0;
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

  // ===========================================================================
  // Entries
  // ===========================================================================

  // The current beat is also kept whole in flops of its own, so the arriving
  // beats meet no select before their compare.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (i_select[e]) begin
        beat_now_r[e] <= beat_ahead[e];
      end else if (load_r[e]) begin
        beat_now_r[e] <= {load_slot_r[RSLOT_W-1:0], load_addr_r[5]};
      end
    end
  end

  // A new burst is written into its entry a cycle after its AR handshake,
  // from flops, so the free-entry search and the AR valid stay off the entry's
  // enables. The burst cannot be chosen before it is linked to its ID.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      for (int e = 0; e < BURSTS; e++) load_r[e] <= i_load && (i_load_idx == BURST_W'(e));
    end
  end

  assign load_addr_next = beat_next(i_load_addr, i_load_mode);
  assign load_slot_next = i_ptr_nxt + RING_W'(load_addr_next[PAGE_W-1:6] != i_load_addr[PAGE_W-1:6]);

  always_ff @(posedge i_clk) begin
    load_addr_r      <= i_load_addr;
    load_addr_next_r <= load_addr_next;
    load_len_r       <= i_load_len;
    load_slot_r      <= i_ptr_nxt;
    load_slot_next_r <= load_slot_next;
    load_mode_r      <= i_load_mode;
  end

  // Each entry keeps the beat after its next one as well, so the slot a
  // step ahead comes from flops and not through an address adder.
  assign load_addr_after = beat_next(load_addr_next_r, load_mode_r);
  assign load_slot_after = load_slot_next_r +
                           RING_W'(load_addr_after[PAGE_W-1:6] != load_addr_next_r[PAGE_W-1:6]);

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (load_r[e]) begin
        addr_r[e]       <= load_addr_r;
        addr_next_r[e]  <= load_addr_next_r;
        addr_after_r[e] <= load_addr_after;
        beats_r[e]      <= load_len_r;
        slot_r[e]       <= load_slot_r;
        next_slot_r[e]  <= load_slot_next_r;
        slot_after_r[e] <= load_slot_after;
        next_half_r[e]  <= load_addr_next_r[5];
      end else if (advance_r[e]) begin
        addr_r[e]       <= addr_next_r[e];
        addr_next_r[e]  <= addr_after_r[e];
        addr_after_r[e] <= addr_later[e];
        beats_r[e]      <= beats_r[e] - LEN_W'(1);
        slot_r[e]       <= next_slot_r[e];
        next_slot_r[e]  <= slot_after_r[e];
        slot_after_r[e] <= slot_later[e];
        next_half_r[e]  <= addr_after_r[e][5];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (load_r[e]) begin
        mode_r[e] <= load_mode_r;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the kept next beat agrees with a walk from the current address
  for (genvar e = 0; e < BURSTS; e++) begin : g_ahead_check
    a_next_beat_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid[e] && !load_r[e]) |-> (addr_next_r[e] == beat_next(
        addr_r[e], mode_r[e]
    )) && (next_half_r[e] == addr_next_r[e][5]) &&
        (next_slot_r[e] ==
         slot_r[e] + RING_W'(addr_next_r[e][PAGE_W-1:6] != addr_r[e][PAGE_W-1:6])));

    a_after_beat_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid[e] && !load_r[e]) |-> (addr_after_r[e] == beat_next(
        addr_next_r[e], mode_r[e]
    )) && (slot_after_r[e] ==
           next_slot_r[e] + RING_W'(addr_after_r[e][PAGE_W-1:6] != addr_next_r[e][PAGE_W-1:6])));
  end

  // the kept flag agrees with the ring pointer
  for (genvar e = 0; e < BURSTS; e++) begin : g_unalloc_check
    a_unalloc_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        unalloc_r[e] == (i_split_valid && (i_split_entry == BURST_W'(e)) &&
                         ((load_r[e] ? load_slot_r : slot_now[e]) == i_ptr)));

    a_load_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_r[e] |-> (i_valid[e] && !i_head[e] && !ready_r[e] && !advance_r[e] && !i_select[e]));
  end

  // a burst steps late only if it is still open or has just retired
  for (genvar e = 0; e < BURSTS; e++) begin : g_beat_check
    a_beat_now_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid[e] && !load_r[e]) |-> (beat_now_r[e] == {slot_now[e][RSLOT_W-1:0], half_now[e]}));
  end

  a_advance_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (advance_r & ~i_valid & ~$past(
      i_select & o_last
  )) == '0);

  a_retire_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_retire_pass & ~(i_valid & i_head)) == '0) &&
      ((i_retire_pass & (i_select | ready_r)) == '0));
`endif

endmodule
