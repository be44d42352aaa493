// =============================================================================
// bdz_dp_pkg.sv : data-side sizes, types and helpers
// =============================================================================

package bdz_dp_pkg;

  import bdz_pkg::*;
  import bdz_tag_pkg::LINE_ID_W;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int FILL_W = 6;
  localparam int MERGE_SLOTS = 4;
  localparam int MERGE_W = 2;
  localparam int CH_OUT_DEPTH = 2;
  localparam int ERRRSP_DEPTH = FARQ_DEPTH;
  localparam int EV_RING = 32;
  localparam int RING_W = 5;
  localparam int EV_TRACK = 4;
  localparam int EV_TRACK_W = 2;
  localparam int EV_BURSTS = 32;
  localparam int PFQ_DEPTH = 4;
  localparam int FAR_WIDS = 32;
  localparam int FAR_WID_W = 5;
  localparam int WQ_DEPTH = 4;
  localparam int WOUT_DEPTH = 4;
  localparam int BURST_N_W = 3;
  localparam int GATHER_WINDOW = 8;
  localparam int GATHER_AGE_W = $clog2(GATHER_WINDOW);
  localparam int GATHER_WIDS = 8;
  localparam int RD_SLOTS = 64;
  localparam int RD_SLOT_W = 6;
  localparam int CHQ_CNT_W = $clog2(CHQ_DEPTH + 1);

  // error sources of the data side: datapath channel 0 and 1, eviction
  // engine, far reads, far writes
  localparam int DATA_ERR_SRC = 5;

  // ===========================================================================
  // Channel read tag
  // ===========================================================================

  localparam int RTAG_DEST_LSB = CH_RTAG_W - 2;
  localparam int RTAG_RD_LSB = RSLOT_W + PORT_W;

  // host reads also name their entry in the channel's read table
  function automatic logic [CH_RTAG_W-1:0] rtag_host(input logic [PORT_W-1:0] port,
                                                     input logic [RSLOT_W-1:0] rslot,
                                                     input logic [RD_SLOT_W-1:0] rd_slot);
    logic [CH_RTAG_W-1:0] rtag;
    rtag = '0;
    rtag[RTAG_DEST_LSB+:2] = DEST_HOST;
    rtag[RTAG_RD_LSB+:RD_SLOT_W] = rd_slot;
    rtag[RSLOT_W+:PORT_W] = port;
    rtag[RSLOT_W-1:0] = rslot;
    return rtag;
  endfunction

  function automatic logic [CH_RTAG_W-1:0] rtag_slot(input rdest_e dest,
                                                     input logic [RING_W-1:0] slot);
    logic [CH_RTAG_W-1:0] rtag;
    rtag = '0;
    rtag[RTAG_DEST_LSB+:2] = dest;
    rtag[RING_W-1:0] = slot;
    return rtag;
  endfunction

  // Block reads of the tag cache use the one destination code left free
  localparam rdest_e DEST_BLOCK = rdest_e'(2'd3);

  // ===========================================================================
  // Interfaces between data-side units
  // ===========================================================================

  // fill sector ready to be written into its row
  typedef struct packed {
    logic [FILL_W-1:0]       slot;
    near_addr_t              near;
    logic [MT_W-1:0]         mt_entry;
    logic [SECTOR_IDX_W-1:0] sector;
    logic                    demand_write;
    logic [WSLOT_W-1:0]      wslot;
  } fill_cand_t;

  // demand sector complete in the fill buffer
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    logic               err;
    logic [FILL_W-1:0]  slot;
  } far_rsp_t;

  // one dirty-sector read of the eviction engine
  typedef struct packed {
    logic              first;
    logic              ch;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [RING_W-1:0] slot;
  } ev_rd_t;

  // one decoded beat for the eviction buffer
  typedef struct packed {
    logic [RING_W-1:0] slot;
    logic              beat;
    logic              ce;
    logic              ue;
    logic [DATA_W-1:0] data;
  } ev_beat_t;

  // run of contiguous dirty sectors ready to drain
  typedef struct packed {
    logic [SB_W-1:0]         sb;
    logic [SECTOR_IDX_W-1:0] first;
    logic [BURST_N_W-1:0]    count;
    logic [RING_W-1:0]       slot;
    logic [EV_TRACK_W-1:0]   desc;
  } ev_burst_t;

  // block WR or RD at a home, or an initialization WR
  typedef struct packed {
    logic                 write;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [LINE_ID_W-1:0] id;
  } blk_cmd_t;

  // one corrected beat of a block read
  typedef struct packed {
    logic [LINE_ID_W-1:0]      id;
    logic                      beat;
    logic [WORDS_PER_BEAT-1:0] ue;
    logic                      ce;
    logic [DATA_W-1:0]         data;
  } blk_beat_t;

  // ===========================================================================
  // Channel-queue order
  // ===========================================================================

  // What one channel's queue and merge slots do in a cycle
  typedef struct packed {
    logic [CHQ_CNT_W-1:0]   count;
    logic                   push;
    logic                   pop;
    logic [MERGE_SLOTS-1:0] busy;
    logic [MERGE_SLOTS-1:0] merge;
    logic [MERGE_SLOTS-1:0] freed;
  } chq_order_t;

  // Commands still owed ahead of an eviction read, fill or row write: queue
  // entries, counted down as the head leaves, and the merge slots whose
  // writes have not yet left.
  typedef struct packed {
    logic [CHQ_CNT_W-1:0]   ahead;
    logic [MERGE_SLOTS-1:0] merges;
  } order_gate_t;

  // Gate of a command first offered in this cycle, with or without the
  // queue's push of the same cycle counted ahead of it
  function automatic order_gate_t order_snap(input logic [CHQ_CNT_W-1:0] count, input logic push,
                                             input logic [MERGE_SLOTS-1:0] busy);
    order_gate_t gate;
    gate.ahead  = count + CHQ_CNT_W'(push);
    gate.merges = busy;
    return gate;
  endfunction

  function automatic order_gate_t order_step(input order_gate_t gate, input logic pop,
                                             input logic [MERGE_SLOTS-1:0] merge,
                                             input logic [MERGE_SLOTS-1:0] freed);
    order_gate_t next;
    logic        owed_pop;
    owed_pop    = pop && (gate.ahead != '0);
    next.ahead  = gate.ahead - CHQ_CNT_W'(owed_pop);
    next.merges = (gate.merges & ~freed) | (owed_pop ? merge : '0);
    return next;
  endfunction

  // ===========================================================================
  // Near location to set and way
  // ===========================================================================

  // Inverse of the placement functions in bdz_pkg.
  function automatic logic [WAY_W-1:0] way_of_row(input logic [ROW_W-1:0] row, input int set_w);
    return row[(set_w-5)+:WAY_W];
  endfunction

  function automatic logic [SET_W_MAX-1:0] set_of_near(
      input logic ch, input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row, input int set_w);
    logic [SET_W_MAX-1:0] set;
    logic [   BANK_W-1:0] fold;
    logic [    WAY_W-1:0] way;
    logic                 parity;
    set  = '0;
    fold = '0;
    way  = row[(set_w-5)+:WAY_W];
    for (int i = 5; i < SET_W_MAX; i++) begin
      if (i < set_w) set[i] = row[i-5];
    end
    for (int i = 5; i < SET_W_MAX; i++) begin
      if (i < set_w) fold[(i-5)%4] = fold[(i-5)%4] ^ set[i];
    end
    set[4:1] = (bank - {way, 2'b00}) ^ fold;
    parity   = ch;
    for (int i = 1; i < SET_W_MAX; i += 2) begin
      if (i < set_w) parity = parity ^ set[i];
    end
    set[0] = parity;
    return set;
  endfunction

  // ===========================================================================
  // Tag block homes
  // ===========================================================================

  // Tag rows are the way-3 rows of the reserved sets, whose top five set
  // bits are ones. The row and bank hold u = set[S-1:6], the column holds
  // set[5:1], and set[0] follows from the home channel, which is never the
  // channel of the set's own ways.
  localparam logic [WAY_W-1:0] HOME_WAY = 2'd3;

  // tag row r of a channel: bank r[3:0], row {11, 11111, r[S-7:4]}
  function automatic logic [ROW_W-1:0] home_row(input logic [SET_W_MAX-1:0] row_idx,
                                                input int set_w);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int i = 0; i < ROW_W; i++) begin
      if (i < set_w - 10) row[i] = row_idx[i+4];
      else if (i < set_w - 3) row[i] = 1'b1;
    end
    return row;
  endfunction

  // Set whose tag block lives at a home of channel ch within the slice. The
  // row and bank name the reserved set r, which lies in channel ch, and
  // r[S-6:1] holds set[S-1:6].
  function automatic logic [SET_W_MAX-1:0] set_of_home(
      input logic ch, input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
      input logic [COL_W-1:0] col, input int set_w);
    logic [SET_W_MAX-1:0] reserved;
    logic [SET_W_MAX-1:0] set;
    logic                 parity;
    reserved = set_of_near(ch, bank, row, set_w);
    set      = '0;
    for (int i = 6; i < SET_W_MAX; i++) begin
      if (i < set_w) set[i] = reserved[i-5];
    end
    set[5:1] = col;
    parity   = !ch;
    for (int i = 1; i < SET_W_MAX; i += 2) begin
      if (i < set_w) parity = parity ^ set[i];
    end
    set[0] = parity;
    return set;
  endfunction

endpackage
