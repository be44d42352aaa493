// =============================================================================
// tests_clean_share.cpp : host read share under a clean of dirty superblocks
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <utility>
#include <vector>

#include "tb/directed.h"
#include "tb/tag_probe.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

constexpr unsigned HOST_SLICE     = 0;
constexpr unsigned HOST_SBS       = 64;
constexpr unsigned CLEAN_SBS      = 1200;
constexpr unsigned STREAM_SECTORS = SUPERBLOCK_BYTES / SECTOR_BYTES;
constexpr unsigned TAG_WAYS       = 4;

// Dirty entries left in the sets of the cleaned superblocks, read from the
// tag RAMs
unsigned dirty_left(const std::vector<uint32_t>& sets) {
  unsigned left = 0;
  for (uint32_t set : sets)
    for (unsigned way = 0; way < TAG_WAYS; ++way) {
      const TagEntry& entry = TagProbe::active->entry(HOST_SLICE, way, set);
      left += entry.valid && entry.dirty != 0;
    }
  return left;
}

struct Sample {
  int64_t  cycle;
  uint32_t lookups;
  unsigned dirty;
};

// =============================================================================
// One slice streaming read hits under a range clean
// =============================================================================

// Four ports keep 32 one-sector reads open over resident superblocks of slice
// 0, which runs its lookups at the free rate f. A range clean then walks 1,200
// superblocks, of which those in slice 0 have one dirty sector each. While the
// reads wait, maintenance may take at most ceil(n / 8) + 2 of n lookup slots
// (specification, section 8.4), so the host must keep at least
// f x (n - ceil(n / 8) - 2) lookups. The window runs from the command to the
// first sample that finds every cleaned entry clean in the tag RAMs.
int clean_dirty_slice_share(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  if (!env.checker().check(TagProbe::active != nullptr, "no tag probe attached"))
    return env.finish();

  // resident host superblocks, every sector present
  const std::vector<uint64_t> host = in_slice(env, HOST_SLICE, HOST_SBS, 0x400000);
  for (size_t index = 0; index < host.size(); ++index)
    for (unsigned quarter = 0; quarter < 4; ++quarter) {
      const unsigned port = (index + quarter) % HOST_PORTS;
      env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a fill slot");
      env.submit(port, make_read(host[index] * SUPERBLOCK_BYTES + 512 * quarter, 15, 5,
                                 BURST_INCR, uint8_t(quarter), READ_ALLOC));
    }

  // one dirty sector in each superblock of the range that slice 0 holds
  const uint64_t first = 0x800000;
  const uint64_t last  = first + CLEAN_SBS - 1;
  std::vector<uint32_t> dirty_sets;
  unsigned written = 0;
  for (uint64_t sb = first; sb <= last; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice != HOST_SLICE) continue;
    dirty_sets.push_back(where.set);
    const unsigned port = written++ % HOST_PORTS;
    env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
    env.submit(port, full_write(env, sector_addr(sb, sb % STREAM_SECTORS), WRITE_ALLOC, 0, 1));
  }
  std::sort(dirty_sets.begin(), dirty_sets.end());
  dirty_sets.erase(std::unique(dirty_sets.begin(), dirty_sets.end()), dirty_sets.end());
  settle(env);
  const unsigned dirty_start = dirty_left(dirty_sets);
  env.checker().check(dirty_start == written, "%u of %u written superblocks are dirty in the tag "
                      "RAMs before the clean", dirty_start, written);

  // each port walks the sectors of its own superblock, then moves on
  std::array<unsigned, HOST_PORTS> next{};
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      while (env.host(port).queued() < 8) {
        const unsigned index  = next[port]++;
        const unsigned sector = index % STREAM_SECTORS;
        const uint64_t sb = host[(index / STREAM_SECTORS * HOST_PORTS + port) % host.size()];
        env.submit(port, sector_read(sector_addr(sb, sector), NO_ALLOC, 0, uint8_t(index % 8)));
      }
  };
  auto channel_use = [&] {
    const DramStats& one = env.dram(2 * HOST_SLICE).stats();
    const DramStats& two = env.dram(2 * HOST_SLICE + 1).stats();
    return std::make_pair(one.reads + two.reads, one.activates + two.activates);
  };
  auto sample = [&] {
    Sample now;
    now.cycle   = env.cycle();
    now.lookups = env.slice_counter(HOST_SLICE, reg::SL_LOOKUP);
    now.dirty   = dirty_left(dirty_sets);
    return now;
  };

  constexpr int64_t WARMUP = 1000, QUIET = 2000, POLL = 16, LIMIT = 60000;
  env.step(WARMUP);
  const uint32_t misses = env.slice_counter(HOST_SLICE, reg::SL_MISS);
  const Sample quiet_start = sample();
  const auto   quiet_from  = channel_use();
  env.step(QUIET);
  const Sample quiet_end  = sample();
  const auto   clean_from = channel_use();
  const double free_rate  = double(quiet_end.lookups - quiet_start.lookups) /
                           double(quiet_end.cycle - quiet_start.cycle);

  env.maint_range(first, last);
  const Sample  before  = sample();
  const int64_t command = env.maint_start(false, true);
  Sample after = before;
  bool   found = false, busy = true;
  while (busy && env.cycle() - command < LIMIT) {
    env.step(POLL);
    const Sample now = sample();
    if (!found) after = now;
    found = found || now.dirty == 0;
    busy  = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
  }
  const int64_t completion = env.cycle() - command;
  const auto    clean_to   = channel_use();
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !busy, "the range clean did not complete in %lld cycles",
                      static_cast<long long>(LIMIT));
  env.checker().check(found, "%u superblocks still dirty at the end of the clean", after.dirty);

  const int64_t n       = after.cycle - before.cycle;
  const int64_t lookups = int64_t(after.lookups) - int64_t(before.lookups);
  const int64_t slots   = n - (n + 7) / 8 - 2;
  const double  floor   = free_rate * double(slots);
  std::printf("clean_dirty_slice_share: slice %u alone %.3f lookups per cycle, %.3f RD and %.3f "
              "ACT per cycle on its channels\n", HOST_SLICE, free_rate,
              double(clean_from.first - quiet_from.first) / double(QUIET),
              double(clean_from.second - quiet_from.second) / double(QUIET));
  std::printf("clean_dirty_slice_share: %lld host lookups in %lld cycles of the clean (%.3f per "
              "cycle, %.3f of the free rate), floor %.1f, %u dirty superblocks cleaned, %llu RD "
              "and %llu ACT on the slice's channels, clean completed after %lld cycles, measured "
              "by make test\n",
              static_cast<long long>(lookups), static_cast<long long>(n),
              double(lookups) / double(n), double(lookups) / double(n) / free_rate, floor,
              dirty_start - after.dirty,
              static_cast<unsigned long long>(clean_to.first - clean_from.first),
              static_cast<unsigned long long>(clean_to.second - clean_from.second),
              static_cast<long long>(completion));
  env.checker().check(free_rate > 0.5, "slice %u ran only %.3f lookups per cycle alone",
                      HOST_SLICE, free_rate);
  env.checker().check(double(lookups) >= floor, "%lld host lookups in %lld cycles of the clean, "
                      "below f x (n - ceil(n / 8) - 2) = %.1f", static_cast<long long>(lookups),
                      static_cast<long long>(n), floor);
  const uint32_t missed = env.slice_counter(HOST_SLICE, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u read lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& clean_share_tests() {
  static const std::vector<TestEntry> list = {
      {"clean_dirty_slice_share", clean_dirty_slice_share},
  };
  return list;
}

}  // namespace bdz
