// =============================================================================
// tag_probe_macro.sv : write monitor bound to the 2048x39 RAM macro
// =============================================================================

module bdz_macro_probe (
    input logic        i_clk,
    input logic        i_ce,
    input logic        i_we,
    input logic [10:0] i_addr,
    input logic [38:0] i_wdata
);

  import "DPI-C" function int bdz_macro_probe_attach(input string path);

  import "DPI-C" function void bdz_macro_probe_write(
    input int          handle,
    input int          addr,
    input int unsigned low,
    input int unsigned high
  );

  int handle;

  // Only macros of a tag RAM report their writes
  initial handle = bdz_macro_probe_attach($sformatf("%m"));

  always @(posedge i_clk) begin
    if (handle >= 0 && i_ce && i_we) begin
      bdz_macro_probe_write(handle, int'(i_addr), i_wdata[31:0], 32'(i_wdata[38:32]));
    end
  end

endmodule

bind fakeram7_2048x39 bdz_macro_probe u_probe (
    .i_clk  (clk),
    .i_ce   (ce_in),
    .i_we   (we_in),
    .i_addr (addr_in),
    .i_wdata(wd_in)
);
