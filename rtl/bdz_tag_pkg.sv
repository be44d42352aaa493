// =============================================================================
// bdz_tag_pkg.sv : slice control types and sizes
// =============================================================================

package bdz_tag_pkg;
  import bdz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int UB_DEPTH = 8;
  localparam int UB_STALL_FREE = 4;
  localparam int UB_AGE_W = 7;
  localparam int UB_AGE_LIMIT = 64;
  localparam int RETRY_DEPTH = 8;
  localparam int NODE_W = 7;
  localparam int PLRU_W = 3;
  localparam int PLRU_PACK = 16;
  localparam int TOUCH_ENTRIES = 4096;
  localparam int TOUCH_IDX_W = 12;
  localparam int TOUCH_SIG_W = 16;
  localparam int STRIDE_ENTRIES = 16;
  localparam int PF_ENTRIES = 64;
  localparam int PF_HASH_W = 16;
  localparam int MAINT_SHARE = 8;

  // free resources needed before a new request is admitted
  localparam int ADMIT_ENTRIES = 10;
  localparam int ADMIT_NODES = 6;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    LK_REQ   = 2'd0,
    LK_MAINT = 2'd1,
    LK_FIXUP = 2'd2,
    LK_LINE  = 2'd3
  } lk_kind_e;

  typedef enum logic [1:0] {
    MT_FILL   = 2'd0,
    MT_RMW    = 2'd1,
    MT_VICTIM = 2'd2,
    MT_CLEAN  = 2'd3
  } mt_kind_e;

  // tag entry without check bits, tag kept at the widest size
  typedef struct packed {
    logic [TAG_W_MAX-1:0] tag;
    logic                 valid;
    logic [SECTORS-1:0]   present;
    logic [SECTORS-1:0]   dirty;
  } tag_entry_t;

  // one lookup in the tag pipeline
  typedef struct packed {
    lk_kind_e             kind;
    lreq_t                req;
    maint_req_t           maint;
    logic                 from_replay;
    logic                 from_retry;
    logic [NODE_W-1:0]    node;
    logic [MT_W-1:0]      rp_entry;
    logic [SB_W-1:0]      sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 by_way;
  } lookup_t;

  // one parked request in the wait store
  typedef struct packed {
    logic       is_maint;
    lreq_t      req;
    maint_req_t maint;
  } wait_word_t;

  // tracker entry as seen by the action stage
  typedef struct packed {
    logic                 valid;
    logic                 done;
    mt_kind_e             kind;
    logic [SB_W-1:0]      sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 has_way;
    logic [SECTORS-1:0]   pending;
    logic [SECTORS-1:0]   err;
    logic                 fixup;
    logic                 list_empty;
    logic [NODE_W-1:0]    head;
  } mt_state_t;

  // resources a lookup can be short of, one bit each
  typedef struct packed {
    logic entry;
    logic node;
    logic evict;
    logic line;
  } resource_t;

  // entry allocation from the action stage
  typedef struct packed {
    logic [MT_W-1:0]      id;
    logic                 rearm;
    mt_kind_e             kind;
    logic [SB_W-1:0]      sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 has_way;
    logic [SECTORS-1:0]   pending;
    logic                 row_ok;
    logic                 wb_wait;
    logic                 ch;
    logic [BANK_W-1:0]    bank;
  } mt_alloc_t;

  // outcome of one lookup in S2
  typedef enum logic [4:0] {
    A_NONE,
    A_CANCEL,
    A_UE,
    A_JOIN,
    A_READ_HIT,
    A_WRITE_HIT,
    A_RMW,
    A_WRITE_DIRECT,
    A_FILL,
    A_MERGE,
    A_ALLOC,
    A_BYPASS,
    A_AROUND,
    A_M_INIT,
    A_M_CLEAN,
    A_M_INV,
    A_FIX,
    A_LINE_JOIN,
    A_LINE_ALLOC,
    A_LINE_REJOIN,
    A_LINE_REARM,
    A_LINE_PROBE,
    A_LINE_READ,
    A_INSTALL
  } action_e;

  // ===========================================================================
  // Tag cache
  // ===========================================================================

  localparam int LINE_ENTRIES = 4;
  localparam int LINE_ID_W = $clog2(LINE_ENTRIES);

  // line tag of the held set with even parity over it
  typedef struct packed {
    logic                      valid;
    logic                      dirty;
    logic                      next;
    logic [LINE_TAG_W_MAX-1:0] tag;
    logic                      parity;
  } line_state_t;

  // line entry allocation or re-arm from the action stage
  typedef struct packed {
    logic [MT_W-1:0]      id;
    logic                 rearm;
    logic [SET_W_MAX-1:0] set;
    logic                 old_valid;
    logic [SET_W_MAX-1:0] old_set;
    logic                 dirty;
    logic                 maint;
    logic                 next;
  } line_alloc_t;

  // lookup slots of the tag cache
  typedef enum logic [1:0] {
    LOP_READ    = 2'd0,
    LOP_INSTALL = 2'd1,
    LOP_PROBE   = 2'd2
  } line_op_e;

  // slot fields that travel beside the lookup
  typedef struct packed {
    line_op_e             op;
    logic [SET_W_MAX-1:0] new_set;
    logic [PLRU_W-1:0]    plru;
    logic                 dirty;
    logic                 next;
  } line_slot_t;

  // block fetch to the data side, with the old block when wb is set
  typedef struct packed {
    logic [LINE_ID_W-1:0] id;
    logic                 wb;
    near_addr_t           old_home;
    near_addr_t           new_home;
  } blk_fetch_t;

  // block returned to the tag pipeline, data beside it
  typedef struct packed {
    logic [LINE_ID_W-1:0] id;
    logic [WORDS-1:0]     ue;
    logic                 ce;
  } blk_ret_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic near_addr_t near_of(input logic [SET_W_MAX-1:0] set,
                                         input logic [WAY_W-1:0] way, input logic [COL_W-1:0] col,
                                         input int set_w);
    near_addr_t near;
    near.ch   = chan_of(set, set_w);
    near.bank = bank_of(set, way, set_w);
    near.row  = row_of(set, way, set_w);
    near.col  = col;
    return near;
  endfunction

  // every 64-bit word either fully written or untouched
  function automatic logic whole_words(input logic [SECTOR_STRB_W-1:0] strb);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if ((strb[8*w+:8] != 8'h00) && (strb[8*w+:8] != 8'hFF)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic [TOUCH_IDX_W-1:0] touch_index(input logic [SB_W-1:0] sb);
    return sb[11:0] ^ sb[23:12] ^ {3'b000, sb[32:24]};
  endfunction

  function automatic logic [TOUCH_SIG_W-1:0] touch_signature(input logic [SB_W-1:0] sb);
    return sb[32:17] ^ sb[15:0] ^ {15'd0, sb[16]};
  endfunction

  function automatic logic [PF_HASH_W-1:0] pf_hash(input logic [SADDR_W-1:0] saddr);
    return saddr[15:0] ^ saddr[31:16] ^ {10'd0, saddr[37:32]};
  endfunction

  // tree pseudo-LRU: bit 0 picks the pair, bits 1 and 2 the way in each pair
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next    = bits;
    next[0] = ~way[1];
    if (way[1]) next[2] = ~way[0];
    else next[1] = ~way[0];
    return next;
  endfunction

  function automatic logic [WAY_W-1:0] plru_victim(input logic [PLRU_W-1:0] bits,
                                                   input logic [NUM_WAYS-1:0] allowed);
    logic       right;
    logic       low;
    logic [1:0] pair;
    right = bits[0];
    if (right && !(allowed[2] || allowed[3])) right = 1'b0;
    if (!right && !(allowed[0] || allowed[1])) right = 1'b1;
    pair = right ? allowed[3:2] : allowed[1:0];
    low  = right ? bits[2] : bits[1];
    if (low && !pair[1]) low = 1'b0;
    if (!low && !pair[0]) low = 1'b1;
    return {right, low};
  endfunction

endpackage
