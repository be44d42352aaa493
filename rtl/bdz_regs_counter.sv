// =============================================================================
// bdz_regs_counter.sv : 32-bit wrapping event counter
// =============================================================================

module bdz_regs_counter #(
    parameter int INC_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [     31:0] o_count
);

  logic [31:0] count_r;

  // A clear wins over an event in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 32'(i_inc);
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> (o_count == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> (o_count == $past(
      o_count
  ) + 32'($past(
      i_inc
  ))));
`endif

endmodule
