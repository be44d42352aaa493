// =============================================================================
// bdz_mt_wait.sv : tracker wait lists and wait store
// =============================================================================

module bdz_mt_wait
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    parameter int NODES   = WAIT_ENTRIES,
    // one entry may be popped and joined in the same cycle
    parameter bit REJOIN  = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // joins and pops from the effects stage (S3)
    input logic                    i_join_valid,
    input logic       [  MT_W-1:0] i_join_id,
    input wait_word_t              i_join_word,
    input logic                    i_pop_valid,
    input logic       [  MT_W-1:0] i_pop_id,
    input logic       [NODE_W-1:0] i_pop_node,
    input logic                    i_pop_maint,
    // place of a line waiter put back, and whether it is the popped head
    input logic       [NODE_W-1:0] i_rejoin_after,
    input logic                    i_rejoin_head,

    // entries that this cycle's join and pop name
    output logic [ENTRIES-1:0] o_join_vec,
    output logic [ENTRIES-1:0] o_pop_vec,

    // lists as stored
    output logic [ENTRIES-1:0]             o_listed,
    output logic [ENTRIES-1:0]             o_single,
    output logic [ENTRIES-1:0][NODE_W-1:0] o_head,
    output logic [ENTRIES-1:0][NODE_W-1:0] o_head_next,
    output logic [ENTRIES-1:0][NODE_W-1:0] o_tail,
    output logic [  NODES-1:0][NODE_W-1:0] o_link,

    // free nodes
    output logic [ NODES-1:0] o_node_free,
    output logic [NODE_W-1:0] o_join_node,
    output logic              o_node_ok,
    output logic              o_node_spare,

    // store reads of the replay engine
    input  logic                    i_read,
    input  logic       [NODE_W-1:0] i_read_node,
    output wait_word_t              o_read_word,

    output logic o_maint_waiting
);

  localparam int COUNT_W = NODE_W + 1;
  localparam int STORE_ADDR_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int STORE_W = $bits(wait_word_t);
  localparam int NODE_COUNT_W = $clog2(NODES + 1);

  // list state
  logic [ENTRIES-1:0][ NODE_W-1:0] head_r;
  logic [ENTRIES-1:0][ NODE_W-1:0] tail_r;
  logic [ENTRIES-1:0][ NODE_W-1:0] head_next_r;
  logic [ENTRIES-1:0][COUNT_W-1:0] count_r;
  logic [  NODES-1:0][ NODE_W-1:0] next_r;
  logic [  NODES-1:0]              node_free_r;
  logic [ENTRIES-1:0]              listed;
  logic [ENTRIES-1:0]              single;

  // entries of the join and the pop
  logic [ENTRIES-1:0]              join_dec;
  logic [ENTRIES-1:0]              pop_dec;
  logic [ENTRIES-1:0]              join_vec;
  logic [ENTRIES-1:0]              pop_vec;

  always_comb begin
    join_dec = ENTRIES'(1) << i_join_id;
    pop_dec  = ENTRIES'(1) << i_pop_id;
    join_vec = i_join_valid ? join_dec : '0;
    pop_vec  = i_pop_valid ? pop_dec : '0;
  end

  assign o_join_vec  = join_vec;
  assign o_pop_vec   = pop_vec;
  assign o_listed    = listed;
  assign o_single    = single;
  assign o_head      = head_r;
  assign o_head_next = head_next_r;
  assign o_tail      = tail_r;
  assign o_link      = next_r;
  assign o_node_free = node_free_r;

  // ===========================================================================
  // Free nodes
  // ===========================================================================

  // The join of this cycle takes the lowest free node. It is picked a cycle
  // ahead from the next free set and registered, because the outcome stage
  // reads it as the new head of a list that the join starts.
  //
  // A line waiter put back keeps its own node, so its pop and join neither
  // free nor take one. It must not need a free node, or a full store would
  // leave the head of a line list cancelled for good.
  logic                    rejoin;
  logic                    node_take;
  logic                    node_give;
  logic                    node_any_r;
  logic [      NODE_W-1:0] node_id_r;
  logic [STORE_ADDR_W-1:0] node_pick;
  logic [       NODES-1:0] node_onehot_r;
  logic [       NODES-1:0] node_free_nxt;
  logic                    node_any_nxt;
  logic [       NODES-1:0] node_onehot_nxt;

  bdz_mt_pick #(
      .N(NODES)
  ) u_node_free (
      .i_vec   (node_free_nxt),
      .o_valid (node_any_nxt),
      .o_idx   (node_pick),
      .o_onehot(node_onehot_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_any_r    <= 1'b1;
      node_onehot_r <= NODES'(1);
      node_id_r     <= '0;
    end else begin
      node_any_r    <= node_any_nxt;
      node_onehot_r <= node_onehot_nxt;
      node_id_r     <= NODE_W'(node_pick);
    end
  end

  assign rejoin = REJOIN && i_join_valid && i_pop_valid && (i_join_id == i_pop_id);
  assign node_take = i_join_valid && !rejoin;
  assign node_give = i_pop_valid && !rejoin;

  assign node_free_nxt = (node_free_r & ~(node_take ? node_onehot_r : '0))
      | (node_give ? (NODES'(1) << i_pop_node) : '0);

  // The free nodes are also counted, so the check of S2 reads flops only
  logic [NODE_COUNT_W-1:0] node_count_r;
  logic                    node_one;
  logic                    node_two;
  logic                    node_three;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_count_r <= NODE_COUNT_W'(NODES);
    end else begin
      node_count_r <= node_count_r - NODE_COUNT_W'(node_take) + NODE_COUNT_W'(node_give);
    end
  end

  assign node_one     = node_count_r != '0;
  assign node_two     = node_count_r > NODE_COUNT_W'(1);
  assign node_three   = node_count_r > NODE_COUNT_W'(2);

  // A put-back in S3 is counted here as if it took a node. That keeps the
  // compare of the join and pop ids off the S2 cancel path, at the cost of a
  // lookup retried while one node is left.
  assign o_node_ok    = i_join_valid ? node_two : node_one;
  assign o_node_spare = i_join_valid ? node_three : node_two;
  assign o_join_node  = node_id_r;

  // ===========================================================================
  // Lists
  // ===========================================================================

  logic [ NODE_W-1:0]              join_node;
  logic [       15:0]              maint_wait_r;
  logic [       15:0]              maint_wait_step;
  logic [       15:0]              maint_wait_up;
  logic [       15:0]              maint_wait_down;
  logic                            join_listed;
  logic [ NODE_W-1:0]              join_tail;
  logic [ENTRIES-1:0][COUNT_W-1:0] count_up;
  logic [ENTRIES-1:0][COUNT_W-1:0] count_down;
  logic [STORE_W-1:0]              read_bits;

  assign join_listed = (join_dec & listed) != '0;

  // A line waiter put back is unlinked from the head and linked in again
  // behind i_rejoin_after, which need not be the tail.
  logic              rejoin_tail;
  logic              rejoin_second;
  logic [NODE_W-1:0] join_link;

  assign rejoin_tail = i_rejoin_after == join_tail;
  assign join_link   = rejoin ? i_rejoin_after : join_tail;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(NODE_W)
  ) u_join_tail_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (join_dec),
      .i_data (tail_r),
      .o_data (join_tail)
  );

  assign join_node = rejoin ? i_pop_node : node_id_r;

  // parked maintenance lookups
  assign maint_wait_step = 16'(i_join_valid && i_join_word.is_maint)
          - 16'(i_pop_valid && i_pop_maint);
  assign maint_wait_up = maint_wait_r + 16'd1;
  assign maint_wait_down = maint_wait_r - 16'd1;
  assign o_maint_waiting = maint_wait_r != '0;

  bdz_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(STORE_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_re   (i_read),
      .i_raddr(STORE_ADDR_W'(i_read_node)),
      .o_rdata(read_bits),
      .i_we   (i_join_valid),
      .i_waddr(STORE_ADDR_W'(join_node)),
      .i_wdata(i_join_word)
  );

  assign o_read_word = wait_word_t'(read_bits);

  // list lengths
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      count_up[e]   = count_r[e] + COUNT_W'(1);
      count_down[e] = count_r[e] - COUNT_W'(1);
      listed[e]     = count_r[e] != '0;
      single[e]     = count_r[e] == COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      node_free_r  <= '1;
      maint_wait_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (join_vec[e]) count_r[e] <= count_up[e];
        if (pop_vec[e]) count_r[e] <= count_down[e];
        if (REJOIN && join_vec[e] && pop_vec[e]) count_r[e] <= count_r[e];
      end
      node_free_r <= node_free_nxt;
      if (maint_wait_step == 16'd1) maint_wait_r <= maint_wait_up;
      else if (maint_wait_step == '1) maint_wait_r <= maint_wait_down;
    end
  end

  // The successor of each head is kept beside it for lists of two or more,
  // so the head after a pop reaches the outcome stage without a read of
  // the links at the popped node. A pop that empties the list leaves both
  // unused.
  logic [NODE_W-1:0] pop_head_next;
  logic [NODE_W-1:0] pop_third;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W(NODE_W)
  ) u_pop_next_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (pop_dec),
      .i_data (head_next_r),
      .o_data (pop_head_next)
  );

  assign pop_third     = next_r[pop_head_next];
  assign rejoin_second = i_rejoin_after == pop_head_next;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (join_vec[e] && (!rejoin || rejoin_tail)) tail_r[e] <= join_node;
      if (join_vec[e] && !listed[e]) head_r[e] <= join_node;
      if (join_vec[e] && single[e]) head_next_r[e] <= join_node;
      if (pop_vec[e]) head_r[e] <= pop_head_next;
      if (pop_vec[e]) head_next_r[e] <= pop_third;
      // A waiter put back behind the new head becomes its successor, and one
      // put back behind itself stays the head, because the links are
      // written only at this edge.
      if (rejoin && pop_vec[e] && rejoin_second) head_next_r[e] <= join_node;
      if (rejoin && pop_vec[e] && i_rejoin_head) begin
        head_r[e]      <= join_node;
        head_next_r[e] <= pop_head_next;
      end
    end
    if (i_join_valid && join_listed && !(rejoin && i_rejoin_head)) next_r[join_link] <= join_node;
    if (rejoin && !i_rejoin_head) next_r[join_node] <= next_r[i_rejoin_after];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Module state reaches these functions only through arguments, as in the
  // tracker, so they see the sampled values.
  function automatic int listed_nodes(input logic [ENTRIES-1:0][COUNT_W-1:0] count);
    int n;
    n = 0;
    for (int e = 0; e < ENTRIES; e++) n += int'(count[e]);
    return n;
  endfunction

  function automatic logic head_next_ok(
      input logic [ENTRIES-1:0][COUNT_W-1:0] count, input logic [ENTRIES-1:0][NODE_W-1:0] head,
      input logic [ENTRIES-1:0][NODE_W-1:0] head_next, input logic [NODES-1:0][NODE_W-1:0] next);
    for (int e = 0; e < ENTRIES; e++) begin
      if ((count[e] > COUNT_W'(1)) && (head_next[e] != next[head[e]])) return 1'b0;
    end
    return 1'b1;
  endfunction

  int listed_total;
  int free_total;

  always_comb begin
    listed_total = listed_nodes(count_r);
    free_total   = $countones(node_free_r);
  end

  a_wait_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) listed_total + free_total == NODES);

  a_node_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(node_count_r) == free_total);

  a_node_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (node_onehot_r == (node_free_r & (~node_free_r + NODES'(1))))
      && (node_any_r == (node_free_r != '0)) && (!node_any_r || (node_onehot_r == (NODES'(1) << node_id_r))));

  a_join_has_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_take |-> node_any_r);

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> (count_r[i_pop_id] != '0));

  a_emit_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !node_free_r[i_read_node]);

  a_head_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_next_ok(
      count_r, head_r, head_next_r, next_r
  ));

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> (i_pop_node == head_r[i_pop_id]));

  // a single list can only take the node back as its head
  a_rejoin_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rejoin |-> ((i_rejoin_head == (i_rejoin_after == i_pop_node))
                  && (!single[i_pop_id] || i_rejoin_head)));

  if (!REJOIN) begin : g_apart
    a_join_pop_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_join_valid && i_pop_valid) |-> (i_join_id != i_pop_id));
  end
`endif

endmodule
