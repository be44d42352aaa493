// =============================================================================
// tb_reset_x.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_x;
  import bdz_pkg::*;

  localparam real PERIOD_NS     = 2.222;
  localparam int  RESET_CYCLES  = 16;
  localparam int  INIT_LIMIT    = 40000;
  localparam int  TRAFFIC_LIMIT = 4000;
  localparam int  AFTER_CYCLES  = 64;

  // DRAM read latency, the reset value of T_RL
  localparam int  T_RL          = 8;

  // registers
  localparam logic [APB_ADDR_W-1:0] REG_ID             = 'h000;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS   = 'h044;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_START_LO = 'h048;
  localparam logic [APB_DATA_W-1:0] ID_VALUE           = 'h4244_5A10;
  localparam int                    STATUS_INIT_BIT    = 2;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  // =============================================================================
  // Ports, idle from the start
  // =============================================================================
  logic [NUM_PORTS-1:0]                        i_host_awvalid = '0;
  logic [NUM_PORTS-1:0]                        o_host_awready;
  logic [NUM_PORTS-1:0][ID_W-1:0]              i_host_awid    = '0;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]            i_host_awaddr  = '0;
  logic [NUM_PORTS-1:0][LEN_W-1:0]             i_host_awlen   = '0;
  logic [NUM_PORTS-1:0][2:0]                   i_host_awsize  = '0;
  logic [NUM_PORTS-1:0][1:0]                   i_host_awburst = '0;
  logic [NUM_PORTS-1:0]                        i_host_awlock  = '0;
  logic [NUM_PORTS-1:0][CACHE_W-1:0]           i_host_awcache = '0;
  logic [NUM_PORTS-1:0][PART_W-1:0]            i_host_awuser  = '0;
  logic [NUM_PORTS-1:0]                        i_host_wvalid  = '0;
  logic [NUM_PORTS-1:0]                        o_host_wready;
  logic [NUM_PORTS-1:0][DATA_W-1:0]            i_host_wdata   = '0;
  logic [NUM_PORTS-1:0][STRB_W-1:0]            i_host_wstrb   = '0;
  logic [NUM_PORTS-1:0]                        i_host_wlast   = '0;
  logic [NUM_PORTS-1:0]                        o_host_bvalid;
  logic [NUM_PORTS-1:0]                        i_host_bready  = '1;
  logic [NUM_PORTS-1:0][ID_W-1:0]              o_host_bid;
  logic [NUM_PORTS-1:0][1:0]                   o_host_bresp;
  logic [NUM_PORTS-1:0]                        i_host_arvalid = '0;
  logic [NUM_PORTS-1:0]                        o_host_arready;
  logic [NUM_PORTS-1:0][ID_W-1:0]              i_host_arid    = '0;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]            i_host_araddr  = '0;
  logic [NUM_PORTS-1:0][LEN_W-1:0]             i_host_arlen   = '0;
  logic [NUM_PORTS-1:0][2:0]                   i_host_arsize  = '0;
  logic [NUM_PORTS-1:0][1:0]                   i_host_arburst = '0;
  logic [NUM_PORTS-1:0]                        i_host_arlock  = '0;
  logic [NUM_PORTS-1:0][CACHE_W-1:0]           i_host_arcache = '0;
  logic [NUM_PORTS-1:0][PART_W-1:0]            i_host_aruser  = '0;
  logic [NUM_PORTS-1:0]                        o_host_rvalid;
  logic [NUM_PORTS-1:0]                        i_host_rready  = '1;
  logic [NUM_PORTS-1:0][ID_W-1:0]              o_host_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0]            o_host_rdata;
  logic [NUM_PORTS-1:0][1:0]                   o_host_rresp;
  logic [NUM_PORTS-1:0]                        o_host_rlast;

  logic [NUM_FAR-1:0]                          o_far_awvalid;
  logic [NUM_FAR-1:0]                          i_far_awready  = '1;
  logic [NUM_FAR-1:0][FAR_ID_W-1:0]            o_far_awid;
  logic [NUM_FAR-1:0][ADDR_W-1:0]              o_far_awaddr;
  logic [NUM_FAR-1:0][LEN_W-1:0]               o_far_awlen;
  logic [NUM_FAR-1:0][2:0]                     o_far_awsize;
  logic [NUM_FAR-1:0][1:0]                     o_far_awburst;
  logic [NUM_FAR-1:0]                          o_far_wvalid;
  logic [NUM_FAR-1:0]                          i_far_wready   = '1;
  logic [NUM_FAR-1:0][DATA_W-1:0]              o_far_wdata;
  logic [NUM_FAR-1:0][STRB_W-1:0]              o_far_wstrb;
  logic [NUM_FAR-1:0]                          o_far_wlast;
  logic [NUM_FAR-1:0]                          o_far_wuser;
  logic [NUM_FAR-1:0]                          i_far_bvalid   = '0;
  logic [NUM_FAR-1:0]                          o_far_bready;
  logic [NUM_FAR-1:0][FAR_ID_W-1:0]            i_far_bid      = '0;
  logic [NUM_FAR-1:0][1:0]                     i_far_bresp    = '0;
  logic [NUM_FAR-1:0]                          o_far_arvalid;
  logic [NUM_FAR-1:0]                          i_far_arready  = '1;
  logic [NUM_FAR-1:0][FAR_ID_W-1:0]            o_far_arid;
  logic [NUM_FAR-1:0][ADDR_W-1:0]              o_far_araddr;
  logic [NUM_FAR-1:0][LEN_W-1:0]               o_far_arlen;
  logic [NUM_FAR-1:0][2:0]                     o_far_arsize;
  logic [NUM_FAR-1:0][1:0]                     o_far_arburst;
  logic [NUM_FAR-1:0]                          i_far_rvalid   = '0;
  logic [NUM_FAR-1:0]                          o_far_rready;
  logic [NUM_FAR-1:0][FAR_ID_W-1:0]            i_far_rid      = '0;
  logic [NUM_FAR-1:0][DATA_W-1:0]              i_far_rdata    = '0;
  logic [NUM_FAR-1:0][1:0]                     i_far_rresp    = '0;
  logic [NUM_FAR-1:0]                          i_far_rlast    = '0;
  logic [NUM_FAR-1:0]                          i_far_ruser    = '0;

  logic [NUM_CHANNELS-1:0]                     o_dram_rst_n;
  logic [NUM_CHANNELS-1:0][CMD_W-1:0]          o_dram_cmd;
  logic [NUM_CHANNELS-1:0][BANK_W-1:0]         o_dram_bank;
  logic [NUM_CHANNELS-1:0][ROW_W-1:0]          o_dram_row;
  logic [NUM_CHANNELS-1:0][COL_W-1:0]          o_dram_col;
  logic [NUM_CHANNELS-1:0]                     o_dram_wvalid;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0]         o_dram_wdata;
  logic [NUM_CHANNELS-1:0][BEAT_CHECK_W-1:0]   o_dram_wcheck;
  logic [NUM_CHANNELS-1:0][WORDS_PER_BEAT-1:0] o_dram_wmask;
  logic [NUM_CHANNELS-1:0]                     i_dram_rvalid  = '0;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0]         i_dram_rdata   = '0;
  logic [NUM_CHANNELS-1:0][BEAT_CHECK_W-1:0]   i_dram_rcheck  = '0;

  logic                                        i_apb_psel     = 1'b0;
  logic                                        i_apb_penable  = 1'b0;
  logic                                        i_apb_pwrite   = 1'b0;
  logic [APB_ADDR_W-1:0]                       i_apb_paddr    = '0;
  logic [APB_DATA_W-1:0]                       i_apb_pwdata   = '0;
  logic [APB_DATA_W/8-1:0]                     i_apb_pstrb    = '0;
  logic                                        o_apb_pready;
  logic [APB_DATA_W-1:0]                       o_apb_prdata;
  logic                                        o_apb_pslverr;
  logic                                        o_irq;

  bdz_top u_dut (.*);

  always #(PERIOD_NS / 2) i_clk = ~i_clk;

  // =============================================================================
  // Control outputs
  // =============================================================================
  logic [NUM_PORTS-1:0][4:0]          host_controls;
  logic [NUM_FAR-1:0][4:0]            far_controls;
  logic [NUM_CHANNELS-1:0][CMD_W+1:0] dram_controls;
  logic [2:0]                         apb_controls;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      host_controls[port] = {o_host_awready[port], o_host_wready[port], o_host_bvalid[port],
                             o_host_arready[port], o_host_rvalid[port]};
    end
    for (int far = 0; far < NUM_FAR; far++) begin
      far_controls[far] = {o_far_awvalid[far], o_far_wvalid[far], o_far_bready[far],
                           o_far_arvalid[far], o_far_rready[far]};
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      dram_controls[channel] = {o_dram_rst_n[channel], o_dram_wvalid[channel], o_dram_cmd[channel]};
    end
    apb_controls = {o_apb_pready, o_apb_pslverr, o_irq};
  end

  // Fields that a valid or a command qualifies
  function automatic bit qualified_unknown();
    bit unknown = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (o_host_bvalid[port] === 1'b1) begin
        unknown |= $isunknown({o_host_bid[port], o_host_bresp[port]});
      end
      if (o_host_rvalid[port] === 1'b1) begin
        unknown |= $isunknown({o_host_rid[port], o_host_rresp[port], o_host_rlast[port]});
      end
    end
    for (int far = 0; far < NUM_FAR; far++) begin
      if (o_far_awvalid[far] === 1'b1) begin
        unknown |= $isunknown({o_far_awid[far], o_far_awaddr[far], o_far_awlen[far],
                               o_far_awsize[far], o_far_awburst[far]});
      end
      if (o_far_wvalid[far] === 1'b1) begin
        unknown |= $isunknown({o_far_wstrb[far], o_far_wlast[far], o_far_wuser[far]});
      end
      if (o_far_arvalid[far] === 1'b1) begin
        unknown |= $isunknown({o_far_arid[far], o_far_araddr[far], o_far_arlen[far],
                               o_far_arsize[far], o_far_arburst[far]});
      end
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      case (o_dram_cmd[channel])
        CMD_ACT:           unknown |= $isunknown({o_dram_bank[channel], o_dram_row[channel]});
        CMD_RD, CMD_WR:    unknown |= $isunknown({o_dram_bank[channel], o_dram_col[channel]});
        CMD_PRE, CMD_REFPB: unknown |= $isunknown(o_dram_bank[channel]);
        default:           ;
      endcase
      if (o_dram_wvalid[channel] === 1'b1) begin
        unknown |= $isunknown(o_dram_wmask[channel]);
      end
    end
    return unknown;
  endfunction

  // =============================================================================
  // Bench state
  // =============================================================================
  int cycle          = 0;
  int unknown_cycles = 0;
  int checked_cycles = 0;
  int errors         = 0;

  task automatic fail(input string text);
    errors++;
    $display("cycle %0d: FAIL %s", cycle, text);
  endtask

  task automatic check_known();
    checked_cycles++;
    if ($isunknown({host_controls, far_controls, dram_controls, apb_controls}) ||
        qualified_unknown()) begin
      unknown_cycles++;
      if (unknown_cycles <= 20) begin
        $display("cycle %0d: host %b far %b dram %b apb %b", cycle, host_controls, far_controls,
                 dram_controls, apb_controls);
      end
    end
  endtask

  // =============================================================================
  // Stacked DRAM: stores written beats and returns them T_RL after each RD
  // =============================================================================
  typedef logic [CHAN_W+BANK_W+ROW_W+COL_W-1:0] dram_place_t;

  typedef struct packed {
    logic [DATA_W-1:0]       data;
    logic [BEAT_CHECK_W-1:0] check;
  } dram_beat_t;

  dram_beat_t                 dram_store[bit [CHAN_W+BANK_W+ROW_W+COL_W:0]];
  logic [ROW_W-1:0]           open_row[NUM_CHANNELS][NUM_BANKS];
  dram_place_t                read_due[longint];
  logic                       read_beat_due[longint];
  dram_place_t                write_queue[NUM_CHANNELS][$];
  int                         write_beat[NUM_CHANNELS];

  function automatic longint due_key(input int at_edge, input int channel);
    return longint'(at_edge) * NUM_CHANNELS + channel;
  endfunction

  function automatic dram_beat_t dram_read(input dram_place_t place, input logic beat);
    if (dram_store.exists({place, beat})) begin
      return dram_store[{place, beat}];
    end
    // an empty location holds zero, a valid code word
    return '0;
  endfunction

  task automatic dram_drive(input int channel);
    longint key = due_key(cycle + 1, channel);
    dram_beat_t beat_value;
    i_dram_rvalid[channel] = 1'b0;
    i_dram_rdata[channel]  = '0;
    i_dram_rcheck[channel] = '0;
    if (read_due.exists(key)) begin
      beat_value = dram_read(read_due[key], read_beat_due[key]);
      i_dram_rvalid[channel] = 1'b1;
      i_dram_rdata[channel]  = beat_value.data;
      i_dram_rcheck[channel] = beat_value.check;
      read_due.delete(key);
      read_beat_due.delete(key);
    end
  endtask

  // Commands and beats seen here are sampled at edge cycle + 1
  task automatic dram_sample(input int channel);
    dram_place_t place;
    dram_beat_t  old_value;
    dram_beat_t  new_value;
    logic [CHAN_W-1:0] channel_bits = CHAN_W'(channel);
    if (o_dram_rst_n[channel] !== 1'b1) return;
    case (o_dram_cmd[channel])
      CMD_ACT: open_row[channel][o_dram_bank[channel]] = o_dram_row[channel];
      CMD_RD: begin
        place = {channel_bits, o_dram_bank[channel], open_row[channel][o_dram_bank[channel]],
                 o_dram_col[channel]};
        for (int beat = 0; beat < BEATS; beat++) begin
          read_due[due_key(cycle + 1 + T_RL + beat, channel)]      = place;
          read_beat_due[due_key(cycle + 1 + T_RL + beat, channel)] = beat[0];
        end
      end
      CMD_WR: begin
        write_queue[channel].push_back({channel_bits, o_dram_bank[channel],
                                        open_row[channel][o_dram_bank[channel]],
                                        o_dram_col[channel]});
      end
      default: ;
    endcase

    if (o_dram_wvalid[channel] === 1'b1) begin
      if (write_queue[channel].size() == 0) begin
        fail($sformatf("channel %0d: write beat with no WR", channel));
        return;
      end
      place     = write_queue[channel][0];
      old_value = dram_read(place, write_beat[channel][0]);
      new_value = old_value;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (!o_dram_wmask[channel][word]) begin
          new_value.data[word*WORD_W+:WORD_W]    = o_dram_wdata[channel][word*WORD_W+:WORD_W];
          new_value.check[word*CHECK_W+:CHECK_W] = o_dram_wcheck[channel][word*CHECK_W+:CHECK_W];
        end
      end
      dram_store[{place, write_beat[channel][0]}] = new_value;
      write_beat[channel]++;
      if (write_beat[channel] == BEATS) begin
        write_beat[channel] = 0;
        void'(write_queue[channel].pop_front());
      end
    end
  endtask

  // =============================================================================
  // Far memory: in-order responses, written beats kept by 32-byte address
  // =============================================================================
  typedef struct packed {
    logic [FAR_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
  } far_request_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } far_beat_t;

  logic [DATA_W-1:0]   far_store[bit [ADDR_W-6:0]];
  far_request_t        far_reads[NUM_FAR][$];
  far_request_t        far_writes[NUM_FAR][$];
  far_beat_t           far_beats[NUM_FAR][$];
  logic [FAR_ID_W-1:0] far_responses[NUM_FAR][$];
  int                  far_read_beat[NUM_FAR];
  int                  far_write_beat[NUM_FAR];

  function automatic logic [DATA_W-1:0] far_pattern(input logic [ADDR_W-1:0] addr);
    return {(DATA_W / 32) {32'h5EED_0000 ^ addr[36:5]}};
  endfunction

  function automatic logic [DATA_W-1:0] far_read(input logic [ADDR_W-1:0] addr);
    if (far_store.exists(addr[ADDR_W-1:5])) begin
      return far_store[addr[ADDR_W-1:5]];
    end
    return far_pattern(addr);
  endfunction

  task automatic far_drive(input int far);
    far_request_t read;
    i_far_rvalid[far] = 1'b0;
    i_far_rid[far]    = '0;
    i_far_rdata[far]  = '0;
    i_far_rlast[far]  = 1'b0;
    i_far_bvalid[far] = 1'b0;
    i_far_bid[far]    = '0;
    if (far_reads[far].size() != 0) begin
      read = far_reads[far][0];
      i_far_rvalid[far] = 1'b1;
      i_far_rid[far]    = read.id;
      i_far_rdata[far]  = far_read(read.addr + ADDR_W'(32 * far_read_beat[far]));
      i_far_rlast[far]  = far_read_beat[far] == int'(read.len);
    end
    if (far_responses[far].size() != 0) begin
      i_far_bvalid[far] = 1'b1;
      i_far_bid[far]    = far_responses[far][0];
    end
  endtask

  task automatic far_sample(input int far);
    far_request_t write;
    far_beat_t    beat;
    logic [DATA_W-1:0] merged;

    // requests
    if (o_far_arvalid[far] === 1'b1) begin
      far_reads[far].push_back({o_far_arid[far], o_far_araddr[far], o_far_arlen[far]});
    end
    if (o_far_awvalid[far] === 1'b1) begin
      far_writes[far].push_back({o_far_awid[far], o_far_awaddr[far], o_far_awlen[far]});
    end
    if (o_far_wvalid[far] === 1'b1) begin
      far_beats[far].push_back({o_far_wdata[far], o_far_wstrb[far], o_far_wlast[far]});
    end

    // responses taken at this edge
    if (i_far_rvalid[far] && o_far_rready[far] === 1'b1) begin
      if (i_far_rlast[far]) begin
        void'(far_reads[far].pop_front());
        far_read_beat[far] = 0;
      end else begin
        far_read_beat[far]++;
      end
    end
    if (i_far_bvalid[far] && o_far_bready[far] === 1'b1) begin
      void'(far_responses[far].pop_front());
    end

    // write beats against their bursts
    while (far_writes[far].size() != 0 && far_beats[far].size() != 0) begin
      write  = far_writes[far][0];
      beat   = far_beats[far].pop_front();
      merged = far_read(write.addr + ADDR_W'(32 * far_write_beat[far]));
      for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
        if (beat.strb[byte_index]) merged[byte_index*8+:8] = beat.data[byte_index*8+:8];
      end
      far_store[(write.addr + ADDR_W'(32 * far_write_beat[far])) >> 5] = merged;
      if (beat.last !== (far_write_beat[far] == int'(write.len))) begin
        fail($sformatf("far %0d: WLAST at beat %0d of a burst of %0d", far, far_write_beat[far],
                       int'(write.len) + 1));
      end
      if (far_write_beat[far] == int'(write.len)) begin
        far_responses[far].push_back(write.id);
        void'(far_writes[far].pop_front());
        far_write_beat[far] = 0;
      end else begin
        far_write_beat[far]++;
      end
    end
  endtask

  // =============================================================================
  // Host ports: one sector transaction at a time on each
  // =============================================================================
  localparam logic [2:0]   SIZE_32B = 3'd5;
  localparam logic [1:0]   BURST_INCR = 2'd1;

  logic                    host_busy[NUM_PORTS];
  logic                    host_write[NUM_PORTS];
  logic [ADDR_W-1:0]       host_addr[NUM_PORTS];
  logic [CACHE_W-1:0]      host_cache[NUM_PORTS];
  logic [ID_W-1:0]         host_id[NUM_PORTS];
  logic                    host_address_done[NUM_PORTS];
  int                      host_beats[NUM_PORTS];
  logic [DATA_W-1:0]       host_expected[NUM_PORTS][BEATS];

  function automatic logic [DATA_W-1:0] host_pattern(input logic [ADDR_W-1:0] addr,
                                                     input int beat);
    return {(DATA_W / 32) {32'hA11C_0000 ^ {addr[30:6], 7'(beat)}}};
  endfunction

  task automatic host_start(input int port, input logic write, input logic [ADDR_W-1:0] addr,
                            input logic [CACHE_W-1:0] cache, input logic [DATA_W-1:0] beat0,
                            input logic [DATA_W-1:0] beat1);
    host_busy[port]         = 1'b1;
    host_write[port]        = write;
    host_addr[port]         = addr;
    host_cache[port]        = cache;
    host_id[port]           = ID_W'(8 + port);
    host_address_done[port] = 1'b0;
    host_beats[port]        = 0;
    host_expected[port][0]  = beat0;
    host_expected[port][1]  = beat1;
  endtask

  task automatic host_drive(input int port);
    logic writing = host_busy[port] && host_write[port];
    logic reading = host_busy[port] && !host_write[port];
    i_host_awvalid[port] = writing && !host_address_done[port];
    i_host_awid[port]    = host_id[port];
    i_host_awaddr[port]  = host_addr[port];
    i_host_awlen[port]   = LEN_W'(BEATS - 1);
    i_host_awsize[port]  = SIZE_32B;
    i_host_awburst[port] = BURST_INCR;
    i_host_awcache[port] = host_cache[port];
    i_host_wvalid[port]  = writing && host_beats[port] < BEATS;
    i_host_wdata[port]   = host_pattern(host_addr[port], host_beats[port]);
    i_host_wstrb[port]   = '1;
    i_host_wlast[port]   = host_beats[port] == BEATS - 1;
    i_host_arvalid[port] = reading && !host_address_done[port];
    i_host_arid[port]    = host_id[port];
    i_host_araddr[port]  = host_addr[port];
    i_host_arlen[port]   = LEN_W'(BEATS - 1);
    i_host_arsize[port]  = SIZE_32B;
    i_host_arburst[port] = BURST_INCR;
    i_host_arcache[port] = host_cache[port];
  endtask

  task automatic host_sample(input int port);
    if (i_host_awvalid[port] && o_host_awready[port] === 1'b1) host_address_done[port] = 1'b1;
    if (i_host_arvalid[port] && o_host_arready[port] === 1'b1) host_address_done[port] = 1'b1;
    if (i_host_wvalid[port] && o_host_wready[port] === 1'b1) host_beats[port]++;

    if (o_host_bvalid[port] === 1'b1) begin
      if (!(host_busy[port] && host_write[port] && host_address_done[port] &&
            host_beats[port] == BEATS)) begin
        fail($sformatf("port %0d: B with no write done", port));
      end else if (o_host_bid[port] !== host_id[port] || o_host_bresp[port] !== RESP_OKAY) begin
        fail($sformatf("port %0d: B id %h resp %b, expected %h OKAY", port, o_host_bid[port],
                       o_host_bresp[port], host_id[port]));
      end
      host_busy[port] = 1'b0;
    end

    if (o_host_rvalid[port] === 1'b1) begin
      if (!(host_busy[port] && !host_write[port] && host_address_done[port] &&
            host_beats[port] < BEATS)) begin
        fail($sformatf("port %0d: R beat with no read open", port));
      end else begin
        if (o_host_rid[port] !== host_id[port] || o_host_rresp[port] !== RESP_OKAY) begin
          fail($sformatf("port %0d: R id %h resp %b, expected %h OKAY", port, o_host_rid[port],
                         o_host_rresp[port], host_id[port]));
        end
        if (o_host_rdata[port] !== host_expected[port][host_beats[port]]) begin
          fail($sformatf("port %0d: read of %h beat %0d returned %h, expected %h", port,
                         host_addr[port], host_beats[port], o_host_rdata[port],
                         host_expected[port][host_beats[port]]));
        end
        if (o_host_rlast[port] !== (host_beats[port] == BEATS - 1)) begin
          fail($sformatf("port %0d: RLAST %b at beat %0d", port, o_host_rlast[port],
                         host_beats[port]));
        end
        host_beats[port]++;
        if (host_beats[port] == BEATS) host_busy[port] = 1'b0;
      end
    end
  endtask

  function automatic bit host_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (host_busy[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // =============================================================================
  // One cycle: drive for the next edge, then sample what it will take
  // =============================================================================
  task automatic step();
    @(posedge i_clk);
    cycle++;
    #(PERIOD_NS / 4);
    for (int port = 0; port < NUM_PORTS; port++) host_drive(port);
    for (int far = 0; far < NUM_FAR; far++) far_drive(far);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) dram_drive(channel);

    #(PERIOD_NS / 4);
    if (i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) host_sample(port);
      for (int far = 0; far < NUM_FAR; far++) far_sample(far);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) dram_sample(channel);
    end
    if (cycle >= RESET_CYCLES) check_known();
  endtask

  // =============================================================================
  // Register access
  // =============================================================================
  localparam int APB_LIMIT = 64;

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] write_data,
                            output logic [APB_DATA_W-1:0] read_data);
    i_apb_psel    = 1'b1;
    i_apb_penable = 1'b0;
    i_apb_pwrite  = write;
    i_apb_paddr   = addr;
    i_apb_pwdata  = write_data;
    i_apb_pstrb   = write ? '1 : '0;
    step();

    // A ready seen here completes the access at the next edge
    i_apb_penable = 1'b1;
    #(PERIOD_NS / 8);
    for (int waited = 0; o_apb_pready !== 1'b1; waited++) begin
      if (waited == APB_LIMIT) begin
        fail($sformatf("APB access to %h not ready after %0d cycles", addr, APB_LIMIT));
        break;
      end
      step();
    end
    read_data = o_apb_prdata;
    if (o_apb_pslverr !== 1'b0) fail($sformatf("APB access to %h: PSLVERR %b", addr, o_apb_pslverr));
    if (!write && $isunknown(read_data)) fail($sformatf("APB read of %h: %h", addr, read_data));
    step();

    i_apb_psel    = 1'b0;
    i_apb_penable = 1'b0;
    i_apb_pwrite  = 1'b0;
  endtask

  task automatic apb_read_check(input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] value;
    apb_access(1'b0, addr, '0, value);
    if (value !== expected) fail($sformatf("register %h reads %h, expected %h", addr, value, expected));
  endtask

  task automatic wait_hosts(input string what);
    int start = cycle;
    while (!host_idle()) begin
      if (cycle - start >= TRAFFIC_LIMIT) begin
        fail($sformatf("%s not done after %0d cycles", what, TRAFFIC_LIMIT));
        return;
      end
      step();
    end
    $display("cycle %0d: %s done", cycle, what);
  endtask

  // =============================================================================
  // Reset from X, initialization, then traffic
  // =============================================================================
  localparam logic [ADDR_W-1:0]  ADDR_ALLOC_WRITE  = 'h0_0001_0000;
  localparam logic [ADDR_W-1:0]  ADDR_AROUND_WRITE = 'h0_0020_0040;
  localparam logic [ADDR_W-1:0]  ADDR_BYPASS_READ  = 'h0_0300_0080;
  localparam logic [ADDR_W-1:0]  ADDR_FILL_READ    = 'h0_4000_00C0;
  localparam logic [CACHE_W-1:0] CACHE_ALLOCATE    = 4'hF;
  localparam logic [CACHE_W-1:0] CACHE_NO_ALLOCATE = 4'h3;

  initial begin
    logic [APB_DATA_W-1:0] status;
    int init_cycles;

    for (int port = 0; port < NUM_PORTS; port++) begin
      host_start(port, 1'b0, '0, '0, '0, '0);
      host_busy[port] = 1'b0;
    end
    repeat (RESET_CYCLES) step();
    i_rst_n = 1'b1;

    // initialization
    status = '1;
    while (status[STATUS_INIT_BIT] !== 1'b0 && errors == 0) begin
      if (cycle - RESET_CYCLES >= INIT_LIMIT) begin
        fail($sformatf("MAINT_STATUS.init still %b after %0d cycles", status[STATUS_INIT_BIT],
                       INIT_LIMIT));
        break;
      end
      apb_access(1'b0, REG_MAINT_STATUS, '0, status);
    end
    init_cycles = cycle - RESET_CYCLES;
    $display("cycle %0d: initialization seen done %0d cycles after reset", cycle, init_cycles);

    // registers
    if (errors == 0) begin
      apb_read_check(REG_ID, ID_VALUE);
      apb_access(1'b1, REG_MAINT_START_LO, 'h0000_1234, status);
      apb_read_check(REG_MAINT_START_LO, 'h0000_1234);
    end

    // writes, one allocated and one around the cache
    if (errors == 0) begin
      host_start(0, 1'b1, ADDR_ALLOC_WRITE, CACHE_ALLOCATE, '0, '0);
      host_start(1, 1'b1, ADDR_AROUND_WRITE, CACHE_NO_ALLOCATE, '0, '0);
      wait_hosts("host writes");
    end

    // reads of both, a bypass and a demand fill
    if (errors == 0) begin
      host_start(2, 1'b0, ADDR_ALLOC_WRITE, CACHE_ALLOCATE, host_pattern(ADDR_ALLOC_WRITE, 0),
                 host_pattern(ADDR_ALLOC_WRITE, 1));
      host_start(3, 1'b0, ADDR_AROUND_WRITE, CACHE_NO_ALLOCATE,
                 host_pattern(ADDR_AROUND_WRITE, 0), host_pattern(ADDR_AROUND_WRITE, 1));
      host_start(0, 1'b0, ADDR_BYPASS_READ, CACHE_NO_ALLOCATE, far_pattern(ADDR_BYPASS_READ),
                 far_pattern(ADDR_BYPASS_READ + 32));
      host_start(1, 1'b0, ADDR_FILL_READ, CACHE_ALLOCATE, far_pattern(ADDR_FILL_READ),
                 far_pattern(ADDR_FILL_READ + 32));
      wait_hosts("host reads");
    end

    repeat (AFTER_CYCLES) step();

    if (errors != 0 || unknown_cycles != 0) begin
      $error("%0d failed checks, and %0d of %0d cycles had an unknown control output", errors,
             unknown_cycles, checked_cycles);
    end else begin
      $display("TEST PASSED: controls known over %0d cycles from the last reset cycle, through the initialization (%0d cycles), register accesses and host traffic",
               checked_cycles, init_cycles);
    end
    $finish;
  end

endmodule
