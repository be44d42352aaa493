// =============================================================================
// line_probe.sv : tag-cache line state monitor
// =============================================================================

module bdz_line_probe
  import bdz_tag_pkg::*;
#(
    parameter int LINE_PORT_W = 14
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_wr_valid,
    input logic [LINE_PORT_W-1:0] i_wr_line,
    input line_state_t            i_wr_state
);

  import "DPI-C" function int bdz_line_probe_attach(input string path);

  import "DPI-C" function void bdz_line_probe_write(
    input int handle,
    input int line,
    input int valid,
    input int dirty,
    input int next
  );

  int handle;

  initial handle = bdz_line_probe_attach($sformatf("%m"));

  always @(posedge i_clk) begin
    if (handle >= 0 && i_rst_n && i_wr_valid) begin
      bdz_line_probe_write(handle, int'(i_wr_line), int'(i_wr_state.valid),
                           int'(i_wr_state.dirty), int'(i_wr_state.next));
    end
  end

endmodule

bind bdz_tag_line bdz_line_probe #(
    .LINE_PORT_W($bits(i_wr_line))
) u_line_probe (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_valid(i_wr_valid),
    .i_wr_line (i_wr_line),
    .i_wr_state(i_wr_state)
);
