// =============================================================================
// bdz_regs_errlog.sv : error counts and first-error capture
// =============================================================================

module bdz_regs_errlog
  import bdz_pkg::*;
#(
    parameter int NUM_SETS = 16384
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input err_event_t [NUM_SLICES-1:0][1:0] i_err_event,
    input logic                             i_clear,

    // per kind, in err_type_e order
    output logic [5:0][2:0] o_err_inc,

    // first error
    output logic              o_valid,
    output logic              o_overflow,
    output logic [       2:0] o_kind,
    output logic [       1:0] o_unit,
    output logic [ WAY_W-1:0] o_way,
    output logic [      15:0] o_set,
    output logic [ADDR_W-1:0] o_addr
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LOG_SET_W = 16;
  localparam int LOG_ADDR_W = ADDR_W;
  localparam int ERR_LANES = 2 * NUM_SLICES;
  localparam int NUM_ERR_CNT = 6;

  localparam logic [2:0] LOG_KIND_TAG = 3'd1;
  localparam logic [2:0] LOG_KIND_NEAR = 3'd2;
  localparam logic [2:0] LOG_KIND_FAR_RD = 3'd3;
  localparam logic [2:0] LOG_KIND_FAR_WR = 3'd4;

  logic                                    log_valid_r;
  logic                                    log_overflow_r;
  logic       [                  2:0]      log_kind_r;
  logic       [                  1:0]      log_unit_r;
  logic       [            WAY_W-1:0]      log_way_r;
  logic       [        LOG_SET_W-1:0]      log_set_r;
  logic       [       LOG_ADDR_W-1:0]      log_addr_r;

  // ===========================================================================
  // Error events
  // ===========================================================================

  err_event_t [        ERR_LANES-1:0]      lane;
  logic       [        ERR_LANES-1:0]      lane_log;
  logic       [      NUM_ERR_CNT-1:0][2:0] err_inc;
  logic       [                  2:0]      log_count;
  logic                                    pick_found;
  logic       [$clog2(ERR_LANES)-1:0]      pick;
  logic                                    log_empty;

  // lane order: slice 0 lanes 0 and 1, then slice 1
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int l = 0; l < 2; l++) begin
        lane[2*s+l] = i_err_event[s][l];
      end
    end
  end

  always_comb begin
    err_inc    = '0;
    lane_log   = '0;
    log_count  = '0;
    pick_found = 1'b0;
    pick       = '0;
    for (int k = 0; k < ERR_LANES; k++) begin
      if (lane[k].valid) begin
        case (lane[k].kind)
          ERR_TAG_CE:  err_inc[0] = err_inc[0] + 3'd1;
          ERR_TAG_UE:  err_inc[1] = err_inc[1] + 3'd1;
          ERR_DATA_CE: err_inc[2] = err_inc[2] + 3'd1;
          ERR_DATA_UE: err_inc[3] = err_inc[3] + 3'd1;
          ERR_FAR_RD:  err_inc[4] = err_inc[4] + 3'd1;
          ERR_FAR_WR:  err_inc[5] = err_inc[5] + 3'd1;
          default:     ;
        endcase
        lane_log[k] = (lane[k].kind == ERR_TAG_UE) || (lane[k].kind == ERR_DATA_UE)
            || (lane[k].kind == ERR_FAR_RD) || (lane[k].kind == ERR_FAR_WR);
      end
      if (lane_log[k]) begin
        log_count = log_count + 3'd1;
        if (!pick_found) begin
          pick_found = 1'b1;
          pick       = k[$clog2(ERR_LANES)-1:0];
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
  logic                       unused_first_valid;

  assign first              = lane[pick];
  assign unused_first_valid = first.valid;
  assign first_slice        = pick[1];

  always_comb begin
    first_unit = {1'b0, first_slice};
    first_way  = '0;
    first_set  = LOG_SET_W'(set_of(sb_of(first.saddr), SET_W));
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
      default:    first_kind = LOG_KIND_FAR_WR;
    endcase
  end

  assign log_empty = !log_valid_r || i_clear;

  // An error in the cycle of the clearing write is kept, and errors that
  // arrive together with an empty log beyond the first one set overflow.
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
      log_overflow_r <= (log_count > 3'd1);
      log_kind_r     <= first_kind;
      log_unit_r     <= first_unit;
      log_way_r      <= first_way;
      log_set_r      <= first_set;
      log_addr_r     <= {first.saddr, 6'd0};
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

  assign o_err_inc  = err_inc;
  assign o_valid    = log_valid_r;
  assign o_overflow = log_overflow_r;
  assign o_kind     = log_kind_r;
  assign o_unit     = log_unit_r;
  assign o_way      = log_way_r;
  assign o_set      = log_set_r;
  assign o_addr     = log_addr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_overflow_r |-> log_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_valid_r |-> log_kind_r inside {LOG_KIND_TAG, LOG_KIND_NEAR, LOG_KIND_FAR_RD, LOG_KIND_FAR_WR});
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_found && log_empty |=> log_valid_r);
`endif

endmodule
