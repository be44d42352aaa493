// =============================================================================
// bdz_datapath.sv : sector buffers, channel commands and response lanes
// =============================================================================

module bdz_datapath
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // write data at admission
    input logic                     i_adm_valid,
    input logic [      WSLOT_W-1:0] i_adm_wslot,
    input logic [  SECTOR_BITS-1:0] i_adm_data,
    input logic [SECTOR_STRB_W-1:0] i_adm_strb,

    // from the control side
    input logic                     i_chq_valid,
    input chq_t                     i_chq,
    input logic                     i_rowwr_valid,
    input rowwr_t                   i_rowwr,
    input logic                     i_errrsp_valid,
    input errrsp_t                  i_errrsp,
    input logic    [MT_ENTRIES-1:0] i_row_ready,

    // to the control side and the router
    output logic     [             1:0] o_mt_done_valid,
    output mt_done_t [             1:0] o_mt_done,
    output logic                        o_rowwr_credit,
    output logic                        o_errrsp_credit,
    output logic     [CH_PER_SLICE-1:0] o_chq_pop,
    output logic     [             1:0] o_rsp_valid,
    input  logic     [             1:0] i_rsp_ready,
    output rbeat_t   [             1:0] o_rsp,

    // far manager
    input  logic                           i_far_wbuf_req,
    input  logic       [      WSLOT_W-1:0] i_far_wbuf_slot,
    output logic                           o_far_wbuf_gnt,
    output logic       [  SECTOR_BITS-1:0] o_wbuf_data,
    output logic       [SECTOR_STRB_W-1:0] o_wbuf_strb,
    input  logic                           i_fill_we,
    input  logic       [       FILL_W-1:0] i_fill_wslot,
    input  logic                           i_fill_wbeat,
    input  logic       [       DATA_W-1:0] i_fill_wdata,
    input  logic                           i_fr_valid,
    output logic                           o_fr_ready,
    input  far_rsp_t                       i_fr,
    input  logic       [ CH_PER_SLICE-1:0] i_fill_cand_valid,
    input  fill_cand_t [ CH_PER_SLICE-1:0] i_fill_cand,
    output logic       [ CH_PER_SLICE-1:0] o_fill_take,
    input  logic                           i_errdone_valid,
    input  mt_done_t                       i_errdone,
    output logic                           o_errdone_take,

    // eviction engine
    input  logic     i_ev_rd_valid,
    input  ev_rd_t   i_ev_rd,
    output logic     o_ev_rd_take,
    output logic     o_evb_valid,
    output ev_beat_t o_evb,

    // tag block transfers and home initialization
    input  logic       [             1:0] i_blk_fetch_valid,
    input  blk_fetch_t [             1:0] i_blk_fetch,
    input  logic       [ SECTOR_BITS-1:0] i_blk_wb_data,
    output logic                          o_blk_ret_valid,
    output blk_ret_t                      o_blk_ret,
    output logic       [ SECTOR_BITS-1:0] o_blk_ret_data,
    input  logic                          i_blk_ret_ready,
    input  logic       [CH_PER_SLICE-1:0] i_dram_wvalid,
    output logic                          o_home_init_done,

    // channel schedulers
    output logic  [CH_PER_SLICE-1:0]                     o_creq_valid,
    input  logic  [CH_PER_SLICE-1:0]                     i_creq_ready,
    output creq_t [CH_PER_SLICE-1:0]                     o_creq,
    output logic  [CH_PER_SLICE-1:0][   SECTOR_BITS-1:0] o_creq_data,
    output logic  [CH_PER_SLICE-1:0][SECTOR_CHECK_W-1:0] o_creq_check,
    input  logic  [CH_PER_SLICE-1:0]                     i_crsp_valid,
    output logic  [CH_PER_SLICE-1:0]                     o_crsp_ready,
    input  crsp_t [CH_PER_SLICE-1:0]                     i_crsp,

    // near-data errors, one per channel
    output err_event_t [CH_PER_SLICE-1:0] o_err
);

  localparam bit DRAM_TAGS = dram_tags_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int WBUF_W = SECTOR_BITS + SECTOR_STRB_W;
  localparam int ROWWR_IDX_W = $clog2(ROWWR_DEPTH);

  // ===========================================================================
  // Write buffer
  // ===========================================================================

  logic [CH_PER_SLICE-1:0]              ch_wbuf_req;
  logic [CH_PER_SLICE-1:0][WSLOT_W-1:0] ch_wbuf_slot;
  logic [CH_PER_SLICE-1:0]              ch_wbuf_gnt;
  logic [             2:0]              wbuf_req;
  logic [             2:0]              wbuf_grant;
  logic [             1:0]              wbuf_grant_idx;
  logic                                 wbuf_re;
  logic [     WSLOT_W-1:0]              wbuf_raddr;
  logic [      WBUF_W-1:0]              wbuf_rdata;

  assign wbuf_req = {i_far_wbuf_req, ch_wbuf_req};

  bdz_rr_arb #(
      .N(3)
  ) u_wbuf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wbuf_req),
      .i_ack      (wbuf_re),
      .o_grant    (wbuf_grant),
      .o_grant_idx(wbuf_grant_idx)
  );

  assign wbuf_re        = |wbuf_req;
  assign ch_wbuf_gnt    = wbuf_grant[CH_PER_SLICE-1:0];
  assign o_far_wbuf_gnt = wbuf_grant[2];

  always_comb begin
    unique case (wbuf_grant_idx)
      2'd0:    wbuf_raddr = ch_wbuf_slot[0];
      2'd1:    wbuf_raddr = ch_wbuf_slot[1];
      default: wbuf_raddr = i_far_wbuf_slot;
    endcase
  end

  // The admitted write lands a cycle late, which keeps the router's
  // admission choice off the RAM pins. A slot is read only after its lookup
  // has passed the action stage, several cycles later.
  logic                     adm_valid_r;
  logic [      WSLOT_W-1:0] adm_wslot_r;
  logic [  SECTOR_BITS-1:0] adm_data_r;
  logic [SECTOR_STRB_W-1:0] adm_strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r <= 1'b0;
    end else begin
      adm_valid_r <= i_adm_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    adm_wslot_r <= i_adm_wslot;
    adm_data_r  <= i_adm_data;
    adm_strb_r  <= i_adm_strb;
  end

  bdz_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(WBUF_W)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_re   (wbuf_re),
      .i_raddr(wbuf_raddr),
      .o_rdata(wbuf_rdata),
      .i_we   (adm_valid_r),
      .i_waddr(adm_wslot_r),
      .i_wdata({adm_strb_r, adm_data_r})
  );

  assign {o_wbuf_strb, o_wbuf_data} = wbuf_rdata;

  // ===========================================================================
  // Fill buffer
  // ===========================================================================

  // One RAM per beat so a whole sector is read in one cycle. A demand
  // response reads ahead of any fill write, which only waits a cycle.
  logic [CH_PER_SLICE-1:0]             ch_fbuf_req;
  logic [CH_PER_SLICE-1:0][FILL_W-1:0] ch_fbuf_slot;
  logic [CH_PER_SLICE-1:0]             ch_fbuf_gnt;
  logic                                fr_accept;
  logic                                fbuf_pick;
  logic                                fbuf_turn_r;
  logic                                fbuf_re;
  logic [      FILL_W-1:0]             fbuf_raddr;
  logic [ SECTOR_BITS-1:0]             fbuf_rdata;

  always_comb begin
    ch_fbuf_gnt = '0;
    fbuf_pick   = (ch_fbuf_req == 2'b11) ? fbuf_turn_r : ch_fbuf_req[1];
    if (!fr_accept && (|ch_fbuf_req)) ch_fbuf_gnt[fbuf_pick] = 1'b1;
    fbuf_re    = fr_accept || (|ch_fbuf_req);
    fbuf_raddr = fr_accept ? i_fr.slot : ch_fbuf_slot[fbuf_pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fbuf_turn_r <= 1'b0;
    end else if (|ch_fbuf_gnt) begin
      fbuf_turn_r <= !fbuf_pick;
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_fbuf
    bdz_ram_1r1w #(
        .DEPTH(FILL_SLOTS),
        .WIDTH(DATA_W)
    ) u_fbuf (
        .i_clk  (i_clk),
        .i_re   (fbuf_re),
        .i_raddr(fbuf_raddr),
        .o_rdata(fbuf_rdata[DATA_W*b+:DATA_W]),
        .i_we   (i_fill_we && (i_fill_wbeat == 1'(b))),
        .i_waddr(i_fill_wslot),
        .i_wdata(i_fill_wdata)
    );
  end

  // ===========================================================================
  // Row writes
  // ===========================================================================

  logic        [ ROWWR_DEPTH-1:0] rw_valid_r;
  rowwr_t      [ ROWWR_DEPTH-1:0] rw_r;
  logic        [ ROWWR_DEPTH-1:0] rw_row_ok_r;
  logic        [ ROWWR_DEPTH-1:0] rw_ready;
  logic                           rw_free_valid;
  logic        [ ROWWR_IDX_W-1:0] rw_free_idx;
  logic        [ ROWWR_DEPTH-1:0] rw_free_onehot;
  logic                           rw_pick_valid;
  logic        [ ROWWR_IDX_W-1:0] rw_pick_idx;
  logic        [ ROWWR_DEPTH-1:0] rw_pick_onehot;
  logic        [CH_PER_SLICE-1:0] ch_rowwr_take;
  logic                           rw_take;
  chq_order_t  [CH_PER_SLICE-1:0] ch_order;
  order_gate_t [ ROWWR_DEPTH-1:0] rw_gate_r;
  logic        [ ROWWR_DEPTH-1:0] rw_clear;

  // A row write waits for every command that its channel queue held, or
  // took, in the cycle the write arrived, merge writes included. This keeps
  // it behind a read hit or a merge of the victim to the same column.
  always_comb begin
    for (int e = 0; e < ROWWR_DEPTH; e++) begin
      rw_clear[e] = rw_gate_r[e] == '0;
      rw_ready[e] = rw_valid_r[e] && rw_row_ok_r[e] && rw_clear[e];
    end
  end

  // The tracker writes the flag of a new entry in the cycle its row write
  // arrives, so the flag read then may belong to the entry's previous owner.
  // An arriving write therefore starts with its copy clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_row_ok_r <= '0;
    end else begin
      for (int e = 0; e < ROWWR_DEPTH; e++) begin
        rw_row_ok_r[e] <= !(i_rowwr_valid && rw_free_onehot[e]) && i_row_ready[rw_r[e].mt_entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_gate_r <= '0;
    end else begin
      for (int e = 0; e < ROWWR_DEPTH; e++) begin
        chq_order_t  order;
        order_gate_t gate;
        if (i_rowwr_valid && rw_free_onehot[e]) begin
          order = ch_order[i_rowwr.near.ch];
          gate  = order_snap(order.count, order.push, order.busy);
        end else begin
          order = ch_order[rw_r[e].near.ch];
          gate  = rw_gate_r[e];
        end
        rw_gate_r[e] <= order_step(gate, order.pop, order.merge, order.freed);
      end
    end
  end

  bdz_ffs #(
      .N(ROWWR_DEPTH)
  ) u_rw_free (
      .i_vec   (~rw_valid_r),
      .o_valid (rw_free_valid),
      .o_idx   (rw_free_idx),
      .o_onehot(rw_free_onehot)
  );

  bdz_ffs #(
      .N(ROWWR_DEPTH)
  ) u_rw_pick (
      .i_vec   (rw_ready),
      .o_valid (rw_pick_valid),
      .o_idx   (rw_pick_idx),
      .o_onehot(rw_pick_onehot)
  );

  assign rw_take = |ch_rowwr_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rw_valid_r     <= '0;
      o_rowwr_credit <= 1'b0;
    end else begin
      rw_valid_r     <= (rw_valid_r & ~(rw_take ? rw_pick_onehot : '0)) |
                        (i_rowwr_valid ? rw_free_onehot : '0);
      o_rowwr_credit <= rw_take;
    end
  end

  // A free entry is written every cycle; only rw_valid_r waits for the valid
  always_ff @(posedge i_clk) begin
    if (rw_free_valid) begin
      rw_r[rw_free_idx] <= i_rowwr;
    end
  end

  // ===========================================================================
  // Channels
  // ===========================================================================

  logic [CH_PER_SLICE-1:0] ch_chq_valid;
  logic [CH_PER_SLICE-1:0] ch_rowwr_valid;
  logic [CH_PER_SLICE-1:0] ch_ev_valid;
  logic [CH_PER_SLICE-1:0] ch_ev_take;
  logic [CH_PER_SLICE-1:0] ch_done_valid;
  mt_done_t [CH_PER_SLICE-1:0] ch_done;
  logic [CH_PER_SLICE-1:0] host_valid;
  logic [CH_PER_SLICE-1:0] host_ready;
  rbeat_t [CH_PER_SLICE-1:0] host_beat;
  logic [CH_PER_SLICE-1:0] host_next_ue;
  logic [CH_PER_SLICE-1:0] ch_evb_valid;
  ev_beat_t [CH_PER_SLICE-1:0] ch_evb;
  logic [CH_PER_SLICE-1:0] ch_blk_valid;
  blk_cmd_t [CH_PER_SLICE-1:0] ch_blk;
  logic [CH_PER_SLICE-1:0] ch_blk_take;
  logic [CH_PER_SLICE-1:0][LINE_ID_W-1:0] ch_blk_build_id;
  logic [CH_PER_SLICE-1:0][SECTOR_BITS-1:0] ch_blk_build_data;
  logic [CH_PER_SLICE-1:0] ch_blkb_valid;
  blk_beat_t [CH_PER_SLICE-1:0] ch_blkb;

  for (genvar c = 0; c < CH_PER_SLICE; c++) begin : g_chan
    assign ch_chq_valid[c]   = i_chq_valid && (i_chq.near.ch == 1'(c));
    assign ch_rowwr_valid[c] = rw_pick_valid && (rw_r[rw_pick_idx].near.ch == 1'(c));
    assign ch_ev_valid[c]    = i_ev_rd_valid && (i_ev_rd.ch == 1'(c));

    bdz_dp_chan #(
        .NUM_SETS      (NUM_SETS),
        .TAG_CACHE_SETS(TAG_CACHE_SETS),
        .CHAN_ID       (c)
    ) u_chan (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_chq_valid     (ch_chq_valid[c]),
        .i_chq           (i_chq),
        .o_chq_pop       (o_chq_pop[c]),
        .o_order         (ch_order[c]),
        .i_rowwr_valid   (ch_rowwr_valid[c]),
        .i_rowwr         (rw_r[rw_pick_idx]),
        .o_rowwr_take    (ch_rowwr_take[c]),
        .i_fill_valid    (i_fill_cand_valid[c]),
        .i_fill          (i_fill_cand[c]),
        .o_fill_take     (o_fill_take[c]),
        .i_ev_valid      (ch_ev_valid[c]),
        .i_ev            (i_ev_rd),
        .o_ev_take       (ch_ev_take[c]),
        .i_blk_valid     (ch_blk_valid[c]),
        .i_blk           (ch_blk[c]),
        .o_blk_take      (ch_blk_take[c]),
        .o_blk_build_id  (ch_blk_build_id[c]),
        .i_blk_build_data(ch_blk_build_data[c]),
        .o_blkb_valid    (ch_blkb_valid[c]),
        .o_blkb          (ch_blkb[c]),
        .o_wbuf_req      (ch_wbuf_req[c]),
        .o_wbuf_slot     (ch_wbuf_slot[c]),
        .i_wbuf_gnt      (ch_wbuf_gnt[c]),
        .i_wbuf_data     (o_wbuf_data),
        .i_wbuf_strb     (o_wbuf_strb),
        .o_fbuf_req      (ch_fbuf_req[c]),
        .o_fbuf_slot     (ch_fbuf_slot[c]),
        .i_fbuf_gnt      (ch_fbuf_gnt[c]),
        .i_fbuf_data     (fbuf_rdata),
        .o_creq_valid    (o_creq_valid[c]),
        .i_creq_ready    (i_creq_ready[c]),
        .o_creq          (o_creq[c]),
        .o_creq_data     (o_creq_data[c]),
        .o_creq_check    (o_creq_check[c]),
        .o_done_valid    (ch_done_valid[c]),
        .o_done          (ch_done[c]),
        .i_crsp_valid    (i_crsp_valid[c]),
        .o_crsp_ready    (o_crsp_ready[c]),
        .i_crsp          (i_crsp[c]),
        .o_host_valid    (host_valid[c]),
        .i_host_ready    (host_ready[c]),
        .o_host          (host_beat[c]),
        .o_host_next_ue  (host_next_ue[c]),
        .o_evb_valid     (ch_evb_valid[c]),
        .o_evb           (ch_evb[c]),
        .o_err           (o_err[c])
    );
  end

  assign o_ev_rd_take = |ch_ev_take;

  // Only one descriptor is read out at a time, so beats come from one channel
  assign o_evb_valid  = |ch_evb_valid;
  assign o_evb        = ch_evb_valid[1] ? ch_evb[1] : ch_evb[0];

  // ===========================================================================
  // Tag blocks
  // ===========================================================================

  if (DRAM_TAGS) begin : g_blocks
    logic     [CH_PER_SLICE-1:0]                  place_valid;
    blk_cmd_t [CH_PER_SLICE-1:0]                  place;
    logic     [CH_PER_SLICE-1:0]                  place_take;
    logic     [CH_PER_SLICE-1:0][SECTOR_BITS-1:0] place_data;
    logic     [CH_PER_SLICE-1:0]                  init_valid;
    blk_cmd_t [CH_PER_SLICE-1:0]                  init_cmd;
    logic     [CH_PER_SLICE-1:0]                  init_take;
    logic     [CH_PER_SLICE-1:0][SECTOR_BITS-1:0] init_data;
    logic                                         init_walk_done;
    logic                                         init_done;
    logic                                         init_build_r;

    bdz_dp_block u_block (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_fetch_valid(i_blk_fetch_valid),
        .i_fetch      (i_blk_fetch),
        .i_wb_data    (i_blk_wb_data),
        .o_ret_valid  (o_blk_ret_valid),
        .o_ret        (o_blk_ret),
        .o_ret_data   (o_blk_ret_data),
        .i_ret_ready  (i_blk_ret_ready),
        .o_cmd_valid  (place_valid),
        .o_cmd        (place),
        .i_cmd_take   (place_take),
        .i_build_id   (ch_blk_build_id),
        .o_build_data (place_data),
        .i_beat_valid (ch_blkb_valid),
        .i_beat       (ch_blkb)
    );

    bdz_home_init #(
        .NUM_SETS      (NUM_SETS),
        .TAG_CACHE_SETS(TAG_CACHE_SETS)
    ) u_home_init (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_cmd_valid(init_valid),
        .o_cmd      (init_cmd),
        .i_cmd_take (init_take),
        .o_data     (init_data),
        .o_walk_done(init_walk_done),
        .i_wr_beat  (i_dram_wvalid),
        .o_done     (init_done)
    );

    // The walkers own the reserved places until every home is written. The
    // data select lags by a cycle, as the build stage does.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        init_build_r <= 1'b1;
      end else begin
        init_build_r <= !init_walk_done;
      end
    end

    assign ch_blk_valid      = init_walk_done ? place_valid : init_valid;
    assign ch_blk            = init_walk_done ? place : init_cmd;
    assign place_take        = init_walk_done ? ch_blk_take : '0;
    assign init_take         = init_walk_done ? '0 : ch_blk_take;
    assign ch_blk_build_data = init_build_r ? init_data : place_data;
    assign o_home_init_done  = init_done;

`ifndef SYNTHESIS
    a_no_fetch_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !init_done |-> (i_blk_fetch_valid == '0));
`endif
  end else begin : g_no_blocks
    assign ch_blk_valid      = '0;
    assign ch_blk            = '0;
    assign ch_blk_build_data = '0;
    assign o_blk_ret_valid   = 1'b0;
    assign o_blk_ret         = '0;
    assign o_blk_ret_data    = '0;
    assign o_home_init_done  = 1'b1;

    logic unused_blk;
    assign unused_blk = ^{
      i_blk_fetch_valid,
      i_blk_fetch,
      i_blk_wb_data,
      i_blk_ret_ready,
      i_dram_wvalid,
      ch_blk_take,
      ch_blk_build_id,
      ch_blkb_valid,
      ch_blkb
    };
  end

  // ===========================================================================
  // Tracker done lanes
  // ===========================================================================

  logic [1:0] errdone_lane;

  always_comb begin
    errdone_lane = '0;
    if (i_errdone_valid) begin
      if (!ch_done_valid[0]) begin
        errdone_lane[0] = 1'b1;
      end else if (!ch_done_valid[1]) begin
        errdone_lane[1] = 1'b1;
      end
    end
  end

  assign o_errdone_take = |errdone_lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mt_done_valid <= '0;
    end else begin
      o_mt_done_valid <= ch_done_valid | errdone_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      o_mt_done[l] <= errdone_lane[l] ? i_errdone : ch_done[l];
    end
  end

  // ===========================================================================
  // Sector responses without a channel
  // ===========================================================================

  errrsp_t                              er_head;
  logic                                 er_empty;
  logic                                 er_full;
  logic                                 er_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic    [$clog2(ERRRSP_DEPTH+1)-1:0] er_count;
  // verilator lint_on UNUSEDSIGNAL

  bdz_fifo #(
      .WIDTH($bits(errrsp_t)),
      .DEPTH(ERRRSP_DEPTH)
  ) u_errrsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_errrsp_valid),
      .i_data (i_errrsp),
      .o_full (er_full),
      .i_pop  (er_pop),
      .o_data (er_head),
      .o_empty(er_empty),
      .o_count(er_count)
  );

  // A far response or an error response waits here until both beats leave.
  // A far sector is read from the fill buffer in the cycle it is accepted.
  logic                   x_valid_r;
  logic [     PORT_W-1:0] x_port_r;
  logic [    RSLOT_W-1:0] x_rslot_r;
  logic                   x_err_r;
  logic [SECTOR_BITS-1:0] x_data_r;
  logic                   x_pending_r;
  logic [      BEATS-1:0] x_sent_r;
  logic                   x_far_last_r;
  logic [      BEATS-1:0] x_avail;
  logic [      BEATS-1:0] x_send;
  logic                   x_done;
  logic                   x_free;
  logic [SECTOR_BITS-1:0] x_data;

  assign x_data          = x_pending_r ? fbuf_rdata : x_data_r;
  assign x_avail         = x_valid_r ? ~x_sent_r : '0;
  assign x_done          = x_valid_r && (&(x_sent_r | x_send));
  assign x_free          = !x_valid_r;

  // Far and error responses take turns. The next one is taken a cycle after
  // the held one has left, which keeps this cycle's channel beats off the
  // fill-buffer grant.
  assign o_fr_ready      = x_free && (!x_far_last_r || er_empty);
  assign fr_accept       = i_fr_valid && o_fr_ready;
  assign er_pop          = !er_empty && x_free && !fr_accept;

  // An error response holds the far credit of its request until it leaves
  // the queue, so the queue never takes more than FARQ_DEPTH entries.
  assign o_errrsp_credit = er_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r    <= 1'b0;
      x_sent_r     <= '0;
      x_pending_r  <= 1'b0;
      x_far_last_r <= 1'b0;
    end else begin
      x_pending_r <= fr_accept;
      if (fr_accept) begin
        x_valid_r    <= 1'b1;
        x_sent_r     <= '0;
        x_far_last_r <= 1'b1;
      end else if (er_pop) begin
        x_valid_r    <= 1'b1;
        x_sent_r     <= '0;
        x_far_last_r <= 1'b0;
      end else if (x_done) begin
        x_valid_r <= 1'b0;
      end else begin
        x_sent_r <= x_sent_r | x_send;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_pending_r) begin
      x_data_r <= fbuf_rdata;
    end
    if (fr_accept) begin
      x_port_r  <= i_fr.port;
      x_rslot_r <= i_fr.rslot;
      x_err_r   <= i_fr.err;
    end else if (er_pop) begin
      x_port_r  <= er_head.port;
      x_rslot_r <= er_head.rslot;
      x_err_r   <= 1'b1;
      x_data_r  <= '0;
    end
  end

  // ===========================================================================
  // Response lanes
  // ===========================================================================

  // Lane l carries channel l beats and beat l of the held sector response.
  // Each lane is an output register with a spare behind it, and takes a beat
  // whenever the spare is empty, so nothing that the router decides this
  // cycle reaches the channel's read data ready.
  //
  // A channel beat 0 takes the error of beat 1 in the cycle after it was
  // loaded, when beat 1 is at the channel's head, wherever it sits by then.
  logic   [1:0] lane_free;
  logic   [1:0] lane_take;
  logic   [1:0] lane_x_first_r;
  logic   [1:0] lane_patch_r;
  logic   [1:0] lane_patch_spare_r;
  logic   [1:0] lane_load;
  logic   [1:0] lane_to_main;
  logic   [1:0] lane_patch_ue;
  logic   [1:0] main_patch;
  logic   [1:0] spare_patch;
  logic   [1:0] spare_valid_r;
  rbeat_t [1:0] rsp_r;
  rbeat_t [1:0] spare_r;
  rbeat_t [1:0] x_beat;
  rbeat_t [1:0] load_beat;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_free[l]     = !spare_valid_r[l];
      lane_take[l]     = o_rsp_valid[l] && i_rsp_ready[l];
      x_beat[l].port   = x_port_r;
      x_beat[l].rslot  = x_rslot_r;
      x_beat[l].beat   = 1'(l);
      x_beat[l].err    = x_err_r;
      x_beat[l].data   = x_data[DATA_W*l+:DATA_W];
      host_ready[l]    = lane_free[l] && host_valid[l] && !(x_avail[l] && lane_x_first_r[l]);
      x_send[l]        = lane_free[l] && x_avail[l] && !(host_valid[l] && !lane_x_first_r[l]);
      lane_load[l]     = host_ready[l] || x_send[l];
      load_beat[l]     = x_send[l] ? x_beat[l] : host_beat[l];
      lane_to_main[l]  = !o_rsp_valid[l] || i_rsp_ready[l];
      lane_patch_ue[l] = lane_patch_r[l] && host_next_ue[l];
      main_patch[l]    = lane_patch_ue[l] && !lane_patch_spare_r[l];
      spare_patch[l]   = lane_patch_ue[l] && lane_patch_spare_r[l];
      o_rsp[l]         = rsp_r[l];
      o_rsp[l].err     = rsp_r[l].err || main_patch[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid        <= '0;
      spare_valid_r      <= '0;
      lane_x_first_r     <= '0;
      lane_patch_r       <= '0;
      lane_patch_spare_r <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (spare_valid_r[l]) begin
          if (lane_take[l]) spare_valid_r[l] <= 1'b0;
        end else if (lane_load[l]) begin
          if (lane_to_main[l]) o_rsp_valid[l] <= 1'b1;
          else spare_valid_r[l] <= 1'b1;
        end else if (lane_take[l]) begin
          o_rsp_valid[l] <= 1'b0;
        end
        if (host_valid[l] && x_avail[l] && lane_free[l]) begin
          lane_x_first_r[l] <= !x_send[l];
        end
        lane_patch_r[l]       <= host_ready[l] && !host_beat[l].beat;
        lane_patch_spare_r[l] <= !lane_to_main[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (spare_valid_r[l]) begin
        if (lane_take[l]) begin
          rsp_r[l]     <= spare_r[l];
          rsp_r[l].err <= spare_r[l].err || spare_patch[l];
        end else begin
          if (main_patch[l]) rsp_r[l].err <= 1'b1;
          if (spare_patch[l]) spare_r[l].err <= 1'b1;
        end
      end else if (lane_load[l] && lane_to_main[l]) begin
        rsp_r[l] <= load_beat[l];
      end else begin
        if (lane_load[l]) spare_r[l] <= load_beat[l];
        if (main_patch[l]) rsp_r[l].err <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // write-buffer slots read only after admission, once per admission
  logic [WSLOTS-1:0] wbuf_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbuf_live_r <= '0;
    end else begin
      if (wbuf_re) wbuf_live_r[wbuf_raddr] <= 1'b0;
      if (adm_valid_r) wbuf_live_r[adm_wslot_r] <= 1'b1;
    end
  end

  a_wbuf_read_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wbuf_re |-> wbuf_live_r[wbuf_raddr]);

  a_errrsp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_errrsp_valid |-> !er_full);

  a_rowwr_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rowwr_valid |-> rw_free_valid);

  a_rowwr_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ch_rowwr_take));

  // a kept row-ready flag never runs ahead of the tracker's
  logic [ROWWR_DEPTH-1:0] rw_tracker_ok;

  always_comb begin
    for (int e = 0; e < ROWWR_DEPTH; e++) begin
      rw_tracker_ok[e] = i_row_ready[rw_r[e].mt_entry];
    end
  end

  for (genvar e = 0; e < ROWWR_DEPTH; e++) begin : g_rowwr_check
    a_rowwr_row_ok_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (rw_valid_r[e] && rw_row_ok_r[e]) |-> $past(
        rw_tracker_ok[e]
    ));

    // the copy lags by a cycle, which is safe only while the flag never falls
    a_rowwr_row_ok_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        rw_valid_r[e] && rw_tracker_ok[e]
    ) && rw_valid_r[e]) |-> rw_tracker_ok[e]);
  end

  a_evb_one_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&ch_evb_valid));

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid[0] && !i_rsp_ready[0]) |=> (o_rsp_valid[0] && $stable(
      o_rsp[0]
  )));

  a_rsp_stable_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid[1] && !i_rsp_ready[1]) |=> (o_rsp_valid[1] && $stable(
      o_rsp[1]
  )));

  a_x_data_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_pending_r |-> x_valid_r);
`endif

endmodule
