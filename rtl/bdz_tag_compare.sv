// =============================================================================
// bdz_tag_compare.sv : S1 tag compare and check of the tag pipeline
// =============================================================================

module bdz_tag_compare
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    localparam bit DRAM_TAGS      = NUM_SETS > TAG_CACHE_SETS,
    localparam int LINES          = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS,
    localparam int SET_W          = $clog2(NUM_SETS),
    localparam int LINE_W         = $clog2(LINES),
    localparam int TAG_W          = 32 - LINE_W,
    localparam int DATA_BITS      = TAG_W + 1 + 2 * SECTORS,
    localparam int RAM_W          = DATA_BITS + CHECK_W,
    localparam int PLRU_ADDR_W    = $clog2(LINES / PLRU_PACK),
    localparam int PLRU_WORD_W    = PLRU_PACK * PLRU_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup in S1
    input logic                   i_valid,
    // the lookup's other fields belong to later stages
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t                i_lk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [NUM_WAYS-1:0] i_en,

    // way words as read and update buffer entries of the set
    input logic       [NUM_WAYS-1:0][RAM_W-1:0] i_rdata,
    input logic       [NUM_WAYS-1:0]            i_fwd_hit,
    input tag_entry_t [NUM_WAYS-1:0]            i_fwd_entry,

    // tag write of the effects stage
    input logic                       i_tw_valid,
    input logic       [SET_W_MAX-1:0] i_tw_set,
    input logic       [    WAY_W-1:0] i_tw_way,
    input tag_entry_t                 i_tw_entry,

    // pseudo-LRU word as read, the array's write port and the effects write
    input logic [PLRU_WORD_W-1:0] i_plru_rdata,
    input logic                   i_plru_ram_we,
    input logic [PLRU_ADDR_W-1:0] i_plru_ram_waddr,
    input logic [PLRU_WORD_W-1:0] i_plru_ram_wdata,
    input logic                   i_plru_we,
    input logic [PLRU_ADDR_W-1:0] i_plru_addr,
    input logic [PLRU_WORD_W-1:0] i_plru_data,

    // view of the set for S2
    output tag_entry_t [   NUM_WAYS-1:0] o_view,
    output logic       [   NUM_WAYS-1:0] o_ce,
    output logic       [   NUM_WAYS-1:0] o_ue,
    output logic       [   NUM_WAYS-1:0] o_hit,
    output logic       [PLRU_WORD_W-1:0] o_plru,

    // line tag of each way against the lookup's
    output logic [NUM_WAYS-1:0] o_line_match,

    // tracker and prefetcher queries
    output logic                             o_q_hint,
    output logic [NUM_WAYS-1:0]              o_pf_hit,
    output logic [NUM_WAYS-1:0][SECTORS-1:0] o_pf_present
);

  localparam int LTAG_W = SET_W - LINE_W;
  localparam logic [SET_W_MAX-1:0] KEY_MASK = DRAM_TAGS ? SET_W_MAX'(LINES - 1) : '1;

  function automatic logic [PLRU_ADDR_W-1:0] plru_addr(input logic [SET_W_MAX-1:0] set);
    return PLRU_ADDR_W'(set >> $clog2(PLRU_PACK));
  endfunction

  function automatic logic [SET_W_MAX-1:0] key(input logic [SET_W_MAX-1:0] set);
    return set & KEY_MASK;
  endfunction

  // stored tag: the line tag above the superblock tag
  function automatic logic [TAG_W_MAX-1:0] stored_tag(input logic [SB_W-1:0] sb,
                                                      input logic [SET_W_MAX-1:0] set);
    logic [TAG_W_MAX-1:0] tag;
    tag = tag_of(sb, SET_W);
    for (int i = 0; i < LTAG_W; i++) tag[32-SET_W+i] = set[LINE_W+i];
    return tag;
  endfunction

  // ===========================================================================
  // Tag compare
  // ===========================================================================

  logic [ NUM_WAYS-1:0]              raw_hit;
  logic [ NUM_WAYS-1:0][SECTORS-1:0] raw_present;
  logic [ NUM_WAYS-1:0]              pf_hit;
  logic [TAG_W_MAX-1:0]              tag;
  logic                              tw_set;

  assign tag    = stored_tag(i_lk.sb, i_lk.set);
  assign tw_set = i_tw_valid && (key(i_tw_set) == key(i_lk.set));

  // The compare uses the bits as read, with the check beside it. S2 compares
  // a way with a single error again on its corrected entry, and a double
  // error invalidates the way, so a wrong raw compare never reaches an effect.
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_check
    logic [DATA_BITS-1:0] fixed;
    logic                 single;
    logic                 double;
    logic                 tw_hit;
    logic [    TAG_W-1:0] raw_tag;
    logic                 raw_valid;

    bdz_secded_dec #(
        .DATA_W(DATA_BITS)
    ) u_dec (
        .i_data            (i_rdata[w][DATA_BITS-1:0]),
        .i_check           (i_rdata[w][RAM_W-1:DATA_BITS]),
        .o_data            (fixed),
        .o_check_err_single(single),
        .o_check_err_double(double)
    );

    assign tw_hit    = tw_set && (i_tw_way == WAY_W'(w));
    assign raw_tag   = i_rdata[w][DATA_BITS-1-:TAG_W];
    assign raw_valid = i_rdata[w][2*SECTORS];

    always_comb begin
      o_view[w] = '0;
      o_ce[w]   = 1'b0;
      o_ue[w]   = 1'b0;
      if (tw_hit) begin
        o_view[w] = i_tw_entry;
      end else if (i_fwd_hit[w]) begin
        o_view[w] = i_fwd_entry[w];
      end else if (i_en[w]) begin
        o_view[w].tag     = TAG_W_MAX'(fixed[DATA_BITS-1-:TAG_W]);
        o_view[w].valid   = fixed[2*SECTORS];
        o_view[w].present = fixed[2*SECTORS-1-:SECTORS];
        o_view[w].dirty   = fixed[SECTORS-1:0];
        o_ce[w]           = single;
        o_ue[w]           = double;
      end

      if (i_fwd_hit[w]) begin
        pf_hit[w]       = i_fwd_entry[w].valid && (i_fwd_entry[w].tag == tag);
        o_pf_present[w] = i_fwd_entry[w].present;
      end else begin
        pf_hit[w]       = raw_valid && (raw_tag == TAG_W'(tag));
        o_pf_present[w] = i_rdata[w][2*SECTORS-1-:SECTORS];
      end

      if (tw_hit) begin
        raw_hit[w]     = i_tw_entry.valid && (i_tw_entry.tag == tag);
        raw_present[w] = i_tw_entry.present;
      end else begin
        raw_hit[w]     = pf_hit[w];
        raw_present[w] = o_pf_present[w];
      end
      o_hit[w] = i_en[w] && raw_hit[w];
    end
  end

  // The candidate is chosen from the bits as read, without the check or the
  // effects stage's write. A lookup with a tag error is cancelled or
  // prefetches nothing, and S2 checks the sector again against its own view.
  assign o_pf_hit = pf_hit & i_en;

  // ===========================================================================
  // Line tag compare
  // ===========================================================================

  // Like the entry compare, the line tag is compared on the bits as read,
  // and S2 compares a way with a single error again on its corrected entry.
  if (DRAM_TAGS) begin : g_line
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      logic [LTAG_W-1:0] raw_line;

      always_comb begin
        if (tw_set && (i_tw_way == WAY_W'(w))) raw_line = i_tw_entry.tag[TAG_W-1-:LTAG_W];
        else if (i_fwd_hit[w]) raw_line = i_fwd_entry[w].tag[TAG_W-1-:LTAG_W];
        else raw_line = i_rdata[w][DATA_BITS-1-:LTAG_W];
      end

      assign o_line_match[w] = raw_line == i_lk.set[SET_W-1:LINE_W];
    end
  end else begin : g_no_line
    assign o_line_match = '0;
  end

  // ===========================================================================
  // Pseudo-LRU forwarding
  // ===========================================================================

  logic                   lastw_valid_r;
  logic [PLRU_ADDR_W-1:0] lastw_addr_r;
  logic [PLRU_WORD_W-1:0] lastw_data_r;

  // The pseudo-LRU array is read before the writes of its own cycle, so the
  // last cycle's write and this cycle's write are both forwarded.
  always_comb begin
    o_plru = i_plru_rdata;
    if (lastw_valid_r && (lastw_addr_r == plru_addr(i_lk.set))) o_plru = lastw_data_r;
    if (i_plru_we && (i_plru_addr == plru_addr(i_lk.set))) o_plru = i_plru_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lastw_valid_r <= 1'b0;
    end else begin
      lastw_valid_r <= i_plru_ram_we;
    end
  end

  always_ff @(posedge i_clk) begin
    lastw_addr_r <= i_plru_ram_waddr;
    lastw_data_r <= i_plru_ram_wdata;
  end

  // ===========================================================================
  // Merge hint
  // ===========================================================================

  // The hint marks a read that hits a way without its sector, the only case
  // in which S2 can merge into the owner. A check error sets it too, because
  // the raw compare of that way may be wrong.
  always_comb begin
    o_q_hint = |o_ce;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (o_hit[w] && !raw_present[w][sector_of(i_lk.req.req.saddr)]) o_q_hint = 1'b1;
    end
    o_q_hint = o_q_hint && i_valid && (i_lk.kind == LK_REQ) && !i_lk.req.req.write;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_flags_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((o_ce | o_ue | o_hit | o_pf_hit) & ~i_en) == '0);

  a_one_error_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (o_ce & o_ue) == '0);
`endif

endmodule
