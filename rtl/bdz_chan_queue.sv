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

    // row commands issued this cycle, PREA as PRE to every bank
    input logic [NUM_BANKS-1:0] i_act_banks,
    input logic [NUM_BANKS-1:0] i_pre_banks,
    input logic [    ROW_W-1:0] i_act_row,
    input logic                 i_col_take,

    // candidates
    output logic                        o_col_valid,
    output chan_entry_t                 o_col_entry,
    output logic                        o_col_write,
    output logic        [NUM_BANKS-1:0] o_col_banks,
    output logic                        o_act_valid,
    output logic        [NUM_BANKS-1:0] o_act_banks,
    output logic        [   BANK_W-1:0] o_act_bank,
    output logic        [    ROW_W-1:0] o_act_row,
    output logic                        o_pre_valid,
    output logic        [   BANK_W-1:0] o_pre_bank,
    output logic        [NUM_BANKS-1:0] o_bank_busy,
    output logic                        o_row_wanted,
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
  logic        [       N-1:0] hit_now;
  chan_entry_t                entry_r         [N];
  logic        [       N-1:0] older_r         [N];
  logic        [       N-1:0] older_nxt       [N];
  logic        [       N-1:0] dep_r           [N];
  logic        [       N-1:0] dep_nxt         [N];
  logic        [       N-1:0] nodep_r;
  logic        [       N-1:0] nodep_nxt;
  logic        [   AGE_W-1:0] age_r           [N];
  logic        [   AGE_W-1:0] age_nxt         [N];

  logic                       taken;
  logic                       accept;
  logic        [       N-1:0] alloc_onehot;
  logic                       alloc_found;
  logic        [       N-1:0] free_entries;
  chan_entry_t                new_entry;
  logic                       new_hit;
  logic        [       N-1:0] column_match;
  logic        [       N-1:0] same_column;
  logic        [       N-1:0] retire;

  // ===========================================================================
  // Admission
  // ===========================================================================

  // exactly one entry set
  function automatic logic only_one(input logic [N-1:0] entries);
    return (entries != '0) && ((entries & (entries - N'(1))) == '0);
  endfunction

  // lowest set bit, with the entries below each one found by doubling shifts
  // rather than a carry chain
  function automatic logic [N-1:0] lowest_onehot(input logic [N-1:0] entries);
    logic [N-1:0] below;
    below = entries << 1;
    for (int shift = 1; shift < N; shift = 2 * shift) begin
      below = below | (below << shift);
    end
    return entries & ~below;
  endfunction

  assign taken        = i_req_valid && ready_r;
  assign accept       = taken && !i_bypass;
  assign o_req_ready  = ready_r;

  assign free_entries = ~valid_r;
  assign alloc_onehot = lowest_onehot(free_entries);
  assign alloc_found  = (free_entries != '0);

  // The new request is compared with the bank state before this cycle's
  // command, which is then applied to it like to any other entry.
  // every bank's row is compared at once and the bank only selects
  logic [NUM_BANKS-1:0] row_match;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_match[b] = i_bank_open[b] && (i_open_row[b] == i_req.row);
    end
  end

  assign new_hit   = row_match[i_req.bank];
  assign o_new_hit = new_hit;

  always_comb begin
    new_entry            = '0;
    new_entry.write      = i_req.write;
    new_entry.bank       = i_req.bank;
    new_entry.row        = i_req.row;
    new_entry.col        = i_req.col;
    new_entry.wmask      = i_req.wmask;
    new_entry.hz_valid   = i_req.write && i_req.hz_valid;
    new_entry.wslot      = i_req.wslot;
    new_entry.rtag       = i_req.rtag;
    new_entry.slot       = i_alloc_slot;
    new_entry.opened     = new_hit;
    new_entry.lookup_hit = i_req.lookup_hit;
  end

  // Same column as the new request
  always_comb begin
    for (int i = 0; i < N; i++) begin
      column_match[i] = valid_r[i] &&
          (entry_r[i].bank == i_req.bank) &&
          (entry_r[i].row == i_req.row) &&
          (entry_r[i].col == i_req.col);
      same_column[i] = column_match[i] && !retire[i];
    end
  end

  // ===========================================================================
  // Occupancy and write drain
  // ===========================================================================

  logic                col_is_write;
  logic                write_taken;
  logic [QCOUNT_W-1:0] occupancy_kept;
  logic [QCOUNT_W-1:0] occupancy_added;
  logic                room_kept;
  logic                room_added;

  // The bypass decision comes late from the input, so both counts are formed
  // ahead of it and it only selects. A bypassed request is a read, so the
  // write count does not wait for it.
  assign col_is_write    = i_col_take && o_col_entry.write;
  assign write_taken     = taken && i_req.write;
  assign occupancy_kept  = i_col_take ? occupancy_r - QCOUNT_W'(1) : occupancy_r;
  assign occupancy_added = i_col_take ? occupancy_r : occupancy_r + QCOUNT_W'(1);
  assign room_kept       = (occupancy_kept < QCOUNT_W'(N));
  assign room_added      = (occupancy_added < QCOUNT_W'(N));

  always_comb begin
    occupancy_nxt   = accept ? occupancy_added : occupancy_kept;

    write_count_nxt = write_count_r;
    if (write_taken && !col_is_write) begin
      write_count_nxt = write_count_r + QCOUNT_W'(1);
    end else if (!write_taken && col_is_write) begin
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
      ready_r       <= i_init_done && (accept ? room_added : room_kept) && !write_taken;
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

  // Row commands reach the hit bits a cycle late, from flops, so the hit
  // bits do not wait for the pick. In that cycle a closed bank's requests
  // still read as hits, which nothing uses, since a closed bank takes no
  // column command and no conflict PRE. An opened bank's requests still read
  // as misses. No column command can reach the bank then unless tRCD is one
  // cycle, and its conflict PRE is held off for the cycle, so the bank's
  // requests are served as if the hits were current, at most a cycle later.
  // The hit bit of a free entry is never read.
  logic [NUM_BANKS-1:0] act_banks_r;
  logic [NUM_BANKS-1:0] pre_banks_r;
  logic [    ROW_W-1:0] act_row_r;
  logic [NUM_BANKS-1:0] bank_hot_r  [N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_banks_r <= '0;
      pre_banks_r <= '0;
      act_row_r   <= '0;
    end else begin
      act_banks_r <= i_act_banks;
      pre_banks_r <= i_pre_banks;
      act_row_r   <= i_act_row;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic is_new;
      logic is_slot;
      logic hit;

      // The free entry takes the payload, hit bit, order, dependencies and
      // age on every handshake, so that the bypass decision, which comes
      // late from the input, only reaches the valid bits. None of these is
      // read for an entry that stays free.
      is_new       = accept && alloc_onehot[i];
      is_slot      = taken && alloc_onehot[i];
      valid_nxt[i] = (valid_r[i] && !retire[i]) || is_new;

      // Row commands of the last cycle. The new request's hit already
      // counts them, since it is taken from the bank state.
      hit          = hit_r[i];
      if ((act_banks_r & bank_hot_r[i]) != '0) begin
        hit = (act_row_r == entry_r[i].row);
      end else if ((pre_banks_r & bank_hot_r[i]) != '0) begin
        hit = 1'b0;
      end
      hit_now[i] = hit;
      hit_nxt[i] = is_slot ? new_hit : hit;

      // age order, dependencies and age counter
      // An entry is freed of its dependencies when it had none or when its
      // only one retires now. The column take then comes in last.
      if (is_slot) begin
        older_nxt[i] = valid_r & ~retire;
        dep_nxt[i] = same_column;
        nodep_nxt[i] = (column_match == '0) ||
            (i_col_take && only_one(column_match) && ((column_match & col_onehot) != '0));
        age_nxt[i] = i_age_cap;
      end else begin
        older_nxt[i] = older_r[i] & ~(taken ? alloc_onehot : '0);
        dep_nxt[i] = dep_r[i] & ~retire;
        nodep_nxt[i] = nodep_r[i] ||
            (i_col_take && only_one(dep_r[i]) && ((dep_r[i] & col_onehot) != '0));
        age_nxt[i] = (age_r[i] != '0) ? age_r[i] - AGE_W'(1) : '0;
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
  // at the end, which keeps the late handshake off the wide OR. An entry
  // that retires drops out only when it is the one entry near the cap, so
  // the column take comes in last.
  logic [N-1:0] aged_soon;
  logic         aged_stay;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      aged_soon[i] = valid_r[i] && (age_r[i] <= AGE_W'(1));
    end
  end

  assign aged_stay = (aged_soon != '0) && !(i_col_take && only_one(
      aged_soon
  ) && ((aged_soon & col_onehot) != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aged_r <= '0;
      cap_r  <= 1'b0;
    end else begin
      aged_r <= aged_nxt;
      cap_r  <= aged_stay || (accept && (i_age_cap == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      hit_r   <= '0;
      nodep_r <= '1;
      for (int i = 0; i < N; i++) begin
        older_r[i] <= '0;
        dep_r[i]   <= '0;
        age_r[i]   <= '0;
      end
    end else begin
      valid_r <= valid_nxt;
      hit_r   <= hit_nxt;
      nodep_r <= nodep_nxt;
      for (int i = 0; i < N; i++) begin
        older_r[i] <= older_nxt[i];
        dep_r[i]   <= dep_nxt[i];
        age_r[i]   <= age_nxt[i];
      end
    end
  end

  // Some request needs an ACT, counting the one taken this cycle. The row
  // commands of this cycle are not seen, which only errs towards an ACT
  // still wanted, except after a PRE of a row that has hits. A conflict PRE
  // leaves a request that wants its row anyway, and the requests of a bank
  // with a forced PRE wait for its refresh. An idle PRE never closes the row
  // of a request taken in its cycle.
  logic row_wanted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wanted_r <= 1'b0;
    end else begin
      row_wanted_r <= (|(valid_r & ~hit_now)) ||
          (taken && !new_hit);
    end
  end

  assign o_row_wanted = row_wanted_r;

  // Payload, not reset. The bank is also kept one-hot, so the bank state
  // reaches each entry through an AND-OR rather than a decoder on the
  // entry's bank bits, which would load them with every bank's compare.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (taken && alloc_onehot[i]) begin
        entry_r[i]    <= new_entry;
        bank_hot_r[i] <= NUM_BANKS'(1) << i_req.bank;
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
  logic         cap;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_of_deps[i] = nodep_r[i];
      is_write[i] = entry_r[i].write;
      col_ready[i] = (i_bank_col_ready & bank_hot_r[i]) != '0;
      act_ready[i] = (i_bank_act_ready & bank_hot_r[i]) != '0;
    end
  end

  // Writes go first above the high watermark, or when no read can go. The
  // choice is made a cycle ahead from the entries that stay and the new one,
  // as if no column command went this cycle. After a column command it is
  // then a cycle stale, while tCCD keeps the next column command out, so only
  // that cycle's ACT and PRE choices see the older direction. Each entry keeps
  // its own copy of the outcome, which spares the pick a broadcast.
  logic         read_free_nxt;
  logic         write_free_nxt;
  logic         new_free;
  logic         write_mode_nxt;
  logic         write_mode_r;
  logic [N-1:0] direction_r;

  assign new_free       = taken && (column_match == '0);
  assign read_free_nxt  = (|(valid_r & ~is_write & free_of_deps)) || (new_free && !i_req.write);
  assign write_free_nxt = (|(valid_r & is_write & free_of_deps)) || (new_free && i_req.write);
  assign write_mode_nxt = write_free_nxt && (drain_nxt || !read_free_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_mode_r <= 1'b0;
      direction_r  <= '1;
    end else begin
      write_mode_r <= write_mode_nxt;
      for (int i = 0; i < N; i++) begin
        direction_r[i] <= write_mode_nxt == ((taken && alloc_onehot[i]) ? i_req.write :
            entry_r[i].write);
      end
    end
  end

  assign cap       = cap_r;
  assign aged      = aged_r;
  assign direction = direction_r;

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
  logic [N-1:0] act_onehot;

  assign oldest_onehot = oldest_of(valid_r, older_r);

  // Every column candidate has the same direction, the oldest request's
  // over the cap and the write mode's otherwise, so the read and write
  // windows are applied once to the candidates as a whole.
  logic type_write;
  logic type_ready;

  assign type_write  = cap ? ((oldest_onehot & is_write) != '0) : write_mode_r;
  assign type_ready  = type_write ? i_wr_ready : i_rd_ready;
  assign o_col_write = type_write;

  // Over the age cap only the oldest request gets a column command, while
  // rows are opened for every request over the cap, oldest first. Both
  // choices are made and the cap selects last, which keeps its wide fan-out
  // off the start of the pick.
  logic [N-1:0] col_normal;
  logic [N-1:0] col_capped;
  logic [N-1:0] act_normal;
  logic [N-1:0] act_capped;
  logic         col_any;

  assign col_normal = valid_r & hit_r & free_of_deps & direction & col_ready;
  assign col_capped = oldest_onehot & hit_r & col_ready;
  assign act_normal = valid_r & direction & act_ready;
  assign act_capped = aged & act_ready;

  assign col_any    = cap ? (col_capped != '0) : (col_normal != '0);
  assign col_onehot = cap ? col_capped : oldest_of(col_normal, older_r);
  assign act_onehot = cap ? oldest_of(act_capped, older_r) : oldest_of(act_normal, older_r);

  // Banks also leave one-hot, so the timers need no decode after the pick
  always_comb begin
    o_col_entry = '0;
    o_col_banks = '0;
    o_act_banks = '0;
    o_act_bank  = '0;
    o_act_row   = '0;
    for (int i = 0; i < N; i++) begin
      if (col_onehot[i]) begin
        o_col_entry = o_col_entry | entry_r[i];
        o_col_banks = o_col_banks | bank_hot_r[i];
      end
      if (act_onehot[i]) begin
        o_act_banks = o_act_banks | bank_hot_r[i];
        o_act_bank  = o_act_bank | entry_r[i].bank;
        o_act_row   = o_act_row | entry_r[i].row;
      end
    end
  end

  assign o_col_valid = type_ready && col_any;
  assign o_act_valid = cap ? (act_capped != '0) : (act_normal != '0);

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
        bank_busy = bank_busy | bank_hot_r[i];
      end
      if (valid_r[i] && direction[i]) begin
        bank_busy_dir = bank_busy_dir | bank_hot_r[i];
      end
      if (valid_r[i] && direction[i] && hit_r[i]) begin
        bank_hit_dir = bank_hit_dir | bank_hot_r[i];
      end
      if (oldest_onehot[i] && !hit_r[i]) begin
        oldest_conflict = oldest_conflict | bank_hot_r[i];
      end
      if (aged[i] && !hit_r[i]) begin
        aged_miss = aged_miss | bank_hot_r[i];
      end
      if (aged[i] && hit_r[i]) begin
        aged_hit = aged_hit | bank_hot_r[i];
      end
    end
  end

  // A row with hits in the current direction stays open. Over the cap the
  // oldest request closes its bank whatever else hits there, or the two
  // would wait on each other.
  assign conflict = (cap ? (oldest_conflict | (aged_miss & ~aged_hit)) :
      (bank_busy_dir & ~bank_hit_dir)) & i_bank_open & i_bank_pre_ready & ~act_banks_r;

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

  for (genvar i = 0; i < N; i++) begin : g_bank_check
    a_bank_hot_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] |-> (bank_hot_r[i] == (NUM_BANKS'(1) << entry_r[i].bank)));
  end

  a_col_hits_open_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_valid |-> (i_bank_open[o_col_entry.bank] &&
                       (i_open_row[o_col_entry.bank] == o_col_entry.row)));

  a_col_no_older_same_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_valid |-> ((col_onehot & ~free_of_deps) == '0));

  // direction as the entries give it now, exact unless a column command went
  logic col_take_r;
  logic any_read_free;
  logic any_write_free;

  assign any_read_free  = |(valid_r & ~is_write & free_of_deps);
  assign any_write_free = |(valid_r & is_write & free_of_deps);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_take_r <= 1'b0;
    end else begin
      col_take_r <= i_col_take;
    end
  end

  a_direction_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !col_take_r |-> (((direction ^ ((any_write_free && (drain_r || !any_read_free)) ? is_write :
                                      ~is_write)) & valid_r) == '0));

  for (genvar i = 0; i < N; i++) begin : g_dep_check
    a_nodep_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) nodep_r[i] == (dep_r[i] == '0));
  end

  logic [N-1:0] col_candidates;
  assign col_candidates = cap ? col_capped : col_normal;

  a_col_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (col_candidates & (type_write ? ~is_write : is_write)) == '0);

  a_col_banks_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_banks == ((col_candidates != '0) ? (NUM_BANKS'(1) << o_col_entry.bank) : '0));

  a_act_banks_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_act_banks == (o_act_valid ? (NUM_BANKS'(1) << o_act_bank) : '0));

  for (genvar i = 0; i < N; i++) begin : g_hit_check
    a_hit_is_open_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[i] && !act_banks_r[entry_r[i].bank] && !pre_banks_r[entry_r[i].bank]) |->
        (hit_r[i] == (i_bank_open[entry_r[i].bank] &&
                      (i_open_row[entry_r[i].bank] == entry_r[i].row))));

    a_hit_late_is_miss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (valid_r[i] && act_banks_r[entry_r[i].bank]) |-> !hit_r[i]);
  end

  a_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !ready_r);
`endif

endmodule
