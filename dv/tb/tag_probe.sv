// =============================================================================
// tag_probe.sv : tag write monitors for the testbench
// =============================================================================

module bdz_ram_probe #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 8
) (
    input logic              i_clk,
    input logic              i_en,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [ WIDTH-1:0] i_wdata
);

  import "DPI-C" function int bdz_probe_attach(
    input string path,
    input int    depth,
    input int    width
  );

  import "DPI-C" function void bdz_probe_write(
    input int          handle,
    input int          addr,
    input int unsigned word0,
    input int unsigned word1,
    input int unsigned word2,
    input int unsigned word3
  );

  localparam int PADDED_W = (WIDTH + 127) / 128 * 128;

  int                  handle;
  logic [PADDED_W-1:0] padded;

  // Only RAMs that the testbench asks for report their writes
  initial handle = bdz_probe_attach($sformatf("%m"), DEPTH, WIDTH);

  assign padded = PADDED_W'(i_wdata);

  always @(posedge i_clk) begin
    if (handle >= 0 && i_en && i_we) begin
      bdz_probe_write(handle, int'(i_addr), padded[31:0], padded[63:32], padded[95:64],
                      padded[127:96]);
    end
  end

endmodule

bind bdz_ram_1p bdz_ram_probe #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_probe (
    .i_clk  (i_clk),
    .i_en   (i_en),
    .i_we   (i_we),
    .i_addr (i_addr),
    .i_wdata(i_wdata)
);

// =============================================================================
// Effects-stage writes into the tag update buffer
// =============================================================================

module bdz_tag_write_probe
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_wr_valid,
    input logic [SET_W_MAX-1:0] i_wr_set,
    input logic [    WAY_W-1:0] i_wr_way,
    input tag_entry_t           i_wr_entry,
    input logic                 i_wr_init,
    input logic                 i_wr_maint
);

  import "DPI-C" function int bdz_probe_attach_effects(input string path);

  import "DPI-C" function void bdz_probe_effect(
    input int          handle,
    input int          set,
    input int          way,
    input int unsigned word0,
    input int unsigned word1,
    input int unsigned word2,
    input int unsigned word3,
    input int          init,
    input int          maint
  );

  int           handle;
  logic [127:0] padded;

  initial handle = bdz_probe_attach_effects($sformatf("%m"));

  assign padded = 128'(i_wr_entry);

  always @(posedge i_clk) begin
    if (handle >= 0 && i_rst_n && i_wr_valid) begin
      bdz_probe_effect(handle, int'(i_wr_set), int'(i_wr_way), padded[31:0], padded[63:32],
                       padded[95:64], padded[127:96], int'(i_wr_init), int'(i_wr_maint));
    end
  end

endmodule

bind bdz_tag_ubuf bdz_tag_write_probe u_write_probe (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_valid(i_wr_valid),
    .i_wr_set  (i_wr_set),
    .i_wr_way  (i_wr_way),
    .i_wr_entry(i_wr_entry),
    .i_wr_init (i_wr_init),
    .i_wr_maint(i_wr_maint)
);

// =============================================================================
// Port widths of the build
// =============================================================================

// The row field of o_dram_row widens with the stack, so its width is taken
// from the port and not from the testbench's own constants
module bdz_port_probe #(
    parameter int ROW_PORT_W = 44
);

  import "DPI-C" function void bdz_probe_row_port(input int width);

  initial bdz_probe_row_port(ROW_PORT_W);

endmodule

bind bdz_top bdz_port_probe #(.ROW_PORT_W($bits(o_dram_row))) u_port_probe ();
