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

    // burst finished, its successor of the same ID goes next
    input logic             i_retire,
    input logic [IDX_W-1:0] i_retire_idx,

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

  logic [ENTRIES-1:0]            tail_match;
  logic                          tail_found;
  logic [  IDX_W-1:0]            tail_idx;
  logic [ENTRIES-1:0]            unused_free_onehot;
  logic [ENTRIES-1:0]            unused_tail_onehot;
  logic                          tail_retiring;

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

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tail_match[e] = valid_r[e] && tail_r[e] && (id_r[e] == i_alloc_id);
    end
  end

  bdz_ffs #(
      .N(ENTRIES)
  ) u_tail (
      .i_vec   (tail_match),
      .o_valid (tail_found),
      .o_idx   (tail_idx),
      .o_onehot(unused_tail_onehot)
  );

  assign tail_retiring = i_retire && (i_retire_idx == tail_idx);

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
    if (i_retire) begin
      valid_nxt[i_retire_idx]  = 1'b0;
      head_nxt[i_retire_idx]   = 1'b0;
      tail_nxt[i_retire_idx]   = 1'b0;
      linked_nxt[i_retire_idx] = 1'b0;
      if (linked_r[i_retire_idx]) begin
        head_nxt[next_r[i_retire_idx]] = 1'b1;
      end
    end

    // allocate behind the same-ID tail
    if (i_alloc) begin
      valid_nxt[o_alloc_idx]  = 1'b1;
      tail_nxt[o_alloc_idx]   = 1'b1;
      linked_nxt[o_alloc_idx] = 1'b0;
      head_nxt[o_alloc_idx]   = !tail_found || tail_retiring;
      if (tail_found && !tail_retiring) begin
        tail_nxt[tail_idx]   = 1'b0;
        linked_nxt[tail_idx] = 1'b1;
        next_nxt[tail_idx]   = o_alloc_idx;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire |-> (valid_r[i_retire_idx] && head_r[i_retire_idx]));

  a_one_tail_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> $onehot0(tail_match));

  a_head_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & ~valid_r) == '0);
`endif

endmodule
