// =============================================================================
// bdz_evict_engine.sv : dirty-sector read-out and write-back buffer
// =============================================================================

module bdz_evict_engine
  import bdz_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptors from the control side
    input  logic              i_evict_valid,
    input  evict_t            i_evict,
    output logic              o_evict_credit,
    output logic              o_readout_valid,
    output logic   [MT_W-1:0] o_readout_entry,
    output logic              o_wb_valid,
    output logic   [MT_W-1:0] o_wb_entry,

    // sector reads into the channel and their beats
    output logic     o_rd_valid,
    output ev_rd_t   o_rd,
    input  logic     i_rd_take,
    input  logic     i_beat_valid,
    input  ev_beat_t i_beat,

    // bursts to far memory
    output logic                          o_burst_valid,
    output ev_burst_t                     o_burst,
    input  logic                          i_burst_take,
    input  logic                          i_buf_re,
    input  logic      [         RING_W:0] i_buf_raddr,
    output logic      [       DATA_W-1:0] o_buf_rdata,
    output logic      [EV_RING*BEATS-1:0] o_poison,
    input  logic                          i_free_valid,
    input  logic      [       RING_W-1:0] i_free_slot,
    input  logic                          i_ack_valid,
    input  logic      [   EV_TRACK_W-1:0] i_ack_desc,
    input  logic      [    BURST_N_W-1:0] i_ack_count,

    // near-data errors on write-back reads
    output err_event_t o_err
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int CNT_W = SECTOR_IDX_W + 1;
  localparam int RCNT_W = RING_W + 1;
  localparam int EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);
  localparam int BQ_CNT_W = $clog2(EV_BURSTS + 1);

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  localparam int EVQ_W = $clog2(EVQ_DEPTH);

  evict_t [EVQ_DEPTH-1:0] evq_mem_r;
  logic   [    EVQ_W-1:0] evq_rd_r;
  logic   [    EVQ_W-1:0] evq_wr_r;
  logic   [EVQ_CNT_W-1:0] evq_count_r;
  evict_t                 evq_head;
  logic                   evq_empty;
  logic                   evq_full;
  logic                   evq_pop;

  // Descriptors pass a register on their way in, which keeps the action
  // stage's victim mux off the queue. The credits cover it, because an entry
  // in the register already holds one.
  logic                   in_valid_r;
  evict_t                 in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_evict_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_r <= i_evict;
  end

  assign evq_empty = evq_count_r == '0;
  assign evq_full  = evq_count_r == EVQ_CNT_W'(EVQ_DEPTH);
  assign evq_head  = evq_mem_r[evq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evq_rd_r    <= '0;
      evq_wr_r    <= '0;
      evq_count_r <= '0;
    end else begin
      evq_wr_r    <= evq_wr_r + EVQ_W'(in_valid_r);
      evq_rd_r    <= evq_rd_r + EVQ_W'(evq_pop);
      evq_count_r <= evq_count_r + EVQ_CNT_W'(in_valid_r) - EVQ_CNT_W'(evq_pop);
    end
  end

  // The free entry at the write pointer is written every cycle, so the
  // valid only moves the pointer.
  always_ff @(posedge i_clk) begin
    if (!evq_full) evq_mem_r[evq_wr_r] <= in_r;
  end

  // ===========================================================================
  // Descriptor tracking
  // ===========================================================================

  logic       [  EV_TRACK-1:0]            tr_valid_r;
  logic       [  EV_TRACK-1:0]            tr_issued_r;
  logic       [  EV_TRACK-1:0]            tr_readout_r;
  logic       [  EV_TRACK-1:0][CNT_W-1:0] tr_rd_pend_r;
  logic       [  EV_TRACK-1:0][CNT_W-1:0] tr_wb_pend_r;
  logic       [  EV_TRACK-1:0][ MT_W-1:0] tr_owner_r;
  logic       [  EV_TRACK-1:0][ MT_W-1:0] tr_row_entry_r;
  logic       [  EV_TRACK-1:0][ SB_W-1:0] tr_sb_r;
  near_addr_t [  EV_TRACK-1:0]            tr_near_r;

  logic                                   tr_free_valid;
  logic       [EV_TRACK_W-1:0]            tr_free_idx;
  logic       [  EV_TRACK-1:0]            tr_free_onehot;

  bdz_ffs #(
      .N(EV_TRACK)
  ) u_tr_free (
      .i_vec   (~tr_valid_r),
      .o_valid (tr_free_valid),
      .o_idx   (tr_free_idx),
      .o_onehot(tr_free_onehot)
  );

  // ===========================================================================
  // Issue state
  // ===========================================================================

  logic                  iss_valid_r;
  logic                  iss_first_r;
  logic [EV_TRACK_W-1:0] iss_desc_r;
  logic [   SECTORS-1:0] iss_mask_r;
  logic                  last_ch_r;
  logic [    RCNT_W-1:0] rd_out_r;
  logic                  start;

  // Reads of a new victim wait while another channel still owes beats, so
  // the buffer takes at most one beat per cycle.
  assign start = !evq_empty && tr_free_valid && (!iss_valid_r) &&
                 ((rd_out_r == '0) || (evq_head.near.ch == last_ch_r) ||
                  (evq_head.dirty == '0));
  assign evq_pop = start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evict_credit <= 1'b0;
    end else begin
      o_evict_credit <= evq_pop;
    end
  end

  // ===========================================================================
  // Ring buffer of sectors
  // ===========================================================================

  logic   [      RING_W-1:0]                   ring_alloc_r;
  logic   [      RING_W-1:0]                   ring_free_r;
  logic   [      RCNT_W-1:0]                   ring_count_r;
  logic   [     EV_RING-1:0][       BEATS-1:0] ring_arrived_r;
  logic   [     EV_RING-1:0][       BEATS-1:0] ring_poison_r;
  logic   [     EV_RING-1:0][  EV_TRACK_W-1:0] ring_desc_r;
  logic   [     EV_RING-1:0][SECTOR_IDX_W-1:0] ring_sector_r;

  // ===========================================================================
  // Read candidate
  // ===========================================================================

  logic                                        cand_valid_r;
  ev_rd_t                                      cand_r;
  logic                                        cand_load;
  logic                                        sec_valid;
  logic   [SECTOR_IDX_W-1:0]                   sec_idx;
  logic   [     SECTORS-1:0]                   sec_onehot;
  logic   [     SECTORS-1:0]                   mask_after;
  logic                                        next_contig;

  bdz_ffs #(
      .N(SECTORS)
  ) u_sec (
      .i_vec   (iss_mask_r),
      .o_valid (sec_valid),
      .o_idx   (sec_idx),
      .o_onehot(sec_onehot)
  );

  assign cand_load   = iss_valid_r && sec_valid && (ring_count_r < RCNT_W'(EV_RING)) &&
                       (!cand_valid_r || i_rd_take);
  assign mask_after = iss_mask_r & ~sec_onehot;
  assign next_contig = (sec_idx != SECTOR_IDX_W'(SECTORS - 1)) && mask_after[sec_idx+1'b1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (cand_load) begin
      cand_valid_r <= 1'b1;
    end else if (i_rd_take) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      cand_r.first <= iss_first_r;
      cand_r.ch   <= tr_near_r[iss_desc_r].ch;
      cand_r.bank <= tr_near_r[iss_desc_r].bank;
      cand_r.row  <= tr_near_r[iss_desc_r].row;
      cand_r.col  <= sec_idx;
      cand_r.slot <= ring_alloc_r;
    end
  end

  assign o_rd_valid = cand_valid_r;
  assign o_rd       = cand_r;

  // ===========================================================================
  // Burst formation
  // ===========================================================================

  // A run is closed at the read of its last sector, so the queue holds
  // complete bursts in ring order.
  logic                         bo_valid_r;
  logic      [SECTOR_IDX_W-1:0] bo_first_r;
  logic      [   BURST_N_W-1:0] bo_count_r;
  logic      [      RING_W-1:0] bo_slot_r;
  logic      [   BURST_N_W-1:0] bo_count_nxt;
  logic                         bo_close;
  ev_burst_t                    bq_push_data;
  ev_burst_t                    bq_head;
  logic                         bq_empty;
  logic                         bq_full;
  // verilator lint_off UNUSEDSIGNAL
  logic      [    BQ_CNT_W-1:0] bq_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                         bq_ready;

  assign bo_count_nxt = bo_valid_r ? bo_count_r + 1'b1 : BURST_N_W'(1);
  assign bo_close     = cand_load && ((bo_count_nxt == BURST_N_W'(FAR_BURST_MAX)) || !next_contig);

  always_comb begin
    bq_push_data.sb    = tr_sb_r[iss_desc_r];
    bq_push_data.first = bo_valid_r ? bo_first_r : sec_idx;
    bq_push_data.count = bo_count_nxt;
    bq_push_data.slot  = bo_valid_r ? bo_slot_r : ring_alloc_r;
    bq_push_data.desc  = iss_desc_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bo_valid_r <= 1'b0;
    end else if (cand_load) begin
      bo_valid_r <= !bo_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      bo_count_r <= bo_count_nxt;
      if (!bo_valid_r) begin
        bo_first_r <= sec_idx;
        bo_slot_r  <= ring_alloc_r;
      end
    end
  end

  bdz_fifo #(
      .WIDTH($bits(ev_burst_t)),
      .DEPTH(EV_BURSTS)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (bo_close),
      .i_data (bq_push_data),
      .o_full (bq_full),
      .i_pop  (i_burst_take),
      .o_data (bq_head),
      .o_empty(bq_empty),
      .o_count(bq_count)
  );

  // A burst leaves once every beat of it is in the buffer. The check is
  // registered, so a new head waits one cycle, which keeps the ring lookups
  // off the far manager's take. A head's beats only ever arrive, never
  // leave, so the late answer is never wrong, only late.
  logic bq_ready_r;

  always_comb begin
    bq_ready = 1'b1;
    for (int k = 0; k < FAR_BURST_MAX; k++) begin
      if (BURST_N_W'(k) < bq_head.count) begin
        bq_ready = bq_ready && (&ring_arrived_r[bq_head.slot+RING_W'(k)]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bq_ready_r <= 1'b0;
    end else begin
      bq_ready_r <= !bq_empty && bq_ready && !i_burst_take;
    end
  end

  assign o_burst_valid = !bq_empty && bq_ready_r;
  assign o_burst       = bq_head;

  // ===========================================================================
  // Issue and ring state
  // ===========================================================================

  logic [EV_TRACK_W-1:0] beat_desc;
  logic                  beat_last;

  assign beat_desc = ring_desc_r[i_beat.slot];
  assign beat_last = i_beat_valid && i_beat.beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r    <= 1'b0;
      iss_first_r    <= 1'b0;
      iss_desc_r     <= '0;
      iss_mask_r     <= '0;
      last_ch_r      <= 1'b0;
      rd_out_r       <= '0;
      ring_alloc_r   <= '0;
      ring_free_r    <= '0;
      ring_count_r   <= '0;
      ring_arrived_r <= '0;
      ring_poison_r  <= '0;
    end else begin
      if (start) begin
        iss_valid_r <= evq_head.dirty != '0;
        iss_first_r <= 1'b1;
        iss_desc_r  <= tr_free_idx;
        iss_mask_r  <= evq_head.dirty;
        if (evq_head.dirty != '0) last_ch_r <= evq_head.near.ch;
      end else if (cand_load) begin
        iss_mask_r  <= mask_after;
        iss_valid_r <= mask_after != '0;
        iss_first_r <= 1'b0;
      end

      rd_out_r <= rd_out_r + RCNT_W'(cand_load) - RCNT_W'(beat_last);

      if (cand_load) begin
        ring_alloc_r <= ring_alloc_r + 1'b1;
      end
      if (i_free_valid) begin
        ring_free_r                 <= ring_free_r + 1'b1;
        ring_arrived_r[i_free_slot] <= '0;
        ring_poison_r[i_free_slot]  <= '0;
      end
      ring_count_r <= ring_count_r + RCNT_W'(cand_load) - RCNT_W'(i_free_valid);

      if (i_beat_valid) begin
        ring_arrived_r[i_beat.slot][i_beat.beat] <= 1'b1;
        ring_poison_r[i_beat.slot][i_beat.beat]  <= i_beat.ue;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      ring_desc_r[ring_alloc_r]   <= iss_desc_r;
      ring_sector_r[ring_alloc_r] <= sec_idx;
    end
  end

  assign o_poison = ring_poison_r;

  // ===========================================================================
  // Buffer
  // ===========================================================================

  bdz_ram_1r1w #(
      .DEPTH(EV_RING * BEATS),
      .WIDTH(DATA_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_re   (i_buf_re),
      .i_raddr(i_buf_raddr),
      .o_rdata(o_buf_rdata),
      .i_we   (i_beat_valid),
      .i_waddr({i_beat.slot, i_beat.beat}),
      .i_wdata(i_beat.data)
  );

  // ===========================================================================
  // Completion reports
  // ===========================================================================

  logic [  EV_TRACK-1:0] ro_ready;
  logic [  EV_TRACK-1:0] wb_ready;
  logic                  ro_valid;
  logic [EV_TRACK_W-1:0] ro_idx;
  logic [  EV_TRACK-1:0] ro_onehot;
  logic                  wb_valid;
  logic [EV_TRACK_W-1:0] wb_idx;
  logic [  EV_TRACK-1:0] wb_onehot;

  always_comb begin
    for (int d = 0; d < EV_TRACK; d++) begin
      ro_ready[d] = tr_valid_r[d] && tr_issued_r[d] && (tr_rd_pend_r[d] == '0) && !tr_readout_r[d];
    end
  end

  bdz_ffs #(
      .N(EV_TRACK)
  ) u_ro (
      .i_vec   (ro_ready),
      .o_valid (ro_valid),
      .o_idx   (ro_idx),
      .o_onehot(ro_onehot)
  );

  // A victim with no dirty sector reports both in the same cycle
  always_comb begin
    for (int d = 0; d < EV_TRACK; d++) begin
      wb_ready[d] = tr_valid_r[d] && tr_issued_r[d] && (tr_rd_pend_r[d] == '0) &&
                    (tr_wb_pend_r[d] == '0) && (tr_readout_r[d] || ro_onehot[d]);
    end
  end

  bdz_ffs #(
      .N(EV_TRACK)
  ) u_wb (
      .i_vec   (wb_ready),
      .o_valid (wb_valid),
      .o_idx   (wb_idx),
      .o_onehot(wb_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_readout_valid <= 1'b0;
      o_wb_valid      <= 1'b0;
    end else begin
      o_readout_valid <= ro_valid;
      o_wb_valid      <= wb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_readout_entry <= tr_row_entry_r[ro_idx];
    o_wb_entry      <= tr_owner_r[wb_idx];
  end

  // Per-descriptor counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tr_valid_r   <= '0;
      tr_issued_r  <= '0;
      tr_readout_r <= '0;
      tr_rd_pend_r <= '0;
      tr_wb_pend_r <= '0;
    end else begin
      for (int d = 0; d < EV_TRACK; d++) begin
        logic inc;
        logic dec_rd;
        logic [CNT_W-1:0] dec_wb;
        inc    = cand_load && (iss_desc_r == EV_TRACK_W'(d));
        dec_rd = beat_last && (beat_desc == EV_TRACK_W'(d));
        dec_wb = (i_ack_valid && (i_ack_desc == EV_TRACK_W'(d))) ? CNT_W'(i_ack_count) : '0;
        tr_rd_pend_r[d] <= tr_rd_pend_r[d] + CNT_W'(inc) - CNT_W'(dec_rd);
        tr_wb_pend_r[d] <= tr_wb_pend_r[d] + CNT_W'(inc) - dec_wb;
        if (cand_load && (iss_desc_r == EV_TRACK_W'(d)) && (mask_after == '0)) begin
          tr_issued_r[d] <= 1'b1;
        end
        if (ro_onehot[d]) tr_readout_r[d] <= 1'b1;
        if (wb_onehot[d]) tr_valid_r[d] <= 1'b0;
        if (start && tr_free_onehot[d]) begin
          tr_valid_r[d]   <= 1'b1;
          tr_issued_r[d]  <= evq_head.dirty == '0;
          tr_readout_r[d] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tr_owner_r[tr_free_idx]     <= evq_head.owner;
      tr_row_entry_r[tr_free_idx] <= evq_head.row_entry;
      tr_sb_r[tr_free_idx]        <= evq_head.sb;
      tr_near_r[tr_free_idx]      <= evq_head.near;
    end
  end

  // ===========================================================================
  // Error log
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err.valid <= i_beat_valid && (i_beat.ce || i_beat.ue);
      o_err.kind <= i_beat.ue ? ERR_DATA_UE : ERR_DATA_CE;
      o_err.set <= set_of_near(
          tr_near_r[beat_desc].ch, tr_near_r[beat_desc].bank, tr_near_r[beat_desc].row, SET_W
      );
      o_err.way <= way_of_row(tr_near_r[beat_desc].row, SET_W);
      o_err.saddr <= {tr_sb_r[beat_desc], ring_sector_r[i_beat.slot]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_evq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !evq_full);

  a_burst_all_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_valid |-> bq_ready);

  a_bq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bo_close |-> !bq_full);

  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ring_count_r) <= EV_RING);

  a_free_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> ((i_free_slot == ring_free_r) && (ring_count_r != '0)));

  a_beat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (ring_arrived_r[i_beat.slot] == (i_beat.beat ? 2'b01 : 2'b00)));

  a_take_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_take |-> cand_valid_r);

  a_burst_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_take |-> o_burst_valid);

  a_ack_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_valid |-> (tr_valid_r[i_ack_desc] &&
                       (tr_wb_pend_r[i_ack_desc] >= CNT_W'(i_ack_count))));

  a_candidate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_take) |=> (o_rd_valid && $stable(
      o_rd
  )));
`endif

endmodule
