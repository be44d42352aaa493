// =============================================================================
// bdz_dp_chan.sv : command build and read return of one channel
// =============================================================================

module bdz_dp_chan
  import bdz_pkg::*;
  import bdz_tag_pkg::LINE_ID_W;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int CHAN_ID        = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // channel queue entries of this channel
    input  logic i_chq_valid,
    input  chq_t i_chq,
    output logic o_chq_pop,
    output chq_order_t o_order,

    // other write and read sources
    input  logic       i_rowwr_valid,
    input  rowwr_t     i_rowwr,
    output logic       o_rowwr_take,
    input  logic       i_fill_valid,
    input  fill_cand_t i_fill,
    output logic       o_fill_take,
    input  logic       i_ev_valid,
    input  ev_rd_t     i_ev,
    output logic       o_ev_take,

    // block commands from the reserved place, block read beats
    input  logic                        i_blk_valid,
    input  blk_cmd_t                    i_blk,
    output logic                        o_blk_take,
    output logic      [  LINE_ID_W-1:0] o_blk_build_id,
    input  logic      [SECTOR_BITS-1:0] i_blk_build_data,
    output logic                        o_blkb_valid,
    output blk_beat_t                   o_blkb,

    // shared buffer read ports, data one cycle after the grant
    output logic                     o_wbuf_req,
    output logic [      WSLOT_W-1:0] o_wbuf_slot,
    input  logic                     i_wbuf_gnt,
    input  logic [  SECTOR_BITS-1:0] i_wbuf_data,
    input  logic [SECTOR_STRB_W-1:0] i_wbuf_strb,
    output logic                     o_fbuf_req,
    output logic [       FILL_W-1:0] o_fbuf_slot,
    input  logic                     i_fbuf_gnt,
    input  logic [  SECTOR_BITS-1:0] i_fbuf_data,

    // channel scheduler requests
    output logic                          o_creq_valid,
    input  logic                          i_creq_ready,
    output creq_t                         o_creq,
    output logic     [   SECTOR_BITS-1:0] o_creq_data,
    output logic     [SECTOR_CHECK_W-1:0] o_creq_check,
    output logic                          o_done_valid,
    output mt_done_t                      o_done,

    // channel scheduler read beats
    input  logic     i_crsp_valid,
    output logic     o_crsp_ready,
    input  crsp_t    i_crsp,
    output logic     o_host_valid,
    input  logic     i_host_ready,
    output rbeat_t   o_host,
    output logic     o_host_next_ue,
    output logic     o_evb_valid,
    output ev_beat_t o_evb,

    // near-data errors on host reads and merges
    output err_event_t o_err
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam bit DRAM_TAGS = dram_tags_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int NUM_SRC = DRAM_TAGS ? 6 : 5;
  localparam int SRC_W = 3;
  localparam int OUT_W = $bits(creq_t) + SECTOR_BITS + SECTOR_CHECK_W + 1 + $bits(mt_done_t);
  localparam int OUT_CNT_W = $clog2(CH_OUT_DEPTH + 1);

  typedef enum logic [SRC_W-1:0] {
    SRC_CHQ   = 3'd0,
    SRC_MERGE = 3'd1,
    SRC_FILL  = 3'd2,
    SRC_ROWWR = 3'd3,
    SRC_EVICT = 3'd4,
    SRC_BLOCK = 3'd5
  } src_e;

  // ===========================================================================
  // Channel queue
  // ===========================================================================

  localparam int CHQ_W = $clog2(CHQ_DEPTH);

  chq_t [CHQ_DEPTH-1:0] chq_mem_r;
  logic [    CHQ_W-1:0] chq_rd_r;
  logic [    CHQ_W-1:0] chq_wr_r;
  logic [CHQ_CNT_W-1:0] chq_count_r;
  chq_t                 chq_head;
  logic                 chq_empty;
  logic                 chq_full;
  logic                 chq_push;
  logic                 chq_pop;
  logic                 chq_fast;
  logic                 fast_ok;

  assign chq_empty = chq_count_r == '0;
  assign chq_full  = chq_count_r == CHQ_CNT_W'(CHQ_DEPTH);
  assign chq_head  = chq_mem_r[chq_rd_r];

  // A host read that finds the queue empty and no other source waiting goes
  // straight to the build stage and is never queued.
  assign chq_push  = i_chq_valid && !chq_fast;

  // Both outcomes of the late push are summed ahead, and the push only
  // selects one.
  logic [    CHQ_W-1:0] chq_wr_inc;
  logic [CHQ_CNT_W-1:0] chq_count_kept;
  logic [CHQ_CNT_W-1:0] chq_count_pushed;

  assign chq_wr_inc       = chq_wr_r + CHQ_W'(1);
  assign chq_count_kept   = chq_count_r - CHQ_CNT_W'(chq_pop);
  assign chq_count_pushed = chq_count_kept + CHQ_CNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chq_rd_r    <= '0;
      chq_wr_r    <= '0;
      chq_count_r <= '0;
    end else begin
      chq_wr_r    <= chq_push ? chq_wr_inc : chq_wr_r;
      chq_rd_r    <= chq_rd_r + CHQ_W'(chq_pop);
      chq_count_r <= chq_push ? chq_count_pushed : chq_count_kept;
    end
  end

  // The entry at the write pointer is free, so it is written every cycle and
  // only the pointer waits for the push. This keeps the late valid of the
  // action stage off the write enables.
  always_ff @(posedge i_clk) begin
    if (!chq_full) chq_mem_r[chq_wr_r] <= i_chq;
  end

  // The kind of the head entry is kept in flops, so the source requests and
  // the issue start from flops rather than from the 16-entry read mux. The
  // next head is the entry behind a popped one, or the entry written in this
  // cycle when the queue is or becomes empty.
  logic               head_write_r;
  logic               head_host_rd_r;
  logic               head_merge_rd_r;
  logic   [CHQ_W-1:0] chq_rd_inc;
  logic               next_write;
  rdest_e             next_dest;

  assign chq_rd_inc = chq_rd_r + CHQ_W'(1);

  always_comb begin
    next_write = i_chq.write;
    next_dest  = i_chq.dest;
    if (chq_pop && (chq_count_r != CHQ_CNT_W'(1))) begin
      next_write = chq_mem_r[chq_rd_inc].write;
      next_dest  = chq_mem_r[chq_rd_inc].dest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_write_r    <= 1'b0;
      head_host_rd_r  <= 1'b0;
      head_merge_rd_r <= 1'b0;
    end else if (chq_pop || chq_empty) begin
      head_write_r    <= next_write;
      head_host_rd_r  <= !next_write && (next_dest == DEST_HOST);
      head_merge_rd_r <= !next_write && (next_dest == DEST_MERGE);
    end
  end

  // Credits go back a cycle after the pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chq_pop <= 1'b0;
    end else begin
      o_chq_pop <= chq_pop || chq_fast;
    end
  end

  // ===========================================================================
  // Read table
  // ===========================================================================

  // Address and way of every host read held by the channel, for the error log
  logic [ RD_SLOTS-1:0]              rd_busy_r;
  logic [ RD_SLOTS-1:0][SADDR_W-1:0] rd_saddr_r;
  logic [ RD_SLOTS-1:0][  WAY_W-1:0] rd_way_r;
  logic [RD_SLOT_W-1:0]              rd_free_idx;
  // verilator lint_off UNUSEDSIGNAL
  logic [ RD_SLOTS-1:0]              rd_free_onehot;
  // verilator lint_on UNUSEDSIGNAL
  logic                              rd_alloc;
  logic [  SADDR_W-1:0]              rd_new_saddr;
  logic [    ROW_W-1:0]              rd_new_row;

  // A slot taken by the fast path is marked busy a cycle late, which keeps
  // the late valid of a read hit off the 64 busy flags. Until then the
  // pending mark keeps it out of the free search.
  logic                              rd_pend_r;
  logic [RD_SLOT_W-1:0]              rd_pend_idx_r;
  logic [ RD_SLOTS-1:0]              rd_held;

  always_comb begin
    rd_held = rd_busy_r;
    if (rd_pend_r) rd_held[rd_pend_idx_r] = 1'b1;
  end

  // The search over the 64 slots gives only the index. Whether a slot is
  // free comes from a count of busy and pending slots and its flag, which
  // keeps the search off the source requests and the build-stage enables.
  localparam int RD_CNT_W = $clog2(RD_SLOTS + 1);

  logic [RD_CNT_W-1:0] rd_count_r;
  logic [RD_CNT_W-1:0] rd_count_nxt;
  logic                rd_room_r;
  logic                rd_release;
  logic                rd_search_valid;

  bdz_ffs #(
      .N(RD_SLOTS)
  ) u_rd_free (
      .i_vec   (~rd_held),
      .o_valid (rd_search_valid),
      .o_idx   (rd_free_idx),
      .o_onehot(rd_free_onehot)
  );

  // ===========================================================================
  // Merge slots
  // ===========================================================================

  logic [MERGE_SLOTS-1:0]                  ms_busy_r;
  logic [MERGE_SLOTS-1:0][      BEATS-1:0] ms_arrived_r;
  logic [MERGE_SLOTS-1:0][SECTOR_BITS-1:0] ms_data_r;
  logic [MERGE_SLOTS-1:0][      WORDS-1:0] ms_ue_r;
  chq_t [MERGE_SLOTS-1:0]                  ms_cmd_r;

  logic [MERGE_SLOTS-1:0]                  ms_ready;
  logic                                    ms_free_valid;
  logic [    MERGE_W-1:0]                  ms_free_idx;
  logic                                    ms_ready_valid;
  logic [    MERGE_W-1:0]                  ms_ready_idx;
  // verilator lint_off UNUSEDSIGNAL
  logic [MERGE_SLOTS-1:0]                  ms_free_onehot;
  logic [MERGE_SLOTS-1:0]                  ms_ready_onehot;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int m = 0; m < MERGE_SLOTS; m++) begin
      ms_ready[m] = ms_busy_r[m] && (&ms_arrived_r[m]);
    end
  end

  bdz_ffs #(
      .N(MERGE_SLOTS)
  ) u_ms_free (
      .i_vec   (~ms_busy_r),
      .o_valid (ms_free_valid),
      .o_idx   (ms_free_idx),
      .o_onehot(ms_free_onehot)
  );

  bdz_ffs #(
      .N(MERGE_SLOTS)
  ) u_ms_ready (
      .i_vec   (ms_ready),
      .o_valid (ms_ready_valid),
      .o_idx   (ms_ready_idx),
      .o_onehot(ms_ready_onehot)
  );

  // ===========================================================================
  // Source selection
  // ===========================================================================

  logic                 b_valid_r;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 out_space;
  logic [  NUM_SRC-1:0] src_req;
  logic [  NUM_SRC-1:0] src_grant;
  logic [    SRC_W-1:0] src_idx;
  src_e                 src;
  logic                 any_grant;
  logic                 need_wbuf;
  logic                 need_fbuf;
  logic                 issue;
  logic                 head_host_rd;
  logic                 new_host_rd;
  logic                 ev_clear;
  logic                 fill_clear;
  logic                 blk_clear;

  assign out_space    = (int'(out_count) + int'(b_valid_r)) < CH_OUT_DEPTH;
  assign head_host_rd = head_host_rd_r;
  assign new_host_rd  = !i_chq.write && (i_chq.dest == DEST_HOST);

  always_comb begin
    src_req = '0;
    src_req[SRC_CHQ]   = !chq_empty && (head_write_r ||
                         (head_host_rd ? rd_room_r : ms_free_valid));
    src_req[SRC_MERGE] = ms_ready_valid;
    src_req[SRC_FILL] = i_fill_valid && fill_clear;
    src_req[SRC_ROWWR] = i_rowwr_valid;
    src_req[SRC_EVICT] = i_ev_valid && ev_clear;
    if (DRAM_TAGS) src_req[NUM_SRC-1] = i_blk_valid && blk_clear;
    if (!out_space) src_req = '0;
  end

  assign fast_ok  = chq_empty && rd_room_r && out_space && !(|src_req);
  assign chq_fast = fast_ok && i_chq_valid && new_host_rd;

  bdz_rr_arb #(
      .N(NUM_SRC)
  ) u_src_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (src_req),
      .i_ack      (issue),
      .o_grant    (src_grant),
      .o_grant_idx(src_idx)
  );

  assign src       = src_e'(src_idx);
  assign any_grant = |src_grant;

  // Buffer ports
  always_comb begin
    need_wbuf   = 1'b0;
    need_fbuf   = 1'b0;
    o_wbuf_slot = chq_head.wslot;
    o_fbuf_slot = i_fill.slot;
    unique case (src)
      SRC_CHQ: need_wbuf = head_write_r;
      SRC_MERGE: begin
        need_wbuf   = 1'b1;
        o_wbuf_slot = ms_cmd_r[ms_ready_idx].wslot;
      end
      SRC_FILL: begin
        need_fbuf   = 1'b1;
        need_wbuf   = i_fill.demand_write;
        o_wbuf_slot = i_fill.wslot;
      end
      SRC_ROWWR: begin
        need_wbuf   = 1'b1;
        o_wbuf_slot = i_rowwr.wslot;
      end
      default: ;
    endcase
  end

  // The fill buffer grant never waits on the write buffer, so a write-buffer
  // read is only made when it will be used.
  assign o_wbuf_req   = any_grant && need_wbuf && (!need_fbuf || i_fbuf_gnt);
  assign o_fbuf_req   = any_grant && need_fbuf;
  assign issue        = any_grant && (!need_wbuf || i_wbuf_gnt) && (!need_fbuf || i_fbuf_gnt);

  assign chq_pop      = issue && (src == SRC_CHQ);
  assign o_fill_take  = issue && (src == SRC_FILL);
  assign o_rowwr_take = issue && (src == SRC_ROWWR);
  assign o_ev_take    = issue && (src == SRC_EVICT);
  assign o_blk_take   = DRAM_TAGS && issue && (src == SRC_BLOCK);

  assign rd_alloc     = chq_fast || (chq_pop && head_host_rd);
  assign rd_new_saddr = fast_ok ? i_chq.saddr : chq_head.saddr;
  assign rd_new_row   = fast_ok ? i_chq.near.row : chq_head.near.row;

  // ===========================================================================
  // Command at issue
  // ===========================================================================

  creq_t    issue_creq;
  logic     issue_done_valid;
  mt_done_t issue_done;
  logic     issue_merge_rd;
  creq_t    fast_creq;

  always_comb begin
    issue_creq       = '0;
    issue_done_valid = 1'b0;
    issue_done       = '0;
    issue_merge_rd   = 1'b0;
    unique case (src)
      SRC_CHQ: begin
        issue_creq.write = head_write_r;
        issue_creq.bank  = chq_head.near.bank;
        issue_creq.row   = chq_head.near.row;
        issue_creq.col   = chq_head.near.col;
        if (head_write_r) begin
          issue_creq.hz_valid = 1'b1;
          issue_creq.wslot    = chq_head.wslot;
        end else if (head_merge_rd_r) begin
          issue_merge_rd  = 1'b1;
          issue_creq.rtag = rtag_slot(DEST_MERGE, RING_W'(ms_free_idx));
        end else begin
          issue_creq.rtag = rtag_host(chq_head.port, chq_head.rslot, rd_free_idx);
        end
        issue_creq.lookup_hit = chq_head.lookup_hit;
      end
      SRC_MERGE: begin
        issue_creq.write    = 1'b1;
        issue_creq.bank     = ms_cmd_r[ms_ready_idx].near.bank;
        issue_creq.row      = ms_cmd_r[ms_ready_idx].near.row;
        issue_creq.col      = ms_cmd_r[ms_ready_idx].near.col;
        issue_creq.hz_valid = 1'b1;
        issue_creq.wslot    = ms_cmd_r[ms_ready_idx].wslot;
        issue_done_valid    = 1'b1;
        issue_done.mt_entry = ms_cmd_r[ms_ready_idx].mt_entry;
        issue_done.sector   = ms_cmd_r[ms_ready_idx].near.col;
      end
      SRC_FILL: begin
        issue_creq.write    = 1'b1;
        issue_creq.bank     = i_fill.near.bank;
        issue_creq.row      = i_fill.near.row;
        issue_creq.col      = i_fill.near.col;
        issue_creq.hz_valid = i_fill.demand_write;
        issue_creq.wslot    = i_fill.wslot;
        issue_done_valid    = 1'b1;
        issue_done.mt_entry = i_fill.mt_entry;
        issue_done.sector   = i_fill.sector;
      end
      SRC_ROWWR: begin
        issue_creq.write    = 1'b1;
        issue_creq.bank     = i_rowwr.near.bank;
        issue_creq.row      = i_rowwr.near.row;
        issue_creq.col      = i_rowwr.near.col;
        issue_creq.hz_valid = 1'b1;
        issue_creq.wslot    = i_rowwr.wslot;
        issue_done_valid    = 1'b1;
        issue_done.mt_entry = i_rowwr.mt_entry;
        issue_done.sector   = i_rowwr.near.col;
      end
      SRC_EVICT: begin
        issue_creq.bank = i_ev.bank;
        issue_creq.row  = i_ev.row;
        issue_creq.col  = i_ev.col;
        issue_creq.rtag = rtag_slot(DEST_EVICT, i_ev.slot);
      end
      SRC_BLOCK: begin
        issue_creq.write = i_blk.write;
        issue_creq.bank  = i_blk.bank;
        issue_creq.row   = i_blk.row;
        issue_creq.col   = i_blk.col;
        if (!i_blk.write) issue_creq.rtag = rtag_slot(DEST_BLOCK, RING_W'(i_blk.id));
      end
      default: ;
    endcase
  end

  always_comb begin
    fast_creq            = '0;
    fast_creq.bank       = i_chq.near.bank;
    fast_creq.row        = i_chq.near.row;
    fast_creq.col        = i_chq.near.col;
    fast_creq.rtag       = rtag_host(i_chq.port, i_chq.rslot, rd_free_idx);
    fast_creq.lookup_hit = i_chq.lookup_hit;
  end

  // ===========================================================================
  // Build stage
  // ===========================================================================

  src_e                     b_src_r;
  creq_t                    b_creq_r;
  logic                     b_wbuf_r;
  logic                     b_fbuf_r;
  logic     [  MERGE_W-1:0] b_ms_r;
  logic     [LINE_ID_W-1:0] b_blk_id_r;
  logic                     b_done_valid_r;
  mt_done_t                 b_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= issue || chq_fast;
    end
  end

  // Loaded whenever the fast path is open, so the late valid of the action
  // stage only reaches b_valid_r
  always_ff @(posedge i_clk) begin
    if (fast_ok) begin
      b_src_r        <= SRC_CHQ;
      b_creq_r       <= fast_creq;
      b_wbuf_r       <= 1'b0;
      b_fbuf_r       <= 1'b0;
      b_done_valid_r <= 1'b0;
    end else if (issue) begin
      b_src_r        <= src;
      b_creq_r       <= issue_creq;
      b_wbuf_r       <= need_wbuf;
      b_fbuf_r       <= need_fbuf;
      b_ms_r         <= ms_ready_idx;
      b_blk_id_r     <= i_blk.id;
      b_done_valid_r <= issue_done_valid;
      b_done_r       <= issue_done;
    end
  end

  // Strobe merge over the base sector
  logic [   SECTOR_BITS-1:0] base_data;
  logic [   SECTOR_BITS-1:0] build_data;
  logic [         WORDS-1:0] touched;
  logic [         WORDS-1:0] poison;
  logic [         WORDS-1:0] build_wmask;
  logic [SECTOR_CHECK_W-1:0] build_check;
  logic [SECTOR_CHECK_W-1:0] good_check;

  always_comb begin
    if (b_fbuf_r) begin
      base_data = i_fbuf_data;
    end else if (b_src_r == SRC_MERGE) begin
      base_data = ms_data_r[b_ms_r];
    end else if (DRAM_TAGS && (b_src_r == SRC_BLOCK) && b_creq_r.write) begin
      base_data = i_blk_build_data;
    end else begin
      base_data = '0;
    end
    for (int k = 0; k < SECTOR_STRB_W; k++) begin
      build_data[8*k+:8] = (b_wbuf_r && i_wbuf_strb[k]) ? i_wbuf_data[8*k+:8] : base_data[8*k+:8];
    end
    for (int w = 0; w < WORDS; w++) begin
      touched[w] = b_wbuf_r && (|i_wbuf_strb[8*w+:8]);
      poison[w]  = (b_src_r == SRC_MERGE) && touched[w] && ms_ue_r[b_ms_r][w];
    end
    build_wmask = (b_creq_r.write && !b_fbuf_r && !(DRAM_TAGS && (b_src_r == SRC_BLOCK))) ?
        ~touched : '0;
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_enc
    bdz_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data (build_data[WORD_W*w+:WORD_W]),
        .o_check(good_check[CHECK_W*w+:CHECK_W])
    );
    assign build_check[CHECK_W*w+:CHECK_W] =
        good_check[CHECK_W*w+:CHECK_W] ^ (poison[w] ? POISON_CHECK : '0);
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  logic  [OUT_W-1:0] out_push_data;
  logic  [OUT_W-1:0] out_head;
  logic              out_full;
  logic              out_empty;
  logic              out_pop;
  logic              out_fast;
  creq_t             build_creq;
  creq_t             head_creq;
  logic              head_done_valid;

  always_comb begin
    build_creq       = b_creq_r;
    build_creq.wmask = build_wmask;
  end

  assign out_push_data = {build_creq, build_data, build_check, b_done_valid_r, b_done_r};

  // A read carries no data, so it skips an empty queue. Writes always pass
  // through it to keep the encoder off the channel's input path.
  assign out_fast = b_valid_r && !b_creq_r.write && out_empty;

  bdz_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(CH_OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_valid_r && !(out_fast && i_creq_ready)),
      .i_data (out_push_data),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign {head_creq, o_creq_data, o_creq_check, head_done_valid, o_done} = out_head;
  // A bypassing read has no mask, so the merge stays off the channel's input
  assign o_creq = out_empty ? b_creq_r : head_creq;
  assign o_creq_valid = !out_empty || out_fast;
  assign out_pop = !out_empty && i_creq_ready;
  assign o_done_valid = out_pop && head_done_valid;

  // ===========================================================================
  // Read return
  // ===========================================================================

  rdest_e                      crsp_dest;
  logic                        crsp_take;
  logic   [        DATA_W-1:0] fix_data;
  logic   [WORDS_PER_BEAT-1:0] fix_ce;
  logic   [WORDS_PER_BEAT-1:0] fix_ue;
  logic   [       MERGE_W-1:0] crsp_ms;
  logic   [     RD_SLOT_W-1:0] crsp_rd;
  logic                        host_ue_r;

  assign crsp_dest    = rdest_e'(i_crsp.rtag[RTAG_DEST_LSB+:2]);
  assign crsp_ms      = i_crsp.rtag[MERGE_W-1:0];
  assign crsp_rd      = i_crsp.rtag[RTAG_RD_LSB+:RD_SLOT_W];
  assign o_crsp_ready = (crsp_dest != DEST_HOST) || i_host_ready;
  assign crsp_take    = i_crsp_valid && o_crsp_ready;

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_dec
    bdz_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .i_data            (i_crsp.data[WORD_W*w+:WORD_W]),
        .i_check           (i_crsp.check[CHECK_W*w+:CHECK_W]),
        .o_data            (fix_data[WORD_W*w+:WORD_W]),
        .o_check_err_single(fix_ce[w]),
        .o_check_err_double(fix_ue[w])
    );
  end

  // Host beats leave in the cycle they arrive, so beat 0 goes before beat 1
  // is checked. The lane patches the error of beat 0 a cycle later from
  // o_host_next_ue, which looks at beat 1 while it waits at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_ue_r <= 1'b0;
    end else if (crsp_take && (crsp_dest == DEST_HOST) && !i_crsp.beat) begin
      host_ue_r <= |fix_ue;
    end
  end

  always_comb begin
    o_host_valid = i_crsp_valid && (crsp_dest == DEST_HOST);
    o_host.port  = i_crsp.rtag[RSLOT_W+:PORT_W];
    o_host.rslot = i_crsp.rtag[RSLOT_W-1:0];
    o_host.beat  = i_crsp.beat;
    o_host.err   = (|fix_ue) || (i_crsp.beat && host_ue_r);
    o_host.data  = fix_data;
  end

  assign o_host_next_ue = i_crsp_valid && i_crsp.beat && (|fix_ue);
  assign o_blk_build_id = b_blk_id_r;

  // Block beats are registered on their way into the block buffer
  logic blk_beat;

  assign blk_beat = DRAM_TAGS && crsp_take && (crsp_dest == DEST_BLOCK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_blkb_valid <= 1'b0;
    end else begin
      o_blkb_valid <= blk_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_beat) begin
      o_blkb.id   <= i_crsp.rtag[LINE_ID_W-1:0];
      o_blkb.beat <= i_crsp.beat;
      o_blkb.ue   <= fix_ue;
      o_blkb.ce   <= |fix_ce;
      o_blkb.data <= fix_data;
    end
  end

  // Eviction beats are registered on their way into the engine's buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evb_valid <= 1'b0;
    end else begin
      o_evb_valid <= crsp_take && (crsp_dest == DEST_EVICT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (crsp_take && (crsp_dest == DEST_EVICT)) begin
      o_evb.slot <= i_crsp.rtag[RING_W-1:0];
      o_evb.beat <= i_crsp.beat;
      o_evb.ce   <= |fix_ce;
      o_evb.ue   <= |fix_ue;
      o_evb.data <= fix_data;
    end
  end

  // Error log for host reads and merges. Eviction beats are logged by the
  // engine. A block read counts only its correctable words here, because
  // the tag pipeline handles an uncorrectable word as a tag error.
  logic [SADDR_W-1:0] err_saddr;

  always_comb begin
    o_err       = '0;
    o_err.valid = crsp_take && (crsp_dest != DEST_EVICT) &&
                  ((|fix_ce) || ((|fix_ue) && !blk_beat));
    o_err.kind  = ((|fix_ue) && !blk_beat) ? ERR_DATA_UE : ERR_DATA_CE;
    if (crsp_dest == DEST_MERGE) begin
      err_saddr = ms_cmd_r[crsp_ms].saddr;
      o_err.way = way_of_row(ms_cmd_r[crsp_ms].near.row, SET_W);
    end else begin
      err_saddr = rd_saddr_r[crsp_rd];
      o_err.way = rd_way_r[crsp_rd];
    end
    o_err.set   = set_of(sb_of(err_saddr), SET_W);
    o_err.saddr = err_saddr;
  end

  // ===========================================================================
  // Read table state
  // ===========================================================================

  assign rd_release = crsp_take && (crsp_dest == DEST_HOST) && i_crsp.beat;

  always_comb begin
    rd_count_nxt = rd_count_r;
    if (rd_alloc && !rd_release) begin
      rd_count_nxt = rd_count_r + RD_CNT_W'(1);
    end else if (!rd_alloc && rd_release) begin
      rd_count_nxt = rd_count_r - RD_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= '0;
      rd_pend_r  <= 1'b0;
      rd_count_r <= '0;
      rd_room_r  <= 1'b1;
    end else begin
      rd_pend_r  <= rd_alloc;
      rd_count_r <= rd_count_nxt;
      rd_room_r  <= rd_count_nxt != RD_CNT_W'(RD_SLOTS);
      if (rd_release) begin
        rd_busy_r[crsp_rd] <= 1'b0;
      end
      if (rd_pend_r) begin
        rd_busy_r[rd_pend_idx_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_pend_idx_r <= rd_free_idx;
  end

  // A free entry is written every cycle; only rd_busy_r waits for the alloc
  always_ff @(posedge i_clk) begin
    if (rd_room_r) begin
      rd_saddr_r[rd_free_idx] <= rd_new_saddr;
      rd_way_r[rd_free_idx]   <= way_of_row(rd_new_row, SET_W);
    end
  end

  // ===========================================================================
  // Merge slot state
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ms_busy_r    <= '0;
      ms_arrived_r <= '0;
    end else begin
      if (issue && issue_merge_rd) begin
        ms_busy_r[ms_free_idx]    <= 1'b1;
        ms_arrived_r[ms_free_idx] <= '0;
      end
      if (issue && (src == SRC_MERGE)) begin
        ms_arrived_r[ms_ready_idx] <= '0;
      end
      if (b_valid_r && (b_src_r == SRC_MERGE)) begin
        ms_busy_r[b_ms_r] <= 1'b0;
      end
      if (crsp_take && (crsp_dest == DEST_MERGE)) begin
        ms_arrived_r[crsp_ms][i_crsp.beat] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && issue_merge_rd) begin
      ms_cmd_r[ms_free_idx] <= chq_head;
    end
    if (crsp_take && (crsp_dest == DEST_MERGE)) begin
      ms_data_r[crsp_ms][DATA_W*i_crsp.beat+:DATA_W]               <= fix_data;
      ms_ue_r[crsp_ms][WORDS_PER_BEAT*i_crsp.beat+:WORDS_PER_BEAT] <= fix_ue;
    end
  end

  // ===========================================================================
  // Same-column order
  // ===========================================================================

  // An eviction read or a fill write leaves only after every queue command
  // that was here when it was first offered, merge writes included. The
  // reads of one victim share the gate of its first read, which the
  // eviction engine offers four cycles after the effects stage at the
  // earliest, when every command of an earlier lookup has been pushed. Row
  // writes are gated in the same way by the data path, from their arrival.
  logic [MERGE_SLOTS-1:0] ms_freed;
  logic [MERGE_SLOTS-1:0] ms_taken;
  logic                   ev_armed_r;
  logic                   ev_snap;
  order_gate_t            ev_gate;
  order_gate_t            ev_gate_r;
  logic                   fill_armed_r;
  logic                   fill_snap;
  order_gate_t            fill_gate;
  order_gate_t            fill_gate_r;
  logic                   blk_armed_r;
  logic                   blk_snap;
  order_gate_t            blk_gate;
  order_gate_t            blk_gate_r;

  always_comb begin
    ms_freed = '0;
    ms_taken = '0;
    if (b_valid_r && (b_src_r == SRC_MERGE)) ms_freed[b_ms_r] = 1'b1;
    if (chq_pop && issue_merge_rd) ms_taken[ms_free_idx] = 1'b1;
  end

  always_comb begin
    o_order.count = chq_count_r;
    o_order.push  = chq_push;
    o_order.pop   = chq_pop;
    o_order.busy  = ms_busy_r;
    o_order.merge = ms_taken;
    o_order.freed = ms_freed;
  end

  assign ev_snap    = i_ev_valid && i_ev.first && !ev_armed_r;
  assign ev_gate    = ev_snap ? order_snap(chq_count_r, 1'b0, ms_busy_r) : ev_gate_r;
  assign ev_clear   = ev_gate == '0;
  assign fill_snap  = i_fill_valid && !fill_armed_r;
  assign fill_gate  = fill_snap ? order_snap(chq_count_r, 1'b0, ms_busy_r) : fill_gate_r;
  assign fill_clear = fill_gate == '0;
  assign blk_snap   = i_blk_valid && !blk_armed_r;
  assign blk_gate   = blk_snap ? order_snap(chq_count_r, 1'b0, ms_busy_r) : blk_gate_r;
  assign blk_clear  = blk_gate == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_armed_r   <= 1'b0;
      ev_gate_r    <= '0;
      fill_armed_r <= 1'b0;
      fill_gate_r  <= '0;
      blk_armed_r  <= 1'b0;
      blk_gate_r   <= '0;
    end else begin
      ev_armed_r   <= i_ev_valid && i_ev.first && !o_ev_take;
      ev_gate_r    <= order_step(ev_gate, chq_pop, ms_taken, ms_freed);
      fill_armed_r <= i_fill_valid && !o_fill_take;
      fill_gate_r  <= order_step(fill_gate, chq_pop, ms_taken, ms_freed);
      blk_armed_r  <= i_blk_valid && !o_blk_take;
      blk_gate_r   <= order_step(blk_gate, chq_pop, ms_taken, ms_freed);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                 pair_open_r;
  logic [CH_RTAG_W-1:0] pair_rtag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_open_r <= 1'b0;
    end else if (crsp_take) begin
      pair_open_r <= !i_crsp.beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crsp_take) pair_rtag_r <= i_crsp.rtag;
  end

  a_beats_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crsp_valid |-> (pair_open_r ? (i_crsp.beat && (i_crsp.rtag == pair_rtag_r)) :
                                      !i_crsp.beat));

  a_beat1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (crsp_take && !i_crsp.beat) |=> (i_crsp_valid && i_crsp.beat));

  a_chq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chq_push |-> !chq_full);

  a_chq_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chq_pop |-> !chq_empty);

  a_chq_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chq_fast |-> !issue);

  a_sources_this_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_chq_valid || (i_chq.near.ch == 1'(CHAN_ID))) &&
      (!i_ev_valid || (i_ev.ch == 1'(CHAN_ID))) &&
      (!i_rowwr_valid || (i_rowwr.near.ch == 1'(CHAN_ID))) &&
      (!i_fill_valid || (i_fill.near.ch == 1'(CHAN_ID))));

  a_chq_dest_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!chq_empty && !chq_head.write) |-> (chq_head.dest != DEST_EVICT));

  a_chq_head_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !chq_empty |-> ((head_write_r == chq_head.write) &&
                      (head_host_rd_r == (!chq_head.write && (chq_head.dest == DEST_HOST))) &&
                      (head_merge_rd_r == (!chq_head.write && (chq_head.dest == DEST_MERGE)))));

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (b_valid_r && !(out_fast && i_creq_ready)) |-> !out_full);

  a_out_fast_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_creq_valid && out_empty) |-> (!o_creq.write && (o_creq.wmask == '0)));

  a_creq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_creq_valid && !i_creq_ready) |=> (o_creq_valid && $stable(
      o_creq
  )));

  a_rd_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_alloc |-> !rd_held[rd_free_idx]);

  a_crsp_host_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_crsp_valid && (crsp_dest == DEST_HOST)) |-> rd_busy_r[crsp_rd]);

  a_rd_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(rd_count_r) == $countones(rd_held)) && (rd_room_r == rd_search_valid));

  a_rd_pend_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r |-> !rd_busy_r[rd_pend_idx_r]);

  a_crsp_merge_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_crsp_valid && (crsp_dest == DEST_MERGE)) |-> ms_busy_r[crsp_ms]);

  a_crsp_merge_beat_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_crsp_valid && (crsp_dest == DEST_MERGE)) |-> !ms_arrived_r[crsp_ms][i_crsp.beat]);

  a_ev_gate_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ev_valid && !i_ev.first) |-> (ev_gate_r == '0));

  a_gates_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ev_gate_r.ahead <= chq_count_r) && (fill_gate_r.ahead <= chq_count_r) &&
      ((ev_gate_r.merges & ~ms_busy_r) == '0) && ((fill_gate_r.merges & ~ms_busy_r) == '0));

  a_crsp_dest_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_crsp_valid |-> ((crsp_dest inside {DEST_HOST, DEST_MERGE, DEST_EVICT}) ||
                        (DRAM_TAGS && (crsp_dest == DEST_BLOCK))));

  if (DRAM_TAGS) begin : g_blk_check
    a_blk_gate_within_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (blk_gate_r.ahead <= chq_count_r) && ((blk_gate_r.merges & ~ms_busy_r) == '0));

    // Block commands leave with every word written and no hazard release
    a_blk_write_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (b_valid_r && (b_src_r == SRC_BLOCK)) |-> ((build_wmask == '0) && !b_creq_r.hz_valid));

    a_blk_take_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_take |-> i_blk_valid);
  end else begin : g_no_blk_check
    a_blk_none :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_blk_valid);
  end

  // The reserved place is the block input, and no ordinary command names a
  // block destination.
  a_chq_dest_ordinary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_chq_valid && !i_chq.write) |-> (i_chq.dest != DEST_BLOCK));
`endif

endmodule
