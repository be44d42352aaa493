// =============================================================================
// bdz_mt_sel.sv : selected tracker entry with this cycle's updates
// =============================================================================

module bdz_mt_sel
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES  = MT_ENTRIES,
    // a line entry may be popped and joined, or re-armed, in this cycle
    parameter bit LINES_ON = 1'b0
) (
    // clock and reset serve the assertions only
    input logic i_clk,
    input logic i_rst_n,

    // entries and lists as stored
    input mt_state_t [ENTRIES-1:0]             i_state,
    input logic      [ENTRIES-1:0]             i_listed,
    input logic      [ENTRIES-1:0]             i_single,
    input logic      [ENTRIES-1:0][NODE_W-1:0] i_head,
    input logic      [ENTRIES-1:0][NODE_W-1:0] i_head_next,

    // registered select and this cycle's patch of the answer
    input logic [ENTRIES-1:0] i_sel_vec,
    input logic [   MT_W-1:0] i_sel_id,
    input logic               i_replay,
    input logic               i_patch_alloc,
    input logic               i_patch_victim,

    // effects-stage updates of this cycle
    input logic                                 i_alloc_valid,
    input mt_alloc_t                            i_alloc,
    input logic                                 i_victim_valid,
    input mt_alloc_t                            i_victim,
    // registered entries that the allocation and its victim take
    input logic      [ENTRIES-1:0]              i_rearm_vec,
    input logic      [        1:0][ENTRIES-1:0] i_offered_vec,
    input logic                                 i_merge_valid,
    input logic      [   MT_W-1:0]              i_merge_id,
    input logic      [SECTORS-1:0]              i_merge_mask,
    input logic                                 i_fix_done_valid,
    input logic      [   MT_W-1:0]              i_fix_done_id,
    input logic                                 i_join_valid,
    input logic      [   MT_W-1:0]              i_join_id,
    input logic      [ NODE_W-1:0]              i_join_node,
    input logic                                 i_pop_valid,
    input logic      [   MT_W-1:0]              i_pop_id,
    input logic                                 i_rejoin_head,
    input logic                                 i_rearm_valid,
    input logic      [   MT_W-1:0]              i_rearm_id,

    output mt_state_t            o_sel,
    output logic      [MT_W-1:0] o_sel_id
);

  // An entry written this cycle holds what the allocation carried, with the
  // wait list it had. The id, row and bank fields are not part of the state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mt_state_t state_new(input mt_alloc_t a, input mt_state_t stored);
    mt_state_t st;
    st         = stored;
    st.valid   = 1'b1;
    st.done    = 1'b0;
    st.kind    = a.kind;
    st.sb      = a.sb;
    st.set     = a.set;
    st.way     = a.way;
    st.has_way = a.has_way;
    st.pending = a.pending;
    st.err     = '0;
    st.fixup   = 1'b0;
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  mt_state_t sel_base;

  bdz_onehot_mux #(
      .N(ENTRIES),
      .W($bits(mt_state_t))
  ) u_sel_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (i_sel_vec),
      .i_data (i_state),
      .o_data (sel_base)
  );

  // The selected state is read through the registered vector, then this
  // cycle's writes to that entry are applied field by field. The entry is
  // the registered select, or the allocation or victim that this cycle's
  // compare patches in. The writes are applied to all three side by side,
  // and the compare only picks one of them at the end.
  localparam int CANDS = 3;
  localparam int CAND_BASE = 0;
  localparam int CAND_ALLOC = 1;
  localparam int CAND_VICTIM = 2;

  mt_state_t                         sel_fwd;
  logic                              sel_patch;
  logic      [ MT_W-1:0]             sel_id;
  logic      [CANDS-1:0][  MT_W-1:0] cand_id;
  mt_state_t [CANDS-1:0]             cand_written;
  mt_state_t [CANDS-1:0]             cand_fwd;
  logic      [CANDS-1:0]             cand_listed;
  logic      [CANDS-1:0]             cand_single;
  logic      [CANDS-1:0][NODE_W-1:0] cand_head;
  logic      [CANDS-1:0][NODE_W-1:0] cand_head_next;

  assign cand_id = {i_victim.id, i_alloc.id, i_sel_id};

  // The lists are read through registered vectors only: the registered
  // select, the re-armed entry and the offered pair. The re-arm flag then
  // picks the allocation's and the victim's among the last three, so it
  // fans out to a few muxes rather than to a one-hot vector of the entries.
  localparam int SRCS = 4;
  localparam int SRC_SEL = 0;
  localparam int SRC_REARM = 1;
  localparam int SRC_FIRST = 2;
  localparam int SRC_SECOND = 3;

  logic [SRCS-1:0][ENTRIES-1:0] src_vec;
  logic [SRCS-1:0]              src_listed;
  logic [SRCS-1:0]              src_single;
  logic [SRCS-1:0][ NODE_W-1:0] src_head;
  logic [SRCS-1:0][ NODE_W-1:0] src_head_next;

  assign src_vec = {i_offered_vec[1], i_offered_vec[0], i_rearm_vec, i_sel_vec};

  // list of each source as stored
  for (genvar c = 0; c < SRCS; c++) begin : g_src
    assign src_listed[c] = (src_vec[c] & i_listed) != '0;
    assign src_single[c] = (src_vec[c] & i_single) != '0;

    bdz_onehot_mux #(
        .N(ENTRIES),
        .W(NODE_W)
    ) u_head_mux (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_sel  (src_vec[c]),
        .i_data (i_head),
        .o_data (src_head[c])
    );

    bdz_onehot_mux #(
        .N(ENTRIES),
        .W(NODE_W)
    ) u_head_next_mux (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_sel  (src_vec[c]),
        .i_data (i_head_next),
        .o_data (src_head_next[c])
    );
  end

  // A candidate that is not written this cycle is never picked, so its
  // list is not cleared.
  always_comb begin
    logic [1:0] alloc_src;
    logic [1:0] victim_src;
    alloc_src                   = i_alloc.rearm ? 2'(SRC_REARM) : 2'(SRC_FIRST);
    victim_src                  = i_alloc.rearm ? 2'(SRC_FIRST) : 2'(SRC_SECOND);
    cand_listed[CAND_BASE]      = src_listed[SRC_SEL];
    cand_single[CAND_BASE]      = src_single[SRC_SEL];
    cand_head[CAND_BASE]        = src_head[SRC_SEL];
    cand_head_next[CAND_BASE]   = src_head_next[SRC_SEL];
    cand_listed[CAND_ALLOC]     = src_listed[alloc_src];
    cand_single[CAND_ALLOC]     = src_single[alloc_src];
    cand_head[CAND_ALLOC]       = src_head[alloc_src];
    cand_head_next[CAND_ALLOC]  = src_head_next[alloc_src];
    cand_listed[CAND_VICTIM]    = src_listed[victim_src];
    cand_single[CAND_VICTIM]    = src_single[victim_src];
    cand_head[CAND_VICTIM]      = src_head[victim_src];
    cand_head_next[CAND_VICTIM] = src_head_next[victim_src];
  end

  // An allocation or victim of the registered entry rewrites it
  always_comb begin
    cand_written[CAND_BASE] = sel_base;
    if (i_alloc_valid && (i_alloc.id == i_sel_id)) begin
      cand_written[CAND_BASE] = state_new(i_alloc, sel_base);
    end else if (i_victim_valid && (i_victim.id == i_sel_id)) begin
      cand_written[CAND_BASE] = state_new(i_victim, sel_base);
    end
    cand_written[CAND_ALLOC] = state_new(i_alloc, sel_base);
    cand_written[CAND_ALLOC].list_empty = !cand_listed[CAND_ALLOC];
    cand_written[CAND_ALLOC].head = cand_head[CAND_ALLOC];
    cand_written[CAND_VICTIM] = state_new(i_victim, sel_base);
    cand_written[CAND_VICTIM].list_empty = !cand_listed[CAND_VICTIM];
    cand_written[CAND_VICTIM].head = cand_head[CAND_VICTIM];
  end

  // merge, fix-up done, join and pop
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      logic joined;
      logic popped;
      cand_fwd[c] = cand_written[c];
      if (i_merge_valid && (i_merge_id == cand_id[c])) begin
        cand_fwd[c].pending = cand_written[c].pending | i_merge_mask;
      end
      if (i_fix_done_valid && (i_fix_done_id == cand_id[c])) begin
        cand_fwd[c].err   = '0;
        cand_fwd[c].fixup = 1'b0;
      end
      joined = i_join_valid && (i_join_id == cand_id[c]);
      popped = i_pop_valid && (i_pop_id == cand_id[c]);
      if (joined && cand_written[c].list_empty) cand_fwd[c].head = i_join_node;
      if (joined) cand_fwd[c].list_empty = 1'b0;
      if (popped) begin
        cand_fwd[c].head       = cand_head_next[c];
        cand_fwd[c].list_empty = cand_single[c];
      end
      // a line waiter of another set put back, which keeps its node
      if (LINES_ON && joined && popped) begin
        cand_fwd[c].head       = i_rejoin_head ? cand_head[c] : cand_head_next[c];
        cand_fwd[c].list_empty = 1'b0;
      end
    end
    // Only a replay selects a line entry, so only the registered select
    // sees a re-arm.
    if (LINES_ON && i_rearm_valid && (i_rearm_id == i_sel_id)) cand_fwd[CAND_BASE].done = 1'b0;
  end

  assign sel_patch = !i_replay && (i_patch_alloc || i_patch_victim);

  always_comb begin
    sel_fwd = cand_fwd[CAND_BASE];
    sel_id  = i_sel_id;
    if (sel_patch && i_patch_victim) begin
      sel_fwd = cand_fwd[CAND_VICTIM];
      sel_id  = i_victim.id;
    end else if (sel_patch) begin
      sel_fwd = cand_fwd[CAND_ALLOC];
      sel_id  = i_alloc.id;
    end
  end

  assign o_sel    = sel_fwd;
  assign o_sel_id = sel_id;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Without line entries the re-arm inputs carry no meaning, so only the
  // rule of one pop or join per entry is checked.
  if (!LINES_ON) begin : g_no_lines
    a_no_rejoin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_join_valid && i_pop_valid && (i_join_id == i_pop_id)));
  end
`endif

endmodule
