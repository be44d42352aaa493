// =============================================================================
// bdz_tag_retry.sv : retry queue for lookups short of a resource
// =============================================================================

module bdz_tag_retry
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_push,
    input lookup_t i_push_lookup,

    // head into the arbitration stage, one retry in flight at a time
    output logic    o_head_valid,
    output lookup_t o_head,
    input  logic    i_issue,
    input  logic    i_retire,
    input  logic    i_retire_pop,

    // superblock match, asked in the compare stage and answered in the next
    input  logic [SB_W-1:0] i_match_sb,
    output logic            o_match,

    output logic o_empty,
    output logic o_empty_nxt,

    // maintenance park, issued again only in maintenance turns
    input  logic    i_park,
    output logic    o_park_valid,
    output lookup_t o_park_head,
    input  logic    i_park_issue,
    input  logic    i_park_retire,
    output logic    o_park_empty,
    output logic    o_has_maint
);

  localparam int IDX_W = $clog2(RETRY_DEPTH);
  localparam int COUNT_W = $clog2(RETRY_DEPTH + 1);

  lookup_t [RETRY_DEPTH-1:0] entry_r;
  logic    [      IDX_W-1:0] head_r;
  logic    [      IDX_W-1:0] tail_r;
  logic    [    COUNT_W-1:0] count_r;
  logic    [    COUNT_W-1:0] count_nxt;
  logic                      inflight_r;
  logic                      pop;

  assign pop = i_retire && i_retire_pop;

  always_comb begin
    count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      inflight_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      if (i_push) tail_r <= tail_r + IDX_W'(1);
      if (pop) head_r <= head_r + IDX_W'(1);
      if (i_issue) inflight_r <= 1'b1;
      else if (i_retire) inflight_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[tail_r]             <= i_push_lookup;
      entry_r[tail_r].from_replay <= 1'b0;
      entry_r[tail_r].from_retry  <= 1'b1;
    end
  end

  assign o_head_valid = (count_r != '0) && !inflight_r;
  assign o_head       = entry_r[head_r];
  assign o_empty      = (count_r == '0);
  assign o_empty_nxt  = (count_nxt == '0);

  // Younger lookups of a parked superblock queue behind it. The compare runs
  // a cycle early on the entries held then, and the one push of that cycle
  // is matched against its own lookup, which is the one just ahead.
  logic [RETRY_DEPTH-1:0] live;
  logic [RETRY_DEPTH-1:0] match_vec;
  logic [RETRY_DEPTH-1:0] match_vec_r;
  logic                   push_r;
  logic                   push_same_r;

  always_comb begin
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      live[i] = (IDX_W'(i - int'(head_r)) < count_r[IDX_W-1:0]) || (count_r == COUNT_W'(RETRY_DEPTH));
      match_vec[i] = live[i] && !entry_r[i].by_way && (entry_r[i].sb == i_match_sb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    match_vec_r <= match_vec;
    push_same_r <= !i_push_lookup.by_way && (i_push_lookup.sb == i_match_sb);
  end

  // an entry live in both cycles still holds the lookup it was compared with
  assign o_match = ((match_vec_r & live) != '0) || (push_r && push_same_r);

  // ===========================================================================
  // Maintenance park
  // ===========================================================================

  // Four places cover S0 to S3, because the maintenance unit's lookups are
  // taken only while the park is empty. Host lookups are not matched against
  // it, since a clean and an access to one superblock may go in either order.
  localparam int PARK_DEPTH = 4;
  localparam int PARK_IDX_W = $clog2(PARK_DEPTH);
  localparam int PARK_COUNT_W = $clog2(PARK_DEPTH + 1);

  lookup_t [  PARK_DEPTH-1:0] park_r;
  logic    [  PARK_IDX_W-1:0] park_head_r;
  logic    [  PARK_IDX_W-1:0] park_tail_r;
  logic    [PARK_COUNT_W-1:0] park_count_r;
  logic                       park_inflight_r;
  logic                       park_pop;

  assign park_pop = i_park_retire && i_retire_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_head_r     <= '0;
      park_tail_r     <= '0;
      park_count_r    <= '0;
      park_inflight_r <= 1'b0;
    end else begin
      park_count_r <= park_count_r + PARK_COUNT_W'(i_park) - PARK_COUNT_W'(park_pop);
      if (i_park) park_tail_r <= park_tail_r + PARK_IDX_W'(1);
      if (park_pop) park_head_r <= park_head_r + PARK_IDX_W'(1);
      if (i_park_issue) park_inflight_r <= 1'b1;
      else if (i_park_retire) park_inflight_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park) begin
      park_r[park_tail_r]             <= i_push_lookup;
      park_r[park_tail_r].from_replay <= 1'b0;
      park_r[park_tail_r].from_retry  <= 1'b1;
    end
  end

  assign o_park_valid = (park_count_r != '0) && !park_inflight_r;
  assign o_park_head  = park_r[park_head_r];
  assign o_park_empty = (park_count_r == '0);
  assign o_has_maint  = (park_count_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (int'(count_r) < RETRY_DEPTH));

  a_issue_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_head_valid);

  a_retire_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> inflight_r);

  // the park takes only maintenance lookups, and never more than it holds
  a_park_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park |-> (i_push_lookup.kind == LK_MAINT) && !i_push);

  a_park_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park |-> (int'(park_count_r) < PARK_DEPTH));

  a_park_issue_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_issue |-> o_park_valid);

  a_park_retire_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_retire |-> park_inflight_r);

  a_queue_no_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (i_push_lookup.kind != LK_MAINT));
`endif

endmodule
