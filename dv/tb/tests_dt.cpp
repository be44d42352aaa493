// =============================================================================
// tests_dt.cpp : review cases of the tag cache in DRAM-tag builds
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb/tag_probe.h"
#include "tb/tests_dt.h"

namespace bdz {

namespace {

using namespace tag_cache;

// =============================================================================
// Helpers
// =============================================================================

void inject_tag(Env& env, unsigned slice, bool two_bits) {
  env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4) | (two_bits ? 0x100u : 0u));
}

bool wait_injected(Env& env) {
  const int64_t start = env.cycle();
  while (env.apb_read(reg::ERR_INJ_TAG) & 1)
    if (env.cycle() - start > 5000)
      return env.checker().check(false, "tag injection still armed after 5000 cycles");
  return true;
}

bool every_okay(const AxiTxn& txn) {
  if (txn.rresp.empty()) return false;
  for (uint8_t value : txn.rresp)
    if (value != RESP_OKAY) return false;
  return true;
}

Sector written_data(const AxiTxn& txn) {
  Sector data{};
  for (unsigned beat = 0; beat < 2 && beat < txn.wdata.size(); ++beat)
    std::copy(txn.wdata[beat].begin(), txn.wdata[beat].end(), data.begin() + 32 * beat);
  return data;
}

// Other sets of a line of one slice, reserved sets left out
std::vector<uint32_t> line_sets(const Geometry& geometry, uint32_t line, uint32_t skip) {
  std::vector<uint32_t> sets;
  for (uint32_t line_tag = 0; line_tag < (1u << (geometry.set_w - geometry.line_w)); ++line_tag) {
    const uint32_t set = geometry.set_of(line, line_tag);
    if (set != skip && !geometry.reserved(set)) sets.push_back(set);
  }
  return sets;
}

// =============================================================================
// DT-1: line write-back behind a full write buffer
// =============================================================================

// The line holds a dirty set whose victim waits for its far B, which the far
// model holds. Full-sector writes to the other sets of the line then wait on
// the line fill, each with a hazard entry and a write-buffer slot, until the
// ports stop taking W data. When the B is released the fill writes the old
// block back from its own buffer and every write completes.
int dt1_wb_buffer_full(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  check_home_example(env);
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0, WRITES = 128;
  constexpr uint32_t LINE  = 0x2B;
  constexpr int64_t  HOLD  = 4000;
  const uint32_t old_set = geometry.set_of(LINE, 1);
  const std::vector<uint64_t> owners = set_superblocks(env, SLICE, old_set, 2, 0x100);

  // dirty superblock in way 0, then its victim with the far B held
  perform(env, 0, full_write(env, sector_addr(owners[0], 4), WRITE_ALLOC, ONE_WAY));
  settle(env);
  const LineCounters before = line_counters(env);
  const int64_t counted_from = env.cycle();
  env.far(SLICE).settings().bvalid_rate = 0.0;
  perform(env, 0, full_write(env, sector_addr(owners[1], 4), WRITE_ALLOC, ONE_WAY, 2));
  const bool victim = env.run_until([&] { return env.far(SLICE).open_writes() > 0; }, 5000,
                                    "the victim's far write");
  env.step(200);
  const int64_t hold_start = env.cycle();

  // full-sector writes to every other set of the line, one superblock each
  std::vector<uint64_t> targets;
  for (uint32_t set : line_sets(geometry, LINE, old_set))
    targets.push_back(env.superblock_at(SLICE, set, 0x200 + set));
  std::vector<TxnPtr> writes;
  for (unsigned index = 0; index < WRITES; ++index) {
    const uint64_t sb = targets[index % targets.size()];
    TxnPtr write = full_write(env, sector_addr(sb, unsigned(index / targets.size())), WRITE_ALLOC,
                              0, uint8_t(index % 16));
    env.submit(index % HOST_PORTS, write);
    writes.push_back(write);
  }

  auto taken = [&] {
    unsigned count = 0;
    for (const TxnPtr& write : writes) count += write->last_w_cycle >= 0;
    return count;
  };
  env.step(HOLD - 1000);
  const unsigned taken_early = taken();
  env.step(1000);
  const unsigned taken_late = taken();
  unsigned done_in_hold = 0;
  for (const TxnPtr& write : writes) done_in_hold += write->done;
  const bool still_held = env.far(SLICE).open_writes() > 0;

  env.far(SLICE).settings().bvalid_rate = 1.0;
  const int64_t release = env.cycle();
  const bool all_done = wait_all(env, writes, 200000, "the writes behind the line fill");
  int64_t longest = 0;
  for (const TxnPtr& write : writes)
    if (write->done) longest = std::max(longest, latency(write));
  const int64_t write_back = watch.first(true, false, SLICE, old_set, hold_start);

  std::printf("dt1_wb_buffer_full: %u of %u writes gave their W data while the victim was held, "
              "%u before the last 1000 cycles, longest write %lld cycles, old block written back "
              "%lld cycles after the release\n",
              taken_late, WRITES, taken_early, static_cast<long long>(longest),
              static_cast<long long>(write_back - release));
  env.checker().check(victim && still_held, "the victim's far write was not held open");
  env.checker().check(taken_late < WRITES && taken_late == taken_early,
                      "the ports kept taking W data (%u then %u of %u), so the write buffer was "
                      "never full", taken_early, taken_late, WRITES);
  env.checker().check(done_in_hold == 0, "%u writes completed while the line fill had to wait",
                      done_in_hold);
  env.checker().check(all_done, "writes did not complete after the victim was released");
  env.checker().check(write_back >= release, "the dirty block of set 0x%x was not written back "
                      "after the release (cycle %lld, release %lld)", old_set,
                      static_cast<long long>(write_back), static_cast<long long>(release));

  // the data reads back
  std::vector<TxnPtr> reads;
  for (unsigned index = 0; index < WRITES; ++index) {
    TxnPtr read = sector_read(writes[index]->addr, NO_ALLOC, 0, uint8_t(index % 16));
    env.submit(index % HOST_PORTS, read);
    reads.push_back(read);
  }
  wait_all(env, reads, 100000, "the reads of the written sectors");
  settle(env);
  const LineCounters delta = line_counters(env) - before;
  env.checker().check(delta.wb[SLICE] >= 1, "no line write-back counted");
  check_block_counts(env, watch, delta, counted_from, "dt1_wb_buffer_full");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-2: entry error in a dirty line that replaced a superblock
// =============================================================================

// X is written into way 0 of set A and the line goes home with it. Y then
// replaces X, so the line is dirty and the home block still names X. A
// double flip in Y's entry must not drop the line: it is written back with
// way 0 invalid, so a later read of X misses and returns far data, not the
// data of Y that sits in the way-0 row.
int dt2_entry_error_dirty_line(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0;
  constexpr uint32_t LINE  = 0x51;
  const uint32_t set_a = geometry.set_of(LINE, 2), set_b = geometry.set_of(LINE, 5);
  const std::vector<uint64_t> pair = set_superblocks(env, SLICE, set_a, 2, 0x300);
  const uint64_t other = set_superblocks(env, SLICE, set_b, 1, 0x300)[0];
  const uint64_t x_addr = sector_addr(pair[0], 5), y_addr = sector_addr(pair[1], 5);

  // X dirty in way 0, its line sent home by a lookup of B
  perform(env, 0, full_write(env, x_addr, WRITE_ALLOC, ONE_WAY));
  perform(env, 1, sector_read(sector_addr(other, 0), READ_ALLOC, 0, 3));
  settle(env);
  env.checker().check(watch.count(true, SLICE, set_a) >= 1, "the line of set 0x%x holding X was "
                      "never written back", set_a);

  // Y replaces X, whose dirty sector reaches far memory
  TxnPtr y_write = full_write(env, y_addr, WRITE_ALLOC, ONE_WAY, 4);
  perform(env, 0, y_write);
  settle(env);
  const Sector x_far = env.image().read(x_addr);
  env.checker().check(x_far == env.ref().latest(x_addr), "X's write-back did not reach far "
                      "memory");

  // double flip in Y's entry, taken by a write that sets a new dirty bit
  const uint32_t errors = env.apb_read(reg::ERR_CNT_TAG_UE);
  inject_tag(env, SLICE, true);
  perform(env, 0, full_write(env, sector_addr(pair[1], 6), NO_ALLOC, 0, 5));
  const bool taken = wait_injected(env);
  env.step(100);
  const int64_t injected = env.cycle();

  // the next set of the line sends the line home, with Y's entry dropped
  perform(env, 1, sector_read(sector_addr(other, 1), NO_ALLOC, 0, 6));
  settle(env);
  const int64_t write_back = watch.first(true, false, SLICE, set_a, injected);
  for (unsigned sector : {5u, 6u}) env.ref().lose(sector_addr(pair[1], sector), env.cycle());

  TxnPtr read = sector_read(x_addr, NO_ALLOC, 0, 7);
  perform(env, 2, read);
  const Sector seen = sector_data(*read);
  std::printf("dt2_entry_error_dirty_line: injection taken %d, line written back at %lld, read "
              "of X %s\n", taken, static_cast<long long>(write_back),
              seen == x_far ? "returned far data" : "did not return far data");
  env.checker().check(write_back >= 0, "the dirty line of set 0x%x was dropped, no block write "
                      "after the injection", set_a);
  env.checker().check(every_okay(*read), "the read of X was not OKAY");
  env.checker().check(seen == x_far, "the read of X did not return its far data");
  env.checker().check(seen != written_data(*y_write), "the read of X returned Y's data");
  const uint32_t counted = env.apb_read(reg::ERR_CNT_TAG_UE) - errors;
  env.checker().check(counted == 1, "ERR_CNT_TAG_UE grew by %u, expected 1", counted);
  const uint32_t info = env.apb_read(reg::ERR_LOG_INFO);
  const uint32_t logged_set = env.apb_read(reg::ERR_LOG_SET) & 0xFFFF;
  const uint32_t address = env.apb_read(reg::ERR_LOG_ADDR_LO);
  env.checker().check((info & 1) && ((info >> 4) & 7) == reg::ERR_TAG &&
                          ((info >> 8) & 3) == SLICE && ((info >> 12) & 3) == 0 &&
                          logged_set == set_a && address == 0,
                      "error log 0x%08x set 0x%x address 0x%x, expected a tag error of slice %u "
                      "way 0 set 0x%x at address 0", info, logged_set, address, SLICE, set_a);
  const uint32_t status = env.apb_read(reg::IRQ_STATUS);
  env.checker().check((status & reg::IRQ_TAG_UE) && !(status & IRQ_LINE_LOST),
                      "IRQ_STATUS 0x%02x, expected tag_ue and no line_lost", status);
  env.apb_write(reg::ERR_LOG_INFO, 1);
  env.apb_write(reg::IRQ_STATUS, status);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-3: next-line fetch
// =============================================================================

// A read stream over fresh superblocks at unit stride. The first burst of
// each superblock finds its line either filled by a next-line fetch, seen as
// the block read ahead of its address handshake, or misses it. The first
// group must wait less.
int dt3_next_line_stream(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  fill_bound_setup(env, 100);
  BlockWatch watch(env, geometry);

  constexpr unsigned SUPERBLOCKS = 192, BURSTS = 8, OUTSTANDING = 8;
  constexpr uint64_t FIRST = 0x40000;
  const LineCounters before = line_counters(env);
  const int64_t start = env.cycle();

  std::vector<TxnPtr> reads;
  unsigned next = 0;
  env.on_cycle = [&] {
    HostPort& port = env.host(0);
    while (next < SUPERBLOCKS * BURSTS && port.queued() + port.open_reads() < OUTSTANDING) {
      TxnPtr read = make_read(FIRST * SUPERBLOCK_BYTES + 256ull * next, 7, 5, BURST_INCR,
                              uint8_t(next % 4), READ_ALLOC);
      env.submit(0, read);
      reads.push_back(read);
      ++next;
    }
  };
  env.run_until([&] { return next == SUPERBLOCKS * BURSTS; }, 2000000, "the read stream");
  env.on_cycle = nullptr;
  wait_all(env, reads, 100000, "the read stream");
  settle(env);
  const LineCounters delta = line_counters(env) - before;
  check_block_counts(env, watch, delta, start, "dt3_next_line_stream");

  unsigned fetched = 0, missed = 0, unfilled = 0;
  double fetched_wait = 0, missed_wait = 0;
  for (unsigned index = 0; index < SUPERBLOCKS; ++index) {
    const TxnPtr& first = reads[index * BURSTS];
    const Placement where = place(FIRST + index, geometry.set_w);
    const int64_t block = watch.first(false, false, where.slice, where.set, start);
    if (block < 0) {
      ++unfilled;
    } else if (block < first->addr_cycle) {
      ++fetched;
      fetched_wait += double(latency(first));
    } else {
      ++missed;
      missed_wait += double(latency(first));
    }
  }
  fetched_wait /= std::max(1u, fetched);
  missed_wait /= std::max(1u, missed);
  std::printf("dt3_next_line_stream: %u superblocks, %u lines fetched ahead (first burst %.1f "
              "cycles on average), %u missed (%.1f cycles), SL_LINE_NEXT %u, SL_LINE_MISS %u, "
              "measured by make test\n",
              SUPERBLOCKS, fetched, fetched_wait, missed, missed_wait, delta.all(delta.next),
              delta.all(delta.miss));
  env.checker().check(unfilled == 0, "%u sets of the stream were never read from their home",
                      unfilled);
  env.checker().check(delta.all(delta.next) > 0, "SL_LINE_NEXT stayed at zero");
  env.checker().check(fetched >= SUPERBLOCKS / 4, "only %u of %u lines were fetched ahead of the "
                      "stream", fetched, SUPERBLOCKS);
  env.checker().check(missed > 0 && fetched_wait < missed_wait, "first bursts waited %.1f cycles "
                      "in lines fetched ahead and %.1f in lines they missed", fetched_wait,
                      missed_wait);
  env.clean_and_compare();
  return env.finish();
}

// A pointer chase over four times the stack, one read at a time. The lines
// fetched ahead are never used, so after the warm-up the throttle lets only
// every 16th candidate through, and a slice cannot start more next-line
// fills than one per 16 line misses.
int dt3_next_line_throttle(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  fill_bound_setup(env, 60);
  BlockWatch watch(env, geometry);

  constexpr unsigned WARMUP = 1000, MEASURED = 2000;
  const uint64_t span = 4ull << geometry.set_w << 3;
  const LineCounters before = line_counters(env);
  const int64_t start = env.cycle();
  auto chase = [&](unsigned count) {
    for (unsigned index = 0; index < count; ++index) {
      const uint64_t sb = 0x100000 + env.random()() % span;
      if (!perform(env, index % HOST_PORTS,
                   sector_read(sector_addr(sb, unsigned(env.random()() % 32)), READ_ALLOC, 0,
                               uint8_t(index % 8))))
        return false;
    }
    return true;
  };
  chase(WARMUP);
  const LineCounters warm = line_counters(env);
  chase(MEASURED);
  const LineCounters after = line_counters(env);
  settle(env);
  check_block_counts(env, watch, line_counters(env) - before, start, "dt3_next_line_throttle");

  const LineCounters warmup = warm - before, measured = after - warm;
  env.checker().check(warmup.all(warmup.next) > 0, "no next-line fill during the warm-up, so the "
                      "throttle was not shown to stop them");
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const uint32_t limit = measured.miss[slice] / 16 + 2;
    std::printf("dt3_next_line_throttle slice %u: warm-up %u line misses and %u next-line fills, "
                "then %u line misses and %u next-line fills (at most %u), measured by make test\n",
                slice, warmup.miss[slice], warmup.next[slice], measured.miss[slice],
                measured.next[slice], limit);
    env.checker().check(measured.miss[slice] >= MEASURED / 4, "slice %u: only %u line misses in "
                        "%u random reads", slice, measured.miss[slice], MEASURED);
    env.checker().check(measured.next[slice] <= limit, "slice %u: %u next-line fills after the "
                        "warm-up, above %u for one in 16 of %u line misses", slice,
                        measured.next[slice], limit, measured.miss[slice]);
  }
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-4: two sets on one line
// =============================================================================

// Ports 0 and 1 read resident data of two sets that share a line, as fast as
// they can. A read waits for at most the other set's fill and its own once it
// has joined the line's list. Its lookup is not seen, so the count starts at
// its address handshake and allows one more fill, begun before the lookup.
// It ends at the block RD of the last fill of the read's own set that comes
// before the read's data request, and a later fill of the other set is not
// waited for. Read-only lines are never written back.
int dt4_two_sets_one_line(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);

  constexpr unsigned SLICE = 0, REQUESTS = 1500;
  constexpr uint32_t LINE  = 0x66;
  const std::array<uint32_t, 2> sets = {geometry.set_of(LINE, 3), geometry.set_of(LINE, 9)};
  const std::array<uint64_t, 2> sbs  = {env.superblock_at(SLICE, sets[0], 0x400),
                                        env.superblock_at(SLICE, sets[1], 0x400)};
  make_resident(env, sbs[0], 0);
  make_resident(env, sbs[1], 1);
  settle(env);

  // The allocations left the line dirty. A read of each set in turn sends it
  // home once and leaves it clean, so no write-back belongs to the streams.
  perform(env, 0, sector_read(sector_addr(sbs[0], 0), NO_ALLOC, 0, 1));
  perform(env, 1, sector_read(sector_addr(sbs[1], 0), NO_ALLOC, 0, 1));
  settle(env);

  BlockWatch watch(env, geometry);
  if (!env.checker().check(ChannelProbe::active != nullptr, "no channel probe, so the data "
                           "requests of the reads are not seen"))
    return env.finish();

  // data request of each read, taken in order per sector
  const std::array<Placement, 2> places = {place(sbs[0], env.set_w()),
                                           place(sbs[1], env.set_w())};
  std::array<std::vector<int64_t>, 2> requested;
  std::array<std::array<std::deque<unsigned>, SECTORS_PER_SB>, 2> unmatched;
  auto saved_request = ChannelProbe::active->on_request;
  ChannelProbe::active->on_request = [&](unsigned channel, bool write, unsigned bank,
                                         unsigned row, unsigned col) {
    if (saved_request) saved_request(channel, write, bank, row, col);
    for (unsigned port = 0; port < 2 && !write; ++port) {
      const Placement& where = places[port];
      bool ours = channel == where.channel && col < SECTORS_PER_SB;
      bool in_way = false;
      for (unsigned way = 0; way < WAYS; ++way)
        in_way = in_way || (bank == where.bank(way) && row == where.row(way));
      ours = ours && in_way && !unmatched[port][col].empty();
      if (!ours) continue;
      requested[port][unmatched[port][col].front()] = env.cycle();
      unmatched[port][col].pop_front();
    }
  };

  const LineCounters before = line_counters(env);
  const int64_t start = env.cycle();
  std::array<std::vector<TxnPtr>, 2> reads;
  env.on_cycle = [&] {
    for (unsigned port = 0; port < 2; ++port)
      while (reads[port].size() < REQUESTS && env.host(port).queued() < 4) {
        const unsigned index = unsigned(reads[port].size());
        TxnPtr read = sector_read(sector_addr(sbs[port], index % 32), NO_ALLOC, 0,
                                  uint8_t(index % 16));
        env.submit(port, read);
        reads[port].push_back(read);
        requested[port].push_back(-1);
        unmatched[port][index % 32].push_back(index);
      }
  };
  env.run_until([&] { return reads[0].size() == REQUESTS && reads[1].size() == REQUESTS; },
                2000000, "the two read streams");
  env.on_cycle = nullptr;
  wait_all(env, reads[0], 200000, "the stream of the first set");
  wait_all(env, reads[1], 200000, "the stream of the second set");
  settle(env);
  ChannelProbe::active->on_request = saved_request;
  const LineCounters delta = line_counters(env) - before;
  check_block_counts(env, watch, delta, start, "dt4_two_sets_one_line");

  // fills of the line in order, by block RD request
  std::vector<std::pair<int64_t, unsigned>> fills;
  for (const BlockWatch::Command& command : watch.commands())
    if (command.request && !command.write && command.slice == SLICE &&
        (command.set == sets[0] || command.set == sets[1]))
      fills.emplace_back(command.cycle, command.set == sets[1]);
  env.checker().check(watch.requests_seen() && !fills.empty(), "no block RD request of the "
                      "line was seen");
  unsigned switches = 0;
  for (size_t index = 1; index < fills.size(); ++index)
    switches += fills[index].second != fills[index - 1].second;

  // fills waited for by each read
  std::array<unsigned, 5> spread{};
  unsigned most_fills = 0, lost = 0;
  int64_t  longest    = 0;
  for (unsigned port = 0; port < 2; ++port)
    for (unsigned index = 0; index < REQUESTS; ++index) {
      const TxnPtr& read = reads[port][index];
      const int64_t data = requested[port][index];
      longest = std::max(longest, latency(read));
      if (data < read->addr_cycle) {
        ++lost;
        continue;
      }
      int64_t own = -1;
      for (const auto& fill : fills)
        if (fill.second == port && fill.first <= data) own = fill.first;
      unsigned seen = 0;
      for (const auto& fill : fills)
        seen += fill.first > read->addr_cycle && fill.first <= own;
      ++spread[std::min<unsigned>(seen, 4)];
      most_fills = std::max(most_fills, seen);
    }
  std::printf("dt4_two_sets_one_line: %u reads, %zu line fills (%.3f per read), %u switches, "
              "reads that waited for 0, 1, 2, 3 and 4 or more fills: %u, %u, %u, %u, %u, "
              "longest read %lld cycles, measured by make test\n",
              2 * REQUESTS, fills.size(), double(fills.size()) / (2 * REQUESTS), switches,
              spread[0], spread[1], spread[2], spread[3], spread[4],
              static_cast<long long>(longest));
  env.checker().check(lost == 0, "%u reads had no data request seen after their address "
                      "handshake", lost);
  env.checker().check(switches >= 10, "the line switched sets only %u times", switches);
  env.checker().check(most_fills <= 3, "a read waited for %u fills of its line, at most 3 "
                      "expected", most_fills);
  env.checker().check(watch.count(true, SLICE, sets[0], start) + 
                          watch.count(true, SLICE, sets[1], start) == 0,
                      "a line that served only reads was written back");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-5: host share under a whole-cache clean
// =============================================================================

// Four ports stream reads over resident superblocks of both slices while a
// whole-cache clean walks every set, filling the line of nearly every set
// it visits. Over a window inside the walk each slice must keep 7 host
// lookups in 16 cycles, less four for the entries at the window's edges.
int dt5_clean_under_reads(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);

  constexpr unsigned RESIDENT = 128;
  constexpr int64_t  WARMUP = 1000, WINDOW = 4000;
  std::vector<uint64_t> resident;
  for (unsigned index = 0; index < RESIDENT; ++index) {
    resident.push_back(0xB000 + index);
    make_resident(env, resident.back(), index % HOST_PORTS);
  }
  settle(env);

  std::vector<uint64_t> next(HOST_PORTS, 0);
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      while (env.host(port).queued() < 4) {
        const uint64_t sb = resident[(next[port]++ * 7 + port * 16) % resident.size()];
        env.submit(port, make_read(sb * SUPERBLOCK_BYTES + 512 * (next[port] % 4), 15, 5,
                                   BURST_INCR, uint8_t(port), NO_ALLOC));
      }
  };
  env.step(WARMUP);
  std::array<uint32_t, SLICES> quiet_before{}, quiet_after{};
  for (unsigned slice = 0; slice < SLICES; ++slice)
    quiet_before[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  const int64_t quiet_start = env.cycle();
  env.step(WINDOW);
  for (unsigned slice = 0; slice < SLICES; ++slice)
    quiet_after[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  const int64_t quiet_cycles = env.cycle() - quiet_start;

  const int64_t command = env.maint_start(false, false);
  env.step(WARMUP);
  std::array<uint32_t, SLICES> lookups_before{}, lookups_after{};
  std::array<int64_t, SLICES>  cycle_before{}, cycle_after{};
  const LineCounters lines_before = line_counters(env);
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    cycle_before[slice]   = env.cycle();
    lookups_before[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  }
  env.step(WINDOW);
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    cycle_after[slice]   = env.cycle();
    lookups_after[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  }
  const LineCounters lines = line_counters(env) - lines_before;
  const bool busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
  const bool done = command >= 0 && env.maint_wait(4000000);
  const int64_t walk = env.cycle() - command;
  env.on_cycle = nullptr;

  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const int64_t n       = cycle_after[slice] - cycle_before[slice];
    const int64_t lookups = lookups_after[slice] - lookups_before[slice];
    const int64_t floor   = (7 * n + 15) / 16 - 4;
    std::printf("dt5_clean_under_reads slice %u: %lld host lookups in %lld cycles of the walk "
                "against at least %lld, %.3f per cycle without the clean, %u line fills in the "
                "window, measured by make test\n",
                slice, static_cast<long long>(lookups), static_cast<long long>(n),
                static_cast<long long>(floor),
                double(quiet_after[slice] - quiet_before[slice]) / double(quiet_cycles),
                lines.miss[slice]);
    env.checker().check(lookups >= floor, "slice %u: %lld host lookups in %lld cycles, below "
                        "7/16 less 4 (%lld)", slice, static_cast<long long>(lookups),
                        static_cast<long long>(n), static_cast<long long>(floor));
    env.checker().check(lines.miss[slice] >= uint32_t(n / 64), "slice %u: only %u line fills in "
                        "%lld cycles of the walk", slice, lines.miss[slice],
                        static_cast<long long>(n));
  }
  std::printf("dt5_clean_under_reads: the whole-cache clean took %lld cycles\n",
              static_cast<long long>(walk));
  env.checker().check(busy, "the walk ended inside the measured window");
  env.checker().check(done, "the whole-cache clean did not complete");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-6: initialization time
// =============================================================================

// An invalid block: four entries with good check bits, valid, present and
// dirty clear and the set's line tag, pseudo-LRU bits zero, the rest zero
bool invalid_block(Env& env, const Geometry& geometry, unsigned slice, uint32_t set) {
  const TagHome home = home_of(slice, set, geometry.set_w);
  DramChannel& dram = env.dram(home.channel);
  if (!dram.written(home.bank, home.row, home.column))
    return env.checker().check(false, "home of slice %u set 0x%x never written", slice, set);
  uint64_t words[8];
  for (unsigned beat = 0; beat < 2; ++beat) {
    uint8_t check[DRAM_WORDS];
    dram.peek(home.bank, home.row, home.column, beat, words + 4 * beat, check);
  }
  auto field = [&](unsigned low, unsigned width) {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; ++bit)
      value |= ((words[(low + bit) / 64] >> ((low + bit) % 64)) & 1) << bit;
    return value;
  };
  const unsigned tag_w = geometry.tag_w(), entry_w = 73 + tag_w;
  const unsigned line_tag_w = geometry.set_w - geometry.line_w;
  bool good = true;
  for (unsigned way = 0; way < WAYS; ++way) {
    const unsigned base = 128 * way;
    TagEntry entry;
    entry.dirty   = uint32_t(field(base, 32));
    entry.present = uint32_t(field(base + 32, 32));
    entry.valid   = field(base + 64, 1);
    entry.tag     = uint32_t(field(base + 65, tag_w));
    entry.check   = uint8_t(field(base + 65 + tag_w, 8));
    TagEntry copy = entry;
    const bool clean = TagProbe::correct(copy, tag_w) == TagCheck::CLEAN;
    const bool empty = !entry.valid && entry.present == 0 && entry.dirty == 0;
    const bool tagged = (entry.tag >> (tag_w - line_tag_w)) == geometry.line_tag(set);
    bool zero = true;
    for (unsigned bit = base + entry_w; bit < base + 128; bit += 32)
      zero = zero && field(bit, std::min(32u, base + 128 - bit)) == 0;
    good = good && clean && empty && tagged && zero;
    if (!(clean && empty && tagged && zero))
      env.checker().check(false, "slice %u set 0x%x way %u: block entry tag 0x%x valid %d "
                          "present 0x%x dirty 0x%x check 0x%02x (%s) is no invalid entry of "
                          "line tag 0x%x, or bits above it are set", slice, set, way, entry.tag,
                          entry.valid, entry.present, entry.dirty, entry.check,
                          clean ? "clean" : "bad code", geometry.line_tag(set));
  }
  return good;
}

int dt6_init_time(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  const int64_t estimate = e_ti_cycles(DramTiming{}, geometry.set_w);
  const int64_t bound    = t_ti_cycles(DramTiming{}, geometry.set_w);
  BlockWatch watch(env, geometry);

  // initialization from reset, init polled over APB
  env.reset(8);
  const int64_t release = env.last_reset_release();
  int64_t last_busy = release, first_clear = -1;
  while (env.cycle() - release < 4 * bound) {
    const int64_t asked = env.cycle();
    if (!(env.apb_read(reg::MAINT_STATUS) & reg::MAINT_INIT)) {
      first_clear = asked;
      break;
    }
    last_busy = asked;
  }
  std::printf("dt6_init_time: init last seen set %lld cycles and clear %lld cycles after reset, "
              "E_TI %lld, T_TI %lld, first host READY %lld, measured by make test\n",
              static_cast<long long>(last_busy - release),
              static_cast<long long>(first_clear - release), static_cast<long long>(estimate),
              static_cast<long long>(bound),
              static_cast<long long>(env.first_host_ready() - release));
  env.checker().check(first_clear >= 0, "MAINT_STATUS.init still set %lld cycles after reset",
                      static_cast<long long>(4 * bound));
  env.checker().check(last_busy - release < bound, "MAINT_STATUS.init set %lld cycles after "
                      "reset, T_TI is %lld", static_cast<long long>(last_busy - release),
                      static_cast<long long>(bound));
  env.checker().check(env.first_host_ready() < 0 || env.first_host_ready() > last_busy,
                      "a host READY rose before the initialization ended");

  // every home written exactly once, with an invalid block
  std::map<uint64_t, unsigned> writes;
  for (const BlockWatch::Command& command : watch.commands())
    if (command.write && !command.request && command.cycle >= release)
      ++writes[(uint64_t(command.slice) << 32) | command.set];
  unsigned missing = 0, repeated = 0, bad = 0;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint32_t set = 0; set < geometry.sets(); ++set) {
      const auto found = writes.find((uint64_t(slice) << 32) | set);
      missing += found == writes.end();
      repeated += found != writes.end() && found->second > 1;
      if (bad < 8 && !invalid_block(env, geometry, slice, set)) ++bad;
    }
  std::printf("dt6_init_time: %zu homes written, %u missing, %u written more than once\n",
              writes.size(), missing, repeated);
  env.checker().check(missing == 0 && repeated == 0, "%u homes not written and %u written more "
                      "than once by the initialization", missing, repeated);
  env.checker().check(bad == 0, "%u homes hold no invalid block", bad);

  // the cache works after it
  const uint64_t sb = env.superblock_at(0, 0x123, 0x77);
  perform(env, 0, full_write(env, sector_addr(sb, 3), WRITE_ALLOC));
  perform(env, 1, sector_read(sector_addr(sb, 3), NO_ALLOC, 0, 3));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-7: whole-cache clean right after reset
// =============================================================================

// Every line is invalid after reset, so each walk lookup misses its line and
// the first four of a slice take all of its line entries. The walk must still
// end. The run is stopped as hung when the clean is busy and no block
// command has been seen for STALL cycles.
int dt7_clean_after_reset(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  BlockWatch watch(env, geometry);

  constexpr int64_t STALL = 10000;
  const int64_t limit = 64 * int64_t(geometry.sets());
  unsigned valid_lines = 0;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint32_t line = 0; line < geometry.lines(); ++line)
      valid_lines += env.line_state(slice, line).valid;

  // block reads asked for and not yet installed, per slice
  std::array<std::vector<uint32_t>, SLICES> open;
  std::array<std::vector<uint32_t>, SLICES> first_sets;
  std::array<unsigned, SLICES> before_install{}, most_open{};
  std::array<bool, SLICES> installed{};
  size_t seen = 0;
  int64_t last_block = env.cycle();
  env.on_cycle = [&] {
    const std::vector<BlockWatch::Command>& commands = watch.commands();
    for (; seen < commands.size(); ++seen) {
      const BlockWatch::Command& command = commands[seen];
      last_block = command.cycle;
      if (command.write || !command.request) continue;
      open[command.slice].push_back(command.set);
      before_install[command.slice] += !installed[command.slice];
      if (first_sets[command.slice].size() < 6) first_sets[command.slice].push_back(command.set);
    }
    for (unsigned slice = 0; slice < SLICES; ++slice) {
      std::vector<uint32_t>& list = open[slice];
      const size_t count = list.size();
      most_open[slice] = std::max(most_open[slice], unsigned(count));
      list.erase(std::remove_if(list.begin(), list.end(),
                                [&](uint32_t set) { return env.line_holds(slice, set); }),
                 list.end());
      installed[slice] = installed[slice] || list.size() < count;
    }
  };

  // the clean, polled until done or stalled
  const int64_t command = env.maint_start(false, false);
  bool done = false, stalled = false;
  uint32_t status = 0;
  while (command >= 0 && env.cycle() - command <= limit) {
    status = env.apb_read(reg::MAINT_STATUS);
    if (!(status & reg::MAINT_BUSY) && (status & reg::MAINT_DONE)) {
      done = true;
      break;
    }
    if (env.cycle() - last_block > STALL) {
      stalled = true;
      break;
    }
  }
  env.on_cycle = nullptr;
  const int64_t walk = env.cycle() - command;
  const LineCounters lines = line_counters(env);

  const bool reached = valid_lines == 0 && before_install[0] >= LINE_ENTRIES &&
                       before_install[1] >= LINE_ENTRIES;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    std::printf("dt7_clean_after_reset slice %u: %u block reads asked before the first install, "
                "at most %u open, first sets", slice, before_install[slice], most_open[slice]);
    for (uint32_t set : first_sets[slice]) std::printf(" 0x%x", set);
    std::printf(", SL_LINE_MISS %u, block RD %u\n", lines.miss[slice],
                watch.count(false, int(slice), -1, command));
  }
  std::printf("dt7_clean_after_reset: %u lines valid at the command, case reached %d, clean %s "
              "after %lld cycles\n", valid_lines, reached,
              done ? "done" : stalled ? "stalled" : "still busy", static_cast<long long>(walk));
  env.checker().check(watch.requests_seen(), "the channel probe saw no block request");
  env.checker().check(reached, "the case was not reached: %u lines valid at the command, %u and "
                      "%u block reads before the first install, %u needed per slice",
                      valid_lines, before_install[0], before_install[1], LINE_ENTRIES);
  if (!env.checker().check(done, "the whole-cache clean %s: MAINT_STATUS 0x%x, no block command "
                           "since cycle %lld, %lld cycles after the command", stalled ?
                           "hung" : "did not end", status, static_cast<long long>(last_block),
                           static_cast<long long>(walk)))
    return env.finish();

  // every set's line filled once, and the completion reported
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    env.checker().check(lines.miss[slice] >= geometry.sets(), "slice %u: SL_LINE_MISS %u, every "
                        "one of the %u sets needs a line fill", slice, lines.miss[slice],
                        geometry.sets());
    env.checker().check(watch.count(false, int(slice), -1, command) ==
                            lines.miss[slice] + lines.next[slice],
                        "slice %u: %u block reads against SL_LINE_MISS %u plus SL_LINE_NEXT %u",
                        slice, watch.count(false, int(slice), -1, command), lines.miss[slice],
                        lines.next[slice]);
  }
  const uint32_t irq = env.apb_read(reg::IRQ_STATUS);
  env.checker().check(irq & reg::IRQ_MAINT_DONE, "IRQ_STATUS 0x%02x without maint_done", irq);
  env.apb_write(reg::IRQ_STATUS, irq);

  // This clean is the run's final one: no host data was written to compare.
  env.wait_idle(200000);
  env.compare_tags("after the clean", true);
  return env.finish();
}

// =============================================================================
// DT-8: read hits of a line with an owner
// =============================================================================

// Column reads at one row of one channel, with the channel's hook chained
class ColumnReads {
 public:
  ColumnReads(Env& env, unsigned channel, unsigned bank, unsigned row)
      : env_(env), channel_(channel) {
    saved_ = env_.dram(channel).on_column;
    env_.dram(channel).on_column = [this, bank, row](bool write, unsigned at_bank,
                                                     unsigned at_row, unsigned col) {
      if (saved_) saved_(write, at_bank, at_row, col);
      if (!write && at_bank == bank && at_row == row) reads_.emplace_back(env_.cycle(), col);
    };
  }
  ColumnReads(const ColumnReads&) = delete;
  ColumnReads& operator=(const ColumnReads&) = delete;
  ~ColumnReads() { env_.dram(channel_).on_column = saved_; }

  unsigned count(unsigned col, int64_t from, int64_t to) const {
    unsigned total = 0;
    for (const auto& read : reads_)
      total += read.second == col && read.first >= from && read.first < to;
    return total;
  }

 private:
  Env&                                                    env_;
  unsigned                                                channel_;
  std::vector<std::pair<int64_t, unsigned>>               reads_;
  std::function<void(bool, unsigned, unsigned, unsigned)> saved_;
};

// Set A holds X with every sector present, and W, whose demand fill is held
// at far memory. A read of set B on the line takes a line entry, which waits
// for W's fill. Reads of X's sectors sent meanwhile are line hits of a line
// with an owner: they wait on the line and are performed in the pass of A,
// after B's install and A's refetch. Each sector is read from its row once.
int dt8_owned_line_read_hit(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0, READS = 16, HOLD = 3000;
  constexpr uint32_t LINE  = 0x3A;
  const uint32_t set_a = geometry.set_of(LINE, 5), set_b = geometry.set_of(LINE, 11);
  const std::vector<uint64_t> in_a = set_superblocks(env, SLICE, set_a, 2, 0x900);
  const uint64_t x = in_a[0], w = in_a[1];
  const uint64_t b = env.superblock_at(SLICE, set_b, 0x900);
  const uint64_t slow = sector_addr(w, 0);

  // X resident, and its way
  make_resident(env, x, 0);
  settle(env);
  const Placement where = place(x, geometry.set_w);
  const uint32_t stored = stored_tag_of(set_a, where.tag, geometry.set_w, geometry.line_w);
  const Env::SetTags tags = env.set_tags(SLICE, set_a);
  int way = -1;
  for (unsigned index = 0; index < WAYS; ++index)
    if (tags.entries[index].valid && tags.entries[index].tag == stored &&
        tags.entries[index].present == 0xFFFFFFFFu)
      way = int(index);
  if (!env.checker().check(way >= 0, "X (superblock 0x%llx) is not resident with every sector "
                           "present in set 0x%x", static_cast<unsigned long long>(x), set_a))
    return env.finish();
  ColumnReads column_reads(env, where.channel, where.bank(unsigned(way)), where.row(unsigned(way)));

  // W's fill held, then B's line miss behind it
  env.far(SLICE).read_latency = [slow](uint64_t sector) { return sector == slow ? HOLD : 100u; };
  FarProbe probe(env);
  probe.arm(slow);
  TxnPtr fill = sector_read(slow, READ_ALLOC, 0, 1);
  env.submit(0, fill);
  env.run_until([&] { return probe.seen(); }, 2000, "W's far read");
  TxnPtr miss = sector_read(sector_addr(b, 0), NO_ALLOC, 0, 2);
  const int64_t missed = env.cycle();
  env.submit(1, miss);
  env.run_until([&] { return miss->addr_cycle >= 0; }, 2000, "the address handshake of B's read");
  env.step(40);

  // reads of X while the line has its owner
  const bool held_a = env.line_holds(SLICE, set_a);
  const int64_t sent = env.cycle();
  std::vector<TxnPtr> reads;
  for (unsigned sector = 0; sector < READS; ++sector) {
    TxnPtr read = sector_read(sector_addr(x, sector), NO_ALLOC, 0, uint8_t(sector % 8));
    env.submit(2 + sector % 2, read);
    reads.push_back(read);
  }
  int64_t data_back = -1;
  env.run_until([&] {
    if (data_back < 0 && probe.done()) data_back = env.cycle();
    return data_back >= 0;
  }, 2 * HOLD, "W's far data");
  wait_all(env, reads, 20000, "the reads of X");
  wait_all(env, {fill, miss}, 20000, "W's fill and B's read");
  probe.remove();
  env.far(SLICE).read_latency = nullptr;
  settle(env);
  const int64_t end = env.cycle();

  // reads whose address handshake fell while B's entry waited for W
  const int64_t asked_b = watch.first(false, true, SLICE, set_b, missed);
  const int64_t read_b  = watch.first(false, false, SLICE, set_b, missed);
  const int64_t again_a = read_b < 0 ? -1 : watch.first(false, false, SLICE, set_a, read_b);
  const int64_t waited  = std::min(data_back < 0 ? end : data_back, asked_b < 0 ? end : asked_b);
  unsigned reached = 0, early = 0, not_once = 0;
  for (unsigned sector = 0; sector < READS; ++sector) {
    const TxnPtr& read = reads[sector];
    reached += held_a && read->addr_cycle > miss->addr_cycle + 16 && read->addr_cycle < waited;
    early += column_reads.count(sector, sent, again_a < 0 ? end : again_a);
    not_once += column_reads.count(sector, sent, end) != 1;
  }
  std::printf("dt8_owned_line_read_hit: %u of %u reads of X sent while B's line entry waited "
              "for W (far data back %lld cycles after them), B's block read at %lld and A's "
              "again at %lld, %u column reads of X before A's refetch, %u sectors not read "
              "exactly once\n", reached, READS, static_cast<long long>(data_back - sent),
              static_cast<long long>(read_b - sent), static_cast<long long>(again_a - sent),
              early, not_once);
  for (unsigned sector = 0; sector < READS; ++sector)
    if (column_reads.count(sector, sent, end) != 1)
      std::printf("  sector %u: %u column reads, read done %lld cycles after it was sent\n",
                  sector, column_reads.count(sector, sent, end),
                  static_cast<long long>(reads[sector]->done_cycle - sent));
  env.checker().check(reached > 0, "the case was not reached: no read of X was sent while the "
                      "line had an owner (line held set A: %d)", held_a);
  env.checker().check(read_b >= 0 && again_a > read_b, "B's block read (%lld) and A's refetch "
                      "(%lld) were not both seen", static_cast<long long>(read_b),
                      static_cast<long long>(again_a));
  env.checker().check(early == 0, "%u column reads of X came before A's block was read again, "
                      "so read hits of a line with an owner were performed", early);
  env.checker().check(not_once == 0, "%u of %u sectors of X were not read from DRAM exactly "
                      "once", not_once, READS);
  for (const TxnPtr& read : reads)
    env.checker().check(read->done && every_okay(*read), "read of 0x%llx %s",
                        static_cast<unsigned long long>(read->addr),
                        read->done ? "not OKAY" : "not done");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-9: double error met by a lookup of another set
// =============================================================================

// Set A holds X in one way and Z in another, both dirty, and set B's home
// holds Y. A double flip goes into X's entry, and a read of Y is the first
// lookup of the line after it. The line must be written back with A's line
// tag and X's entry invalid, reported once for set A at address zero (E11),
// and Y and Z must keep their data.
int dt9_double_error_other_set(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0;
  constexpr uint32_t LINE  = 0x6D;
  const uint32_t set_a = geometry.set_of(LINE, 2), set_b = geometry.set_of(LINE, 6);
  const std::vector<uint64_t> in_a = set_superblocks(env, SLICE, set_a, 2, 0xA00);
  const uint64_t x = in_a[0], z = in_a[1];
  const uint64_t y = env.superblock_at(SLICE, set_b, 0xA00);

  // Y dirty and sent home by A's line miss, then X and Z dirty in A
  perform(env, 0, full_write(env, sector_addr(y, 3), WRITE_ALLOC));
  perform(env, 0, full_write(env, sector_addr(x, 4), WRITE_ALLOC, 0, 2));
  perform(env, 0, full_write(env, sector_addr(z, 4), WRITE_ALLOC, 0, 3));
  settle(env);
  auto way_of = [&](const Env::SetTags& tags, uint32_t set, uint64_t sb) {
    const uint32_t stored =
        stored_tag_of(set, place(sb, geometry.set_w).tag, geometry.set_w, geometry.line_w);
    for (unsigned way = 0; way < WAYS; ++way)
      if (tags.entries[way].valid && tags.entries[way].tag == stored) return int(way);
    return -1;
  };
  const Env::SetTags tags_a = env.set_tags(SLICE, set_a);
  const int x_way = way_of(tags_a, set_a, x), z_way = way_of(tags_a, set_a, z);
  const Env::SetTags tags_b = env.set_tags(SLICE, set_b);
  const int y_way = way_of(tags_b, set_b, y);
  if (!env.checker().check(x_way >= 0 && z_way >= 0 && y_way >= 0 &&
                               tags_b.source == Env::TagSource::HOME,
                           "setup: X in way %d and Z in way %d of set 0x%x, Y in way %d of set "
                           "0x%x read from %s", x_way, z_way, set_a, y_way, set_b,
                           Env::tag_source_name(tags_b.source)))
    return env.finish();

  // double flip in X's entry, taken by a write of a new sector of X
  env.apb_write(reg::ERR_LOG_INFO, 1);
  env.apb_write(reg::IRQ_STATUS, 0xFF);
  const uint32_t errors = env.apb_read(reg::ERR_CNT_TAG_UE);
  const int64_t armed = env.cycle();
  inject_tag(env, SLICE, true);
  perform(env, 0, full_write(env, sector_addr(x, 5), NO_ALLOC, 0, 4));
  const bool taken = wait_injected(env);
  env.step(100);
  const int64_t injected = env.cycle();
  const LineState state = env.line_state(SLICE, LINE);
  const bool held_a = env.line_holds(SLICE, set_a);
  bool quiet = true;
  for (const bool write : {false, true})
    for (const uint32_t set : {set_a, set_b})
      quiet = quiet && watch.first(write, true, SLICE, set, armed) < 0;
  const bool reached = taken && state.valid && state.dirty && held_a && quiet;

  // the first lookup of the line after the error is of set B
  TxnPtr y_read = sector_read(sector_addr(y, 3), NO_ALLOC, 0, 5);
  y_read->may_fail = true;
  perform(env, 1, y_read);
  settle(env);
  const int64_t write_back = watch.first(true, false, SLICE, set_a, injected);
  const uint32_t counted   = env.apb_read(reg::ERR_CNT_TAG_UE) - errors;
  const uint32_t info      = env.apb_read(reg::ERR_LOG_INFO);
  const uint32_t log_set   = env.apb_read(reg::ERR_LOG_SET);
  const uint32_t log_low   = env.apb_read(reg::ERR_LOG_ADDR_LO);
  const uint32_t log_high  = env.apb_read(reg::ERR_LOG_ADDR_HI);
  const uint32_t irq       = env.apb_read(reg::IRQ_STATUS);
  for (unsigned sector : {4u, 5u}) env.ref().lose(sector_addr(x, sector), env.cycle());

  // A's block at home: X's entry invalid with A's line tag, Z kept
  TagBlock block;
  std::string why;
  const bool home = env.home_block(SLICE, set_a, &block, &why);
  const TagEntry& x_entry = block.entries[x_way];
  const TagEntry& z_entry = block.entries[z_way];
  TagEntry x_copy = x_entry;
  const bool x_good = home && !x_entry.valid && x_entry.present == 0 && x_entry.dirty == 0 &&
                      TagProbe::correct(x_copy, geometry.tag_w()) == TagCheck::CLEAN &&
                      (x_entry.tag >> (geometry.tag_w() - (geometry.set_w - geometry.line_w))) ==
                          geometry.line_tag(set_a);
  const bool z_good = home && z_entry.valid && ((z_entry.dirty >> 4) & 1) &&
                      z_entry.tag == stored_tag_of(set_a, place(z, geometry.set_w).tag,
                                                   geometry.set_w, geometry.line_w);

  std::printf("dt9_double_error_other_set: case reached %d (line dirty %d, holds A %d), Y's read "
              "%s, A's block written back %lld cycles after the injection, ERR_CNT_TAG_UE +%u, "
              "log 0x%08x set 0x%x address 0x%x_%08x, IRQ_STATUS 0x%02x, home of A: X's entry "
              "%s, Z's entry %s\n", reached, state.dirty, held_a,
              every_okay(*y_read) ? "OKAY" : "not OKAY",
              static_cast<long long>(write_back < 0 ? -1 : write_back - injected), counted, info,
              log_set, log_high, log_low, irq, x_good ? "invalid" : "wrong",
              z_good ? "kept" : "wrong");
  env.checker().check(reached, "the case was not reached: injection taken %d, line valid %d "
                      "dirty %d, holds set A %d, no block request since %d", taken, state.valid,
                      state.dirty, held_a, quiet);
  env.checker().check(every_okay(*y_read), "the read of Y in set B was not OKAY");
  env.checker().check(write_back >= 0, "the dirty line of set 0x%x was not written back", set_a);
  env.checker().check(counted == 1, "ERR_CNT_TAG_UE grew by %u, expected 1", counted);
  env.checker().check((info & 1) && ((info >> 4) & 7) == reg::ERR_TAG &&
                          ((info >> 8) & 3) == SLICE && ((info >> 12) & 3) == unsigned(x_way) &&
                          log_set == set_a && log_low == 0 && log_high == 0,
                      "error log 0x%08x set 0x%x address 0x%x_%08x, expected a tag error of "
                      "slice %u way %d set 0x%x at address 0 (E11)", info, log_set, log_high,
                      log_low, SLICE, x_way, set_a);
  env.checker().check((irq & reg::IRQ_TAG_UE) && !(irq & reg::IRQ_LINE_LOST),
                      "IRQ_STATUS 0x%02x, expected tag_ue and no line_lost", irq);
  env.checker().check(home, "home block of set 0x%x unreadable: %s", set_a, why.c_str());
  env.checker().check(x_good, "X's entry at A's home is valid %d present 0x%x dirty 0x%x tag "
                      "0x%x, expected an invalid entry with line tag 0x%x", x_entry.valid,
                      x_entry.present, x_entry.dirty, x_entry.tag, geometry.line_tag(set_a));
  env.checker().check(z_good, "Z's entry at A's home is valid %d dirty 0x%x tag 0x%x",
                      z_entry.valid, z_entry.dirty, z_entry.tag);
  env.apb_write(reg::ERR_LOG_INFO, 1);
  env.apb_write(reg::IRQ_STATUS, irq);

  // both sets keep their data, and X reads from far memory
  for (const uint64_t addr : {sector_addr(z, 4), sector_addr(y, 3), sector_addr(x, 4)}) {
    TxnPtr read = sector_read(addr, NO_ALLOC, 0, 6);
    read->may_fail = true;
    perform(env, 2, read);
    env.checker().check(every_okay(*read), "read of 0x%llx after the error not OKAY",
                        static_cast<unsigned long long>(addr));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-9: double error in a clean line
// =============================================================================

// A home sector as the DRAM model holds it, check bits included
struct HomeSector {
  uint64_t data[TAG_BLOCK_WORDS]  = {};
  uint8_t  check[TAG_BLOCK_WORDS] = {};

  bool operator==(const HomeSector& other) const {
    return std::equal(data, data + TAG_BLOCK_WORDS, other.data) &&
           std::equal(check, check + TAG_BLOCK_WORDS, other.check);
  }
  unsigned uncorrectable() const {
    unsigned words = 0;
    for (unsigned word = 0; word < TAG_BLOCK_WORDS; ++word)
      if (near_word_uncorrectable(data[word], check[word])) words |= 1u << word;
    return words;
  }
};

HomeSector home_sector(Env& env, unsigned slice, uint32_t set) {
  const TagHome home = env.home(slice, set);
  HomeSector    sector;
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat)
    env.dram(home.channel).peek(home.bank, home.row, home.column, beat,
                                sector.data + DRAM_WORDS * beat, sector.check + DRAM_WORDS * beat);
  return sector;
}

struct ErrorCounts {
  uint32_t tag_ce = 0, tag_ue = 0, near_ce = 0, near_ue = 0;

  bool operator==(const ErrorCounts& other) const {
    return tag_ce == other.tag_ce && tag_ue == other.tag_ue && near_ce == other.near_ce &&
           near_ue == other.near_ue;
  }
};

ErrorCounts error_counts(Env& env) {
  return ErrorCounts{env.apb_read(reg::ERR_CNT_TAG_CE), env.apb_read(reg::ERR_CNT_TAG_UE),
                     env.apb_read(reg::ERR_CNT_NEAR_CE), env.apb_read(reg::ERR_CNT_NEAR_UE)};
}

bool every_slverr(const AxiTxn& txn) {
  if (txn.rresp.empty()) return false;
  for (uint8_t value : txn.rresp)
    if (value != RESP_SLVERR) return false;
  return true;
}

// Set A holds X in way 0 and Z in way 1, both dirty, and set B holds Y. A
// double near injection hits word 0 of A's block, which holds X's dirty and
// present fields, as a read of Y sends the line home. A read of the
// superblock before X then fetches A's block ahead of a stream (section
// 5.11), so the line holds A clean with X's entry in error (E9) and no lookup
// of A has read it. A read of Y is the next lookup of the line. It must drop
// the line without a write-back or a report and leave A's home as it was.
// The next lookup of A fetches the block again and meets the error as E2, so
// X's read gets SLVERR and X's dirty data is lost, while Y and Z keep theirs.
int dt9_double_error_clean_line(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0;
  constexpr uint32_t LINE  = 0x5B;
  const uint32_t set_a = geometry.set_of(LINE, 3), set_b = geometry.set_of(LINE, 9);
  const std::vector<uint64_t> in_a = set_superblocks(env, SLICE, set_a, 2, 0xB00);
  const uint64_t x = in_a[0], z = in_a[1];
  const uint64_t y = env.superblock_at(SLICE, set_b, 0xB00);
  const uint64_t pair_before = (x >> 1) - 1;
  const uint64_t before_x    = (pair_before << 1) | (SLICE ^ parity64(pair_before));
  const uint32_t set_before  = place(before_x, geometry.set_w).set;
  if (!env.checker().check(place(before_x, geometry.set_w).slice == SLICE &&
                               next_superblock_in_slice(before_x) == x &&
                               env.next_line_set(before_x) == set_a &&
                               geometry.line_of(set_before) != LINE,
                           "setup: superblock 0x%llx before X (0x%llx) is in set 0x%x, and its "
                           "next-line set is 0x%x, not 0x%x",
                           static_cast<unsigned long long>(before_x),
                           static_cast<unsigned long long>(x), set_before,
                           env.next_line_set(before_x), set_a))
    return env.finish();

  // Y dirty in B, then X and Z dirty in A, which sends B home
  const TxnPtr y_write = full_write(env, sector_addr(y, 3), WRITE_ALLOC, 0, 1);
  perform(env, 0, y_write);
  const TxnPtr x_write = full_write(env, sector_addr(x, 4), WRITE_ALLOC, 0, 2);
  perform(env, 0, x_write);
  const TxnPtr z_write = full_write(env, sector_addr(z, 4), WRITE_ALLOC, 0, 3);
  perform(env, 0, z_write);
  settle(env);
  auto way_of = [&](const Env::SetTags& tags, uint32_t set, uint64_t sb) {
    const uint32_t stored =
        stored_tag_of(set, place(sb, geometry.set_w).tag, geometry.set_w, geometry.line_w);
    for (unsigned way = 0; way < WAYS; ++way)
      if (tags.entries[way].valid && tags.entries[way].tag == stored) return int(way);
    return -1;
  };
  const Env::SetTags tags_a = env.set_tags(SLICE, set_a);
  const int x_way = way_of(tags_a, set_a, x), z_way = way_of(tags_a, set_a, z);
  if (!env.checker().check(x_way == 0 && z_way > 0 && tags_a.source == Env::TagSource::LINE &&
                               env.line_state(SLICE, LINE).dirty,
                           "setup: X in way %d and Z in way %d of set 0x%x read from%s, where "
                           "the injection reaches only way 0 of a dirty line", x_way, z_way,
                           set_a, Env::tag_source_name(tags_a.source)))
    return env.finish();

  // E9 installs of A's block, counted as the line comes to hold A with X's
  // entry in error
  unsigned bad_installs = 0;
  bool     bad_held     = false;
  env.on_cycle = [&] {
    bool bad = false;
    if (env.line_holds(SLICE, set_a)) {
      TagEntry entry = env.set_tags(SLICE, set_a).entries[0];
      bad = TagProbe::correct(entry, geometry.tag_w()) == TagCheck::UNCORRECTABLE;
    }
    bad_installs += bad && !bad_held;
    bad_held = bad;
  };

  // A's block goes home with a double flip in word 0
  const TagHome home_a = env.home(SLICE, set_a);
  env.apb_write(reg::ERR_INJ_NEAR, 1u | (home_a.channel << 4) | 0x100u);
  const int64_t armed = env.cycle();
  perform(env, 1, sector_read(sector_addr(y, 3), NO_ALLOC, 0, 4));
  settle(env);
  const bool     taken     = !(env.apb_read(reg::ERR_INJ_NEAR) & 1);
  const int64_t  sent_home = watch.first(true, false, SLICE, set_a, armed);
  const HomeSector bad_home = home_sector(env, SLICE, set_a);

  // A's block fetched ahead of the read of the superblock before X
  env.apb_write(reg::ERR_LOG_INFO, 1);
  env.apb_write(reg::IRQ_STATUS, 0xFF);
  const ErrorCounts  counts_before = error_counts(env);
  const LineCounters lines_before  = line_counters(env);
  const bool         before_missed = !env.line_holds(SLICE, set_before);
  const int64_t      fetch_from    = env.cycle();
  perform(env, 2, sector_read(sector_addr(before_x, 0), NO_ALLOC, 0, 5));
  settle(env);
  const LineState    fetched    = env.line_state(SLICE, LINE);
  const bool         fetched_a  = watch.first(false, false, SLICE, set_a, fetch_from) >= 0;
  const LineCounters lines_next = line_counters(env) - lines_before;
  const bool compared_line = env.compare_tags("with X's entry fetched in error", false);
  const bool reached = taken && sent_home >= 0 && bad_home.uncorrectable() == 1 &&
                       before_missed && fetched_a && lines_next.next[SLICE] >= 1 &&
                       fetched.valid && fetched.next && !fetched.dirty && bad_held &&
                       bad_installs == 1;

  // the next lookup of the line is of set B
  const int64_t drop_from = env.cycle();
  TxnPtr y_read = sector_read(sector_addr(y, 3), NO_ALLOC, 0, 6);
  y_read->may_fail = true;
  perform(env, 1, y_read);
  settle(env);
  const unsigned     a_written = watch.count(true, int(SLICE), set_a, drop_from);
  const LineCounters lines_drop = line_counters(env) - lines_before;
  const bool         holds_b    = env.line_holds(SLICE, set_b);
  const bool         home_kept  = home_sector(env, SLICE, set_a) == bad_home;
  const ErrorCounts  counts_drop = error_counts(env);
  const uint32_t     info_drop   = env.apb_read(reg::ERR_LOG_INFO);
  const uint32_t     irq_drop    = env.apb_read(reg::IRQ_STATUS);
  const uint32_t     reported    = reg::IRQ_TAG_UE | reg::IRQ_NEAR_UE | reg::IRQ_CE | IRQ_LINE_LOST;
  const bool compared_home = env.compare_tags("with A's home holding the bad word", false);

  // the next lookup of A meets X's entry
  TxnPtr x_read = sector_read(sector_addr(x, 4), NO_ALLOC, 0, 7);
  x_read->may_fail = true;
  perform(env, 2, x_read);
  settle(env);
  env.ref().lose(sector_addr(x, 4), env.cycle());
  const ErrorCounts counts_e2 = error_counts(env);
  const uint32_t    info      = env.apb_read(reg::ERR_LOG_INFO);
  const uint32_t    log_set   = env.apb_read(reg::ERR_LOG_SET);
  const uint32_t    log_low   = env.apb_read(reg::ERR_LOG_ADDR_LO);
  const uint32_t    log_high  = env.apb_read(reg::ERR_LOG_ADDR_HI);
  const uint32_t    irq       = env.apb_read(reg::IRQ_STATUS);
  const uint64_t    x_addr    = sector_addr(x, 4);

  std::printf("dt9_double_error_clean_line: case reached %d (near injection taken %d, A's block "
              "home %lld cycles after arming with uncorrectable words 0x%02x, line fetched "
              "ahead valid %d next %d dirty %d), installs of A with X's entry in error %u, "
              "Y's read %s, A's block written %u times and home %s, SL_LINE_WB +%u, counts "
              "tag %u/%u near %u/%u, log 0x%08x, IRQ_STATUS 0x%02x, tag compares with the "
              "entry in the line %s and in the home %s\n",
              reached, taken, static_cast<long long>(sent_home < 0 ? -1 : sent_home - armed),
              bad_home.uncorrectable(), fetched.valid, fetched.next, fetched.dirty, bad_installs,
              every_okay(*y_read) ? "OKAY" : "not OKAY", a_written,
              home_kept ? "kept" : "changed", lines_drop.wb[SLICE], counts_drop.tag_ce,
              counts_drop.tag_ue, counts_drop.near_ce, counts_drop.near_ue, info_drop, irq_drop,
              compared_line ? "pass" : "fail", compared_home ? "pass" : "fail");
  std::printf("dt9_double_error_clean_line: X's read %s, ERR_CNT_TAG_UE +%u, log 0x%08x set "
              "0x%x address 0x%x_%08x, IRQ_STATUS 0x%02x\n",
              every_slverr(*x_read) ? "SLVERR" : "not SLVERR",
              counts_e2.tag_ue - counts_before.tag_ue, info, log_set, log_high, log_low, irq);

  // the clean line was dropped with nothing reported (E9)
  env.checker().check(reached, "the case was not reached: injection taken %d, A's block home "
                      "at %lld with uncorrectable words 0x%02x, the read before X missed its "
                      "line %d, A's block read %d, %u next-line fills, line valid %d next %d "
                      "dirty %d, %u installs with X's entry in error", taken,
                      static_cast<long long>(sent_home), bad_home.uncorrectable(), before_missed,
                      fetched_a, lines_next.next[SLICE], fetched.valid, fetched.next,
                      fetched.dirty, bad_installs);
  env.checker().check(every_okay(*y_read) && sector_data(*y_read) == written_data(*y_write),
                      "the read of Y in set B was %s", every_okay(*y_read) ? "OKAY with other "
                      "data than Y's write" : "not OKAY");
  env.checker().check(holds_b, "the line does not hold set B after Y's read");
  env.checker().check(a_written == 0 && lines_drop.wb[SLICE] == 0, "the clean line holding A "
                      "was written back: %u block writes of A, SL_LINE_WB +%u", a_written,
                      lines_drop.wb[SLICE]);
  env.checker().check(home_kept, "A's home no longer holds the block as it was installed");
  env.checker().check(counts_drop == counts_before, "error counts changed before any lookup of "
                      "A: tag %u/%u near %u/%u, before %u/%u and %u/%u", counts_drop.tag_ce,
                      counts_drop.tag_ue, counts_drop.near_ce, counts_drop.near_ue,
                      counts_before.tag_ce, counts_before.tag_ue, counts_before.near_ce,
                      counts_before.near_ue);
  env.checker().check(!(info_drop & 1) && !(irq_drop & reported), "an error was reported before "
                      "any lookup of A: log 0x%08x, IRQ_STATUS 0x%02x", info_drop, irq_drop);

  // the first lookup of A handles X's entry as E2
  env.checker().check(bad_installs == 2, "%u installs of A with X's entry in error, expected 2",
                      bad_installs);
  env.checker().check(every_slverr(*x_read), "the read of X that met its entry was not SLVERR");
  env.checker().check(counts_e2.tag_ue == counts_before.tag_ue + 1 &&
                          counts_e2.tag_ce == counts_before.tag_ce &&
                          counts_e2.near_ue == counts_before.near_ue &&
                          counts_e2.near_ce == counts_before.near_ce,
                      "error counts tag %u/%u near %u/%u, expected one more tag UE than %u/%u "
                      "and %u/%u", counts_e2.tag_ce, counts_e2.tag_ue, counts_e2.near_ce,
                      counts_e2.near_ue, counts_before.tag_ce, counts_before.tag_ue,
                      counts_before.near_ce, counts_before.near_ue);
  env.checker().check(info == (1u | (reg::ERR_TAG << 4) | (SLICE << 8)) && log_set == set_a &&
                          log_low == uint32_t(x_addr) && log_high == uint32_t(x_addr >> 32),
                      "error log 0x%08x set 0x%x address 0x%x_%08x, expected a tag error of "
                      "slice %u way 0 set 0x%x at 0x%llx (E2)", info, log_set, log_high,
                      log_low, SLICE, set_a, static_cast<unsigned long long>(x_addr));
  env.checker().check((irq & reported) == reg::IRQ_TAG_UE, "IRQ_STATUS 0x%02x, expected tag_ue "
                      "alone of the error bits", irq);
  env.apb_write(reg::ERR_LOG_INFO, 1);
  env.apb_write(reg::IRQ_STATUS, irq);
  env.on_cycle = nullptr;

  // Z and Y keep their data, X reads from far memory, and A's block goes
  // home clean with X's way invalid
  const std::vector<std::pair<uint64_t, Sector>> expected = {
      {sector_addr(z, 4), written_data(*z_write)},
      {x_addr, env.ref().latest(x_addr)},
      {sector_addr(y, 3), written_data(*y_write)}};
  for (const auto& [addr, data] : expected) {
    TxnPtr read = sector_read(addr, NO_ALLOC, 0, 8);
    read->may_fail = true;
    perform(env, 3, read);
    env.checker().check(every_okay(*read) && sector_data(*read) == data, "read of 0x%llx after "
                        "the error %s", static_cast<unsigned long long>(addr),
                        every_okay(*read) ? "returned other data" : "not OKAY");
  }
  settle(env);
  TagBlock    block;
  std::string why;
  const bool home = env.home_block(SLICE, set_a, &block, &why);
  const TagEntry& x_entry = block.entries[0];
  const TagEntry& z_entry = block.entries[z_way];
  env.checker().check(home && !x_entry.valid && !x_entry.present && !x_entry.dirty &&
                          z_entry.valid && ((z_entry.dirty >> 4) & 1),
                      "A's home after the error: %s, X's way valid %d present 0x%x dirty 0x%x, "
                      "Z's way valid %d dirty 0x%x", home ? "readable" : why.c_str(),
                      x_entry.valid, x_entry.present, x_entry.dirty, z_entry.valid,
                      z_entry.dirty);
  env.checker().check(error_counts(env).tag_ue == counts_e2.tag_ue, "ERR_CNT_TAG_UE grew again "
                      "after the error was handled");
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dt_review_tests() {
  static const std::vector<TestEntry> list = {
      {"dt1_wb_buffer_full", dt1_wb_buffer_full},
      {"dt2_entry_error_dirty_line", dt2_entry_error_dirty_line},
      {"dt3_next_line_stream", dt3_next_line_stream},
      {"dt3_next_line_throttle", dt3_next_line_throttle},
      {"dt4_two_sets_one_line", dt4_two_sets_one_line},
      {"dt5_clean_under_reads", dt5_clean_under_reads},
      {"dt6_init_time", dt6_init_time},
      {"dt7_clean_after_reset", dt7_clean_after_reset},
      {"dt8_owned_line_read_hit", dt8_owned_line_read_hit},
      {"dt9_double_error_other_set", dt9_double_error_other_set},
      {"dt9_double_error_clean_line", dt9_double_error_clean_line},
  };
  return list;
}

}  // namespace bdz
