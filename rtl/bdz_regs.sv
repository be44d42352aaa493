// =============================================================================
// bdz_regs.sv : APB registers, counters, error log and interrupt
// =============================================================================

module bdz_regs
  import bdz_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,
    output logic                    o_irq,

    // configuration
    output chan_cfg_t  o_chan_cfg,
    output slice_cfg_t o_slice_cfg,

    // maintenance
    output logic            o_maint_cmd_valid,
    output logic            o_maint_cmd_invalidate,
    output logic            o_maint_cmd_range,
    output logic [SB_W-1:0] o_maint_range_start,
    output logic [SB_W-1:0] o_maint_range_end,
    input  logic            i_maint_busy,
    input  logic            i_maint_done,

    // way power
    output logic                o_way_cmd_valid,
    output logic [NUM_WAYS-1:0] o_way_target,
    input  logic [NUM_WAYS-1:0] i_ways_enabled,
    input  logic                i_way_busy,
    input  logic                i_way_done,

    // error injection, tag arm level and near pulses
    output logic [  NUM_SLICES-1:0] o_tag_inj_valid,
    output logic                    o_tag_inj_double,
    input  logic [  NUM_SLICES-1:0] i_tag_inj_done,
    output logic [NUM_CHANNELS-1:0] o_data_inj_valid,
    output logic                    o_data_inj_double,

    // events
    input chan_event_t  [NUM_CHANNELS-1:0]                      i_chan_event,
    input slice_event_t [  NUM_SLICES-1:0]                      i_slice_event,
    input err_event_t   [  NUM_SLICES-1:0][SLICE_ERR_LANES-1:0] i_err_event
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = line_w_of(NUM_SETS, TAG_CACHE_SETS);
  localparam logic DRAM_TAGS = dram_tags_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int LOG_SET_W = SET_W_MAX;
  localparam int LOG_ADDR_W = ADDR_W;
  localparam int NUM_ERR_CNT = 6;
  localparam int ERR_INC_W = $clog2(NUM_SLICES * SLICE_ERR_LANES + 1);
  localparam int NUM_TIMINGS = 20;
  localparam int NUM_CH_CNT = 9;
  localparam int NUM_SL_CNT = 14;
  localparam int IRQ_W = 8;

  // identity: the letters BDZ, then release 1.0
  localparam logic [23:0] ID_IDENT = 24'h42_445A;
  localparam logic [3:0] RELEASE_MAJOR = 4'd1;
  localparam logic [3:0] RELEASE_MINOR = 4'd0;
  localparam logic [31:0] ID_VALUE = {ID_IDENT, RELEASE_MAJOR, RELEASE_MINOR};

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CACHE_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK0 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK1 = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_WR_WATERMARK = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_REF_CTRL = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_PD_CTRL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SR_CTRL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_START_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_START_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_END_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_END_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_PWR_CMD = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_PWR_STATUS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INJ_TAG = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INJ_NEAR = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_INFO = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_SET = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_ADDR_LO = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_ADDR_HI = 12'h0CC;

  // register blocks, selected by address bits 11:8 or 11:5
  localparam logic [2:0] ERR_CNT_BLOCK = 3'b111;
  localparam logic [3:0] TIMING_BLOCK = 4'h1;
  localparam logic [3:0] CH_CNT_BLOCK = 4'h2;
  localparam logic [3:0] SL_CNT_BLOCK = 4'h3;

  // reset values
  localparam logic [3:0] PF_THRESHOLD_RESET = 4'd4;
  localparam logic [9:0] AGE_CAP_RESET = 10'd256;
  localparam logic [7:0] ROW_IDLE_RESET = 8'd32;
  localparam logic [5:0] WR_HI_RESET = 6'd24;
  localparam logic [5:0] WR_LO_RESET = 6'd8;
  localparam logic [3:0] REF_POSTPONE_RESET = 4'd8;
  localparam logic [9:0] PD_IDLE_RESET = 10'd64;
  localparam logic [15:0] SR_IDLE_RESET = 16'd4096;
  localparam logic [2:0] WAYS_RESET = 3'd4;
  localparam logic [IRQ_W-1:0] IRQ_ENABLE_RESET = {DRAM_TAGS, 7'h3F};

  // line_lost exists only where tags are held in DRAM
  localparam logic [IRQ_W-1:0] IRQ_PRESENT = {DRAM_TAGS, 7'h7F};

  // interrupt bits
  localparam int IRQ_MAINT_DONE = 0;
  localparam int IRQ_PWR_DONE = 1;
  localparam int IRQ_TAG_UE = 2;
  localparam int IRQ_NEAR_UE = 3;
  localparam int IRQ_FAR_RD = 4;
  localparam int IRQ_FAR_WR = 5;
  localparam int IRQ_CE = 6;
  localparam int IRQ_LINE_LOST = 7;

  // ===========================================================================
  // APB transfer
  // ===========================================================================

  logic                    pready_r;
  logic [  APB_DATA_W-1:0] prdata_r;
  logic                    pslverr_r;
  logic                    setup;
  logic                    access;
  logic                    write;
  logic [  APB_ADDR_W-1:0] addr;
  logic [  APB_ADDR_W-1:2] paddr_r;
  logic                    pwrite_r;
  logic [  APB_DATA_W-1:0] pwdata_r;
  logic [APB_DATA_W/8-1:0] pstrb_r;
  logic [  APB_DATA_W-1:0] byte_mask;
  logic                    any_strobe;
  logic [             1:0] unused_paddr;

  // The transfer is sampled in its setup phase, so the first access cycle
  // works from flops and the second one answers.
  assign setup = i_apb_psel && !i_apb_penable;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      paddr_r  <= i_apb_paddr[APB_ADDR_W-1:2];
      pwrite_r <= i_apb_pwrite;
      pwdata_r <= i_apb_pwdata;
      pstrb_r  <= i_apb_pstrb;
    end
  end

  assign access       = i_apb_psel && i_apb_penable && !pready_r;
  assign write        = access && pwrite_r;
  assign addr         = {paddr_r, 2'b00};
  assign any_strobe   = |pstrb_r;

  assign unused_paddr = i_apb_paddr[1:0];

  // Events reach the counters, the error log and the interrupt status a
  // cycle late, so the writes that clear them act a cycle late as well. The
  // sampled transfer is still held in that cycle, the answer cycle.
  logic write_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_late_r <= 1'b0;
    end else begin
      write_late_r <= write;
    end
  end

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_r[b]}};
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic              sel_err_cnt;
  logic              sel_timing;
  logic              sel_ch_cnt;
  logic              sel_sl_cnt;
  logic [       2:0] err_cnt_idx;
  logic [       4:0] timing_idx;
  logic [CHAN_W-1:0] ch_idx;
  logic [       3:0] ch_cnt_idx;
  logic [       1:0] sl_idx;
  logic [       3:0] sl_cnt_idx;
  logic              mapped;

  assign err_cnt_idx = addr[4:2];
  assign timing_idx = addr[6:2];
  assign ch_idx = addr[7:6];
  assign ch_cnt_idx = addr[5:2];
  assign sl_idx = addr[7:6];
  assign sl_cnt_idx = addr[5:2];

  assign sel_err_cnt = (addr[11:5] == {4'h0, ERR_CNT_BLOCK}) && (err_cnt_idx < 3'(NUM_ERR_CNT));
  assign sel_timing = (addr[11:8] == TIMING_BLOCK) && (addr[7:2] < 6'(NUM_TIMINGS));
  assign sel_ch_cnt = (addr[11:8] == CH_CNT_BLOCK) && (ch_cnt_idx < 4'(NUM_CH_CNT));
  assign sel_sl_cnt  = (addr[11:8] == SL_CNT_BLOCK) && (sl_idx < 2'(NUM_SLICES))
      && (sl_cnt_idx < 4'(NUM_SL_CNT));

  always_comb begin
    case (addr)
      ADDR_ID, ADDR_CONFIG, ADDR_CACHE_CTRL, ADDR_WAY_MASK0, ADDR_WAY_MASK1, ADDR_SCHED_CTRL,
          ADDR_WR_WATERMARK, ADDR_REF_CTRL, ADDR_PD_CTRL, ADDR_SR_CTRL, ADDR_MAINT_CMD,
          ADDR_MAINT_STATUS, ADDR_MAINT_START_LO, ADDR_MAINT_START_HI, ADDR_MAINT_END_LO,
          ADDR_MAINT_END_HI, ADDR_WAY_PWR_CMD, ADDR_WAY_PWR_STATUS, ADDR_IRQ_STATUS,
          ADDR_IRQ_ENABLE, ADDR_ERR_INJ_TAG, ADDR_ERR_INJ_NEAR, ADDR_ERR_LOG_INFO,
          ADDR_ERR_LOG_SET, ADDR_ERR_LOG_ADDR_LO, ADDR_ERR_LOG_ADDR_HI:
      mapped = 1'b1;
      default: mapped = sel_err_cnt || sel_timing || sel_ch_cnt || sel_sl_cnt;
    endcase
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  // cache and channel settings
  logic                                                  alloc_on_hint_r;
  logic                                                  alloc_on_touch_r;
  logic                                                  pf_enable_r;
  logic         [             3:0]                       pf_threshold_r;
  logic         [   NUM_PARTS-1:0][  NUM_WAYS-1:0]       part_mask_r;
  logic         [             9:0]                       age_cap_r;
  logic         [             7:0]                       row_idle_r;
  logic         [             5:0]                       wr_hi_r;
  logic         [             5:0]                       wr_lo_r;
  logic         [             3:0]                       ref_postpone_r;
  logic                                                  pd_enable_r;
  logic         [             9:0]                       pd_idle_r;
  logic                                                  sr_enable_r;
  logic         [            15:0]                       sr_idle_r;
  dram_timing_t                                          timing_r;

  // maintenance and way power
  logic                                                  maint_op_r;
  logic                                                  maint_range_r;
  logic         [        SB_W-1:0]                       maint_start_r;
  logic         [        SB_W-1:0]                       maint_end_r;
  logic                                                  maint_done_r;
  logic                                                  maint_pulse_r;
  logic         [             2:0]                       way_cmd_r;
  logic                                                  way_pulse_r;

  // interrupt
  logic         [       IRQ_W-1:0]                       irq_status_r;
  logic         [       IRQ_W-1:0]                       irq_enable_r;

  // error injection
  logic         [            31:0]                       tag_inj_image;
  logic         [            31:0]                       near_inj_image;

  // error log
  logic                                                  log_valid;
  logic                                                  log_overflow;
  logic         [             2:0]                       log_kind;
  logic         [             1:0]                       log_unit;
  logic         [       WAY_W-1:0]                       log_way;
  logic         [   LOG_SET_W-1:0]                       log_set;
  logic         [  LOG_ADDR_W-1:0]                       log_addr;

  // counters
  logic         [ NUM_ERR_CNT-1:0][          31:0]       err_count;
  logic         [NUM_CHANNELS-1:0][NUM_CH_CNT-1:0][31:0] ch_count;
  logic         [  NUM_SLICES-1:0][NUM_SL_CNT-1:0][31:0] sl_count;

  // ===========================================================================
  // Status seen by the command checks
  // ===========================================================================

  logic                                                  init;
  logic                                                  maint_busy;
  logic                                                  way_busy;
  logic         [             2:0]                       ways_now;

  // The maintenance unit raises both busy outputs only while the slices
  // initialize, which is how the init bit reaches this block.
  assign init       = i_maint_busy && i_way_busy;
  assign maint_busy = (i_maint_busy && !init) || maint_pulse_r;
  assign way_busy   = (i_way_busy && !init) || way_pulse_r;

  always_comb begin
    case (i_ways_enabled)
      4'b0001: ways_now = 3'd1;
      4'b0011: ways_now = 3'd2;
      4'b1111: ways_now = 3'd4;
      default: ways_now = 3'd0;
    endcase
  end

  // ===========================================================================
  // Register images
  // ===========================================================================

  logic [31:0] image;
  logic [31:0] setting_image;

  function automatic logic [31:0] timing_image(input dram_timing_t tm, input logic [4:0] idx);
    case (idx)
      5'd0:    return 32'(tm.t_rcd);
      5'd1:    return 32'(tm.t_rp);
      5'd2:    return 32'(tm.t_ras);
      5'd3:    return 32'(tm.t_rc);
      5'd4:    return 32'(tm.t_rl);
      5'd5:    return 32'(tm.t_wl);
      5'd6:    return 32'(tm.t_ccd);
      5'd7:    return 32'(tm.t_rrd);
      5'd8:    return 32'(tm.t_faw);
      5'd9:    return 32'(tm.t_wr);
      5'd10:   return 32'(tm.t_rtp);
      5'd11:   return 32'(tm.t_wtr);
      5'd12:   return 32'(tm.t_rtw);
      5'd13:   return 32'(tm.t_refi);
      5'd14:   return 32'(tm.t_rfcab);
      5'd15:   return 32'(tm.t_rfcpb);
      5'd16:   return 32'(tm.t_xp);
      5'd17:   return 32'(tm.t_xs);
      5'd18:   return 32'(tm.t_cke);
      5'd19:   return 32'(tm.t_init);
      default: return '0;
    endcase
  endfunction

  function automatic dram_timing_t timing_update(input dram_timing_t tm, input logic [4:0] idx,
                                                 input logic [11:0] value);
    dram_timing_t next;
    next = tm;
    case (idx)
      5'd0:    next.t_rcd = value[5:0];
      5'd1:    next.t_rp = value[5:0];
      5'd2:    next.t_ras = value[5:0];
      5'd3:    next.t_rc = value[6:0];
      5'd4:    next.t_rl = value[4:0];
      5'd5:    next.t_wl = value[4:0];
      5'd6:    next.t_ccd = value[3:0];
      5'd7:    next.t_rrd = value[3:0];
      5'd8:    next.t_faw = value[5:0];
      5'd9:    next.t_wr = value[5:0];
      5'd10:   next.t_rtp = value[4:0];
      5'd11:   next.t_wtr = value[4:0];
      5'd12:   next.t_rtw = value[4:0];
      5'd13:   next.t_refi = value[11:0];
      5'd14:   next.t_rfcab = value[8:0];
      5'd15:   next.t_rfcpb = value[7:0];
      5'd16:   next.t_xp = value[4:0];
      5'd17:   next.t_xs = value[8:0];
      5'd18:   next.t_cke = value[3:0];
      5'd19:   next.t_init = value[9:0];
      default: next = tm;
    endcase
    return next;
  endfunction

  // A partial write merges with the old value of a writable register only,
  // so the counters' read select stays off the write path.
  always_comb begin
    setting_image = '0;
    case (addr)
      ADDR_CACHE_CTRL:
      setting_image = {
        20'd0, pf_threshold_r, 3'd0, pf_enable_r, 2'd0, alloc_on_touch_r, alloc_on_hint_r
      };
      ADDR_WAY_MASK0: setting_image = part_mask_r[7:0];
      ADDR_WAY_MASK1: setting_image = part_mask_r[15:8];
      ADDR_SCHED_CTRL: setting_image = {8'd0, row_idle_r, 6'd0, age_cap_r};
      ADDR_WR_WATERMARK: setting_image = {18'd0, wr_hi_r, 2'd0, wr_lo_r};
      ADDR_REF_CTRL: setting_image = {28'd0, ref_postpone_r};
      ADDR_PD_CTRL: setting_image = {6'd0, pd_idle_r, 15'd0, pd_enable_r};
      ADDR_SR_CTRL: setting_image = {sr_idle_r, 15'd0, sr_enable_r};
      ADDR_MAINT_CMD: setting_image = {29'd0, maint_range_r, maint_op_r, 1'b0};
      ADDR_MAINT_START_LO: setting_image = maint_start_r[31:0];
      ADDR_MAINT_START_HI: setting_image = {31'd0, maint_start_r[SB_W-1]};
      ADDR_MAINT_END_LO: setting_image = maint_end_r[31:0];
      ADDR_MAINT_END_HI: setting_image = {31'd0, maint_end_r[SB_W-1]};
      ADDR_WAY_PWR_CMD: setting_image = {29'd0, way_cmd_r};
      ADDR_IRQ_ENABLE: setting_image = {24'd0, irq_enable_r};
      ADDR_ERR_INJ_TAG: setting_image = tag_inj_image;
      ADDR_ERR_INJ_NEAR: setting_image = near_inj_image;
      default: if (sel_timing) setting_image = timing_image(timing_r, timing_idx);
    endcase
  end

  always_comb begin
    image = setting_image;
    case (addr)
      ADDR_ID: image = ID_VALUE;
      ADDR_CONFIG: image = {15'd0, DRAM_TAGS, 3'd0, DRAM_TAGS ? 5'(LINE_W) : 5'd0, 3'd0, 5'(SET_W)};
      ADDR_MAINT_STATUS: image = {29'd0, init, maint_done_r, maint_busy};
      ADDR_WAY_PWR_STATUS: image = {23'd0, way_busy, 5'd0, ways_now};
      ADDR_IRQ_STATUS: image = {24'd0, irq_status_r};
      ADDR_ERR_LOG_INFO:
      image = {18'd0, log_way, 2'd0, log_unit, 1'b0, log_kind, 2'd0, log_overflow, log_valid};
      ADDR_ERR_LOG_SET: image = 32'(log_set);
      ADDR_ERR_LOG_ADDR_LO: image = log_addr[31:0];
      ADDR_ERR_LOG_ADDR_HI: image = 32'(log_addr[LOG_ADDR_W-1:32]);
      default: begin
        for (int k = 0; k < NUM_ERR_CNT; k++) begin
          if (sel_err_cnt && (err_cnt_idx == 3'(k))) image = err_count[k];
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int k = 0; k < NUM_CH_CNT; k++) begin
            if (sel_ch_cnt && (ch_idx == CHAN_W'(c)) && (ch_cnt_idx == 4'(k))) begin
              image = ch_count[c][k];
            end
          end
        end
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int k = 0; k < NUM_SL_CNT; k++) begin
            if (sel_sl_cnt && (sl_idx == 2'(s)) && (sl_cnt_idx == 4'(k))) begin
              image = sl_count[s][k];
            end
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic [     31:0] merged;
  logic [IRQ_W-1:0] set_bits;
  logic             maint_start;
  logic             maint_reject;
  logic             way_cmd;
  logic             way_legal;
  logic             way_reject;
  logic             reject;

  assign merged = (setting_image & ~byte_mask) | (pwdata_r & byte_mask);
  assign set_bits = pwdata_r[IRQ_W-1:0] & byte_mask[IRQ_W-1:0];

  assign maint_start = write && (addr == ADDR_MAINT_CMD) && pstrb_r[0] && pwdata_r[0];
  assign maint_reject = maint_start && (maint_busy || way_busy || init);

  assign way_cmd = write && (addr == ADDR_WAY_PWR_CMD) && pstrb_r[0];
  assign way_legal = (pwdata_r[2:0] == 3'd1) || (pwdata_r[2:0] == 3'd2) || (pwdata_r[2:0] == 3'd4);
  assign way_reject = way_cmd && (!way_legal || maint_busy || way_busy || init);

  assign reject = maint_reject || way_reject;

  // ===========================================================================
  // APB response
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r <= access;
      if (access) begin
        pslverr_r <= !mapped || reject;
        prdata_r  <= (pwrite_r || !mapped) ? '0 : image;
      end
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // ===========================================================================
  // Cache and channel settings
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_on_hint_r  <= 1'b1;
      alloc_on_touch_r <= 1'b1;
      pf_enable_r      <= 1'b1;
      pf_threshold_r   <= PF_THRESHOLD_RESET;
      part_mask_r      <= '1;
      age_cap_r        <= AGE_CAP_RESET;
      row_idle_r       <= ROW_IDLE_RESET;
      wr_hi_r          <= WR_HI_RESET;
      wr_lo_r          <= WR_LO_RESET;
      ref_postpone_r   <= REF_POSTPONE_RESET;
      pd_enable_r      <= 1'b1;
      pd_idle_r        <= PD_IDLE_RESET;
      sr_enable_r      <= 1'b1;
      sr_idle_r        <= SR_IDLE_RESET;
      timing_r         <= DRAM_TIMING_DEFAULT;
    end else if (write) begin
      case (addr)
        ADDR_CACHE_CTRL: begin
          alloc_on_hint_r  <= merged[0];
          alloc_on_touch_r <= merged[1];
          pf_enable_r      <= merged[4];
          pf_threshold_r   <= merged[11:8];
        end
        ADDR_WAY_MASK0: part_mask_r[7:0] <= merged;
        ADDR_WAY_MASK1: part_mask_r[15:8] <= merged;
        ADDR_SCHED_CTRL: begin
          age_cap_r  <= merged[9:0];
          row_idle_r <= merged[23:16];
        end
        ADDR_WR_WATERMARK: begin
          wr_lo_r <= merged[5:0];
          wr_hi_r <= merged[13:8];
        end
        ADDR_REF_CTRL:  ref_postpone_r <= merged[3:0];
        ADDR_PD_CTRL: begin
          pd_enable_r <= merged[0];
          pd_idle_r   <= merged[25:16];
        end
        ADDR_SR_CTRL: begin
          sr_enable_r <= merged[0];
          sr_idle_r   <= merged[31:16];
        end
        default: begin
          if (sel_timing) timing_r <= timing_update(timing_r, timing_idx, merged[11:0]);
        end
      endcase
    end
  end

  always_comb begin
    o_chan_cfg                 = '0;
    o_chan_cfg.tm              = timing_r;
    o_chan_cfg.age_cap         = age_cap_r;
    o_chan_cfg.row_idle        = row_idle_r;
    o_chan_cfg.wr_hi           = wr_hi_r;
    o_chan_cfg.wr_lo           = wr_lo_r;
    o_chan_cfg.ref_postpone    = ref_postpone_r;
    o_chan_cfg.pd_enable       = pd_enable_r;
    o_chan_cfg.pd_idle         = pd_idle_r;
    o_chan_cfg.sr_enable       = sr_enable_r;
    o_chan_cfg.sr_idle         = sr_idle_r;

    o_slice_cfg                = '0;
    o_slice_cfg.part_mask      = part_mask_r;
    o_slice_cfg.alloc_on_hint  = alloc_on_hint_r;
    o_slice_cfg.alloc_on_touch = alloc_on_touch_r;
    o_slice_cfg.pf_enable      = pf_enable_r;
    o_slice_cfg.pf_threshold   = pf_threshold_r;
  end

  // ===========================================================================
  // Maintenance and way power commands
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_op_r    <= 1'b0;
      maint_range_r <= 1'b0;
      maint_start_r <= '0;
      maint_end_r   <= '0;
      maint_pulse_r <= 1'b0;
      way_cmd_r     <= WAYS_RESET;
      way_pulse_r   <= 1'b0;
    end else begin
      maint_pulse_r <= maint_start && !maint_reject;
      way_pulse_r   <= way_cmd && !way_reject;

      if (write && !reject) begin
        case (addr)
          ADDR_MAINT_CMD: begin
            maint_op_r    <= merged[1];
            maint_range_r <= merged[2];
          end
          ADDR_MAINT_START_LO: maint_start_r[31:0] <= merged;
          ADDR_MAINT_START_HI: maint_start_r[SB_W-1] <= merged[0];
          ADDR_MAINT_END_LO: maint_end_r[31:0] <= merged;
          ADDR_MAINT_END_HI: maint_end_r[SB_W-1] <= merged[0];
          ADDR_WAY_PWR_CMD: way_cmd_r <= merged[2:0];
          default: ;
        endcase
      end
    end
  end

  // done clears with the command pulse, as busy rises in the maintenance unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_r <= 1'b0;
    end else if (maint_pulse_r) begin
      maint_done_r <= 1'b0;
    end else if (i_maint_done) begin
      maint_done_r <= 1'b1;
    end
  end

  assign o_maint_cmd_valid      = maint_pulse_r;
  assign o_maint_cmd_invalidate = maint_op_r;
  assign o_maint_cmd_range      = maint_range_r;
  assign o_maint_range_start    = maint_start_r;
  assign o_maint_range_end      = maint_end_r;

  assign o_way_cmd_valid        = way_pulse_r;

  always_comb begin
    case (way_cmd_r)
      3'd1:    o_way_target = 4'b0001;
      3'd2:    o_way_target = 4'b0011;
      default: o_way_target = 4'b1111;
    endcase
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================

  logic                    near_write;
  logic                    near_fire;
  logic [NUM_CHANNELS-1:0] chan_wr;

  assign near_write = write && (addr == ADDR_ERR_INJ_NEAR);
  assign near_fire  = near_write && pstrb_r[0] && pwdata_r[0];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) chan_wr[c] = i_chan_event[c].wr;
  end

  bdz_regs_inject u_inject (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tag_write      (write && (addr == ADDR_ERR_INJ_TAG)),
      .i_near_write     (near_write),
      .i_near_fire      (near_fire),
      .i_arm            (merged[0]),
      .i_target         (merged[5:4]),
      .i_double         (merged[8]),
      .o_tag_image      (tag_inj_image),
      .o_near_image     (near_inj_image),
      .o_tag_inj_valid  (o_tag_inj_valid),
      .o_tag_inj_double (o_tag_inj_double),
      .i_tag_inj_done   (i_tag_inj_done),
      .o_data_inj_valid (o_data_inj_valid),
      .o_data_inj_double(o_data_inj_double),
      .i_chan_wr        (chan_wr)
  );

  // ===========================================================================
  // Error events and log
  // ===========================================================================

  logic [NUM_ERR_CNT-1:0][ERR_INC_W-1:0] err_inc;
  logic                                  line_lost;
  logic                                  log_clear;

  assign log_clear = write_late_r && (addr == ADDR_ERR_LOG_INFO) && pstrb_r[0] && pwdata_r[0];

  bdz_regs_errlog #(
      .NUM_SETS      (NUM_SETS),
      .TAG_CACHE_SETS(TAG_CACHE_SETS)
  ) u_errlog (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_err_event(i_err_event),
      .i_clear    (log_clear),
      .o_err_inc  (err_inc),
      .o_line_lost(line_lost),
      .o_valid    (log_valid),
      .o_overflow (log_overflow),
      .o_kind     (log_kind),
      .o_unit     (log_unit),
      .o_way      (log_way),
      .o_set      (log_set),
      .o_addr     (log_addr)
  );

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic             maint_done_late_r;
  logic             way_done_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_late_r <= 1'b0;
      way_done_late_r   <= 1'b0;
    end else begin
      maint_done_late_r <= i_maint_done;
      way_done_late_r   <= i_way_done;
    end
  end

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_MAINT_DONE] = maint_done_late_r;
    irq_set[IRQ_PWR_DONE]   = way_done_late_r;
    irq_set[IRQ_TAG_UE]     = err_inc[1] != '0;
    irq_set[IRQ_NEAR_UE]    = err_inc[3] != '0;
    irq_set[IRQ_FAR_RD]     = err_inc[4] != '0;
    irq_set[IRQ_FAR_WR]     = err_inc[5] != '0;
    irq_set[IRQ_CE]         = (err_inc[0] != '0) || (err_inc[2] != '0);
    irq_set[IRQ_LINE_LOST]  = line_lost;
    irq_set                 = irq_set & IRQ_PRESENT;
  end

  assign irq_clear = (write_late_r && (addr == ADDR_IRQ_STATUS)) ? set_bits : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= IRQ_ENABLE_RESET;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (write && (addr == ADDR_IRQ_ENABLE)) begin
        irq_enable_r <= merged[IRQ_W-1:0] & IRQ_PRESENT;
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic clear_any;

  assign clear_any = write_late_r && any_strobe;

  bdz_regs_counter_bank #(
      .NUM_ERR_CNT(NUM_ERR_CNT),
      .ERR_INC_W  (ERR_INC_W),
      .NUM_CH_CNT (NUM_CH_CNT),
      .NUM_SL_CNT (NUM_SL_CNT),
      .DRAM_TAGS  (DRAM_TAGS)
  ) u_counters (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (addr[7:2]),
      .i_clear_err  (clear_any && sel_err_cnt),
      .i_clear_ch   (clear_any && sel_ch_cnt),
      .i_clear_sl   (clear_any && sel_sl_cnt),
      .i_err_inc    (err_inc),
      .i_chan_event (i_chan_event),
      .i_slice_event(i_slice_event),
      .o_err_count  (err_count),
      .o_ch_count   (ch_count),
      .o_sl_count   (sl_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // APB handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_apb_psel && i_apb_penable && !$past(
      i_apb_psel && i_apb_penable
  )) |-> $past(
      setup
  ));
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_penable) |-> $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |=> o_apb_pready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |=> !o_apb_pready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pready |-> i_apb_psel && i_apb_penable);

  // commands reach an idle maintenance unit, one at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_cmd_valid |-> !i_maint_busy && !i_way_busy && !o_way_cmd_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_way_cmd_valid |-> !i_maint_busy && !i_way_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_way_cmd_valid |-> o_way_target inside {4'b0001, 4'b0011, 4'b1111});
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_done |-> !o_maint_cmd_valid);

  // interrupt known
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_irq));
`endif

endmodule
