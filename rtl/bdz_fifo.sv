// =============================================================================
// bdz_fifo.sv : synchronous flop FIFO with registered flags
// =============================================================================

module bdz_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               full_r;
  logic               empty_r;
  logic               do_push;
  logic               do_pop;

  // A push into a full FIFO is taken only together with a pop, which frees
  // the head slot in the same cycle.
  assign do_pop  = i_pop && !empty_r;
  assign do_push = i_push && (!full_r || do_pop);

  // Pointer wrap
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    if (do_push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + PTR_W'(1);
    end
    if (do_pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + PTR_W'(1);
    end
  end

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (do_push && !do_pop) begin
      count_nxt = count_r + COUNT_W'(1);
    end else if (do_pop && !do_push) begin
      count_nxt = count_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= (count_nxt == COUNT_W'(DEPTH));
      empty_r  <= (count_nxt == '0);
    end
  end

  // Data array, not reset
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_data  = mem_r[rd_ptr_r];
  assign o_full  = full_r;
  assign o_empty = empty_r;
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && full_r) |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty_r);

  a_push_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !$isunknown(i_data));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_r == (count_r == COUNT_W'(DEPTH))) && (empty_r == (count_r == '0)));

  // Shadow occupancy and one tracked item
  logic [COUNT_W:0] shadow_count_r;
  logic             tracking_r;
  logic [WIDTH-1:0] tracked_data_r;
  logic [COUNT_W:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_count_r <= '0;
    end else begin
      shadow_count_r <= shadow_count_r + (COUNT_W + 1)'(do_push) - (COUNT_W + 1)'(do_pop);
    end
  end

  // The next accepted push is tracked whenever no item is being tracked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (!tracking_r) begin
      if (do_push) begin
        tracking_r     <= 1'b1;
        tracked_data_r <= i_data;
        ahead_r        <= shadow_count_r - (COUNT_W + 1)'(do_pop);
      end
    end else if (do_pop) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - (COUNT_W + 1)'(1);
      end
    end
  end

  a_count_matches_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(count_r) == shadow_count_r);

  a_tracked_item_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> (ahead_r < shadow_count_r));

  a_tracked_item_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tracking_r && (ahead_r == '0)) |-> (!empty_r && (o_data == tracked_data_r)));
`endif

endmodule
