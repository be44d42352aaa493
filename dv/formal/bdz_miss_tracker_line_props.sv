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

    // joins, pops and heads of the line entries' lists
    input logic      [  LINES-1:0] join_vec,
    input logic      [ NODE_W-1:0] i_join_node,
    input logic      [  LINES-1:0] pop_vec,
    input logic      [ NODE_W-1:0] i_pop_node,
    input mt_state_t [ENTRIES-1:0] i_state,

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

  // The waiters listed at an install are counted as early, and the count
  // drops as the pass performs them. The first lookup that joins after the
  // install is recorded. Joins are appended, so that lookup is the oldest
  // late waiter, and it must not head the list while early waiters remain.
  localparam int COUNT_W = NODE_W + 1;

  logic [LINES-1:0][COUNT_W-1:0] listed_r;
  logic [LINES-1:0][COUNT_W-1:0] early_r;
  logic [LINES-1:0]              late_r;
  logic [LINES-1:0][ NODE_W-1:0] first_late_r;
  logic [LINES-1:0]              rejoin_vec;
  logic [LINES-1:0]              head_late;

  assign rejoin_vec = join_vec & pop_vec;

  always_comb begin
    for (int b = 0; b < LINES; b++) begin
      head_late[b] = late_r[b] && !i_state[BASE+b].list_empty
          && (i_state[BASE+b].head == first_late_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
      early_r  <= '0;
      late_r   <= '0;
    end else begin
      for (int b = 0; b < LINES; b++) begin
        listed_r[b] <= listed_r[b] + COUNT_W'(join_vec[b]) - COUNT_W'(pop_vec[b]);
        if (installing[b]) begin
          early_r[b] <= listed_r[b] + COUNT_W'(join_vec[b]);
          late_r[b]  <= 1'b0;
        end else if (join_vec[b] && !pop_vec[b] && !late_r[b]) begin
          late_r[b]       <= 1'b1;
          first_late_r[b] <= i_join_node;
        end else if (pop_vec[b] && !join_vec[b]) begin
          if (early_r[b] != '0) early_r[b] <= early_r[b] - COUNT_W'(1);
          if (i_pop_node == first_late_r[b]) late_r[b] <= 1'b0;
        end
      end
    end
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

  // A lookup that joined during a pass never heads the list while a waiter
  // of that pass is still listed.
  always_comb begin
    pass_ahead = 1'b1;
    for (int b = 0; b < LINES; b++) begin
      if (head_late[b] && (early_r[b] != '0)) pass_ahead = 1'b0;
    end
  end

`ifdef FORMAL
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) past_valid <= 1'b1;

  always_comb begin
    if (past_valid && i_rst_n) begin
      assert (line_single);
      assert (wait_kept);
      assert (install_free);
      assert (pass_ahead);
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
