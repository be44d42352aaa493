// =============================================================================
// bdz_chan_rdata.sv : channel read return buffer and credits
// =============================================================================

module bdz_chan_rdata
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RD issued this cycle
    input logic                 i_issue,
    input logic [CH_RTAG_W-1:0] i_issue_rtag,

    // read data pins
    input logic                    i_dram_rvalid,
    input logic [      DATA_W-1:0] i_dram_rdata,
    input logic [BEAT_CHECK_W-1:0] i_dram_rcheck,

    // read beats to the slice
    output logic  o_rsp_valid,
    input  logic  i_rsp_ready,
    output crsp_t o_rsp,

    // room and activity
    output logic o_credit_ok,
    output logic o_busy,
    output logic o_pending
);

  localparam int INFLIGHT_W = CREDIT_W + 1;
  localparam int COUNT_W = $clog2(RSP_BEATS + 1);
  localparam int TAG_COUNT_W = $clog2(RSP_READS + 1);

  // ===========================================================================
  // Beat and tag buffers
  // ===========================================================================

  logic [      DATA_W-1:0] data_head;
  logic                    beat_full;
  logic                    beat_empty;
  logic [     COUNT_W-1:0] beat_count;
  logic [BEAT_CHECK_W-1:0] check_head;
  logic                    check_full;
  logic                    check_empty;
  logic [     COUNT_W-1:0] check_count;
  logic [   CH_RTAG_W-1:0] tag_head;
  logic                    tag_full;
  logic                    tag_empty;
  logic [ TAG_COUNT_W-1:0] tag_count;
  logic                    pop;
  logic                    pop_last;
  logic                    out_second_r;

  assign pop      = o_rsp_valid && i_rsp_ready;
  assign pop_last = pop && out_second_r;

  // Beats are written straight from the pins; the credit check at RD issue
  // keeps room for both. Check bits sit in a buffer of their own so that
  // neither array grows past the flop limit.
  bdz_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(RSP_BEATS)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_dram_rvalid),
      .i_data (i_dram_rdata),
      .o_full (beat_full),
      .i_pop  (pop),
      .o_data (data_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  bdz_fifo #(
      .WIDTH(BEAT_CHECK_W),
      .DEPTH(RSP_BEATS)
  ) u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_dram_rvalid),
      .i_data (i_dram_rcheck),
      .o_full (check_full),
      .i_pop  (pop),
      .o_data (check_head),
      .o_empty(check_empty),
      .o_count(check_count)
  );

  // Tags of the reads in flight. The entry at the write pointer is free
  // unless the buffer is full and keeps its head, so it is written every
  // cycle and the RD decision of the pick only moves the pointer.
  localparam int TAG_W = $clog2(RSP_READS);

  logic [  CH_RTAG_W-1:0] tags_r      [RSP_READS];
  logic [      TAG_W-1:0] tag_wr_r;
  logic [      TAG_W-1:0] tag_rd_r;
  logic [TAG_COUNT_W-1:0] tag_count_r;

  // The counts of tags, credits and reads in flight are kept without the RD
  // of the last cycle, which is added back from a flop. The RD decision
  // comes late from the pick, so it then reaches only the tag pointer.
  logic                   issue_r;
  logic [      TAG_W-1:0] tag_wr_next;

  assign tag_wr_next = tag_wr_r + TAG_W'(1);

  assign tag_count = tag_count_r + TAG_COUNT_W'(issue_r);
  assign tag_full = tag_count == TAG_COUNT_W'(RSP_READS);
  assign tag_empty = tag_count == '0;
  assign tag_head = tags_r[tag_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r     <= 1'b0;
      tag_wr_r    <= '0;
      tag_rd_r    <= '0;
      tag_count_r <= '0;
    end else begin
      issue_r     <= i_issue;
      tag_wr_r    <= i_issue ? tag_wr_next : tag_wr_r;
      tag_rd_r    <= tag_rd_r + TAG_W'(pop_last);
      tag_count_r <= tag_count - TAG_COUNT_W'(pop_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tag_full || pop_last) tags_r[tag_wr_r] <= i_issue_rtag;
  end

  assign o_rsp_valid = !beat_empty;

  always_comb begin
    o_rsp       = '0;
    o_rsp.rtag  = tag_head;
    o_rsp.beat  = out_second_r;
    o_rsp.check = check_head;
    o_rsp.data  = data_head;
  end

  // ===========================================================================
  // Credits and reads in flight
  // ===========================================================================

  logic [  CREDIT_W-1:0] credit_r;
  logic [  CREDIT_W-1:0] credit;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [INFLIGHT_W-1:0] inflight;
  logic                  read_done;
  logic                  in_second_r;

  assign read_done = i_dram_rvalid && in_second_r;
  assign credit    = credit_r - CREDIT_W'(issue_r);
  assign inflight  = inflight_r + INFLIGHT_W'(issue_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r     <= CREDIT_W'(RSP_READS);
      inflight_r   <= '0;
      in_second_r  <= 1'b0;
      out_second_r <= 1'b0;
    end else begin
      credit_r   <= credit + CREDIT_W'(pop_last);
      inflight_r <= inflight - INFLIGHT_W'(read_done);

      if (i_dram_rvalid) begin
        in_second_r <= !in_second_r;
      end
      if (pop) begin
        out_second_r <= !out_second_r;
      end
    end
  end

  assign o_credit_ok = (credit != '0);
  assign o_busy      = (inflight != '0);
  assign o_pending   = !beat_empty || !tag_empty;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_issue_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_credit_ok);

  a_no_beat_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dram_rvalid |-> !beat_full);

  a_no_tag_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !tag_full);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dram_rvalid |-> (inflight != '0));

  a_credit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit) <= RSP_READS);

  a_credits_cover_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credit) + int'(tag_count) == RSP_READS);

  a_beats_fit_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(beat_count) <= 2 * int'(tag_count));

  a_check_beside_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (check_count == beat_count) && (check_empty == beat_empty) && (check_full == beat_full));

  a_rsp_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !tag_empty);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && $stable(
      o_rsp
  )));
`endif

endmodule
