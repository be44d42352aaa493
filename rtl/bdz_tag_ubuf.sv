// =============================================================================
// bdz_tag_ubuf.sv : tag way RAMs, update buffer and tag init
// =============================================================================

module bdz_tag_ubuf
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int NUM_SETS = 16384,
    localparam int SET_W = $clog2(NUM_SETS),
    localparam int TAG_W = 32 - SET_W,
    localparam int DATA_BITS = TAG_W + 1 + 2 * SECTORS,
    localparam int RAM_W = DATA_BITS + CHECK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // read in the RAM stage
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

    // write from the action stage
    input logic                       i_wr_valid,
    input logic       [SET_W_MAX-1:0] i_wr_set,
    input logic       [    WAY_W-1:0] i_wr_way,
    input tag_entry_t                 i_wr_entry,

    output logic                 o_stall,
    output logic                 o_stall_nxt,
    output logic                 o_init_busy,
    output logic [SET_W_MAX-1:0] o_init_set,
    output logic                 o_init_done,

    // error injection on the next drained write
    input logic i_inj_valid,
    input logic i_inj_double
);

  localparam int UB_IDX_W = $clog2(UB_DEPTH);

  // ===========================================================================
  // Tag init
  // ===========================================================================

  logic             init_r;
  logic             init_done_r;
  logic [SET_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (init_r) begin
      init_set_r <= init_set_r + SET_W'(1);
      if (init_set_r == SET_W'(NUM_SETS - 1)) begin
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

  logic       [UB_DEPTH-1:0]                ub_valid_r;
  logic       [UB_DEPTH-1:0][SET_W_MAX-1:0] ub_set_r;
  logic       [UB_DEPTH-1:0][    WAY_W-1:0] ub_way_r;
  tag_entry_t [UB_DEPTH-1:0]                ub_entry_r;
  logic       [UB_DEPTH-1:0][ UB_AGE_W-1:0] ub_age_r;

  logic                                     wr_match;
  logic       [UB_IDX_W-1:0]                wr_match_idx;
  logic                                     wr_free;
  logic       [UB_IDX_W-1:0]                wr_free_idx;
  logic                                     drain;
  logic       [UB_IDX_W-1:0]                drain_idx;
  logic                                     drain_ok_r;
  logic       [UB_DEPTH-1:0]                drain_left;
  logic       [UB_DEPTH-1:0]                oldest;
  logic       [UB_DEPTH-1:0]                aged;
  logic       [UB_DEPTH-1:0]                left_count;
  logic       [UB_DEPTH-1:0]                valid_nxt;
  logic       [UB_DEPTH-1:0][ UB_AGE_W-1:0] age_nxt;

  // coalesce by (set, way), else take a free slot
  always_comb begin
    wr_match     = 1'b0;
    wr_match_idx = '0;
    wr_free      = 1'b0;
    wr_free_idx  = '0;
    for (int i = UB_DEPTH - 1; i >= 0; i--) begin
      if (ub_valid_r[i] && (ub_set_r[i] == i_wr_set) && (ub_way_r[i] == i_wr_way)) begin
        wr_match     = 1'b1;
        wr_match_idx = UB_IDX_W'(i);
      end
      if (!ub_valid_r[i]) begin
        wr_free     = 1'b1;
        wr_free_idx = UB_IDX_W'(i);
      end
    end
  end

  // The oldest entry is chosen a cycle ahead, among the entries that this
  // cycle does not drain, which keeps the age compare off the RAM address.
  // An entry written this cycle is left for the next choice.
  assign drain = !init_r && !i_rd_valid && drain_ok_r;

  always_comb begin
    drain_left = ub_valid_r;
    if (drain) drain_left[drain_idx] = 1'b0;
    for (int i = 0; i < UB_DEPTH; i++) begin
      oldest[i] = drain_left[i];
      for (int j = 0; j < UB_DEPTH; j++) begin
        if ((j != i) && drain_left[j]) begin
          if ((ub_age_r[j] > ub_age_r[i]) || ((ub_age_r[j] == ub_age_r[i]) && (j < i))) begin
            oldest[i] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_ok_r <= 1'b0;
      drain_idx  <= '0;
    end else begin
      drain_ok_r <= oldest != '0;
      for (int i = 0; i < UB_DEPTH; i++) begin
        if (oldest[i]) drain_idx <= UB_IDX_W'(i);
      end
    end
  end

  // A write that lands on the entry being drained keeps it, because the RAM
  // only receives the older contents.
  always_comb begin
    valid_nxt = ub_valid_r;
    age_nxt   = ub_age_r;
    for (int i = 0; i < UB_DEPTH; i++) begin
      if (ub_valid_r[i] && (ub_age_r[i] != '1)) age_nxt[i] = ub_age_r[i] + UB_AGE_W'(1);
    end
    if (drain) valid_nxt[drain_idx] = 1'b0;
    if (i_wr_valid) begin
      if (wr_match) begin
        valid_nxt[wr_match_idx] = 1'b1;
      end else begin
        valid_nxt[wr_free_idx] = 1'b1;
        age_nxt[wr_free_idx]   = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ub_valid_r <= '0;
      ub_age_r   <= '0;
    end else begin
      ub_valid_r <= valid_nxt;
      ub_age_r   <= age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      if (wr_match) begin
        ub_entry_r[wr_match_idx] <= i_wr_entry;
      end else begin
        ub_entry_r[wr_free_idx] <= i_wr_entry;
        ub_set_r[wr_free_idx]   <= i_wr_set;
        ub_way_r[wr_free_idx]   <= i_wr_way;
      end
    end
  end

  // Stall the arbitration stage so that a drain slot comes in time. The
  // late write only adds one, and a write that coalesces is counted as new.
  always_comb begin
    left_count = UB_DEPTH'($countones(drain_left));
    for (int i = 0; i < UB_DEPTH; i++) begin
      aged[i] = ub_valid_r[i] && (int'(ub_age_r[i]) >= UB_AGE_LIMIT - 1);
    end
    o_stall_nxt = (int'(left_count) >= UB_DEPTH - 2) || (aged != '0)
        || (i_wr_valid && (int'(left_count) == UB_DEPTH - 3));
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
      if (ub_valid_r[i] && (ub_set_r[i] == i_q_set)) begin
        o_fwd_hit[ub_way_r[i]]   = 1'b1;
        o_fwd_entry[ub_way_r[i]] = ub_entry_r[i];
      end
    end
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================

  logic inj_armed_r;
  logic inj_double_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r  <= 1'b0;
      inj_double_r <= 1'b0;
    end else if (i_inj_valid) begin
      inj_armed_r  <= 1'b1;
      inj_double_r <= i_inj_double;
    end else if (drain) begin
      inj_armed_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  tag_entry_t                 drain_entry;
  logic       [DATA_BITS-1:0] drain_data;
  logic       [  CHECK_W-1:0] drain_check;
  logic       [    RAM_W-1:0] drain_word;
  logic       [  CHECK_W-1:0] init_check;
  logic       [    RAM_W-1:0] init_word;

  assign drain_entry = ub_entry_r[drain_idx];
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

  always_comb begin
    drain_word = {drain_check, drain_data};
    if (inj_armed_r) begin
      drain_word[0] = ~drain_word[0];
      if (inj_double_r) drain_word[1] = ~drain_word[1];
    end
    init_word = {init_check, DATA_BITS'(0)};
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic             ram_en;
    logic             ram_we;
    logic [SET_W-1:0] ram_addr;
    logic [RAM_W-1:0] ram_wdata;

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = i_rd_set[SET_W-1:0];
      ram_wdata = drain_word;
      if (init_r) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_set_r;
        ram_wdata = init_word;
      end else if (i_rd_valid) begin
        ram_en = i_rd_en[w];
      end else if (drain && (ub_way_r[drain_idx] == WAY_W'(w))) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = ub_set_r[drain_idx][SET_W-1:0];
      end
    end

    bdz_ram_1p #(
        .DEPTH(NUM_SETS),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (wr_match || wr_free));

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !(i_wr_valid || i_rd_valid));

  a_unique_set_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ub_pairs_unique());

  function automatic logic ub_pairs_unique();
    for (int i = 0; i < UB_DEPTH; i++) begin
      for (int j = i + 1; j < UB_DEPTH; j++) begin
        if (ub_valid_r[i] && ub_valid_r[j] && (ub_set_r[i] == ub_set_r[j])
            && (ub_way_r[i] == ub_way_r[j]))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
