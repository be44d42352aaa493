// =============================================================================
// bdz_top.sv : Badajoz-MSC memory-side cache controller
// =============================================================================

module bdz_top
  import bdz_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,

    // ===========================================================================
    // Host ports, AXI4 subordinates
    // ===========================================================================

    input  logic [NUM_PORTS-1:0]                         i_host_awvalid,
    output logic [NUM_PORTS-1:0]                         o_host_awready,
    input  logic [NUM_PORTS-1:0][ID_W-1:0]               i_host_awid,
    input  logic [NUM_PORTS-1:0][ADDR_W-1:0]             i_host_awaddr,
    input  logic [NUM_PORTS-1:0][LEN_W-1:0]              i_host_awlen,
    input  logic [NUM_PORTS-1:0][2:0]                    i_host_awsize,
    input  logic [NUM_PORTS-1:0][1:0]                    i_host_awburst,
    input  logic [NUM_PORTS-1:0]                         i_host_awlock,
    input  logic [NUM_PORTS-1:0][CACHE_W-1:0]            i_host_awcache,
    input  logic [NUM_PORTS-1:0][PART_W-1:0]             i_host_awuser,
    input  logic [NUM_PORTS-1:0]                         i_host_wvalid,
    output logic [NUM_PORTS-1:0]                         o_host_wready,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0]             i_host_wdata,
    input  logic [NUM_PORTS-1:0][STRB_W-1:0]             i_host_wstrb,
    input  logic [NUM_PORTS-1:0]                         i_host_wlast,
    output logic [NUM_PORTS-1:0]                         o_host_bvalid,
    input  logic [NUM_PORTS-1:0]                         i_host_bready,
    output logic [NUM_PORTS-1:0][ID_W-1:0]               o_host_bid,
    output logic [NUM_PORTS-1:0][1:0]                    o_host_bresp,
    input  logic [NUM_PORTS-1:0]                         i_host_arvalid,
    output logic [NUM_PORTS-1:0]                         o_host_arready,
    input  logic [NUM_PORTS-1:0][ID_W-1:0]               i_host_arid,
    input  logic [NUM_PORTS-1:0][ADDR_W-1:0]             i_host_araddr,
    input  logic [NUM_PORTS-1:0][LEN_W-1:0]              i_host_arlen,
    input  logic [NUM_PORTS-1:0][2:0]                    i_host_arsize,
    input  logic [NUM_PORTS-1:0][1:0]                    i_host_arburst,
    input  logic [NUM_PORTS-1:0]                         i_host_arlock,
    input  logic [NUM_PORTS-1:0][CACHE_W-1:0]            i_host_arcache,
    input  logic [NUM_PORTS-1:0][PART_W-1:0]             i_host_aruser,
    output logic [NUM_PORTS-1:0]                         o_host_rvalid,
    input  logic [NUM_PORTS-1:0]                         i_host_rready,
    output logic [NUM_PORTS-1:0][ID_W-1:0]               o_host_rid,
    output logic [NUM_PORTS-1:0][DATA_W-1:0]             o_host_rdata,
    output logic [NUM_PORTS-1:0][1:0]                    o_host_rresp,
    output logic [NUM_PORTS-1:0]                         o_host_rlast,

    // ===========================================================================
    // Far-memory managers, AXI4
    // ===========================================================================

    output logic [NUM_FAR-1:0]                           o_far_awvalid,
    input  logic [NUM_FAR-1:0]                           i_far_awready,
    output logic [NUM_FAR-1:0][FAR_ID_W-1:0]             o_far_awid,
    output logic [NUM_FAR-1:0][ADDR_W-1:0]               o_far_awaddr,
    output logic [NUM_FAR-1:0][LEN_W-1:0]                o_far_awlen,
    output logic [NUM_FAR-1:0][2:0]                      o_far_awsize,
    output logic [NUM_FAR-1:0][1:0]                      o_far_awburst,
    output logic [NUM_FAR-1:0]                           o_far_wvalid,
    input  logic [NUM_FAR-1:0]                           i_far_wready,
    output logic [NUM_FAR-1:0][DATA_W-1:0]               o_far_wdata,
    output logic [NUM_FAR-1:0][STRB_W-1:0]               o_far_wstrb,
    output logic [NUM_FAR-1:0]                           o_far_wlast,
    output logic [NUM_FAR-1:0]                           o_far_wuser,
    input  logic [NUM_FAR-1:0]                           i_far_bvalid,
    output logic [NUM_FAR-1:0]                           o_far_bready,
    input  logic [NUM_FAR-1:0][FAR_ID_W-1:0]             i_far_bid,
    input  logic [NUM_FAR-1:0][1:0]                      i_far_bresp,
    output logic [NUM_FAR-1:0]                           o_far_arvalid,
    input  logic [NUM_FAR-1:0]                           i_far_arready,
    output logic [NUM_FAR-1:0][FAR_ID_W-1:0]             o_far_arid,
    output logic [NUM_FAR-1:0][ADDR_W-1:0]               o_far_araddr,
    output logic [NUM_FAR-1:0][LEN_W-1:0]                o_far_arlen,
    output logic [NUM_FAR-1:0][2:0]                      o_far_arsize,
    output logic [NUM_FAR-1:0][1:0]                      o_far_arburst,
    input  logic [NUM_FAR-1:0]                           i_far_rvalid,
    output logic [NUM_FAR-1:0]                           o_far_rready,
    input  logic [NUM_FAR-1:0][FAR_ID_W-1:0]             i_far_rid,
    input  logic [NUM_FAR-1:0][DATA_W-1:0]               i_far_rdata,
    input  logic [NUM_FAR-1:0][1:0]                      i_far_rresp,
    input  logic [NUM_FAR-1:0]                           i_far_rlast,
    input  logic [NUM_FAR-1:0]                           i_far_ruser,

    // ===========================================================================
    // Stacked-DRAM channels
    // ===========================================================================

    output logic [NUM_CHANNELS-1:0]                      o_dram_rst_n,
    output logic [NUM_CHANNELS-1:0][CMD_W-1:0]           o_dram_cmd,
    output logic [NUM_CHANNELS-1:0][BANK_W-1:0]          o_dram_bank,
    output logic [NUM_CHANNELS-1:0][ROW_W-1:0]           o_dram_row,
    output logic [NUM_CHANNELS-1:0][COL_W-1:0]           o_dram_col,
    output logic [NUM_CHANNELS-1:0]                      o_dram_wvalid,
    output logic [NUM_CHANNELS-1:0][DATA_W-1:0]         o_dram_wdata,
    output logic [NUM_CHANNELS-1:0][BEAT_CHECK_W-1:0]    o_dram_wcheck,
    output logic [NUM_CHANNELS-1:0][WORDS_PER_BEAT-1:0]  o_dram_wmask,
    input  logic [NUM_CHANNELS-1:0]                      i_dram_rvalid,
    input  logic [NUM_CHANNELS-1:0][DATA_W-1:0]          i_dram_rdata,
    input  logic [NUM_CHANNELS-1:0][BEAT_CHECK_W-1:0]    i_dram_rcheck,

    // ===========================================================================
    // Registers
    // ===========================================================================

    input  logic                                         i_apb_psel,
    input  logic                                         i_apb_penable,
    input  logic                                         i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0]                        i_apb_paddr,
    input  logic [APB_DATA_W-1:0]                        i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]                      i_apb_pstrb,
    output logic                                         o_apb_pready,
    output logic [APB_DATA_W-1:0]                        o_apb_prdata,
    output logic                                         o_apb_pslverr,
    output logic                                         o_irq
);

  // ===========================================================================
  // Host ports to router
  // ===========================================================================

  logic   [NUM_PORTS-1:0]                          port_req_valid;
  logic   [NUM_PORTS-1:0][NUM_SLICES-1:0]          port_req_credit;
  logic   [NUM_PORTS-1:0]                          port_req_slice;
  logic   [NUM_PORTS-1:0]                          port_hint_valid;
  logic   [NUM_PORTS-1:0][SADDR_W-1:0]             port_hint_saddr;
  sreq_t  [NUM_PORTS-1:0]                          port_req;
  logic   [NUM_PORTS-1:0][SECTOR_BITS-1:0]         port_req_data;
  logic   [NUM_PORTS-1:0][SECTOR_STRB_W-1:0]       port_req_strb;
  logic   [NUM_PORTS-1:0][1:0]                     port_rbeat_valid;
  rbeat_t [NUM_PORTS-1:0][1:0]                     port_rbeat;
  logic   [NUM_PORTS-1:0][NUM_SLICES-1:0]          port_wdone_valid;
  wdone_t [NUM_PORTS-1:0][NUM_SLICES-1:0]          port_wdone;

  // ===========================================================================
  // Router to slices
  // ===========================================================================

  logic   [NUM_SLICES-1:0]                         slc_valid;
  logic   [NUM_SLICES-1:0]                         slc_ready;
  lreq_t  [NUM_SLICES-1:0]                         slc_req;
  logic   [NUM_SLICES-1:0][SECTOR_BITS-1:0]        slc_data;
  logic   [NUM_SLICES-1:0][CH_PER_SLICE-1:0][1:0]  slc_chq_credit;
  logic   [NUM_SLICES-1:0][1:0]                    slc_farq_credit;
  logic   [NUM_SLICES-1:0][1:0]                    slc_rsp_valid;
  logic   [NUM_SLICES-1:0][1:0]                    slc_rsp_ready;
  rbeat_t [NUM_SLICES-1:0][1:0]                    slc_rsp;
  logic   [NUM_SLICES-1:0]                         slc_wdone_valid;
  wdone_t [NUM_SLICES-1:0]                         slc_wdone;
  logic   [NUM_SLICES-1:0][WSLOTS-1:0]             slc_rel_mask;
  logic   [NUM_SLICES-1:0]                         slc_probe_valid;
  logic   [NUM_SLICES-1:0][SADDR_W-1:0]            slc_probe_saddr;
  logic   [NUM_SLICES-1:0]                         slc_probe_hit;
  logic   [NUM_SLICES-1:0]                         slc_init_done;
  logic   [NUM_SLICES-1:0][WSLOTS-1:0]             haz_busy;
  logic   [NUM_CHANNELS-1:0]                       chan_wake;
  logic   [NUM_CHANNELS-1:0]                       home_wake;
  logic                                            init_done;

  // ===========================================================================
  // Slices to channels
  // ===========================================================================

  logic   [NUM_CHANNELS-1:0]                       creq_valid;
  logic   [NUM_CHANNELS-1:0]                       creq_ready;
  creq_t  [NUM_CHANNELS-1:0]                       creq;
  logic   [NUM_CHANNELS-1:0][SECTOR_BITS-1:0]      creq_data;
  logic   [NUM_CHANNELS-1:0][SECTOR_CHECK_W-1:0]   creq_check;
  logic   [NUM_CHANNELS-1:0]                       crsp_valid;
  logic   [NUM_CHANNELS-1:0]                       crsp_ready;
  crsp_t  [NUM_CHANNELS-1:0]                       crsp;
  logic   [NUM_CHANNELS-1:0][NUM_BANKS-1:0]        row_hold;
  logic   [NUM_CHANNELS-1:0]                       chan_rel_valid;
  logic   [NUM_CHANNELS-1:0][WSLOT_W-1:0]          chan_rel_wslot;

  // ===========================================================================
  // Registers, maintenance and events
  // ===========================================================================

  chan_cfg_t                                       chan_cfg;
  slice_cfg_t                                      slice_cfg;
  logic                                            maint_cmd_valid;
  logic                                            maint_cmd_invalidate;
  logic                                            maint_cmd_range;
  logic   [SB_W-1:0]                               maint_range_start;
  logic   [SB_W-1:0]                               maint_range_end;
  logic                                            maint_busy;
  logic                                            maint_done;
  logic                                            maint_start;
  logic                                            way_cmd_valid;
  logic   [NUM_WAYS-1:0]                           way_target;
  logic   [NUM_WAYS-1:0]                           ways_enabled;
  logic                                            way_busy;
  logic                                            way_done;
  logic   [NUM_SLICES-1:0]                         maint_valid;
  logic   [NUM_SLICES-1:0]                         maint_ready;
  maint_req_t [NUM_SLICES-1:0]                     maint_req;
  logic   [NUM_SLICES-1:0]                         maint_pending;
  logic   [NUM_WAYS-1:0]                           way_lookup_en;
  logic   [NUM_WAYS-1:0]                           way_alloc_en;
  logic   [NUM_WAYS-1:0]                           way_inst_en;
  logic   [NUM_SLICES-1:0]                         tag_inj_valid;
  logic                                            tag_inj_double;
  logic   [NUM_SLICES-1:0]                         tag_inj_done;
  logic   [NUM_CHANNELS-1:0]                       data_inj_valid;
  logic                                            data_inj_double;
  chan_event_t  [NUM_CHANNELS-1:0]                 chan_event;
  slice_event_t [NUM_SLICES-1:0]                   slice_event;
  err_event_t   [NUM_SLICES-1:0][SLICE_ERR_LANES-1:0] err_event;

  assign init_done = &slc_init_done;

  // ===========================================================================
  // Host ports
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bdz_host_port u_host_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init_done  (init_done),
        .i_awvalid    (i_host_awvalid[p]),
        .o_awready    (o_host_awready[p]),
        .i_awid       (i_host_awid[p]),
        .i_awaddr     (i_host_awaddr[p]),
        .i_awlen      (i_host_awlen[p]),
        .i_awsize     (i_host_awsize[p]),
        .i_awburst    (i_host_awburst[p]),
        .i_awlock     (i_host_awlock[p]),
        .i_awcache    (i_host_awcache[p]),
        .i_awuser     (i_host_awuser[p]),
        .i_wvalid     (i_host_wvalid[p]),
        .o_wready     (o_host_wready[p]),
        .i_wdata      (i_host_wdata[p]),
        .i_wstrb      (i_host_wstrb[p]),
        .i_wlast      (i_host_wlast[p]),
        .o_bvalid     (o_host_bvalid[p]),
        .i_bready     (i_host_bready[p]),
        .o_bid        (o_host_bid[p]),
        .o_bresp      (o_host_bresp[p]),
        .i_arvalid    (i_host_arvalid[p]),
        .o_arready    (o_host_arready[p]),
        .i_arid       (i_host_arid[p]),
        .i_araddr     (i_host_araddr[p]),
        .i_arlen      (i_host_arlen[p]),
        .i_arsize     (i_host_arsize[p]),
        .i_arburst    (i_host_arburst[p]),
        .i_arlock     (i_host_arlock[p]),
        .i_arcache    (i_host_arcache[p]),
        .i_aruser     (i_host_aruser[p]),
        .o_rvalid     (o_host_rvalid[p]),
        .i_rready     (i_host_rready[p]),
        .o_rid        (o_host_rid[p]),
        .o_rdata      (o_host_rdata[p]),
        .o_rresp      (o_host_rresp[p]),
        .o_rlast      (o_host_rlast[p]),
        .o_req_valid  (port_req_valid[p]),        .i_req_credit (port_req_credit[p]),
        .o_req_slice  (port_req_slice[p]),
        .o_req        (port_req[p]),
        .o_req_data   (port_req_data[p]),
        .o_req_strb   (port_req_strb[p]),
        .o_hint_valid (port_hint_valid[p]),
        .o_hint_saddr (port_hint_saddr[p]),
        .i_rbeat_valid(port_rbeat_valid[p]),
        .i_rbeat      (port_rbeat[p]),
        .i_wdone_valid(port_wdone_valid[p]),
        .i_wdone      (port_wdone[p])
    );
  end

  // ===========================================================================
  // Router
  // ===========================================================================

  bdz_router #(
      .NUM_SETS(NUM_SETS)
  ) u_router (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (port_req_valid),      .o_req_credit    (port_req_credit),
      .i_req_slice     (port_req_slice),
      .i_req           (port_req),
      .i_req_data      (port_req_data),
      .i_req_strb      (port_req_strb),
      .o_rbeat_valid   (port_rbeat_valid),
      .o_rbeat         (port_rbeat),
      .o_wdone_valid   (port_wdone_valid),
      .o_wdone         (port_wdone),
      .o_slc_valid     (slc_valid),
      .i_slc_ready     (slc_ready),
      .o_slc_req       (slc_req),
      .o_slc_data      (slc_data),
      .i_chq_credit    (slc_chq_credit),
      .i_farq_credit   (slc_farq_credit),
      .i_rsp_valid     (slc_rsp_valid),
      .o_rsp_ready     (slc_rsp_ready),
      .i_rsp           (slc_rsp),
      .i_wdone_valid   (slc_wdone_valid),
      .i_wdone         (slc_wdone),
      .i_chan_rel_valid(chan_rel_valid),
      .i_chan_rel_wslot(chan_rel_wslot),
      .i_slc_rel_mask  (slc_rel_mask),
      .i_probe_valid   (slc_probe_valid),
      .i_probe_saddr   (slc_probe_saddr),
      .o_probe_hit     (slc_probe_hit),
      .o_haz_busy      (haz_busy),
      .i_hint_valid    (port_hint_valid),
      .i_hint_saddr    (port_hint_saddr),
      .o_chan_wake     (chan_wake)
  );

  // ===========================================================================
  // Slices
  // ===========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    localparam int CH0 = s * CH_PER_SLICE;

    bdz_slice #(
        .NUM_SETS      (NUM_SETS),
        .TAG_CACHE_SETS(TAG_CACHE_SETS),
        .SLICE_ID      (s)
    ) u_slice (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (slice_cfg),
        .i_req_valid    (slc_valid[s]),
        .o_req_ready    (slc_ready[s]),
        .i_req          (slc_req[s]),
        .i_req_data     (slc_data[s]),
        .o_chq_credit   (slc_chq_credit[s]),
        .o_farq_credit  (slc_farq_credit[s]),
        .o_rsp_valid    (slc_rsp_valid[s]),
        .i_rsp_ready    (slc_rsp_ready[s]),
        .o_rsp          (slc_rsp[s]),
        .o_wdone_valid  (slc_wdone_valid[s]),
        .o_wdone        (slc_wdone[s]),
        .o_rel_mask     (slc_rel_mask[s]),
        .o_probe_valid  (slc_probe_valid[s]),
        .o_probe_saddr  (slc_probe_saddr[s]),
        .i_probe_hit    (slc_probe_hit[s]),
        .o_init_done    (slc_init_done[s]),
        .o_creq_valid   (creq_valid[CH0+:CH_PER_SLICE]),
        .i_creq_ready   (creq_ready[CH0+:CH_PER_SLICE]),
        .o_creq         (creq[CH0+:CH_PER_SLICE]),
        .o_creq_data    (creq_data[CH0+:CH_PER_SLICE]),
        .o_creq_check   (creq_check[CH0+:CH_PER_SLICE]),
        .i_crsp_valid   (crsp_valid[CH0+:CH_PER_SLICE]),
        .o_crsp_ready   (crsp_ready[CH0+:CH_PER_SLICE]),
        .i_crsp         (crsp[CH0+:CH_PER_SLICE]),
        .o_row_hold     (row_hold[CH0+:CH_PER_SLICE]),
        .o_home_wake    (home_wake[CH0+:CH_PER_SLICE]),
        .i_dram_wvalid  (o_dram_wvalid[CH0+:CH_PER_SLICE]),
        .o_far_awvalid  (o_far_awvalid[s]),
        .i_far_awready  (i_far_awready[s]),
        .o_far_awid     (o_far_awid[s]),
        .o_far_awaddr   (o_far_awaddr[s]),
        .o_far_awlen    (o_far_awlen[s]),
        .o_far_awsize   (o_far_awsize[s]),
        .o_far_awburst  (o_far_awburst[s]),
        .o_far_wvalid   (o_far_wvalid[s]),
        .i_far_wready   (i_far_wready[s]),
        .o_far_wdata    (o_far_wdata[s]),
        .o_far_wstrb    (o_far_wstrb[s]),
        .o_far_wlast    (o_far_wlast[s]),
        .o_far_wuser    (o_far_wuser[s]),
        .i_far_bvalid   (i_far_bvalid[s]),
        .o_far_bready   (o_far_bready[s]),
        .i_far_bid      (i_far_bid[s]),
        .i_far_bresp    (i_far_bresp[s]),
        .o_far_arvalid  (o_far_arvalid[s]),
        .i_far_arready  (i_far_arready[s]),
        .o_far_arid     (o_far_arid[s]),
        .o_far_araddr   (o_far_araddr[s]),
        .o_far_arlen    (o_far_arlen[s]),
        .o_far_arsize   (o_far_arsize[s]),
        .o_far_arburst  (o_far_arburst[s]),
        .i_far_rvalid   (i_far_rvalid[s]),
        .o_far_rready   (o_far_rready[s]),
        .i_far_rid      (i_far_rid[s]),
        .i_far_rdata    (i_far_rdata[s]),
        .i_far_rresp    (i_far_rresp[s]),
        .i_far_rlast    (i_far_rlast[s]),
        .i_far_ruser    (i_far_ruser[s]),
        .i_maint_valid  (maint_valid[s]),
        .o_maint_ready  (maint_ready[s]),
        .i_maint        (maint_req[s]),
        .o_maint_pending(maint_pending[s]),
        .i_maint_start  (maint_start),
        .i_way_lookup_en(way_lookup_en),
        .i_way_alloc_en (way_alloc_en),
        .i_way_inst_en  (way_inst_en),
        .i_tag_inj_valid(tag_inj_valid[s]),
        .i_tag_inj_double(tag_inj_double),
        .o_tag_inj_done (tag_inj_done[s]),
        .o_event        (slice_event[s]),
        .o_err_event    (err_event[s])
    );
  end

  // ===========================================================================
  // Channel schedulers
  // ===========================================================================

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    bdz_chan_sched u_chan_sched (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (chan_cfg),
        .i_req_valid   (creq_valid[c]),
        .o_req_ready   (creq_ready[c]),
        .i_req         (creq[c]),
        .i_req_data    (creq_data[c]),
        .i_req_check   (creq_check[c]),
        .o_rsp_valid   (crsp_valid[c]),
        .i_rsp_ready   (crsp_ready[c]),
        .o_rsp         (crsp[c]),
        .o_wr_rel_valid(chan_rel_valid[c]),
        .o_wr_rel_wslot(chan_rel_wslot[c]),
        .i_row_hold    (row_hold[c]),
        .i_wake        (chan_wake[c] || home_wake[c]),
        .i_inj_valid   (data_inj_valid[c]),
        .i_inj_double  (data_inj_double),
        .o_event       (chan_event[c]),
        .o_dram_rst_n  (o_dram_rst_n[c]),
        .o_dram_cmd    (o_dram_cmd[c]),
        .o_dram_bank   (o_dram_bank[c]),
        .o_dram_row    (o_dram_row[c]),
        .o_dram_col    (o_dram_col[c]),
        .o_dram_wvalid (o_dram_wvalid[c]),
        .o_dram_wdata  (o_dram_wdata[c]),
        .o_dram_wcheck (o_dram_wcheck[c]),
        .o_dram_wmask  (o_dram_wmask[c]),
        .i_dram_rvalid (i_dram_rvalid[c]),
        .i_dram_rdata  (i_dram_rdata[c]),
        .i_dram_rcheck (i_dram_rcheck[c])
    );
  end

  // ===========================================================================
  // Maintenance and way power
  // ===========================================================================

  bdz_maint_pwr #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_maint_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (slc_init_done),
      .i_cmd_valid     (maint_cmd_valid),
      .i_cmd_invalidate(maint_cmd_invalidate),
      .i_cmd_range     (maint_cmd_range),
      .i_range_start   (maint_range_start),
      .i_range_end     (maint_range_end),
      .o_busy          (maint_busy),
      .o_done          (maint_done),
      .o_start         (maint_start),
      .i_way_cmd_valid (way_cmd_valid),
      .i_way_target    (way_target),
      .o_ways_enabled  (ways_enabled),
      .o_way_busy      (way_busy),
      .o_way_done      (way_done),
      .o_maint_valid   (maint_valid),
      .i_maint_ready   (maint_ready),
      .o_maint         (maint_req),
      .i_maint_pending (maint_pending),
      .o_way_lookup_en (way_lookup_en),
      .o_way_alloc_en  (way_alloc_en),
      .o_way_inst_en   (way_inst_en),
      .i_haz_busy      (haz_busy)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  bdz_regs #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_apb_psel            (i_apb_psel),
      .i_apb_penable         (i_apb_penable),
      .i_apb_pwrite          (i_apb_pwrite),
      .i_apb_paddr           (i_apb_paddr),
      .i_apb_pwdata          (i_apb_pwdata),
      .i_apb_pstrb           (i_apb_pstrb),
      .o_apb_pready          (o_apb_pready),
      .o_apb_prdata          (o_apb_prdata),
      .o_apb_pslverr         (o_apb_pslverr),
      .o_irq                 (o_irq),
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
  // Build checks
  // ===========================================================================

  if (!build_legal(NUM_SETS, TAG_CACHE_SETS)) begin : g_illegal_build
    $error("illegal build: NUM_SETS %0d, TAG_CACHE_SETS %0d", NUM_SETS, TAG_CACHE_SETS);
  end

endmodule
