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

    // joins, pops and tails of the wait lists
    input logic [  LINES-1:0]             join_vec,
    input logic [  LINES-1:0]             pop_vec,
    input logic [ENTRIES-1:0][NODE_W-1:0] i_tail_all,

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
  // Order of each line list
  // ===========================================================================

  // Lookups that join after an install are appended at the tail, and they
  // stay listed until the pass ends, because only the waiters of the pass
  // are replayed in it. A waiter of the pass joined again while such a
  // lookup is listed must therefore leave the tail where it is.
  logic [LINES-1:0]             late_r;
  logic [LINES-1:0]             rejoin_vec;
  logic [LINES-1:0]             rejoin_late_q;
  logic [LINES-1:0][NODE_W-1:0] tail_q;

  assign rejoin_vec = join_vec & pop_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r        <= '0;
      rejoin_late_q <= '0;
    end else begin
      for (int b = 0; b < LINES; b++) begin
        if (installing[b]) late_r[b] <= 1'b0;
        else if (join_vec[b] && !pop_vec[b]) late_r[b] <= 1'b1;
        rejoin_late_q[b] <= rejoin_vec[b] && late_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LINES; b++) tail_q[b] <= i_tail_all[BASE+b];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic line_single;
  logic wait_kept;
  logic install_free;
  logic pass_ahead;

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

  // A waiter of a pass joined again never lands behind a lookup that joined
  // during the pass.
  always_comb begin
    pass_ahead = 1'b1;
    for (int b = 0; b < LINES; b++) begin
      if (rejoin_late_q[b] && (i_tail_all[BASE+b] != tail_q[b])) pass_ahead = 1'b0;
    end
  end

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  // The order check brings the wait store into the proof, which makes each
  // step several times slower, so it runs as a task of its own and to a
  // smaller depth.
  always_comb begin
    if (past_valid && i_rst_n) begin
`ifdef LINE_ORDER
      assert (pass_ahead);
`elsif LINE_SET_ORDER
`else
      assert (line_single);
      assert (wait_kept);
      assert (install_free);
`endif
    end
  end
`else
  a_mt_line_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_single);

  a_mt_line_wait_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_kept);

  a_mt_line_install_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_free);

  a_mt_line_pass_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_ahead);

  c_mt_line_left_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) left_wait != '0);

  c_mt_line_install :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) installing != '0);

  c_mt_line_rejoin_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (rejoin_vec & late_r) != '0);
`endif

endmodule
