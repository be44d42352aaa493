// =============================================================================
// bdz_host_order.sv : burst table with per-ID issue order
// =============================================================================

module bdz_host_order
  import bdz_pkg::*;
#(
    parameter  int ENTRIES = 32,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // new burst
    input  logic             i_alloc,
    input  logic [ ID_W-1:0] i_alloc_id,
    output logic             o_alloc_ok,
    output logic [IDX_W-1:0] o_alloc_idx,

    // bursts finished, each one's successor of the same ID goes next
    input logic [ENTRIES-1:0] i_retire,

    output logic [ENTRIES-1:0]           o_valid,
    output logic [ENTRIES-1:0]           o_head,
    output logic [ENTRIES-1:0][ID_W-1:0] o_id
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [ENTRIES-1:0]            valid_r;
  logic [ENTRIES-1:0]            head_r;
  logic [ENTRIES-1:0]            tail_r;
  logic [ENTRIES-1:0]            linked_r;
  logic [ENTRIES-1:0][IDX_W-1:0] next_r;
  logic [ENTRIES-1:0][ ID_W-1:0] id_r;

  logic [ENTRIES-1:0]            valid_nxt;
  logic [ENTRIES-1:0]            head_nxt;
  logic [ENTRIES-1:0]            tail_nxt;
  logic [ENTRIES-1:0]            linked_nxt;
  logic [ENTRIES-1:0][IDX_W-1:0] next_nxt;

  logic                          link_r;
  logic [  IDX_W-1:0]            link_idx_r;
  logic [   ID_W-1:0]            link_id_r;
  logic [ENTRIES-1:0]            tail_match;
  logic                          tail_found;
  logic [ENTRIES-1:0]            unused_free_onehot;
  logic [ENTRIES-1:0]            tail_onehot;
  logic                          tail_retiring;
  logic                          orphan_r;
  logic [  IDX_W-1:0]            orphan_idx_r;
  logic [ENTRIES-1:0]            promote;

  // ===========================================================================
  // Free entry and same-ID tail
  // ===========================================================================

  bdz_ffs #(
      .N(ENTRIES)
  ) u_free (
      .i_vec   (~valid_r),
      .o_valid (o_alloc_ok),
      .o_idx   (o_alloc_idx),
      .o_onehot(unused_free_onehot)
  );

  // A new burst is linked behind its ID's tail one cycle after it is
  // allocated, so the ID compare starts from a flop and not from the AXI
  // input. The entry is valid but neither head nor tail for that cycle,
  // which is harmless because nothing can complete it so early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r   <= 1'b0;
      orphan_r <= 1'b0;
    end else begin
      link_r   <= i_alloc;
      orphan_r <= link_r && tail_retiring;
    end
  end

  always_ff @(posedge i_clk) begin
    orphan_idx_r <= link_idx_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      link_idx_r <= o_alloc_idx;
      link_id_r  <= i_alloc_id;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tail_match[e] = valid_r[e] && tail_r[e] && (id_r[e] == link_id_r);
    end
  end

  // An ID has one tail at most, so the match is one-hot and needs no
  // priority encoder.
  assign tail_onehot = tail_match;
  assign tail_found = |tail_match;

  assign tail_retiring = |(i_retire & tail_onehot);

  // The successor of a retiring burst is found from each entry's own link,
  // so the retire vector only meets an AND-OR.
  always_comb begin
    promote = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_retire[e] && linked_r[e]) begin
        promote[next_r[e]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  always_comb begin
    valid_nxt  = valid_r;
    head_nxt   = head_r;
    tail_nxt   = tail_r;
    linked_nxt = linked_r;
    next_nxt   = next_r;

    // retire
    valid_nxt  = valid_nxt & ~i_retire;
    head_nxt   = (head_nxt & ~i_retire) | promote;
    tail_nxt   = tail_nxt & ~i_retire;
    linked_nxt = linked_nxt & ~i_retire;

    // allocate
    if (i_alloc) begin
      valid_nxt[o_alloc_idx]  = 1'b1;
      head_nxt[o_alloc_idx]   = 1'b0;
      tail_nxt[o_alloc_idx]   = 1'b0;
      linked_nxt[o_alloc_idx] = 1'b0;
    end

    // A burst whose tail retires as it links becomes head a cycle later,
    // which keeps the retire vector off the link decode.
    if (orphan_r) begin
      head_nxt[orphan_idx_r] = 1'b1;
    end

    // link behind the same-ID tail
    if (link_r) begin
      tail_nxt[link_idx_r] = 1'b1;
      head_nxt[link_idx_r] = !tail_found;
      for (int e = 0; e < ENTRIES; e++) begin
        if (tail_onehot[e] && !i_retire[e]) begin
          tail_nxt[e]   = 1'b0;
          linked_nxt[e] = 1'b1;
          next_nxt[e]   = link_idx_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      linked_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      head_r   <= head_nxt;
      tail_r   <= tail_nxt;
      linked_r <= linked_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    next_r <= next_nxt;
    if (i_alloc) begin
      id_r[o_alloc_idx] <= i_alloc_id;
    end
  end

  assign o_valid = valid_r;
  assign o_head  = head_r;
  assign o_id    = id_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_ok);

  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_retire & ~(valid_r & head_r)) == '0);


  a_one_tail_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_r |-> $onehot0(tail_match));

  a_linked_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_r |-> (valid_r[link_idx_r] && !head_r[link_idx_r] && !tail_r[link_idx_r]));

  a_orphan_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      orphan_r |-> (valid_r[orphan_idx_r] && !head_r[orphan_idx_r]));

  a_head_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & ~valid_r) == '0);
`endif

endmodule
