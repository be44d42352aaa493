// =============================================================================
// bdz_slice_data.sv : sector buffers, eviction and far-memory manager
// =============================================================================

module bdz_slice_data
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    // verilator lint_off UNUSEDPARAM
    parameter int SLICE_ID       = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,

    // write data at admission
    input logic                     i_adm_valid,
    input logic [      WSLOT_W-1:0] i_adm_wslot,
    input logic [  SECTOR_BITS-1:0] i_adm_data,
    input logic [SECTOR_STRB_W-1:0] i_adm_strb,

    // from the control side
    input  logic                     i_chq_valid,
    input  chq_t                     i_chq,
    input  logic    [           1:0] i_farq_valid,
    input  farq_t   [           1:0] i_farq,
    output logic                     o_farq_pf_space,
    input  logic                     i_rowwr_valid,
    input  rowwr_t                   i_rowwr,
    input  logic                     i_evict_valid,
    input  evict_t                   i_evict,
    input  logic                     i_errrsp_valid,
    input  errrsp_t                  i_errrsp,
    input  logic    [MT_ENTRIES-1:0] i_row_ready,

    // tag block transfers
    input  logic       [             1:0] i_blk_fetch_valid,
    input  blk_fetch_t [             1:0] i_blk_fetch,
    input  logic       [ SECTOR_BITS-1:0] i_blk_wb_data,
    output logic                          o_blk_ret_valid,
    output blk_ret_t                      o_blk_ret,
    output logic       [ SECTOR_BITS-1:0] o_blk_ret_data,
    input  logic                          i_blk_ret_ready,
    input  logic       [CH_PER_SLICE-1:0] i_dram_wvalid,
    output logic                          o_home_init_done,

    // to the control side
    output logic     [     1:0] o_mt_done_valid,
    output mt_done_t [     1:0] o_mt_done,
    output logic                o_evict_readout_valid,
    output logic     [MT_W-1:0] o_evict_readout_entry,
    output logic                o_evict_wb_valid,
    output logic     [MT_W-1:0] o_evict_wb_entry,
    output logic                o_evict_credit,
    output logic                o_rowwr_credit,

    // credits and hazard release to the router
    output logic [CH_PER_SLICE-1:0] o_chq_pop,
    output logic                    o_farq_pop,
    output logic [      WSLOTS-1:0] o_rel_mask,

    // read beats towards the host ports
    output logic   [1:0] o_rsp_valid,
    input  logic   [1:0] i_rsp_ready,
    output rbeat_t [1:0] o_rsp,

    // channel schedulers
    output logic  [CH_PER_SLICE-1:0]                     o_creq_valid,
    input  logic  [CH_PER_SLICE-1:0]                     i_creq_ready,
    output creq_t [CH_PER_SLICE-1:0]                     o_creq,
    output logic  [CH_PER_SLICE-1:0][   SECTOR_BITS-1:0] o_creq_data,
    output logic  [CH_PER_SLICE-1:0][SECTOR_CHECK_W-1:0] o_creq_check,
    input  logic  [CH_PER_SLICE-1:0]                     i_crsp_valid,
    output logic  [CH_PER_SLICE-1:0]                     o_crsp_ready,
    input  crsp_t [CH_PER_SLICE-1:0]                     i_crsp,

    // far-memory AXI4 manager
    output logic                o_far_awvalid,
    input  logic                i_far_awready,
    output logic [FAR_ID_W-1:0] o_far_awid,
    output logic [  ADDR_W-1:0] o_far_awaddr,
    output logic [   LEN_W-1:0] o_far_awlen,
    output logic [         2:0] o_far_awsize,
    output logic [         1:0] o_far_awburst,
    output logic                o_far_wvalid,
    input  logic                i_far_wready,
    output logic [  DATA_W-1:0] o_far_wdata,
    output logic [  STRB_W-1:0] o_far_wstrb,
    output logic                o_far_wlast,
    output logic                o_far_wuser,
    input  logic                i_far_bvalid,
    output logic                o_far_bready,
    input  logic [FAR_ID_W-1:0] i_far_bid,
    input  logic [         1:0] i_far_bresp,
    output logic                o_far_arvalid,
    input  logic                i_far_arready,
    output logic [FAR_ID_W-1:0] o_far_arid,
    output logic [  ADDR_W-1:0] o_far_araddr,
    output logic [   LEN_W-1:0] o_far_arlen,
    output logic [         2:0] o_far_arsize,
    output logic [         1:0] o_far_arburst,
    input  logic                i_far_rvalid,
    output logic                o_far_rready,
    input  logic [FAR_ID_W-1:0] i_far_rid,
    input  logic [  DATA_W-1:0] i_far_rdata,
    input  logic [         1:0] i_far_rresp,
    input  logic                i_far_rlast,
    input  logic                i_far_ruser,

    // counter events and error log
    output slice_event_t                    o_event,
    output err_event_t   [DATA_ERR_SRC-1:0] o_err_event
);

  // ===========================================================================
  // Data side wiring
  // ===========================================================================

  logic                           far_wbuf_req;
  logic       [      WSLOT_W-1:0] far_wbuf_slot;
  logic                           far_wbuf_gnt;
  logic       [  SECTOR_BITS-1:0] wbuf_data;
  logic       [SECTOR_STRB_W-1:0] wbuf_strb;
  logic                           fill_we;
  logic       [       FILL_W-1:0] fill_wslot;
  logic                           fill_wbeat;
  logic       [       DATA_W-1:0] fill_wdata;
  logic                           fr_valid;
  logic                           fr_ready;
  far_rsp_t                       fr;
  logic       [ CH_PER_SLICE-1:0] fill_cand_valid;
  fill_cand_t [ CH_PER_SLICE-1:0] fill_cand;
  logic       [ CH_PER_SLICE-1:0] fill_take;
  logic                           errdone_valid;
  mt_done_t                       errdone;
  logic                           errdone_take;
  logic                           errrsp_credit;
  logic                           ev_rd_valid;
  ev_rd_t                         ev_rd;
  logic                           ev_rd_take;
  logic                           evb_valid;
  ev_beat_t                       evb;
  logic                           burst_valid;
  ev_burst_t                      burst;
  logic                           burst_take;
  logic                           evbuf_re;
  logic       [         RING_W:0] evbuf_raddr;
  logic       [       DATA_W-1:0] evbuf_rdata;
  logic       [EV_RING*BEATS-1:0] ev_poison;
  logic                           ev_free_valid;
  logic       [       RING_W-1:0] ev_free_slot;
  logic                           ev_ack_valid;
  logic       [   EV_TRACK_W-1:0] ev_ack_desc;
  logic       [    BURST_N_W-1:0] ev_ack_count;
  err_event_t [ CH_PER_SLICE-1:0] dp_err;
  err_event_t                     ev_err;
  err_event_t                     far_err_rd;
  err_event_t                     far_err_wr;

  // ===========================================================================
  // Data path
  // ===========================================================================

  bdz_datapath #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_datapath (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_adm_valid      (i_adm_valid),
      .i_adm_wslot      (i_adm_wslot),
      .i_adm_data       (i_adm_data),
      .i_adm_strb       (i_adm_strb),
      .i_chq_valid      (i_chq_valid),
      .i_chq            (i_chq),
      .i_rowwr_valid    (i_rowwr_valid),
      .i_rowwr          (i_rowwr),
      .i_errrsp_valid   (i_errrsp_valid),
      .i_errrsp         (i_errrsp),
      .i_row_ready      (i_row_ready),
      .o_mt_done_valid  (o_mt_done_valid),
      .o_mt_done        (o_mt_done),
      .o_rowwr_credit   (o_rowwr_credit),
      .o_errrsp_credit  (errrsp_credit),
      .o_chq_pop        (o_chq_pop),
      .o_rsp_valid      (o_rsp_valid),
      .i_rsp_ready      (i_rsp_ready),
      .o_rsp            (o_rsp),
      .i_far_wbuf_req   (far_wbuf_req),
      .i_far_wbuf_slot  (far_wbuf_slot),
      .o_far_wbuf_gnt   (far_wbuf_gnt),
      .o_wbuf_data      (wbuf_data),
      .o_wbuf_strb      (wbuf_strb),
      .i_fill_we        (fill_we),
      .i_fill_wslot     (fill_wslot),
      .i_fill_wbeat     (fill_wbeat),
      .i_fill_wdata     (fill_wdata),
      .i_fr_valid       (fr_valid),
      .o_fr_ready       (fr_ready),
      .i_fr             (fr),
      .i_fill_cand_valid(fill_cand_valid),
      .i_fill_cand      (fill_cand),
      .o_fill_take      (fill_take),
      .i_errdone_valid  (errdone_valid),
      .i_errdone        (errdone),
      .o_errdone_take   (errdone_take),
      .i_ev_rd_valid    (ev_rd_valid),
      .i_ev_rd          (ev_rd),
      .o_ev_rd_take     (ev_rd_take),
      .o_evb_valid      (evb_valid),
      .o_evb            (evb),
      .i_blk_fetch_valid(i_blk_fetch_valid),
      .i_blk_fetch      (i_blk_fetch),
      .i_blk_wb_data    (i_blk_wb_data),
      .o_blk_ret_valid  (o_blk_ret_valid),
      .o_blk_ret        (o_blk_ret),
      .o_blk_ret_data   (o_blk_ret_data),
      .i_blk_ret_ready  (i_blk_ret_ready),
      .i_dram_wvalid    (i_dram_wvalid),
      .o_home_init_done (o_home_init_done),
      .o_creq_valid     (o_creq_valid),
      .i_creq_ready     (i_creq_ready),
      .o_creq           (o_creq),
      .o_creq_data      (o_creq_data),
      .o_creq_check     (o_creq_check),
      .i_crsp_valid     (i_crsp_valid),
      .o_crsp_ready     (o_crsp_ready),
      .i_crsp           (i_crsp),
      .o_err            (dp_err)
  );

  // ===========================================================================
  // Eviction engine
  // ===========================================================================

  bdz_evict_engine #(
      .NUM_SETS(NUM_SETS)
  ) u_evict (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evict_valid  (i_evict_valid),
      .i_evict        (i_evict),
      .o_evict_credit (o_evict_credit),
      .o_readout_valid(o_evict_readout_valid),
      .o_readout_entry(o_evict_readout_entry),
      .o_wb_valid     (o_evict_wb_valid),
      .o_wb_entry     (o_evict_wb_entry),
      .o_rd_valid     (ev_rd_valid),
      .o_rd           (ev_rd),
      .i_rd_take      (ev_rd_take),
      .i_beat_valid   (evb_valid),
      .i_beat         (evb),
      .o_burst_valid  (burst_valid),
      .o_burst        (burst),
      .i_burst_take   (burst_take),
      .i_buf_re       (evbuf_re),
      .i_buf_raddr    (evbuf_raddr),
      .o_buf_rdata    (evbuf_rdata),
      .o_poison       (ev_poison),
      .i_free_valid   (ev_free_valid),
      .i_free_slot    (ev_free_slot),
      .i_ack_valid    (ev_ack_valid),
      .i_ack_desc     (ev_ack_desc),
      .i_ack_count    (ev_ack_count),
      .o_err          (ev_err)
  );

  // ===========================================================================
  // Far-memory manager
  // ===========================================================================

  bdz_far_mgr u_far (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_farq_valid     (i_farq_valid),
      .i_farq           (i_farq),
      .o_farq_pf_space  (o_farq_pf_space),
      .o_farq_pop       (o_farq_pop),
      .i_errrsp_credit  (errrsp_credit),
      .i_row_ready      (i_row_ready),
      .o_fill_cand_valid(fill_cand_valid),
      .o_fill_cand      (fill_cand),
      .i_fill_take      (fill_take),
      .o_errdone_valid  (errdone_valid),
      .o_errdone        (errdone),
      .i_errdone_take   (errdone_take),
      .o_fill_we        (fill_we),
      .o_fill_wslot     (fill_wslot),
      .o_fill_wbeat     (fill_wbeat),
      .o_fill_wdata     (fill_wdata),
      .o_fr_valid       (fr_valid),
      .i_fr_ready       (fr_ready),
      .o_fr             (fr),
      .o_wbuf_req       (far_wbuf_req),
      .o_wbuf_slot      (far_wbuf_slot),
      .i_wbuf_gnt       (far_wbuf_gnt),
      .i_wbuf_data      (wbuf_data),
      .i_wbuf_strb      (wbuf_strb),
      .i_evb_valid      (burst_valid),
      .i_evb            (burst),
      .o_evb_take       (burst_take),
      .o_evbuf_re       (evbuf_re),
      .o_evbuf_raddr    (evbuf_raddr),
      .i_evbuf_rdata    (evbuf_rdata),
      .i_ev_poison      (ev_poison),
      .o_ev_free_valid  (ev_free_valid),
      .o_ev_free_slot   (ev_free_slot),
      .o_ev_ack_valid   (ev_ack_valid),
      .o_ev_ack_desc    (ev_ack_desc),
      .o_ev_ack_count   (ev_ack_count),
      .o_rel_mask       (o_rel_mask),
      .o_far_awvalid    (o_far_awvalid),
      .i_far_awready    (i_far_awready),
      .o_far_awid       (o_far_awid),
      .o_far_awaddr     (o_far_awaddr),
      .o_far_awlen      (o_far_awlen),
      .o_far_awsize     (o_far_awsize),
      .o_far_awburst    (o_far_awburst),
      .o_far_wvalid     (o_far_wvalid),
      .i_far_wready     (i_far_wready),
      .o_far_wdata      (o_far_wdata),
      .o_far_wstrb      (o_far_wstrb),
      .o_far_wlast      (o_far_wlast),
      .o_far_wuser      (o_far_wuser),
      .i_far_bvalid     (i_far_bvalid),
      .o_far_bready     (o_far_bready),
      .i_far_bid        (i_far_bid),
      .i_far_bresp      (i_far_bresp),
      .o_far_arvalid    (o_far_arvalid),
      .i_far_arready    (i_far_arready),
      .o_far_arid       (o_far_arid),
      .o_far_araddr     (o_far_araddr),
      .o_far_arlen      (o_far_arlen),
      .o_far_arsize     (o_far_arsize),
      .o_far_arburst    (o_far_arburst),
      .i_far_rvalid     (i_far_rvalid),
      .o_far_rready     (o_far_rready),
      .i_far_rid        (i_far_rid),
      .i_far_rdata      (i_far_rdata),
      .i_far_rresp      (i_far_rresp),
      .i_far_rlast      (i_far_rlast),
      .i_far_ruser      (i_far_ruser),
      .o_event          (o_event),
      .o_err_rd         (far_err_rd),
      .o_err_wr         (far_err_wr)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================

  // One lane per source, each registered once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_event <= '0;
    end else begin
      o_err_event <= {far_err_wr, far_err_rd, ev_err, dp_err[1], dp_err[0]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Same-column order at the channel schedulers. Every queue command, row
  // write and victim gets the number of queue commands produced before its
  // cycle. An eviction read or row write handed to a scheduler must find no
  // earlier queue command to its bank, row and column still owed. A queue
  // write or merge is owed until its write is handed over, a host read
  // until its read is.
  localparam int RKEY_W = PORT_W + RSLOT_W;
  localparam int VICTIMS = 16;

  typedef struct packed {
    logic       valid;
    near_addr_t loc;
    int         seq;
  } owed_t;

  typedef struct packed {
    logic               valid;
    near_addr_t         loc;
    logic [SECTORS-1:0] dirty;
    int                 seq;
  } victim_t;

  int                         made_r;
  owed_t   [      WSLOTS-1:0] owed_wr_r;
  owed_t   [(1<<RKEY_W)-1:0]  owed_rd_r;
  logic    [      WSLOTS-1:0] rowwr_live_r;
  int                         rowwr_seq_r   [WSLOTS];
  victim_t [     VICTIMS-1:0] victim_r;
  logic    [CH_PER_SLICE-1:0] sched_take;
  logic    [CH_PER_SLICE-1:0] order_bad;
  logic    [CH_PER_SLICE-1:0] vic_hit;
  int                         vic_idx       [CH_PER_SLICE];
  logic                       vic_free_valid;
  int                         vic_free_idx;

  always_comb begin
    vic_free_valid = 1'b0;
    vic_free_idx   = 0;
    for (int v = VICTIMS - 1; v >= 0; v--) begin
      if (!victim_r[v].valid) begin
        vic_free_valid = 1'b1;
        vic_free_idx   = v;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      near_addr_t loc;
      logic       gated;
      int         seq;
      loc          = {1'(c), o_creq[c].bank, o_creq[c].row, o_creq[c].col};
      sched_take[c] = o_creq_valid[c] && i_creq_ready[c];
      vic_hit[c]   = 1'b0;
      vic_idx[c]   = 0;
      gated        = 1'b0;
      seq          = 0;
      if (!o_creq[c].write &&
          (rdest_e'(o_creq[c].rtag[RTAG_DEST_LSB+:2]) == DEST_EVICT)) begin
        for (int v = 0; v < VICTIMS; v++) begin
          if (victim_r[v].valid && (victim_r[v].loc.ch == loc.ch) &&
              (victim_r[v].loc.bank == loc.bank) && (victim_r[v].loc.row == loc.row) &&
              victim_r[v].dirty[loc.col] && (!vic_hit[c] || (victim_r[v].seq < seq))) begin
            vic_hit[c] = 1'b1;
            vic_idx[c] = v;
            seq        = victim_r[v].seq;
          end
        end
        gated = 1'b1;
      end else if (o_creq[c].write && o_creq[c].hz_valid && rowwr_live_r[o_creq[c].wslot]) begin
        gated = 1'b1;
        seq   = rowwr_seq_r[o_creq[c].wslot];
      end
      order_bad[c] = 1'b0;
      if (sched_take[c] && gated) begin
        for (int w = 0; w < WSLOTS; w++) begin
          if (owed_wr_r[w].valid && (owed_wr_r[w].seq < seq) &&
              (owed_wr_r[w].loc == loc)) begin
            order_bad[c] = 1'b1;
          end
        end
        for (int k = 0; k < (1 << RKEY_W); k++) begin
          if (owed_rd_r[k].valid && (owed_rd_r[k].seq < seq) &&
              (owed_rd_r[k].loc == loc)) begin
            order_bad[c] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      made_r       <= 0;
      rowwr_live_r <= '0;
      for (int w = 0; w < WSLOTS; w++) owed_wr_r[w].valid <= 1'b0;
      for (int k = 0; k < (1 << RKEY_W); k++) owed_rd_r[k].valid <= 1'b0;
      for (int v = 0; v < VICTIMS; v++) victim_r[v].valid <= 1'b0;
    end else begin
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        if (sched_take[c]) begin
          if (o_creq[c].write && o_creq[c].hz_valid) begin
            owed_wr_r[o_creq[c].wslot].valid <= 1'b0;
            rowwr_live_r[o_creq[c].wslot]    <= 1'b0;
          end
          if (!o_creq[c].write &&
              (rdest_e'(o_creq[c].rtag[RTAG_DEST_LSB+:2]) == DEST_HOST)) begin
            owed_rd_r[o_creq[c].rtag[RKEY_W-1:0]].valid <= 1'b0;
          end
          if (vic_hit[c]) begin
            victim_r[vic_idx[c]].dirty[o_creq[c].col] <= 1'b0;
            if (victim_r[vic_idx[c]].dirty == (SECTORS'(1) << o_creq[c].col)) begin
              victim_r[vic_idx[c]].valid <= 1'b0;
            end
          end
        end
      end
      if (i_chq_valid) begin
        made_r <= made_r + 1;
        if (i_chq.write || (i_chq.dest == DEST_MERGE)) begin
          owed_wr_r[i_chq.wslot] <= '{valid: 1'b1, loc: i_chq.near, seq: made_r};
        end else begin
          owed_rd_r[{i_chq.port, i_chq.rslot}] <= '{valid: 1'b1, loc: i_chq.near, seq: made_r};
        end
      end
      if (i_rowwr_valid) begin
        rowwr_live_r[i_rowwr.wslot] <= 1'b1;
        rowwr_seq_r[i_rowwr.wslot]  <= made_r;
      end
      if (i_evict_valid && (i_evict.dirty != '0)) begin
        victim_r[vic_free_idx] <= '{valid: 1'b1, loc: i_evict.near, dirty: i_evict.dirty,
                                    seq: made_r};
      end
    end
  end

  a_victims_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_evict_valid && (i_evict.dirty != '0)) |-> vic_free_valid);

  a_evict_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sched_take[0] && !o_creq[0].write &&
       (rdest_e'(o_creq[0].rtag[RTAG_DEST_LSB+:2]) == DEST_EVICT)) |-> vic_hit[0]);

  a_evict_read_known_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sched_take[1] && !o_creq[1].write &&
       (rdest_e'(o_creq[1].rtag[RTAG_DEST_LSB+:2]) == DEST_EVICT)) |-> vic_hit[1]);

  a_same_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_bad == '0);

  // A block read never passes an owed write to its home. The write-back of
  // a line is owed from its fetch until the scheduler takes it.
  logic       [LINE_ENTRIES-1:0] blk_wr_owed_r;
  near_addr_t [LINE_ENTRIES-1:0] blk_wr_loc_r;
  logic       [CH_PER_SLICE-1:0] blk_rd_bad;

  always_comb begin
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      near_addr_t loc;
      loc           = {1'(c), o_creq[c].bank, o_creq[c].row, o_creq[c].col};
      blk_rd_bad[c] = 1'b0;
      if (sched_take[c] && !o_creq[c].write &&
          (rdest_e'(o_creq[c].rtag[RTAG_DEST_LSB+:2]) == DEST_BLOCK)) begin
        for (int e = 0; e < LINE_ENTRIES; e++) begin
          if (blk_wr_owed_r[e] && (blk_wr_loc_r[e] == loc)) blk_rd_bad[c] = 1'b1;
        end
        for (int w = 0; w < WSLOTS; w++) begin
          if (owed_wr_r[w].valid && (owed_wr_r[w].loc == loc)) blk_rd_bad[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_wr_owed_r <= '0;
    end else begin
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        for (int e = 0; e < LINE_ENTRIES; e++) begin
          if (sched_take[c] && o_creq[c].write && !o_creq[c].hz_valid &&
              (blk_wr_loc_r[e] == {1'(c), o_creq[c].bank, o_creq[c].row, o_creq[c].col})) begin
            blk_wr_owed_r[e] <= 1'b0;
          end
        end
      end
      if (i_blk_fetch_valid[0] && i_blk_fetch[0].wb) begin
        blk_wr_owed_r[i_blk_fetch[0].id] <= 1'b1;
        blk_wr_loc_r[i_blk_fetch[0].id]  <= i_blk_fetch[0].old_home;
      end
    end
  end

  a_block_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_rd_bad == '0);

  a_block_return_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_blk_ret_valid && !i_blk_ret_ready) |=> o_blk_ret_valid);

  a_event_no_ctrl_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_event.lookup || o_event.hit || o_event.miss || o_event.alloc || o_event.evict ||
        o_event.pf_throttled));
`endif

endmodule
