// =============================================================================
// tb_regs.sv : register block test against the register table
// =============================================================================

module tb_regs #(
    parameter int NUM_SETS       = 1024,
    parameter int TAG_CACHE_SETS = 16384
);
  import bdz_pkg::*;

  // build figures of the identity registers
  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = $clog2((NUM_SETS < TAG_CACHE_SETS) ? NUM_SETS : TAG_CACHE_SETS);
  localparam bit DRAM_TAGS = NUM_SETS > TAG_CACHE_SETS;
  localparam logic [31:0] CONFIG_VALUE = (32'(DRAM_TAGS) << 16) | (DRAM_TAGS ? (32'(LINE_W) << 8) : 32'd0) | 32'(SET_W);
  localparam logic [31:0] IRQ_BITS = DRAM_TAGS ? 32'h0000_00FF : 32'h0000_007F;
  localparam logic [31:0] IRQ_ENABLE_RESET = DRAM_TAGS ? 32'h0000_00BF : 32'h0000_003F;
  localparam int NUM_SL_CNT = 14;
  localparam int NUM_ERR_KINDS = 7;
  localparam int WORDS_IN_MAP = 1024;
  localparam int RANDOM_CYCLES = 3000;

  logic clk;
  logic rst_n;
  int   passed = 0;
  int   failed = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                 psel;
  logic                                                 penable;
  logic                                                 pwrite;
  logic         [  APB_ADDR_W-1:0]                      paddr;
  logic         [  APB_DATA_W-1:0]                      pwdata;
  logic         [APB_DATA_W/8-1:0]                      pstrb;
  logic                                                 pready;
  logic         [  APB_DATA_W-1:0]                      prdata;
  logic                                                 pslverr;
  logic                                                 irq;
  chan_cfg_t                                            chan_cfg;
  slice_cfg_t                                           slice_cfg;
  logic                                                 maint_cmd_valid;
  logic                                                 maint_cmd_invalidate;
  logic                                                 maint_cmd_range;
  logic         [        SB_W-1:0]                      maint_range_start;
  logic         [        SB_W-1:0]                      maint_range_end;
  logic                                                 maint_busy;
  logic                                                 maint_done;
  logic                                                 way_cmd_valid;
  logic         [    NUM_WAYS-1:0]                      way_target;
  logic         [    NUM_WAYS-1:0]                      ways_enabled;
  logic                                                 way_busy;
  logic                                                 way_done;
  logic         [  NUM_SLICES-1:0]                      tag_inj_valid;
  logic                                                 tag_inj_double;
  logic         [  NUM_SLICES-1:0]                      tag_inj_done;
  logic         [NUM_CHANNELS-1:0]                      data_inj_valid;
  logic                                                 data_inj_double;
  chan_event_t  [NUM_CHANNELS-1:0]                      chan_event;
  slice_event_t [  NUM_SLICES-1:0]                      slice_event;
  err_event_t   [  NUM_SLICES-1:0][SLICE_ERR_LANES-1:0] err_event;

  bdz_regs #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_apb_psel            (psel),
      .i_apb_penable         (penable),
      .i_apb_pwrite          (pwrite),
      .i_apb_paddr           (paddr),
      .i_apb_pwdata          (pwdata),
      .i_apb_pstrb           (pstrb),
      .o_apb_pready          (pready),
      .o_apb_prdata          (prdata),
      .o_apb_pslverr         (pslverr),
      .o_irq                 (irq),
      .o_chan_cfg            (chan_cfg),
      .o_slice_cfg           (slice_cfg),
      .o_maint_cmd_valid     (maint_cmd_valid),
      .o_maint_cmd_invalidate(maint_cmd_invalidate),
      .o_maint_cmd_range     (maint_cmd_range),
      .o_maint_range_start   (maint_range_start),
      .o_maint_range_end     (maint_range_end),
      .i_maint_busy          (maint_busy),
      .i_maint_done          (maint_done),
      .o_way_cmd_valid       (way_cmd_valid),
      .o_way_target          (way_target),
      .i_ways_enabled        (ways_enabled),
      .i_way_busy            (way_busy),
      .i_way_done            (way_done),
      .o_tag_inj_valid       (tag_inj_valid),
      .o_tag_inj_double      (tag_inj_double),
      .i_tag_inj_done        (tag_inj_done),
      .o_data_inj_valid      (data_inj_valid),
      .o_data_inj_double     (data_inj_double),
      .i_chan_event          (chan_event),
      .i_slice_event         (slice_event),
      .i_err_event           (err_event)
  );

  // ===========================================================================
  // Register table
  // ===========================================================================

  localparam int NUM_TIMINGS = 20;
  localparam int TIMING_RESET[NUM_TIMINGS] = '{
      7,
      7,
      15,
      22,
      8,
      3,
      2,
      2,
      12,
      7,
      3,
      4,
      8,
      1755,
      160,
      72,
      4,
      170,
      3,
      64
  };
  localparam int TIMING_BITS[NUM_TIMINGS] = '{
      6,
      6,
      6,
      7,
      5,
      5,
      4,
      4,
      6,
      6,
      5,
      5,
      5,
      12,
      9,
      8,
      5,
      9,
      4,
      10
  };

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] rw_mask;
  } reg_t;

  reg_t table_regs[$];

  // rw_mask holds the bits that read back what was written
  function automatic void build_table();
    table_regs.push_back('{12'h000, 32'h4244_5A10, 32'h0});
    table_regs.push_back('{12'h004, CONFIG_VALUE, 32'h0});
    table_regs.push_back('{12'h010, 32'h0000_0413, 32'h0000_0F13});
    table_regs.push_back('{12'h018, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    table_regs.push_back('{12'h01C, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
    table_regs.push_back('{12'h020, 32'h0020_0100, 32'h00FF_03FF});
    table_regs.push_back('{12'h024, 32'h0000_1808, 32'h0000_3F3F});
    table_regs.push_back('{12'h028, 32'h0000_0008, 32'h0000_000F});
    table_regs.push_back('{12'h02C, 32'h0040_0001, 32'h03FF_0001});
    table_regs.push_back('{12'h030, 32'h1000_0001, 32'hFFFF_0001});
    table_regs.push_back('{12'h040, 32'h0, 32'h0000_0006});
    table_regs.push_back('{12'h044, 32'h0000_0004, 32'h0});
    table_regs.push_back('{12'h048, 32'h0, 32'hFFFF_FFFF});
    table_regs.push_back('{12'h04C, 32'h0, 32'h0000_0001});
    table_regs.push_back('{12'h050, 32'h0, 32'hFFFF_FFFF});
    table_regs.push_back('{12'h054, 32'h0, 32'h0000_0001});
    table_regs.push_back('{12'h060, 32'h0000_0004, 32'h0});
    table_regs.push_back('{12'h064, 32'h0000_0004, 32'h0});
    table_regs.push_back('{12'h080, 32'h0, 32'h0});
    table_regs.push_back('{12'h084, IRQ_ENABLE_RESET, IRQ_BITS});
    table_regs.push_back('{12'h0A0, 32'h0, 32'h0000_0110});
    table_regs.push_back('{12'h0A4, 32'h0, 32'h0000_0130});
    for (int a = 'h0C0; a <= 'h0CC; a += 4) table_regs.push_back('{12'(a), 32'h0, 32'h0});
    for (int a = 'h0E0; a <= 'h0F4; a += 4) table_regs.push_back('{12'(a), 32'h0, 32'h0});
    for (int t = 0; t < NUM_TIMINGS; t++) begin
      table_regs.push_back('{12'(32'h100 + 4 * t), 32'(TIMING_RESET[t]),
                           32'((64'd1 << TIMING_BITS[t]) - 1)});
    end
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < 9; k++) table_regs.push_back('{12'(32'h200 + 64 * c + 4 * k), 0, 0});
    end
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < NUM_SL_CNT; k++) begin
        table_regs.push_back('{12'(32'h300 + 64 * s + 4 * k), 0, 0});
      end
    end
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    foreach (table_regs[i]) if (table_regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Placement, written from the address map
  // ===========================================================================

  function automatic logic [17:0] model_set(logic [SADDR_W-1:0] saddr);
    logic [32:0] sb;
    logic [17:0] set;
    sb  = saddr[SADDR_W-1:5];
    set = '0;
    for (int i = 0; i < SET_W; i++) begin
      set[i] = sb[i+1];
      if (i + 1 + SET_W <= 32) set[i] ^= sb[i+1+SET_W];
    end
    return set;
  endfunction

  function automatic logic model_chan(logic [17:0] set);
    logic c;
    c = set[0];
    for (int i = 1; i < SET_W; i += 2) c ^= set[i];
    return c;
  endfunction

  // ===========================================================================
  // APB manager
  // ===========================================================================

  bit hook_armed;
  bit hook_now;

  // One transfer; checks the single wait state. hook_now is high during the
  // first access cycle, so events can be placed in the cycle of the write.
  task automatic apb(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    @(negedge clk);
    penable  = 1'b1;
    hook_now = hook_armed;
    waits    = 0;
    check(!pready, $sformatf("APB %03h ready in the first access cycle", addr));
    do begin
      @(negedge clk);
      hook_now = 1'b0;
      waits++;
    end while (!pready && waits < 5);
    check(waits == 1, $sformatf("APB %03h took %0d wait states", addr, waits));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused_rdata;
    bit          err;
    apb(1'b1, addr, data, strb, unused_rdata, err);
    check(err == exp_err, $sformatf(
          "write %03h = %08h pslverr %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    bit err;
    apb(1'b0, addr, 32'hDEAD_BEEF, 4'hF, data, err);
    check(err == exp_err, $sformatf("read %03h pslverr %0d, expected %0d", addr, err, exp_err));
    if (err) check(data == 0, $sformatf("read %03h with error returned %08h", addr, data));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == exp, $sformatf("%s: %03h reads %08h, expected %08h", what, addr, data, exp));
  endtask

  // ===========================================================================
  // Pulse monitors
  // ===========================================================================

  int              maint_pulses;
  int              way_pulses;
  logic [     3:0] last_way_target;
  logic            last_invalidate;
  logic            last_range;
  logic [SB_W-1:0] last_start;
  logic [SB_W-1:0] last_end;
  int              tag_arms         [  NUM_SLICES];
  logic [NUM_SLICES-1:0] tag_level_q;
  int              near_pulses      [NUM_CHANNELS];
  logic            last_tag_double;
  logic            last_near_double;

  always @(posedge clk) begin
    if (rst_n) begin
      if (maint_cmd_valid) begin
        maint_pulses++;
        last_invalidate = maint_cmd_invalidate;
        last_range      = maint_cmd_range;
        last_start      = maint_range_start;
        last_end        = maint_range_end;
      end
      if (way_cmd_valid) begin
        way_pulses++;
        last_way_target = way_target;
      end
      // the tag arm is a level, counted at each rise
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (tag_inj_valid[s] && !tag_level_q[s]) begin
          tag_arms[s]++;
          last_tag_double = tag_inj_double;
        end
      end
      tag_level_q <= tag_inj_valid;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (data_inj_valid[c]) begin
          near_pulses[c]++;
          last_near_double = data_inj_double;
        end
      end
    end
  end

  task automatic clear_monitors();
    maint_pulses = 0;
    way_pulses   = 0;
    foreach (tag_arms[s]) tag_arms[s] = 0;
    foreach (near_pulses[c]) near_pulses[c] = 0;
  endtask

  // ===========================================================================
  // Event driver and counter model
  // ===========================================================================

  longint ch_model[NUM_CHANNELS][9];
  longint sl_model[NUM_SLICES][NUM_SL_CNT];
  longint err_model[NUM_ERR_KINDS];

  task automatic clear_models();
    foreach (ch_model[c, k]) ch_model[c][k] = 0;
    foreach (sl_model[s, k]) sl_model[s][k] = 0;
    foreach (err_model[k]) err_model[k] = 0;
  endtask

  task automatic idle_events();
    chan_event  = '0;
    slice_event = '0;
    err_event   = '0;
    tag_inj_done = '0;
    maint_done  = 1'b0;
    way_done    = 1'b0;
  endtask

  // counts the events that are driven for the next edge
  task automatic count_events();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ch_model[c][0] += chan_event[c].act;
      ch_model[c][1] += chan_event[c].rd;
      ch_model[c][2] += chan_event[c].wr;
      ch_model[c][3] += chan_event[c].refab;
      ch_model[c][4] += chan_event[c].refpb;
      ch_model[c][5] += chan_event[c].postpone;
      ch_model[c][6] += chan_event[c].idle_up;
      ch_model[c][7] += chan_event[c].pd;
      ch_model[c][8] += chan_event[c].sr;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      sl_model[s][0] += slice_event[s].lookup;
      sl_model[s][1] += slice_event[s].hit;
      sl_model[s][2] += chan_event[2*s].row_hit + chan_event[2*s+1].row_hit;
      sl_model[s][3] += slice_event[s].miss;
      sl_model[s][4] += slice_event[s].alloc;
      sl_model[s][5] += slice_event[s].evict;
      sl_model[s][6] += slice_event[s].far_rd_demand;
      sl_model[s][7] += slice_event[s].far_rd_prefetch;
      sl_model[s][8] += slice_event[s].far_wr;
      sl_model[s][9] += slice_event[s].pf_throttled;
      if (DRAM_TAGS) begin
        sl_model[s][10] += slice_event[s].line_hit;
        sl_model[s][11] += slice_event[s].line_miss;
        sl_model[s][12] += slice_event[s].line_wb;
        sl_model[s][13] += slice_event[s].line_next;
      end
      for (int l = 0; l < SLICE_ERR_LANES; l++) begin
        if (err_event[s][l].valid) err_model[int'(err_event[s][l].kind)]++;
      end
    end
  endtask

  task automatic check_counters(input string what);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < 9; k++) begin
        expect_reg(12'(32'h200 + 64 * c + 4 * k), 32'(ch_model[c][k]), what);
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = 0; k < NUM_SL_CNT; k++) begin
        expect_reg(12'(32'h300 + 64 * s + 4 * k), 32'(sl_model[s][k]), what);
      end
    end
    for (int k = 0; k < 6; k++) expect_reg(12'(32'h0E0 + 4 * k), 32'(err_model[k]), what);
  endtask

  function automatic err_event_t make_err(err_type_e kind, logic [SADDR_W-1:0] saddr,
                                          logic [WAY_W-1:0] way);
    err_event_t ev;
    ev       = '0;
    ev.valid = 1'b1;
    ev.kind  = kind;
    ev.saddr = saddr;
    ev.way   = way;
    ev.set   = SET_W_MAX'(model_set(saddr));
    return ev;
  endfunction

  // a lost line carries its line index in place of the set
  function automatic err_event_t make_line_lost(logic [SADDR_W-1:0] saddr, int line);
    err_event_t ev;
    ev       = '0;
    ev.valid = 1'b1;
    ev.kind  = ERR_LINE_LOST;
    ev.saddr = saddr;
    ev.set   = SET_W_MAX'(line);
    return ev;
  endfunction

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic do_reset(input bit init_running);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!pready && !irq, "pready or irq high during reset");
    maint_busy   = init_running;
    way_busy     = init_running;
    ways_enabled = 4'hF;
    rst_n        = 1'b1;
  endtask

  task automatic test_reset_values(input string what);
    foreach (table_regs[i]) expect_reg(table_regs[i].addr, table_regs[i].reset, what);
  endtask

  task automatic test_config_outputs();
    dram_timing_t tm;
    check(
        chan_cfg.tm.t_rcd == 7 && chan_cfg.tm.t_rc == 22 && chan_cfg.tm.t_refi == 1755
          && chan_cfg.tm.t_init == 64 && chan_cfg.tm.t_xs == 170,
        "timing outputs at reset");
    check(
        chan_cfg.age_cap == 256 && chan_cfg.row_idle == 32 && chan_cfg.wr_hi == 24
          && chan_cfg.wr_lo == 8 && chan_cfg.ref_postpone == 8,
        "scheduler outputs at reset");
    check(
        chan_cfg.pd_enable && chan_cfg.pd_idle == 64 && chan_cfg.sr_enable
          && chan_cfg.sr_idle == 4096,
        "power outputs at reset");
    check(
        slice_cfg.part_mask == '1 && slice_cfg.alloc_on_hint && slice_cfg.alloc_on_touch
          && slice_cfg.pf_enable && slice_cfg.pf_threshold == 4,
        "slice outputs at reset");

    wr(12'h010, 32'h0000_0902);
    wr(12'h018, 32'h8765_4321);
    wr(12'h01C, 32'h0F1E_2D3C);
    wr(12'h020, 32'h0011_0155);
    wr(12'h024, 32'h0000_1E04);
    wr(12'h028, 32'h0000_000C);
    wr(12'h02C, 32'h0123_0000);
    wr(12'h030, 32'hABCD_0000);
    wr(12'h134, 32'h0000_0ABC);
    wr(12'h10C, 32'h0000_007F);
    @(negedge clk);
    check(
        !slice_cfg.alloc_on_hint && slice_cfg.alloc_on_touch && !slice_cfg.pf_enable
          && slice_cfg.pf_threshold == 9,
        "CACHE_CTRL fields");
    check(
        slice_cfg.part_mask[0] == 4'h1 && slice_cfg.part_mask[7] == 4'h8
          && slice_cfg.part_mask[8] == 4'hC && slice_cfg.part_mask[15] == 4'h0,
        "way mask fields");
    check(chan_cfg.age_cap == 10'h155 && chan_cfg.row_idle == 8'h11, "SCHED_CTRL fields");
    check(chan_cfg.wr_lo == 4 && chan_cfg.wr_hi == 30, "WR_WATERMARK fields");
    check(chan_cfg.ref_postpone == 12, "REF_CTRL field");
    check(!chan_cfg.pd_enable && chan_cfg.pd_idle == 10'h123, "PD_CTRL fields");
    check(!chan_cfg.sr_enable && chan_cfg.sr_idle == 16'hABCD, "SR_CTRL fields");
    tm = chan_cfg.tm;
    check(tm.t_refi == 12'hABC && tm.t_rc == 7'h7F && tm.t_rcd == 7, "timing fields");
  endtask

  task automatic test_read_write();
    logic [31:0] data;

    // every bit written as one and as zero, reserved bits stay zero
    foreach (table_regs[i]) begin
      if (table_regs[i].rw_mask != 0) begin
        wr(table_regs[i].addr, 32'hFFFF_FFFE);
        expect_reg(table_regs[i].addr, table_regs[i].rw_mask & 32'hFFFF_FFFE, "ones");
        wr(table_regs[i].addr, 32'h0);
        expect_reg(table_regs[i].addr, 32'h0, "zeros");
        wr(table_regs[i].addr, table_regs[i].reset & ~32'h1);
        wr(table_regs[i].addr, table_regs[i].reset, 1'b0, 4'hE);
        wr(table_regs[i].addr, table_regs[i].reset, 1'b0, 4'h1);
        expect_reg(table_regs[i].addr, table_regs[i].reset, "restored by bytes");
      end
    end

    // byte strobes
    wr(12'h030, 32'hFFFF_FFFF, 1'b0, 4'h4);
    expect_reg(12'h030, 32'h10FF_0001, "SR_CTRL byte 2");
    wr(12'h030, 32'h0000_0000, 1'b0, 4'h9);
    expect_reg(12'h030, 32'h00FF_0000, "SR_CTRL bytes 0 and 3");
    wr(12'h030, 32'h1000_0001);
    wr(12'h018, 32'h0000_0000, 1'b0, 4'h0);
    expect_reg(12'h018, 32'hFFFF_FFFF, "no strobe writes nothing");

    // read-only registers ignore writes without error
    wr(12'h000, 32'h0);
    wr(12'h004, 32'hFFFF_FFFF);
    wr(12'h044, 32'hFFFF_FFFF);
    wr(12'h064, 32'h0);
    wr(12'h0C4, 32'hFFFF_FFFF);
    wr(12'h0C8, 32'hFFFF_FFFF);
    wr(12'h0CC, 32'hFFFF_FFFF);
    expect_reg(12'h000, 32'h4244_5A10, "ID after write");
    expect_reg(12'h004, CONFIG_VALUE, "CONFIG after write");
    rd(12'h0C8, data);
    check(data == 0, "ERR_LOG_ADDR_LO after write");

    // bits 1:0 of the address are ignored
    expect_reg(12'h003, 32'h4244_5A10, "ID at offset 3");
    expect_reg(12'h112, 32'd8, "T_RL at offset 0x112");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    bit          err;
    int          errors;
    errors = 0;
    for (int w = 0; w < WORDS_IN_MAP; w++) begin
      logic [11:0] addr;
      addr = 12'(4 * w);
      apb(1'b0, addr, 32'h0, 4'hF, data, err);
      if (err != !is_mapped(addr) || (err && data != 0)) errors++;
      if (!is_mapped(addr)) begin
        apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, data, err);
        if (!err) errors++;
      end
    end
    check(errors == 0, $sformatf("%0d offsets answered against the map", errors));
  endtask

  task automatic test_maintenance();
    logic [31:0] data;
    clear_monitors();

    // rejected during initialization
    maint_busy = 1'b1;
    way_busy   = 1'b1;
    expect_reg(12'h044, 32'h4, "MAINT_STATUS during init");
    expect_reg(12'h064, 32'h4, "WAY_PWR_STATUS during init");
    wr(12'h040, 32'h7, 1'b1);
    wr(12'h060, 32'h2, 1'b1);
    expect_reg(12'h040, 32'h0, "MAINT_CMD after rejected start");
    expect_reg(12'h060, 32'h4, "WAY_PWR_CMD after rejected command");
    maint_busy = 1'b0;
    way_busy   = 1'b0;
    expect_reg(12'h044, 32'h0, "MAINT_STATUS after init");

    // range clean-invalidate
    wr(12'h048, 32'h1234_5678);
    wr(12'h04C, 32'h1);
    wr(12'h050, 32'h9ABC_DEF0);
    wr(12'h054, 32'h1);
    wr(12'h040, 32'h7);
    @(negedge clk);
    check(maint_pulses == 1, $sformatf("%0d maintenance pulses", maint_pulses));
    check(
        last_invalidate && last_range && last_start == 33'h1_1234_5678
          && last_end == 33'h1_9ABC_DEF0,
        "maintenance command fields");
    expect_reg(12'h040, 32'h6, "MAINT_CMD after start");
    maint_busy = 1'b1;
    expect_reg(12'h044, 32'h1, "MAINT_STATUS busy");

    // refused while busy, fields untouched
    wr(12'h040, 32'h1, 1'b1);
    expect_reg(12'h040, 32'h6, "MAINT_CMD after refused start");
    wr(12'h060, 32'h2, 1'b1);
    expect_reg(12'h060, 32'h4, "WAY_PWR_CMD refused during maintenance");
    wr(12'h040, 32'h0);
    expect_reg(12'h040, 32'h0, "MAINT_CMD op written while busy");
    wr(12'h040, 32'h1, 1'b0, 4'h2);
    check(maint_pulses == 1, "start without strobe 0 issued a command");

    // completion
    @(negedge clk);
    maint_busy = 1'b0;
    maint_done = 1'b1;
    @(negedge clk);
    maint_done = 1'b0;
    expect_reg(12'h044, 32'h2, "MAINT_STATUS done");
    expect_reg(12'h080, 32'h1, "IRQ_STATUS maint_done");
    check(irq, "irq after maintenance");
    wr(12'h080, 32'h1);
    check(!irq, "irq after W1C");

    // whole-cache clean clears done
    wr(12'h040, 32'h1);
    @(negedge clk);
    check(maint_pulses == 2 && !last_invalidate && !last_range, "whole-cache clean");
    maint_busy = 1'b1;
    rd(12'h044, data);
    check(data[1:0] == 2'b01, "done cleared by the next command");
    maint_busy = 1'b0;
  endtask

  task automatic test_way_power();
    clear_monitors();
    wr(12'h060, 32'h2);
    @(negedge clk);
    check(way_pulses == 1 && last_way_target == 4'b0011, "way command to 2");
    way_busy = 1'b1;
    expect_reg(12'h064, 32'h104, "WAY_PWR_STATUS busy");
    wr(12'h060, 32'h1, 1'b1);
    wr(12'h040, 32'h1, 1'b1);
    check(maint_pulses == 0, "maintenance issued during way power");
    @(negedge clk);
    way_busy     = 1'b0;
    ways_enabled = 4'b0011;
    way_done     = 1'b1;
    @(negedge clk);
    way_done = 1'b0;
    expect_reg(12'h064, 32'h2, "WAY_PWR_STATUS at two ways");
    expect_reg(12'h080, 32'h2, "IRQ_STATUS pwr_done");
    wr(12'h080, 32'h2);

    for (int i = 0; i < 5; i++) begin
      int bad[5] = '{0, 3, 5, 6, 7};
      wr(12'h060, 32'(bad[i]), 1'b1);
      expect_reg(12'h060, 32'h2, "WAY_PWR_CMD after illegal target");
    end
    wr(12'h060, 32'h1);
    @(negedge clk);
    check(way_pulses == 2 && last_way_target == 4'b0001, "way command to 1");
    ways_enabled = 4'b0001;
    expect_reg(12'h064, 32'h1, "WAY_PWR_STATUS at one way");
    wr(12'h060, 32'h4);
    @(negedge clk);
    check(way_pulses == 3 && last_way_target == 4'b1111, "way command to 4");
    ways_enabled = 4'b1111;
    wr(12'h060, 32'h4, 1'b0, 4'h2);
    check(way_pulses == 3, "way write without strobe 0 issued a command");
  endtask

  task automatic test_interrupt();
    logic [31:0] data;
    idle_events();

    // every source, with its enable; line_lost is absent without DRAM tags
    wr(12'h084, 32'hFF);
    expect_reg(12'h084, IRQ_BITS, "IRQ_ENABLE with every bit written");
    for (int b = 0; b < 8; b++) begin
      @(negedge clk);
      case (b)
        0: maint_done = 1'b1;
        1: way_done = 1'b1;
        2: err_event[0][1] = make_err(ERR_TAG_UE, 38'h11, 2'd1);
        3: err_event[1][0] = make_err(ERR_DATA_UE, 38'h22, 2'd2);
        4: err_event[0][0] = make_err(ERR_FAR_RD, 38'h33, 2'd0);
        5: err_event[1][1] = make_err(ERR_FAR_WR, 38'h44, 2'd0);
        6: err_event[0][0] = make_err(ERR_DATA_CE, 38'h55, 2'd0);
        default: err_event[1][0] = make_line_lost(38'h88, 5);
      endcase
      count_events();
      @(negedge clk);
      idle_events();
      expect_reg(12'h080, IRQ_BITS & 32'(1 << b), $sformatf("IRQ_STATUS source %0d", b));
      if (!IRQ_BITS[b]) begin
        check(!irq, $sformatf("irq for absent source %0d", b));
        continue;
      end
      check(irq, $sformatf("irq for source %0d", b));
      wr(12'h084, 32'h0);
      check(!irq, $sformatf("irq masked for source %0d", b));
      wr(12'h084, 32'hFF);
      wr(12'h080, 32'h0);
      expect_reg(12'h080, 32'(1 << b), "W1C with zero");
      wr(12'h080, 32'(1 << b), 1'b0, 4'h0);
      expect_reg(12'h080, 32'(1 << b), "W1C without strobe");
      wr(12'h080, 32'hFFFF_FFFF);
      expect_reg(12'h080, 32'h0, "W1C");
    end

    // ce is disabled after reset, line_lost enabled where it exists
    wr(12'h084, IRQ_ENABLE_RESET);
    if (DRAM_TAGS) begin
      @(negedge clk);
      err_event[0][0] = make_line_lost(38'h0, 1);
      count_events();
      @(negedge clk);
      idle_events();
      expect_reg(12'h080, 32'h80, "line_lost status");
      check(irq, "line_lost did not raise irq with its reset enable");
      wr(12'h080, 32'h80);
      wr(12'h0C0, 32'h1);
    end
    @(negedge clk);
    err_event[1][1] = make_err(ERR_TAG_CE, 38'h66, 2'd3);
    count_events();
    @(negedge clk);
    idle_events();
    check(!irq, "ce raised irq with its reset enable");
    expect_reg(12'h080, 32'h40, "ce status");

    // an event in the cycle of the clearing write keeps its bit
    hook_armed = 1'b1;
    fork
      wr(12'h080, 32'h40);
      begin
        wait (hook_now);
        err_event[0][0] = make_err(ERR_DATA_CE, 38'h77, 2'd0);
        count_events();
        @(negedge clk);
        idle_events();
      end
    join
    hook_armed = 1'b0;
    expect_reg(12'h080, 32'h40, "event in the cycle of the clear");
    wr(12'h080, 32'h40);
    rd(12'h080, data);
    check(data == 0, "status clear after the collision");

    // the log holds the first uncorrectable error
    wr(12'h0C0, 32'h1);
  endtask

  task automatic test_error_log();
    logic [SADDR_W-1:0] saddr;
    logic [       17:0] set;
    logic [       31:0] data;
    int                 line;
    idle_events();
    wr(12'h0C0, 32'h1);
    expect_reg(12'h0C0, 32'h0, "log empty");

    // near-data error names the channel of its set
    saddr = 38'h2A_5F3C_9D1B;
    set   = model_set(saddr);
    @(negedge clk);
    err_event[1][0] = make_err(ERR_DATA_UE, saddr, 2'd3);
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h0C0, 32'h1 | (32'd2 << 4) | (32'({1'b1, model_chan(set)}) << 8) | (32'd3 << 12),
               "near log info");
    expect_reg(12'h0C4, 32'(set), "near log set");
    expect_reg(12'h0C8, 32'({saddr, 6'd0}), "near log address low");
    expect_reg(12'h0CC, 32'(saddr[37:26]), "near log address high");

    // a later error sets overflow and changes nothing else
    @(negedge clk);
    err_event[0][1] = make_err(ERR_FAR_WR, 38'h1, 2'd0);
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h0C0, 32'h3 | (32'd2 << 4) | (32'({1'b1, model_chan(set)}) << 8) | (32'd3 << 12),
               "log overflow");
    wr(12'h0C0, 32'h0);
    expect_reg(12'h0C4, 32'(set), "log kept by a zero write");
    wr(12'h0C0, 32'h1);
    expect_reg(12'h0C0, 32'h0, "log cleared");
    expect_reg(12'h0C4, 32'h0, "log set cleared");
    expect_reg(12'h0C8, 32'h0, "log address cleared");

    // far read error: slice, way zero, set of the address
    saddr = 38'h3F_0123_4567;
    set   = model_set(saddr);
    @(negedge clk);
    err_event[1][1] = make_err(ERR_FAR_RD, saddr, 2'd2);
    err_event[1][1].set = '0;
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h0C0, 32'h1 | (32'd3 << 4) | (32'd1 << 8), "far read log info");
    expect_reg(12'h0C4, 32'(set), "far read log set");
    expect_reg(12'h0CC, 32'(saddr[37:26]), "far read log address high");
    wr(12'h0C0, 32'h1);

    // tag error on slice 0
    saddr = 38'h00_0000_0040;
    @(negedge clk);
    err_event[0][0] = make_err(ERR_TAG_UE, saddr, 2'd2);
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h0C0, 32'h1 | (32'd1 << 4) | (32'd2 << 12), "tag log info");
    wr(12'h0C0, 32'h1);

    // lost line: slice and line index, no way and no address
    line = (1 << LINE_W) - 3;
    @(negedge clk);
    err_event[1][0] = make_line_lost(38'h2B_0000_1234, line);
    count_events();
    @(negedge clk);
    idle_events();
    if (DRAM_TAGS) begin
      expect_reg(12'h0C0, 32'h1 | (32'd6 << 4) | (32'd1 << 8), "lost line log info");
      expect_reg(12'h0C4, 32'(line), "lost line log set");
      expect_reg(12'h0C8, 32'h0, "lost line log address low");
      expect_reg(12'h0CC, 32'h0, "lost line log address high");
    end else begin
      expect_reg(12'h0C0, 32'h0, "lost line logged without DRAM tags");
    end
    rd(12'h080, data);
    check(data[7] == DRAM_TAGS, $sformatf("lost line status bit reads %0d", data[7]));
    wr(12'h0C0, 32'h1);
    wr(12'h080, 32'hFF);

    // two errors together with an empty log: one held, overflow set
    @(negedge clk);
    err_event[0][1] = make_err(ERR_FAR_WR, 38'h10, 2'd0);
    err_event[1][0] = make_err(ERR_FAR_RD, 38'h20, 2'd0);
    count_events();
    @(negedge clk);
    idle_events();
    begin
      logic [31:0] info;
      rd(12'h0C0, info);
      check(info[1:0] == 2'b11 && (info[6:4] == 3'd3 || info[6:4] == 3'd4), $sformatf(
            "simultaneous errors gave %08h", info));
    end
    wr(12'h0C0, 32'h1);

    // correctable errors are counted, not logged
    @(negedge clk);
    err_event[0][0] = make_err(ERR_TAG_CE, 38'h5, 2'd0);
    err_event[0][1] = make_err(ERR_DATA_CE, 38'h6, 2'd0);
    err_event[1][0] = make_err(ERR_DATA_CE, 38'h7, 2'd0);
    err_event[1][1] = make_err(ERR_DATA_CE, 38'h8, 2'd0);
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h0C0, 32'h0, "correctable errors not logged");

    // an error in the cycle of the clearing write is held
    @(negedge clk);
    err_event[0][0] = make_err(ERR_FAR_RD, 38'h9, 2'd0);
    count_events();
    @(negedge clk);
    idle_events();
    hook_armed = 1'b1;
    fork
      wr(12'h0C0, 32'h1);
      begin
        wait (hook_now);
        err_event[1][1] = make_err(ERR_FAR_WR, 38'h30, 2'd0);
        count_events();
        @(negedge clk);
        idle_events();
      end
    join
    hook_armed = 1'b0;
    expect_reg(12'h0C0, 32'h1 | (32'd4 << 4) | (32'd1 << 8), "error held over the clear");
    expect_reg(12'h0C8, 32'h30 << 6, "held error address");
    wr(12'h0C0, 32'h1);

    // every lane of a slice in one cycle: each event counted, the lowest
    // lane logged, overflow set
    begin
      logic [31:0] tag_ue_before;
      logic [31:0] far_rd_before;
      logic [31:0] far_wr_before;
      logic [31:0] count;
      rd(12'h0E4, tag_ue_before);
      rd(12'h0F0, far_rd_before);
      rd(12'h0F4, far_wr_before);
      saddr = 38'h15_2468_ACE0;
      set   = model_set(saddr);
      @(negedge clk);
      err_event[1][0] = make_err(ERR_TAG_UE, saddr, 2'd1);
      for (int l = 1; l < SLICE_ERR_LANES; l++) begin
        err_event[1][l] = make_err(ERR_FAR_RD, 38'(l), 2'd0);
      end
      count_events();
      @(negedge clk);
      idle_events();
      expect_reg(12'h0C0, 32'h3 | (32'd1 << 4) | (32'd1 << 8) | (32'd1 << 12),
                 "lowest lane of simultaneous errors logged");
      expect_reg(12'h0C4, 32'(set), "lowest lane set logged");
      rd(12'h0E4, count);
      check(count == tag_ue_before + 1, $sformatf(
            "tag UE counted %0d times, expected 1", count - tag_ue_before));
      rd(12'h0F0, count);
      check(count == far_rd_before + 32'(SLICE_ERR_LANES - 1), $sformatf(
            "far read errors of one cycle counted %0d times, expected %0d",
            count - far_rd_before,
            SLICE_ERR_LANES - 1
            ));

      // back-to-back events of one source, with the log full
      for (int i = 0; i < 4; i++) begin
        @(negedge clk);
        err_event[0][SLICE_ERR_LANES-1] = make_err(ERR_FAR_WR, 38'(i), 2'd0);
        count_events();
      end
      @(negedge clk);
      idle_events();
      rd(12'h0F4, count);
      check(count == far_wr_before + 4, $sformatf(
            "back-to-back far write errors counted %0d times, expected 4", count - far_wr_before));
      expect_reg(12'h0C0, 32'h3 | (32'd1 << 4) | (32'd1 << 8) | (32'd1 << 12),
                 "first error kept under later errors");
    end
    wr(12'h0C0, 32'h1);
    wr(12'h080, 32'hFF);
  endtask

  task automatic test_injection();
    clear_monitors();
    idle_events();

    wr(12'h0A0, 32'h111);
    @(negedge clk);
    check(tag_arms[1] == 1 && tag_arms[0] == 0 && last_tag_double, "tag injection armed");
    check(tag_inj_valid == 2'b10, "tag arm level on slice 1 only");
    wr(12'h0A0, 32'h000);
    check(tag_inj_valid == '0, "tag arm level kept after arm written as 0");
    wr(12'h0A0, 32'h001, 1'b0, 4'h1);
    @(negedge clk);
    check(tag_arms[0] == 1 && !last_tag_double, "tag injection on slice 0, single");
    check(tag_inj_valid == 2'b01, "tag arm level on slice 0 only");

    // one armed injection at a time
    wr(12'h0A0, 32'h011);
    @(negedge clk);
    check(tag_arms[1] == 2 && tag_inj_valid == 2'b10, "arming slice 1 disarmed slice 0");
    wr(12'h0A0, 32'h110);
    @(negedge clk);
    check(tag_arms[0] + tag_arms[1] == 3 && tag_inj_valid == '0, "arm written as 0 kept a level");
    expect_reg(12'h0A0, 32'h110, "tag arm after a cancel");

    // tag arm stays set until the armed slice reports the corrupted write
    wr(12'h0A0, 32'h011);
    @(negedge clk);
    check(tag_arms[1] == 3 && !last_tag_double, "tag injection on slice 1, single");
    repeat (5) @(negedge clk);
    expect_reg(12'h0A0, 32'h011, "tag arm held until the corrupted write");
    tag_inj_done[0] = 1'b1;
    @(negedge clk);
    tag_inj_done = '0;
    expect_reg(12'h0A0, 32'h011, "tag arm held over a corrupted write of the other slice");
    tag_inj_done[1] = 1'b1;
    @(negedge clk);
    tag_inj_done = '0;
    check(tag_inj_valid == '0, "tag arm level kept after the corrupted write");
    expect_reg(12'h0A0, 32'h010, "tag arm cleared by the corrupted write");

    // a report in the cycle after the write belongs to the setting it replaced
    hook_armed = 1'b1;
    fork
      wr(12'h0A0, 32'h011);
      begin
        wait (hook_now);
        @(negedge clk);
        tag_inj_done[1] = 1'b1;
        @(negedge clk);
        tag_inj_done = '0;
      end
    join
    hook_armed = 1'b0;
    @(negedge clk);
    check(tag_arms[1] == 4, "tag re-arm");
    expect_reg(12'h0A0, 32'h011, "tag arm held over a report in the pulse cycle");
    tag_inj_done[1] = 1'b1;
    @(negedge clk);
    tag_inj_done = '0;
    expect_reg(12'h0A0, 32'h010, "tag arm cleared after re-arm");

    // near injection stays armed until the channel issues its WR
    wr(12'h0A4, 32'h021);
    @(negedge clk);
    check(near_pulses[2] == 1 && !last_near_double, "near injection pulse");
    expect_reg(12'h0A4, 32'h021, "near arm held");
    chan_event[1].wr = 1'b1;
    @(negedge clk);
    chan_event[1].wr = 1'b0;
    expect_reg(12'h0A4, 32'h021, "near arm held over a WR of another channel");
    chan_event[2].wr = 1'b1;
    @(negedge clk);
    chan_event[2].wr = 1'b0;
    expect_reg(12'h0A4, 32'h020, "near arm cleared by the WR");

    // WRs reported in the pulse cycle and the next one were decided before
    // the channel took the pulse
    hook_armed = 1'b1;
    fork
      wr(12'h0A4, 32'h131, 1'b0, 4'h1);
      begin
        wait (hook_now);
        @(negedge clk);
        chan_event[3].wr = 1'b1;
        repeat (2) @(negedge clk);
        chan_event[3].wr = 1'b0;
      end
    join
    hook_armed = 1'b0;
    @(negedge clk);
    check(near_pulses[3] == 1 && !last_near_double, "near injection on channel 3");
    expect_reg(12'h0A4, 32'h031, "near arm held over WRs decided before the pulse");
    wr(12'h0A4, 32'h131);
    @(negedge clk);
    check(near_pulses[3] == 2 && last_near_double, "near re-arm, double");
    chan_event[3].wr = 1'b1;
    @(negedge clk);
    chan_event[3].wr = 1'b0;
    expect_reg(12'h0A4, 32'h130, "near arm cleared after re-arm");
    clear_models();
  endtask

  task automatic test_counters();
    logic [31:0] data;
    idle_events();

    // clear everything first
    for (int c = 0; c < 4; c++) for (int k = 0; k < 9; k++) wr(12'(32'h200 + 64 * c + 4 * k), 0);
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < NUM_SL_CNT; k++) wr(12'(32'h300 + 64 * s + 4 * k), 0);
    end
    for (int k = 0; k < 6; k++) wr(12'(32'h0E0 + 4 * k), 0);
    clear_models();

    // random events
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      @(negedge clk);
      chan_event  = $bits(chan_event)'({$urandom, $urandom});
      slice_event = $bits(slice_event)'($urandom);
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int l = 0; l < SLICE_ERR_LANES; l++) begin
          if ($urandom_range(3) == 0) begin
            if ($urandom_range(7) == 0) begin
              err_event[s][l] = make_line_lost(38'($urandom), $urandom_range((1 << LINE_W) - 1));
            end else begin
              err_event[s][l] = make_err(err_type_e'($urandom_range(5)), 38'($urandom), 2'd0);
            end
          end else begin
            err_event[s][l] = '0;
          end
        end
      end
      count_events();
    end
    @(negedge clk);
    idle_events();
    check_counters("random events");

    // row hits of both channels of a slice in one cycle
    @(negedge clk);
    chan_event[2].row_hit = 1'b1;
    chan_event[3].row_hit = 1'b1;
    count_events();
    @(negedge clk);
    idle_events();
    expect_reg(12'h348, 32'(sl_model[1][2]), "row hits of two channels");

    // clear by write, not by a write without strobes
    wr(12'h204, 32'h1234, 1'b0, 4'h0);
    expect_reg(12'h204, 32'(ch_model[0][1]), "counter after write without strobes");
    wr(12'h204, 32'h1234, 1'b0, 4'h8);
    ch_model[0][1] = 0;
    expect_reg(12'h204, 32'h0, "counter cleared");

    // a clear in the cycle of an event wins
    hook_armed = 1'b1;
    fork
      wr(12'h300, 32'h0);
      begin
        wait (hook_now);
        slice_event[0].lookup = 1'b1;
        @(negedge clk);
        idle_events();
      end
    join
    hook_armed = 1'b0;
    sl_model[0][0] = 0;
    rd(12'h300, data);
    check(data == 0, "event in the cycle of the clear was counted");
    check_counters("after clears");
    wr(12'h080, 32'hFF);
    wr(12'h0C0, 32'h1);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    hook_armed   = 1'b0;
    hook_now     = 1'b0;
    maint_busy   = 1'b1;
    way_busy     = 1'b1;
    ways_enabled = 4'hF;
    idle_events();
    clear_monitors();
    clear_models();
    build_table();

    do_reset(1'b1);
    test_reset_values("reset");
    test_config_outputs();
    do_reset(1'b1);
    test_read_write();
    test_unmapped();
    test_reset_values("after unmapped writes");
    test_maintenance();
    test_way_power();
    test_interrupt();
    test_error_log();
    test_injection();
    test_counters();

    // reset in the middle of a transfer, then a transfer in the first cycle
    wr(12'h010, 32'h0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h010;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(!pready, "pready during reset in a transfer");
    psel       = 1'b0;
    penable    = 1'b0;
    maint_busy = 1'b1;
    way_busy   = 1'b1;
    rst_n      = 1'b1;
    expect_reg(12'h010, 32'h0000_0413, "CACHE_CTRL read in the first cycle after reset");
    test_reset_values("after reset in a transfer");

    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs failed");
    $finish;
  end

endmodule
