// =============================================================================
// bdz_tag_ubuf.sv : tag way RAMs, update buffer and tag init
// =============================================================================

module bdz_tag_ubuf
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS,
    localparam int LINES = DRAM_TAGS ? TAG_CACHE_SETS : NUM_SETS,
    localparam int LINE_W = $clog2(LINES),
    localparam int TAG_W = 32 - LINE_W,
    localparam int DATA_BITS = TAG_W + 1 + 2 * SECTORS,
    localparam int RAM_W = DATA_BITS + CHECK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // read in the arbitration stage
    input  logic                            i_rd_valid,
    // sets are carried at the widest size
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SET_W_MAX-1:0]            i_rd_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ NUM_WAYS-1:0]            i_rd_en,
    output logic [ NUM_WAYS-1:0][RAM_W-1:0] o_rdata,

    // forwarding into the compare stage
    input  logic       [SET_W_MAX-1:0] i_q_set,
    output logic       [ NUM_WAYS-1:0] o_fwd_hit,
    output tag_entry_t [ NUM_WAYS-1:0] o_fwd_entry,

    // write from the effects stage
    input logic                       i_wr_valid,
    input logic       [SET_W_MAX-1:0] i_wr_set,
    input logic       [    WAY_W-1:0] i_wr_way,
    input tag_entry_t                 i_wr_entry,
    input logic                       i_wr_init,
    input logic                       i_wr_maint,

    // a maintenance turn left empty for a drain
    input logic i_maint_drain,

    // line install, written into every powered way in place of a read
    input logic                            i_inst_valid,
    input logic [SET_W_MAX-1:0]            i_inst_set,
    input logic [ NUM_WAYS-1:0]            i_inst_en,
    input logic [ NUM_WAYS-1:0][RAM_W-1:0] i_inst_word,

    output logic                 o_stall,
    output logic                 o_stall_nxt,
    output logic                 o_maint_drain,
    output logic                 o_init_busy,
    output logic [SET_W_MAX-1:0] o_init_set,
    output logic                 o_init_done,

    // error injection on the next drained write while armed
    input  logic i_inj_arm,
    input  logic i_inj_double,
    output logic o_inj_done
);

  localparam int UB_IDX_W = $clog2(UB_DEPTH);
  localparam logic [SET_W_MAX-1:0] KEY_MASK = DRAM_TAGS ? SET_W_MAX'(LINES - 1) : '1;
  localparam int UB_COUNT_W = $clog2(UB_DEPTH + 1);
  localparam int TAG_LSB = 2 * SECTORS + 1;

  // Entries are kept by line, which is the set in a build without DRAM tags.
  function automatic logic [SET_W_MAX-1:0] key(input logic [SET_W_MAX-1:0] set);
    return set & KEY_MASK;
  endfunction

  // ===========================================================================
  // Tag init
  // ===========================================================================

  logic              init_r;
  logic              init_done_r;
  logic [LINE_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (init_r) begin
      init_set_r <= init_set_r + LINE_W'(1);
      if (init_set_r == LINE_W'(LINES - 1)) begin
        init_r      <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_busy = init_r;
  assign o_init_set  = SET_W_MAX'(init_set_r);
  assign o_init_done = init_done_r;

  // ===========================================================================
  // Update buffer
  // ===========================================================================

  logic       [  UB_DEPTH-1:0]                ub_valid_r;
  logic       [  UB_DEPTH-1:0]                ub_dead_r;
  logic       [  UB_DEPTH-1:0]                ub_live;
  logic       [  UB_DEPTH-1:0]                inst_kill;
  logic       [  UB_DEPTH-1:0][SET_W_MAX-1:0] ub_set_r;
  logic       [  UB_DEPTH-1:0][    WAY_W-1:0] ub_way_r;
  tag_entry_t [  UB_DEPTH-1:0]                ub_entry_r;
  logic       [  UB_DEPTH-1:0]                ub_init_r;
  logic       [  UB_IDX_W-1:0]                head_r;
  logic       [  UB_IDX_W-1:0]                tail_r;
  logic       [UB_COUNT_W-1:0]                count_r;

  logic                                       wr_match;
  logic       [  UB_IDX_W-1:0]                wr_match_idx;
  logic                                       wr_new;
  logic                                       drain;
  logic                                       drain_keep;
  logic                                       pop;
  logic       [  UB_IDX_W-1:0]                head_nxt;
  logic       [UB_COUNT_W-1:0]                count_nxt;
  logic                                       drain_ok_r;
  logic       [ SET_W_MAX-1:0]                drain_set_r;
  logic       [     WAY_W-1:0]                drain_way_r;
  logic       [  UB_DEPTH-1:0][ UB_AGE_W-1:0] ub_age_r;

  // An install drops every entry of its line. A dropped entry keeps its
  // place until it reaches the head, where it leaves without a RAM write.
  always_comb begin
    for (int i = 0; i < UB_DEPTH; i++) begin
      inst_kill[i] = DRAM_TAGS && i_inst_valid && (ub_set_r[i] == key(i_inst_set));
      ub_live[i]   = ub_valid_r[i] && !ub_dead_r[i];
    end
  end

  // merge by (set, way), else append at the tail
  always_comb begin
    wr_match     = 1'b0;
    wr_match_idx = '0;
    for (int i = 0; i < UB_DEPTH; i++) begin
      if (ub_live[i] && (ub_set_r[i] == key(i_wr_set)) && (ub_way_r[i] == i_wr_way)) begin
        wr_match     = 1'b1;
        wr_match_idx = UB_IDX_W'(i);
      end
    end
    wr_new = i_wr_valid && !wr_match;
  end

  // The head drains in a cycle without a read. A write that merges into it in
  // the same cycle keeps it, because the RAM only receives the older contents.
  assign drain      = !init_r && !i_rd_valid && !i_inst_valid && drain_ok_r;
  assign drain_keep = i_wr_valid && wr_match && (wr_match_idx == head_r);
  assign pop        = drain && !drain_keep;
  assign head_nxt   = head_r + UB_IDX_W'(pop);
  assign count_nxt  = count_r + UB_COUNT_W'(wr_new) - UB_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ub_valid_r <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
      if (pop) ub_valid_r[head_r] <= 1'b0;
      if (wr_new) begin
        ub_valid_r[tail_r] <= 1'b1;
        tail_r             <= tail_r + UB_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ub_dead_r <= '0;
    end else begin
      ub_dead_r <= ub_dead_r | (inst_kill & ub_valid_r);
      if (wr_new) ub_dead_r[tail_r] <= 1'b0;
    end
  end

  // ages count from the write that took the entry and saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ub_age_r <= '0;
    end else begin
      for (int i = 0; i < UB_DEPTH; i++) begin
        if (ub_valid_r[i] && (ub_age_r[i] != '1)) ub_age_r[i] <= ub_age_r[i] + UB_AGE_W'(1);
      end
      if (wr_new) ub_age_r[tail_r] <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      if (wr_match) begin
        ub_entry_r[wr_match_idx] <= i_wr_entry;
        ub_init_r[wr_match_idx]  <= i_wr_init;
      end else begin
        ub_entry_r[tail_r] <= i_wr_entry;
        ub_init_r[tail_r]  <= i_wr_init;
        ub_set_r[tail_r]   <= key(i_wr_set);
        ub_way_r[tail_r]   <= i_wr_way;
      end
    end
  end

  // The next head's address is loaded a cycle ahead, so only registers reach
  // the RAM address. An entry appended this cycle waits for the next load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_ok_r <= 1'b0;
    end else begin
      drain_ok_r <= (count_r - UB_COUNT_W'(pop)) != '0;
    end
  end

  logic drain_dead_r;

  always_ff @(posedge i_clk) begin
    drain_set_r  <= ub_set_r[head_nxt];
    drain_way_r  <= ub_way_r[head_nxt];
    drain_dead_r <= DRAM_TAGS && (ub_dead_r[head_nxt] || inst_kill[head_nxt]);
  end

  // Every entry that a maintenance write takes owes one drain, given by a
  // maintenance turn. Drains in other cycles are owed to host lookups and
  // leave the count alone. A turn whose head is kept by a merging write has
  // paid nothing, so the count drops only when the head leaves. The count is
  // held to the entries left, so entries that drained in idle cycles are not
  // owed again.
  logic [UB_COUNT_W-1:0] maint_owed_r;
  logic [UB_COUNT_W-1:0] maint_owed_sum;
  logic [UB_COUNT_W-1:0] maint_owed_nxt;

  always_comb begin
    maint_owed_sum = maint_owed_r + UB_COUNT_W'(wr_new && i_wr_maint)
        - UB_COUNT_W'(i_maint_drain && pop);
    maint_owed_nxt = (maint_owed_sum > count_nxt) ? count_nxt : maint_owed_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) maint_owed_r <= '0;
    else maint_owed_r <= maint_owed_nxt;
  end

  assign o_maint_drain = (maint_owed_r != '0) && drain_ok_r && !init_r;

  // S0 closes while fewer entries are free than lookups that can still write.
  // It also closes for one cycle when the head has waited its limit, so an
  // entry reaches the RAM in bounded time under full lookup traffic.
  always_comb begin
    o_stall_nxt = ((UB_DEPTH - int'(count_nxt)) < UB_STALL_FREE)
        || (ub_valid_r[head_nxt] && (int'(ub_age_r[head_nxt]) >= UB_AGE_LIMIT - 1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_stall <= 1'b0;
    else o_stall <= o_stall_nxt;
  end

  // forwarding for the compare stage
  always_comb begin
    o_fwd_hit   = '0;
    o_fwd_entry = '0;
    for (int i = 0; i < UB_DEPTH; i++) begin
      if (ub_live[i] && (ub_set_r[i] == key(i_q_set))) begin
        o_fwd_hit[ub_way_r[i]]   = 1'b1;
        o_fwd_entry[ub_way_r[i]] = ub_entry_r[i];
      end
    end
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================

  // The arm level is taken into a flop near the RAMs. The registers drop the
  // level one cycle after the corrupted write is reported, so the flop is
  // cleared by that write itself to avoid corrupting the next one too.
  // Tag init writes, at reset and for a way grow, are never corrupted.
  logic inj_armed_r;
  logic inj_double_r;
  logic drain_init_r;
  logic inj_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r  <= 1'b0;
      inj_double_r <= 1'b0;
    end else begin
      inj_armed_r  <= i_inj_arm && !o_inj_done;
      inj_double_r <= i_inj_double;
    end
  end

  assign inj_apply  = inj_armed_r && !drain_init_r;
  assign o_inj_done = drain && inj_apply;

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  tag_entry_t                 drain_entry;
  logic       [DATA_BITS-1:0] drain_data;
  logic       [  CHECK_W-1:0] drain_check;
  logic       [    RAM_W-1:0] drain_word;
  logic       [    RAM_W-1:0] drain_word_r;
  logic       [  CHECK_W-1:0] init_check;
  logic       [    RAM_W-1:0] init_word;

  // The next head's word is encoded a cycle ahead, with a write that merges
  // into that entry in the same cycle taken in, so only registers reach the
  // RAM data pins.
  assign drain_entry = (i_wr_valid && wr_match && (wr_match_idx == head_nxt))
      ? i_wr_entry : ub_entry_r[head_nxt];
  assign drain_data = {
    drain_entry.tag[TAG_W-1:0], drain_entry.valid, drain_entry.present, drain_entry.dirty
  };

  bdz_secded_enc #(
      .DATA_W(DATA_BITS)
  ) u_enc (
      .i_data (drain_data),
      .o_check(drain_check)
  );

  bdz_secded_enc #(
      .DATA_W(DATA_BITS)
  ) u_enc_init (
      .i_data ('0),
      .o_check(init_check)
  );

  always_ff @(posedge i_clk) begin
    drain_word_r <= {drain_check, drain_data};
    drain_init_r <= (i_wr_valid && wr_match && (wr_match_idx == head_nxt))
        ? i_wr_init : ub_init_r[head_nxt];
  end

  always_comb begin
    drain_word = drain_word_r;
    if (inj_apply) begin
      drain_word[TAG_LSB] = ~drain_word[TAG_LSB];
      if (inj_double_r) drain_word[TAG_LSB+1] = ~drain_word[TAG_LSB+1];
    end
    init_word = {init_check, DATA_BITS'(0)};
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic              ram_en;
    logic              ram_we;
    logic [LINE_W-1:0] ram_addr;
    logic [ RAM_W-1:0] ram_wdata;
    logic [LINE_W-1:0] idle_addr;
    logic              idle_en;

    // The read of the arbitration stage is the late select, so the address
    // of init and drain is chosen from registers ahead of it. Lookups never
    // run during init. An install takes the port of its cycle whole.
    always_comb begin
      ram_wdata = init_r ? init_word : drain_word;
      idle_addr = init_r ? init_set_r : drain_set_r[LINE_W-1:0];
      idle_en   = init_r || (drain_ok_r && !drain_dead_r && (drain_way_r == WAY_W'(w)));
      ram_addr  = i_rd_valid ? i_rd_set[LINE_W-1:0] : idle_addr;
      ram_en    = i_rd_valid ? i_rd_en[w] : idle_en;
      ram_we    = !i_rd_valid && idle_en;
      if (DRAM_TAGS && i_inst_valid) begin
        ram_wdata = i_inst_word[w];
        ram_addr  = i_inst_set[LINE_W-1:0];
        ram_en    = i_inst_en[w];
        ram_we    = 1'b1;
      end
    end

    bdz_ram_1p #(
        .DEPTH(LINES),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(o_rdata[w])
    );

`ifndef SYNTHESIS
    a_gated_not_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rd_valid && !init_r && !i_rd_en[w]) |-> !ram_en);
`endif
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> (wr_match || (int'(count_r) < UB_DEPTH)));

  a_maint_drain_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_drain |-> (drain && (maint_owed_r != '0)));

  a_maint_owed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_owed_r <= count_r);

  // the owed count drops only when an entry leaves the buffer
  a_maint_owed_paid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (maint_owed_nxt < maint_owed_r) |-> pop);

  a_maint_owed_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_drain && drain_keep |-> (maint_owed_nxt >= maint_owed_r));

  a_count_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) == $countones(ub_valid_r));

  a_drain_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain |-> (drain_word_r[DATA_BITS-1:0] == {ub_entry_r[head_r].tag[TAG_W-1:0],
                 ub_entry_r[head_r].valid, ub_entry_r[head_r].present, ub_entry_r[head_r].dirty}));

  a_drain_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain |-> (ub_valid_r[head_r] && (ub_set_r[head_r] == drain_set_r)
                 && (ub_way_r[head_r] == drain_way_r)));

  a_drain_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain && !drain_dead_r |-> !ub_dead_r[head_r]);

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !(i_wr_valid || i_rd_valid));

  a_unique_set_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ub_pairs_unique());

  // an install never meets a live entry of its line after the drop
  logic [SET_W_MAX-1:0] inst_set_r;

  always_ff @(posedge i_clk) inst_set_r <= key(i_inst_set);

  function automatic logic line_held(input logic [SET_W_MAX-1:0] line);
    for (int i = 0; i < UB_DEPTH; i++) begin
      if (ub_live[i] && (ub_set_r[i] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_install_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inst_valid |=> !line_held(inst_set_r));

  a_install_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inst_valid |-> !(i_rd_valid || init_r || (i_wr_valid && (key(
      i_wr_set
  ) == key(
      i_inst_set
  )))));

  function automatic logic ub_pairs_unique();
    for (int i = 0; i < UB_DEPTH; i++) begin
      for (int j = i + 1; j < UB_DEPTH; j++) begin
        if (ub_live[i] && ub_live[j] && (ub_set_r[i] == ub_set_r[j])
            && (ub_way_r[i] == ub_way_r[j]))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
