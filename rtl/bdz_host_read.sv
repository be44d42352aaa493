// =============================================================================
// bdz_host_read.sv : read burst split and return buffer
// =============================================================================

module bdz_host_read
  import bdz_pkg::*;
  import bdz_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // AXI read address
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [ LEN_W-1:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic              i_aralloc,
    input  logic [PART_W-1:0] i_aruser,

    // AXI read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // sector requests
    output logic  o_lane_valid,
    output sreq_t o_lane_req,
    output logic  o_lane_slice,
    input  logic  i_lane_take,
    output logic  o_lane_valid_nxt,
    output logic  o_lane_slice_nxt,
    output sreq_t o_lane_req_nxt,

    // returned beats, two per cycle
    input logic   [1:0] i_rbeat_valid,
    input rbeat_t [1:0] i_rbeat
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int RQ_DEPTH = 4;
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int IN_LANES = 2;
  localparam int GROUP = 8;
  localparam int GROUPS = BURSTS / GROUP;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [ID_W-1:0]   id;
    logic              err;
    logic              last;
  } rout_t;

  // what the output side needs of a selected burst
  typedef struct packed {
    logic [RSLOT_W-1:0] slot;
    logic [RBEAT_W-1:0] beat;
    logic [ID_W-1:0]    id;
    logic               last;
    logic               change;
  } view_t;

  // Round robin over a group: lowest set bit at or above the mask, else the
  // lowest set bit
  function automatic logic [GROUP-1:0] group_pick(input logic [GROUP-1:0] vec,
                                                  input logic [GROUP-1:0] mask);
    logic [GROUP-1:0] high;
    logic [GROUP-1:0] from;
    logic [GROUP-1:0] pick;
    high = vec & mask;
    from = (high != '0) ? high : vec;
    for (int i = 0; i < GROUP; i++) begin
      pick[i] = from[i];
      for (int k = 0; k < i; k++) pick[i] = pick[i] && !from[k];
    end
    return pick;
  endfunction

  // mask of the positions above a one-hot pick
  function automatic logic [GROUP-1:0] group_above(input logic [GROUP-1:0] pick);
    logic [GROUP-1:0] above;
    for (int i = 0; i < GROUP; i++) begin
      above[i] = 1'b0;
      for (int k = 0; k < i; k++) above[i] = above[i] || pick[k];
    end
    return above;
  endfunction

  function automatic view_t view_select(input logic [BURSTS-1:0] onehot,
                                        input view_t [BURSTS-1:0] views);
    view_t picked;
    picked = '0;
    for (int e = 0; e < BURSTS; e++) begin
      if (onehot[e]) picked = picked | views[e];
    end
    return picked;
  endfunction

  // acceptance
  logic       [     COUNT_W-1:0]              count_r;
  logic                                       ar_hs;
  beat_mode_t                                 ar_mode;
  logic       [SECT_COUNT_W-1:0]              ar_sectors;
  logic                                       alloc_ok;
  logic       [     BURST_W-1:0]              alloc_idx;

  // splitter
  logic                                       split_valid_r;
  logic       [     SADDR_W-1:0]              split_saddr_r;
  logic       [SECT_COUNT_W-1:0]              split_left_r;
  logic       [ SECT_PAGE_W-1:0]              split_wrap_r;
  logic       [     BURST_W-1:0]              split_entry_r;
  logic                                       split_alloc_r;
  logic       [      PART_W-1:0]              split_part_r;
  logic                                       split_slice_r;
  logic                                       split_valid_nxt;
  logic                                       split_slice_nxt;
  logic       [     SADDR_W-1:0]              split_saddr_next;
  logic                                       split_free;

  // return slots
  logic       [      RING_W-1:0]              ptr_r;
  logic       [      RING_W-1:0]              ptr_nxt;
  logic       [      RSLOTS-1:0]              busy_r;
  logic       [      RSLOTS-1:0]              done_r;
  logic       [      RBEATS-1:0]              got_r;
  logic       [      RBEATS-1:0]              err_r;
  logic       [      RSLOTS-1:0]              busy_nxt;
  logic       [      RSLOTS-1:0]              done_nxt;
  logic       [      RBEATS-1:0]              got_nxt;
  logic       [      RBEATS-1:0]              err_nxt;
  logic       [      RSLOTS-1:0]              slot_free;
  logic       [      RSLOTS-1:0]              busy_kept;
  logic       [     RSLOT_W-1:0]              ptr_after;
  logic                                       slot_ok_r;
  logic                                       slot_ok_nxt;
  logic                                       release_r;
  logic       [     RSLOT_W-1:0]              release_slot_r;
  logic       [    IN_LANES-1:0][RBEAT_W-1:0] arrive_beat;
  logic       [      RBEATS-1:0]              bank_r;
  logic       [      RBEATS-1:0]              bank_nxt;

  // burst table
  logic       [      BURSTS-1:0]              valid;
  logic       [      BURSTS-1:0]              head;
  logic       [      BURSTS-1:0][   ID_W-1:0] id;
  logic       [      BURSTS-1:0]              change;
  logic       [      BURSTS-1:0]              last;
  logic       [      BURSTS-1:0][RBEAT_W-1:0] beat;
  logic       [      BURSTS-1:0]              arrive;
  logic       [      BURSTS-1:0]              eligible;
  logic       [      BURSTS-1:0]              pass_first;
  logic       [      BURSTS-1:0]              pass_second;
  view_t      [      BURSTS-1:0]              view;
  view_t                                      view_ready;
  view_t                                      view_first;
  view_t                                      view_second;
  view_t                                      view_pass;
  view_t                                      view_sel;
  logic       [      BURSTS-1:0]              ready_grant;
  logic                                       ready_any;
  logic                                       pass_first_any;
  logic                                       pass_any;
  logic                                       go_ready;
  logic                                       go_pass;
  logic       [      BURSTS-1:0]              pass_grant;
  logic       [      BURSTS-1:0]              retire_ready;
  logic       [      BURSTS-1:0]              retire_pass_r;
  logic       [      BURSTS-1:0]              sel_raw;

  // selected beat
  logic                                       sel_valid;
  logic       [      BURSTS-1:0]              arb_mask_r;
  logic       [      GROUPS-1:0]              group_mask_r;
  logic       [      GROUPS-1:0]              group_any;
  logic       [      GROUPS-1:0]              group_grant;
  logic       [      BURSTS-1:0]              member_grant;
  logic       [      BURSTS-1:0]              sel_onehot;
  logic       [     RSLOT_W-1:0]              sel_slot;
  logic                                       sel_last;
  logic                                       sel_change;
  logic       [     RBEAT_W-1:0]              sel_beat;
  logic                                       sel_second;
  logic       [        ID_W-1:0]              unused_sel_id;

  // output pipeline
  logic                                       issue_ok;
  logic                                       bypass_ok;
  logic                                       pipe_valid_r;
  logic       [        ID_W-1:0]              pipe_id_r;
  logic                                       pipe_last_r;
  logic                                       ram_re;
  logic       [    IN_LANES-1:0][ DATA_W-1:0] ram_rdata;
  logic       [     RBEAT_W-1:0]              pipe_beat_r;
  logic       [      DATA_W-1:0]              bypass_data;
  logic                                       bypass_err;
  logic                                       rq_push;
  rout_t                                      rq_in;
  rout_t                                      rq_out;
  logic                                       rq_empty;
  logic       [    RQ_CNT_W-1:0]              rq_count;
  logic                                       r_hs;
  logic                                       unused_rq_full;
  logic       [    IN_LANES-1:0][ PORT_W-1:0] unused_rbeat_port;

  // the router has already steered the beats to this port
  always_comb begin
    for (int l = 0; l < IN_LANES; l++) unused_rbeat_port[l] = i_rbeat[l].port;
  end

  // ===========================================================================
  // Read address acceptance
  // ===========================================================================

  assign split_free = !split_valid_r || (i_lane_take && (split_left_r == '0));
  assign o_arready  = i_run && (count_r < COUNT_W'(BURSTS)) && split_free;
  assign ar_hs      = i_arvalid && o_arready;
  assign ar_mode    = beat_mode(i_arburst, i_arsize, i_arlen);
  assign ar_sectors = sector_count(i_araddr[PAGE_W-1:0], ar_mode, i_arlen);

  bdz_host_order #(
      .ENTRIES(BURSTS)
  ) u_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (ar_hs),
      .i_alloc_id (i_arid),
      .o_alloc_ok (alloc_ok),
      .o_alloc_idx(alloc_idx),
      .i_retire   (retire_ready | retire_pass_r),
      .o_valid    (valid),
      .o_head     (head),
      .o_id       (id)
  );

  assign r_hs = o_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(ar_hs) - COUNT_W'(r_hs && o_rlast);
    end
  end

  // ===========================================================================
  // Sector split
  // ===========================================================================

  // A new burst loads in the cycle the previous one sends its last sector.
  always_comb begin
    split_valid_nxt = split_valid_r;
    if (ar_hs) begin
      split_valid_nxt = 1'b1;
    end else if (i_lane_take && (split_left_r == '0)) begin
      split_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= 1'b0;
    end else begin
      split_valid_r <= split_valid_nxt;
    end
  end

  assign split_saddr_next = sector_next(split_saddr_r, split_wrap_r);

  always_comb begin
    split_slice_nxt = split_slice_r;
    if (ar_hs) begin
      split_slice_nxt = slice_of(sb_of(i_araddr[ADDR_W-1:6]));
    end else if (i_lane_take) begin
      split_slice_nxt = slice_of(sb_of(split_saddr_next));
    end
  end

  // The slice of the next sector is kept beside it for the credit check.
  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      split_saddr_r <= i_araddr[ADDR_W-1:6];
      split_left_r  <= ar_sectors - SECT_COUNT_W'(1);
      split_wrap_r  <= sector_wrap(ar_mode.burst, ar_mode.wrap_mask[WRAP_MASK_W-1:6]);
      split_entry_r <= alloc_idx;
      split_alloc_r <= i_aralloc;
      split_part_r  <= i_aruser;
    end else if (i_lane_take) begin
      split_saddr_r <= split_saddr_next;
      split_left_r  <= split_left_r - SECT_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    split_slice_r <= split_slice_nxt;
  end

  // The next state is given to the port, which picks its next request a
  // cycle ahead.
  assign o_lane_valid     = split_valid_r && slot_ok_r;
  assign o_lane_slice     = split_slice_r;
  assign o_lane_valid_nxt = split_valid_nxt && slot_ok_nxt;
  assign o_lane_slice_nxt = split_slice_nxt;

  always_comb begin
    o_lane_req_nxt       = '0;
    o_lane_req_nxt.saddr = split_saddr_r;
    o_lane_req_nxt.alloc = split_alloc_r;
    o_lane_req_nxt.part  = split_part_r;
    o_lane_req_nxt.rslot = ptr_nxt[RSLOT_W-1:0];
    if (ar_hs) begin
      o_lane_req_nxt.saddr = i_araddr[ADDR_W-1:6];
      o_lane_req_nxt.alloc = i_aralloc;
      o_lane_req_nxt.part  = i_aruser;
    end else if (i_lane_take) begin
      o_lane_req_nxt.saddr = split_saddr_next;
    end
  end

  always_comb begin
    o_lane_req       = '0;
    o_lane_req.saddr = split_saddr_r;
    o_lane_req.alloc = split_alloc_r;
    o_lane_req.part  = split_part_r;
    o_lane_req.rslot = ptr_r[RSLOT_W-1:0];
  end

  // ===========================================================================
  // Return slots
  // ===========================================================================

  // Slots are taken in ring order, so the sectors of one burst sit in
  // consecutive slots. The ring pointer carries a wrap bit so that a burst
  // position equal to the pointer always means "not yet reserved".
  assign ptr_nxt = ptr_r + RING_W'(i_lane_take);

  always_comb begin
    for (int l = 0; l < IN_LANES; l++) arrive_beat[l] = {i_rbeat[l].rslot, i_rbeat[l].beat};
  end

  always_comb begin
    for (int s = 0; s < RSLOTS; s++) begin
      slot_free[s] = busy_r[s] && done_r[s] && got_r[2*s] && got_r[2*s+1];
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    done_nxt = done_r;
    got_nxt  = got_r;
    err_nxt  = err_r;

    // free after both beats are in and the burst has moved past
    for (int s = 0; s < RSLOTS; s++) begin
      if (slot_free[s]) begin
        busy_nxt[s]    = 1'b0;
        done_nxt[s]    = 1'b0;
        got_nxt[2*s]   = 1'b0;
        got_nxt[2*s+1] = 1'b0;
        err_nxt[2*s]   = 1'b0;
        err_nxt[2*s+1] = 1'b0;
      end
    end

    if (i_lane_take) begin
      busy_nxt[ptr_r[RSLOT_W-1:0]] = 1'b1;
    end

    for (int l = 0; l < IN_LANES; l++) begin
      if (i_rbeat_valid[l]) begin
        got_nxt[arrive_beat[l]] = 1'b1;
        err_nxt[arrive_beat[l]] = i_rbeat[l].err;
      end
    end

    if (release_r) begin
      done_nxt[release_slot_r] = 1'b1;
    end
  end

  // Whether the slot under the pointer is free is kept in a flop, so the
  // request valid does not wait for a 128-way lookup. The next pointer can
  // only land on a slot that stays busy or is freed now, never on the one
  // reserved now.
  assign busy_kept   = busy_r & ~slot_free;
  assign ptr_after   = ptr_r[RSLOT_W-1:0] + RSLOT_W'(1);

  assign slot_ok_nxt = i_lane_take ? !busy_kept[ptr_after] : !busy_kept[ptr_r[RSLOT_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_ok_r <= 1'b1;
    end else begin
      slot_ok_r <= slot_ok_nxt;
    end
  end

  // A slot the burst has moved past is marked a cycle later, which keeps the
  // grant off the slot decode. Freeing it a cycle late costs nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= sel_valid && (sel_last || sel_change);
    end
  end

  always_ff @(posedge i_clk) begin
    release_slot_r <= sel_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r  <= '0;
      busy_r <= '0;
      done_r <= '0;
      got_r  <= '0;
      err_r  <= '0;
    end else begin
      ptr_r  <= ptr_nxt;
      busy_r <= busy_nxt;
      done_r <= done_nxt;
      got_r  <= got_nxt;
      err_r  <= err_nxt;
    end
  end

  // ===========================================================================
  // Return buffer banks
  // ===========================================================================

  // Each input lane writes its own bank, and one flop per beat records the
  // bank that holds it. Both banks are read and the flop is looked up in the
  // next cycle, when the data arrives. The beat cannot be rewritten by then,
  // because its slot is freed only after the read and reserved again later.
  always_comb begin
    bank_nxt = bank_r;
    if (i_rbeat_valid[1]) begin
      bank_nxt[arrive_beat[1]] = 1'b1;
    end
    if (i_rbeat_valid[0]) begin
      bank_nxt[arrive_beat[0]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
    end else begin
      bank_r <= bank_nxt;
    end
  end

  assign ram_re = go_ready;

  for (genvar l = 0; l < IN_LANES; l++) begin : g_bank
    bdz_ram_1r1w #(
        .DEPTH(RBEATS),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re),
        .i_raddr(view_ready.beat),
        .o_rdata(ram_rdata[l]),
        .i_we   (i_rbeat_valid[l]),
        .i_waddr(arrive_beat[l]),
        .i_wdata(i_rbeat[l].data)
    );
  end

  // ===========================================================================
  // Burst table
  // ===========================================================================

  bdz_host_read_table #(
      .IN_LANES(IN_LANES)
  ) u_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load           (ar_hs),
      .i_load_idx       (alloc_idx),
      .i_load_addr      (i_araddr[PAGE_W-1:0]),
      .i_load_len       (i_arlen),
      .i_load_mode      (ar_mode),
      .i_valid          (valid),
      .i_head           (head),
      .i_split_valid    (split_valid_r),
      .i_split_valid_nxt(split_valid_nxt),
      .i_split_entry    (split_entry_r),
      .i_ptr            (ptr_r),
      .i_ptr_nxt        (ptr_nxt),
      .i_got            (got_r),
      .i_arrive_valid   (i_rbeat_valid),
      .i_arrive_beat    (arrive_beat),
      .i_select         (sel_onehot),
      .i_retire_pass    (retire_pass_r),
      .o_eligible       (eligible),
      .o_pass_first     (pass_first),
      .o_pass_second    (pass_second),
      .o_arrive         (arrive),
      .o_last           (last),
      .o_change         (change),
      .o_beat           (beat)
  );

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  // The output queue keeps room for the beat in the RAM stage and the one
  // selected now, so the selection never looks at RREADY.
  assign issue_ok  = (rq_count + RQ_CNT_W'(pipe_valid_r)) <= RQ_CNT_W'(RQ_DEPTH - 1);
  assign bypass_ok = !pipe_valid_r;

  // Beats already in the RAM are chosen round robin from flops alone. Only
  // when none is ready does a beat arriving now go straight out, lane 0
  // first. A lane beat belongs to one burst at most, so each pass vector is
  // one-hot and the arriving beats never meet the round-robin arbiter. Room
  // in the output queue gates the choice only at its end.
  // Round robin in two levels, over four groups of eight bursts and over the
  // bursts of each group, because one level over 32 bursts is too deep. A
  // ready burst still waits for at most one grant to each other burst.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |eligible[g*GROUP+:GROUP];
      member_grant[g*GROUP+:GROUP] =
          group_pick(eligible[g*GROUP+:GROUP], arb_mask_r[g*GROUP+:GROUP]);
    end
    group_grant = GROUPS'(group_pick(GROUP'(group_any), GROUP'(group_mask_r)));
    for (int e = 0; e < BURSTS; e++) ready_grant[e] = group_grant[e/GROUP] && member_grant[e];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arb_mask_r   <= '1;
      group_mask_r <= '1;
    end else if (go_ready) begin
      group_mask_r <= GROUPS'(group_above(GROUP'(group_grant)));
      for (int g = 0; g < GROUPS; g++) begin
        if (group_grant[g]) begin
          arb_mask_r[g*GROUP+:GROUP] <= group_above(member_grant[g*GROUP+:GROUP]);
        end
      end
    end
  end

  assign ready_any = |eligible;
  assign pass_first_any = |pass_first;
  assign pass_any = pass_first_any || (|pass_second);
  assign go_ready = issue_ok && ready_any;
  assign go_pass = issue_ok && bypass_ok && !ready_any && pass_any;
  assign sel_valid = go_ready || go_pass;
  assign sel_raw = ready_any ? ready_grant : (pass_first_any ? pass_first : pass_second);

  // The grant meets only an AND-OR on its way to the burst table.
  assign pass_grant = (pass_first_any ? pass_first : pass_second) &
                      {BURSTS{issue_ok && bypass_ok && !ready_any}};
  assign sel_onehot = (ready_grant & {BURSTS{issue_ok}}) | pass_grant;

  // A burst whose last beat goes straight out retires a cycle later, from a
  // flop, which keeps the arrival compare off the order table's head update.
  // Its successor of the same ID becomes head a cycle later. The burst is
  // kept from being chosen in between by its ready flag and arrival mask.
  assign retire_ready = ready_grant & last & {BURSTS{issue_ok}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_pass_r <= '0;
    end else begin
      retire_pass_r <= pass_grant & last;
    end
  end

  // The three candidate selects are formed side by side and only then
  // chosen, so the arriving beats' compare meets a single 3:1 mux.
  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      view[e] = '{
          slot: beat[e][RBEAT_W-1:1],
          beat: beat[e],
          id: id[e],
          last: last[e],
          change: change[e]
      };
    end
  end

  assign view_ready    = view_select(ready_grant, view);
  assign view_first    = view_select(pass_first, view);
  assign view_second   = view_select(pass_second, view);
  assign view_pass     = pass_first_any ? view_first : view_second;
  assign view_sel      = ready_any ? view_ready : view_pass;

  assign sel_slot      = view_sel.slot;
  assign sel_beat      = view_sel.beat;
  assign sel_last      = view_sel.last;
  assign sel_change    = view_sel.change;
  assign unused_sel_id = view_sel.id;

  // A beat not yet in the RAM is being written this cycle and goes straight
  // to the output.
  assign sel_second    = !ready_any && !pass_first_any;
  assign bypass_data   = i_rbeat[sel_second].data;
  assign bypass_err    = i_rbeat[sel_second].err;

  // ===========================================================================
  // Output pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= 1'b0;
    end else begin
      pipe_valid_r <= go_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_id_r   <= view_ready.id;
    pipe_last_r <= view_ready.last;
    pipe_beat_r <= view_ready.beat;
  end

  always_comb begin
    rq_push = pipe_valid_r || go_pass;
    if (pipe_valid_r) begin
      rq_in = '{
          data: ram_rdata[bank_r[pipe_beat_r]],
          id: pipe_id_r,
          err: err_r[pipe_beat_r],
          last: pipe_last_r
      };
    end else begin
      rq_in = '{data: bypass_data, id: view_pass.id, err: bypass_err, last: view_pass.last};
    end
  end

  bdz_fifo #(
      .WIDTH($bits(rout_t)),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rq_push),
      .i_data (rq_in),
      .o_full (unused_rq_full),
      .i_pop  (r_hs),
      .o_data (rq_out),
      .o_empty(rq_empty),
      .o_count(rq_count)
  );

  // payload held at zero while idle so that nothing is unknown out of reset
  assign o_rvalid = !rq_empty;
  assign o_rid    = o_rvalid ? rq_out.id : '0;
  assign o_rdata  = o_rvalid ? rq_out.data : '0;
  assign o_rresp  = (o_rvalid && rq_out.err) ? RESP_SLVERR : RESP_OKAY;
  assign o_rlast  = o_rvalid && rq_out.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned id_outstanding[1<<ID_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < (1 << ID_W); i++) id_outstanding[i] <= 0;
    end else begin
      for (int i = 0; i < (1 << ID_W); i++) begin
        id_outstanding[i] <= id_outstanding[i] + ((ar_hs && (i_arid == ID_W'(i))) ? 1 : 0) -
                             (((r_hs && o_rlast) && (o_rid == ID_W'(i))) ? 1 : 0);
      end
    end
  end

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rvalid && !i_rready) |=> (o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  )));

  a_r_id_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid |-> (id_outstanding[o_rid] != 0));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(BURSTS));

  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> alloc_ok);

  a_slot_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_take |-> (o_lane_valid && !busy_r[ptr_r[RSLOT_W-1:0]]));

  a_slot_ok_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_ok_r == !busy_r[ptr_r[RSLOT_W-1:0]]);

  a_lane_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_valid_r |-> (split_slice_r == slice_of(
      sb_of(split_saddr_r)
  )));

  for (genvar l = 0; l < IN_LANES; l++) begin : g_lane_check
    a_beat_into_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rbeat_valid[l] |-> (busy_r[i_rbeat[l].rslot] && !got_r[arrive_beat[l]]));

    a_read_bank_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pipe_valid_r |-> !(i_rbeat_valid[l] && (arrive_beat[l] == pipe_beat_r)));
  end

  a_retire_at_most_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      retire_ready
  ) && $onehot0(
      retire_pass_r
  ));

  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&i_rbeat_valid) |-> (arrive_beat[0] != arrive_beat[1]));

  a_bypass_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_pass |-> i_rbeat_valid[sel_second] && (arrive_beat[sel_second] == sel_beat));

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_r |-> (busy_r[release_slot_r] && !done_r[release_slot_r]));

  a_selected_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_pass |-> (|(sel_onehot & arrive)) && !pipe_valid_r);

  a_alloc_not_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> !sel_onehot[alloc_idx]);

  a_select_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_onehot == (sel_valid ? sel_raw : '0));

  a_ready_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      ready_grant
  ) && ((ready_grant & ~eligible) == '0) && ((eligible != '0) == (ready_grant != '0)));

  // a ready burst waits for at most one grant to each other burst
  for (genvar e = 0; e < BURSTS; e++) begin : g_fair_check
    logic [BURST_W:0] waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waited_r <= '0;
      end else if (!eligible[e] || (go_ready && ready_grant[e])) begin
        waited_r <= '0;
      end else if (go_ready) begin
        waited_r <= waited_r + (BURST_W + 1)'(1);
      end
    end

    a_ready_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(waited_r) <= BURSTS - 1);
  end

  a_pass_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pass_first
  ) && $onehot0(
      pass_second
  ) && $onehot0(
      sel_onehot
  ));

  a_ready_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_ready |-> got_r[sel_beat]);

  a_lane_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lane_valid && !i_lane_take) |=> (o_lane_valid && $stable(
      o_lane_req
  )));

  a_rq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_push |-> (rq_count < RQ_CNT_W'(RQ_DEPTH)) || r_hs);
`endif

endmodule
