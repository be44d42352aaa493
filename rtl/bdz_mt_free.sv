// =============================================================================
// bdz_mt_free.sv : tracker free-entry pair and admission flag
// =============================================================================

module bdz_mt_free
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    parameter int NODES   = WAIT_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // entry and node state of this cycle
    input logic [ENTRIES-1:0] i_free,
    input logic [ENTRIES-1:0] i_release,
    input logic [  NODES-1:0] i_node_free,

    // entries taken at the coming edge
    input logic               i_alloc_valid,
    input logic [   MT_W-1:0] i_alloc_id,
    input logic [ENTRIES-1:0] i_alloc_vec,
    input logic               i_victim_valid,
    input logic [   MT_W-1:0] i_victim_id,
    input logic [ENTRIES-1:0] i_victim_vec,

    output logic [1:0]              o_free_ok,
    output logic                    o_free_three,
    output logic [1:0][   MT_W-1:0] o_free_id,
    output logic [1:0][ENTRIES-1:0] o_offered_vec,
    output logic                    o_admit_ok
);

  localparam int ENTRY_COUNT_W = $clog2(ENTRIES + 1);
  localparam int NODE_COUNT_W = $clog2(NODES + 1);
  localparam int PICK_W = $clog2(ENTRIES);

  // ===========================================================================
  // Offered pair
  // ===========================================================================

  // Four free entries are kept in flops: the pair offered last cycle and two
  // spares. The pair of this cycle is the first two of them that the
  // effects stage does not allocate now, so it is exact without a pick
  // behind the allocation.
  localparam int HELD = 4;

  logic [HELD-1:0]              held_ok_r;
  logic [HELD-1:0][   MT_W-1:0] held_id_r;
  logic [HELD-1:0][ENTRIES-1:0] held_vec_r;
  logic [HELD-1:0]              usable;
  logic [HELD-1:2]              in_pair;
  logic [     1:0]              pair_ok;
  logic [     1:0][   MT_W-1:0] pair_id;
  logic [     1:0][ENTRIES-1:0] pair_vec;

  always_comb begin
    for (int i = 0; i < HELD; i++) begin
      usable[i] = held_ok_r[i] && !(i_alloc_valid && (i_alloc_id == held_id_r[i]))
          && !(i_victim_valid && (i_victim_id == held_id_r[i]));
    end
    pair_ok  = '0;
    pair_id  = '0;
    pair_vec = '0;
    for (int i = HELD - 1; i >= 0; i--) begin
      if (usable[i]) begin
        pair_ok[1]  = pair_ok[0];
        pair_id[1]  = pair_id[0];
        pair_vec[1] = pair_vec[0];
        pair_ok[0]  = 1'b1;
        pair_id[0]  = held_id_r[i];
        pair_vec[0] = held_vec_r[i];
      end
    end
    // a spare is in the pair when fewer than two held entries ahead of it are usable
    in_pair[2] = usable[2] && !(usable[0] && usable[1]);
    in_pair[3] = usable[3] && ((2'(usable[0]) + 2'(usable[1]) + 2'(usable[2])) < 2'd2);
  end

  assign o_free_ok = pair_ok;
  assign o_free_id = pair_id;

  // Three usable held entries, asked only while a unit is kept for
  // maintenance. Free entries outside the held four are not counted.
  assign o_free_three = (usable[0] && usable[1] && (usable[2] || usable[3]))
      || (usable[2] && usable[3] && (usable[0] || usable[1]));

  // The pair offered last cycle, which this cycle's allocations take
  assign o_offered_vec = held_vec_r[1:0];

  // Spares for the next cycle: the spares left out of the pair, then the
  // lowest and the highest free entry that is not held. The picks see no
  // allocation compare, which only selects among their results.
  logic [ENTRIES-1:0] held_all;
  logic [ENTRIES-1:0] taken_vec;
  logic [ENTRIES-1:0] cand;
  logic               low_ok;
  logic [ PICK_W-1:0] low_id;
  logic [ENTRIES-1:0] low_vec;
  logic               high_ok;
  logic [ PICK_W-1:0] high_id_reversed;
  logic [ENTRIES-1:0] high_vec_reversed;
  logic [ENTRIES-1:0] high_vec;

  always_comb begin
    held_all = '0;
    for (int i = 0; i < HELD; i++) held_all = held_all | held_vec_r[i];
  end

  assign taken_vec = i_alloc_vec | i_victim_vec;
  assign cand = (i_free | i_release) & ~taken_vec & ~held_all;

  bdz_mt_pick #(
      .N(ENTRIES)
  ) u_cand_low (
      .i_vec   (cand),
      .o_valid (low_ok),
      .o_idx   (low_id),
      .o_onehot(low_vec)
  );

  bdz_mt_pick #(
      .N(ENTRIES)
  ) u_cand_high (
      .i_vec   ({<<{cand}}),
      .o_valid (high_ok),
      .o_idx   (high_id_reversed),
      .o_onehot(high_vec_reversed)
  );

  assign high_vec = {<<{high_vec_reversed}};

  // The high pick is a second spare when the candidates number two or
  // more. That is counted by a tree beside the picks, since a compare of
  // their results would sit behind both.
  localparam int TREE_W = 1 << $clog2(ENTRIES);

  logic cand_two;

  always_comb begin
    logic [TREE_W-1:0] any_node;
    logic [TREE_W-1:0] two_node;
    any_node = TREE_W'(cand);
    two_node = '0;
    for (int width = TREE_W >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        two_node[i] = two_node[2*i] || two_node[2*i+1] || (any_node[2*i] && any_node[2*i+1]);
        any_node[i] = any_node[2*i] || any_node[2*i+1];
      end
    end
    cand_two = two_node[0];
  end

  logic [HELD-1:0]              spare_ok;
  logic [HELD-1:0][   MT_W-1:0] spare_id;
  logic [HELD-1:0][ENTRIES-1:0] spare_vec;
  logic [     1:0]              next_ok;
  logic [     1:0][   MT_W-1:0] next_id;
  logic [     1:0][ENTRIES-1:0] next_vec;

  always_comb begin
    spare_ok = {cand_two, low_ok, usable[3] && !in_pair[3], usable[2] && !in_pair[2]};
    spare_id = {
      MT_W'(ENTRIES - 1) - MT_W'(high_id_reversed), MT_W'(low_id), held_id_r[3], held_id_r[2]
    };
    spare_vec = {high_vec, low_vec, held_vec_r[3], held_vec_r[2]};
    next_ok = '0;
    next_id = '0;
    next_vec = '0;
    for (int i = HELD - 1; i >= 0; i--) begin
      if (spare_ok[i]) begin
        next_ok[1]  = next_ok[0];
        next_id[1]  = next_id[0];
        next_vec[1] = next_vec[0];
        next_ok[0]  = 1'b1;
        next_id[0]  = spare_id[i];
        next_vec[0] = spare_vec[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_ok_r  <= '1;
      held_id_r  <= {MT_W'(3), MT_W'(2), MT_W'(1), MT_W'(0)};
      held_vec_r <= {ENTRIES'(8), ENTRIES'(4), ENTRIES'(2), ENTRIES'(1)};
    end else begin
      held_ok_r[1:0]  <= pair_ok;
      held_id_r[1:0]  <= pair_id;
      held_vec_r[1:0] <= pair_vec;
      held_ok_r[3:2]  <= next_ok;
      held_id_r[3:2]  <= next_id;
      held_vec_r[3:2] <= next_vec;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  // The thresholds are applied before the flop, so the flag shows the
  // counts of the previous cycle with no compare behind it.
  logic [ENTRY_COUNT_W-1:0] entry_count;
  logic [ NODE_COUNT_W-1:0] node_count;
  logic                     admit_r;

  always_comb begin
    entry_count = ENTRY_COUNT_W'($countones(i_free));
    node_count  = NODE_COUNT_W'($countones(i_node_free));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_r <= 1'b1;
    end else begin
      admit_r <= (int'(entry_count) >= ADMIT_ENTRIES) && (int'(node_count) >= ADMIT_NODES);
    end
  end

  assign o_admit_ok = admit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  int usable_free;

  assign usable_free = $countones(i_free & ~taken_vec);

  a_held_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_all & ~i_free) == '0);

  a_held_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      held_all
  ) == $countones(
      held_ok_r
  ));

  a_held_encoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_vec_r[0] == (held_ok_r[0] ? (ENTRIES'(1) << held_id_r[0]) : '0))
      && (held_vec_r[1] == (held_ok_r[1] ? (ENTRIES'(1) << held_id_r[1]) : '0))
      && (held_vec_r[2] == (held_ok_r[2] ? (ENTRIES'(1) << held_id_r[2]) : '0))
      && (held_vec_r[3] == (held_ok_r[3] ? (ENTRIES'(1) << held_id_r[3]) : '0)));

  // Two entries are offered whenever two are free after this cycle's allocations
  a_pair_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(pair_ok[0]) + int'(pair_ok[1])) >= ((usable_free < 2) ? usable_free : 2));

  a_three_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_three |-> (usable_free >= 3));

  a_two_picks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_two == (high_ok && (high_vec != low_vec)));

  a_pair_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok[1] |-> pair_ok[0]);
`endif

endmodule
