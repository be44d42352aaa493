// =============================================================================
// tb_host.sv : host port test with host and router models
// =============================================================================

module tb_host;
  import bdz_pkg::*;
  import tb_host_pkg::*;

  localparam int RETURN_SLOTS = 128;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int PAGES = 8;
  localparam int MAX_REPORTS = 40;
  localparam int RB_LANES = 2;

  // An output stage may hold both beats of a sector, or the whole sector
  // being sent, after its return slot is freed. Reuse is flagged only past
  // that, and the R data check catches any overwrite it lets through.
  localparam int SLOT_SPARE_BEATS = 2;

  // ===========================================================================
  // Clock, seed and tallies
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = !clk;

  string           test_name;
  string           run_name;
  int unsigned     seed;
  longint unsigned rng_state;
  longint          cycle_count = 0;
  int              passed = 0;
  int              failed = 0;
  bit              stuck = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // cover points, counted by name
  int unsigned covered[string];

  function automatic void hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic void require(string name);
    check(covered.exists(name), {"cover point never reached: ", name});
  endfunction

  // xorshift, so both simulators see the same stimulus
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int below(int n);
    return (n <= 0) ? 0 : int'(rand32() % n);
  endfunction

  function automatic int pick(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] rand_beat();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) value[w*32+:32] = rand32();
    return value;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       rst_n;
  logic                       init_done;
  logic                       awvalid;
  logic                       awready;
  logic   [         ID_W-1:0] awid;
  logic   [       ADDR_W-1:0] awaddr;
  logic   [        LEN_W-1:0] awlen;
  logic   [              2:0] awsize;
  logic   [              1:0] awburst;
  logic                       awlock;
  logic   [      CACHE_W-1:0] awcache;
  logic   [       PART_W-1:0] awuser;
  logic                       wvalid;
  logic                       wready;
  logic   [       DATA_W-1:0] wdata;
  logic   [       STRB_W-1:0] wstrb;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic   [         ID_W-1:0] bid;
  logic   [              1:0] bresp;
  logic                       arvalid;
  logic                       arready;
  logic   [         ID_W-1:0] arid;
  logic   [       ADDR_W-1:0] araddr;
  logic   [        LEN_W-1:0] arlen;
  logic   [              2:0] arsize;
  logic   [              1:0] arburst;
  logic                       arlock;
  logic   [      CACHE_W-1:0] arcache;
  logic   [       PART_W-1:0] aruser;
  logic                       rvalid;
  logic                       rready;
  logic   [         ID_W-1:0] rid;
  logic   [       DATA_W-1:0] rdata;
  logic   [              1:0] rresp;
  logic                       rlast;
  logic                       req_valid;
  logic   [   NUM_SLICES-1:0] req_credit;
  logic                       req_slice;
  logic                       hint_valid;
  logic   [      SADDR_W-1:0] hint_saddr;
  sreq_t                      req;
  logic   [  SECTOR_BITS-1:0] req_data;
  logic   [SECTOR_STRB_W-1:0] req_strb;
  logic   [              1:0] rbeat_valid;
  rbeat_t [              1:0] rbeat;
  logic   [   NUM_SLICES-1:0] wdone_valid;
  wdone_t [   NUM_SLICES-1:0] wdone;

  bdz_host_port u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_init_done  (init_done),
      .i_awvalid    (awvalid),
      .o_awready    (awready),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_awsize     (awsize),
      .i_awburst    (awburst),
      .i_awlock     (awlock),
      .i_awcache    (awcache),
      .i_awuser     (awuser),
      .i_wvalid     (wvalid),
      .o_wready     (wready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .i_wlast      (wlast),
      .o_bvalid     (bvalid),
      .i_bready     (bready),
      .o_bid        (bid),
      .o_bresp      (bresp),
      .i_arvalid    (arvalid),
      .o_arready    (arready),
      .i_arid       (arid),
      .i_araddr     (araddr),
      .i_arlen      (arlen),
      .i_arsize     (arsize),
      .i_arburst    (arburst),
      .i_arlock     (arlock),
      .i_arcache    (arcache),
      .i_aruser     (aruser),
      .o_rvalid     (rvalid),
      .i_rready     (rready),
      .o_rid        (rid),
      .o_rdata      (rdata),
      .o_rresp      (rresp),
      .o_rlast      (rlast),
      .o_req_valid  (req_valid),
      .i_req_credit (req_credit),
      .o_req_slice  (req_slice),
      .o_req        (req),
      .o_req_data   (req_data),
      .o_req_strb   (req_strb),
      .o_hint_valid (hint_valid),
      .o_hint_saddr (hint_saddr),
      .i_rbeat_valid(rbeat_valid),
      .i_rbeat      (rbeat),
      .i_wdone_valid(wdone_valid),
      .i_wdone      (wdone)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================

  // percent of cycles with a gap, or with READY high
  int                              ar_gap_rate = 30;
  int                              aw_gap_rate = 30;
  int                              w_gap_rate = 20;
  int                              rready_rate = 80;
  int                              bready_rate = 80;
  int                              req_ready_rate = 80;

  // long stalls, chance per thousand cycles and longest length
  int                              stall_rate = 5;
  int                              stall_length = 60;

  // router beat and completion rates, delays, and errors per thousand
  int                              beat_rate = 80;
  int                              beat_delay = 20;
  int                              done_rate = 60;
  int                              done_delay = 30;
  int                              error_rate = 20;

  // percent of beats joined by a second one in the same cycle, and of those
  // the other beat of the same sector
  int                              dual_rate = 50;
  int                              pair_rate = 40;

  // host puts WLAST on the wrong beat of some bursts
  bit                              wrong_wlast = 1'b0;

  // ===========================================================================
  // Models and scoreboard state
  // ===========================================================================

  logic        [  SECTOR_BITS-1:0] memory              [logic          [SADDR_W-1:0]];
  logic        [       ADDR_W-1:0] pages               [       PAGES];

  axi_command                      ar_plan             [           $];
  axi_command                      aw_plan             [           $];
  axi_command                      w_plan              [           $];
  int                              w_plan_beat;
  bit                              w_active;
  axi_command                      ar_current;
  axi_command                      aw_current;
  int                              ar_gap;
  int                              aw_gap;
  int                              w_gap;
  int                              aw_wait;
  int                              rready_stall;
  int                              bready_stall;
  int                              req_stall;
  int                              queue_used          [  NUM_SLICES];

  int unsigned                     serial_next;
  read_burst                       read_list           [           $];
  write_burst                      write_list          [           $];
  write_burst                      w_order             [           $];
  read_burst                       read_expect_burst   [           $];
  int                              read_expect_sector  [           $];
  write_burst                      write_expect_burst  [           $];
  int                              write_expect_sector [           $];
  pending_beat                     beat_queue          [           $];
  pending_done                     done_queue          [           $];
  pending_beat                     beat_now            [    RB_LANES];
  pending_done                     done_now            [  NUM_SLICES];

  read_burst                       slot_burst          [RETURN_SLOTS];
  int                              slot_sector         [RETURN_SLOTS];
  bit                              read_finished       [int unsigned];
  bit                              write_finished      [int unsigned];
  int                              read_requests_seen;
  int                              zero_sectors_sent;

  // reset and initialization as driven
  bit                              rst_drive;
  int                              init_wait;
  bit                              rst_low_before;

  // outputs as seen at the last edge
  logic                            seen_bvalid;
  logic        [         ID_W-1:0] seen_bid;
  logic        [              1:0] seen_bresp;
  logic                            seen_bready;
  logic                            seen_rvalid;
  logic        [         ID_W-1:0] seen_rid;
  logic        [       DATA_W-1:0] seen_rdata;
  logic        [              1:0] seen_rresp;
  logic                            seen_rlast;
  logic                            seen_rready;
  logic                            seen_req_valid;
  sreq_t                           seen_req;
  logic        [  SECTOR_BITS-1:0] seen_req_data;
  logic        [SECTOR_STRB_W-1:0] seen_req_strb;

  // ===========================================================================
  // Memory model
  // ===========================================================================

  function automatic logic [SECTOR_BITS-1:0] memory_read(logic [SADDR_W-1:0] saddr);
    if (!memory.exists(saddr)) begin
      logic [SECTOR_BITS-1:0] fresh;
      fresh = {rand_beat(), rand_beat()};
      memory[saddr] = fresh;
    end
    return memory[saddr];
  endfunction

  function automatic void memory_write(logic [SADDR_W-1:0] saddr, logic [SECTOR_BITS-1:0] data,
                                       logic [SECTOR_STRB_W-1:0] strb);
    logic [SECTOR_BITS-1:0] line;
    line = memory_read(saddr);
    for (int k = 0; k < SECTOR_STRB_W; k++) begin
      if (strb[k]) line[k*8+:8] = data[k*8+:8];
    end
    memory[saddr] = line;
  endfunction

  // ===========================================================================
  // Traffic generation
  // ===========================================================================

  localparam int PROFILE_RANDOM = 0;
  localparam int PROFILE_NARROW = 1;
  localparam int PROFILE_WRAP_FIXED = 2;
  localparam int PROFILE_IDS = 3;
  localparam int PROFILE_SINGLE = 4;
  localparam int PROFILE_LONG = 5;

  function automatic logic [STRB_W-1:0] rand_strobe(int profile);
    int roll;
    roll = below(100);
    if (profile == PROFILE_NARROW) begin
      if (roll < 40) return '1;
      if (roll < 75) return rand32();
      if (roll < 92) return STRB_W'(1) << below(STRB_W);
      return '0;
    end
    if (roll < 78) return '1;
    if (roll < 92) return rand32();
    if (roll < 97) return STRB_W'(1) << below(STRB_W);
    return '0;
  endfunction

  function automatic axi_command random_command(bit write, int profile);
    axi_command command;
    int         roll;
    int         bytes;
    int         offset;
    command          = new();
    command.hold     = 1'b0;
    command.lock     = chance(10);
    command.cache    = 4'(rand32());
    command.user     = 4'(rand32());
    command.aw_delay = chance(5) ? pick(1, 40) : 0;
    command.id       = (profile == PROFILE_IDS || chance(30)) ? 8'(rand32()) : 8'(below(8));

    // burst type
    roll             = below(100);
    case (profile)
      PROFILE_NARROW:
      command.burst = (roll < 85) ? BURST_INCR : (roll < 93 ? BURST_WRAP : BURST_FIXED);
      PROFILE_WRAP_FIXED:
      command.burst = (roll < 50) ? BURST_WRAP : (roll < 92 ? BURST_FIXED : 2'd3);
      PROFILE_SINGLE: command.burst = BURST_INCR;
      PROFILE_LONG: command.burst = BURST_INCR;
      default:
      command.burst = (roll < 62) ? BURST_INCR :
                                          (roll < 80 ? BURST_WRAP : (roll < 96 ? BURST_FIXED : 2'd3));
    endcase

    // transfer size
    roll = below(100);
    case (profile)
      PROFILE_NARROW:
      command.size = (roll < 85) ? 3'(below(5)) : (roll < 95 ? 3'd5 : 3'(pick(6, 7)));
      PROFILE_SINGLE: command.size = 3'd5;
      PROFILE_LONG: command.size = 3'd5;
      default: command.size = (roll < 55) ? 3'd5 : (roll < 96 ? 3'(below(5)) : 3'(pick(6, 7)));
    endcase

    // length
    roll = below(100);
    if (profile == PROFILE_SINGLE) begin
      command.len = 8'd1;
    end else if (profile == PROFILE_LONG) begin
      command.len = 8'd63;
    end else if (command.burst == BURST_WRAP) begin
      if (roll < 88) command.len = 8'((2 << below(4)) - 1);
      else command.len = 8'(below(24));
    end else if (command.burst == BURST_FIXED) begin
      command.len = (roll < 88) ? 8'(below(16)) : 8'(pick(16, 40));
    end else if (profile == PROFILE_NARROW) begin
      command.len = (roll < 50) ? 8'(below(8)) : (roll < 85 ? 8'(below(64)) : 8'(below(256)));
    end else begin
      command.len = (roll < 55) ? 8'(below(4)) :
          (roll < 82 ? 8'(pick(4, 15)) : (roll < 95 ? 8'(pick(16, 63)) : 8'(pick(64, 255))));
    end

    // address in a few pages, some near the page end
    bytes  = 1 << ((command.size > 5) ? 5 : command.size);
    roll   = below(100);
    offset = (roll < 15) ? pick(4096 - 320, 4095) : below(4096);
    if (profile == PROFILE_SINGLE || profile == PROFILE_LONG || chance(65)) begin
      offset = offset & ~(bytes - 1);
    end
    if (profile == PROFILE_SINGLE) offset = offset & ~63;
    command.addr = pages[below(PAGES)] | ADDR_W'(offset);

    if (write) begin
      burst_shape shape;
      shape = new(command.addr, int'(command.len), int'(command.size), int'(command.burst));
      for (int b = 0; b < shape.beats(); b++) begin
        command.wdata.push_back(rand_beat());
        command.wstrb.push_back(rand_strobe(profile));
        command.wlast.push_back(b == shape.beats() - 1);
      end

      // WLAST on the wrong beat is ignored by the port
      if (wrong_wlast && chance(30)) begin
        command.wlast[shape.beats()-1] = 1'b0;
        command.wlast[below(shape.beats())] = 1'b1;
      end
    end
    return command;
  endfunction

  function automatic void push_read(axi_command command);
    ar_plan.push_back(command);
  endfunction

  function automatic void push_write(axi_command command);
    aw_plan.push_back(command);
    w_plan.push_back(command);
  endfunction

  // ===========================================================================
  // Reset of the models
  // ===========================================================================

  function automatic void flush();
    ar_plan.delete();
    aw_plan.delete();
    w_plan.delete();
    w_plan_beat  = 0;
    w_active     = 1'b0;
    ar_current   = null;
    aw_current   = null;
    ar_gap       = 0;
    aw_gap       = 0;
    w_gap        = 0;
    aw_wait      = 0;
    rready_stall = 0;
    bready_stall = 0;
    req_stall    = 0;
    for (int s = 0; s < NUM_SLICES; s++) queue_used[s] = 0;
    read_list.delete();
    write_list.delete();
    w_order.delete();
    read_expect_burst.delete();
    read_expect_sector.delete();
    write_expect_burst.delete();
    write_expect_sector.delete();
    beat_queue.delete();
    done_queue.delete();
    for (int lane = 0; lane < RB_LANES; lane++) beat_now[lane] = null;
    for (int s = 0; s < NUM_SLICES; s++) done_now[s] = null;
    for (int slot = 0; slot < RETURN_SLOTS; slot++) slot_burst[slot] = null;
  endfunction

  // ===========================================================================
  // Host and router decisions for the next cycle
  // ===========================================================================

  function automatic bit stalled(inout int counter, input int percent_high);
    if (counter > 0) begin
      counter--;
      return 1'b1;
    end
    if (below(1000) < stall_rate) begin
      counter = pick(1, stall_length);
      return 1'b1;
    end
    return !chance(percent_high);
  endfunction

  function automatic void due_beats(ref int due[$]);
    due.delete();
    foreach (beat_queue[i]) begin
      if (beat_queue[i].due <= cycle_count && !beat_queue[i].burst.command.hold) due.push_back(i);
    end
  endfunction

  // Idle lanes carry random payload to catch a port that writes a beat
  // without its i_rbeat_valid.
  function automatic void pick_beats();
    int          due        [$];
    pending_beat chosen     [$];
    int          index;
    int          partner;
    int          first_lane;

    for (int lane = 0; lane < RB_LANES; lane++) begin
      beat_now[lane]    = null;
      rbeat_valid[lane] = 1'b0;
      rbeat[lane].port  = PORT_W'(rand32());
      rbeat[lane].rslot = RSLOT_W'(rand32());
      rbeat[lane].beat  = 1'(rand32());
      rbeat[lane].err   = 1'(rand32());
      rbeat[lane].data  = rand_beat();
    end
    if (!chance(beat_rate)) return;

    // first beat, any due one
    due_beats(due);
    if (due.size() == 0) return;
    index = due[below(due.size())];
    chosen.push_back(beat_queue[index]);
    beat_queue.delete(index);

    // second beat, often the other half of the same sector
    if (chance(dual_rate)) begin
      partner = -1;
      if (chance(pair_rate)) begin
        foreach (beat_queue[i]) begin
          if (beat_queue[i].burst == chosen[0].burst && beat_queue[i].sector == chosen[0].sector) begin
            partner = i;
          end
        end
      end
      if (partner < 0) begin
        due_beats(due);
        if (due.size() != 0) partner = due[below(due.size())];
      end
      if (partner >= 0) begin
        chosen.push_back(beat_queue[partner]);
        beat_queue.delete(partner);
      end
    end

    // lanes at random
    first_lane = below(RB_LANES);
    foreach (chosen[n]) begin
      pending_beat entry;
      int          lane;
      entry             = chosen[n];
      lane              = (first_lane + n) % RB_LANES;
      beat_now[lane]    = entry;
      rbeat_valid[lane] = 1'b1;
      rbeat[lane].port  = '0;
      rbeat[lane].rslot = RSLOT_W'(entry.rslot);
      rbeat[lane].beat  = 1'(entry.beat);
      rbeat[lane].err   = entry.burst.sector_err[entry.sector];
      rbeat[lane].data  = entry.burst.sector_data[entry.sector][entry.beat*DATA_W+:DATA_W];
    end
  endfunction

  task automatic decide();
    rst_n = rst_drive;
    if (!rst_drive) begin
      for (int lane = 0; lane < RB_LANES; lane++) beat_now[lane] = null;
      for (int s = 0; s < NUM_SLICES; s++) done_now[s] = null;
      init_done   = 1'b0;
      awvalid     = 1'b0;
      wvalid      = 1'b0;
      arvalid     = 1'b0;
      rready      = 1'b0;
      bready      = 1'b0;
      req_credit  = '0;
      rbeat_valid = '0;
      wdone_valid = '0;
      return;
    end

    if (init_wait > 0) begin
      init_wait--;
      init_done = 1'b0;
    end else begin
      init_done = 1'b1;
    end

    // read address
    if (ar_current == null) begin
      if (ar_gap > 0) begin
        ar_gap--;
      end else if (ar_plan.size() != 0) begin
        ar_current = ar_plan.pop_front();
      end
    end
    arvalid = (ar_current != null);
    if (ar_current != null) begin
      arid    = ar_current.id;
      araddr  = ar_current.addr;
      arlen   = ar_current.len;
      arsize  = ar_current.size;
      arburst = ar_current.burst;
      arlock  = ar_current.lock;
      arcache = ar_current.cache;
      aruser  = ar_current.user;
    end else begin
      arid    = 8'(rand32());
      araddr  = {12'(rand32()), rand32()};
      arlen   = 8'(rand32());
      arsize  = 3'(rand32());
      arburst = 2'(rand32());
      arlock  = 1'(rand32());
      arcache = 4'(rand32());
      aruser  = 4'(rand32());
    end

    // write address, held back while its data may run ahead
    if (aw_current == null) begin
      if (aw_gap > 0) begin
        aw_gap--;
      end else if (aw_plan.size() != 0) begin
        if (aw_wait < aw_plan[0].aw_delay) begin
          aw_wait++;
        end else begin
          aw_current = aw_plan.pop_front();
          aw_wait    = 0;
        end
      end
    end
    awvalid = (aw_current != null);
    if (aw_current != null) begin
      awid    = aw_current.id;
      awaddr  = aw_current.addr;
      awlen   = aw_current.len;
      awsize  = aw_current.size;
      awburst = aw_current.burst;
      awlock  = aw_current.lock;
      awcache = aw_current.cache;
      awuser  = aw_current.user;
    end else begin
      awid    = 8'(rand32());
      awaddr  = {12'(rand32()), rand32()};
      awlen   = 8'(rand32());
      awsize  = 3'(rand32());
      awburst = 2'(rand32());
      awlock  = 1'(rand32());
      awcache = 4'(rand32());
      awuser  = 4'(rand32());
    end

    // write data, held while offered
    if (!w_active) begin
      if (w_gap > 0) begin
        w_gap--;
      end else if (w_plan.size() != 0 && !chance(w_gap_rate)) begin
        w_active = 1'b1;
      end
    end
    wvalid = w_active;
    if (w_active) begin
      wdata = w_plan[0].wdata[w_plan_beat];
      wstrb = w_plan[0].wstrb[w_plan_beat];
      wlast = w_plan[0].wlast[w_plan_beat];
    end else begin
      wdata = rand_beat();
      wstrb = rand32();
      wlast = 1'(rand32());
    end

    // response ready
    rready = !stalled(rready_stall, rready_rate);
    bready = !stalled(bready_stall, bready_rate);
    // the modelled router queue of each slice hands back one credit per pop
    for (int s = 0; s < NUM_SLICES; s++) begin
      req_credit[s] = (queue_used[s] > 0) && !stalled(req_stall, req_ready_rate);
    end

    // read beats on both lanes
    pick_beats();

    // write completions, one per slice lane
    wdone_valid = '0;
    wdone       = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      done_now[s] = null;
      if (chance(done_rate)) begin
        int due[$];
        for (int i = 0; i < done_queue.size(); i++) begin
          if (done_queue[i].due <= cycle_count && !done_queue[i].burst.command.hold)
            due.push_back(i);
        end
        if (due.size() != 0) begin
          int index;
          index       = due[below(due.size())];
          done_now[s] = done_queue[index];
          done_queue.delete(index);
          wdone_valid[s] = 1'b1;
          wdone[s].port  = '0;
          wdone[s].wtag  = WTAG_W'(done_now[s].burst.wtag);
          wdone[s].err   = done_now[s].err;
        end
      end
    end
  endtask

  // ===========================================================================
  // Handshake bookkeeping
  // ===========================================================================

  function automatic void cover_shape(axi_command command, burst_shape shape, string direction);
    int bytes;
    bytes = 1 << ((command.size > 5) ? 5 : command.size);
    if (command.burst == BURST_WRAP) hit({direction, " WRAP"});
    if (command.burst == BURST_FIXED) hit({direction, " FIXED"});
    if (command.burst == 2'd3) hit({direction, " reserved burst type"});
    if (command.burst == BURST_FIXED && command.len > 15) hit({direction, " FIXED over 16 beats"});
    if (command.size > 5) hit({direction, " size above 5"});
    if (bytes < 32) hit({direction, " narrow"});
    if ((command.addr & ADDR_W'(bytes - 1)) != 0) hit({direction, " unaligned"});
    if ((command.addr & ADDR_W'(bytes - 1)) != 0 && command.burst == BURST_WRAP) begin
      hit({direction, " WRAP unaligned"});
    end
    if (command.len == 8'd255) hit({direction, " 256 beats"});
    if (shape.sectors() > RETURN_SLOTS) hit({direction, " over 128 sectors"});
    if (command.lock) hit({direction, " exclusive"});
    if (shape.beat_addr[shape.beats()-1][ADDR_W-1:12] != command.addr[ADDR_W-1:12]) begin
      hit({direction, " page wrap"});
    end
    if (command.burst == BURST_INCR && shape.beat_addr[shape.beats()-1] < command.addr) begin
      hit({direction, " INCR past the 4 KiB page"});
    end
  endfunction

  task automatic on_ar();
    read_burst burst;
    check(read_list.size() < HOST_RD_OUT, $sformatf(
          "AR accepted with %0d read bursts outstanding", read_list.size()));
    burst = new(serial_next++, ar_current, cycle_count);
    cover_shape(ar_current, burst.shape, "read");
    read_list.push_back(burst);
    for (int k = 0; k < burst.shape.sectors(); k++) begin
      read_expect_burst.push_back(burst);
      read_expect_sector.push_back(k);
    end
    ar_current = null;
    if (chance(ar_gap_rate)) ar_gap = pick(1, 6);
  endtask

  task automatic on_aw();
    write_burst burst;
    check(write_list.size() < HOST_WR_OUT, $sformatf(
          "AW accepted with %0d write bursts outstanding", write_list.size()));
    burst = new(serial_next++, aw_current, cycle_count);
    cover_shape(aw_current, burst.shape, "write");
    write_list.push_back(burst);
    w_order.push_back(burst);
    aw_current = null;
    if (chance(aw_gap_rate)) aw_gap = pick(1, 6);
  endtask

  task automatic on_w();
    write_burst burst;
    int         closed;

    // advance the host's own data queue
    w_plan_beat++;
    if (w_plan_beat == w_plan[0].wdata.size()) begin
      void'(w_plan.pop_front());
      w_plan_beat = 0;
    end
    w_active = 1'b0;
    if (chance(w_gap_rate)) w_gap = pick(1, 4);

    check(w_order.size() != 0, "W beat accepted ahead of its AW");
    if (w_order.size() == 0) return;
    burst  = w_order[0];
    closed = burst.take_beat(wdata, wstrb);
    if (wlast != (burst.beats_taken == burst.shape.beats())) hit("WLAST on the wrong beat");
    if (closed >= 0 && burst.sector_strb[closed] == '0) hit("write sector without strobes");
    if (closed >= 0) begin
      write_expect_burst.push_back(burst);
      write_expect_sector.push_back(closed);
    end
    if (burst.beats_taken == burst.shape.beats()) void'(w_order.pop_front());
  endtask

  task automatic on_read_request();
    read_burst burst;
    int        k;
    int        slot;
    check(read_expect_burst.size() != 0, $sformatf(
          "read request for sector %h with no read sector waiting", seen_req.saddr));
    if (read_expect_burst.size() == 0) return;
    burst = read_expect_burst.pop_front();
    k     = read_expect_sector.pop_front();
    read_requests_seen++;

    check(seen_req.saddr == burst.shape.sector_addr[k], $sformatf(
          "read request saddr %h, expected %h (burst %0d sector %0d)",
          seen_req.saddr,
          burst.shape.sector_addr[k],
          burst.serial,
          k
          ));
    check(seen_req.alloc == burst.command.cache[2], $sformatf(
          "read request alloc %0d, ARCACHE %b", seen_req.alloc, burst.command.cache));
    check(seen_req.part == burst.command.user, $sformatf(
          "read request part %h, ARUSER %h", seen_req.part, burst.command.user));

    // return slot must be free
    slot = int'(seen_req.rslot);
    if (slot_burst[slot] != null) begin
      read_burst owner;
      int        owner_sector;
      owner        = slot_burst[slot];
      owner_sector = slot_sector[slot];
      check(owner.sector_returned[owner_sector] == 2'b11, $sformatf(
            "rslot %0d reused before both beats of its sector were returned", slot));
      check(owner.beats_left(owner_sector
            ) <= SLOT_SPARE_BEATS || owner.shape.beat_sector[owner.next_beat] == owner_sector,
            $sformatf(
            "rslot %0d reused while %0d R beats of its sector were still to go",
            slot,
            owner.beats_left(
                owner_sector
            )
            ));
    end
    slot_burst[slot] = burst;
    slot_sector[slot] = k;

    // the router answers with the memory's data
    burst.sector_data[k] = memory_read(seen_req.saddr);
    burst.sector_err[k] = below(1000) < error_rate;
    for (int beat = 0; beat < BEATS; beat++) begin
      pending_beat entry;
      entry        = new();
      entry.burst  = burst;
      entry.sector = k;
      entry.beat   = beat;
      entry.rslot  = slot;
      entry.due    = cycle_count + longint'(pick(1, beat_delay));
      beat_queue.push_back(entry);
    end
  endtask

  task automatic on_write_request();
    write_burst burst;
    int         k;

    // a sector without strobes may complete without a request
    while (write_expect_burst.size() != 0) begin
      burst = write_expect_burst[0];
      k     = write_expect_sector[0];
      if (burst.sector_strb[k] != '0) break;
      if (seen_req_strb == '0 && seen_req.saddr == burst.shape.sector_addr[k]) break;
      void'(write_expect_burst.pop_front());
      void'(write_expect_sector.pop_front());
    end

    check(write_expect_burst.size() != 0, $sformatf(
          "write request for sector %h with no complete write sector waiting", seen_req.saddr));
    if (write_expect_burst.size() == 0) return;
    burst = write_expect_burst.pop_front();
    k     = write_expect_sector.pop_front();
    if (seen_req_strb == '0) zero_sectors_sent++;

    check(seen_req.saddr == burst.shape.sector_addr[k], $sformatf(
          "write request saddr %h, expected %h (burst %0d sector %0d)",
          seen_req.saddr,
          burst.shape.sector_addr[k],
          burst.serial,
          k
          ));
    check(seen_req.alloc == burst.command.cache[3], $sformatf(
          "write request alloc %0d, AWCACHE %b", seen_req.alloc, burst.command.cache));
    check(seen_req.part == burst.command.user, $sformatf(
          "write request part %h, AWUSER %h", seen_req.part, burst.command.user));
    check(seen_req_strb == burst.sector_strb[k], $sformatf(
          "write request strobes %h, expected %h (burst %0d sector %0d)",
          seen_req_strb,
          burst.sector_strb[k],
          burst.serial,
          k
          ));
    begin
      int bad_bytes;
      bad_bytes = 0;
      for (int byte_index = 0; byte_index < SECTOR_STRB_W; byte_index++) begin
        if (burst.sector_strb[k][byte_index] &&
            seen_req_data[byte_index*8+:8] != burst.sector_data[k][byte_index*8+:8]) begin
          bad_bytes++;
        end
      end
      check(
          bad_bytes == 0, $sformatf(
          "write request data wrong in %0d bytes (burst %0d sector %0d)", bad_bytes, burst.serial, k
          ));
    end

    // one write tag per burst, not shared with a live burst
    if (burst.wtag < 0) begin
      foreach (write_list[i]) begin
        if (write_list[i] != burst && write_list[i].wtag == int'(seen_req.wtag)) begin
          check(!write_list[i].tag_live(), $sformatf(
                "wtag %0d given to burst %0d while burst %0d still uses it",
                seen_req.wtag,
                burst.serial,
                write_list[i].serial
                ));
          write_list[i].wtag = -1;
        end
      end
      burst.wtag = int'(seen_req.wtag);
    end else begin
      check(burst.wtag == int'(seen_req.wtag), $sformatf(
            "wtag changed within burst %0d: %0d then %0d", burst.serial, burst.wtag, seen_req.wtag
            ));
    end

    burst.sector_sent[k] = 1'b1;
    memory_write(seen_req.saddr, seen_req_data, seen_req_strb);
    begin
      pending_done entry;
      entry        = new();
      entry.burst  = burst;
      entry.sector = k;
      entry.err    = below(1000) < error_rate;
      entry.due    = cycle_count + longint'(pick(1, done_delay));
      done_queue.push_back(entry);
    end
  endtask

  function automatic int oldest_read(logic [ID_W-1:0] id);
    foreach (read_list[i]) if (read_list[i].command.id == id) return i;
    return -1;
  endfunction

  function automatic int oldest_write(logic [ID_W-1:0] id);
    foreach (write_list[i]) if (write_list[i].command.id == id) return i;
    return -1;
  endfunction

  task automatic on_r();
    read_burst              burst;
    int                     index;
    int                     beat;
    int                     k;
    int                     half;
    logic      [DATA_W-1:0] expected;
    index = oldest_read(seen_rid);
    check(index >= 0, $sformatf("R beat with ID %h and no read burst of that ID", seen_rid));
    if (index < 0) return;
    burst = read_list[index];
    beat  = burst.next_beat;
    k     = burst.shape.beat_sector[beat];
    half  = int'(burst.shape.beat_addr[beat][5]);

    check(burst.sector_returned[k][half], $sformatf(
          "R beat %0d of burst %0d (ID %h) sent before its data was returned",
          beat,
          burst.serial,
          seen_rid
          ));
    expected = burst.sector_data[k][half*DATA_W+:DATA_W];
    check(seen_rdata == expected, $sformatf(
          "R data of burst %0d (ID %h) beat %0d at %h: got %h, expected %h",
          burst.serial,
          seen_rid,
          beat,
          burst.shape.beat_addr[beat],
          seen_rdata,
          expected
          ));
    check(seen_rresp == (burst.sector_err[k] ? RESP_SLVERR : RESP_OKAY), $sformatf(
          "RRESP %b on burst %0d beat %0d, sector err %0d",
          seen_rresp,
          burst.serial,
          beat,
          burst.sector_err[k]
          ));
    check(seen_rlast == (beat == burst.shape.beats() - 1), $sformatf(
          "RLAST %0d on burst %0d beat %0d of %0d",
          seen_rlast,
          burst.serial,
          beat,
          burst.shape.beats()
          ));

    burst.next_beat++;
    if (burst.next_beat == burst.shape.beats()) begin
      if (index != 0) hit("read burst finished ahead of an older one of another ID");
      read_finished[burst.serial] = 1'b1;
      read_list.delete(index);
    end
  endtask

  task automatic on_b_shown();
    write_burst burst;
    int         index;
    index = oldest_write(seen_bid);
    check(index >= 0, $sformatf("B with ID %h and no write burst of that ID", seen_bid));
    if (index < 0) return;
    burst = write_list[index];
    check(burst.complete(), $sformatf(
          "B of burst %0d (ID %h) before all its sectors were done (%0d of %0d beats)",
          burst.serial,
          seen_bid,
          burst.beats_taken,
          burst.shape.beats()
          ));
    check(seen_bresp == (burst.err ? RESP_SLVERR : RESP_OKAY), $sformatf(
          "BRESP %b on burst %0d, sector error %0d", seen_bresp, burst.serial, burst.err));
  endtask

  task automatic on_b();
    write_burst burst;
    int         index;
    index = oldest_write(seen_bid);
    if (index < 0) return;
    burst = write_list[index];
    if (index != 0) hit("B sent ahead of an older burst of another ID");
    write_finished[burst.serial] = 1'b1;
    write_list.delete(index);

    // sectors without strobes that never reached the router are finished
    for (int i = write_expect_burst.size() - 1; i >= 0; i--) begin
      if (write_expect_burst[i] == burst) begin
        write_expect_burst.delete(i);
        write_expect_sector.delete(i);
      end
    end
  endtask

  // ===========================================================================
  // One clock
  // ===========================================================================

  task automatic sample_and_check();
    bit rst_edge;
    bit b_first_shown;
    rst_edge = !rst_n;
    b_first_shown    = bvalid && !(seen_bvalid && !seen_bready);

    // reset values, from the second reset edge on
    if (rst_low_before) begin
      check(!awready && !wready && !arready, "AXI READY high during reset");
      check(!bvalid && !rvalid, "AXI response VALID high during reset");
      check(!req_valid, "sector request valid during reset");
    end

    // stability of every output handshake
    if (!rst_edge && !rst_low_before) begin
      if (seen_bvalid && !seen_bready) begin
        check(bvalid && bid == seen_bid && bresp == seen_bresp,
              "B changed while waiting for BREADY");
      end
      if (seen_rvalid && !seen_rready) begin
        check(
            rvalid && rid == seen_rid && rdata == seen_rdata && rresp == seen_rresp &&
              rlast == seen_rlast,
            "R changed while waiting for RREADY");
      end
    end

    // no address or data before the slices are ready
    if (!rst_edge && !init_done) begin
      check(!awready && !wready && !arready, "AXI READY high before initialization is done");
    end

    // take a copy of this edge
    seen_bvalid    = bvalid;
    seen_bid       = bid;
    seen_bresp     = bresp;
    seen_bready    = bready;
    seen_rvalid    = rvalid;
    seen_rid       = rid;
    seen_rdata     = rdata;
    seen_rresp     = rresp;
    seen_rlast     = rlast;
    seen_rready    = rready;
    seen_req_valid = req_valid;
    seen_req       = req;
    seen_req_data  = req_data;
    seen_req_strb  = req_strb;
    rst_low_before = rst_edge;

    // transactions in flight at reset are abandoned
    if (rst_edge) begin
      if (read_list.size() != 0 || write_list.size() != 0) hit("reset with bursts outstanding");
      flush();
      return;
    end

    check(hint_valid == (arvalid && arready), "power-down hint without its AR handshake");
    if (hint_valid) begin
      check(hint_saddr == araddr[ADDR_W-1:6], "power-down hint names another sector");
    end
    if (arvalid && arready) on_ar();
    if (awvalid && awready) on_aw();
    if (wvalid && wready) on_w();
    // requests only against credits, every one taken
    if (req_valid) begin
      int target;
      target = int'(slice_of(sb_of(req.saddr)));
      check(int'(req_slice) == target, $sformatf(
            "sector request names slice %0d, its address maps to slice %0d", req_slice, target));
      check(queue_used[target] < REQ_CREDITS, $sformatf(
            "sector request to slice %0d with no queue credit", target));
      queue_used[target]++;
      if (queue_used[target] == REQ_CREDITS) hit("router queue credits used up");
      if (req.write) on_write_request();
      else on_read_request();
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (req_credit[s]) queue_used[s]--;
    end

    // conditions worth seeing
    if (arvalid && read_list.size() == HOST_RD_OUT) hit("AR waiting at the read limit");
    if (awvalid && write_list.size() == HOST_WR_OUT) hit("AW waiting at the write limit");
    if (wvalid && w_order.size() == 0) hit("W offered ahead of its AW");
    if (&wdone_valid) hit("write done on both lanes");
    if (&wdone_valid && wdone[0].wtag == wdone[1].wtag) hit("both lanes done for one burst");
    if (rvalid && !rready) hit("R stalled");
    if (bvalid && !bready) hit("B stalled");
    for (int lane = 0; lane < RB_LANES; lane++) begin
      pending_beat entry;
      pending_beat other;
      entry = beat_now[lane];
      other = beat_now[RB_LANES-1-lane];
      if (entry == null) continue;
      if (entry.beat == 1 && !entry.burst.sector_returned[entry.sector][0] &&
          !(other != null && other.burst == entry.burst && other.sector == entry.sector)) begin
        hit("beat 1 returned before beat 0");
      end
      if (entry.burst.sector_err[entry.sector]) hit("read sector with error");
      if (other == null) hit($sformatf("read beat on lane %0d alone", lane));
      foreach (read_list[i]) begin
        if (read_list[i].serial < entry.burst.serial &&
            read_list[i].command.id != entry.burst.command.id) begin
          hit("beat returned ahead of an older burst of another ID");
          break;
        end
      end
    end
    if (beat_now[0] != null && beat_now[1] != null) begin
      hit("two read beats in one cycle");
      if (beat_now[0].burst == beat_now[1].burst && beat_now[0].sector == beat_now[1].sector) begin
        hit("both beats of one sector in one cycle");
        if (beat_now[0].beat == 1) hit("beat 1 on lane 0 with beat 0 on lane 1");
      end
      if (beat_now[0].burst.command.id != beat_now[1].burst.command.id) begin
        hit("two read beats of different IDs in one cycle");
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (done_now[s] != null && done_now[s].err) hit("write sector with error");
    end

    // router deliveries of this edge
    for (int lane = 0; lane < RB_LANES; lane++) begin
      if (beat_now[lane] != null) begin
        beat_now[lane].burst.sector_returned[beat_now[lane].sector][beat_now[lane].beat] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (done_now[s] != null) begin
        done_now[s].burst.sector_done[done_now[s].sector] = 1'b1;
        if (done_now[s].err) done_now[s].burst.err = 1'b1;
      end
    end

    if (rvalid && rready) on_r();
    if (b_first_shown) on_b_shown();
    if (bvalid && bready) on_b();

    // watchdog
    if (cycle_count % 64 == 0) begin
      foreach (read_list[i]) begin
        if (!read_list[i].command.hold && cycle_count - read_list[i].start_cycle > longint'(WATCHDOG_CYCLES)) begin
          check(1'b0, $sformatf(
                "watchdog: read burst %0d (ID %h, %0d of %0d beats) stuck",
                read_list[i].serial,
                read_list[i].command.id,
                read_list[i].next_beat,
                read_list[i].shape.beats()
                ));
          stuck = 1'b1;
        end
      end
      foreach (write_list[i]) begin
        if (!write_list[i].command.hold && cycle_count - write_list[i].start_cycle > longint'(WATCHDOG_CYCLES)) begin
          check(1'b0, $sformatf(
                "watchdog: write burst %0d (ID %h, %0d of %0d beats) stuck",
                write_list[i].serial,
                write_list[i].command.id,
                write_list[i].beats_taken,
                write_list[i].shape.beats()
                ));
          stuck = 1'b1;
        end
      end
    end
  endtask

  // Inputs change one unit after the edge, and outputs are read just before
  // the next one, so every handshake is judged on settled values.
  event cycle_done;

  initial begin
    forever begin
      @(posedge clk);
      #1;
      cycle_count++;
      decide();
      #7;
      sample_and_check();
      ->cycle_done;
    end
  end

  task automatic cycle();
    @(cycle_done);
  endtask

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  function automatic bit idle();
    return ar_plan.size() == 0 && aw_plan.size() == 0 && w_plan.size() == 0 &&
        ar_current == null && aw_current == null && read_list.size() == 0 &&
        write_list.size() == 0;
  endfunction

  task automatic drain(int limit);
    longint start;
    start = cycle_count;
    while (!idle() && !stuck && cycle_count - start < longint'(limit)) cycle();
    check(idle(), $sformatf(
          "traffic not finished after %0d cycles: %0d reads and %0d writes left",
          limit,
          read_list.size(),
          write_list.size()
          ));
    if (!idle()) stuck = 1'b1;
  endtask

  task automatic run_cycles(int count);
    for (int i = 0; i < count && !stuck; i++) cycle();
  endtask

  task automatic reset_block(int cycles, int init_cycles);
    rst_drive = 1'b0;
    run_cycles(cycles);
    rst_drive = 1'b1;
    init_wait = init_cycles;
  endtask

  task automatic release_holds();
    foreach (read_list[i]) begin
      if (read_list[i].command.hold) begin
        read_list[i].command.hold = 1'b0;
        read_list[i].start_cycle  = cycle_count;
      end
    end
    foreach (write_list[i]) begin
      if (write_list[i].command.hold) begin
        write_list[i].command.hold = 1'b0;
        write_list[i].start_cycle  = cycle_count;
      end
    end
  endtask

  function automatic void set_quiet_router();
    beat_rate  = 90;
    beat_delay = 6;
    done_rate  = 90;
    done_delay = 6;
    error_rate = 0;
  endfunction

  task automatic random_traffic(int bursts, int profile, int read_percent);
    for (int i = 0; i < bursts; i++) begin
      if (chance(read_percent)) push_read(random_command(1'b0, profile));
      else push_write(random_command(1'b1, profile));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_rand();
    for (int round = 0; round < 10 && !stuck; round++) begin
      rready_rate    = pick(40, 100);
      bready_rate    = pick(40, 100);
      req_ready_rate = pick(30, 100);
      beat_rate      = pick(30, 100);
      done_rate      = pick(30, 100);
      beat_delay     = pick(1, 60);
      done_delay     = pick(1, 60);
      dual_rate      = pick(0, 100);
      pair_rate      = pick(0, 80);
      ar_gap_rate    = pick(0, 60);
      aw_gap_rate    = pick(0, 60);
      w_gap_rate     = pick(0, 40);
      random_traffic(300, PROFILE_RANDOM, pick(30, 70));
      drain(200000);
    end
    require("read WRAP");
    require("write WRAP");
    require("read FIXED");
    require("write FIXED");
    require("read narrow");
    require("write unaligned");
    require("read exclusive");
    require("write done on both lanes");
    require("beat 1 returned before beat 0");
    require("beat returned ahead of an older burst of another ID");
    require("two read beats in one cycle");
    require("both beats of one sector in one cycle");
    require("beat 1 on lane 0 with beat 0 on lane 1");
    require("two read beats of different IDs in one cycle");
    require("read beat on lane 0 alone");
    require("read beat on lane 1 alone");
    require("read sector with error");
    require("write sector with error");
    require("R stalled");
    require("B stalled");
    require("router queue credits used up");
  endtask

  task automatic test_narrow_unaligned();
    for (int round = 0; round < 6 && !stuck; round++) begin
      rready_rate    = pick(50, 100);
      bready_rate    = pick(50, 100);
      req_ready_rate = pick(50, 100);
      random_traffic(300, PROFILE_NARROW, 50);
      drain(200000);
    end

    // INCR bursts that run past the end of the 4 KiB page
    for (int i = 0; i < 40; i++) begin
      axi_command command;
      command       = random_command(i % 2 == 1, PROFILE_NARROW);
      command.burst = BURST_INCR;
      command.size  = 3'(below(6));
      command.len   = (i < 8) ? 8'd255 : 8'(pick(8, 255));
      command.addr  = {command.addr[ADDR_W-1:12], 12'(4096 - pick(1, 200))};
      if (i % 2 == 1) begin
        command.wdata.delete();
        command.wstrb.delete();
        command.wlast.delete();
        for (int b = 0; b <= int'(command.len); b++) begin
          command.wdata.push_back(rand_beat());
          command.wstrb.push_back(rand_strobe(PROFILE_NARROW));
          command.wlast.push_back(b == int'(command.len));
        end
        push_write(command);
      end else begin
        push_read(command);
      end
    end
    drain(200000);
    require("read narrow");
    require("write narrow");
    require("read unaligned");
    require("write unaligned");
    require("read INCR past the 4 KiB page");
    require("write INCR past the 4 KiB page");
    require("write sector without strobes");
    require("read 256 beats");
    require("write 256 beats");
  endtask

  task automatic test_wrap_fixed();
    for (int round = 0; round < 6 && !stuck; round++) begin
      random_traffic(300, PROFILE_WRAP_FIXED, 50);
      drain(200000);
    end

    // read after write of the same bytes, each burst type
    for (int i = 0; i < 60 && !stuck; i++) begin
      axi_command write;
      axi_command read;
      write = random_command(1'b1, PROFILE_WRAP_FIXED);
      push_write(write);
      drain(20000);
      read       = new();
      read.id    = write.id;
      read.addr  = write.addr;
      read.len   = write.len;
      read.size  = write.size;
      read.burst = write.burst;
      read.lock  = 1'b0;
      read.cache = write.cache;
      read.user  = write.user;
      read.hold  = 1'b0;
      push_read(read);
      drain(20000);
    end

    // WLAST on the wrong beat, last because a failure here stops the run
    wrong_wlast = 1'b1;
    random_traffic(100, PROFILE_WRAP_FIXED, 20);
    drain(200000);
    wrong_wlast = 1'b0;
    require("read WRAP");
    require("write WRAP");
    require("read WRAP unaligned");
    require("write WRAP unaligned");
    require("read FIXED");
    require("write FIXED");
    require("read FIXED over 16 beats");
    require("write FIXED over 16 beats");
    require("read reserved burst type");
    require("write reserved burst type");
    require("read size above 5");
    require("write size above 5");
    require("WLAST on the wrong beat");
  endtask

  task automatic test_id_order();
    axi_command held;
    axi_command other;
    longint     start;

    set_quiet_router();
    rready_rate = 100;
    bready_rate = 100;
    stall_rate  = 0;

    // a younger read ID completes while an older one waits
    held        = random_command(1'b0, PROFILE_SINGLE);
    held.id     = 8'h11;
    held.hold   = 1'b1;
    other       = random_command(1'b0, PROFILE_RANDOM);
    other.id    = 8'h22;
    other.len   = 8'd7;
    other.size  = 3'd5;
    other.burst = BURST_INCR;
    push_read(held);
    push_read(other);
    start = cycle_count;
    while (!stuck && cycle_count - start < 600 && !read_finished.exists(serial_next - 1)) cycle();
    check(read_finished.exists(serial_next - 1) && read_list.size() == 1,
          "read burst of ID 22 held behind an older burst of ID 11");
    release_holds();
    drain(5000);

    // B of a younger write ID while an older one waits
    held      = random_command(1'b1, PROFILE_SINGLE);
    held.id   = 8'h33;
    held.hold = 1'b1;
    other     = random_command(1'b1, PROFILE_SINGLE);
    other.id  = 8'h44;
    push_write(held);
    push_write(other);
    start = cycle_count;
    while (!stuck && cycle_count - start < 600 && !write_finished.exists(serial_next - 1)) cycle();
    check(write_finished.exists(serial_next - 1) && write_list.size() == 1,
          "write burst of ID 44 held behind an older burst of ID 33");
    release_holds();
    drain(5000);

    // later bursts of one ID return first, responses stay in order
    for (int pass = 0; pass < 2 && !stuck; pass++) begin
      for (int i = 0; i < 4; i++) begin
        axi_command command;
        command      = random_command(pass == 1, PROFILE_SINGLE);
        command.id   = 8'h05;
        command.hold = (i == 0);
        if (pass == 1) push_write(command);
        else push_read(command);
      end
      run_cycles(400);
      check(pass == 1 ? (write_list.size() == 4) : (read_list.size() == 4),
            "a later burst of ID 05 completed before the held first one");
      release_holds();
      drain(5000);
    end

    // many IDs, long and scattered return delays
    for (int round = 0; round < 3 && !stuck; round++) begin
      beat_rate  = 70;
      done_rate  = 70;
      beat_delay = 300;
      done_delay = 300;
      error_rate = 20;
      random_traffic(250, PROFILE_IDS, 50);
      drain(200000);
    end
    require("beat returned ahead of an older burst of another ID");
    require("two read beats of different IDs in one cycle");
    require("both lanes done for one burst");
    require("read burst finished ahead of an older one of another ID");
    require("B sent ahead of an older burst of another ID");
  endtask

  task automatic test_backpressure();
    int requests_before;
    int outstanding_peak;

    // 32 read bursts outstanding with RREADY low
    set_quiet_router();
    stall_rate  = 0;
    rready_rate = 0;
    for (int i = 0; i < 40; i++) push_read(random_command(1'b0, PROFILE_SINGLE));
    outstanding_peak = 0;
    for (int i = 0; i < 1500 && !stuck; i++) begin
      cycle();
      if (read_list.size() > outstanding_peak) outstanding_peak = read_list.size();
    end
    check(outstanding_peak == HOST_RD_OUT, $sformatf(
          "read bursts outstanding peaked at %0d with RREADY low", outstanding_peak));
    rready_rate = 100;
    drain(20000);

    // 32 write bursts outstanding with BREADY low
    bready_rate = 0;
    for (int i = 0; i < 40; i++) push_write(random_command(1'b1, PROFILE_SINGLE));
    outstanding_peak = 0;
    for (int i = 0; i < 1500 && !stuck; i++) begin
      cycle();
      if (write_list.size() > outstanding_peak) outstanding_peak = write_list.size();
    end
    check(outstanding_peak == HOST_WR_OUT, $sformatf(
          "write bursts outstanding peaked at %0d with BREADY low", outstanding_peak));
    bready_rate = 100;
    drain(20000);

    // the return buffer fills to 128 sectors and reads stop
    rready_rate     = 0;
    requests_before = read_requests_seen;
    for (int i = 0; i < 8; i++) push_read(random_command(1'b0, PROFILE_LONG));
    run_cycles(3000);
    check(
        read_requests_seen - requests_before >= RETURN_SLOTS &&
              read_requests_seen - requests_before <= RETURN_SLOTS + SLOT_SPARE_BEATS / 2 + 1,
        $sformatf(
        "%0d read sectors sent with RREADY low, return buffer holds %0d",
        read_requests_seen - requests_before,
        RETURN_SLOTS
        ));
    rready_rate = 100;
    drain(40000);

    // bursts of 129 sectors reuse the slots of their own first sectors
    for (int i = 0; i < 4; i++) begin
      axi_command command;
      command      = random_command(1'b0, PROFILE_LONG);
      command.len  = 8'd255;
      command.addr = {command.addr[ADDR_W-1:12], 12'(pick(0, 63) * 64 + 32)};
      push_read(command);
    end
    rready_rate = 0;
    run_cycles(1500);
    rready_rate = 60;
    drain(40000);
    rready_rate = 100;

    // write data offered well ahead of its address
    for (int i = 0; i < 20; i++) begin
      axi_command command;
      command          = random_command(1'b1, PROFILE_RANDOM);
      command.aw_delay = pick(10, 60);
      push_write(command);
    end
    drain(40000);

    // heavy back-pressure everywhere
    for (int round = 0; round < 3 && !stuck; round++) begin
      rready_rate    = pick(5, 30);
      bready_rate    = pick(5, 30);
      req_ready_rate = pick(5, 30);
      stall_rate     = 20;
      stall_length   = 200;
      beat_rate      = pick(20, 90);
      done_rate      = pick(20, 90);
      beat_delay     = 80;
      done_delay     = 80;
      error_rate     = 20;
      random_traffic(200, PROFILE_RANDOM, 50);
      drain(400000);
    end
    require("read over 128 sectors");
    require("AR waiting at the read limit");
    require("AW waiting at the write limit");
    require("W offered ahead of its AW");
    require("R stalled");
    require("B stalled");
    require("router queue credits used up");
  endtask

  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 20 && !stuck; round++) begin
      int length;
      length = pick(50, 1500);
      rready_rate    = pick(30, 100);
      bready_rate    = pick(30, 100);
      req_ready_rate = pick(30, 100);
      for (int i = 0; i < length && !stuck; i++) begin
        if (ar_plan.size() < 3) push_read(random_command(1'b0, PROFILE_RANDOM));
        if (aw_plan.size() < 3) push_write(random_command(1'b1, PROFILE_RANDOM));
        cycle();
      end
      reset_block(pick(1, 8), (round % 3 == 0) ? 0 : pick(1, 40));

      // an access in the first cycle after reset
      ar_gap = 0;
      aw_gap = 0;
      w_gap  = 0;
      push_read(random_command(1'b0, PROFILE_RANDOM));
      push_write(random_command(1'b1, PROFILE_RANDOM));
      cycle();
      if (arvalid && awvalid && wvalid) hit("access in the first cycle after reset");
      drain(40000);
    end
    require("reset with bursts outstanding");
    require("access in the first cycle after reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("name=%s", run_name)) run_name = {"host_", test_name};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'(seed), 32'(seed * 32'h9e37_79b1)};
    for (int i = 0; i < 16; i++) void'(rand32());
    for (int p = 0; p < PAGES; p++) pages[p] = {12'(rand32()), rand32()} & ~ADDR_W'(4095);

    serial_next        = 0;
    seen_bvalid        = 1'b0;
    seen_bready        = 1'b0;
    seen_rvalid        = 1'b0;
    seen_rready        = 1'b0;
    seen_req_valid     = 1'b0;
    read_requests_seen = 0;
    zero_sectors_sent  = 0;
    rst_low_before     = 1'b0;
    wvalid             = 1'b0;
    rst_drive          = 1'b0;
    rst_n              = 1'b0;
    init_done          = 1'b0;
    awvalid            = 1'b0;
    arvalid            = 1'b0;
    rready             = 1'b0;
    bready             = 1'b0;
    req_credit         = '0;
    rbeat_valid        = '0;
    rbeat              = '0;
    wdone_valid        = '0;
    wdone              = '0;
    flush();
    reset_block(5, 20);

    case (test_name)
      "rand":              test_rand();
      "narrow_unaligned":  test_narrow_unaligned();
      "wrap_fixed":        test_wrap_fixed();
      "id_order":          test_id_order();
      "backpressure":      test_backpressure();
      "reset_mid_traffic": test_reset_mid_traffic();
      default:             check(1'b0, {"unknown test ", test_name});
    endcase

    if (zero_sectors_sent != 0) begin
      $display("note: %0d write sectors without strobes were sent to the router",
               zero_sectors_sent);
    end
    foreach (covered[name]) $display("cover %8d  %s", covered[name], name);
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", run_name);
    $finish;
  end

endmodule
