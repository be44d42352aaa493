// =============================================================================
// bdz_fifo_formal.sv : FIFO occupancy and order proof harness
// =============================================================================

module bdz_fifo_formal #(
    parameter  int WIDTH   = 2,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_track
);

  logic               full;
  logic [  WIDTH-1:0] head;
  logic               empty;
  logic [COUNT_W-1:0] count;

  bdz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================

  logic             past_valid = 1'b0;
  logic             pop_taken;
  logic             push_taken;
  logic [COUNT_W:0] model_count_r;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
  end

  // A push into a full FIFO is taken when a pop frees the head in that cycle
  assign pop_taken  = i_pop && !empty;
  assign push_taken = i_push && (!full || pop_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + (COUNT_W + 1)'(push_taken) - (COUNT_W + 1)'(pop_taken);
    end
  end

  // ===========================================================================
  // Tracked item
  // ===========================================================================

  logic             tracking_r;
  logic [WIDTH-1:0] tracked_data_r;
  logic [COUNT_W:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (!tracking_r) begin
      if (push_taken && i_track) begin
        tracking_r     <= 1'b1;
        tracked_data_r <= i_data;
        ahead_r        <= model_count_r - (COUNT_W + 1)'(pop_taken);
      end
    end else if (pop_taken) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - (COUNT_W + 1)'(1);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!past_valid) begin
      assume (!i_rst_n);
    end

    if (past_valid && i_rst_n) begin
      assert (model_count_r <= (COUNT_W + 1)'(DEPTH));
      assert ((COUNT_W + 1)'(count) == model_count_r);
      assert (full == (model_count_r == (COUNT_W + 1)'(DEPTH)));
      assert (empty == (model_count_r == '0));

      if (tracking_r) begin
        assert (ahead_r < model_count_r);
      end
      if (tracking_r && (ahead_r == '0)) begin
        assert (!empty && (head == tracked_data_r));
      end

      cover (full && i_push && i_pop);
      cover (tracking_r && (ahead_r == (COUNT_W + 1)'(DEPTH - 1)));
      cover (tracking_r && (ahead_r == '0) && pop_taken);
    end
  end

endmodule
