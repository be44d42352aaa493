// =============================================================================
// tests_dt_order.cpp : tag-cache line order, initialization end, grown ways
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb/tests_dt.h"

namespace bdz {

namespace {

using namespace tag_cache;

// =============================================================================
// Helpers
// =============================================================================

struct LineFill {
  int64_t  cycle;
  uint32_t set;
};

// Block RDs of the sets of one line, in issue order
std::vector<LineFill> line_fills(const BlockWatch& watch, const Geometry& geometry,
                                 unsigned slice, uint32_t line) {
  std::vector<LineFill> fills;
  for (const BlockWatch::Command& command : watch.commands())
    if (!command.request && !command.write && command.slice == slice &&
        geometry.line_of(command.set) == line)
      fills.push_back(LineFill{command.cycle, command.set});
  return fills;
}

// Fills of a read's line after its address handshake and before its last
// beat, up to the first fill of its own set. Each set may appear once.
struct FillWait {
  unsigned fills    = 0;
  bool     repeated = false;
};

FillWait fill_wait(const std::vector<LineFill>& fills, const AxiTxn& read, uint32_t own) {
  FillWait wait;
  std::set<uint32_t> seen;
  for (const LineFill& fill : fills) {
    if (fill.cycle <= read.addr_cycle || fill.cycle >= read.done_cycle) continue;
    ++wait.fills;
    if (!seen.insert(fill.set).second) wait.repeated = true;
    if (fill.set == own) break;
  }
  return wait;
}

// A superblock of the set whose next superblock in the slice falls in none
// of the given lines, so its next-line fetch leaves them alone
uint64_t clear_of_lines(Env& env, const Geometry& geometry, unsigned slice, uint32_t set,
                        uint32_t tag, const std::set<uint32_t>& lines) {
  for (;; ++tag) {
    const uint64_t sb   = env.superblock_at(slice, set, tag);
    const uint32_t next = place(next_superblock_in_slice(sb), geometry.set_w).set;
    if (!lines.count(geometry.line_of(next))) return sb;
  }
}

// Far reads and far writes of one sector, with the port hooks chained
class SectorWatch {
 public:
  SectorWatch(Env& env, uint64_t sector) : env_(env), sector_(sector) {
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      saved_read_[port]  = env_.far(port).on_read;
      saved_write_[port] = env_.far(port).on_write;
      env_.far(port).on_read = [this, port](uint64_t addr) {
        if (saved_read_[port]) saved_read_[port](addr);
        if (addr == sector_) reads_.push_back(env_.cycle());
      };
      env_.far(port).on_write = [this, port](uint64_t addr, const Sector& data, uint64_t mask,
                                             uint8_t poison) {
        if (saved_write_[port]) saved_write_[port](addr, data, mask, poison);
        if (addr == sector_) writes_.push_back(env_.cycle());
      };
    }
  }
  SectorWatch(const SectorWatch&) = delete;
  SectorWatch& operator=(const SectorWatch&) = delete;
  ~SectorWatch() {
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      env_.far(port).on_read  = saved_read_[port];
      env_.far(port).on_write = saved_write_[port];
    }
  }

  const std::vector<int64_t>& reads() const { return reads_; }
  const std::vector<int64_t>& writes() const { return writes_; }

 private:
  Env&                          env_;
  uint64_t                      sector_;
  std::vector<int64_t>          reads_;
  std::vector<int64_t>          writes_;
  std::function<void(uint64_t)> saved_read_[FAR_PORTS];
  std::function<void(uint64_t, const Sector&, uint64_t, uint8_t)> saved_write_[FAR_PORTS];
};

int64_t first_at(const std::vector<int64_t>& cycles, int64_t from) {
  for (int64_t cycle : cycles)
    if (cycle >= from) return cycle;
  return -1;
}

// =============================================================================
// Arrival order on a line
// =============================================================================

// A write of set A starts the fill of a fresh line. Once its block RD is
// issued, port 1 reads sectors 7 and 8 of superblock X in set B of the same
// line (ARCACHE 0xF), and port 3 writes sector 7 of X without an allocation
// hint a few cycles later. Both wait on the line, the read first, so the
// read must allocate X and the write must then be performed into it. A read
// after the write's B must return the write's data, and no far write of the
// sector may come before the final clean. The offset of the write is swept,
// so that in some trials it reaches the line during the pass of set A.
// A second sweep puts a read of a third set C into the pass of A, and a read
// of A into the pass of C, while a read of set B waits. That read may see A
// filled only once.
int dt_line_arrival_order(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().latency_min = 250;
    env.far(port).settings().latency_max = 300;
  }
  BlockWatch watch(env, geometry);

  constexpr unsigned SLICE = 0, FIRST_OFFSET = 4, LAST_OFFSET = 18;
  constexpr uint8_t  ALL_HINTS = 0xF, NO_HINT = 0x2;
  const std::vector<std::pair<uint32_t, uint32_t>> line_tags = {{0x3, 0xC}, {0x6, 0x1}};
  const unsigned trials = unsigned(line_tags.size()) * (LAST_OFFSET - FIRST_OFFSET + 1);

  constexpr unsigned WAIT_TRIALS = 12;
  constexpr uint32_t WAIT_LINE   = 0xB0;
  std::set<uint32_t> lines;
  for (unsigned trial = 0; trial < trials; ++trial) lines.insert(0x10 + 5 * trial);
  for (unsigned trial = 0; trial < WAIT_TRIALS; ++trial) lines.insert(WAIT_LINE + 3 * trial);

  unsigned reached = 0, stale = 0, around = 0, repeated = 0, most_fills = 0;
  for (unsigned trial = 0; trial < trials; ++trial) {
    const auto&    tags   = line_tags[trial % line_tags.size()];
    const unsigned offset = FIRST_OFFSET + trial / unsigned(line_tags.size());
    const uint32_t line   = 0x10 + 5 * trial;
    const uint32_t set_a  = geometry.set_of(line, tags.first);
    const uint32_t set_b  = geometry.set_of(line, tags.second);
    const uint64_t w = clear_of_lines(env, geometry, SLICE, set_a, 0x300 + trial, lines);
    const uint64_t x = clear_of_lines(env, geometry, SLICE, set_b, 0x300 + trial, lines);
    SectorWatch sector(env, sector_addr(x, 7));

    // fill of set A, then the read, then the write
    const int64_t marked = env.cycle();
    TxnPtr fill_a = full_write(env, sector_addr(w, 0), WRITE_ALLOC, 0, 1);
    env.submit(0, fill_a);
    env.run_until([&] { return watch.first(false, false, SLICE, set_a, marked) >= 0; }, 4000,
                  "the block RD of set A");
    const int64_t block_a = watch.first(false, false, SLICE, set_a, marked);
    TxnPtr read = make_read(sector_addr(x, 7) + 32, 1, 5, BURST_INCR, 2, ALL_HINTS);
    env.submit(1, read);
    env.run_until([&] { return read->addr_cycle >= 0; }, 200, "the read's AR");
    env.step(offset);
    TxnPtr write = full_write(env, sector_addr(x, 7), NO_HINT, 0, 3);
    env.submit(3, write);
    wait_all(env, {fill_a, read, write}, 20000, "the write of set A, the read and the write of X");
    settle(env, 100);
    const int64_t written_around = first_at(sector.writes(), write->addr_cycle);

    // a read after the write's B, decided by the reference model
    const uint64_t failed = env.checker().failed();
    TxnPtr later = sector_read(sector_addr(x, 7), NO_ALLOC, 0, 4);
    perform(env, 2, later);
    settle(env, 100);
    const bool old_data = env.checker().failed() != failed;

    const int64_t block_b  = watch.first(false, false, SLICE, set_b, marked);
    const int64_t far_read = first_at(sector.reads(), read->addr_cycle);
    const bool hit = block_a >= 0 && read->addr_cycle > block_a &&
                     read->addr_cycle <= block_a + DramTiming().t_rl &&
                     write->addr_cycle > read->addr_cycle && block_b > write->addr_cycle;
    const FillWait wait = fill_wait(line_fills(watch, geometry, SLICE, line), *read, set_b);
    reached += hit;
    stale += old_data;
    around += hit && written_around >= 0;
    repeated += wait.repeated;
    most_fills = std::max(most_fills, wait.fills);
    std::printf("trial %2u: sets 0x%03x 0x%03x, from set A's block RD: read AR %lld, write AW "
                "%lld, B %lld, set B's block RD %lld, far read of X %lld, far write of X %lld, "
                "%u fills during the read, %s\n", trial, set_a, set_b,
                static_cast<long long>(read->addr_cycle - block_a),
                static_cast<long long>(write->addr_cycle - block_a),
                static_cast<long long>(write->done_cycle - block_a),
                static_cast<long long>(block_b - block_a),
                static_cast<long long>(far_read < 0 ? -1 : far_read - block_a),
                static_cast<long long>(written_around < 0 ? -1 : written_around - block_a),
                wait.fills, old_data ? "later read returned old data" : "later read correct");
    env.checker().check(!hit || written_around < 0, "trial %u: the write of X went to far "
                        "memory at %lld, though the read ahead of it on the line allocated X",
                        trial, static_cast<long long>(written_around));
    env.checker().check(!wait.repeated, "trial %u: the read saw one set filled twice before "
                        "its own", trial);
  }

  std::printf("dt_line_arrival_order: %u of %u trials reached the line during set A's fill, "
              "%u stale later reads, %u write-arounds in reached trials, at most %u fills "
              "during a read, %u reads with a set filled twice\n", reached, trials, stale,
              around, most_fills, repeated);
  env.checker().check(reached >= trials / 2, "only %u of %u trials had the read and the write "
                      "of X wait on set A's fill", reached, trials);

  // Three sets. A read of set B waits on set A's fill, a read of set C comes
  // during A's pass and a read of set A during C's pass. The read of set B
  // may see A filled once before its own set (specification 10.6).
  unsigned waited = 0;
  for (unsigned trial = 0; trial < WAIT_TRIALS; ++trial) {
    const unsigned offset = FIRST_OFFSET + 2 + trial;
    const uint32_t line   = WAIT_LINE + 3 * trial;
    const uint32_t set_a = geometry.set_of(line, 4), set_b = geometry.set_of(line, 6);
    const uint32_t set_c = geometry.set_of(line, 5);
    const uint64_t w = clear_of_lines(env, geometry, SLICE, set_a, 0x500 + trial, lines);
    const uint64_t x = clear_of_lines(env, geometry, SLICE, set_b, 0x500 + trial, lines);
    const uint64_t y = clear_of_lines(env, geometry, SLICE, set_c, 0x500 + trial, lines);

    const int64_t marked = env.cycle();
    TxnPtr fill_a = full_write(env, sector_addr(w, 0), WRITE_ALLOC, 0, 1);
    env.submit(0, fill_a);
    env.run_until([&] { return fill_a->addr_cycle >= 0; }, 200, "the write's AW");
    env.step(3);
    TxnPtr read_b = sector_read(sector_addr(x, 2), NO_ALLOC, 0, 2);
    env.submit(1, read_b);
    env.run_until([&] { return watch.first(false, false, SLICE, set_a, marked) >= 0; }, 4000,
                  "the block RD of set A");
    const int64_t block_a = watch.first(false, false, SLICE, set_a, marked);
    env.step(offset);
    TxnPtr read_c = sector_read(sector_addr(y, 2), NO_ALLOC, 0, 3);
    env.submit(2, read_c);
    env.run_until([&] { return watch.first(false, false, SLICE, set_c, marked) >= 0; }, 4000,
                  "the block RD of set C");
    const int64_t block_c = watch.first(false, false, SLICE, set_c, marked);
    env.step(offset);
    TxnPtr read_a = sector_read(sector_addr(w, 0), NO_ALLOC, 0, 4);
    env.submit(3, read_a);
    wait_all(env, {fill_a, read_b, read_c, read_a}, 20000, "the three sets' requests");
    settle(env, 100);

    const std::vector<LineFill> fills = line_fills(watch, geometry, SLICE, line);
    const FillWait wait = fill_wait(fills, *read_b, set_b);
    std::string order;
    for (const LineFill& fill : fills)
      if (fill.cycle > read_b->addr_cycle && fill.cycle < read_b->done_cycle)
        order += fill.set == set_a ? " A" : fill.set == set_b ? " B" : fill.set == set_c ? " C" : " ?";
    waited += block_a > read_b->addr_cycle;
    repeated += wait.repeated;
    std::printf("wait trial %u: sets 0x%03x 0x%03x 0x%03x, from set A's block RD: read of B AR "
                "%lld, read of C AR %lld, set C's block RD %lld, read of A AR %lld, fills "
                "during the read of B:%s\n", trial, set_a, set_b, set_c,
                static_cast<long long>(read_b->addr_cycle - block_a),
                static_cast<long long>(read_c->addr_cycle - block_a),
                static_cast<long long>(block_c - block_a),
                static_cast<long long>(read_a->addr_cycle - block_a), order.c_str());
    env.checker().check(!wait.repeated, "wait trial %u: the read of set 0x%x saw fills%s, one "
                        "set twice before its own", trial, set_b, order.c_str());
  }
  std::printf("dt_line_arrival_order: %u of %u reads of set B waited on set A's fill, %u reads "
              "in all saw a set filled twice before their own\n", waited, WAIT_TRIALS, repeated);
  env.checker().check(waited >= WAIT_TRIALS / 2, "only %u of %u reads of set B came before set "
                      "A's block RD", waited, WAIT_TRIALS);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Timings programmed as the initialization ends
// =============================================================================

constexpr uint16_t T_WL  = reg::T_RCD + 4 * 5;
constexpr uint16_t T_CCD = reg::T_RCD + 4 * 6;
constexpr uint16_t T_WR  = reg::T_RCD + 4 * 9;

// Column commands of every channel with the write latency that the DRAM
// model applies to each, and the write beat edges that two WRs share
class WriteBeats {
 public:
  explicit WriteBeats(Env& env) : env_(env) {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      saved_[channel] = env_.dram(channel).on_column;
      env_.dram(channel).on_column = [this, channel](bool write, unsigned bank, unsigned row,
                                                     unsigned col) {
        if (saved_[channel]) saved_[channel](write, bank, row, col);
        if (write) take(channel);
      };
    }
  }
  WriteBeats(const WriteBeats&) = delete;
  WriteBeats& operator=(const WriteBeats&) = delete;
  ~WriteBeats() {
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      env_.dram(channel).on_column = saved_[channel];
  }

  unsigned shared() const { return shared_; }
  int64_t first_shared() const { return first_shared_; }
  unsigned writes_from(int64_t cycle) const {
    unsigned total = 0;
    for (const auto& list : writes_)
      for (int64_t issued : list) total += issued >= cycle;
    return total;
  }

 private:
  void take(unsigned channel) {
    const int64_t now   = env_.cycle();
    const int64_t first = now + env_.dram(channel).timing().t_wl;
    writes_[channel].push_back(now);
    std::map<int64_t, unsigned>& due = due_[channel];
    due.erase(due.begin(), due.lower_bound(now));
    for (int64_t edge = first; edge < first + DRAM_BEATS; ++edge)
      if (due[edge]++ > 0) {
        ++shared_;
        if (first_shared_ < 0) first_shared_ = now;
      }
  }

  Env&                                                      env_;
  std::array<std::map<int64_t, unsigned>, CHANNELS>         due_;
  std::array<std::vector<int64_t>, CHANNELS>                writes_;
  unsigned                                                  shared_       = 0;
  int64_t                                                   first_shared_ = -1;
  std::function<void(bool, unsigned, unsigned, unsigned)>   saved_[CHANNELS];
};

bool write_timing(Env& env, uint16_t addr, uint32_t value, uint32_t DramTiming::*field) {
  if (!env.checker().check(env.apb_write(addr, value), "timing write at 0x%03x refused", addr))
    return false;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    DramTiming timing = env.dram(channel).timing();
    timing.*field     = value;
    env.dram(channel).set_timing(timing);
  }
  return true;
}

// Reset, then MAINT_STATUS polled until init reads 0, and at once T_WL 3 to
// 2, T_WR 7 to 9 and T_CCD 2 to 3, which the DRAM model takes on at the same
// cycles. By then every home WR must have been issued and its beats have
// passed. A little traffic then runs on the new timings.
int dt_init_end_timings(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  const int64_t bound = t_ti_cycles(DramTiming{}, geometry.set_w);
  WriteBeats beats(env);
  BlockWatch watch(env, geometry);

  env.reset(8);
  const int64_t release = env.last_reset_release();
  int64_t cleared = -1;
  while (env.cycle() - release < 2 * bound) {
    if (!(env.apb_read(reg::MAINT_STATUS) & reg::MAINT_INIT)) {
      cleared = env.cycle();
      break;
    }
  }
  if (!env.checker().check(cleared >= 0, "MAINT_STATUS.init still set %lld cycles after reset",
                           static_cast<long long>(2 * bound)))
    return env.finish();
  unsigned written = 0;
  for (const BlockWatch::Command& command : watch.commands())
    written += command.write && !command.request && command.cycle >= release;
  write_timing(env, T_WL, 2, &DramTiming::t_wl);
  const int64_t programmed = env.cycle();
  std::printf("dt_init_end_timings: init read 0 %lld cycles after reset with %u home WRs "
              "issued, T_WL written %lld cycles later\n", static_cast<long long>(cleared - release),
              written, static_cast<long long>(programmed - cleared));
  write_timing(env, T_WR, 9, &DramTiming::t_wr);
  write_timing(env, T_CCD, 3, &DramTiming::t_ccd);

  // traffic on the new timings
  const int64_t traffic = env.cycle();
  std::vector<TxnPtr> writes;
  for (unsigned index = 0; index < 16; ++index) {
    const uint64_t sb = env.superblock_at(index % SLICES, 0x40 + 37 * index, 0x200 + index);
    writes.push_back(full_write(env, sector_addr(sb, index % 32), WRITE_ALLOC, 0,
                                uint8_t(index % 8)));
    env.submit(index % HOST_PORTS, writes.back());
  }
  wait_all(env, writes, 40000, "the writes after the timing change");
  for (unsigned index = 0; index < 16; ++index) {
    const uint64_t sb = env.superblock_at(index % SLICES, 0x40 + 37 * index, 0x200 + index);
    perform(env, (index + 1) % HOST_PORTS, sector_read(sector_addr(sb, index % 32), NO_ALLOC, 0,
                                                       uint8_t(index % 8)));
  }
  settle(env);

  // The first WR of each home since reset belongs to the initialization.
  // A later one is a write-back of the traffic.
  std::map<uint64_t, int64_t> first_write;
  for (const BlockWatch::Command& command : watch.commands())
    if (command.write && !command.request && command.cycle >= release)
      first_write.emplace((uint64_t(command.slice) << 32) | command.set, command.cycle);
  const unsigned homes = unsigned(first_write.size());
  unsigned late = 0;
  int64_t  last_home = -1;
  for (const auto& home : first_write) {
    last_home = std::max(last_home, home.second);
    late += home.second + DramTiming().t_wl + DRAM_BEATS - 1 >= cleared;
  }
  const unsigned data_writes = beats.writes_from(traffic);
  std::printf("dt_init_end_timings: %u homes written (the last %lld cycles after reset), %u "
              "of them with a beat at or after init read 0, %u write beats shared by two WRs, "
              "%u WRs on the new timings\n", homes, static_cast<long long>(last_home - release),
              late, beats.shared(), data_writes);
  env.checker().check(homes == SLICES * geometry.sets(), "%u homes written since reset, all "
                      "%u expected", homes, SLICES * geometry.sets());
  env.checker().check(late == 0, "%u home WRs still had a beat to come when MAINT_STATUS.init "
                      "read 0", late);
  env.checker().check(beats.shared() == 0, "%u write beat edges were due for two WRs, the first "
                      "shared by a WR at %lld", beats.shared(),
                      static_cast<long long>(beats.first_shared()));
  env.checker().check(programmed - cleared < 20, "T_WL was written %lld cycles after init read "
                      "0", static_cast<long long>(programmed - cleared));
  env.checker().check(data_writes > 0, "no WR was issued on the new timings");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Line tags of blocks after a shrink and a grow
// =============================================================================

bool change_ways(Env& env, unsigned target, int64_t limit) {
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

// Four ways to two and back with no traffic, so every entry of every set
// stays invalid. Each block written home, through the final clean, is read
// from the DRAM model once its beats have passed. Every entry must be an
// invalid entry with good check bits and the line tag of the block's own set.
int dt_grow_line_tags(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  BlockWatch watch(env, geometry);

  enum Phase { SHRINK, GROW, CLEAN, PHASES };
  static const char* const NAMES[PHASES] = {"shrink", "grow", "final clean"};
  Phase phase = SHRINK;
  std::array<unsigned, PHASES> checked{}, reserved{}, wrong{};
  const unsigned tag_bits = stored_tag_bits(geometry.line_w);
  std::string first_wrong;
  size_t next = 0;
  env.on_cycle = [&] {
    const auto& commands = watch.commands();
    for (; next < commands.size(); ++next) {
      const BlockWatch::Command& command = commands[next];
      if (command.request || !command.write) continue;
      if (command.cycle + DramTiming().t_wl + DRAM_BEATS >= env.cycle()) break;
      TagBlock    block;
      std::string why;
      ++checked[phase];
      reserved[phase] += geometry.reserved(command.set);
      bool good = env.home_block(command.slice, command.set, &block, &why);
      env.checker().check(good, "slice %u set 0x%x: block written home %s", command.slice,
                          command.set, why.c_str());
      for (unsigned way = 0; good && way < WAYS; ++way) {
        TagEntry entry = block.entries[way];
        const bool clean = TagProbe::correct(entry, tag_bits) == TagCheck::CLEAN;
        const uint32_t line_tag = entry.tag >> (tag_bits - (geometry.set_w - geometry.line_w));
        const bool ok = clean && !entry.valid && entry.present == 0 && entry.dirty == 0 &&
                        line_tag == geometry.line_tag(command.set);
        env.checker().check(ok, "%s: slice %u set 0x%x entry %u written home with line tag "
                            "0x%x valid %d present 0x%x dirty 0x%x (%s), expected an invalid "
                            "entry of line tag 0x%x", NAMES[phase], command.slice, command.set,
                            way, line_tag, entry.valid, entry.present, entry.dirty,
                            clean ? "good check bits" : "bad check bits",
                            geometry.line_tag(command.set));
        if (!ok && first_wrong.empty()) {
          char text[120];
          std::snprintf(text, sizeof text, "slice %u set 0x%x entry %u with line tag 0x%x in "
                        "the %s", command.slice, command.set, way, line_tag, NAMES[phase]);
          first_wrong = text;
        }
        good = ok;
      }
      wrong[phase] += !good;
    }
  };

  change_ways(env, 2, 2000000);
  env.step(200);
  phase = GROW;
  change_ways(env, 4, 2000000);
  env.step(200);
  phase = CLEAN;
  env.clean_and_compare();
  env.step(200);
  env.on_cycle = nullptr;

  for (unsigned index = 0; index < PHASES; ++index)
    std::printf("dt_grow_line_tags: %s wrote %u blocks home, %u of reserved sets, %u wrong\n",
                NAMES[index], checked[index], reserved[index], wrong[index]);
  if (!first_wrong.empty()) std::printf("dt_grow_line_tags: first wrong block %s\n",
                                        first_wrong.c_str());
  env.checker().check(reserved[GROW] + reserved[CLEAN] > 0, "no block of a reserved set was "
                      "written home after the grow began");
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dt_order_tests() {
  static const std::vector<TestEntry> list = {
      {"dt_line_arrival_order", dt_line_arrival_order},
      {"dt_init_end_timings", dt_init_end_timings},
      {"dt_grow_line_tags", dt_grow_line_tags},
  };
  return list;
}

}  // namespace bdz
