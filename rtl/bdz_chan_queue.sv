// =============================================================================
// bdz_chan_queue.sv : channel request queue and candidate selection
// =============================================================================

module bdz_chan_queue
  import bdz_pkg::*;
  import bdz_chan_pkg::*;
#(
    parameter int DEPTH = QUEUE_DEPTH
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,
    input logic [      5:0] i_wr_hi,
    input logic [      5:0] i_wr_lo,
    input logic             i_init_done,

    // requests
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  creq_t i_req,

    // request sent to the pins directly instead of being queued
    input  logic i_bypass,
    output logic o_new_hit,

    // write buffer slot for the request in the input stage
    input logic [WBUF_SLOT_W-1:0] i_alloc_slot,

    // bank state and timing
    input logic [NUM_BANKS-1:0]            i_bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] i_open_row,
    input logic [NUM_BANKS-1:0]            i_bank_col_ready,
    input logic [NUM_BANKS-1:0]            i_bank_act_ready,
    input logic [NUM_BANKS-1:0]            i_bank_pre_ready,
    input logic                            i_rd_ready,
    input logic                            i_wr_ready,

    // command issued this cycle
    input dram_cmd_e              i_issue_cmd,
    input logic      [BANK_W-1:0] i_issue_bank,
    input logic      [ ROW_W-1:0] i_issue_row,
    input logic                   i_col_take,

    // candidates
    output logic                        o_col_valid,
    output chan_entry_t                 o_col_entry,
    output logic                        o_act_valid,
    output logic        [   BANK_W-1:0] o_act_bank,
    output logic        [    ROW_W-1:0] o_act_row,
    output logic                        o_pre_valid,
    output logic        [   BANK_W-1:0] o_pre_bank,
    output logic        [NUM_BANKS-1:0] o_bank_busy,
    output logic                        o_empty
);

  localparam int N = DEPTH;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                       ready_r;
  logic        [QCOUNT_W-1:0] occupancy_r;
  logic        [QCOUNT_W-1:0] occupancy_nxt;
  logic        [QCOUNT_W-1:0] write_count_r;
  logic        [QCOUNT_W-1:0] write_count_nxt;
  logic                       drain_r;
  logic                       drain_nxt;

  logic        [       N-1:0] valid_r;
  logic        [       N-1:0] valid_nxt;
  logic        [       N-1:0] hit_r;
  logic        [       N-1:0] hit_nxt;
  chan_entry_t                entry_r         [N];
  logic        [       N-1:0] older_r         [N];
  logic        [       N-1:0] older_nxt       [N];
  logic        [       N-1:0] dep_r           [N];
  logic        [       N-1:0] dep_nxt         [N];
  logic        [   AGE_W-1:0] age_r           [N];
  logic        [   AGE_W-1:0] age_nxt         [N];

  logic                       taken;
  logic                       accept;
  logic        [       N-1:0] alloc_onehot;
  logic                       alloc_found;
  logic        [       N-1:0] free_entries;
  chan_entry_t                new_entry;
  logic                       new_hit;
  logic        [       N-1:0] same_column;
  logic        [       N-1:0] retire;

  // ===========================================================================
  // Admission
  // ===========================================================================

  assign taken        = i_req_valid && ready_r;
  assign accept       = taken && !i_bypass;
  assign o_req_ready  = ready_r;

  assign free_entries = ~valid_r;
  assign alloc_onehot = free_entries & (~free_entries + N'(1));
  assign alloc_found  = (free_entries != '0);

  // The new request is compared with the bank state before this cycle's
  // command, which is then applied to it like to any other entry.
  assign new_hit      = i_bank_open[i_req.bank] && (i_open_row[i_req.bank] == i_req.row);
  assign o_new_hit    = new_hit;

  always_comb begin
    new_entry          = '0;
    new_entry.write    = i_req.write;
    new_entry.bank     = i_req.bank;
    new_entry.row      = i_req.row;
    new_entry.col      = i_req.col;
    new_entry.wmask    = i_req.wmask;
    new_entry.hz_valid = i_req.write && i_req.hz_valid;
    new_entry.wslot    = i_req.wslot;
    new_entry.rtag     = i_req.rtag;
    new_entry.slot     = i_alloc_slot;
    new_entry.opened   = new_hit;
  end

  // Same column as the new request
  always_comb begin
    for (int i = 0; i < N; i++) begin
      same_column[i] = valid_r[i] && !retire[i] &&
          (entry_r[i].bank == i_req.bank) &&
          (entry_r[i].row == i_req.row) &&
          (entry_r[i].col == i_req.col);
    end
  end

  // ===========================================================================
  // Occupancy and write drain
  // ===========================================================================

  logic col_is_write;
  assign col_is_write = i_col_take && o_col_entry.write;

  always_comb begin
    occupancy_nxt = occupancy_r;
    if (accept && !i_col_take) begin
      occupancy_nxt = occupancy_r + QCOUNT_W'(1);
    end else if (!accept && i_col_take) begin
      occupancy_nxt = occupancy_r - QCOUNT_W'(1);
    end

    write_count_nxt = write_count_r;
    if ((accept && i_req.write) && !col_is_write) begin
      write_count_nxt = write_count_r + QCOUNT_W'(1);
    end else if (!(accept && i_req.write) && col_is_write) begin
      write_count_nxt = write_count_r - QCOUNT_W'(1);
    end

    drain_nxt = drain_r;
    if (write_count_r >= i_wr_hi) begin
      drain_nxt = 1'b1;
    end else if (write_count_r <= i_wr_lo) begin
      drain_nxt = 1'b0;
    end
  end

  // Writes take two cycles of the buffer's write port, so the cycle after a
  // write is taken accepts nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      occupancy_r   <= '0;
      write_count_r <= '0;
      drain_r       <= 1'b0;
    end else begin
      ready_r       <= i_init_done && (occupancy_nxt < QCOUNT_W'(N)) && !(taken && i_req.write);
      occupancy_r   <= occupancy_nxt;
      write_count_r <= write_count_nxt;
      drain_r       <= drain_nxt;
    end
  end

  // ===========================================================================
  // Entry array
  // ===========================================================================

  logic [N-1:0] col_onehot;
  assign retire = i_col_take ? col_onehot : '0;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic              is_new;
      logic              is_slot;
      logic              hit;
      logic [BANK_W-1:0] bank;
      logic [ ROW_W-1:0] row;

      // The free entry takes the payload, hit bit, order, dependencies and
      // age on every handshake, so that the bypass decision, which comes
      // late from the input, only reaches the valid bits. None of these is
      // read for an entry that stays free.
      is_new       = accept && alloc_onehot[i];
      is_slot      = taken && alloc_onehot[i];
      valid_nxt[i] = (valid_r[i] && !retire[i]) || is_new;
      bank         = is_slot ? i_req.bank : entry_r[i].bank;
      row          = is_slot ? i_req.row : entry_r[i].row;
      hit          = is_slot ? new_hit : hit_r[i];

      // row state change of this cycle
      if ((i_issue_cmd == CMD_ACT) && (i_issue_bank == bank)) begin
        hit = (i_issue_row == row);
      end else if ((i_issue_cmd == CMD_PRE) && (i_issue_bank == bank)) begin
        hit = 1'b0;
      end else if (i_issue_cmd == CMD_PREA) begin
        hit = 1'b0;
      end
      hit_nxt[i] = hit && ((valid_r[i] && !retire[i]) || is_slot);

      // age order, dependencies and age counter
      if (is_slot) begin
        older_nxt[i] = valid_r & ~retire;
        dep_nxt[i]   = same_column;
        age_nxt[i]   = i_age_cap;
      end else begin
        older_nxt[i] = older_r[i] & ~(taken ? alloc_onehot : '0);
        dep_nxt[i]   = dep_r[i] & ~retire;
        age_nxt[i]   = (age_r[i] != '0) ? age_r[i] - AGE_W'(1) : '0;
      end
    end
  end

  // Requests over the age cap, found a cycle ahead to keep the zero compare
  // and its reduction off the pick path
  logic [N-1:0] aged_nxt;
  logic [N-1:0] aged_r;
  logic         cap_r;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      aged_nxt[i] = valid_nxt[i] && (age_nxt[i] == '0);
    end
  end

  // The reduction runs over the entries that stay, and a new entry joins it
  // at the end, which keeps the late handshake off the wide OR.
  logic [N-1:0] aged_stay;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      aged_stay[i] = valid_r[i] && !retire[i] && (age_r[i] <= AGE_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aged_r <= '0;
      cap_r  <= 1'b0;
    end else begin
      aged_r <= aged_nxt;
      cap_r  <= (|aged_stay) || (accept && (i_age_cap == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      hit_r   <= '0;
      for (int i = 0; i < N; i++) begin
        older_r[i] <= '0;
        dep_r[i]   <= '0;
        age_r[i]   <= '0;
      end
    end else begin
      valid_r <= valid_nxt;
      hit_r   <= hit_nxt;
      for (int i = 0; i < N; i++) begin
        older_r[i] <= older_nxt[i];
        dep_r[i]   <= dep_nxt[i];
        age_r[i]   <= age_nxt[i];
      end
    end
  end

  // Payload, not reset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (taken && alloc_onehot[i]) begin
        entry_r[i] <= new_entry;
      end
    end
  end

  // ===========================================================================
  // Per-entry conditions
  // ===========================================================================

  logic [N-1:0] free_of_deps;
  logic [N-1:0] aged;
  logic [N-1:0] is_write;
  logic [N-1:0] col_ready;
  logic [N-1:0] act_ready;
  logic [N-1:0] direction;
  logic         any_read_free;
  logic         any_write_free;
  logic         write_mode;
  logic         cap;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_of_deps[i] = (dep_r[i] == '0);
      is_write[i] = entry_r[i].write;
      col_ready[i]    = i_bank_col_ready[entry_r[i].bank] &&
          (entry_r[i].write ? i_wr_ready : i_rd_ready);
      act_ready[i] = i_bank_act_ready[entry_r[i].bank];
    end
  end

  // Writes go first above the high watermark, or when no read can go
  assign any_read_free  = |(valid_r & ~is_write & free_of_deps);
  assign any_write_free = |(valid_r & is_write & free_of_deps);
  assign write_mode     = any_write_free && (drain_r || !any_read_free);
  assign cap            = cap_r;
  assign aged           = aged_r;
  assign direction      = write_mode ? is_write : ~is_write;

  // ===========================================================================
  // Oldest-first selection
  // ===========================================================================

  function automatic logic [N-1:0] oldest_of(input logic [N-1:0] candidates,
                                             input logic [N-1:0] older[N]);
    logic [N-1:0] pick;
    for (int i = 0; i < N; i++) begin
      pick[i] = candidates[i] && ((candidates & older[i]) == '0);
    end
    return pick;
  endfunction

  logic [N-1:0] oldest_onehot;
  logic [N-1:0] col_candidates;
  logic [N-1:0] act_candidates;
  logic [N-1:0] act_onehot;

  assign oldest_onehot = oldest_of(valid_r, older_r);

  // Over the age cap only the oldest request gets a column command, while
  // rows are opened for every request over the cap, oldest first.
  always_comb begin
    if (cap) begin
      col_candidates = oldest_onehot & hit_r & col_ready;
      act_candidates = aged & act_ready;
    end else begin
      col_candidates = valid_r & hit_r & free_of_deps & direction & col_ready;
      act_candidates = valid_r & direction & act_ready;
    end
  end

  assign col_onehot = oldest_of(col_candidates, older_r);
  assign act_onehot = oldest_of(act_candidates, older_r);

  always_comb begin
    o_col_entry = '0;
    o_act_bank  = '0;
    o_act_row   = '0;
    for (int i = 0; i < N; i++) begin
      if (col_onehot[i]) begin
        o_col_entry = o_col_entry | entry_r[i];
      end
      if (act_onehot[i]) begin
        o_act_bank = o_act_bank | entry_r[i].bank;
        o_act_row  = o_act_row | entry_r[i].row;
      end
    end
  end

  assign o_col_valid = |col_candidates;
  assign o_act_valid = |act_candidates;

  // ===========================================================================
  // Precharge on conflict
  // ===========================================================================

  logic [NUM_BANKS-1:0] bank_busy;
  logic [NUM_BANKS-1:0] bank_busy_dir;
  logic [NUM_BANKS-1:0] bank_hit_dir;
  logic [NUM_BANKS-1:0] conflict;
  logic [NUM_BANKS-1:0] oldest_conflict;
  logic [NUM_BANKS-1:0] aged_miss;
  logic [NUM_BANKS-1:0] aged_hit;

  always_comb begin
    bank_busy       = '0;
    bank_busy_dir   = '0;
    bank_hit_dir    = '0;
    oldest_conflict = '0;
    aged_miss       = '0;
    aged_hit        = '0;
    for (int i = 0; i < N; i++) begin
      if (valid_r[i]) begin
        bank_busy[entry_r[i].bank] = 1'b1;
      end
      if (valid_r[i] && direction[i]) begin
        bank_busy_dir[entry_r[i].bank] = 1'b1;
      end
      if (valid_r[i] && direction[i] && hit_r[i]) begin
        bank_hit_dir[entry_r[i].bank] = 1'b1;
      end
      if (oldest_onehot[i] && !hit_r[i]) begin
        oldest_conflict[entry_r[i].bank] = 1'b1;
      end
      if (aged[i] && !hit_r[i]) begin
        aged_miss[entry_r[i].bank] = 1'b1;
      end
      if (aged[i] && hit_r[i]) begin
        aged_hit[entry_r[i].bank] = 1'b1;
      end
    end
  end

  // A row with hits in the current direction stays open. Over the cap the
  // oldest request closes its bank whatever else hits there, or the two
  // would wait on each other.
  assign conflict = (cap ? (oldest_conflict | (aged_miss & ~aged_hit)) :
      (bank_busy_dir & ~bank_hit_dir)) & i_bank_open & i_bank_pre_ready;

  assign o_pre_valid = (conflict != '0);
  assign o_pre_bank = lowest_bank(conflict);
  assign o_bank_busy = bank_busy;
  assign o_empty = (valid_r == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_accept_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (occupancy_r < QCOUNT_W'(N)));

  a_alloc_finds_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> alloc_found);

  a_cap_matches_aged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_r == (|aged_r));

  a_occupancy_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r == QCOUNT_W'($countones(
      valid_r
  )));

  a_write_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_count_r == QCOUNT_W'($countones(
      valid_r & is_write
  )));

  a_no_write_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (taken && i_req.write) |=> !taken);

  a_bypass_read_to_empty_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bypass |-> (taken && !i_req.write && o_empty && !i_col_take && new_hit));

  for (genvar i = 0; i < N; i++) begin : g_check
    a_aged_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        aged_r[i] == (valid_r[i] && (age_r[i] == '0)));
  end

  a_take_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_take |-> o_col_valid);

  a_col_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(col_onehot));

  a_act_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(act_onehot));

  a_col_hits_open_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_valid |-> (i_bank_open[o_col_entry.bank] &&
                       (i_open_row[o_col_entry.bank] == o_col_entry.row)));

  a_col_no_older_same_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_valid |-> ((col_onehot & ~free_of_deps) == '0));

  a_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !ready_r);
`endif

endmodule
