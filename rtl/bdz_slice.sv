// =============================================================================
// bdz_slice.sv : one cache slice, control and data sides
// =============================================================================

module bdz_slice
  import bdz_pkg::*;
  import bdz_tag_pkg::*;
  import bdz_dp_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384,
    parameter int SLICE_ID       = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input slice_cfg_t i_cfg,

    // admission from the router
    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  lreq_t                   i_req,
    input  logic  [SECTOR_BITS-1:0] i_req_data,

    // credits, responses and hazard release to the router
    output logic   [CH_PER_SLICE-1:0][1:0] o_chq_credit,
    output logic   [             1:0]      o_farq_credit,
    output logic   [             1:0]      o_rsp_valid,
    input  logic   [             1:0]      i_rsp_ready,
    output rbeat_t [             1:0]      o_rsp,
    output logic                           o_wdone_valid,
    output wdone_t                         o_wdone,
    output logic   [      WSLOTS-1:0]      o_rel_mask,
    output logic                           o_probe_valid,
    output logic   [     SADDR_W-1:0]      o_probe_saddr,
    input  logic                           i_probe_hit,
    output logic                           o_init_done,

    // channel schedulers
    output logic  [CH_PER_SLICE-1:0]                     o_creq_valid,
    input  logic  [CH_PER_SLICE-1:0]                     i_creq_ready,
    output creq_t [CH_PER_SLICE-1:0]                     o_creq,
    output logic  [CH_PER_SLICE-1:0][   SECTOR_BITS-1:0] o_creq_data,
    output logic  [CH_PER_SLICE-1:0][SECTOR_CHECK_W-1:0] o_creq_check,
    input  logic  [CH_PER_SLICE-1:0]                     i_crsp_valid,
    output logic  [CH_PER_SLICE-1:0]                     o_crsp_ready,
    input  crsp_t [CH_PER_SLICE-1:0]                     i_crsp,
    output logic  [CH_PER_SLICE-1:0][     NUM_BANKS-1:0] o_row_hold,
    output logic  [CH_PER_SLICE-1:0]                     o_home_wake,
    input  logic  [CH_PER_SLICE-1:0]                     i_dram_wvalid,

    // far-memory AXI4 manager
    output logic                o_far_awvalid,
    input  logic                i_far_awready,
    output logic [FAR_ID_W-1:0] o_far_awid,
    output logic [  ADDR_W-1:0] o_far_awaddr,
    output logic [   LEN_W-1:0] o_far_awlen,
    output logic [         2:0] o_far_awsize,
    output logic [         1:0] o_far_awburst,
    output logic                o_far_wvalid,
    input  logic                i_far_wready,
    output logic [  DATA_W-1:0] o_far_wdata,
    output logic [  STRB_W-1:0] o_far_wstrb,
    output logic                o_far_wlast,
    output logic                o_far_wuser,
    input  logic                i_far_bvalid,
    output logic                o_far_bready,
    input  logic [FAR_ID_W-1:0] i_far_bid,
    input  logic [         1:0] i_far_bresp,
    output logic                o_far_arvalid,
    input  logic                i_far_arready,
    output logic [FAR_ID_W-1:0] o_far_arid,
    output logic [  ADDR_W-1:0] o_far_araddr,
    output logic [   LEN_W-1:0] o_far_arlen,
    output logic [         2:0] o_far_arsize,
    output logic [         1:0] o_far_arburst,
    input  logic                i_far_rvalid,
    output logic                o_far_rready,
    input  logic [FAR_ID_W-1:0] i_far_rid,
    input  logic [  DATA_W-1:0] i_far_rdata,
    input  logic [         1:0] i_far_rresp,
    input  logic                i_far_rlast,
    input  logic                i_far_ruser,

    // maintenance and way power
    input  logic                      i_maint_valid,
    output logic                      o_maint_ready,
    input  maint_req_t                i_maint,
    output logic                      o_maint_pending,
    input  logic                      i_maint_start,
    input  logic       [NUM_WAYS-1:0] i_way_lookup_en,
    input  logic       [NUM_WAYS-1:0] i_way_alloc_en,
    input  logic       [NUM_WAYS-1:0] i_way_inst_en,
    input  logic                      i_tag_inj_valid,
    input  logic                      i_tag_inj_double,
    output logic                      o_tag_inj_done,

    // counter events and error log
    output slice_event_t                  o_event,
    output err_event_t   [DATA_ERR_SRC:0] o_err_event
);

  // ===========================================================================
  // Control to data
  // ===========================================================================

  logic                         chq_valid;
  chq_t                         chq;
  logic       [            1:0] farq_valid;
  farq_t      [            1:0] farq;
  logic                         farq_pf_space;
  logic                         rowwr_valid;
  rowwr_t                       rowwr;
  logic                         evict_valid;
  evict_t                       evict;
  logic                         errrsp_valid;
  errrsp_t                      errrsp;
  logic       [ MT_ENTRIES-1:0] row_ready;

  // ===========================================================================
  // Data to control
  // ===========================================================================

  logic       [            1:0] mt_done_valid;
  mt_done_t   [            1:0] mt_done;
  logic                         evict_readout_valid;
  logic       [       MT_W-1:0] evict_readout_entry;
  logic                         evict_wb_valid;
  logic       [       MT_W-1:0] evict_wb_entry;
  logic                         evict_credit;
  logic                         rowwr_credit;

  // ===========================================================================
  // Tag blocks
  // ===========================================================================

  logic       [            1:0] blk_fetch_valid;
  blk_fetch_t [            1:0] blk_fetch;
  logic       [SECTOR_BITS-1:0] blk_wb_data;
  logic                         blk_ret_valid;
  blk_ret_t                     blk_ret;
  logic       [SECTOR_BITS-1:0] blk_ret_data;
  logic                         blk_ret_ready;
  logic                         ctrl_init_done;
  logic                         home_init_done;

  // Host ports open once the tag RAMs and every home are initialized
  assign o_init_done = ctrl_init_done && home_init_done;

  // home channel of a line fill leaves power-down
  logic home_wake_valid;
  logic home_wake_ch;

  always_comb begin
    o_home_wake = '0;
    o_home_wake[home_wake_ch] = home_wake_valid;
  end

  // ===========================================================================
  // Credits and release
  // ===========================================================================

  logic         [CH_PER_SLICE-1:0] chq_unused;
  logic                            farq_unused;
  logic         [CH_PER_SLICE-1:0] chq_pop;
  logic                            farq_pop;
  logic                            drop_valid;
  logic         [     WSLOT_W-1:0] drop_wslot;
  logic         [      WSLOTS-1:0] data_rel_mask;
  slice_event_t                    ctrl_event;
  slice_event_t                    data_event;

  always_comb begin
    for (int ch = 0; ch < CH_PER_SLICE; ch++) begin
      o_chq_credit[ch] = 2'(chq_unused[ch]) + 2'(chq_pop[ch]);
    end
    o_farq_credit = 2'(farq_unused) + 2'(farq_pop);
    o_rel_mask    = data_rel_mask;
    if (drop_valid) o_rel_mask[drop_wslot] = 1'b1;
    o_event = ctrl_event | data_event;
  end

  // ===========================================================================
  // Control side
  // ===========================================================================

  bdz_slice_ctrl #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_ctrl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_req_valid          (i_req_valid),
      .o_req_ready          (o_req_ready),
      .i_req                (i_req),
      .o_chq_unused         (chq_unused),
      .o_farq_unused        (farq_unused),
      .o_wdone_valid        (o_wdone_valid),
      .o_wdone              (o_wdone),
      .o_drop_valid         (drop_valid),
      .o_drop_wslot         (drop_wslot),
      .o_probe_valid        (o_probe_valid),
      .o_probe_saddr        (o_probe_saddr),
      .i_probe_hit          (i_probe_hit),
      .o_init_done          (ctrl_init_done),
      .o_chq_valid          (chq_valid),
      .o_chq                (chq),
      .o_farq_valid         (farq_valid),
      .o_farq               (farq),
      .i_farq_pf_space      (farq_pf_space),
      .o_rowwr_valid        (rowwr_valid),
      .o_rowwr              (rowwr),
      .o_evict_valid        (evict_valid),
      .o_evict              (evict),
      .o_errrsp_valid       (errrsp_valid),
      .o_errrsp             (errrsp),
      .o_row_ready          (row_ready),
      .o_row_hold           (o_row_hold),
      .i_mt_done_valid      (mt_done_valid),
      .i_mt_done            (mt_done),
      .i_evict_readout_valid(evict_readout_valid),
      .i_evict_readout_entry(evict_readout_entry),
      .i_evict_wb_valid     (evict_wb_valid),
      .i_evict_wb_entry     (evict_wb_entry),
      .i_evict_credit       (evict_credit),
      .i_rowwr_credit       (rowwr_credit),
      .i_maint_valid        (i_maint_valid),
      .o_maint_ready        (o_maint_ready),
      .i_maint              (i_maint),
      .o_maint_pending      (o_maint_pending),
      .i_maint_start        (i_maint_start),
      .i_way_lookup_en      (i_way_lookup_en),
      .i_way_alloc_en       (i_way_alloc_en),
      .i_way_inst_en        (i_way_inst_en),
      .i_tag_inj_valid      (i_tag_inj_valid),
      .i_tag_inj_double     (i_tag_inj_double),
      .o_tag_inj_done       (o_tag_inj_done),
      .o_blk_fetch_valid    (blk_fetch_valid),
      .o_blk_fetch          (blk_fetch),
      .o_blk_wb_data        (blk_wb_data),
      .i_blk_ret_valid      (blk_ret_valid),
      .i_blk_ret            (blk_ret),
      .i_blk_ret_data       (blk_ret_data),
      .o_blk_ret_ready      (blk_ret_ready),
      .i_home_init_done     (home_init_done),
      .o_home_wake_valid    (home_wake_valid),
      .o_home_wake_ch       (home_wake_ch),
      .o_event              (ctrl_event),
      .o_err_event          (o_err_event[0])
  );

  // ===========================================================================
  // Data side
  // ===========================================================================

  bdz_slice_data #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS),
      .SLICE_ID      (SLICE_ID)
  ) u_data (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_adm_valid          (i_req_valid && o_req_ready && i_req.req.write),
      .i_adm_wslot          (i_req.wslot),
      .i_adm_data           (i_req_data),
      .i_adm_strb           (i_req.strb),
      .i_chq_valid          (chq_valid),
      .i_chq                (chq),
      .i_farq_valid         (farq_valid),
      .i_farq               (farq),
      .o_farq_pf_space      (farq_pf_space),
      .i_rowwr_valid        (rowwr_valid),
      .i_rowwr              (rowwr),
      .i_evict_valid        (evict_valid),
      .i_evict              (evict),
      .i_errrsp_valid       (errrsp_valid),
      .i_errrsp             (errrsp),
      .i_row_ready          (row_ready),
      .i_blk_fetch_valid    (blk_fetch_valid),
      .i_blk_fetch          (blk_fetch),
      .i_blk_wb_data        (blk_wb_data),
      .o_blk_ret_valid      (blk_ret_valid),
      .o_blk_ret            (blk_ret),
      .o_blk_ret_data       (blk_ret_data),
      .i_blk_ret_ready      (blk_ret_ready),
      .i_dram_wvalid        (i_dram_wvalid),
      .o_home_init_done     (home_init_done),
      .o_mt_done_valid      (mt_done_valid),
      .o_mt_done            (mt_done),
      .o_evict_readout_valid(evict_readout_valid),
      .o_evict_readout_entry(evict_readout_entry),
      .o_evict_wb_valid     (evict_wb_valid),
      .o_evict_wb_entry     (evict_wb_entry),
      .o_evict_credit       (evict_credit),
      .o_rowwr_credit       (rowwr_credit),
      .o_chq_pop            (chq_pop),
      .o_farq_pop           (farq_pop),
      .o_rel_mask           (data_rel_mask),
      .o_rsp_valid          (o_rsp_valid),
      .i_rsp_ready          (i_rsp_ready),
      .o_rsp                (o_rsp),
      .o_creq_valid         (o_creq_valid),
      .i_creq_ready         (i_creq_ready),
      .o_creq               (o_creq),
      .o_creq_data          (o_creq_data),
      .o_creq_check         (o_creq_check),
      .i_crsp_valid         (i_crsp_valid),
      .o_crsp_ready         (o_crsp_ready),
      .i_crsp               (i_crsp),
      .o_far_awvalid        (o_far_awvalid),
      .i_far_awready        (i_far_awready),
      .o_far_awid           (o_far_awid),
      .o_far_awaddr         (o_far_awaddr),
      .o_far_awlen          (o_far_awlen),
      .o_far_awsize         (o_far_awsize),
      .o_far_awburst        (o_far_awburst),
      .o_far_wvalid         (o_far_wvalid),
      .i_far_wready         (i_far_wready),
      .o_far_wdata          (o_far_wdata),
      .o_far_wstrb          (o_far_wstrb),
      .o_far_wlast          (o_far_wlast),
      .o_far_wuser          (o_far_wuser),
      .i_far_bvalid         (i_far_bvalid),
      .o_far_bready         (o_far_bready),
      .i_far_bid            (i_far_bid),
      .i_far_bresp          (i_far_bresp),
      .o_far_arvalid        (o_far_arvalid),
      .i_far_arready        (i_far_arready),
      .o_far_arid           (o_far_arid),
      .o_far_araddr         (o_far_araddr),
      .o_far_arlen          (o_far_arlen),
      .o_far_arsize         (o_far_arsize),
      .o_far_arburst        (o_far_arburst),
      .i_far_rvalid         (i_far_rvalid),
      .o_far_rready         (o_far_rready),
      .i_far_rid            (i_far_rid),
      .i_far_rdata          (i_far_rdata),
      .i_far_rresp          (i_far_rresp),
      .i_far_rlast          (i_far_rlast),
      .i_far_ruser          (i_far_ruser),
      .o_event              (data_event),
      .o_err_event          (o_err_event[DATA_ERR_SRC:1])
  );

endmodule
