// =============================================================================
// bdz_host_order_props.sv : same-ID burst order properties in simulation
// =============================================================================

module bdz_host_order_props
  import bdz_pkg::*;
#(
    parameter  int ENTRIES = 32,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_alloc,
    input logic [             ID_W-1:0]  i_alloc_id,
    input logic                          o_alloc_ok,
    input logic [            IDX_W-1:0]  o_alloc_idx,
    input logic [          ENTRIES-1:0]  i_retire,
    input logic [          ENTRIES-1:0]  o_valid,
    input logic [          ENTRIES-1:0]  o_head,
    input logic [ENTRIES-1:0][ID_W-1:0]  o_id
);

  // ===========================================================================
  // Reference occupancy and age
  // ===========================================================================

  logic [ENTRIES-1:0]     busy_r;
  logic [ENTRIES-1:0][ID_W-1:0] id_r;
  longint unsigned        age_r [ENTRIES];
  longint unsigned        count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      count_r <= 0;
    end else begin
      busy_r <= busy_r & ~i_retire;
      if (i_alloc) begin
        busy_r[o_alloc_idx] <= 1'b1;
        id_r[o_alloc_idx]   <= i_alloc_id;
        age_r[o_alloc_idx]  <= count_r;
        count_r             <= count_r + 1;
      end
    end
  end

  // A head must be the oldest open burst of its ID, and the only head of it
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        if ((e != f) && o_head[e] && busy_r[e] && busy_r[f] && (id_r[f] == id_r[e]) &&
            ((age_r[f] < age_r[e]) || o_head[f])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_order_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid == busy_r) && (o_alloc_ok == (busy_r != '1)) && (!o_alloc_ok || !busy_r[o_alloc_idx]));

  a_order_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);

  logic id_ok;

  always_comb begin
    id_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (busy_r[e] && (o_id[e] != id_r[e])) id_ok = 1'b0;
    end
  end

  a_order_id_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_ok);

  // activity count, printed so that a run that checked nothing is seen
  int unsigned same_id_waits = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (busy_r[e] && !o_head[e]) same_id_waits <= same_id_waits + 1;
      end
    end
  end

  final $display("%m: %0d entry cycles not at the head of their ID",
                 same_id_waits);

endmodule
