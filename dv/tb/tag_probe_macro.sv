// =============================================================================
// tag_probe_macro.sv : tag write monitors for synthesized netlists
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

// =============================================================================
// Write port of a kept update buffer
// =============================================================================

// The netlist gives the write port of the update buffer as plain vectors, and
// the monitor's port of the wrong width would only be cut with a warning. So
// the widths found in the netlist are checked against the package.
module bdz_ubuf_port_check
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int SET_BITS   = 0,
    parameter int WAY_BITS   = 0,
    parameter int ENTRY_BITS = 0
) ();

  initial begin
    if (SET_BITS != SET_W_MAX || WAY_BITS != WAY_W || ENTRY_BITS != $bits(tag_entry_t)) begin
      $fatal(1, "%m: write port of %0d set, %0d way and %0d entry bits, expected %0d, %0d, %0d",
             SET_BITS, WAY_BITS, ENTRY_BITS, SET_W_MAX, WAY_W, $bits(tag_entry_t));
    end
  end

endmodule
