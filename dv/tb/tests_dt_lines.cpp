// =============================================================================
// tests_dt_lines.cpp : line fills, owners, maintenance and reset of the tag cache
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "tb/tests_dt.h"

namespace bdz {

namespace {

using namespace tag_cache;

// =============================================================================
// Helpers
// =============================================================================

// Far reads seen at their AR handshake, with the port hooks chained
class FarReads {
 public:
  explicit FarReads(Env& env) : env_(env) {
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      saved_[port] = env_.far(port).on_read;
      env_.far(port).on_read = [this, port](uint64_t sector) {
        if (saved_[port]) saved_[port](sector);
        seen_.emplace_back(env_.cycle(), sector);
      };
    }
  }
  FarReads(const FarReads&) = delete;
  FarReads& operator=(const FarReads&) = delete;
  ~FarReads() {
    for (unsigned port = 0; port < FAR_PORTS; ++port) env_.far(port).on_read = saved_[port];
  }

  unsigned count(uint64_t sector, int64_t from = 0) const {
    unsigned total = 0;
    for (const auto& read : seen_) total += read.first >= from && read.second == sector;
    return total;
  }
  const std::vector<std::pair<int64_t, uint64_t>>& seen() const { return seen_; }

 private:
  Env&                                      env_;
  std::vector<std::pair<int64_t, uint64_t>> seen_;
  std::function<void(uint64_t)>             saved_[FAR_PORTS];
};

bool far_idle(Env& env) { return env.far(0).idle() && env.far(1).idle(); }

void hold_far_b(Env& env, unsigned port, bool hold) {
  env.far(port).settings().bvalid_rate = hold ? 0.0 : 1.0;
}

// A superblock of a set whose next superblock in the slice falls in none of
// the given lines, so that the next-line fetch of its miss leaves them alone
uint64_t quiet_superblock(Env& env, const Geometry& geometry, unsigned slice, uint32_t set,
                          uint32_t tag, const std::set<uint32_t>& lines) {
  for (;; ++tag) {
    const uint64_t sb = env.superblock_at(slice, set, tag);
    const uint32_t next = place(next_superblock_in_slice(sb), geometry.set_w).set;
    if (!lines.count(geometry.line_of(next))) return sb;
  }
}

// =============================================================================
// Line counters against a model of the lines
// =============================================================================

// One access at a time, each done before the next, so the lines follow the
// rules of the tag cache without any overlap. A line miss starts a fill whose
// replay is a line hit. A line miss, and the first line hit on a line fetched
// ahead, start a next-line fetch of the following superblock of the slice
// unless its line already holds that set or is the line being filled. An entry change makes the line dirty, and a line replaced dirty is
// written back. The throttle stays open, because far fewer than 13 fetched
// lines are replaced unused.
class LineModel {
 public:
  explicit LineModel(const Geometry& geometry) : geometry_(geometry) {
    for (auto& slice : lines_) slice.assign(geometry.lines(), Line());
  }

  // whether an entry changes follows from the model's own record of the superblock
  void access(uint64_t sb, unsigned sector, bool write, bool allocate) {
    const Placement where = place(sb, geometry_.set_w);
    Line& line = lines_[where.slice][geometry_.line_of(where.set)];
    if (line.valid && line.set == where.set) {
      ++expected.hit[where.slice];
      if (line.next) {
        line.next = false;
        ++used;
        fetch_next(sb, where);
      }
    } else {
      ++expected.miss[where.slice];
      replace(where.slice, line, where.set, false);
      ++expected.hit[where.slice];
      fetch_next(sb, where);
    }

    Resident& state = resident_[sb];
    bool changed = false;
    if (!state.valid && allocate) {
      state.valid = true;
      changed = true;
    }
    if (state.valid) {
      const uint32_t bit = 1u << sector;
      changed = changed || !(state.present & bit) || (write && !(state.dirty & bit));
      state.present |= bit;
      if (write) state.dirty |= bit;
    }
    if (changed) line.dirty = true;
  }

  LineCounters expected;
  unsigned     used   = 0;
  unsigned     wasted = 0;

 private:
  struct Line {
    bool     valid = false;
    bool     dirty = false;
    bool     next  = false;
    uint32_t set   = 0;
  };
  struct Resident {
    bool     valid   = false;
    uint32_t present = 0;
    uint32_t dirty   = 0;
  };

  void replace(unsigned slice, Line& line, uint32_t set, bool next) {
    if (line.valid && line.dirty) ++expected.wb[slice];
    if (line.valid && line.next) ++wasted;
    line = Line{true, false, next, set};
  }

  void fetch_next(uint64_t sb, const Placement& where) {
    const uint32_t set = place(next_superblock_in_slice(sb), geometry_.set_w).set;
    if (geometry_.line_of(set) == geometry_.line_of(where.set)) return;
    Line& line = lines_[where.slice][geometry_.line_of(set)];
    if (line.valid && line.set == set) return;
    ++expected.next[where.slice];
    replace(where.slice, line, set, true);
  }

  const Geometry&                           geometry_;
  std::array<std::vector<Line>, SLICES>     lines_;
  std::map<uint64_t, Resident>              resident_;
};

// A fixed pattern over two lines of slice 0 and one of slice 1: misses into
// clean and dirty lines, hits that change an entry and hits that do not,
// a bypass, and the next lines that the misses fetch, two of them used
int dt_line_hit_miss(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);
  LineModel model(geometry);

  const uint64_t a = env.superblock_at(0, geometry.set_of(0x31, 1), 0x500);
  const uint64_t b = env.superblock_at(0, geometry.set_of(0x31, 6), 0x500);
  const uint64_t c = env.superblock_at(0, geometry.set_of(0x92, 3), 0x500);
  const uint64_t d = env.superblock_at(1, geometry.set_of(0x31, 2), 0x500);
  const uint64_t e = next_superblock_in_slice(a), f = next_superblock_in_slice(e);
  struct Step {
    uint64_t sb;
    unsigned sector;
    bool     write;
    bool     allocate;
  };
  const std::vector<Step> steps = {
      {a, 0, false, true},  {e, 0, false, true},  {f, 3, true, true},  {a, 0, false, true},
      {a, 1, false, true},  {b, 0, false, true},  {a, 0, false, true}, {a, 1, false, false},
      {b, 0, false, true},  {a, 0, false, false},
      {a, 2, true, true},   {c, 0, false, false}, {b, 0, false, true}, {a, 2, false, false},
      {d, 4, true, true},   {c, 0, false, false}, {d, 4, false, false}, {b, 5, true, true},
      {b, 5, true, true},   {a, 2, false, false}, {d, 4, true, true},  {c, 7, false, false},
  };

  const LineCounters before = line_counters(env);
  const int64_t start = env.cycle();
  for (size_t index = 0; index < steps.size(); ++index) {
    const Step& step = steps[index];
    const uint64_t addr = sector_addr(step.sb, step.sector);
    const uint8_t  hint = step.allocate ? (step.write ? WRITE_ALLOC : READ_ALLOC) : NO_ALLOC;
    perform(env, index % HOST_PORTS,
            step.write ? full_write(env, addr, hint, 0, uint8_t(index % 8))
                       : sector_read(addr, hint, 0, uint8_t(index % 8)));
    settle(env, 200);
    model.access(step.sb, step.sector, step.write, step.allocate);
  }
  const LineCounters delta = line_counters(env) - before;
  check_block_counts(env, watch, delta, start, "dt_line_hit_miss");

  for (unsigned slice = 0; slice < SLICES; ++slice) {
    std::printf("dt_line_hit_miss slice %u: expected hit %u miss %u wb %u next %u\n", slice,
                model.expected.hit[slice], model.expected.miss[slice], model.expected.wb[slice],
                model.expected.next[slice]);
    env.checker().check(delta.hit[slice] == model.expected.hit[slice] &&
                            delta.miss[slice] == model.expected.miss[slice] &&
                            delta.wb[slice] == model.expected.wb[slice] &&
                            delta.next[slice] == model.expected.next[slice],
                        "slice %u: SL_LINE_HIT %u MISS %u WB %u NEXT %u, the model expects %u %u "
                        "%u %u", slice, delta.hit[slice], delta.miss[slice], delta.wb[slice],
                        delta.next[slice], model.expected.hit[slice], model.expected.miss[slice],
                        model.expected.wb[slice], model.expected.next[slice]);
  }
  env.checker().check(model.expected.all(model.expected.wb) >= 3 && model.used >= 2,
                      "the pattern reached %u write-backs and %u used next lines",
                      model.expected.all(model.expected.wb), model.used);
  env.checker().check(model.wasted < 13, "the model lost track of the throttle");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Write-back and fetch of one block
// =============================================================================

// Set A's line is dirty with a new superblock X. A read hit in set B sends
// A's block home, and a read of X joins the wait list a few cycles later, so
// the entry fills A again as soon as B's pass ends and B's clean line is
// dropped. The block read must return the block just written: X hits and no
// far read of it is made. Reads from ports 2 and 3 keep A's home channel busy
// so the write-back may still be queued when the read comes.
int dt_dirty_line_refetch(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);
  FarReads   far(env);

  constexpr unsigned SLICE = 0, ROUNDS = 12;
  std::map<unsigned, std::vector<uint64_t>> busy;
  unsigned chosen = 0;
  for (uint64_t sb = 0x7000; chosen < 4 * CHANNELS; ++sb) {
    const Placement where = place(sb, geometry.set_w);
    if (geometry.line_of(where.set) < 0x40 || busy[where.channel].size() == 4) continue;
    busy[where.channel].push_back(sb);
    ++chosen;
  }
  for (const auto& entry : busy)
    for (uint64_t sb : entry.second) make_resident(env, sb, entry.first);
  settle(env);

  const LineCounters before = line_counters(env);
  const int64_t start = env.cycle();
  unsigned refetched = 0, queued_behind = 0;
  for (unsigned round = 0; round < ROUNDS; ++round) {
    const uint32_t line  = 0x08 + 3 * round;
    const uint32_t set_a = geometry.set_of(line, 1), set_b = geometry.set_of(line, 4);
    const uint64_t x = env.superblock_at(SLICE, set_a, 0x600 + round);
    const uint64_t y = env.superblock_at(SLICE, set_b, 0x600 + round);
    perform(env, 0, sector_read(sector_addr(y, 0), READ_ALLOC, 0, 1));
    perform(env, 0, full_write(env, sector_addr(x, 3), WRITE_ALLOC, 0, 2));
    settle(env, 100);

    const unsigned channel = home_of(SLICE, set_a, geometry.set_w).channel;
    unsigned next = 0;
    env.on_cycle = [&] {
      for (unsigned port = 2; port < HOST_PORTS; ++port)
        while (env.host(port).queued() < 4) {
          const uint64_t sb = busy[channel][next++ % busy[channel].size()];
          env.submit(port, make_read(sb * SUPERBLOCK_BYTES + 64 * (next % 32), 1, 5,
                                     BURST_INCR, uint8_t(port), NO_ALLOC));
        }
    };
    env.step(50);
    const int64_t marked = env.cycle();
    TxnPtr hit = sector_read(sector_addr(y, 0), NO_ALLOC, 0, 3);
    TxnPtr again = sector_read(sector_addr(x, 3), NO_ALLOC, 0, 4);
    env.submit(0, hit);
    env.step(round % 6);
    env.submit(1, again);
    wait_all(env, {hit, again}, 20000, "the read hit and the read of the written-back set");
    env.on_cycle = nullptr;
    settle(env, 100);

    const int64_t written = watch.first(true, false, SLICE, set_a, marked);
    const int64_t asked   = watch.first(false, true, SLICE, set_a, marked);
    const int64_t read    = watch.first(false, false, SLICE, set_a, marked);
    const bool    ordered = written >= 0 && read > written;
    refetched += ordered && read - written < 400;
    queued_behind += ordered && asked >= 0 && asked < written;
    std::printf("round %u: set 0x%x written back at %lld, read asked at %lld and issued at %lld\n",
                round, set_a, static_cast<long long>(written - marked),
                static_cast<long long>(asked - marked), static_cast<long long>(read - marked));
    env.checker().check(ordered, "round %u: block of set 0x%x written at %lld and read at %lld",
                        round, set_a, static_cast<long long>(written),
                        static_cast<long long>(read));
    env.checker().check(far.count(sector_addr(x, 3), marked) == 0, "round %u: X was read from far "
                        "memory, so the refetched block lost its write-back", round);
  }
  settle(env);
  check_block_counts(env, watch, line_counters(env) - before, start, "dt_dirty_line_refetch");
  std::printf("dt_dirty_line_refetch: %u of %u blocks read again within 400 cycles of their "
              "write-back, %u of them asked for while the write-back was queued\n", refetched,
              ROUNDS, queued_behind);
  env.checker().check(refetched >= ROUNDS / 2, "only %u blocks were read again at once",
                      refetched);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Fills behind owners of the old set
// =============================================================================

// A demand fill in set A takes 3,000 cycles at far memory. A lookup of set B
// on the same line must wait until that owner is done, so the line's
// write-back and B's block read come after the fill's data has returned.
int dt_fill_waits_old_fill(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);

  constexpr unsigned SLICE = 0;
  constexpr uint32_t LINE  = 0x44;
  const uint32_t set_a = geometry.set_of(LINE, 2), set_b = geometry.set_of(LINE, 7);
  const uint64_t x = env.superblock_at(SLICE, set_a, 0x700);
  const uint64_t y = env.superblock_at(SLICE, set_b, 0x700);
  const uint64_t slow = sector_addr(x, 5);
  BlockWatch watch(env, geometry);
  perform(env, 0, sector_read(sector_addr(x, 0), READ_ALLOC, ONE_WAY, 1));
  settle(env);

  env.far(SLICE).read_latency = [slow](uint64_t sector) { return sector == slow ? 3000u : 100u; };
  FarProbe probe(env);
  probe.arm(slow);
  TxnPtr fill = sector_read(slow, READ_ALLOC, ONE_WAY, 2);
  env.submit(0, fill);
  env.run_until([&] { return probe.seen(); }, 2000, "the slow far read");
  const int64_t asked = env.cycle();
  TxnPtr other = sector_read(sector_addr(y, 0), READ_ALLOC, 0, 3);
  env.submit(1, other);
  int64_t data_back = -1;
  env.run_until([&] {
    if (data_back < 0 && probe.done()) data_back = env.cycle();
    return other->done;
  }, 20000, "the read of the other set");
  probe.remove();
  env.far(SLICE).read_latency = nullptr;
  wait_all(env, {fill}, 20000, "the slow fill");
  settle(env);

  const int64_t written_back = watch.first(true, false, SLICE, set_a, asked);
  const int64_t read_b       = watch.first(false, false, SLICE, set_b, asked);
  std::printf("dt_fill_waits_old_fill: far data back %lld cycles after B's read, A's block "
              "written back at %lld, B's block read at %lld, B's read done at %lld\n",
              static_cast<long long>(data_back - asked),
              static_cast<long long>(written_back - asked),
              static_cast<long long>(read_b - asked),
              static_cast<long long>(other->done_cycle - asked));
  env.checker().check(data_back > asked, "the slow fill was not outstanding when set B was "
                      "looked up");
  env.checker().check(written_back > data_back, "the dirty block of set 0x%x went home at %lld, "
                      "before the fill's data came back at %lld", set_a,
                      static_cast<long long>(written_back), static_cast<long long>(data_back));
  env.checker().check(read_b > data_back, "the block of set 0x%x was read at %lld, before the "
                      "fill's data came back at %lld", set_b, static_cast<long long>(read_b),
                      static_cast<long long>(data_back));
  env.clean_and_compare();
  return env.finish();
}

// Set A has a victim whose write-back awaits its B and a clean-invalidated
// superblock whose write-back does too. A lookup of set B on the line waits
// for both owners, and its block read follows the release of the B channel.
int dt_victim_clean_owners(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0;
  constexpr uint32_t LINE  = 0x5C;
  constexpr int64_t  HOLD  = 3000;
  const uint32_t set_a = geometry.set_of(LINE, 3), set_b = geometry.set_of(LINE, 8);
  const std::vector<uint64_t> sbs = set_superblocks(env, SLICE, set_a, 3, 0x800);
  const uint64_t victim = sbs[0], cleaned = sbs[1], newer = sbs[2];
  const uint64_t other  = env.superblock_at(SLICE, set_b, 0x800);

  perform(env, 0, full_write(env, sector_addr(victim, 1), WRITE_ALLOC, ONE_WAY));
  perform(env, 0, full_write(env, sector_addr(cleaned, 1), WRITE_ALLOC, 0, 2));
  settle(env);

  hold_far_b(env, SLICE, true);
  perform(env, 0, full_write(env, sector_addr(newer, 1), WRITE_ALLOC, ONE_WAY, 3));
  env.maint_range(cleaned, cleaned);
  const int64_t command = env.maint_start(true, true);
  env.run_until([&] { return env.far(SLICE).open_writes() >= 2; }, 5000,
                "the write-backs of the victim and of the clean");
  const unsigned held = unsigned(env.far(SLICE).open_writes());
  const int64_t asked = env.cycle();
  TxnPtr read = sector_read(sector_addr(other, 0), READ_ALLOC, 0, 4);
  env.submit(1, read);
  env.step(HOLD);
  const bool waited = !read->done;
  const bool busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
  const int64_t early = watch.first(false, false, SLICE, set_b, asked);

  hold_far_b(env, SLICE, false);
  const int64_t release = env.cycle();
  wait_all(env, {read}, 20000, "the read behind the two owners");
  env.maint_wait(100000);
  settle(env);
  const int64_t read_b = watch.first(false, false, SLICE, set_b, asked);
  std::printf("dt_victim_clean_owners: %u far writes held, B's block read %lld cycles after the "
              "release, the read done %lld cycles after it\n", held,
              static_cast<long long>(read_b - release),
              static_cast<long long>(read->done_cycle - release));
  env.checker().check(held >= 2 && busy, "the victim and the clean were not both outstanding "
                      "(%u far writes open, clean busy %d)", held, busy);
  env.checker().check(waited && early < 0, "set B was filled while set A had owners");
  env.checker().check(read_b >= release, "B's block was not read after the release");
  env.clean_covers(command, [&](uint64_t sector) { return superblock_of(sector) == cleaned; });
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Tracker full of data misses
// =============================================================================

// Sixty-four demand fills of resident superblocks, each in a line of its own,
// wait 4,000 cycles at far memory, so the data entries fill up to the
// admission margin. Twelve reads of present sectors in sets whose lines hold
// other sets are sent once half of the fills are out. Their fills use the
// four line entries and must all be done, and the reads answered, before the
// first demand fill returns.
int dt_tracker_full_data_misses(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);

  constexpr unsigned SLICE = 0, MISSES = 64, LINE_READS = 12;
  constexpr unsigned SLOW = 4000;

  // Admission stops only once fewer than 10 data entries are free
  // (specification 10.1), so with more misses waiting the slice takes the
  // 51st demand fill, and the lookups admitted by then may take all 60.
  constexpr unsigned FREE_MARGIN = 10;
  constexpr unsigned MARGIN_OPEN = DATA_ENTRIES - FREE_MARGIN + 1;
  std::set<uint32_t> lines;
  for (uint32_t line = 0; line < MISSES; ++line) lines.insert(line);
  for (uint32_t line = 0x80; line < 0x80 + LINE_READS; ++line) lines.insert(line);

  std::vector<uint64_t> data, present, displace;
  for (uint32_t line = 0; line < MISSES; ++line)
    data.push_back(quiet_superblock(env, geometry, SLICE, geometry.set_of(line, 0), 0x900, lines));
  for (uint32_t index = 0; index < LINE_READS; ++index) {
    present.push_back(quiet_superblock(env, geometry, SLICE, geometry.set_of(0x80 + index, 1),
                                       0x900, lines));
    displace.push_back(quiet_superblock(env, geometry, SLICE, geometry.set_of(0x80 + index, 2),
                                        0x900, lines));
  }
  for (size_t index = 0; index < present.size(); ++index) {
    perform(env, index % 2, sector_read(sector_addr(present[index], 0), READ_ALLOC, 0, 1));
    perform(env, index % 2, sector_read(sector_addr(displace[index], 0), READ_ALLOC, 0, 2));
  }
  for (size_t index = 0; index < data.size(); ++index)
    perform(env, index % 2, sector_read(sector_addr(data[index], 0), READ_ALLOC, 0, 3));
  settle(env);

  BlockWatch watch(env, geometry);
  FarReads   far(env);
  std::set<uint64_t> slow;
  for (uint64_t sb : data) slow.insert(sector_addr(sb, 7));
  env.far(SLICE).read_latency = [&slow](uint64_t sector) {
    return slow.count(sector) ? SLOW : 100u;
  };
  const int64_t start = env.cycle();
  std::vector<TxnPtr> misses, reads;
  for (size_t index = 0; index < data.size(); ++index) {
    misses.push_back(sector_read(sector_addr(data[index], 7), READ_ALLOC, 0, uint8_t(index % 32)));
    env.submit(index % 2, misses.back());
  }

  // The reads are admitted before the margin closes the slice, and their
  // waits for line entries hold places, so the later fills come at the margin
  auto slow_sent = [&] {
    return std::count_if(far.seen().begin(), far.seen().end(),
                         [&](const auto& seen) { return slow.count(seen.second) > 0; });
  };
  env.run_until([&] { return slow_sent() >= MISSES / 2; }, SLOW / 2,
                "half of the demand fills at far memory");
  for (size_t index = 0; index < present.size(); ++index) {
    reads.push_back(sector_read(sector_addr(present[index], 0), NO_ALLOC, 0, uint8_t(index)));
    env.submit(2 + index % 2, reads.back());
    if (index == 3) env.step(8);
  }
  wait_all(env, reads, SLOW, "the reads of sets whose lines missed");
  const int64_t answered = env.cycle();
  unsigned returned = 0;
  for (const TxnPtr& miss : misses) returned += miss->done;
  wait_all(env, misses, 40000, "the demand fills");
  env.far(SLICE).read_latency = nullptr;
  settle(env);

  // slow far reads open at each block read of the line-missing sets
  std::vector<int64_t> slow_ars;
  for (const auto& seen : far.seen())
    if (slow.count(seen.second)) slow_ars.push_back(seen.first);
  unsigned most_open = 0, fills = 0;
  for (const BlockWatch::Command& command : watch.commands()) {
    if (command.request || command.write || command.slice != SLICE ||
        geometry.line_of(command.set) < 0x80 || geometry.line_of(command.set) >= 0x80 + LINE_READS)
      continue;
    ++fills;
    unsigned open = 0;
    for (int64_t ar : slow_ars) open += ar <= command.cycle;
    most_open = std::max(most_open, open);
  }
  const size_t first_wave = std::count_if(slow_ars.begin(), slow_ars.end(),
                                          [&](int64_t ar) { return ar < start + SLOW; });
  std::printf("dt_tracker_full_data_misses: %zu demand fills sent before the first returned, "
              "%u line fills of the line-missing sets with up to %u demand fills open, reads answered "
              "%lld cycles after the start, measured by make test\n", first_wave, fills,
              most_open, static_cast<long long>(answered - start));
  env.checker().check(first_wave >= MARGIN_OPEN && first_wave <= DATA_ENTRIES,
                      "%zu demand fills went to far memory at once, the admission margin "
                      "allows %u to %u", first_wave, MARGIN_OPEN, DATA_ENTRIES);
  env.checker().check(fills >= LINE_READS, "only %u line fills of the %u line-missing sets",
                      fills, LINE_READS);
  env.checker().check(most_open >= MARGIN_OPEN, "no line fill happened with the data entries "
                      "at the admission margin (%u demand fills open at most, %u needed)",
                      most_open, MARGIN_OPEN);
  env.checker().check(returned == 0, "%u demand fills returned before the reads were answered",
                      returned);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Reserved sets
// =============================================================================

// Partition 1 may allocate only into way 3. In a reserved set that is no way
// at all, so its misses are served without allocation, while the same
// partition allocates in an ordinary set. Partition 0 fills only three ways
// of a reserved set, so its fourth superblock evicts.
int dt_reserved_set_way3(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::WAY_MASK0, 0xFFFFFF8F), "WAY_MASK0 write refused");
  FarReads far(env);

  constexpr unsigned SLICE = 0;
  constexpr uint8_t  WAY3  = 1;
  const uint32_t reserved = (31u << (geometry.set_w - 5)) | 0x15;
  const uint32_t ordinary = 0x15;
  env.checker().check(geometry.reserved(reserved) && !geometry.reserved(ordinary),
                      "set 0x%x is not reserved", reserved);
  const std::vector<uint64_t> inside = set_superblocks(env, SLICE, reserved, 5, 0xA00);
  const uint64_t outside = env.superblock_at(SLICE, ordinary, 0xA00);

  auto sample = [&](uint16_t offset) { return env.slice_counter(SLICE, offset); };
  uint32_t allocs = sample(reg::SL_ALLOC), far_writes = sample(reg::SL_FAR_WR);
  const uint64_t bypassed = sector_addr(inside[0], 0);
  for (unsigned pass = 0; pass < 2; ++pass)
    perform(env, pass, sector_read(bypassed, READ_ALLOC, WAY3, uint8_t(1 + pass)));
  perform(env, 0, full_write(env, sector_addr(inside[0], 1), WRITE_ALLOC, WAY3, 3));
  settle(env);
  env.checker().check(sample(reg::SL_ALLOC) == allocs, "partition 1 allocated in reserved set "
                      "0x%x", reserved);
  env.checker().check(far.count(bypassed) == 2, "%u far reads for two reads that cannot "
                      "allocate, expected 2", far.count(bypassed));
  env.checker().check(sample(reg::SL_FAR_WR) == far_writes + 1, "the write was not sent around");

  allocs = sample(reg::SL_ALLOC);
  const uint64_t kept = sector_addr(outside, 0);
  for (unsigned pass = 0; pass < 2; ++pass)
    perform(env, pass, sector_read(kept, READ_ALLOC, WAY3, uint8_t(4 + pass)));
  settle(env);
  env.checker().check(sample(reg::SL_ALLOC) == allocs + 1 && far.count(kept) == 1,
                      "partition 1 did not allocate way 3 of ordinary set 0x%x", ordinary);

  allocs = sample(reg::SL_ALLOC);
  const uint32_t evictions = sample(reg::SL_EVICT);
  for (unsigned index = 1; index < 5; ++index) {
    perform(env, index % 2, full_write(env, sector_addr(inside[index], 2), WRITE_ALLOC, 0, 6));
    settle(env, 100);
  }
  const uint32_t allocated = sample(reg::SL_ALLOC) - allocs;
  const uint32_t evicted   = sample(reg::SL_EVICT) - evictions;
  std::printf("dt_reserved_set_way3: four superblocks into reserved set 0x%x, %u allocations and "
              "%u evictions\n", reserved, allocated, evicted);
  env.checker().check(allocated == 4 && evicted == 1, "four allocations in a three-way set gave "
                      "%u allocations and %u evictions, expected 4 and 1", allocated, evicted);
  for (unsigned index = 0; index < 5; ++index)
    for (unsigned sector = 0; sector < 3; ++sector)
      perform(env, 2, sector_read(sector_addr(inside[index], sector), NO_ALLOC, 0, 7));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Way power and maintenance over the whole stack
// =============================================================================

bool way_power(Env& env, unsigned target, int64_t limit) {
  if (!env.checker().check(env.apb_write(reg::WAY_PWR_CMD, target), "WAY_PWR_CMD %u refused",
                           target))
    return false;
  const int64_t start = env.cycle();
  uint32_t status = 0;
  do {
    status = env.apb_read(reg::WAY_PWR_STATUS);
  } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - start < limit);
  env.apb_write(reg::IRQ_STATUS, reg::IRQ_PWR_DONE);
  std::printf("way power to %u took %lld cycles\n", target,
              static_cast<long long>(env.cycle() - start));
  return env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == target,
                             "WAY_PWR_STATUS 0x%x after the command for %u ways", status, target);
}

// Random traffic on four ports while the cache shrinks to one way and grows
// back. Each command walks every set of the stack, so it fills at least the
// sets that the tag cache cannot hold. Once a shrink is done, and after a
// grace for queued commands, no ACT opens a removed way's row other than a
// tag row.
int dt_shrink_grow_traffic(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  TrafficProfile profile;
  profile.read_share    = 0.5;
  profile.max_len       = 7;
  profile.narrow_share  = 0.1;
  profile.sparse_strobe = 0.1;
  profile.alloc_hint    = 0.8;
  profile.superblocks   = in_slice(env, 0, 96, 0x10000);
  for (uint64_t sb : in_slice(env, 1, 96, 0x10000)) profile.superblocks.push_back(sb);

  constexpr int64_t GRACE = 2000;
  unsigned allowed = WAYS;
  int64_t  since   = 0;
  const unsigned row_bits = geometry.set_w - 5;
  auto shared = std::make_shared<TrafficProfile>(profile);
  env.on_cycle = [&, shared] {
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      if (env.host(port).queued() < 2)
        env.submit(port, make_txn(env.random(), *shared, env.random()() % 2));
    if (env.cycle() - since < GRACE) return;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramPins& pins = env.dram_pins(channel);
      if (pins.cmd != DRAM_ACT || tag_row(pins.row, geometry.set_w)) continue;
      const unsigned way = (pins.row >> row_bits) & 3;
      env.checker().check(way < allowed, "channel %u: ACT to row 0x%x of way %u with %u ways",
                          channel, pins.row, way, allowed);
    }
  };
  env.step(3000);

  const uint32_t floor = geometry.sets() - geometry.lines();
  for (unsigned target : {1u, 4u}) {
    if (target == WAYS) allowed = WAYS;
    const LineCounters before = line_counters(env);
    way_power(env, target, 3000000);
    const LineCounters delta = line_counters(env) - before;
    for (unsigned slice = 0; slice < SLICES; ++slice)
      env.checker().check(delta.miss[slice] >= floor, "slice %u: way power to %u filled %u "
                          "lines, a walk of every set fills at least %u", slice, target,
                          delta.miss[slice], floor);
    allowed = target;
    since   = env.cycle();
    env.step(3000);
  }
  env.on_cycle = nullptr;
  settle(env);
  const uint32_t allocations = env.slice_counter(0, reg::SL_ALLOC) +
                               env.slice_counter(1, reg::SL_ALLOC);
  env.checker().check(allocations > 100, "only %u allocations", allocations);
  env.clean_and_compare();
  return env.finish();
}

// Reads of the line tag 0 set of every line in both slices while the cache
// grows from one way to two. The grow walk visits each line for the last time
// at line tag 15, so a read after that visit fills the line again with a set
// whose way 1 the walk had already initialized. The install must write way 1
// from the block (specification 8.5), so that the entry carries its own set's
// line tag once lookups read the way, as the final tag compare checks.
int dt_grow_refill_added_way(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  if (!way_power(env, 1, 3000000)) return env.finish();

  std::vector<uint64_t> superblocks;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint32_t line = 0; line < geometry.lines(); ++line)
      superblocks.push_back(env.superblock_at(slice, geometry.set_of(line, 0), 1));

  unsigned submitted = 0;
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      if (env.host(port).queued() >= 2) continue;
      const uint64_t sb = superblocks[env.random()() % superblocks.size()];
      env.submit(port, sector_read(sector_addr(sb, env.random()() % 32), NO_ALLOC, 0,
                                   uint8_t(4 + port)));
      ++submitted;
    }
  };
  const bool grown = way_power(env, 2, 3000000);
  env.on_cycle = nullptr;
  std::printf("dt_grow_refill_added_way: %u reads of line tag 0 sets during the grow\n",
              submitted);
  settle(env);
  if (!grown) return env.finish();
  env.clean_and_compare();
  return env.finish();
}

// Dirty superblocks whose lines, for every second one, were replaced by other
// sets and written home. A clean-invalidate of the range must fill the lines
// of those sets, write every dirty sector to far memory and leave them
// absent, so each later read goes to far memory.
int clean_inv_case(Env& env, bool whole) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  BlockWatch watch(env, geometry);
  FarReads   far(env);

  constexpr unsigned COUNT = 48;
  const uint64_t first = 0x31000;
  std::set<std::pair<unsigned, uint32_t>> displaced;
  for (unsigned index = 0; index < COUNT; ++index) {
    const uint64_t sb = first + index;
    perform(env, index % HOST_PORTS, make_write(sector_addr(sb, 2 * (index % 8)), 3, 5,
                                                BURST_INCR, 1, WRITE_ALLOC, env.random()));
  }
  std::set<uint32_t> range_lines;
  for (unsigned index = 0; index < COUNT; ++index)
    range_lines.insert(geometry.line_of(place(first + index, geometry.set_w).set));
  const uint32_t line_tags = 1u << (geometry.set_w - geometry.line_w);
  for (unsigned index = 0; index < COUNT; index += 2) {
    const Placement where = place(first + index, geometry.set_w);
    const uint32_t set = geometry.set_of(geometry.line_of(where.set),
                                         (geometry.line_tag(where.set) + 5) % line_tags);
    displaced.emplace(where.slice, where.set);
    const uint64_t sb = quiet_superblock(env, geometry, where.slice, set, 0xB00, range_lines);
    perform(env, index % HOST_PORTS, sector_read(sector_addr(sb, 0), READ_ALLOC, 0, 2));
  }
  settle(env);

  const LineCounters before = line_counters(env);
  if (!whole) env.maint_range(first, first + COUNT - 1);
  const int64_t command = env.maint_start(true, !whole);
  const bool done = command >= 0 && env.maint_wait(4000000);
  const LineCounters delta = line_counters(env) - before;
  env.checker().check(done, "the clean-invalidate did not complete");
  env.clean_covers(command, [&](uint64_t sector) {
    const uint64_t sb = superblock_of(sector);
    return whole || (sb >= first && sb < first + COUNT);
  });
  const uint32_t floor = whole ? geometry.sets() - geometry.lines() : 0;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    unsigned needed = floor;
    if (!whole)
      for (const auto& entry : displaced) needed += entry.first == slice;
    std::printf("%s slice %u: %u line fills, at least %u expected\n",
                whole ? "dt_whole_clean_inv" : "dt_range_clean_inv", slice, delta.miss[slice],
                needed);
    env.checker().check(delta.miss[slice] >= needed, "slice %u: the walk filled %u lines, at "
                        "least %u sets had to be fetched", slice, delta.miss[slice], needed);
  }

  const int64_t after = env.cycle();
  for (unsigned index = 0; index < COUNT; ++index) {
    const uint64_t addr = sector_addr(first + index, 2 * (index % 8));
    perform(env, index % HOST_PORTS, sector_read(addr, NO_ALLOC, 0, 3));
    env.checker().check(far.count(addr, after) == 1, "superblock 0x%llx answered a read after "
                        "its clean-invalidate", static_cast<unsigned long long>(first + index));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int dt_range_clean_inv(Env& env) { return clean_inv_case(env, false); }

int dt_whole_clean_inv(Env& env) { return clean_inv_case(env, true); }

// =============================================================================
// Refresh and power states
// =============================================================================

// Refresh every 200 cycles, power-down after 8 idle cycles and self-refresh
// after 300. Groups of line misses are sent at once or after idle gaps of
// 0, 150 and 1,000 cycles, so block reads meet refresh ticks, power-down and
// self-refresh on their channels.
int dt_refresh_pd_sr_fills(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned REFI = 200, GROUPS = 36, GROUP = 4;
  env.checker().check(env.apb_write(T_REFI, REFI), "T_REFI write refused");
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    DramTiming timing = env.dram(channel).timing();
    timing.t_refi = REFI;
    env.dram(channel).set_timing(timing);
  }
  env.checker().check(env.apb_write(reg::PD_CTRL, 1u | (8u << 16)), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, 1u | (300u << 16)), "SR_CTRL write refused");
  BlockWatch watch(env, geometry);

  // per channel: power state at each block request, refresh during a fill
  std::array<std::deque<int64_t>, CHANNELS> open;
  unsigned in_power_down = 0, in_self_refresh = 0, refreshed = 0;
  size_t seen = 0;
  env.on_cycle = [&] {
    const auto& commands = watch.commands();
    for (; seen < commands.size(); ++seen) {
      const BlockWatch::Command& command = commands[seen];
      if (command.write) continue;
      const unsigned channel = home_of(command.slice, command.set, geometry.set_w).channel;
      if (command.request) {
        in_power_down += env.dram(channel).power() == DramPower::POWER_DOWN;
        in_self_refresh += env.dram(channel).power() == DramPower::SELF_REFRESH;
        open[channel].push_back(command.cycle);
      } else if (!open[channel].empty()) {
        open[channel].pop_front();
      }
    }
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const uint8_t cmd = env.dram_pins(channel).cmd;
      if ((cmd == DRAM_REFAB || cmd == DRAM_REFPB) && !open[channel].empty()) {
        ++refreshed;
        open[channel].clear();
      }
    }
  };

  std::vector<TxnPtr> reads;
  for (unsigned group = 0; group < GROUPS; ++group) {
    env.step(group % 3 == 0 ? 0 : group % 3 == 1 ? 150 : 1000);
    for (unsigned index = 0; index < GROUP; ++index) {
      const uint64_t sb = 0x50000 + 97 * (GROUP * group + index);
      TxnPtr read = sector_read(sector_addr(sb, index), READ_ALLOC, 0, uint8_t(index));
      env.submit(index, read);
      reads.push_back(read);
    }
    wait_all(env, reads, 40000, "a group of line misses");
  }
  settle(env);
  env.on_cycle = nullptr;
  std::printf("dt_refresh_pd_sr_fills: %zu line misses, block reads asked in power-down %u and "
              "in self-refresh %u, fills with a refresh of their channel before the block read "
              "%u, measured by make test\n", reads.size(), in_power_down, in_self_refresh,
              refreshed);
  env.checker().check(watch.requests_seen(), "the channel probe saw no block request");
  env.checker().check(in_power_down > 0, "no block read met a channel in power-down");
  env.checker().check(in_self_refresh > 0, "no block read met a channel in self-refresh");
  env.checker().check(refreshed > 0, "no refresh came while a block read was queued");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Reset during a line fill
// =============================================================================

// Set A's line is dirty, and a read of set B on the same line starts its fill.
// Reset is asserted when the fill's write-back is asked for, when its block
// read is issued, and a few cycles after the read's address handshake. A
// bypass read and a full write into a new superblock wait at the ports, so
// their handshakes fall in the first cycle after the initialization.
int dt_reset_mid_fill(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0, TRIALS = 3;
  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    cache_ctrl(env, true, false, false);
    const uint32_t line  = 0x70 + trial;
    const uint32_t set_a = geometry.set_of(line, 1), set_b = geometry.set_of(line, 6);
    const uint64_t x = env.superblock_at(SLICE, set_a, 0xC00 + trial);
    const uint64_t y = env.superblock_at(SLICE, set_b, 0xC00 + trial);
    perform(env, 0, full_write(env, sector_addr(x, 2), WRITE_ALLOC));
    settle(env, 100);

    const int64_t marked = env.cycle();
    TxnPtr read = sector_read(sector_addr(y, 0), READ_ALLOC, 0, 1);
    env.submit(1, read);
    const bool hit = env.run_until([&] {
      switch (trial) {
        case 0: return watch.first(true, true, SLICE, set_a, marked) >= 0;
        case 1: return watch.first(false, false, SLICE, set_b, marked) >= 0;
        default: return read->addr_cycle >= 0 && env.cycle() >= read->addr_cycle + 3;
      }
    }, 5000, "the moment of the reset");
    const bool open = !read->done;
    env.reset(8 + trial);

    for (unsigned port = 0; port < HOST_PORTS; ++port) env.host(port).timing() = HostTiming();
    TxnPtr bypass = sector_read(sector_addr(x, 2), NO_ALLOC, 0, 0x30);
    TxnPtr write  = full_write(env, sector_addr(y, 5), WRITE_ALLOC, 0, 0x31);
    env.submit(0, bypass);
    env.submit(1, write);
    env.prime_hosts();
    if (!env.wait_ready()) break;
    wait_all(env, {bypass, write}, 20000, "the accesses after the initialization");

    const int64_t ready = env.first_host_ready();
    std::printf("trial %u: reset %s, first port ready %lld cycles after reset, bypass read %lld "
                "cycles, write %lld cycles\n", trial, open ? "with the fill open" : "too late",
                static_cast<long long>(ready - env.last_reset_release()),
                static_cast<long long>(latency(bypass)), static_cast<long long>(latency(write)));
    env.checker().check(hit && open, "trial %u: the reset did not fall inside the line fill",
                        trial);
    env.checker().check(bypass->addr_cycle == ready && write->addr_cycle == ready,
                        "trial %u: the handshakes (%lld, %lld) missed the first ready cycle %lld",
                        trial, static_cast<long long>(bypass->addr_cycle),
                        static_cast<long long>(write->addr_cycle),
                        static_cast<long long>(ready));
    perform(env, 2, sector_read(sector_addr(y, 5), NO_ALLOC, 0, 0x32));
    settle(env, 100);
  }
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dt_line_tests() {
  static const std::vector<TestEntry> list = {
      {"dt_line_hit_miss", dt_line_hit_miss},
      {"dt_dirty_line_refetch", dt_dirty_line_refetch},
      {"dt_fill_waits_old_fill", dt_fill_waits_old_fill},
      {"dt_victim_clean_owners", dt_victim_clean_owners},
      {"dt_tracker_full_data_misses", dt_tracker_full_data_misses},
      {"dt_reserved_set_way3", dt_reserved_set_way3},
      {"dt_shrink_grow_traffic", dt_shrink_grow_traffic},
      {"dt_grow_refill_added_way", dt_grow_refill_added_way},
      {"dt_range_clean_inv", dt_range_clean_inv},
      {"dt_whole_clean_inv", dt_whole_clean_inv},
      {"dt_refresh_pd_sr_fills", dt_refresh_pd_sr_fills},
      {"dt_reset_mid_fill", dt_reset_mid_fill},
  };
  return list;
}

}  // namespace bdz
