// =============================================================================
// bdz_regs_counter_bank.sv : channel, slice and error event counters
// =============================================================================

module bdz_regs_counter_bank
  import bdz_pkg::*;
#(
    parameter int NUM_ERR_CNT = 6,
    parameter int ERR_INC_W   = 3,
    parameter int NUM_CH_CNT  = 9,
    parameter int NUM_SL_CNT  = 14,
    parameter bit DRAM_TAGS   = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // clear of the counter under address bits 7:2
    input logic [7:2] i_addr,
    input logic       i_clear_err,
    input logic       i_clear_ch,
    input logic       i_clear_sl,

    // events
    input logic         [ NUM_ERR_CNT-1:0][ERR_INC_W-1:0] i_err_inc,
    input chan_event_t  [NUM_CHANNELS-1:0]                i_chan_event,
    input slice_event_t [  NUM_SLICES-1:0]                i_slice_event,

    // counts
    output logic [ NUM_ERR_CNT-1:0][          31:0]       o_err_count,
    output logic [NUM_CHANNELS-1:0][NUM_CH_CNT-1:0][31:0] o_ch_count,
    output logic [  NUM_SLICES-1:0][NUM_SL_CNT-1:0][31:0] o_sl_count
);

  logic [       2:0] err_cnt_idx;
  logic [CHAN_W-1:0] ch_idx;
  logic [       3:0] ch_cnt_idx;
  logic [       1:0] sl_idx;
  logic [       3:0] sl_cnt_idx;

  assign err_cnt_idx = i_addr[4:2];
  assign ch_idx      = i_addr[7:6];
  assign ch_cnt_idx  = i_addr[5:2];
  assign sl_idx      = i_addr[7:6];
  assign sl_cnt_idx  = i_addr[5:2];

  // ===========================================================================
  // Counters
  // ===========================================================================

  chan_event_t  [NUM_CHANNELS-1:0] chan_event_r;
  slice_event_t [  NUM_SLICES-1:0] slice_event_r;

  // Events are counted a cycle after they occur, so the counters' adders
  // start from flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_event_r  <= '0;
      slice_event_r <= '0;
    end else begin
      chan_event_r  <= i_chan_event;
      slice_event_r <= i_slice_event;
    end
  end

  for (genvar k = 0; k < NUM_ERR_CNT; k++) begin : g_err_cnt
    bdz_regs_counter #(
        .INC_W(ERR_INC_W)
    ) u_count (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear_err && (err_cnt_idx == 3'(k))),
        .i_inc  (i_err_inc[k]),
        .o_count(o_err_count[k])
    );
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ch
    logic [NUM_CH_CNT-1:0] ch_inc;

    assign ch_inc = {
      chan_event_r[c].sr,
      chan_event_r[c].pd,
      chan_event_r[c].idle_up,
      chan_event_r[c].postpone,
      chan_event_r[c].refpb,
      chan_event_r[c].refab,
      chan_event_r[c].wr,
      chan_event_r[c].rd,
      chan_event_r[c].act
    };

    for (genvar k = 0; k < NUM_CH_CNT; k++) begin : g_cnt
      bdz_regs_counter #(
          .INC_W(1)
      ) u_count (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_clear_ch && (ch_idx == CHAN_W'(c)) && (ch_cnt_idx == 4'(k))),
          .i_inc  (ch_inc[k]),
          .o_count(o_ch_count[c][k])
      );
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_sl
    logic [NUM_SL_CNT-1:0][1:0] sl_inc;

    // Open-row hits are counted where the column command is issued. The
    // tag-cache counters stay at zero in a build without DRAM tags.
    assign sl_inc = {
      {1'b0, DRAM_TAGS && slice_event_r[s].line_next},
      {1'b0, DRAM_TAGS && slice_event_r[s].line_wb},
      {1'b0, DRAM_TAGS && slice_event_r[s].line_miss},
      {1'b0, DRAM_TAGS && slice_event_r[s].line_hit},
      {1'b0, slice_event_r[s].pf_throttled},
      {1'b0, slice_event_r[s].far_wr},
      {1'b0, slice_event_r[s].far_rd_prefetch},
      {1'b0, slice_event_r[s].far_rd_demand},
      {1'b0, slice_event_r[s].evict},
      {1'b0, slice_event_r[s].alloc},
      {1'b0, slice_event_r[s].miss},
      2'(chan_event_r[2*s].row_hit) + 2'(chan_event_r[2*s+1].row_hit),
      {1'b0, slice_event_r[s].hit},
      {1'b0, slice_event_r[s].lookup}
    };

    for (genvar k = 0; k < NUM_SL_CNT; k++) begin : g_cnt
      bdz_regs_counter #(
          .INC_W(2)
      ) u_count (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_clear_sl && (sl_idx == 2'(s)) && (sl_cnt_idx == 4'(k))),
          .i_inc  (sl_inc[k]),
          .o_count(o_sl_count[s][k])
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_block_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_clear_err, i_clear_ch, i_clear_sl}
  ));

  a_clear_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_clear_err || (int'(err_cnt_idx) < NUM_ERR_CNT)) &&
      (!i_clear_ch || (int'(ch_cnt_idx) < NUM_CH_CNT)) &&
      (!i_clear_sl || ((int'(sl_idx) < NUM_SLICES) && (int'(sl_cnt_idx) < NUM_SL_CNT))));
`endif

endmodule
