// =============================================================================
// tag_probe.sv : write monitor bound to every one-port RAM wrapper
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
