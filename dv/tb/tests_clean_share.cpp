// =============================================================================
// tests_clean_share.cpp : cleans and shrinks under host traffic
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

// =============================================================================
// A range clean under allocations short of eviction credits
// =============================================================================

// Slice bounds of specification section 10.2 at the far model's settings,
// with L_far its longest latency plus 128 cycles of queueing, as for the
// completion bounds of section 10.4
struct StageBounds {
  int64_t t_ro;
  int64_t t_fw;
  int64_t t_own;
};

StageBounds stage_bounds(Env& env) {
  int64_t l_far = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    const FarSettings& far = env.far(port).settings();
    l_far = std::max<int64_t>(l_far, int64_t(far.latency_max) + 128);
    l_far = std::max<int64_t>(l_far, int64_t(far.write_latency) + 128);
  }
  constexpr int64_t M = 64, F_W = 32, Q_F = 64, F_R = 64, E = 32;
  auto ceil_div = [](int64_t a, int64_t b) { return (a + b - 1) / b; };
  const int64_t t_ch = t_ch_cycles(DramTiming(), 256, 8);
  StageBounds bounds;
  bounds.t_ro  = ceil_div(32 * M, F_W) * (l_far + 8) + t_ch + 64;
  const int64_t t_fr = bounds.t_ro + ceil_div(Q_F + 1, F_R) * (l_far + 2);
  bounds.t_fw  = t_fr + ceil_div(Q_F + E, F_W) * (l_far + 8) + 12;
  bounds.t_own = bounds.t_ro + bounds.t_fw;
  return bounds;
}

// Every port writes one sector of each superblock of partition 2, which may
// allocate only in way 1, over four times the size of that way. Every write
// then allocates over a dirty victim and needs an eviction credit. Far writes
// are acknowledged 200 cycles after their data, so credits come back one
// victim at a time, tens of cycles apart, and each goes to the head of the
// retry queue, which holds host allocations nearly all the time. Before the
// traffic, one superblock of each slice gets eight dirty sectors out of the
// traffic's reach, in way 0 through partition 1 for a range clean of the two,
// or in ways 2 and 3 through partition 3 for a shrink to two ways. The
// command then needs an eviction credit in each slice while host allocations
// wait for the same credits.
//
// A maintenance lookup short of a credit or a tracker entry keeps the next
// one returned and passes in the first turn after it (specification 8.4).
// The command must therefore end within L x T_SLOT for the L walk lookups of
// a slice, T_OWN + T_SLOT for its dirty superblock, the longest hold of a
// tracker entry and a turn, and T_FW for the last write-back (10.2).
int credit_starved_walk(Env& env, bool shrink) {
  const char* name = shrink ? "dr35_shrink_evict_credits" : "dr35_clean_evict_credits";
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::WAY_MASK0, 0xFFFFC21F), "WAY_MASK0 write refused");
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far  = env.far(port).settings();
    far.latency_min   = 40;
    far.latency_max   = 60;
    far.write_latency = 200;
  }
  TagProbe* probe = TagProbe::active;
  if (!env.checker().check(probe != nullptr && probe->park_complete(),
                           "no maintenance park monitor in each slice"))
    return env.finish();

  // one dirty superblock per slice, out of the traffic's ways
  constexpr uint64_t FIRST = 0x10000;
  uint64_t last = FIRST;
  while (place(last, env.set_w()).slice == place(FIRST, env.set_w()).slice) ++last;
  std::array<unsigned, 2> walk{}, dirty{};
  for (uint64_t sb = FIRST; sb <= last; ++sb) ++walk[place(sb, env.set_w()).slice];
  if (shrink) walk = {2 * env.num_sets(), 2 * env.num_sets()};
  for (uint64_t sb : {FIRST, last}) {
    TxnPtr txn = make_write(sb * SUPERBLOCK_BYTES, 15, 5, BURST_INCR, 1, WRITE_ALLOC, env.random());
    txn->user  = shrink ? 3 : 1;
    env.submit(0, txn);
    ++dirty[place(sb, env.set_w()).slice];
  }
  settle(env);

  // one sector of each superblock from every port, way 1
  constexpr uint64_t TRAFFIC     = 0x100000;
  const uint64_t     traffic_sbs = 4 * env.num_sets() * 2;
  std::array<uint64_t, HOST_PORTS> next{};
  bool traffic_on = true;
  env.on_cycle = [&] {
    if (!traffic_on) return;
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      while (env.host(port).queued() < 8) {
        const uint64_t index = next[port]++;
        const uint64_t lap   = (index * HOST_PORTS + port) / traffic_sbs;
        const uint64_t sb    = TRAFFIC + (index * HOST_PORTS + port) % traffic_sbs;
        env.submit(port, full_write(env, sector_addr(sb, unsigned(lap % STREAM_SECTORS)),
                                    WRITE_ALLOC, 2, uint8_t(port)));
      }
  };
  constexpr int64_t WARMUP = 4000, POLL = 32;
  env.step(WARMUP);

  // the command, with traffic running until it ends or its bound passes
  const StageBounds bounds = stage_bounds(env);
  const int64_t     t_slot = t_slot_cycles();
  int64_t limit = 0;
  for (unsigned slice = 0; slice < 2; ++slice)
    limit = std::max<int64_t>(limit, walk[slice] * t_slot + dirty[slice] * (bounds.t_own + t_slot) +
                                         bounds.t_fw);
  std::array<ParkCounts, 2> before{};
  for (unsigned slice = 0; slice < 2; ++slice) before[slice] = probe->park_counts(slice);
  const uint32_t evictions = env.slice_counter(0, reg::SL_EVICT) + env.slice_counter(1, reg::SL_EVICT);
  int64_t command = env.cycle();
  if (shrink) {
    if (!env.checker().check(env.apb_write(reg::WAY_PWR_CMD, 2), "WAY_PWR_CMD 2 refused"))
      command = -1;
  } else {
    env.maint_range(FIRST, last);
    command = env.maint_start(false, true);
  }
  const uint16_t status_reg = shrink ? reg::WAY_PWR_STATUS : reg::MAINT_STATUS;
  const uint32_t busy_bit   = shrink ? reg::WAY_PWR_BUSY : reg::MAINT_BUSY;
  uint32_t status = busy_bit;
  while (command >= 0 && (status & busy_bit) && env.cycle() - command <= limit) {
    env.step(POLL);
    status = env.apb_read(status_reg);
  }
  const bool    busy   = command < 0 || (status & busy_bit);
  const int64_t cycles = env.cycle() - command;
  traffic_on = false;
  const uint32_t evicted =
      env.slice_counter(0, reg::SL_EVICT) + env.slice_counter(1, reg::SL_EVICT) - evictions;

  uint64_t waits = 0;
  for (unsigned slice = 0; slice < 2; ++slice) {
    const ParkCounts& now = probe->park_counts(slice);
    const uint64_t parked    = now.parked - before[slice].parked;
    const uint64_t cancelled = now.cancelled - before[slice].cancelled;
    waits += parked + cancelled;
    std::printf("%s slice %u: %u walk lookups, %u dirty, %llu parked, %llu park cancels, %llu "
                "passed from the park, %llu eviction credits returned\n",
                name, slice, walk[slice], dirty[slice], static_cast<unsigned long long>(parked),
                static_cast<unsigned long long>(cancelled),
                static_cast<unsigned long long>(now.passed - before[slice].passed),
                static_cast<unsigned long long>(now.credits - before[slice].credits));
  }
  std::printf("%s: %s %s after %lld cycles, bound %lld (T_SLOT %lld, T_OWN %lld, T_FW %lld), %u "
              "victims evicted meanwhile, measured by make test\n",
              name, shrink ? "shrink" : "clean", busy ? "still busy" : "done",
              static_cast<long long>(cycles), static_cast<long long>(limit),
              static_cast<long long>(t_slot), static_cast<long long>(bounds.t_own),
              static_cast<long long>(bounds.t_fw), evicted);
  env.checker().check(waits > 0, "no maintenance lookup was parked, so the case was not reached");
  env.checker().check(!busy, "the %s did not end within %lld cycles under traffic",
                      shrink ? "shrink" : "range clean", static_cast<long long>(limit));
  if (shrink && !busy)
    env.checker().check((status & 7) == 2, "WAY_PWR_STATUS 0x%x after the shrink to 2 ways", status);
  env.on_cycle = nullptr;
  env.drain();
  if (!shrink && !busy)
    env.clean_covers(command, [&](uint64_t sector) {
      const uint64_t sb = superblock_of(sector);
      return sb >= FIRST && sb <= last;
    });
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int dr35_clean_evict_credits(Env& env) { return credit_starved_walk(env, false); }
int dr35_shrink_evict_credits(Env& env) { return credit_starved_walk(env, true); }

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& clean_share_tests() {
  static const std::vector<TestEntry> list = {
      {"clean_dirty_slice_share", clean_dirty_slice_share},
      {"dr35_clean_evict_credits", dr35_clean_evict_credits},
      {"dr35_shrink_evict_credits", dr35_shrink_evict_credits},
  };
  return list;
}

}  // namespace bdz
