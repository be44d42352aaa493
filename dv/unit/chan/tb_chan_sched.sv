// =============================================================================
// tb_chan_sched.sv : flat-port wrapper of the channel scheduler
// =============================================================================

module tb_chan_sched
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // timings
    input logic [ 5:0] i_t_rcd,
    input logic [ 5:0] i_t_rp,
    input logic [ 5:0] i_t_ras,
    input logic [ 6:0] i_t_rc,
    input logic [ 4:0] i_t_rl,
    input logic [ 4:0] i_t_wl,
    input logic [ 3:0] i_t_ccd,
    input logic [ 3:0] i_t_rrd,
    input logic [ 5:0] i_t_faw,
    input logic [ 5:0] i_t_wr,
    input logic [ 4:0] i_t_rtp,
    input logic [ 4:0] i_t_wtr,
    input logic [ 4:0] i_t_rtw,
    input logic [11:0] i_t_refi,
    input logic [ 8:0] i_t_rfcab,
    input logic [ 7:0] i_t_rfcpb,
    input logic [ 4:0] i_t_xp,
    input logic [ 8:0] i_t_xs,
    input logic [ 3:0] i_t_cke,
    input logic [ 9:0] i_t_init,

    // scheduler settings
    input logic [ 9:0] i_age_cap,
    input logic [ 7:0] i_row_idle,
    input logic [ 5:0] i_wr_hi,
    input logic [ 5:0] i_wr_lo,
    input logic [ 3:0] i_ref_postpone,
    input logic        i_pd_enable,
    input logic [ 9:0] i_pd_idle,
    input logic        i_sr_enable,
    input logic [15:0] i_sr_idle,

    // requests
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  logic                      i_req_write,
    input  logic [        BANK_W-1:0] i_req_bank,
    input  logic [         ROW_W-1:0] i_req_row,
    input  logic [         COL_W-1:0] i_req_col,
    input  logic [         WORDS-1:0] i_req_wmask,
    input  logic                      i_req_hz_valid,
    input  logic [       WSLOT_W-1:0] i_req_wslot,
    input  logic [     CH_RTAG_W-1:0] i_req_rtag,
    input  logic                      i_req_lookup_hit,
    input  logic [   SECTOR_BITS-1:0] i_req_data,
    input  logic [SECTOR_CHECK_W-1:0] i_req_check,

    // read beats
    output logic                    o_rsp_valid,
    input  logic                    i_rsp_ready,
    output logic [   CH_RTAG_W-1:0] o_rsp_rtag,
    output logic                    o_rsp_beat,
    output logic [BEAT_CHECK_W-1:0] o_rsp_check,
    output logic [      DATA_W-1:0] o_rsp_data,

    // hazard release
    output logic               o_wr_rel_valid,
    output logic [WSLOT_W-1:0] o_wr_rel_wslot,

    // hints and injection
    input logic [NUM_BANKS-1:0] i_row_hold,
    input logic                 i_wake,
    input logic                 i_inj_valid,
    input logic                 i_inj_double,

    // events
    output logic o_ev_act,
    output logic o_ev_rd,
    output logic o_ev_wr,
    output logic o_ev_refab,
    output logic o_ev_refpb,
    output logic o_ev_postpone,
    output logic o_ev_idle_up,
    output logic o_ev_pd,
    output logic o_ev_sr,
    output logic o_ev_row_hit,

    // stacked DRAM
    output logic                      o_dram_rst_n,
    output logic [         CMD_W-1:0] o_dram_cmd,
    output logic [        BANK_W-1:0] o_dram_bank,
    output logic [         ROW_W-1:0] o_dram_row,
    output logic [         COL_W-1:0] o_dram_col,
    output logic                      o_dram_wvalid,
    output logic [        DATA_W-1:0] o_dram_wdata,
    output logic [  BEAT_CHECK_W-1:0] o_dram_wcheck,
    output logic [WORDS_PER_BEAT-1:0] o_dram_wmask,
    input  logic                      i_dram_rvalid,
    input  logic [        DATA_W-1:0] i_dram_rdata,
    input  logic [  BEAT_CHECK_W-1:0] i_dram_rcheck
);

  // ===========================================================================
  // Structures
  // ===========================================================================

  chan_cfg_t   cfg;
  creq_t       req;
  crsp_t       rsp;
  chan_event_t event_bits;

  always_comb begin
    cfg.tm.t_rcd     = i_t_rcd;
    cfg.tm.t_rp      = i_t_rp;
    cfg.tm.t_ras     = i_t_ras;
    cfg.tm.t_rc      = i_t_rc;
    cfg.tm.t_rl      = i_t_rl;
    cfg.tm.t_wl      = i_t_wl;
    cfg.tm.t_ccd     = i_t_ccd;
    cfg.tm.t_rrd     = i_t_rrd;
    cfg.tm.t_faw     = i_t_faw;
    cfg.tm.t_wr      = i_t_wr;
    cfg.tm.t_rtp     = i_t_rtp;
    cfg.tm.t_wtr     = i_t_wtr;
    cfg.tm.t_rtw     = i_t_rtw;
    cfg.tm.t_refi    = i_t_refi;
    cfg.tm.t_rfcab   = i_t_rfcab;
    cfg.tm.t_rfcpb   = i_t_rfcpb;
    cfg.tm.t_xp      = i_t_xp;
    cfg.tm.t_xs      = i_t_xs;
    cfg.tm.t_cke     = i_t_cke;
    cfg.tm.t_init    = i_t_init;
    cfg.age_cap      = i_age_cap;
    cfg.row_idle     = i_row_idle;
    cfg.wr_hi        = i_wr_hi;
    cfg.wr_lo        = i_wr_lo;
    cfg.ref_postpone = i_ref_postpone;
    cfg.pd_enable    = i_pd_enable;
    cfg.pd_idle      = i_pd_idle;
    cfg.sr_enable    = i_sr_enable;
    cfg.sr_idle      = i_sr_idle;
  end

  always_comb begin
    req.write      = i_req_write;
    req.bank       = i_req_bank;
    req.row        = i_req_row;
    req.col        = i_req_col;
    req.wmask      = i_req_wmask;
    req.hz_valid   = i_req_hz_valid;
    req.wslot      = i_req_wslot;
    req.rtag       = i_req_rtag;
    req.lookup_hit = i_req_lookup_hit;
  end

  assign o_rsp_rtag    = rsp.rtag;
  assign o_rsp_beat    = rsp.beat;
  assign o_rsp_check   = rsp.check;
  assign o_rsp_data    = rsp.data;

  assign o_ev_act      = event_bits.act;
  assign o_ev_rd       = event_bits.rd;
  assign o_ev_wr       = event_bits.wr;
  assign o_ev_refab    = event_bits.refab;
  assign o_ev_refpb    = event_bits.refpb;
  assign o_ev_postpone = event_bits.postpone;
  assign o_ev_idle_up  = event_bits.idle_up;
  assign o_ev_pd       = event_bits.pd;
  assign o_ev_sr       = event_bits.sr;
  assign o_ev_row_hit  = event_bits.row_hit;

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  bdz_chan_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (req),
      .i_req_data    (i_req_data),
      .i_req_check   (i_req_check),
      .o_rsp_valid   (o_rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp         (rsp),
      .o_wr_rel_valid(o_wr_rel_valid),
      .o_wr_rel_wslot(o_wr_rel_wslot),
      .i_row_hold    (i_row_hold),
      .i_wake        (i_wake),
      .i_inj_valid   (i_inj_valid),
      .i_inj_double  (i_inj_double),
      .o_event       (event_bits),
      .o_dram_rst_n  (o_dram_rst_n),
      .o_dram_cmd    (o_dram_cmd),
      .o_dram_bank   (o_dram_bank),
      .o_dram_row    (o_dram_row),
      .o_dram_col    (o_dram_col),
      .o_dram_wvalid (o_dram_wvalid),
      .o_dram_wdata  (o_dram_wdata),
      .o_dram_wcheck (o_dram_wcheck),
      .o_dram_wmask  (o_dram_wmask),
      .i_dram_rvalid (i_dram_rvalid),
      .i_dram_rdata  (i_dram_rdata),
      .i_dram_rcheck (i_dram_rcheck)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A read beat held back by the slice keeps its payload
  property p_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        rsp
    );
  endproperty

  // No reserved command code
  property p_cmd_legal;
    @(posedge i_clk) disable iff (!i_rst_n) o_dram_cmd <= CMD_SRX;
  endproperty

  a_rsp_stable :
  assert property (p_rsp_stable)
  else $error("read beat changed while held back");

  a_cmd_legal :
  assert property (p_cmd_legal)
  else $error("reserved DRAM command code");

endmodule
