// =============================================================================
// bdz_tag_line.sv : valid, dirty and next state of tag-cache lines
// =============================================================================

module bdz_tag_line
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int LINES  = 16384,
    localparam int LINE_W = $clog2(LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tag init clears every line
    input logic              i_init_valid,
    input logic [LINE_W-1:0] i_init_line,

    // lookup chosen in the arbitration stage, read in S1
    input logic              i_rd_valid,
    input logic [LINE_W-1:0] i_rd_line,

    // line and line tag of the lookup in S2, and what S2 sees
    input  logic                             i_s2_valid,
    input  logic        [        LINE_W-1:0] i_s2_line,
    input  logic        [LINE_TAG_W_MAX-1:0] i_s2_tag,
    output line_state_t                      o_state,
    output logic                             o_holds,

    // write from the effects stage
    input logic                     i_wr_valid,
    input logic        [LINE_W-1:0] i_wr_line,
    input line_state_t              i_wr_state
);

  localparam int STATE_W = $bits(line_state_t);
  localparam int PACK_W = $clog2(PLRU_PACK);
  localparam int STATE_WORD_W = PLRU_PACK * STATE_W;
  localparam int STATE_ADDR_W = LINE_W - PACK_W;

  function automatic logic [STATE_ADDR_W-1:0] word_of(input logic [LINE_W-1:0] line);
    return STATE_ADDR_W'(line >> PACK_W);
  endfunction

  // ===========================================================================
  // State array
  // ===========================================================================

  logic                    ram_we;
  logic [STATE_ADDR_W-1:0] ram_waddr;
  logic [STATE_WORD_W-1:0] ram_wdata;
  logic [STATE_WORD_W-1:0] ram_rdata;
  logic [STATE_WORD_W-1:0] wr_word;
  logic [STATE_WORD_W-1:0] s3_word_r;

  always_comb begin
    wr_word = s3_word_r;
    wr_word[STATE_W*i_wr_line[PACK_W-1:0]+:STATE_W] = i_wr_state;
  end

  assign ram_we    = i_init_valid || i_wr_valid;
  assign ram_waddr = i_init_valid ? word_of(i_init_line) : word_of(i_wr_line);
  assign ram_wdata = i_init_valid ? '0 : wr_word;

  // The array is read in S1, because the set that S0 chooses comes too late
  // to drive the address pins of every macro. The address has a register of
  // its own, loaded only by a lookup, to keep that load off the stage
  // register's set.
  logic              rd_valid_r;
  logic [LINE_W-1:0] rd_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else rd_valid_r <= i_rd_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) rd_line_r <= i_rd_line;
  end

  bdz_ram_1r1w #(
      .DEPTH(LINES / PLRU_PACK),
      .WIDTH(STATE_WORD_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (rd_valid_r),
      .i_raddr(word_of(rd_line_r)),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // The word reaches S2 without the writes of the read's own cycle and of
  // S2's cycle, so S2 takes both, as S1 does for the pseudo-LRU word.
  logic                    lastw_valid_r;
  logic [STATE_ADDR_W-1:0] lastw_addr_r;
  logic [STATE_WORD_W-1:0] lastw_data_r;
  logic [STATE_WORD_W-1:0] read_word;
  logic [STATE_WORD_W-1:0] s2_word;

  always_comb begin
    read_word = ram_rdata;
    if (lastw_valid_r && (lastw_addr_r == word_of(i_s2_line))) read_word = lastw_data_r;
    s2_word = read_word;
    if (i_wr_valid && (word_of(i_wr_line) == word_of(i_s2_line))) s2_word = wr_word;
  end

  assign o_state = s2_word[STATE_W*i_s2_line[PACK_W-1:0]+:STATE_W];

  // The line tag is compared on the word as read, and against a write of the
  // same line in the same cycle, which an install makes.
  // only the valid bit and the line tag are compared
  /* verilator lint_off UNUSEDSIGNAL */
  line_state_t read_state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_state = read_word[STATE_W*i_s2_line[PACK_W-1:0]+:STATE_W];

  assign o_holds = (i_wr_valid && (i_wr_line == i_s2_line))
      ? (i_wr_state.valid && (i_wr_state.tag == i_s2_tag))
      : (read_state.valid && (read_state.tag == i_s2_tag));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lastw_valid_r <= 1'b0;
    else lastw_valid_r <= ram_we;
  end

  always_ff @(posedge i_clk) begin
    lastw_addr_r <= ram_waddr;
    lastw_data_r <= ram_wdata;
    s3_word_r    <= s2_word;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !i_wr_valid);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !$isunknown(i_wr_state));

  // S2 gets the word of its own line, and the effects stage writes the line
  // that it read two cycles before
  logic [LINE_W-1:0] s2_read_line_r;
  logic [LINE_W-1:0] s3_line_r;

  always_ff @(posedge i_clk) begin
    s2_read_line_r <= rd_line_r;
    s3_line_r      <= i_s2_line;
  end

  a_read_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid |-> (s2_read_line_r == i_s2_line));

  a_write_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (i_wr_line == s3_line_r));

  // An empty S2 keeps a stale word, which a write of another line in the
  // same word can patch, so only a lookup in S2 is checked.
  a_holds_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s2_valid |-> (o_holds == (o_state.valid && (o_state.tag == i_s2_tag))));
`endif

endmodule
