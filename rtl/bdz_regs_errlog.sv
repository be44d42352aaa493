// =============================================================================
// bdz_regs_errlog.sv : error counts and first-error capture
// =============================================================================

module bdz_regs_errlog
  import bdz_pkg::*;
#(
    parameter  int NUM_SETS       = 16384,
    parameter  int TAG_CACHE_SETS = 16384,
    localparam int ERR_LANES      = NUM_SLICES * SLICE_ERR_LANES,
    localparam int INC_W          = $clog2(ERR_LANES + 1)
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input err_event_t [NUM_SLICES-1:0][SLICE_ERR_LANES-1:0] i_err_event,
    input logic                                             i_clear,

    // per counted kind, in err_type_e order, and lost lines
    output logic [5:0][INC_W-1:0] o_err_inc,
    output logic                  o_line_lost,

    // first error
    output logic                 o_valid,
    output logic                 o_overflow,
    output logic [          2:0] o_kind,
    output logic [          1:0] o_unit,
    output logic [    WAY_W-1:0] o_way,
    output logic [SET_W_MAX-1:0] o_set,
    output logic [   ADDR_W-1:0] o_addr
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = line_w_of(NUM_SETS, TAG_CACHE_SETS);
  localparam logic DRAM_TAGS = dram_tags_of(NUM_SETS, TAG_CACHE_SETS);
  localparam int LOG_SET_W = SET_W_MAX;
  localparam int LOG_ADDR_W = ADDR_W;
  localparam int NUM_ERR_CNT = 6;
  localparam int NUM_KINDS = NUM_ERR_CNT + 1;
  localparam int KIND_LINE_LOST = NUM_ERR_CNT;

  localparam logic [2:0] LOG_KIND_TAG = 3'd1;
  localparam logic [2:0] LOG_KIND_NEAR = 3'd2;
  localparam logic [2:0] LOG_KIND_FAR_RD = 3'd3;
  localparam logic [2:0] LOG_KIND_FAR_WR = 3'd4;
  localparam logic [2:0] LOG_KIND_LINE_LOST = 3'd6;

  logic                                   log_valid_r;
  logic                                   log_overflow_r;
  logic       [           2:0]            log_kind_r;
  logic       [           1:0]            log_unit_r;
  logic       [     WAY_W-1:0]            log_way_r;
  logic       [ LOG_SET_W-1:0]            log_set_r;
  logic       [LOG_ADDR_W-1:0]            log_addr_r;

  // ===========================================================================
  // Error events
  // ===========================================================================

  err_event_t [ ERR_LANES-1:0]            lane_r;
  logic       [ ERR_LANES-1:0]            lane_log;
  logic       [ NUM_KINDS-1:0][INC_W-1:0] err_inc;
  logic       [ NUM_KINDS-1:0][INC_W-1:0] err_inc_r;
  logic                                   pick_found;
  logic                                   log_more;
  logic       [ ERR_LANES-1:0]            pick;
  logic                                   log_empty;

  // Events are taken into flops first, and so are their counts per kind,
  // which keeps the counters' adders and the capture on this block's own
  // registers. Lane order is slice 0 lanes, then slice 1.
  always_comb begin
    err_inc = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int l = 0; l < SLICE_ERR_LANES; l++) begin
        if (i_err_event[s][l].valid) begin
          case (i_err_event[s][l].kind)
            ERR_TAG_CE:  err_inc[0] = err_inc[0] + INC_W'(1);
            ERR_TAG_UE:  err_inc[1] = err_inc[1] + INC_W'(1);
            ERR_DATA_CE: err_inc[2] = err_inc[2] + INC_W'(1);
            ERR_DATA_UE: err_inc[3] = err_inc[3] + INC_W'(1);
            ERR_FAR_RD:  err_inc[4] = err_inc[4] + INC_W'(1);
            ERR_FAR_WR:  err_inc[5] = err_inc[5] + INC_W'(1);
            ERR_LINE_LOST: begin
              if (DRAM_TAGS) err_inc[KIND_LINE_LOST] = err_inc[KIND_LINE_LOST] + INC_W'(1);
            end
            default:     ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r    <= '0;
      err_inc_r <= '0;
    end else begin
      err_inc_r <= err_inc;
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int l = 0; l < SLICE_ERR_LANES; l++) begin
          lane_r[s*SLICE_ERR_LANES+l] <= i_err_event[s][l];
        end
      end
    end
  end

  always_comb begin
    lane_log   = '0;
    pick_found = 1'b0;
    log_more   = 1'b0;
    pick       = '0;
    for (int k = 0; k < ERR_LANES; k++) begin
      lane_log[k] = lane_r[k].valid && ((lane_r[k].kind == ERR_TAG_UE) ||
          (lane_r[k].kind == ERR_DATA_UE) || (lane_r[k].kind == ERR_FAR_RD) ||
          (lane_r[k].kind == ERR_FAR_WR) || (DRAM_TAGS && (lane_r[k].kind == ERR_LINE_LOST)));
      if (lane_log[k]) begin
        if (pick_found) begin
          log_more = 1'b1;
        end else begin
          pick_found = 1'b1;
          pick[k]    = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Error log
  // ===========================================================================

  err_event_t                 first;
  logic                       first_slice;
  logic       [          2:0] first_kind;
  logic       [          1:0] first_unit;
  logic       [    WAY_W-1:0] first_way;
  logic       [LOG_SET_W-1:0] first_set;
  logic       [   ADDR_W-1:0] first_addr;
  logic                       unused_first_valid;

  // The lowest logged lane is one-hot, so the capture is an AND-OR of the
  // lanes and no index can fall outside them.
  always_comb begin
    first = '0;
    for (int k = 0; k < ERR_LANES; k++) begin
      if (pick[k]) first = first | lane_r[k];
    end
  end

  assign unused_first_valid = first.valid;
  assign first_slice        = pick[ERR_LANES-1:SLICE_ERR_LANES] != '0;

  always_comb begin
    first_unit = {1'b0, first_slice};
    first_way  = '0;
    first_set  = LOG_SET_W'(set_of(sb_of(first.saddr), SET_W));
    first_addr = {first.saddr, 6'd0};
    case (first.kind)
      ERR_TAG_UE: begin
        first_kind = LOG_KIND_TAG;
        first_way  = first.way;
        first_set  = LOG_SET_W'(first.set);
      end
      ERR_DATA_UE: begin
        first_kind = LOG_KIND_NEAR;
        first_unit = {first_slice, chan_of(first.set, SET_W)};
        first_way  = first.way;
        first_set  = LOG_SET_W'(first.set);
      end
      ERR_FAR_RD: first_kind = LOG_KIND_FAR_RD;
      // the set of a lost line is unknown, so only its line index is kept
      ERR_LINE_LOST: begin
        first_kind = LOG_KIND_LINE_LOST;
        first_set  = LOG_SET_W'(line_of(first.set, LINE_W));
        first_addr = '0;
      end
      default:    first_kind = LOG_KIND_FAR_WR;
    endcase
  end

  assign log_empty = !log_valid_r || i_clear;

  // The log keeps the first logged event after a clear. Any further logged
  // event sets overflow, including one that arrives together with the first
  // and one in the cycle of the clearing write, which is then the new first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r    <= 1'b0;
      log_overflow_r <= 1'b0;
      log_kind_r     <= '0;
      log_unit_r     <= '0;
      log_way_r      <= '0;
      log_set_r      <= '0;
      log_addr_r     <= '0;
    end else if (pick_found && log_empty) begin
      log_valid_r    <= 1'b1;
      log_overflow_r <= log_more;
      log_kind_r     <= first_kind;
      log_unit_r     <= first_unit;
      log_way_r      <= first_way;
      log_set_r      <= first_set;
      log_addr_r     <= first_addr;
    end else if (pick_found) begin
      log_overflow_r <= 1'b1;
    end else if (i_clear) begin
      log_valid_r    <= 1'b0;
      log_overflow_r <= 1'b0;
      log_kind_r     <= '0;
      log_unit_r     <= '0;
      log_way_r      <= '0;
      log_set_r      <= '0;
      log_addr_r     <= '0;
    end
  end

  assign o_err_inc   = err_inc_r[NUM_ERR_CNT-1:0];
  assign o_line_lost = err_inc_r[KIND_LINE_LOST] != '0;
  assign o_valid     = log_valid_r;
  assign o_overflow  = log_overflow_r;
  assign o_kind      = log_kind_r;
  assign o_unit      = log_unit_r;
  assign o_way       = log_way_r;
  assign o_set       = log_set_r;
  assign o_addr      = log_addr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick
  ) && ((pick != '0) == pick_found));

  a_overflow_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_overflow_r |-> log_valid_r);

  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_valid_r |-> log_kind_r inside {LOG_KIND_TAG, LOG_KIND_NEAR, LOG_KIND_FAR_RD, LOG_KIND_FAR_WR,
                                         LOG_KIND_LINE_LOST});

  a_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_found && log_empty |=> log_valid_r);

  a_later_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick_found && !log_empty) |=> log_overflow_r);

  logic [ERR_LANES-1:0] lane_valid;
  logic [    INC_W-1:0] inc_total;

  always_comb begin
    inc_total = '0;
    for (int k = 0; k < NUM_KINDS; k++) inc_total = inc_total + err_inc_r[k];
    for (int k = 0; k < ERR_LANES; k++) begin
      lane_valid[k] = lane_r[k].valid && (DRAM_TAGS || (lane_r[k].kind != ERR_LINE_LOST));
    end
  end

  a_counted_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inc_total == INC_W'($countones(
      lane_valid
  )));
`endif

endmodule
