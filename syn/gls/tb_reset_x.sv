// =============================================================================
// tb_reset_x.sv : netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_x;
  import bdz_pkg::*;

  localparam real PERIOD_NS     = 2.222;
  localparam int  RESET_CYCLES  = 16;
  localparam int  WATCH_CYCLES  = 64;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  // =============================================================================
  // Ports held idle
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
  logic [NUM_PORTS-1:0][4:0]        host_controls;
  logic [NUM_FAR-1:0][4:0]          far_controls;
  logic [NUM_CHANNELS-1:0][CMD_W+1:0] dram_controls;
  logic [2:0]                       apb_controls;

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

  // =============================================================================
  // Reset from X, then watch
  // =============================================================================
  int unknown_cycles = 0;

  task automatic check_known(input int cycle);
    if ($isunknown({host_controls, far_controls, dram_controls, apb_controls})) begin
      unknown_cycles++;
      $display("cycle %0d: host %b far %b dram %b apb %b", cycle, host_controls, far_controls,
               dram_controls, apb_controls);
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge i_clk);
    #(PERIOD_NS / 4) check_known(-1);
    i_rst_n = 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge i_clk);
      #(PERIOD_NS / 4) check_known(cycle);
    end
    if (unknown_cycles != 0) begin
      $error("%0d of %0d cycles had an unknown control output", unknown_cycles, WATCH_CYCLES + 1);
    end else begin
      $display("TEST PASSED: controls known from the last reset cycle through %0d cycles after",
               WATCH_CYCLES);
    end
    $finish;
  end

endmodule
