// =============================================================================
// bdz_dp_block.sv : tag block buffers and block transfers
// =============================================================================

module bdz_dp_block
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
  import bdz_dp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // fetches: lane 0 from the tag pipeline, lane 1 from the tracker
    input logic       [            1:0] i_fetch_valid,
    input blk_fetch_t [            1:0] i_fetch,
    input logic       [SECTOR_BITS-1:0] i_wb_data,

    // returned block
    output logic                       o_ret_valid,
    output blk_ret_t                   o_ret,
    output logic     [SECTOR_BITS-1:0] o_ret_data,
    input  logic                       i_ret_ready,

    // reserved place of each channel
    output logic      [CH_PER_SLICE-1:0]                  o_cmd_valid,
    output blk_cmd_t  [CH_PER_SLICE-1:0]                  o_cmd,
    input  logic      [CH_PER_SLICE-1:0]                  i_cmd_take,
    input  logic      [CH_PER_SLICE-1:0][  LINE_ID_W-1:0] i_build_id,
    output logic      [CH_PER_SLICE-1:0][SECTOR_BITS-1:0] o_build_data,
    input  logic      [CH_PER_SLICE-1:0]                  i_beat_valid,
    input  blk_beat_t [CH_PER_SLICE-1:0]                  i_beat
);

  typedef enum logic [2:0] {
    BLK_IDLE      = 3'd0,
    BLK_WR        = 3'd1,
    BLK_WR_PLACED = 3'd2,
    BLK_RD        = 3'd3,
    BLK_RD_PLACED = 3'd4,
    BLK_READ      = 3'd5,
    BLK_RETURN    = 3'd6
  } blk_state_e;

  // ===========================================================================
  // Entries
  // ===========================================================================

  blk_state_e [LINE_ENTRIES-1:0]                   state_r;
  near_addr_t [LINE_ENTRIES-1:0]                   old_home_r;
  near_addr_t [LINE_ENTRIES-1:0]                   new_home_r;
  logic       [LINE_ENTRIES-1:0][ SECTOR_BITS-1:0] buf_r;
  logic       [LINE_ENTRIES-1:0][       WORDS-1:0] ue_r;
  logic       [LINE_ENTRIES-1:0]                   ce_r;

  logic       [LINE_ENTRIES-1:0]                   fetch_hit;
  logic       [LINE_ENTRIES-1:0]                   fetch_wb;
  logic       [LINE_ENTRIES-1:0]                   wr_done;
  logic       [LINE_ENTRIES-1:0]                   rd_done;
  logic       [LINE_ENTRIES-1:0]                   placed;
  logic       [LINE_ENTRIES-1:0]                   beat_last;
  logic       [LINE_ENTRIES-1:0]                   returned;

  // ===========================================================================
  // Reserved places
  // ===========================================================================

  // Each channel offers one block command at a time, and it stays offered
  // until the channel takes it, because the channel's same-column gate is
  // taken when the command is first offered. A place refills only in the
  // cycle after its take, which keeps the channel's issue choice off the
  // entry arbiters.
  logic       [CH_PER_SLICE-1:0]                   place_valid_r;
  blk_cmd_t   [CH_PER_SLICE-1:0]                   place_r;
  logic       [CH_PER_SLICE-1:0][LINE_ENTRIES-1:0] want;
  // verilator lint_off UNUSEDSIGNAL
  logic       [CH_PER_SLICE-1:0][LINE_ENTRIES-1:0] pick;
  // verilator lint_on UNUSEDSIGNAL
  logic       [CH_PER_SLICE-1:0][   LINE_ID_W-1:0] pick_id;
  logic       [CH_PER_SLICE-1:0]                   pick_write;
  near_addr_t [CH_PER_SLICE-1:0]                   pick_home;
  logic       [CH_PER_SLICE-1:0]                   load;

  always_comb begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      for (int e = 0; e < LINE_ENTRIES; e++) begin
        want[c][e] = ((state_r[e] == BLK_WR) && (old_home_r[e].ch == 1'(c))) ||
                     ((state_r[e] == BLK_RD) && (new_home_r[e].ch == 1'(c)));
      end
      load[c]       = !place_valid_r[c] && (|want[c]);
      pick_write[c] = state_r[pick_id[c]] == BLK_WR;
      pick_home[c]  = pick_write[c] ? old_home_r[pick_id[c]] : new_home_r[pick_id[c]];
    end
  end

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_place
    bdz_rr_arb #(
        .N(LINE_ENTRIES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (want[c]),
        .i_ack      (load[c]),
        .o_grant    (pick[c]),
        .o_grant_idx(pick_id[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= '0;
    end else begin
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        if (load[c]) place_valid_r[c] <= 1'b1;
        else if (i_cmd_take[c]) place_valid_r[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (load[c]) begin
        place_r[c].write <= pick_write[c];
        place_r[c].bank  <= pick_home[c].bank;
        place_r[c].row   <= pick_home[c].row;
        place_r[c].col   <= pick_home[c].col;
        place_r[c].id    <= pick_id[c];
      end
    end
  end

  assign o_cmd_valid = place_valid_r;
  assign o_cmd       = place_r;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // The RD of a written-back line is offered from the cycle after its WR
  // was taken. By then the build stage has read the old block, and the read
  // data cannot arrive before the RD itself is taken.
  always_comb begin
    fetch_hit = '0;
    fetch_wb  = '0;
    wr_done   = '0;
    rd_done   = '0;
    placed    = '0;
    beat_last = '0;
    returned  = '0;
    for (int l = 0; l < 2; l++) begin
      if (i_fetch_valid[l]) begin
        fetch_hit[i_fetch[l].id] = 1'b1;
        fetch_wb[i_fetch[l].id]  = i_fetch[l].wb;
      end
    end
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (load[c]) placed[pick_id[c]] = 1'b1;
      if (i_cmd_take[c]) begin
        if (place_r[c].write) wr_done[place_r[c].id] = 1'b1;
        else rd_done[place_r[c].id] = 1'b1;
      end
      if (i_beat_valid[c] && i_beat[c].beat) beat_last[i_beat[c].id] = 1'b1;
    end
    if (o_ret_valid && i_ret_ready) returned[o_ret.id] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LINE_ENTRIES; e++) state_r[e] <= BLK_IDLE;
    end else begin
      for (int e = 0; e < LINE_ENTRIES; e++) begin
        unique case (state_r[e])
          BLK_IDLE: begin
            if (fetch_hit[e]) state_r[e] <= fetch_wb[e] ? BLK_WR : BLK_RD;
          end
          BLK_WR: begin
            if (placed[e]) state_r[e] <= BLK_WR_PLACED;
          end
          BLK_WR_PLACED: begin
            if (wr_done[e]) state_r[e] <= BLK_RD;
          end
          BLK_RD: begin
            if (placed[e]) state_r[e] <= BLK_RD_PLACED;
          end
          BLK_RD_PLACED: begin
            if (rd_done[e]) state_r[e] <= BLK_READ;
          end
          BLK_READ: begin
            if (beat_last[e]) state_r[e] <= BLK_RETURN;
          end
          BLK_RETURN: begin
            if (returned[e]) state_r[e] <= BLK_IDLE;
          end
          default: state_r[e] <= BLK_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (i_fetch_valid[l]) begin
        old_home_r[i_fetch[l].id] <= i_fetch[l].old_home;
        new_home_r[i_fetch[l].id] <= i_fetch[l].new_home;
      end
    end
  end

  // ===========================================================================
  // Block buffers
  // ===========================================================================

  // Only lane 0 brings a block. Read beats arrive corrected, with their
  // uncorrectable words marked.
  always_ff @(posedge i_clk) begin
    if (i_fetch_valid[0] && i_fetch[0].wb) begin
      buf_r[i_fetch[0].id] <= i_wb_data;
    end
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (i_beat_valid[c]) begin
        buf_r[i_beat[c].id][DATA_W*i_beat[c].beat+:DATA_W] <= i_beat[c].data;
        ue_r[i_beat[c].id][WORDS_PER_BEAT*i_beat[c].beat+:WORDS_PER_BEAT] <= i_beat[c].ue;
        ce_r[i_beat[c].id] <= i_beat[c].ce || (i_beat[c].beat && ce_r[i_beat[c].id]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      o_build_data[c] = buf_r[i_build_id[c]];
    end
  end

  // ===========================================================================
  // Return
  // ===========================================================================

  logic [LINE_ENTRIES-1:0] ret_want;
  // verilator lint_off UNUSEDSIGNAL
  logic [LINE_ENTRIES-1:0] ret_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [   LINE_ID_W-1:0] ret_pick_id;
  logic                    ret_load;
  logic [   LINE_ID_W-1:0] ret_id_r;

  always_comb begin
    for (int e = 0; e < LINE_ENTRIES; e++) begin
      ret_want[e] = state_r[e] == BLK_RETURN;
    end
    ret_load = !o_ret_valid && (|ret_want);
  end

  bdz_rr_arb #(
      .N(LINE_ENTRIES)
  ) u_ret_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ret_want),
      .i_ack      (ret_load),
      .o_grant    (ret_pick),
      .o_grant_idx(ret_pick_id)
  );

  // The offer is held until taken, so the next block waits a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ret_valid <= 1'b0;
    end else if (ret_load) begin
      o_ret_valid <= 1'b1;
    end else if (i_ret_ready) begin
      o_ret_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_load) ret_id_r <= ret_pick_id;
  end

  always_comb begin
    o_ret.id   = ret_id_r;
    o_ret.ue   = ue_r[ret_id_r];
    o_ret.ce   = ce_r[ret_id_r];
    o_ret_data = buf_r[ret_id_r];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fetch_lanes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_fetch_valid) |-> (i_fetch[0].id != i_fetch[1].id));

  a_fetch_lane1_no_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_valid[1] |-> !i_fetch[1].wb);

  a_ret_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret
  ) && $stable(
      o_ret_data
  )));

  a_ret_whole_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_valid |-> (state_r[ret_id_r] == BLK_RETURN));

  for (genvar e = 0; e < LINE_ENTRIES; e++) begin : g_entry
    // one buffer per line entry, so a fetch finds its entry idle
    a_fetch_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fetch_hit[e] |-> (state_r[e] == BLK_IDLE));

    // at most one block command of an entry per direction is outstanding
    a_one_wr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_done[e] |-> (state_r[e] == BLK_WR_PLACED));

    a_one_rd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_done[e] |-> (state_r[e] == BLK_RD_PLACED));

    a_beat_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_beat_valid[0] && (i_beat[0].id == LINE_ID_W'(e))) ||
         (i_beat_valid[1] && (i_beat[1].id == LINE_ID_W'(e)))) |-> (state_r[e] == BLK_READ));

    // the RD waits for its WR
    a_rd_after_wr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[e] == BLK_WR_PLACED) |-> !(placed[e] || rd_done[e]));
  end

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_chan
    a_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_take[c] |-> place_valid_r[c]);

    a_place_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) load[c] |-> (pick_home[c].ch == 1'(c)));

    a_place_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (place_valid_r[c] && !i_cmd_take[c]) |=> (place_valid_r[c] && $stable(
        place_r[c]
    )));
  end
`endif

endmodule
