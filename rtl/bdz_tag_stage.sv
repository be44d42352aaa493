// =============================================================================
// bdz_tag_stage.sv : tag pipeline stage registers and S2 forwarding
// =============================================================================

module bdz_tag_stage
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    localparam bit DRAM_TAGS      = NUM_SETS > TAG_CACHE_SETS,
    localparam int LINES          = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS,
    localparam int SET_W          = $clog2(NUM_SETS),
    localparam int LINE_W         = $clog2(LINES),
    localparam int PLRU_ADDR_W    = $clog2(LINES / PLRU_PACK),
    localparam int PLRU_WORD_W    = PLRU_PACK * PLRU_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup chosen in S0
    input logic                   i_s0_valid,
    input lookup_t                i_s0,
    input logic    [NUM_WAYS-1:0] i_way_en,

    // S1 registers and the compare's answer
    output logic                         o_s1_valid,
    output lookup_t                      o_s1,
    output logic       [   NUM_WAYS-1:0] o_s1_en,
    input  tag_entry_t [   NUM_WAYS-1:0] i_s1_view,
    input  logic       [   NUM_WAYS-1:0] i_s1_ce,
    input  logic       [   NUM_WAYS-1:0] i_s1_ue,
    input  logic       [   NUM_WAYS-1:0] i_s1_hit,
    input  logic       [PLRU_WORD_W-1:0] i_s1_plru,
    input  logic       [   NUM_WAYS-1:0] i_s1_line_match,

    // S2 registers
    output logic                   o_s2_valid,
    output lookup_t                o_s2,
    output logic    [NUM_WAYS-1:0] o_s2_en,

    // effects stage, one lookup ahead of S2
    input logic                         i_tw_valid,
    // the set is compared only by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [  SET_W_MAX-1:0] i_tw_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [      WAY_W-1:0] i_tw_way,
    input tag_entry_t                   i_tw_entry,
    input logic                         i_tw_own,
    input logic                         i_tw_own_s2,
    input logic       [   NUM_WAYS-1:0] i_tw_way_s2,
    input logic                         i_same_set_s2,
    input logic                         i_plru_we,
    input logic       [PLRU_ADDR_W-1:0] i_plru_addr,
    input logic       [PLRU_WORD_W-1:0] i_plru_data,
    input logic                         i_touch_valid,
    input logic       [       SB_W-1:0] i_touch_sb,

    // answers for S2
    input logic i_touched,
    input logic i_retry_match,
    input logic i_own_hit,
    input logic i_line_ok,

    // S2 view with the effects stage's writes
    output tag_entry_t [   NUM_WAYS-1:0] o_view,
    output logic       [   NUM_WAYS-1:0] o_ce,
    output logic       [   NUM_WAYS-1:0] o_ue,
    output logic       [   NUM_WAYS-1:0] o_hit,
    output logic       [PLRU_WORD_W-1:0] o_plru_word,
    output logic       [     PLRU_W-1:0] o_plru_bits,
    output logic       [  TAG_W_MAX-1:0] o_tag,
    output logic                         o_touched,
    output logic       [   NUM_WAYS-1:0] o_line_match,

    // read hit of an unowned superblock, with its channel command
    output logic o_early_hit,
    output chq_t o_early_chq
);

  localparam int LTAG_W = SET_W - LINE_W;
  localparam int TAG_W = 32 - LINE_W;

  function automatic logic [PLRU_ADDR_W-1:0] plru_addr(input logic [SET_W_MAX-1:0] set);
    return PLRU_ADDR_W'(set >> $clog2(PLRU_PACK));
  endfunction

  // stored tag: the line tag above the superblock tag
  function automatic logic [TAG_W_MAX-1:0] stored_tag(input logic [SB_W-1:0] sb,
                                                      input logic [SET_W_MAX-1:0] set);
    logic [TAG_W_MAX-1:0] tag;
    tag = tag_of(sb, SET_W);
    for (int i = 0; i < LTAG_W; i++) tag[32-SET_W+i] = set[LINE_W+i];
    return tag;
  endfunction

  // Way 3 of a reserved set holds tag blocks, so no lookup sees it. The read
  // slot too writes it home as an invalid entry of the set's line tag, as for
  // a gated way, and not as its RAM word stands.
  function automatic logic [NUM_WAYS-1:0] lookup_ways(input logic [4:0] top);
    logic [NUM_WAYS-1:0] ways;
    ways = '1;
    if (DRAM_TAGS && (top == 5'b11111)) ways[3] = 1'b0;
    return ways;
  endfunction

  // ===========================================================================
  // S1 registers
  // ===========================================================================

  logic                   s1_valid_r;
  lookup_t                s1_r;
  logic    [NUM_WAYS-1:0] s1_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r    <= i_s0;
    s1_en_r <= i_way_en & lookup_ways(i_s0.set[SET_W-1-:5]);
  end

  assign o_s1_valid = s1_valid_r;
  assign o_s1       = s1_r;
  assign o_s1_en    = s1_en_r;

  // ===========================================================================
  // S2 registers
  // ===========================================================================

  logic                         s2_valid_r;
  lookup_t                      s2_r;
  logic       [   NUM_WAYS-1:0] s2_en_r;
  tag_entry_t [   NUM_WAYS-1:0] s2_way_r;
  logic       [   NUM_WAYS-1:0] s2_ce_r;
  logic       [   NUM_WAYS-1:0] s2_ue_r;
  logic       [   NUM_WAYS-1:0] s2_hit_r;
  logic       [   NUM_WAYS-1:0] s2_sec_present_r;
  logic       [PLRU_WORD_W-1:0] s2_plru_r;
  logic                         touch_last_valid_r;
  logic       [       SB_W-1:0] touch_last_sb_r;
  // line tags are compared only in a build with DRAM tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   NUM_WAYS-1:0] s2_line_match_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r         <= 1'b0;
      touch_last_valid_r <= 1'b0;
    end else begin
      s2_valid_r         <= s1_valid_r;
      touch_last_valid_r <= i_touch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_r     <= s1_r;
    s2_en_r  <= s1_en_r;
    s2_way_r <= i_s1_view;
    s2_ce_r  <= i_s1_ce & s1_en_r;
    s2_ue_r  <= i_s1_ue & s1_en_r;
    s2_hit_r <= i_s1_hit;
    for (int w = 0; w < NUM_WAYS; w++) begin
      s2_sec_present_r[w] <= i_s1_view[w].present[sector_of(s1_r.req.req.saddr)];
    end
    s2_plru_r       <= i_s1_plru;
    touch_last_sb_r <= i_touch_sb;
    s2_line_match_r <= i_s1_line_match;
  end

  assign o_s2_valid = s2_valid_r;
  assign o_s2       = s2_r;
  assign o_s2_en    = s2_en_r;

  // ===========================================================================
  // S2 forwarding
  // ===========================================================================

  // The effects stage holds the lookup one ahead. Its tag write replaces one
  // way of the view, and the hit of that way is compared again on it.
  logic [TAG_W_MAX-1:0] s2_tag;
  logic                 s2_tw_set;

  assign s2_tag = stored_tag(s2_r.sb, s2_r.set);
  // The set and tag compares of the effects stage's write against this
  // lookup were made a cycle earlier, in the writing lookup's S2.
  logic s2_tw_tag;

  assign s2_tw_set = i_tw_valid && i_same_set_s2;
  assign s2_tw_tag = i_tw_own ? i_tw_own_s2 : i_tw_way_s2[i_tw_way];

  always_comb begin
    o_view = s2_way_r;
    o_ce   = s2_ce_r;
    o_ue   = s2_ue_r;
    o_hit  = s2_hit_r;
    // a way with a single error is compared again on its corrected entry
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (s2_ce_r[w]) o_hit[w] = s2_en_r[w] && s2_way_r[w].valid && (s2_way_r[w].tag == s2_tag);
    end
    if (s2_tw_set) begin
      o_view[i_tw_way] = i_tw_entry;
      o_ce[i_tw_way]   = 1'b0;
      o_ue[i_tw_way]   = 1'b0;
      o_hit[i_tw_way]  = s2_en_r[i_tw_way] && i_tw_entry.valid && s2_tw_tag;
    end
    o_plru_word = s2_plru_r;
    if (i_plru_we && (i_plru_addr == plru_addr(s2_r.set))) o_plru_word = i_plru_data;
    o_plru_bits = o_plru_word[PLRU_W*s2_r.set[3:0]+:PLRU_W];
  end

  assign o_tag = s2_tag;

  // line tags, again on the corrected entry and on the effects stage's write
  if (DRAM_TAGS) begin : g_line
    always_comb begin
      o_line_match = s2_line_match_r;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (s2_ce_r[w])
          o_line_match[w] = s2_way_r[w].tag[TAG_W-1-:LTAG_W] == s2_r.set[SET_W-1:LINE_W];
      end
      if (s2_tw_set) begin
        o_line_match[i_tw_way] = i_tw_entry.tag[TAG_W-1-:LTAG_W] == s2_r.set[SET_W-1:LINE_W];
      end
    end
  end else begin : g_no_line
    assign o_line_match = '0;
  end

  // filter answer with the updates of the effects stage and the cycle before
  assign o_touched = i_touched || (i_touch_valid && (i_touch_sb == s2_r.sb))
      || (touch_last_valid_r && (touch_last_sb_r == s2_r.sb));

  // ===========================================================================
  // Early read hit
  // ===========================================================================

  // Read hit of an unowned superblock, decided beside the outcome on short
  // paths. It is exactly the outcome's read hit for such a lookup, and its
  // channel command may leave from S2.
  logic [NUM_WAYS-1:0] sec_present;
  logic [   WAY_W-1:0] early_way;

  always_comb begin
    sec_present = s2_sec_present_r;
    if (s2_tw_set) sec_present[i_tw_way] = i_tw_entry.present[sector_of(s2_r.req.req.saddr)];
    early_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (o_hit[w]) early_way = WAY_W'(w);
    end
    o_early_hit = s2_valid_r && (s2_r.kind == LK_REQ) && !s2_r.req.req.write && !s2_r.from_replay
        && !i_own_hit && i_line_ok && (s2_r.from_retry || !i_retry_match) && (o_ue == '0)
        && ((o_hit & sec_present) != '0);
    o_early_chq = '0;
    o_early_chq.near = near_of(s2_r.set, early_way, sector_of(s2_r.req.req.saddr), SET_W);
    o_early_chq.wslot = s2_r.req.wslot;
    o_early_chq.port = s2_r.req.port;
    o_early_chq.rslot = s2_r.req.req.rslot;
    o_early_chq.dest = DEST_HOST;
    o_early_chq.saddr = s2_r.req.req.saddr;
    o_early_chq.lookup_hit = 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  function automatic logic tags_unique(input tag_entry_t [NUM_WAYS-1:0] v,
                                       input logic [NUM_WAYS-1:0] en);
    for (int i = 0; i < NUM_WAYS; i++) begin
      for (int j = i + 1; j < NUM_WAYS; j++) begin
        if (en[i] && en[j] && v[i].valid && v[j].valid && (v[i].tag == v[j].tag)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [NUM_WAYS-1:0] direct_hits(input tag_entry_t [NUM_WAYS-1:0] v,
                                                      input logic [NUM_WAYS-1:0] en,
                                                      input logic [TAG_W_MAX-1:0] tag);
    logic [NUM_WAYS-1:0] hits;
    for (int w = 0; w < NUM_WAYS; w++) hits[w] = en[w] && v[w].valid && (v[w].tag == tag);
    return hits;
  endfunction

  a_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> tags_unique(
      o_view, s2_en_r & ~o_ce & ~o_ue
  ));

  // the raw compare agrees with the corrected view on every way without error
  a_hit_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> ((o_hit & ~o_ce & ~o_ue) == (direct_hits(
      o_view, s2_en_r, s2_tag
  ) & ~o_ce & ~o_ue)));

  // with DRAM tags the RAMs are kept by line, so the write forwards by line
  a_tw_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && i_tw_valid |-> (s2_tw_set == (DRAM_TAGS ? (i_tw_set[LINE_W-1:0]
      == s2_r.set[LINE_W-1:0]) : (i_tw_set == s2_r.set)))
      && (!i_tw_entry.valid || (s2_tw_tag == (i_tw_entry.tag == s2_tag))));
`endif

endmodule
