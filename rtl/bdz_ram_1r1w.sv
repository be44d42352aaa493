// =============================================================================
// bdz_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module bdz_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // ===========================================================================
  // Build selection
  // ===========================================================================
  typedef enum int {
    KIND_FLOP,
    KIND_128X64,
    KIND_64X64,
    KIND_NONE
  } kind_e;

  localparam longint FLOP_MAX_BITS = 4096;
  localparam longint ARRAY_BITS = longint'(DEPTH) * longint'(WIDTH);

`ifdef BDZ_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  // Deepest register file that divides the depth
  function automatic kind_e pick_kind();
    if (!MACRO_BUILD || ARRAY_BITS <= FLOP_MAX_BITS) begin
      return KIND_FLOP;
    end
    if (DEPTH % 128 == 0) begin
      return KIND_128X64;
    end
    if (DEPTH % 64 == 0) begin
      return KIND_64X64;
    end
    return KIND_NONE;
  endfunction

  localparam kind_e KIND = pick_kind();
  localparam int MACRO_DEPTH = (KIND == KIND_128X64) ? 128 : 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam bit POW2_DEPTH = (DEPTH == (1 << ADDR_W));

  if (KIND == KIND_NONE) begin : g_no_macro
    $fatal(1, "bdz_ram_1r1w: %0d x %0d has no macro mapping", DEPTH, WIDTH);

  end else if (KIND != KIND_FLOP) begin : g_macro
    // =========================================================================
    // Macro array
    // =========================================================================
    localparam int BANKS = DEPTH / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_W = COLS * MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [ PAD_W-1:0] pad_wdata;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank_r;
    logic [ PAD_W-1:0] bank_rdata  [1 << BANK_W];
    logic [ WIDTH-1:0] hold_r;
    logic              read_r;

    assign pad_wdata = PAD_W'(i_wdata);

    if (BANKS > 1) begin : g_bank_sel
      assign read_bank  = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_bank = i_waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_bank
      assign read_bank  = '0;
      assign write_bank = '0;
    end

    // Slots past the last bank are tied off so the read mux has no index
    // past the end of the array.
    for (genvar b = BANKS; b < (1 << BANK_W); b++) begin : g_unused
      assign bank_rdata[b] = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (i_re && (read_bank == BANK_W'(b))),
              .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (i_we && (write_bank == BANK_W'(b))),
              .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (i_re && (read_bank == BANK_W'(b))),
              .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (i_we && (write_bank == BANK_W'(b))),
              .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Output mux and hold
    // The macro output is undefined after any cycle without a read, so the
    // last read word is kept in flops to give the hold-until-next-read rule.
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        read_bank_r <= read_bank;
      end
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? bank_rdata[read_bank_r][WIDTH-1:0] : hold_r;

  end else begin : g_flop
    // =========================================================================
    // Flop array
    // =========================================================================
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Same-address read and write return the old word
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  a_write_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  a_read_in_range :
  assert property (@(posedge i_clk) i_re |-> (POW2_DEPTH || (int'(i_raddr) < DEPTH)));

  a_write_in_range :
  assert property (@(posedge i_clk) i_we |-> (POW2_DEPTH || (int'(i_waddr) < DEPTH)));
`endif

endmodule
