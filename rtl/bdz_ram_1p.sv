// =============================================================================
// bdz_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module bdz_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Build selection
  // ===========================================================================
  typedef enum int {
    KIND_FLOP,
    KIND_2048X39,
    KIND_256X34,
    KIND_NONE
  } kind_e;

  localparam longint FLOP_MAX_BITS = 4096;
  localparam longint ARRAY_BITS = longint'(DEPTH) * longint'(WIDTH);

`ifdef BDZ_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  // Deepest macro that divides the depth
  function automatic kind_e pick_kind();
    if (!MACRO_BUILD || ARRAY_BITS <= FLOP_MAX_BITS) begin
      return KIND_FLOP;
    end
    if (DEPTH % 2048 == 0) begin
      return KIND_2048X39;
    end
    if (DEPTH % 256 == 0) begin
      return KIND_256X34;
    end
    return KIND_NONE;
  endfunction

  localparam kind_e KIND = pick_kind();
  localparam int MACRO_DEPTH = (KIND == KIND_2048X39) ? 2048 : 256;
  localparam int MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : 34;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam bit POW2_DEPTH = (DEPTH == (1 << ADDR_W));

  if (KIND == KIND_NONE) begin : g_no_macro
    $fatal(1, "bdz_ram_1p: %0d x %0d has no macro mapping", DEPTH, WIDTH);

  end else if (KIND != KIND_FLOP) begin : g_macro
    // =========================================================================
    // Macro array
    // =========================================================================
    localparam int BANKS = DEPTH / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_W = COLS * MACRO_WIDTH;
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [ PAD_W-1:0] pad_wdata;
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] read_bank_r;
    logic [ PAD_W-1:0] bank_rdata  [1 << BANK_W];
    logic [ WIDTH-1:0] hold_r;
    logic              read_r;

    assign pad_wdata = PAD_W'(i_wdata);

    if (BANKS > 1) begin : g_bank_sel
      assign bank = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_bank
      assign bank = '0;
    end

    // Slots past the last bank are tied off so the read mux has no index
    // past the end of the array.
    for (genvar b = BANKS; b < (1 << BANK_W); b++) begin : g_unused
      assign bank_rdata[b] = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en && (bank == BANK_W'(b))),
              .we_in  (i_we),
              .addr_in(i_addr[MACRO_ADDR_W-1:0]),
              .wd_in  (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en && (bank == BANK_W'(b))),
              .we_in  (i_we),
              .addr_in(i_addr[MACRO_ADDR_W-1:0]),
              .wd_in  (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Output mux and hold
    // The macro output is undefined after any cycle without a read, so the
    // last read word is kept in flops to give the hold-until-next-read rule.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        read_bank_r <= bank;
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

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> (POW2_DEPTH || (int'(i_addr) < DEPTH)));
`endif

endmodule
