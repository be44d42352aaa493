// =============================================================================
// tb_dp_block.sv : tag block transfers and home initialization test
// =============================================================================

module tb_dp_block;
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
  import bdz_dp_pkg::*;

  // small tag-cache build
  localparam int NUM_SETS = 4096;
  localparam int TAG_CACHE_SETS = 256;
  localparam int S = 12;
  localparam int L = 8;
  localparam int TAG_W = 32 - L;
  localparam int ENTRY_DATA_W = TAG_W + 65;
  localparam int HOMES_PER_CHANNEL = NUM_SETS / 2;

  localparam int MAX_REPORTS = 40;
  localparam int POOL_SETS = 24;
  localparam int INIT_LIMIT = 20000;

  // ===========================================================================
  // Clock, seed and tallies
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = !clk;

  string           test_name;
  int unsigned     seed;
  longint unsigned rng_state;
  longint          cycle_count = 0;
  int              passed = 0;
  int              failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle_count, what);
    end
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic bit chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  int unsigned covered[string];

  function automatic void hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  // ===========================================================================
  // SECDED code of the specification
  // ===========================================================================

  // Data bit i has the i-th 8-bit value of odd weight three or more as its
  // column, in order of weight and then of value.
  logic [7:0] column[128];

  function automatic void build_columns();
    int n;
    n = 0;
    for (int weight = 3; weight <= 8; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value) == weight && n < 128) begin
          column[n] = 8'(value);
          n++;
        end
      end
    end
  endfunction

  function automatic logic [7:0] code_of(logic [127:0] data, int width);
    logic [7:0] check;
    check = '0;
    for (int i = 0; i < width; i++) begin
      if (data[i]) check ^= column[i];
    end
    return check;
  endfunction

  function automatic logic [63:0] near_code(logic [511:0] block);
    logic [63:0] check;
    for (int w = 0; w < 8; w++) check[8*w+:8] = code_of(128'(block[64*w+:64]), 64);
    return check;
  endfunction

  // ===========================================================================
  // Home function and invalid blocks of the specification
  // ===========================================================================

  function automatic int bitof(int value, int i);
    return (value >> i) & 1;
  endfunction

  function automatic int chan_fn(int s);
    int c;
    c = bitof(s, 0);
    for (int i = 1; i < S; i += 2) c ^= bitof(s, i);
    return c;
  endfunction

  function automatic int bank_fn(int s, int way);
    int fold;
    fold = 0;
    for (int i = 5; i < S; i++) fold ^= bitof(s, i) << ((i - 5) % 4);
    return ((((s >> 1) & 15) ^ fold) + 4 * way) & 15;
  endfunction

  function automatic int row_fn(int s, int way);
    return (way << (S - 5)) | (s >> 5);
  endfunction

  // home key: channel within the slice, bank, row, column
  function automatic int home_key(int ch, int bank, int row, int col);
    return (((ch * 16 + bank) << 16) | row) * 32 + col;
  endfunction

  function automatic near_addr_t home_of(int s);
    near_addr_t home;
    int h;
    int u;
    int r;
    h = 1 - chan_fn(s);
    u = s >> 6;
    r = (31 << (S - 5)) | (u << 1);
    if (chan_fn(r) != h) r |= 1;
    home.ch   = 1'(h);
    home.bank = BANK_W'(bank_fn(r, 3));
    home.row  = ROW_W'(row_fn(r, 3));
    home.col  = COL_W'((s >> 1) & 31);
    return home;
  endfunction

  function automatic int key_of(near_addr_t home);
    return home_key(int'(home.ch), int'(home.bank), int'(home.row), int'(home.col));
  endfunction

  function automatic logic [511:0] invalid_block(int s);
    logic [127:0] entry;
    logic [511:0] block;
    entry = '0;
    entry[65+TAG_W-(S-L)+:(S-L)] = (S - L)'(s >> L);
    entry[65+TAG_W+:8] = code_of(entry, ENTRY_DATA_W);
    block = '0;
    for (int w = 0; w < 4; w++) block[128*w+:128] = entry;
    return block;
  endfunction

  int                                              set_at_home   [int];

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                            rst_n;
  logic       [              1:0]                  fetch_valid;
  blk_fetch_t [              1:0]                  fetch;
  logic       [  SECTOR_BITS-1:0]                  wb_data;
  logic                                            ret_valid;
  blk_ret_t                                        ret;
  logic       [  SECTOR_BITS-1:0]                  ret_data;
  logic                                            ret_ready;
  logic                                            init_done;
  logic       [ CH_PER_SLICE-1:0]                  dram_wvalid;
  logic       [ CH_PER_SLICE-1:0]                  creq_valid;
  logic       [ CH_PER_SLICE-1:0]                  creq_ready;
  creq_t      [ CH_PER_SLICE-1:0]                  creq;
  logic       [ CH_PER_SLICE-1:0][SECTOR_BITS-1:0] creq_data;
  logic       [ CH_PER_SLICE-1:0][           63:0] creq_check;
  logic       [ CH_PER_SLICE-1:0]                  crsp_valid;
  logic       [ CH_PER_SLICE-1:0]                  crsp_ready;
  crsp_t      [ CH_PER_SLICE-1:0]                  crsp;

  // verilator lint_off UNUSEDSIGNAL
  logic       [              1:0]                  mt_done_valid;
  mt_done_t   [              1:0]                  mt_done;
  logic                                            rowwr_credit;
  logic                                            errrsp_credit;
  logic       [ CH_PER_SLICE-1:0]                  chq_pop;
  logic       [              1:0]                  rsp_valid;
  rbeat_t     [              1:0]                  rsp;
  logic                                            far_wbuf_gnt;
  logic       [  SECTOR_BITS-1:0]                  wbuf_data;
  logic       [SECTOR_STRB_W-1:0]                  wbuf_strb;
  logic                                            fr_ready;
  logic       [ CH_PER_SLICE-1:0]                  fill_take;
  logic                                            errdone_take;
  logic                                            ev_rd_take;
  logic                                            evb_valid;
  ev_beat_t                                        evb;
  err_event_t [ CH_PER_SLICE-1:0]                  err;
  // verilator lint_on UNUSEDSIGNAL

  bdz_datapath #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_adm_valid      (1'b0),
      .i_adm_wslot      ('0),
      .i_adm_data       ('0),
      .i_adm_strb       ('0),
      .i_chq_valid      (1'b0),
      .i_chq            ('0),
      .i_rowwr_valid    (1'b0),
      .i_rowwr          ('0),
      .i_errrsp_valid   (1'b0),
      .i_errrsp         ('0),
      .i_row_ready      ('0),
      .o_mt_done_valid  (mt_done_valid),
      .o_mt_done        (mt_done),
      .o_rowwr_credit   (rowwr_credit),
      .o_errrsp_credit  (errrsp_credit),
      .o_chq_pop        (chq_pop),
      .o_rsp_valid      (rsp_valid),
      .i_rsp_ready      (2'b11),
      .o_rsp            (rsp),
      .i_far_wbuf_req   (1'b0),
      .i_far_wbuf_slot  ('0),
      .o_far_wbuf_gnt   (far_wbuf_gnt),
      .o_wbuf_data      (wbuf_data),
      .o_wbuf_strb      (wbuf_strb),
      .i_fill_we        (1'b0),
      .i_fill_wslot     ('0),
      .i_fill_wbeat     (1'b0),
      .i_fill_wdata     ('0),
      .i_fr_valid       (1'b0),
      .o_fr_ready       (fr_ready),
      .i_fr             ('0),
      .i_fill_cand_valid('0),
      .i_fill_cand      ('0),
      .o_fill_take      (fill_take),
      .i_errdone_valid  (1'b0),
      .i_errdone        ('0),
      .o_errdone_take   (errdone_take),
      .i_ev_rd_valid    (1'b0),
      .i_ev_rd          ('0),
      .o_ev_rd_take     (ev_rd_take),
      .o_evb_valid      (evb_valid),
      .o_evb            (evb),
      .i_blk_fetch_valid(fetch_valid),
      .i_blk_fetch      (fetch),
      .i_blk_wb_data    (wb_data),
      .o_blk_ret_valid  (ret_valid),
      .o_blk_ret        (ret),
      .o_blk_ret_data   (ret_data),
      .i_blk_ret_ready  (ret_ready),
      .i_dram_wvalid    (dram_wvalid),
      .o_home_init_done (init_done),
      .o_creq_valid     (creq_valid),
      .i_creq_ready     (creq_ready),
      .o_creq           (creq),
      .o_creq_data      (creq_data),
      .o_creq_check     (creq_check),
      .i_crsp_valid     (crsp_valid),
      .o_crsp_ready     (crsp_ready),
      .i_crsp           (crsp),
      .o_err            (err)
  );

  // ===========================================================================
  // Channel models
  // ===========================================================================

  // The DRAM keeps data and check bits as written. Commands of one channel
  // are applied in the order they are taken, as the scheduler does for one
  // column.
  typedef struct {
    logic [511:0] data;
    logic [63:0]  check;
  } stored_t;

  typedef struct {
    logic [CH_RTAG_W-1:0] rtag;
    logic [511:0]         data;
    logic [63:0]          check;
    longint               due;
    logic [1:0]           beat_ce;
  } reply_t;

  stored_t mem               [int];
  reply_t  reply_q           [CH_PER_SLICE] [$];
  int      stall_left        [CH_PER_SLICE];
  int      stall_pct;
  int      beat_r            [CH_PER_SLICE];
  int      init_writes       [CH_PER_SLICE];
  int      group_key         [CH_PER_SLICE];
  int      group_bank        [CH_PER_SLICE];
  int      group_count       [CH_PER_SLICE];
  int      written           [int];
  longint  beat_due          [CH_PER_SLICE] [$];
  longint  last_due          [CH_PER_SLICE];
  int      init_beats        [CH_PER_SLICE];
  longint  done_cycle;
  int      total_init_writes;

  // ===========================================================================
  // Line entries as the tag pipeline and tracker see them
  // ===========================================================================

  typedef struct {
    bit           busy;
    bit           wb;
    int           old_set;
    int           new_set;
    near_addr_t   old_home;
    near_addr_t   new_home;
    logic [511:0] old_block;
    bit           wr_seen;
    bit           rd_seen;
    logic [511:0] expect_data;
    logic [7:0]   expect_ue;
    bit           expect_ce;
  } ent_t;

  ent_t             ent            [LINE_ENTRIES];
  logic     [511:0] owed_wr        [int];
  int               pool           [   POOL_SETS];
  bit               set_busy       [int];
  bit               installed      [int];
  logic     [511:0] image          [int];
  int               fetch_pct;
  int               ret_pct;
  int               err_pct;
  int               returns;
  bit               ret_prev_stall;
  blk_ret_t         ret_prev;
  logic     [511:0] ret_prev_data;

  function automatic ent_t idle_entry();
    ent_t entry;
    entry.busy        = 1'b0;
    entry.wb          = 1'b0;
    entry.old_set     = -1;
    entry.new_set     = -1;
    entry.old_home    = '0;
    entry.new_home    = '0;
    entry.old_block   = '0;
    entry.wr_seen     = 1'b0;
    entry.rd_seen     = 1'b0;
    entry.expect_data = '0;
    entry.expect_ue   = '0;
    entry.expect_ce   = 1'b0;
    return entry;
  endfunction

  function automatic logic [511:0] image_of(int s);
    return image.exists(s) ? image[s] : invalid_block(s);
  endfunction

  function automatic logic [511:0] random_block();
    logic [511:0] block;
    for (int k = 0; k < 16; k++) block[32*k+:32] = rand32();
    return block;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic void drive_idle();
    fetch_valid = '0;
    fetch       = '0;
    wb_data     = '0;
    ret_ready   = 1'b0;
    creq_ready  = '0;
    crsp_valid  = '0;
    crsp        = '0;
    dram_wvalid = '0;
  endfunction

  // A line fill reads a set that is not in the tag cache and writes back
  // one that is.
  function automatic int free_pool_set(bit resident);
    int tries;
    int s;
    for (tries = 0; tries < 32; tries++) begin
      s = pool[rand32()%POOL_SETS];
      if (!set_busy.exists(s) && installed.exists(s) == resident) return s;
    end
    return -1;
  endfunction

  // Fetches go to idle entries. A set is read only when no entry holds it,
  // so every read of a written-back home follows its write-back, as the
  // tracker's line ownership ensures.
  function automatic void drive_fetches(bit allowed);
    bit [LINE_ENTRIES-1:0] taken;
    taken = '0;
    for (int l = 0; l < 2; l++) begin
      int e;
      int new_set;
      int old_set;
      if (!allowed || !chance(fetch_pct)) continue;
      e = rand32() % LINE_ENTRIES;
      if (ent[e].busy || taken[e]) continue;
      new_set = free_pool_set(1'b0);
      if (new_set < 0) continue;
      old_set = -1;
      if (l == 0 && chance(70)) begin
        old_set = free_pool_set(1'b1);
        if (old_set < 0) continue;
      end else if (installed.size() > POOL_SETS / 4) begin
        // a clean line is replaced without a write-back
        int clean;
        clean = free_pool_set(1'b1);
        if (clean >= 0) installed.delete(clean);
      end
      taken[e]          = 1'b1;
      ent[e]            = idle_entry();
      ent[e].busy       = 1'b1;
      ent[e].wb         = old_set >= 0;
      ent[e].new_set    = new_set;
      ent[e].new_home   = home_of(new_set);
      set_busy[new_set] = 1'b1;
      fetch_valid[l]    = 1'b1;
      fetch[l].id       = LINE_ID_W'(e);
      fetch[l].wb       = ent[e].wb;
      fetch[l].new_home = ent[e].new_home;
      if (ent[e].wb) begin
        ent[e].old_set    = old_set;
        ent[e].old_home   = home_of(old_set);
        ent[e].old_block  = random_block();
        image[old_set]    = ent[e].old_block;
        set_busy[old_set] = 1'b1;
        installed.delete(old_set);
        fetch[l].old_home = ent[e].old_home;
        wb_data           = ent[e].old_block;
        check(!owed_wr.exists(key_of(ent[e].old_home)), "two write-backs of one home owed");
        owed_wr[key_of(ent[e].old_home)] = ent[e].old_block;
        hit(l == 0 ? "fetch lane 0 with write-back" : "fetch lane 1");
      end else begin
        hit(l == 0 ? "fetch lane 0 without write-back" : "fetch lane 1");
      end
    end
    if (fetch_valid == 2'b11) hit("fetches on both lanes");
  endfunction

  function automatic void drive_channels();
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (stall_left[c] > 0) begin
        stall_left[c]--;
      end else if (chance(stall_pct)) begin
        stall_left[c] = 1 + rand32() % 40;
        hit("channel stall");
      end
      creq_ready[c] = stall_left[c] == 0 && chance(80);
      if (beat_due[c].size() != 0 && beat_due[c][0] <= cycle_count) begin
        dram_wvalid[c] = 1'b1;
        void'(beat_due[c].pop_front());
        if (done_cycle < 0) init_beats[c]++;
      end
      if (beat_r[c] == 1) begin
        crsp_valid[c] = 1'b1;
        crsp[c].rtag  = reply_q[c][0].rtag;
        crsp[c].beat  = 1'b1;
        crsp[c].data  = reply_q[c][0].data[256+:256];
        crsp[c].check = reply_q[c][0].check[32+:32];
      end else if (reply_q[c].size() != 0 && reply_q[c][0].due <= cycle_count) begin
        crsp_valid[c] = 1'b1;
        crsp[c].rtag  = reply_q[c][0].rtag;
        crsp[c].beat  = 1'b0;
        crsp[c].data  = reply_q[c][0].data[0+:256];
        crsp[c].check = reply_q[c][0].check[0+:32];
      end
    end
  endfunction

  // ===========================================================================
  // Checks at the end of each cycle
  // ===========================================================================

  // Errors are injected on the way back, one word at a time
  function automatic void queue_read(int c, int e, int key);
    reply_t  reply;
    stored_t home_cell;
    check(mem.exists(key), $sformatf("block RD of entry %0d reads a home never written", e));
    home_cell          = mem.exists(key) ? mem[key] : '{data: '0, check: '0};
    reply.rtag         = creq[c].rtag;
    reply.data         = home_cell.data;
    reply.check        = home_cell.check;
    reply.due          = cycle_count + 2 + rand32() % 12;
    reply.beat_ce      = '0;
    ent[e].expect_data = image_of(ent[e].new_set);
    ent[e].expect_ue   = '0;
    ent[e].expect_ce   = 1'b0;
    for (int w = 0; w < 8; w++) begin
      if (chance(err_pct)) begin
        int flip;
        flip = rand32() % 72;
        if (flip < 64) reply.data[64*w+flip] = !reply.data[64*w+flip];
        else reply.check[8*w+flip-64] = !reply.check[8*w+flip-64];
        if (chance(50)) begin
          int second;
          second = (flip + 1 + rand32() % 71) % 72;
          if (second < 64) reply.data[64*w+second] = !reply.data[64*w+second];
          else reply.check[8*w+second-64] = !reply.check[8*w+second-64];
          ent[e].expect_ue[w] = 1'b1;
          hit("uncorrectable word");
        end else begin
          ent[e].expect_ce   = 1'b1;
          reply.beat_ce[w/4] = 1'b1;
          hit("correctable word");
        end
      end
    end
    reply_q[c].push_back(reply);
  endfunction

  function automatic void check_init_write(int c);
    int key;
    int s;
    key = home_key(c, int'(creq[c].bank), int'(creq[c].row), int'(creq[c].col));
    check(set_at_home.exists(key), $sformatf(
          "init WR ch %0d bank %0d row %0h col %0d is not a home of this channel",
          c,
          creq[c].bank,
          creq[c].row,
          creq[c].col
          ));
    if (!set_at_home.exists(key)) return;
    s = set_at_home[key];
    check(!written.exists(key), $sformatf("home of set %0h written twice", s));
    written[key] = 1;
    check(creq_data[c] == invalid_block(s), $sformatf("init block of set %0h", s));
    init_writes[c]++;
    total_init_writes++;

    // rows bank by bank, 32 WRs to one row
    if (group_count[c] == 0) begin
      if (group_bank[c] >= 0) begin
        check(int'(creq[c].bank) != group_bank[c], "next tag row in the same bank");
      end
      group_key[c]  = key / 32;
      group_bank[c] = int'(creq[c].bank);
    end else begin
      check(key / 32 == group_key[c], "init WRs of a row not back to back");
    end
    group_count[c] = (group_count[c] + 1) % 32;
  endfunction

  function automatic void check_block_command(int c);
    int key;
    int e;
    bit found;
    key   = home_key(c, int'(creq[c].bank), int'(creq[c].row), int'(creq[c].col));
    found = 1'b0;

    // A line's entry may return before its WR reaches another channel, so
    // write-backs are owed by home rather than by entry.
    if (creq[c].write) begin
      found = owed_wr.exists(key);
      if (found) begin
        check(creq_data[c] == owed_wr[key], "write-back data");
        owed_wr.delete(key);
        for (e = 0; e < LINE_ENTRIES; e++) begin
          if (ent[e].busy && ent[e].wb && key_of(ent[e].old_home) == key) ent[e].wr_seen = 1'b1;
        end
        hit("block WR");
      end
    end else begin
      check(!owed_wr.exists(key), "block RD passes an owed write-back of its home");
    end
    for (e = 0; e < LINE_ENTRIES && !creq[c].write; e++) begin
      if (!ent[e].busy) continue;
      if (!ent[e].rd_seen && key_of(ent[e].new_home) == key) begin
        found          = 1'b1;
        ent[e].rd_seen = 1'b1;
        // one channel keeps the order of a line's WR and RD
        if (ent[e].wb && ent[e].old_home.ch == ent[e].new_home.ch) begin
          check(ent[e].wr_seen, $sformatf("entry %0d RD before its WR", e));
        end
        check(
            creq[c].rtag[RTAG_DEST_LSB+:2] == 2'(DEST_BLOCK) &&
              creq[c].rtag[LINE_ID_W-1:0] == LINE_ID_W'(e),
            $sformatf("block RD of entry %0d has read tag %0h", e, creq[c].rtag));
        queue_read(c, e, key);
        hit(ent[e].wb ? "block RD after write-back" : "block RD of a clean line");
        break;
      end
    end
    check(found, $sformatf(
          "unexpected %s on ch %0d bank %0d row %0h col %0d",
          creq[c].write ? "WR" : "RD",
          c,
          creq[c].bank,
          creq[c].row,
          creq[c].col
          ));
  endfunction

  function automatic void check_return();
    int e;
    if (ret_prev_stall) begin
      check(ret_valid && ret == ret_prev && ret_data == ret_prev_data,
            "returned block changed before it was taken");
    end
    ret_prev_stall = ret_valid && !ret_ready;
    ret_prev       = ret;
    ret_prev_data  = ret_data;
    if (ret_valid && !ret_ready) hit("return held");
    if (!(ret_valid && ret_ready)) return;
    e = int'(ret.id);
    check(ent[e].busy && ent[e].rd_seen, $sformatf("return of idle entry %0d", e));
    check(ret.ue == ent[e].expect_ue, $sformatf(
          "entry %0d ue mask %b, expected %b", e, ret.ue, ent[e].expect_ue));
    check(ret.ce == ent[e].expect_ce, $sformatf("entry %0d corrected flag", e));
    for (int w = 0; w < 8; w++) begin
      if (!ent[e].expect_ue[w]) begin
        check(ret_data[64*w+:64] == ent[e].expect_data[64*w+:64], $sformatf(
              "entry %0d word %0d returned %h, expected %h",
              e,
              w,
              ret_data[64*w+:64],
              ent[e].expect_data[64*w+:64]
              ));
      end
    end
    ent[e].busy = 1'b0;
    installed[ent[e].new_set] = 1'b1;
    set_busy.delete(ent[e].new_set);
    if (ent[e].wb) set_busy.delete(ent[e].old_set);
    returns++;
  endfunction

  // The two beats of a WR reach the bus in order, after the queue and tWL
  function automatic void queue_beats(int c);
    longint due;
    due = cycle_count + 4 + longint'(rand32() % 40);
    if (due <= last_due[c]) due = last_due[c] + 1;
    beat_due[c].push_back(due);
    beat_due[c].push_back(due + 1);
    last_due[c] = due + 1;
  endfunction

  function automatic void sample ();
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      if (creq_valid[c] && creq_ready[c]) begin
        int key;
        key = home_key(c, int'(creq[c].bank), int'(creq[c].row), int'(creq[c].col));
        if (creq[c].write) begin
          check(creq[c].wmask == '0, "block or init WR with masked words");
          check(!creq[c].hz_valid, "block or init WR releases a hazard");
          check(creq_check[c] == near_code(creq_data[c]), "near-data check bits of a WR");
          mem[key] = '{data: creq_data[c], check: creq_check[c]};
          queue_beats(c);
        end
        if (done_cycle < 0 || (creq[c].write && set_at_home.exists(
                key
            ) && !written.exists(
                key
            ) && total_init_writes < NUM_SETS)) begin
          check(creq[c].write, "RD during initialization");
          if (creq[c].write) check_init_write(c);
        end else begin
          check_block_command(c);
        end
      end
      if (crsp_valid[c]) begin
        check(crsp_ready[c], "block read beat not taken at once");
        // correctable words count as near-data errors, uncorrectable ones do not
        check(
            err[c].valid == reply_q[c][0].beat_ce[beat_r[c]] &&
              (!err[c].valid || err[c].kind == ERR_DATA_CE),
            $sformatf("error event of a block read beat on channel %0d", c));
        if (crsp_ready[c]) begin
          if (beat_r[c] == 1) begin
            void'(reply_q[c].pop_front());
            beat_r[c] = 0;
          end else begin
            beat_r[c] = 1;
          end
        end
      end
    end
    if (done_cycle < 0 && init_done) begin
      done_cycle = cycle_count;
      check(total_init_writes == NUM_SETS, $sformatf(
            "init done with %0d of %0d homes handed to the channels", total_init_writes, NUM_SETS));
      for (int c = 0; c < CH_PER_SLICE; c++) begin
        check(init_beats[c] == 2 * HOMES_PER_CHANNEL && beat_due[c].size() == 0, $sformatf(
              "init done with %0d of %0d write beats of channel %0d on the bus",
              init_beats[c],
              2 * HOMES_PER_CHANNEL,
              c
              ));
      end
    end
    check_return();
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit   in_reset;
  bit   fetch_on;
  event cycle_done;

  initial begin
    forever begin
      @(posedge clk);
      #1;
      cycle_count++;
      drive_idle();
      if (in_reset) begin
        rst_n = 1'b0;
        #7;
        ->cycle_done;
        continue;
      end
      rst_n = 1'b1;
      drive_fetches(fetch_on && init_done);
      drive_channels();
      ret_ready = chance(ret_pct);
      #7;
      sample ();
      ->cycle_done;
    end
  end

  task automatic run_cycles(int count);
    for (int i = 0; i < count; i++) @(cycle_done);
  endtask

  function automatic void reset_models();
    mem.delete();
    owed_wr.delete();
    written.delete();
    set_busy.delete();
    installed.delete();
    image.delete();
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      reply_q[c].delete();
      stall_left[c]  = 0;
      beat_r[c]      = 0;
      init_writes[c] = 0;
      group_bank[c]  = -1;
      group_count[c] = 0;
      group_key[c]   = -1;
      beat_due[c].delete();
      last_due[c]   = 0;
      init_beats[c] = 0;
    end
    for (int e = 0; e < LINE_ENTRIES; e++) ent[e] = idle_entry();
    done_cycle        = -1;
    total_init_writes = 0;
    returns           = 0;
    ret_prev_stall    = 1'b0;
  endfunction

  task automatic reset_dut();
    in_reset = 1'b1;
    reset_models();
    run_cycles(4);
    in_reset = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic run_init();
    int waited;
    waited = 0;
    while (done_cycle < 0 && waited < INIT_LIMIT) begin
      run_cycles(1);
      waited++;
    end
    check(done_cycle >= 0, "home initialization never finished");
    run_cycles(40);
    check(total_init_writes == NUM_SETS, $sformatf(
          "%0d of %0d homes written", total_init_writes, NUM_SETS));
    for (int c = 0; c < CH_PER_SLICE; c++) begin
      check(init_writes[c] == HOMES_PER_CHANNEL, $sformatf(
            "channel %0d wrote %0d homes", c, init_writes[c]));
    end
    $display("home initialization: done at cycle %0d, %0d homes written", done_cycle,
             total_init_writes);
  endtask

  task automatic drain();
    int waited;
    bit busy;
    fetch_on = 1'b0;
    waited   = 0;
    do begin
      run_cycles(1);
      waited++;
      busy = 1'b0;
      for (int e = 0; e < LINE_ENTRIES; e++) if (ent[e].busy) busy = 1'b1;
    end while (busy && waited < 5000);
    check(!busy, "a block transfer never returned");
    run_cycles(200);
    check(owed_wr.size() == 0, $sformatf("%0d write-backs never reached a channel", owed_wr.size()
          ));
  endtask

  // Many fetches over few sets, with backpressure and errors
  task automatic test_rand();
    fetch_pct = 30;
    ret_pct   = 60;
    err_pct   = 6;
    stall_pct = 3;
    run_init();
    fetch_on = 1'b1;
    run_cycles(20000);
    drain();
    check(returns > 300, $sformatf("only %0d blocks returned", returns));
    $display("block transfers: %0d blocks returned", returns);
    foreach (covered[name]) $display("cover %8d  %s", covered[name], name);
    check(covered.exists("block RD after write-back"), "no block RD after a write-back");
    check(covered.exists("uncorrectable word"), "no uncorrectable word");
    check(covered.exists("correctable word"), "no correctable word");
    check(covered.exists("fetches on both lanes"), "no fetches on both lanes");
    check(covered.exists("return held"), "no held return");
  endtask

  // A reset in mid-transfer, then initialization and traffic again
  task automatic test_reset();
    fetch_pct = 40;
    ret_pct   = 30;
    err_pct   = 0;
    stall_pct = 5;
    run_init();
    fetch_on = 1'b1;
    run_cycles(500 + rand32() % 500);
    reset_dut();
    run_init();
    fetch_on = 1'b1;
    run_cycles(3000);
    drain();
    check(returns > 50, $sformatf("only %0d blocks returned after reset", returns));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'(seed), 32'(seed * 32'h9e37_79b1)};
    for (int i = 0; i < 16; i++) void'(rand32());
    build_columns();

    // every home of the slice, from the forward function
    for (int s = 0; s < NUM_SETS; s++) set_at_home[key_of(home_of(s))] = s;
    check(set_at_home.size() == NUM_SETS, "home function is not one to one");
    for (int p = 0; p < POOL_SETS; p++) pool[p] = rand32() % NUM_SETS;

    rst_n    = 1'b0;
    fetch_on = 1'b0;
    drive_idle();
    reset_dut();

    case (test_name)
      "rand":  test_rand();
      "reset": test_reset();
      default: check(1'b0, {"unknown test ", test_name});
    endcase

    $display("tb_dp_block %s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "tb_dp_block %s failed", test_name);
    $finish;
  end

endmodule
