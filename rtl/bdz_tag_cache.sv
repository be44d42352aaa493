// =============================================================================
// bdz_tag_cache.sv : tag-cache slots, line state and block transfers
// =============================================================================

module bdz_tag_cache
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    parameter  int SLICE_ID       = 0,
    localparam bit DRAM_TAGS      = NUM_SETS > TAG_CACHE_SETS,
    localparam int LINES          = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS,
    localparam int LINE_W         = $clog2(LINES),
    localparam int TAG_W          = 32 - LINE_W,
    localparam int DATA_BITS      = TAG_W + 1 + 2 * SECTORS,
    localparam int RAM_W          = DATA_BITS + CHECK_W
) (
    // the inputs are used only in a build with DRAM tags
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,

    // returned blocks and line entries of the tracker
    input logic     [LINE_ENTRIES-1:0][SET_W_MAX-1:0] i_line_target,
    input logic     [LINE_ENTRIES-1:0]                i_line_next_flag,
    input logic     [LINE_ENTRIES-1:0]                i_line_maint_flag,
    input blk_ret_t                                   i_blk_ret,
    input logic     [ SECTOR_BITS-1:0]                i_blk_ret_data,
    input logic     [        MT_W-1:0]                i_line_rd_id,
    input logic     [   SET_W_MAX-1:0]                i_line_rd_new_set,
    input logic                                       i_line_own_hit,
    input logic     [        MT_W-1:0]                i_line_own_id,
    input line_op_e                                   i_line_op,

    // tag init and lookups
    input logic                       i_init_busy,
    input logic       [SET_W_MAX-1:0] i_init_set,
    input logic                       i_rd_valid,
    input logic       [SET_W_MAX-1:0] i_rd_set,
    input logic                       i_s2_valid,
    input lookup_t                    i_s2,
    input line_slot_t                 i_s2_slot,
    input tag_entry_t [ NUM_WAYS-1:0] i_view,
    input logic       [ NUM_WAYS-1:0] i_ue,
    input logic       [ NUM_WAYS-1:0] i_en,
    input logic       [   PLRU_W-1:0] i_plru_bits,
    input lookup_t                    i_effect_lk,

    // line outcome of the lookup in S2
    input logic                        i_install,
    input logic                        i_line_read,
    input logic                        i_act_tag_wr_valid,
    input logic                        i_act_line_alloc_valid,
    input line_alloc_t                 i_act_line_alloc,
    input logic                        i_act_line_holds,
    input logic                        i_act_line_wr_valid,
    input line_state_t                 i_act_line_wr_state,
    input logic                        i_act_line_use,
    input logic                        i_act_line_lost,
    input logic        [SET_W_MAX-1:0] i_act_line_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // installs and line state
    output line_slot_t                             o_slot,
    output logic        [ NUM_WAYS-1:0][RAM_W-1:0] o_inst_word,
    output logic        [SET_W_MAX-1:0]            o_inst_set,
    output logic                                   o_inst_maint,
    output logic                                   o_rd_maint,
    output line_state_t                            o_line_state,
    output logic                                   o_line_holds,
    output logic                                   o_line_ok,

    // line entries of the tracker
    output logic                   o_line_alloc_valid,
    output line_alloc_t            o_line_alloc,
    output logic                   o_line_dirty_valid,
    output logic        [MT_W-1:0] o_line_dirty_id,
    output logic                   o_line_rd_done_valid,
    output logic        [MT_W-1:0] o_line_rd_done_id,
    output logic                   o_line_inst_valid,
    output logic        [MT_W-1:0] o_line_inst_id,

    // tag blocks to the data side
    output logic                         o_blk_fetch_valid,
    output blk_fetch_t                   o_blk_fetch,
    output logic       [SECTOR_BITS-1:0] o_blk_wb_data,

    // next-line fetch and home wake
    output logic            o_ln_alloc_valid,
    output logic [SB_W-1:0] o_ln_alloc_sb,
    output logic            o_ln_use,
    output logic            o_ln_waste,
    output logic            o_home_wake_valid,
    output logic            o_home_wake_ch
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LTAG_W = SET_W - LINE_W;
  localparam int LINE_ID0 = MT_ENTRIES - LINE_ENTRIES;

  if (DRAM_TAGS) begin : g_line

    logic [LINE_ID_W-1:0] ret_id;

    assign ret_id       = i_blk_ret.id;
    assign o_inst_maint = i_line_maint_flag[ret_id];
    assign o_inst_set   = i_line_target[ret_id];
    assign o_line_ok    = i_act_line_holds && !i_line_own_hit;
    assign o_rd_maint   = i_line_maint_flag[LINE_ID_W'(i_line_rd_id-MT_W'(LINE_ID0))];

    // home of a set's tag block, as the data side addresses it
    function automatic near_addr_t home_near(input logic [SET_W_MAX-1:0] set);
      home_t      home;
      near_addr_t near;
      home      = home_of(set, 1'(SLICE_ID), SET_W);
      near.ch   = home.chan[0];
      near.bank = home.bank;
      near.row  = home.row;
      near.col  = home.col;
      return near;
    endfunction

    // Install
    // An entry in a word that the data side could not correct is written
    // with two check bits inverted, so its first lookup finds a double error.
    always_comb begin
      o_slot         = '0;
      o_slot.op      = i_line_op;
      o_slot.new_set = i_line_rd_new_set;
      o_slot.plru    = i_blk_ret.ue[1] ? '0 : i_blk_ret_data[BLOCK_PLRU_LSB+:PLRU_W];
      o_slot.dirty   = i_blk_ret.ce;
      o_slot.next    = i_line_next_flag[ret_id];
      for (int w = 0; w < NUM_WAYS; w++) begin
        o_inst_word[w] = i_blk_ret_data[BLOCK_ENTRY_STRIDE*w+:RAM_W];
        if (i_blk_ret.ue[2*w] || i_blk_ret.ue[2*w+1]) begin
          o_inst_word[w][DATA_BITS+:CHECK_W] = o_inst_word[w][DATA_BITS+:CHECK_W] ^ POISON_CHECK;
        end
      end
    end

    // Line state
    logic        state_wr_valid_r;
    line_state_t state_wr_r;
    line_state_t install_state;

    always_comb begin
      install_state        = '0;
      install_state.valid  = 1'b1;
      install_state.dirty  = i_s2_slot.dirty;
      install_state.next   = i_s2_slot.next;
      install_state.tag    = line_tag_of(i_s2.set, SET_W, LINE_W);
      install_state.parity = ^install_state.tag;
    end

    bdz_tag_line #(
        .LINES(LINES)
    ) u_line (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_init_valid(i_init_busy),
        .i_init_line (i_init_set[LINE_W-1:0]),
        .i_rd_valid  (i_rd_valid),
        .i_rd_line   (i_rd_set[LINE_W-1:0]),
        .i_s2_valid  (i_s2_valid),
        .i_s2_line   (i_s2.set[LINE_W-1:0]),
        .i_s2_tag    (line_tag_of(i_s2.set, SET_W, LINE_W)),
        .o_state     (o_line_state),
        .o_holds     (o_line_holds),
        .i_wr_valid  (state_wr_valid_r),
        .i_wr_line   (i_effect_lk.set[LINE_W-1:0]),
        .i_wr_state  (state_wr_r)
    );

    // Block read-out
    // The read slot takes the line as the lookups see it. An entry with a
    // double error, a gated way and way 3 of a reserved set go out as invalid
    // entries of the old set.
    logic [   NUM_WAYS-1:0][BLOCK_ENTRY_MAX-1:0] block_entries;
    logic [SECTOR_BITS-1:0]                      block;

    assign block = block_pack(block_entries, i_plru_bits, RAM_W);

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_block
      logic [DATA_BITS-1:0] data;
      logic [  CHECK_W-1:0] check;

      always_comb begin
        data = {i_view[w].tag[TAG_W-1:0], i_view[w].valid, i_view[w].present, i_view[w].dirty};
        if (!i_en[w] || i_ue[w]) begin
          data = '0;
          data[DATA_BITS-1-:LTAG_W] = i_act_line_set[SET_W-1:LINE_W];
        end
      end

      bdz_secded_enc #(
          .DATA_W(DATA_BITS)
      ) u_enc (
          .i_data (data),
          .o_check(check)
      );

      assign block_entries[w] = BLOCK_ENTRY_MAX'({check, data});
    end

    // Effects
    logic                          alloc_valid_r;
    line_alloc_t                   alloc_r;
    logic                          dirty_valid_r;
    logic        [       MT_W-1:0] dirty_id_r;
    logic                          rd_done_r;
    logic                          inst_done_r;
    logic                          fetch_valid_r;
    blk_fetch_t                    fetch_r;
    logic        [SECTOR_BITS-1:0] block_r;
    logic                          host_alloc_r;
    logic        [       SB_W-1:0] alloc_sb_r;
    logic                          use_r;
    logic                          waste_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        alloc_valid_r    <= 1'b0;
        state_wr_valid_r <= 1'b0;
        dirty_valid_r    <= 1'b0;
        rd_done_r        <= 1'b0;
        inst_done_r      <= 1'b0;
        fetch_valid_r    <= 1'b0;
        host_alloc_r     <= 1'b0;
        use_r            <= 1'b0;
        waste_r          <= 1'b0;
      end else begin
        alloc_valid_r <= i_s2_valid && i_act_line_alloc_valid;
        state_wr_valid_r <= i_s2_valid && (i_act_line_wr_valid || i_install);
        dirty_valid_r <= i_s2_valid && i_act_tag_wr_valid && i_line_own_hit && (i_s2.kind != LK_LINE);
        rd_done_r <= i_s2_valid && i_line_read;
        inst_done_r <= i_s2_valid && i_install;
        fetch_valid_r <= i_s2_valid && i_line_read;
        host_alloc_r <= i_s2_valid && (i_s2.kind == LK_REQ) && (i_act_line_alloc_valid || i_act_line_use);
        use_r <= i_s2_valid && i_act_line_use;
        waste_r <= i_s2_valid && i_install && o_line_state.valid && o_line_state.next;
      end
    end

    always_ff @(posedge i_clk) begin
      alloc_r <= i_act_line_alloc;
      state_wr_r <= i_install ? install_state : i_act_line_wr_state;
      dirty_id_r <= i_line_own_id;
      fetch_r.id <= LINE_ID_W'(i_s2.rp_entry - MT_W'(LINE_ID0));
      fetch_r.wb <= !i_act_line_lost;
      fetch_r.old_home <= home_near(i_s2.set);
      fetch_r.new_home <= home_near(i_s2_slot.new_set);
      block_r <= block;
      alloc_sb_r <= i_s2.sb;
    end

    assign o_line_alloc_valid   = alloc_valid_r;
    assign o_line_alloc         = alloc_r;
    assign o_line_dirty_valid   = dirty_valid_r;
    assign o_line_dirty_id      = dirty_id_r;
    assign o_line_rd_done_valid = rd_done_r;
    assign o_line_rd_done_id    = i_effect_lk.rp_entry;
    assign o_line_inst_valid    = inst_done_r;
    assign o_line_inst_id       = i_effect_lk.rp_entry;
    assign o_blk_fetch_valid    = fetch_valid_r;
    assign o_blk_fetch          = fetch_r;
    assign o_blk_wb_data        = block_r;
    assign o_ln_alloc_valid     = host_alloc_r;
    assign o_ln_alloc_sb        = alloc_sb_r;
    assign o_ln_use             = use_r;
    assign o_ln_waste           = waste_r;
    assign o_home_wake_valid    = alloc_valid_r;
    assign o_home_wake_ch       = fetch_r.old_home.ch;
  end else begin : g_no_line
    assign o_inst_maint         = 1'b0;
    assign o_rd_maint           = 1'b0;
    assign o_line_holds         = 1'b1;
    assign o_inst_set           = '0;
    assign o_inst_word          = '0;
    assign o_slot               = '0;
    assign o_line_state         = '0;
    assign o_line_ok            = 1'b1;
    assign o_line_alloc_valid   = 1'b0;
    assign o_line_alloc         = '0;
    assign o_line_dirty_valid   = 1'b0;
    assign o_line_dirty_id      = '0;
    assign o_line_rd_done_valid = 1'b0;
    assign o_line_rd_done_id    = '0;
    assign o_line_inst_valid    = 1'b0;
    assign o_line_inst_id       = '0;
    assign o_blk_fetch_valid    = 1'b0;
    assign o_blk_fetch          = '0;
    assign o_blk_wb_data        = '0;
    assign o_ln_alloc_valid     = 1'b0;
    assign o_ln_alloc_sb        = '0;
    assign o_ln_use             = 1'b0;
    assign o_ln_waste           = 1'b0;
    assign o_home_wake_valid    = 1'b0;
    assign o_home_wake_ch       = 1'b0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (DRAM_TAGS) begin : g_line_checks
    a_fetch_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_s2_valid && i_line_read) |-> (i_s2.rp_entry >= MT_W'(LINE_ID0)));

    a_read_slot_line_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_s2_valid && i_line_read && !i_act_line_lost) |-> (i_act_line_set == i_s2.set));
  end
`endif

endmodule
