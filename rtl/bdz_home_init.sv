// =============================================================================
// bdz_home_init.sv : invalid tag blocks written into every home
// =============================================================================

module bdz_home_init
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS = 262144,
    parameter int TAG_CACHE_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // one walker per channel of the slice
    output logic     [CH_PER_SLICE-1:0]                  o_cmd_valid,
    output blk_cmd_t [CH_PER_SLICE-1:0]                  o_cmd,
    input  logic     [CH_PER_SLICE-1:0]                  i_cmd_take,
    // block of the command taken in the previous cycle
    output logic     [CH_PER_SLICE-1:0][SECTOR_BITS-1:0] o_data,
    output logic                                         o_walk_done,

    // write beat on the DRAM bus of each channel
    input  logic [CH_PER_SLICE-1:0] i_wr_beat,
    output logic                    o_done
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = line_w_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int LINE_TAG_W = SET_W - LINE_W;
  localparam int FIELD_W = 32 - LINE_W;
  localparam int ENTRY_DATA_W = FIELD_W + 1 + 2 * SECTORS;
  localparam int ENTRY_CHECK_W = secded_check_w(ENTRY_DATA_W);
  localparam int ENTRY_W = ENTRY_DATA_W + ENTRY_CHECK_W;
  localparam int TROW_W = SET_W - 6;
  localparam int COLS = 1 << COL_W;
  localparam int HOME_BEATS_W = TROW_W + COL_W + $clog2(BEATS);

  // ===========================================================================
  // Walkers
  // ===========================================================================

  // Tag rows are taken bank by bank (the bank is the low part of the row
  // index), so the next row's activate overlaps the writes of this one.
  logic [CH_PER_SLICE-1:0]             busy_r;
  logic [CH_PER_SLICE-1:0][TROW_W-1:0] trow_r;
  logic [CH_PER_SLICE-1:0][ COL_W-1:0] col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '1;
      trow_r <= '0;
      col_r  <= '0;
    end else begin
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        if (busy_r[c] && i_cmd_take[c]) begin
          col_r[c] <= col_r[c] + COL_W'(1);
          if (col_r[c] == COL_W'(COLS - 1)) begin
            trow_r[c] <= trow_r[c] + TROW_W'(1);
            if (trow_r[c] == '1) busy_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_walk_done = !(|busy_r);

  // ===========================================================================
  // Beats on the DRAM bus
  // ===========================================================================

  // Initialization ends with the last home beat on the DRAM bus, because a
  // timing register written as soon as init clears must not reach home WRs
  // still queued in the channel. Only home writes use these channels before.
  logic [CH_PER_SLICE-1:0]                 wr_beat_r;
  logic [CH_PER_SLICE-1:0][HOME_BEATS_W:0] beats_r;
  logic [CH_PER_SLICE-1:0]                 beats_done;
  logic                                    done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_beat_r <= '0;
      beats_r   <= '0;
      done_r    <= 1'b0;
    end else begin
      wr_beat_r <= i_wr_beat;
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        if (wr_beat_r[c] && !beats_done[c]) beats_r[c] <= beats_r[c] + (HOME_BEATS_W + 1)'(1);
      end
      done_r <= &beats_done;
    end
  end

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_beats
    assign beats_done[c] = beats_r[c][HOME_BEATS_W];
  end

  assign o_done = done_r;

  // ===========================================================================
  // Commands
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      o_cmd_valid[c] = busy_r[c];
      o_cmd[c]       = '0;
      o_cmd[c].write = 1'b1;
      o_cmd[c].bank  = trow_r[c][BANK_W-1:0];
      o_cmd[c].row   = home_row(SET_W_MAX'(trow_r[c]), SET_W);
      o_cmd[c].col   = col_r[c];
    end
  end

  // ===========================================================================
  // Invalid blocks
  // ===========================================================================

  // Every home of one tag row holds a set with the same line tag, so the
  // block is built from the row alone. It is registered, which delays it by
  // the one cycle that the build stage reads it after the take.
  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_block
    // only the line tag of the row's sets is needed
    // verilator lint_off UNUSEDSIGNAL
    logic [SET_W_MAX-1:0] row_set;
    // verilator lint_on UNUSEDSIGNAL
    logic [ENTRY_DATA_W-1:0] entry_data;
    logic [ENTRY_CHECK_W-1:0] entry_check;
    logic [ENTRY_W-1:0] entry_r;

    assign row_set = set_of_home(1'(c), o_cmd[c].bank, o_cmd[c].row, '0, SET_W);

    always_comb begin
      entry_data = '0;
      entry_data[ENTRY_DATA_W-1-:LINE_TAG_W] = LINE_TAG_W'(line_tag_of(row_set, SET_W, LINE_W));
    end

    bdz_secded_enc #(
        .DATA_W(ENTRY_DATA_W)
    ) u_enc (
        .i_data (entry_data),
        .o_check(entry_check)
    );

    always_ff @(posedge i_clk) begin
      entry_r <= {entry_check, entry_data};
    end

    // four entries, pseudo-LRU bits zero
    assign o_data[c] = block_pack({NUM_WAYS{BLOCK_ENTRY_MAX'(entry_r)}}, '0, ENTRY_W);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    a_dram_tags_only :
    assert (dram_tags_of(NUM_SETS, TAG_CACHE_SETS) && SET_W >= 12 && ENTRY_W <= BLOCK_ENTRY_MAX);
  end

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_check
    a_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_take[c] |-> o_cmd_valid[c]);

    // every home is a tag row, way 3 of a reserved set
    a_home_is_tag_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid[c] |-> (way_of_row(
        o_cmd[c].row, SET_W
    ) == HOME_WAY) && (o_cmd[c].row[SET_W-10+:RESERVED_SET_BITS] == '1));

    // the set found for a home has its block there
    a_home_inverse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid[c] |-> (home_of(
        set_of_home(1'(c), o_cmd[c].bank, o_cmd[c].row, o_cmd[c].col, SET_W), 1'b0, SET_W
    ) == {1'b0, 1'(c), o_cmd[c].bank, o_cmd[c].row, o_cmd[c].col}));

    a_done_stays :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r[c] |=> !busy_r[c]);

    // no beat without a home WR taken for it
    int taken;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) taken <= 0;
      else if (i_cmd_take[c]) taken <= taken + 1;
    end

    a_beat_of_home :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !beats_done[c] |-> (int'(beats_r[c]) <= BEATS * taken));
  end

  a_done_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_walk_done);
`endif

endmodule
