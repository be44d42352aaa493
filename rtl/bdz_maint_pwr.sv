// =============================================================================
// bdz_maint_pwr.sv : clean walks and way power control
// =============================================================================

module bdz_maint_pwr
  import bdz_pkg::*;
#(
    parameter int NUM_SETS       = 16384,
    parameter int TAG_CACHE_SETS = 16384
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [NUM_SLICES-1:0] i_init_done,

    // maintenance command from the registers
    input  logic            i_cmd_valid,
    input  logic            i_cmd_invalidate,
    input  logic            i_cmd_range,
    input  logic [SB_W-1:0] i_range_start,
    input  logic [SB_W-1:0] i_range_end,
    output logic            o_busy,
    output logic            o_done,
    output logic            o_start,

    // way power command from the registers
    input  logic                i_way_cmd_valid,
    input  logic [NUM_WAYS-1:0] i_way_target,
    output logic [NUM_WAYS-1:0] o_ways_enabled,
    output logic                o_way_busy,
    output logic                o_way_done,

    // lookups into the slices
    output logic       [NUM_SLICES-1:0] o_maint_valid,
    input  logic       [NUM_SLICES-1:0] i_maint_ready,
    output maint_req_t [NUM_SLICES-1:0] o_maint,
    input  logic       [NUM_SLICES-1:0] i_maint_pending,
    output logic       [  NUM_WAYS-1:0] o_way_lookup_en,
    output logic       [  NUM_WAYS-1:0] o_way_alloc_en,
    output logic       [  NUM_WAYS-1:0] o_way_inst_en,

    // hazard occupancy for the start snapshot
    input logic [NUM_SLICES-1:0][WSLOTS-1:0] i_haz_busy
);

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int LINE_W = line_w_of(NUM_SETS, TAG_CACHE_SETS);

  // The slices raise pending from flops after they take a lookup, so the
  // final wait ignores pending for a few cycles after the last handshake.
  localparam int SETTLE = 4;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_DRAIN,
    ST_WALK,
    ST_SETTLE,
    ST_FINISH
  } state_e;

  // ===========================================================================
  // Job
  // ===========================================================================

  state_e                                 state_r;
  logic                                   job_way_r;
  logic                                   job_range_r;
  maint_op_e                              op_r;
  logic      [      SB_W-1:0]             range_end_r;
  logic      [  NUM_WAYS-1:0]             target_r;
  logic      [     WAY_W-1:0]             way_first_r;
  logic      [     WAY_W-1:0]             way_last_r;
  logic      [  NUM_WAYS-1:0]             lookup_en_r;
  logic      [  NUM_WAYS-1:0]             alloc_en_r;
  logic      [  NUM_WAYS-1:0]             inst_en_r;
  logic      [NUM_SLICES-1:0][WSLOTS-1:0] snap_r;
  logic      [  SETTLE_W-1:0]             settle_r;

  logic      [  NUM_WAYS-1:0]             walk_ways;
  logic      [     WAY_W-1:0]             walk_first;
  logic      [     WAY_W-1:0]             walk_last;
  logic                                   range_empty;
  logic                                   drained;
  logic                                   walk_done;

  // ways visited by a set walk: enabled ways for a clean, the removed ones
  // for a shrink and the added ones for a grow
  always_comb begin
    if (i_way_cmd_valid) begin
      walk_ways = i_way_target ^ lookup_en_r;
    end else begin
      walk_ways = lookup_en_r;
    end
  end

  always_comb begin
    walk_first = '0;
    walk_last  = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (walk_ways[w]) walk_first = WAY_W'(w);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (walk_ways[w]) walk_last = WAY_W'(w);
    end
  end

  assign range_empty = i_range_start > i_range_end;
  assign drained     = (snap_r & i_haz_busy) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_INIT;
      job_way_r   <= 1'b0;
      job_range_r <= 1'b0;
      op_r        <= MOP_CLEAN;
      range_end_r <= '0;
      target_r    <= '1;
      way_first_r <= '0;
      way_last_r  <= '0;
      lookup_en_r <= '1;
      alloc_en_r  <= '1;
      inst_en_r   <= '1;
      snap_r      <= '0;
      settle_r    <= '0;
    end else begin
      case (state_r)
        ST_INIT: begin
          if (&i_init_done) state_r <= ST_IDLE;
        end

        ST_IDLE: begin
          if (i_cmd_valid) begin
            job_way_r   <= 1'b0;
            job_range_r <= i_cmd_range;
            op_r        <= i_cmd_invalidate ? MOP_CLEAN_INV : MOP_CLEAN;
            range_end_r <= i_range_end;
            way_first_r <= walk_first;
            way_last_r  <= walk_last;
            snap_r      <= i_haz_busy;
            state_r     <= ST_DRAIN;
          end else if (i_way_cmd_valid) begin
            job_way_r   <= 1'b1;
            job_range_r <= 1'b0;
            target_r    <= i_way_target;
            way_first_r <= walk_first;
            way_last_r  <= walk_last;
            if (i_way_target == lookup_en_r) begin
              state_r <= ST_FINISH;
            end else if ((i_way_target & ~lookup_en_r) == '0) begin
              // shrink: no new allocation in the removed ways from here on
              op_r       <= MOP_CLEAN_INV;
              alloc_en_r <= i_way_target;
              state_r    <= ST_WALK;
            end else begin
              // grow: installs write the added ways from here on, so a set
              // filled again after its walk lookup keeps its initialization
              op_r      <= MOP_INIT;
              inst_en_r <= i_way_target;
              state_r   <= ST_WALK;
            end
          end
        end

        ST_DRAIN: begin
          snap_r <= snap_r & i_haz_busy;
          if (drained) state_r <= ST_WALK;
        end

        ST_WALK: begin
          settle_r <= SETTLE_W'(SETTLE);
          if (walk_done) state_r <= ST_SETTLE;
        end

        ST_SETTLE: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - SETTLE_W'(1);
          end else if (i_maint_pending == '0) begin
            state_r <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (job_way_r) begin
            lookup_en_r <= target_r;
            alloc_en_r  <= target_r;
            inst_en_r   <= target_r;
          end
          state_r <= ST_IDLE;
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Start pulse
  // ===========================================================================

  // Every slice marks the victims it is writing back at the command, also
  // one that the walk never visits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_start <= 1'b0;
    else o_start <= (state_r == ST_IDLE) && i_cmd_valid;
  end

  // ===========================================================================
  // Lookup slots
  // ===========================================================================

  logic       [NUM_SLICES-1:0] slot_valid_r;
  maint_req_t [NUM_SLICES-1:0] slot_r;
  logic       [NUM_SLICES-1:0] slot_free;
  logic       [NUM_SLICES-1:0] load;
  maint_req_t [NUM_SLICES-1:0] load_req;

  assign slot_free = ~slot_valid_r | i_maint_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_r       <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (load[s]) begin
          slot_valid_r[s] <= 1'b1;
          slot_r[s]       <= load_req[s];
        end else if (i_maint_ready[s]) begin
          slot_valid_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_maint_valid = slot_valid_r;
  assign o_maint       = slot_r;

  // ===========================================================================
  // Range walk
  // ===========================================================================

  logic [SB_W-1:0] sb_r;
  logic            sb_left_r;
  logic            sb_slice;
  logic            sb_take;

  assign sb_slice = slice_of(sb_r);
  assign sb_take  = (state_r == ST_WALK) && job_range_r && sb_left_r && slot_free[sb_slice];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_r      <= '0;
      sb_left_r <= 1'b0;
    end else if ((state_r == ST_IDLE) && i_cmd_valid) begin
      sb_r      <= i_range_start;
      sb_left_r <= i_cmd_range && !range_empty;
    end else if (sb_take) begin
      sb_r      <= sb_r + SB_W'(1);
      sb_left_r <= (sb_r != range_end_r);
    end
  end

  // ===========================================================================
  // Set walk, one per slice
  // ===========================================================================

  logic [NUM_SLICES-1:0][SET_W-1:0] set_r;
  logic [NUM_SLICES-1:0][WAY_W-1:0] way_r;
  logic [NUM_SLICES-1:0]            set_left_r;
  logic [NUM_SLICES-1:0]            set_take;
  logic [NUM_SLICES-1:0]            set_skip;
  logic                             set_walk;

  assign set_walk = (state_r == ST_WALK) && !job_range_r;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_walk
    logic last_way;
    logic last_set;

    assign last_way = way_r[s] == way_last_r;
    assign last_set = set_r[s] == SET_W'(NUM_SETS - 1);
    assign set_take[s] = set_walk && set_left_r[s] && slot_free[s];

    // Way 3 of a reserved set holds tag blocks and is passed over by cleans.
    // A grow still writes it, because its RAM word may hold an entry of
    // another set of the line from installs made while it was gated.
    assign set_skip[s] = reserved_set(
        SET_W_MAX'(set_r[s]), SET_W, LINE_W
    ) && (way_r[s] == WAY_W'(NUM_WAYS - 1)) && (op_r != MOP_INIT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        set_r[s]      <= '0;
        way_r[s]      <= '0;
        set_left_r[s] <= 1'b0;
      end else if ((state_r == ST_IDLE) && (i_cmd_valid || i_way_cmd_valid)) begin
        set_r[s]      <= '0;
        way_r[s]      <= walk_first;
        set_left_r[s] <= i_cmd_valid ? !i_cmd_range : (i_way_target != lookup_en_r);
      end else if (set_take[s]) begin
        if (last_way) begin
          way_r[s] <= way_first_r;
          set_r[s] <= set_r[s] + SET_W'(1);
          if (last_set) set_left_r[s] <= 1'b0;
        end else begin
          way_r[s] <= way_r[s] + WAY_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Slot loads
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      load[s]           = (set_take[s] && !set_skip[s]) || (sb_take && (sb_slice == 1'(s)));
      load_req[s]       = '0;
      load_req[s].op    = op_r;
      load_req[s].by_sb = job_range_r;
      if (job_range_r) begin
        load_req[s].sb = sb_r;
      end else begin
        load_req[s].set = SET_W_MAX'(set_r[s]);
        load_req[s].way = way_r[s];
      end
    end
  end

  assign walk_done       = !sb_left_r && (set_left_r == '0) && (slot_valid_r == '0);

  // ===========================================================================
  // Status
  // ===========================================================================

  // Both busy outputs stay high while the slices initialize, which tells
  // the registers to show init and to refuse commands.
  assign o_busy          = (state_r == ST_INIT) || ((state_r != ST_IDLE) && !job_way_r);
  assign o_way_busy      = (state_r == ST_INIT) || ((state_r != ST_IDLE) && job_way_r);
  assign o_done          = (state_r == ST_FINISH) && !job_way_r;
  assign o_way_done      = (state_r == ST_FINISH) && job_way_r;
  assign o_ways_enabled  = lookup_en_r;
  assign o_way_lookup_en = lookup_en_r;
  assign o_way_alloc_en  = alloc_en_r;
  assign o_way_inst_en   = inst_en_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // commands arrive only when idle, and one at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid || i_way_cmd_valid) |-> (state_r == ST_IDLE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cmd_valid && i_way_cmd_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_way_cmd_valid |-> i_way_target inside {4'b0001, 4'b0011, 4'b1111});

  // lookups hold until taken, and only once initialized
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_maint_valid[s] && !i_maint_ready[s] |=> o_maint_valid[s] && $stable(
        o_maint[s]
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_maint_valid[s] |-> (state_r == ST_WALK));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_maint_valid[s] && o_maint[s].by_sb |-> slice_of(
        o_maint[s].sb
    ) == 1'(s));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_maint_valid[s] && !o_maint[s].by_sb |-> (32'(o_maint[s].set) < NUM_SETS));
  end

  // way sets are the lowest ways, and allocation never exceeds lookup
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_en_r inside {4'b0001, 4'b0011, 4'b1111});
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_en_r & ~lookup_en_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_en_r & ~inst_en_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inst_en_r != lookup_en_r) |-> job_way_r && (op_r == MOP_INIT) && (state_r != ST_IDLE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid[0] && !o_maint[0].by_sb && (o_maint[0].op != MOP_INIT)
      |-> lookup_en_r[o_maint[0].way]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid[1] && !o_maint[1].by_sb && (o_maint[1].op != MOP_INIT)
      |-> lookup_en_r[o_maint[1].way]);

  // the start pulse comes before any lookup of its command
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> (state_r == ST_DRAIN));

  // completion pulses last one cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done && !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_way_done |=> !o_way_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_SETTLE) && (settle_r == '0) && (i_maint_pending == '0) |=> o_done || o_way_done);
`endif

endmodule
