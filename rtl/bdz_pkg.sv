// =============================================================================
// bdz_pkg.sv : shared sizes, types and placement functions
// =============================================================================

package bdz_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // host and far AXI
  localparam int ADDR_W = 44;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int ID_W = 8;
  localparam int PART_W = 4;
  localparam int CACHE_W = 4;
  localparam int LEN_W = 8;
  localparam int FAR_ID_W = 6;
  localparam int NUM_PORTS = 4;
  localparam int PORT_W = 2;
  localparam int NUM_FAR = 2;

  // outstanding limits
  localparam int HOST_RD_OUT = 32;
  localparam int HOST_WR_OUT = 32;
  localparam int FAR_RD_OUT = 64;
  localparam int FAR_WR_OUT = 32;
  localparam int FAR_BURST_MAX = 4;

  // cache geometry
  localparam int NUM_SLICES = 2;
  localparam int SLICE_W = 1;
  localparam int NUM_WAYS = 4;
  localparam int WAY_W = 2;
  localparam int SB_W = 33;
  localparam int SECTOR_IDX_W = 5;
  localparam int SECTORS = 32;
  localparam int SADDR_W = SB_W + SECTOR_IDX_W;
  localparam int SET_W_MAX = 18;
  localparam int SET_W_MIN = 5;
  localparam int TAG_W_MAX = SB_W - 1 - SET_W_MIN;
  localparam int NUM_PARTS = 16;

  // tag cache and tag blocks in DRAM
  localparam int NUM_SETS_MIN = 32;
  localparam int NUM_SETS_MAX = 262144;
  localparam int TAG_CACHE_MIN = 256;
  localparam int TAG_CACHE_MAX = 16384;
  localparam int DRAM_TAG_SETS_MIN = 4096;
  localparam int LINE_W_MAX = 14;
  localparam int LINE_TAG_W_MAX = SET_W_MAX - 8;
  localparam int RESERVED_SET_BITS = 5;
  localparam int BLOCK_ENTRY_STRIDE = 128;
  localparam int BLOCK_ENTRY_MAX = 120;
  localparam int BLOCK_PLRU_LSB = 120;
  localparam int BLOCK_PLRU_W = 3;

  // sector data
  localparam int BEATS = 2;
  localparam int SECTOR_BITS = BEATS * DATA_W;
  localparam int SECTOR_STRB_W = SECTOR_BITS / 8;
  localparam int WORD_W = 64;
  localparam int WORDS_PER_BEAT = DATA_W / WORD_W;
  localparam int WORDS = BEATS * WORDS_PER_BEAT;
  localparam int CHECK_W = 8;
  localparam int BEAT_CHECK_W = WORDS_PER_BEAT * CHECK_W;
  localparam int SECTOR_CHECK_W = WORDS * CHECK_W;

  // stacked DRAM
  localparam int NUM_CHANNELS = 4;
  localparam int CHAN_W = 2;
  localparam int CH_PER_SLICE = 2;
  localparam int NUM_BANKS = 16;
  localparam int BANK_W = 4;
  localparam int ROW_W = 15;
  localparam int COL_W = 5;
  localparam int CMD_W = 4;

  // slice resources
  localparam int RSLOT_W = 7;
  localparam int WTAG_W = 5;
  localparam int WSLOTS = 64;
  localparam int WSLOT_W = 6;
  localparam int MT_ENTRIES = 64;
  localparam int MT_W = 6;
  localparam int WAIT_ENTRIES = 128;
  localparam int FILL_SLOTS = 64;
  localparam int CHQ_DEPTH = 16;
  localparam int FARQ_DEPTH = 16;
  localparam int CH_RTAG_W = 24;
  localparam int EVQ_DEPTH = 2;
  localparam int ROWWR_DEPTH = 4;
  localparam int REQ_CREDITS = 2;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // AXI burst types
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // poison pattern on the check bits of one word
  localparam logic [CHECK_W-1:0] POISON_CHECK = 8'b0000_0011;

  // ===========================================================================
  // Stacked-DRAM commands
  // ===========================================================================

  typedef enum logic [CMD_W-1:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREA  = 4'd5,
    CMD_REFAB = 4'd6,
    CMD_REFPB = 4'd7,
    CMD_PDE   = 4'd8,
    CMD_PDX   = 4'd9,
    CMD_SRE   = 4'd10,
    CMD_SRX   = 4'd11
  } dram_cmd_e;

  // ===========================================================================
  // Configuration from the registers
  // ===========================================================================

  typedef struct packed {
    logic [5:0]  t_rcd;
    logic [5:0]  t_rp;
    logic [5:0]  t_ras;
    logic [6:0]  t_rc;
    logic [4:0]  t_rl;
    logic [4:0]  t_wl;
    logic [3:0]  t_ccd;
    logic [3:0]  t_rrd;
    logic [5:0]  t_faw;
    logic [5:0]  t_wr;
    logic [4:0]  t_rtp;
    logic [4:0]  t_wtr;
    logic [4:0]  t_rtw;
    logic [11:0] t_refi;
    logic [8:0]  t_rfcab;
    logic [7:0]  t_rfcpb;
    logic [4:0]  t_xp;
    logic [8:0]  t_xs;
    logic [3:0]  t_cke;
    logic [9:0]  t_init;
  } dram_timing_t;

  localparam dram_timing_t DRAM_TIMING_DEFAULT = '{
      t_rcd   : 6'd7,
      t_rp    : 6'd7,
      t_ras   : 6'd15,
      t_rc    : 7'd22,
      t_rl    : 5'd8,
      t_wl    : 5'd3,
      t_ccd   : 4'd2,
      t_rrd   : 4'd2,
      t_faw   : 6'd12,
      t_wr    : 6'd7,
      t_rtp   : 5'd3,
      t_wtr   : 5'd4,
      t_rtw   : 5'd8,
      t_refi  : 12'd1755,
      t_rfcab : 9'd160,
      t_rfcpb : 8'd72,
      t_xp    : 5'd4,
      t_xs    : 9'd170,
      t_cke   : 4'd3,
      t_init  : 10'd64
  };

  typedef struct packed {
    dram_timing_t tm;
    logic [9:0]   age_cap;
    logic [7:0]   row_idle;
    logic [5:0]   wr_hi;
    logic [5:0]   wr_lo;
    logic [3:0]   ref_postpone;
    logic         pd_enable;
    logic [9:0]   pd_idle;
    logic         sr_enable;
    logic [15:0]  sr_idle;
  } chan_cfg_t;

  typedef struct packed {
    logic [NUM_PARTS-1:0][NUM_WAYS-1:0] part_mask;
    logic                               alloc_on_hint;
    logic                               alloc_on_touch;
    logic                               pf_enable;
    logic [3:0]                         pf_threshold;
  } slice_cfg_t;

  // ===========================================================================
  // Sector requests
  // ===========================================================================

  // host port to router; write data and strobes travel beside it
  typedef struct packed {
    logic [SADDR_W-1:0] saddr;
    logic               write;
    logic               alloc;
    logic [PART_W-1:0]  part;
    logic [RSLOT_W-1:0] rslot;
    logic [WTAG_W-1:0]  wtag;
  } sreq_t;

  // router to slice and inside the slice; write data sits in the write buffer
  typedef struct packed {
    sreq_t                    req;
    logic [PORT_W-1:0]        port;
    logic [WSLOT_W-1:0]       wslot;
    logic [SECTOR_STRB_W-1:0] strb;
  } lreq_t;

  // ===========================================================================
  // Responses towards the host ports
  // ===========================================================================

  // one read beat into a port's return buffer
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    logic               beat;
    logic               err;
    logic [DATA_W-1:0]  data;
  } rbeat_t;

  // one write sector has passed its lookup
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [WTAG_W-1:0] wtag;
    logic              err;
  } wdone_t;

  // ===========================================================================
  // Slice control to slice data
  // ===========================================================================

  typedef enum logic [1:0] {
    DEST_HOST  = 2'd0,
    DEST_MERGE = 2'd1,
    DEST_EVICT = 2'd2
  } rdest_e;

  // near location of one sector
  typedef struct packed {
    logic              ch;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } near_addr_t;

  // channel queue entry from the action stage
  typedef struct packed {
    logic               write;
    near_addr_t         near;
    logic [WSLOT_W-1:0] wslot;
    rdest_e             dest;
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    logic [MT_W-1:0]    mt_entry;
    logic [SADDR_W-1:0] saddr;
    logic               lookup_hit;
  } chq_t;

  typedef enum logic [1:0] {
    FAR_FILL     = 2'd0,
    FAR_PREFETCH = 2'd1,
    FAR_BYPASS   = 2'd2,
    FAR_AROUND   = 2'd3
  } far_kind_e;

  // far request queue entry
  typedef struct packed {
    far_kind_e          kind;
    logic [SADDR_W-1:0] saddr;
    near_addr_t         near;
    logic [MT_W-1:0]    mt_entry;
    logic               demand_read;
    logic               demand_write;
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
    logic [WSLOT_W-1:0] wslot;
  } farq_t;

  // full-sector write into an owned row, held until the row is writable
  typedef struct packed {
    near_addr_t         near;
    logic [MT_W-1:0]    mt_entry;
    logic [WSLOT_W-1:0] wslot;
  } rowwr_t;

  // victim or clean write-back of one superblock
  typedef struct packed {
    logic [SB_W-1:0]    sb;
    near_addr_t         near;
    logic [SECTORS-1:0] dirty;
    logic [MT_W-1:0]    owner;
    logic [MT_W-1:0]    row_entry;
  } evict_t;

  // error response with no data (uncorrectable tag error)
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [RSLOT_W-1:0] rslot;
  } errrsp_t;

  // one sector operation of a tracker entry is finished
  typedef struct packed {
    logic [MT_W-1:0]         mt_entry;
    logic [SECTOR_IDX_W-1:0] sector;
    logic                    err;
  } mt_done_t;

  // ===========================================================================
  // Slice data to channel scheduler
  // ===========================================================================

  typedef struct packed {
    logic                 write;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [WORDS-1:0]     wmask;
    logic                 hz_valid;
    logic [WSLOT_W-1:0]   wslot;
    logic [CH_RTAG_W-1:0] rtag;
    logic                 lookup_hit;
  } creq_t;

  typedef struct packed {
    logic [CH_RTAG_W-1:0]    rtag;
    logic                    beat;
    logic [BEAT_CHECK_W-1:0] check;
    logic [DATA_W-1:0]       data;
  } crsp_t;

  // ===========================================================================
  // Maintenance
  // ===========================================================================

  typedef enum logic [1:0] {
    MOP_CLEAN     = 2'd0,
    MOP_CLEAN_INV = 2'd1,
    MOP_INIT      = 2'd2
  } maint_op_e;

  // one maintenance lookup: by set and way, or by superblock
  typedef struct packed {
    maint_op_e            op;
    logic                 by_sb;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [SB_W-1:0]      sb;
  } maint_req_t;

  // ===========================================================================
  // Events for counters and the error log
  // ===========================================================================

  typedef struct packed {
    logic act;
    logic rd;
    logic wr;
    logic refab;
    logic refpb;
    logic postpone;
    logic idle_up;
    logic pd;
    logic sr;
    logic row_hit;
  } chan_event_t;

  typedef struct packed {
    logic lookup;
    logic hit;
    logic miss;
    logic alloc;
    logic evict;
    logic far_rd_demand;
    logic far_rd_prefetch;
    logic far_wr;
    logic pf_throttled;
    logic line_hit;
    logic line_miss;
    logic line_wb;
    logic line_next;
  } slice_event_t;

  typedef enum logic [2:0] {
    ERR_TAG_CE    = 3'd0,
    ERR_TAG_UE    = 3'd1,
    ERR_DATA_CE   = 3'd2,
    ERR_DATA_UE   = 3'd3,
    ERR_FAR_RD    = 3'd4,
    ERR_FAR_WR    = 3'd5,
    ERR_LINE_LOST = 3'd6
  } err_type_e;

  typedef struct packed {
    logic                 valid;
    err_type_e            kind;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [SADDR_W-1:0]   saddr;
  } err_event_t;

  // error event lanes per slice (tag pipeline, then five data-side sources),
  // each giving at most one event per cycle
  localparam int SLICE_ERR_LANES = 6;

  // ===========================================================================
  // Placement
  // ===========================================================================

  function automatic logic [SB_W-1:0] sb_of(input logic [SADDR_W-1:0] saddr);
    return saddr[SADDR_W-1:SECTOR_IDX_W];
  endfunction

  function automatic logic [SECTOR_IDX_W-1:0] sector_of(input logic [SADDR_W-1:0] saddr);
    return saddr[SECTOR_IDX_W-1:0];
  endfunction

  function automatic logic slice_of(input logic [SB_W-1:0] sb);
    return ^sb;
  endfunction

  // set = SB[S:1] ^ SB[2S:S+1], bits above SB[32] read as zero
  function automatic logic [SET_W_MAX-1:0] set_of(input logic [SB_W-1:0] sb, input int set_w);
    logic [SET_W_MAX-1:0] set;
    set = '0;
    for (int i = 0; i < SET_W_MAX; i++) begin
      if (i < set_w) set[i] = sb[i+1];
      if (i < set_w && i + 1 + set_w < SB_W) set[i] = set[i] ^ sb[i+1+set_w];
    end
    return set;
  endfunction

  // Set fields are SET_W_MAX wide, and only the build's SET_W bits are kept
  // where a set enters a register loop, so the bits above fold away.
  function automatic logic [SET_W_MAX-1:0] set_trim(input logic [SET_W_MAX-1:0] set,
                                                    input int set_w);
    logic [SET_W_MAX-1:0] kept;
    kept = '0;
    for (int i = 0; i < SET_W_MAX; i++) begin
      if (i < set_w) kept[i] = set[i];
    end
    return kept;
  endfunction

  // tag = SB[32:S+1]
  function automatic logic [TAG_W_MAX-1:0] tag_of(input logic [SB_W-1:0] sb, input int set_w);
    logic [TAG_W_MAX-1:0] tag;
    tag = '0;
    for (int i = 0; i < TAG_W_MAX; i++) begin
      if (i + set_w + 1 < SB_W) tag[i] = sb[i+set_w+1];
    end
    return tag;
  endfunction

  // channel within the slice: set[0] ^ odd bits of set
  function automatic logic chan_of(input logic [SET_W_MAX-1:0] set, input int set_w);
    logic c;
    c = set[0];
    for (int i = 1; i < SET_W_MAX; i += 2) begin
      if (i < set_w) c = c ^ set[i];
    end
    return c;
  endfunction

  // bank = ((set[4:1] ^ F) + 4 * way) mod 16, F folds set[S-1:5]
  function automatic logic [BANK_W-1:0] bank_of(input logic [SET_W_MAX-1:0] set,
                                                input logic [WAY_W-1:0] way, input int set_w);
    logic [BANK_W-1:0] fold;
    fold = '0;
    for (int i = 5; i < SET_W_MAX; i++) begin
      if (i < set_w) fold[(i-5)%4] = fold[(i-5)%4] ^ set[i];
    end
    return (set[4:1] ^ fold) + {way, 2'b00};
  endfunction

  // row = {way, set[S-1:5]}
  function automatic logic [ROW_W-1:0] row_of(input logic [SET_W_MAX-1:0] set,
                                              input logic [WAY_W-1:0] way, input int set_w);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int i = 0; i < ROW_W - WAY_W; i++) begin
      if (i + 5 < set_w) row[i] = set[i+5];
    end
    row[(set_w-5)+:WAY_W] = way;
    return row;
  endfunction

  // superblock rebuilt from tag, set and slice
  function automatic logic [SB_W-1:0] sb_from(input logic [TAG_W_MAX-1:0] tag,
                                              input logic [SET_W_MAX-1:0] set, input logic slice,
                                              input int set_w);
    logic [SB_W-1:0] sb;
    sb = '0;
    for (int i = 0; i < TAG_W_MAX; i++) begin
      if (i + set_w + 1 < SB_W) sb[i+set_w+1] = tag[i];
    end
    for (int i = 0; i < SET_W_MAX; i++) begin
      if (i < set_w) sb[i+1] = set[i];
      if (i < set_w && i + 1 + set_w < SB_W) sb[i+1] = sb[i+1] ^ sb[i+1+set_w];
    end
    sb[0] = slice ^ (^sb[SB_W-1:1]);
    return sb;
  endfunction

  // ===========================================================================
  // Tags in DRAM
  // ===========================================================================

  // home of a set's tag block: channel of the block, bank, row and column
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } home_t;

  function automatic logic power_of_two(input int value);
    return (value > 0) && ((value & (value - 1)) == 0);
  endfunction

  function automatic logic build_legal(input int num_sets, input int tag_cache_sets);
    logic legal;
    legal = power_of_two(num_sets) && (num_sets >= NUM_SETS_MIN) && (num_sets <= NUM_SETS_MAX);
    legal = legal && power_of_two(tag_cache_sets) && (tag_cache_sets >= TAG_CACHE_MIN) &&
        (tag_cache_sets <= TAG_CACHE_MAX);
    if (num_sets > tag_cache_sets) legal = legal && (num_sets >= DRAM_TAG_SETS_MIN);
    return legal;
  endfunction

  // a build with more sets than tag-cache lines keeps its tags in DRAM
  function automatic logic dram_tags_of(input int num_sets, input int tag_cache_sets);
    return num_sets > tag_cache_sets;
  endfunction

  // LINE_W = log2(min(NUM_SETS, TAG_CACHE_SETS))
  function automatic int line_w_of(input int num_sets, input int tag_cache_sets);
    return $clog2((num_sets < tag_cache_sets) ? num_sets : tag_cache_sets);
  endfunction

  // line = set[LINE_W-1:0]
  function automatic logic [LINE_W_MAX-1:0] line_of(input logic [SET_W_MAX-1:0] set,
                                                    input int line_w);
    logic [LINE_W_MAX-1:0] line;
    line = '0;
    for (int i = 0; i < LINE_W_MAX; i++) begin
      if (i < line_w) line[i] = set[i];
    end
    return line;
  endfunction

  // line tag = set[S-1:LINE_W]
  function automatic logic [LINE_TAG_W_MAX-1:0] line_tag_of(input logic [SET_W_MAX-1:0] set,
                                                            input int set_w, input int line_w);
    logic [LINE_TAG_W_MAX-1:0] line_tag;
    line_tag = '0;
    for (int i = 0; i < LINE_TAG_W_MAX; i++) begin
      if (i + line_w < set_w) line_tag[i] = set[i+line_w];
    end
    return line_tag;
  endfunction

  // set rebuilt from its line and line tag
  function automatic logic [SET_W_MAX-1:0] set_from_line(input logic [LINE_W_MAX-1:0] line,
                                                         input logic [LINE_TAG_W_MAX-1:0] line_tag,
                                                         input int set_w, input int line_w);
    logic [SET_W_MAX-1:0] set;
    set = '0;
    for (int i = 0; i < SET_W_MAX; i++) begin
      if (i < line_w) set[i] = line[i];
      else if (i < set_w) set[i] = line_tag[i-line_w];
    end
    return set;
  endfunction

  // Stored tag field {line tag, tag}, 32 - LINE_W bits. Without DRAM tags the
  // line tag is empty and the field is the tag.
  function automatic logic [TAG_W_MAX-1:0] stored_tag_of(input logic [TAG_W_MAX-1:0] tag,
                                                         input logic [SET_W_MAX-1:0] set,
                                                         input int set_w, input int line_w);
    logic [TAG_W_MAX-1:0] field;
    logic [LINE_TAG_W_MAX-1:0] line_tag;
    field    = '0;
    line_tag = line_tag_of(set, set_w, line_w);
    for (int i = 0; i < TAG_W_MAX; i++) begin
      if (i < SB_W - 1 - set_w) field[i] = tag[i];
      else if (i < SB_W - 1 - line_w) field[i] = line_tag[i-(SB_W-1-set_w)];
    end
    return field;
  endfunction

  function automatic logic [LINE_TAG_W_MAX-1:0] stored_line_tag(input logic [TAG_W_MAX-1:0] field,
                                                                input int set_w, input int line_w);
    logic [LINE_TAG_W_MAX-1:0] line_tag;
    line_tag = '0;
    for (int i = 0; i < LINE_TAG_W_MAX; i++) begin
      if (i + line_w < set_w) line_tag[i] = field[i+SB_W-1-set_w];
    end
    return line_tag;
  endfunction

  // Reserved set: top five set bits all ones, in a DRAM-tag build only. Its
  // way 3 holds tag blocks and is never looked up or allocated.
  function automatic logic reserved_set(input logic [SET_W_MAX-1:0] set, input int set_w,
                                        input int line_w);
    logic reserved;
    reserved = set_w > line_w;
    for (int i = 0; i < SET_W_MAX; i++) begin
      if (i < set_w && i >= set_w - RESERVED_SET_BITS) reserved = reserved && set[i];
    end
    return reserved;
  endfunction

  // Home of the tag block of set s in slice q, in the way-3 row of reserved
  // set r = {5'b11111, s[S-1:6], r0} in the other channel of the slice.
  function automatic home_t home_of(input logic [SET_W_MAX-1:0] set, input logic slice,
                                    input int set_w);
    home_t                 home;
    logic                  other;
    logic  [SET_W_MAX-1:0] reserved;
    other    = !chan_of(set, set_w);
    reserved = '0;
    for (int i = 1; i < SET_W_MAX; i++) begin
      if (i < set_w - RESERVED_SET_BITS) reserved[i] = set[i+5];
      else if (i < set_w) reserved[i] = 1'b1;
    end
    reserved[0] = other ^ chan_of(reserved, set_w);
    home.chan   = {slice, other};
    home.bank   = bank_of(reserved, 2'd3, set_w);
    home.row    = row_of(reserved, 2'd3, set_w);
    home.col    = set[5:1];
    return home;
  endfunction

  // next superblock of a unit-stride stream in the same slice
  function automatic logic [SB_W-1:0] next_line_sb(input logic [SB_W-1:0] sb);
    logic [SB_W-1:0] next;
    next[SB_W-1:1] = sb[SB_W-1:1] + 1'b1;
    next[0]        = slice_of(sb) ^ (^next[SB_W-1:1]);
    return next;
  endfunction

  // Tag block: entry w at [128 w +: code word], pseudo-LRU bits in the gap
  // after entry 0, every other bit zero.
  function automatic logic [SECTOR_BITS-1:0] block_pack(
      input logic [NUM_WAYS-1:0][BLOCK_ENTRY_MAX-1:0] entries, input logic [BLOCK_PLRU_W-1:0] plru,
      input int code_w);
    logic [SECTOR_BITS-1:0] block;
    block = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int i = 0; i < BLOCK_ENTRY_MAX; i++) begin
        if (i < code_w) block[BLOCK_ENTRY_STRIDE*w+i] = entries[w][i];
      end
    end
    block[BLOCK_PLRU_LSB+:BLOCK_PLRU_W] = plru;
    return block;
  endfunction

  function automatic logic [BLOCK_ENTRY_MAX-1:0] block_entry(
      input logic [SECTOR_BITS-1:0] block, input logic [WAY_W-1:0] way, input int code_w);
    logic [BLOCK_ENTRY_MAX-1:0] entry;
    logic [BLOCK_ENTRY_STRIDE-1:0] slot;
    entry = '0;
    slot  = block[BLOCK_ENTRY_STRIDE*way+:BLOCK_ENTRY_STRIDE];
    for (int i = 0; i < BLOCK_ENTRY_MAX; i++) begin
      if (i < code_w) entry[i] = slot[i];
    end
    return entry;
  endfunction

  // 64-bit words that hold entry w
  function automatic logic [WORDS-1:0] block_entry_words(input logic [WAY_W-1:0] way);
    return WORDS'(2'b11) << (2 * way);
  endfunction

  // ===========================================================================
  // SECDED code
  // ===========================================================================

  localparam int SECDED_CHECK_MAX = 8;

  // check bits of a Hsiao code over data_w bits
  function automatic int secded_check_w(input int data_w);
    int width;
    width = 4;
    while (((1 << (width - 1)) - width) < data_w) begin
      width++;
    end
    return width;
  endfunction

  // Column index of the parity-check matrix is the index-th vector of odd
  // weight three or more, in order of weight and then value.
  function automatic logic [SECDED_CHECK_MAX-1:0] secded_column(input int index, input int check_w);
    int column;
    column = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (column == index) begin
            return SECDED_CHECK_MAX'(value);
          end
          column++;
        end
      end
    end
    return '0;
  endfunction

endpackage
