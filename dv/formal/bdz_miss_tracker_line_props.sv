// =============================================================================
// bdz_miss_tracker_line_props.sv : line owner properties of the miss tracker
// =============================================================================

module bdz_miss_tracker_line_props
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
#(
    parameter int ENTRIES = MT_ENTRIES,
    parameter int LINES   = LINE_ENTRIES,
    parameter int LINE_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // line entries, read from the tracker
    input logic [LINES-1:0]                valid_r,
    input logic [LINES-1:0][          1:0] step_r,
    input logic [LINES-1:0][   LINE_W-1:0] line_r,
    input logic [LINES-1:0]                old_valid_r,
    input logic [LINES-1:0][SET_W_MAX-1:0] old_set_r,

    // data entries
    input logic [ENTRIES-1:0]                i_data_valid,
    input logic [ENTRIES-1:0][SET_W_MAX-1:0] i_data_set,

    // installs
    input logic            i_inst_valid,
    input logic [MT_W-1:0] i_inst_id
);

  localparam int BASE = ENTRIES - LINES;
  localparam logic [1:0] STEP_WAIT_OLD = 2'd0;

  // ===========================================================================
  // Owners of each old set
  // ===========================================================================

  logic [LINES-1:0] old_owned;
  logic [LINES-1:0] old_owned_q;
  logic [LINES-1:0] waiting_q;
  logic [LINES-1:0] left_wait;
  logic [LINES-1:0] installing;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      old_owned[b] = 1'b0;
      for (int e = 0; e < BASE; e++) begin
        if (i_data_valid[e] && (i_data_set[e] == old_set_r[b])) old_owned[b] = 1'b1;
      end
      old_owned[b]  = old_owned[b] && old_valid_r[b];
      left_wait[b]  = waiting_q[b] && valid_r[b] && (step_r[b] != STEP_WAIT_OLD);
      installing[b] = i_inst_valid && (i_inst_id == MT_W'(BASE + b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_owned_q <= '0;
      waiting_q   <= '0;
    end else begin
      old_owned_q <= old_owned;
      for (int b = 0; b < LINES; b++) waiting_q[b] <= valid_r[b] && (step_r[b] == STEP_WAIT_OLD);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic line_single;
  logic wait_kept;
  logic install_free;

  always_comb begin
    line_single = 1'b1;
    for (int b = 0; b < LINES; b++) begin
      for (int c = b + 1; c < LINES; c++) begin
        if (valid_r[b] && valid_r[c] && (line_r[b] == line_r[c])) line_single = 1'b0;
      end
    end
  end

  // An entry that left WAIT_OLD at the last edge saw no owner of its old set
  // in the cycle before, and an install finds the old set unowned.
  assign wait_kept    = (left_wait & old_owned_q) == '0;
  assign install_free = (installing & old_owned) == '0;

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (line_single);
      assert (wait_kept);
      assert (install_free);
    end
  end
`else
  a_mt_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_single);

  a_mt_line_wait_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_kept);

  a_mt_line_install_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_free);

  c_mt_line_left_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) left_wait != '0);

  c_mt_line_install :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) installing != '0);
`endif

endmodule
