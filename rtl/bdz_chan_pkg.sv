// =============================================================================
// bdz_chan_pkg.sv : channel scheduler sizes, types and helpers
// =============================================================================

package bdz_chan_pkg;

  import bdz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int QUEUE_DEPTH = 32;
  localparam int QCOUNT_W = 6;
  localparam int WBUF_SLOTS = 64;
  localparam int WBUF_SLOT_W = 6;
  localparam int WBUF_WIDTH = DATA_W + BEAT_CHECK_W;
  localparam int WR_INFLIGHT = 16;
  localparam int RSP_READS = 8;
  localparam int RSP_BEATS = 2 * RSP_READS;
  localparam int CREDIT_W = 4;
  localparam int AGE_W = 10;
  localparam int CHAN_CNT_W = 10;
  localparam int IDLE_W = 16;
  localparam int ROW_IDLE_W = 8;
  localparam int REFI_W = 12;
  localparam int OWED_W = 5;
  localparam int WL_MAX = 32;

  // Owed refreshes are capped here whatever the register says, because the
  // DRAM fails a bank that owes ten.
  localparam int POSTPONE_MAX = 8;

  // The first refresh interval is shortened by this much so the owed counts
  // here change one cycle ahead of the DRAM's, as they do for a refresh
  // command that still has to pass the pin register. Both counts then agree
  // at every edge, and SRX can clear them alike.
  localparam int REFI_LEAD = 2;

  // A refresh that could still be postponed waits this long after a wake
  // hint. A read hit in a DRAM-tag build reaches its data channel about 50
  // cycles after its hint when the tag block must be fetched first.
  localparam int WAKE_HOLD = 64;
  localparam int WAKE_W = 7;

  // An empty queue closes no row for idleness this long after a wake hint.
  // An unloaded read reaches its channel four cycles after its first hint.
  localparam int ROW_WAKE_HOLD = 8;
  localparam int ROW_WAKE_W = 4;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    PWR_UP = 2'd0,
    PWR_PD = 2'd1,
    PWR_SR = 2'd2
  } chan_power_e;

  // one queued request
  typedef struct packed {
    logic                   write;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_W-1:0]       col;
    logic [WORDS-1:0]       wmask;
    logic                   hz_valid;
    logic [WSLOT_W-1:0]     wslot;
    logic [CH_RTAG_W-1:0]   rtag;
    logic [WBUF_SLOT_W-1:0] slot;
    logic                   opened;
    logic                   lookup_hit;
  } chan_entry_t;

  // command chosen this cycle, seen by every part of the scheduler
  typedef struct packed {
    dram_cmd_e         cmd;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } chan_issue_t;

  // the same command decoded, one bit per bank for each bank command (PREA
  // sets every bank's PRE) and one bit for each channel command
  typedef struct packed {
    logic [NUM_BANKS-1:0] act;
    logic [NUM_BANKS-1:0] pre;
    logic [NUM_BANKS-1:0] rd;
    logic [NUM_BANKS-1:0] wr;
    logic [NUM_BANKS-1:0] refpb;
    logic                 any_act;
    logic                 any_rd;
    logic                 any_wr;
    logic                 any_refpb;
    logic                 prea;
    logic                 refab;
    logic                 pdx;
    logic                 srx;
    logic                 power_entry;
  } chan_decoded_t;

  // timer loads, each a wait of T cycles held as T - 1
  typedef struct packed {
    logic [CHAN_CNT_W-1:0] rcd;
    logic [CHAN_CNT_W-1:0] rp;
    logic [CHAN_CNT_W-1:0] ras;
    logic [CHAN_CNT_W-1:0] rc;
    logic [CHAN_CNT_W-1:0] ccd;
    logic [CHAN_CNT_W-1:0] rrd;
    logic [CHAN_CNT_W-1:0] faw;
    logic [CHAN_CNT_W-1:0] wr_pre;
    logic [CHAN_CNT_W-1:0] rtp;
    logic [CHAN_CNT_W-1:0] wr_rd;
    logic [CHAN_CNT_W-1:0] rtw;
    logic [CHAN_CNT_W-1:0] rfcab;
    logic [CHAN_CNT_W-1:0] rfcpb;
    logic [CHAN_CNT_W-1:0] xp;
    logic [CHAN_CNT_W-1:0] xs;
    logic [CHAN_CNT_W-1:0] cke;
  } chan_waits_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // down-counter step that also takes a new minimum wait
  function automatic logic [CHAN_CNT_W-1:0] wait_next(
      input logic [CHAN_CNT_W-1:0] count, input logic load, input logic [CHAN_CNT_W-1:0] value);
    logic [CHAN_CNT_W-1:0] step;
    step = (count != '0) ? count - CHAN_CNT_W'(1) : '0;
    return (load && (value > step)) ? value : step;
  endfunction

  // whether that step leaves the counter at zero
  function automatic logic wait_done_next(input logic [CHAN_CNT_W-1:0] count, input logic load,
                                          input logic [CHAN_CNT_W-1:0] value);
    return (count <= CHAN_CNT_W'(1)) && !(load && (value != '0));
  endfunction

  // a wait of T cycles is loaded as T - 1
  function automatic logic [CHAN_CNT_W-1:0] wait_of(input int unsigned cycles);
    return (cycles == 0) ? '0 : CHAN_CNT_W'(cycles - 1);
  endfunction

  // every wait one cycle shorter, for a command applied a cycle after it issued
  function automatic chan_waits_t sooner(input chan_waits_t waits);
    logic [$bits(chan_waits_t)/CHAN_CNT_W-1:0][CHAN_CNT_W-1:0] fields;
    fields = waits;
    for (int f = 0; f < $bits(chan_waits_t) / CHAN_CNT_W; f++) begin
      fields[f] = (fields[f] != '0) ? fields[f] - CHAN_CNT_W'(1) : '0;
    end
    return fields;
  endfunction

  // lowest set bit of a buffer slot vector, searched in groups of eight so
  // that no carry chain crosses the whole vector
  function automatic logic [WBUF_SLOT_W-1:0] lowest_slot(input logic [WBUF_SLOTS-1:0] slots);
    localparam int GROUP = 8;
    localparam int GROUPS = WBUF_SLOTS / GROUP;
    logic [GROUPS-1:0] group_any;
    logic [GROUP-1:0] members;
    logic [$clog2(GROUPS)-1:0] group_index;
    logic [$clog2(GROUP)-1:0] member_index;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |slots[GROUP*g+:GROUP];
    end
    group_index = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_index = ($clog2(GROUPS))'(g);
      end
    end
    members = slots[GROUP*group_index+:GROUP];
    member_index = '0;
    for (int m = GROUP - 1; m >= 0; m--) begin
      if (members[m]) begin
        member_index = ($clog2(GROUP))'(m);
      end
    end
    return {group_index, member_index};
  endfunction

  // lowest set bit of a bank vector
  function automatic logic [BANK_W-1:0] lowest_bank(input logic [NUM_BANKS-1:0] banks);
    logic [BANK_W-1:0] index;
    index = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (banks[b]) begin
        index = BANK_W'(b);
      end
    end
    return index;
  endfunction

  // highest set bit of a bank vector
  function automatic logic [BANK_W-1:0] highest_bank(input logic [NUM_BANKS-1:0] banks);
    logic [BANK_W-1:0] index;
    index = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (banks[b]) begin
        index = BANK_W'(b);
      end
    end
    return index;
  endfunction

  // lowest set bit at or above start, else the lowest overall
  function automatic logic [BANK_W-1:0] next_bank(input logic [NUM_BANKS-1:0] banks,
                                                  input logic [BANK_W-1:0] start);
    logic [NUM_BANKS-1:0] upper;
    upper = banks & ~((NUM_BANKS'(1) << start) - NUM_BANKS'(1));
    return (upper != '0) ? lowest_bank(upper) : lowest_bank(banks);
  endfunction

endpackage
