// =============================================================================
// tests_perf.cpp : far traffic, activate and far-byte targets
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <unordered_map>

#include "tb/tests.h"

namespace bdz {

namespace {

// =============================================================================
// Helpers
// =============================================================================

bool start(Env& env) {
  env.reset(8);
  return env.wait_ready();
}

void quiet_hosts(Env& env) {
  for (unsigned port = 0; port < HOST_PORTS; ++port) env.host(port).timing() = HostTiming();
}

void fixed_far_latency(Env& env, unsigned low, unsigned high, unsigned write) {
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far  = env.far(port).settings();
    far.latency_min   = low;
    far.latency_max   = high;
    far.write_latency = write;
  }
}

struct DramTotals {
  uint64_t activates = 0;
  uint64_t reads     = 0;
  uint64_t writes    = 0;
  uint64_t refreshes = 0;
};

DramTotals dram_totals(Env& env) {
  DramTotals total;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramStats& stats = env.dram(channel).stats();
    total.activates += stats.activates;
    total.reads += stats.reads;
    total.writes += stats.writes;
    total.refreshes += stats.refreshes_all_bank + stats.refreshes_per_bank;
  }
  return total;
}

uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

// =============================================================================
// Write-around rate
// =============================================================================

// Four ports stream 512-byte writes with every way mask empty, so every
// sector goes around the cache. Far memory answers each burst 120 cycles
// after its last beat.
int dr05_write_around_rate(Env& env) {
  if (!start(env)) return env.finish();
  quiet_hosts(env);
  fixed_far_latency(env, 120, 120, 120);
  env.apb_write(reg::WAY_MASK0, 0);
  env.apb_write(reg::WAY_MASK1, 0);

  const uint64_t base    = 0x80000000;
  const uint64_t spacing = 16ull << 20;
  const unsigned burst   = 512;
  std::array<uint64_t, HOST_PORTS> next{};
  auto feed = [&]() {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        env.submit(port, make_write(base + port * spacing + next[port], 15, 5, BURST_INCR,
                                    next[port] / burst % 8, 0x0, env.random()));
        next[port] += burst;
      }
    }
  };

  const int64_t warmup = 3000, window = 20000;
  for (int64_t count = 0; count < warmup; ++count) {
    feed();
    env.step();
  }
  std::array<FarStats, FAR_PORTS> before;
  for (unsigned port = 0; port < FAR_PORTS; ++port) before[port] = env.far(port).stats();
  for (int64_t count = 0; count < window; ++count) {
    feed();
    env.step();
  }

  uint64_t beats = 0, bursts = 0, sectors = 0;
  std::array<double, FAR_PORTS> share{};
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    const FarStats& after = env.far(port).stats();
    const uint64_t port_beats = after.write_beats - before[port].write_beats;
    share[port] = double(port_beats) / double(window);
    beats += port_beats;
    bursts += after.write_bursts - before[port].write_bursts;
    sectors += after.write_sectors - before[port].write_sectors;
  }
  const double utilization = double(beats) / double(FAR_PORTS * window);
  std::printf("write-around far write utilization: %.1f%% (far 0 %.1f%%, far 1 %.1f%%, %llu "
              "beats in %lld cycles, %.2f sectors per burst), target 85%% at a 120-cycle round "
              "trip, measured by make test\n",
              100.0 * utilization, 100.0 * share[0], 100.0 * share[1],
              static_cast<unsigned long long>(beats), static_cast<long long>(window),
              bursts ? double(sectors) / double(bursts) : 0.0);

  env.drain(400000);
  const uint32_t allocations =
      env.slice_counter(0, reg::SL_ALLOC) + env.slice_counter(1, reg::SL_ALLOC);
  env.checker().check(allocations == 0, "%u allocations with every way mask empty", allocations);
  env.checker().check(utilization >= 0.85,
                      "far write utilization %.1f%% below the 85%% target", 100.0 * utilization);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Activates of a unit-stride miss stream
// =============================================================================

struct StreamFigures {
  uint64_t activates = 0;
  uint64_t columns   = 0;
  uint64_t refreshes = 0;
  int64_t  cycles    = 0;
};

// Single-sector allocating reads over fresh superblocks, at most `open` at once
StreamFigures unit_stride_reads(Env& env, uint64_t base, unsigned sectors, unsigned open) {
  const DramTotals before = dram_totals(env);
  const int64_t begin     = env.cycle();
  unsigned issued         = 0;
  HostPort& host          = env.host(0);
  while (issued < sectors) {
    if (host.queued() + host.open_reads() < open) {
      env.submit(0, make_read(base + 64ull * issued, 1, 5, BURST_INCR, issued % 16, 0x4));
      ++issued;
    }
    env.step();
    if (env.cycle() - begin > 4000000) break;
  }
  env.drain(400000);
  const DramTotals after = dram_totals(env);

  StreamFigures figures;
  figures.activates = after.activates - before.activates;
  figures.columns   = after.reads + after.writes - before.reads - before.writes;
  figures.refreshes = after.refreshes - before.refreshes;
  figures.cycles    = env.cycle() - begin;
  return figures;
}

int miss_stream_activates(Env& env) {
  if (!start(env)) return env.finish();
  quiet_hosts(env);
  fixed_far_latency(env, 100, 140, 0);

  struct Case {
    const char* name;
    uint64_t    base;
    unsigned    sectors;
    unsigned    open;
  };
  const Case cases[] = {
      {"one read outstanding", 0x200000000ull, 1024, 1},
      {"16 reads outstanding", 0x300000000ull, 2048, 16},
  };
  for (const Case& item : cases) {
    const StreamFigures figures = unit_stride_reads(env, item.base, item.sectors, item.open);
    const double per_transfer =
        figures.columns ? double(figures.activates) / double(figures.columns) : 1.0;
    std::printf("unit-stride miss stream, %s: %llu activates for %llu sector transfers (%.4f, one "
                "per %.1f) over %u sectors in %lld cycles with %llu refreshes, target at most "
                "one per 8, measured by make test\n",
                item.name, static_cast<unsigned long long>(figures.activates),
                static_cast<unsigned long long>(figures.columns), per_transfer,
                figures.activates ? double(figures.columns) / double(figures.activates) : 0.0,
                item.sectors, static_cast<long long>(figures.cycles),
                static_cast<unsigned long long>(figures.refreshes));
    env.checker().check(figures.columns >= item.sectors,
                        "%s: %llu sector transfers for %u sectors read", item.name,
                        static_cast<unsigned long long>(figures.columns), item.sectors);
    env.checker().check(figures.activates * 8 <= figures.columns,
                        "%s: %llu activates for %llu sector transfers, above one per 8", item.name,
                        static_cast<unsigned long long>(figures.activates),
                        static_cast<unsigned long long>(figures.columns));
  }
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Far bytes of a random pointer chase
// =============================================================================

// Each read takes its successor's address from its own data, over 1 GiB. A
// read is a demand miss when far memory sees a read of its sector after its
// AR handshake. Every other far read is a prefetch.
int pointer_chase_far_bytes(Env& env) {
  if (!start(env)) return env.finish();
  quiet_hosts(env);
  fixed_far_latency(env, 60, 100, 0);

  const uint64_t base    = 0x400000000ull;
  const uint64_t sectors = (1ull << 30) / SECTOR_BYTES;
  const unsigned warmup  = env.options().txns ? env.options().txns / 5 : 500;
  const unsigned total   = env.options().txns ? env.options().txns : 2500;

  std::unordered_map<uint64_t, int64_t> last_far_read;
  uint64_t far_reads = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).on_read = [&](uint64_t sector) {
      last_far_read[sector] = env.cycle();
      ++far_reads;
    };
  }

  uint64_t link = env.options().seed;
  uint64_t far_at_warmup = 0, demand = 0, reads = 0;
  uint32_t prefetch_at_warmup = 0;
  for (unsigned index = 0; index < total; ++index) {
    if (index == warmup) {
      far_at_warmup = far_reads;
      prefetch_at_warmup =
          env.slice_counter(0, reg::SL_FAR_PF) + env.slice_counter(1, reg::SL_FAR_PF);
    }
    const uint64_t addr = base + SECTOR_BYTES * (mix64(link) % sectors);
    TxnPtr read         = make_read(addr, 1, 5, BURST_INCR, 0x9, 0x4);
    env.submit(0, read);
    if (!env.run_until([&] { return read->done; }, 20000, "the pointer-chase read")) break;

    uint64_t word = 0;
    std::memcpy(&word, read->rdata[0].data(), sizeof(word));
    link = mix64(link ^ word);
    if (index < warmup) continue;
    ++reads;
    auto seen = last_far_read.find(addr);
    if (seen != last_far_read.end() && seen->second >= read->addr_cycle) ++demand;
  }
  env.drain();
  env.step(500);
  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).on_read = nullptr;

  const uint64_t far_bytes    = SECTOR_BYTES * (far_reads - far_at_warmup);
  const uint64_t demand_bytes = SECTOR_BYTES * demand;
  const double ratio = demand_bytes ? double(far_bytes) / double(demand_bytes) : 0.0;
  const uint32_t prefetches =
      env.slice_counter(0, reg::SL_FAR_PF) + env.slice_counter(1, reg::SL_FAR_PF) -
      prefetch_at_warmup;
  std::printf("pointer chase over 1 GiB: far bytes read %.3f times the demand-miss bytes (%llu "
              "far sectors, %llu demand misses in %llu reads, %u counted as prefetch), target "
              "at most 1.15, measured by make test\n",
              ratio, static_cast<unsigned long long>(far_reads - far_at_warmup),
              static_cast<unsigned long long>(demand), static_cast<unsigned long long>(reads),
              prefetches);
  const uint64_t prefetched = far_reads - far_at_warmup - demand;
  env.checker().check(prefetches == prefetched,
                      "SL_FAR_PF counted %u prefetches, far memory saw %llu reads beyond demand",
                      prefetches, static_cast<unsigned long long>(prefetched));
  env.checker().check(demand * 2 >= reads, "only %llu of %llu random reads missed",
                      static_cast<unsigned long long>(demand),
                      static_cast<unsigned long long>(reads));
  env.checker().check(demand_bytes > 0 && ratio <= 1.15,
                      "far bytes %.3f times the demand-miss bytes, target 1.15", ratio);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Streaming over resident clean data
// =============================================================================

// Allocating read bursts from the four ports make [base, base + bytes)
// present and clean. An eviction would leave part of it absent.
bool prefill_clean(Env& env, uint64_t base, uint64_t bytes) {
  const unsigned burst = 512;
  const uint64_t share = bytes / HOST_PORTS;
  for (uint64_t offset = 0; offset < share; offset += burst) {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a prefill slot");
      env.submit(port, make_read(base + port * share + offset, 15, 5, BURST_INCR,
                                 offset / burst % 8, 0x4));
    }
  }
  env.drain(1000000);
  env.run_until([&] { return env.far(0).idle() && env.far(1).idle(); }, 50000,
                "far memory to go idle");
  env.step(2000);
  const uint32_t evictions =
      env.slice_counter(0, reg::SL_EVICT) + env.slice_counter(1, reg::SL_EVICT);
  return env.checker().check(evictions == 0, "%u evictions while the streaming data was filled",
                             evictions);
}

// Superblocks of [base, base + bytes) placed in one channel, in address order.
// A port that walks only these keeps its stream in that channel.
struct ChannelLane {
  std::vector<uint64_t> superblocks;

  uint64_t bytes() const { return SUPERBLOCK_BYTES * superblocks.size(); }
  uint64_t address(uint64_t offset) const {
    return superblocks[offset / SUPERBLOCK_BYTES % superblocks.size()] + offset % SUPERBLOCK_BYTES;
  }
};

std::array<ChannelLane, CHANNELS> channel_lanes(Env& env, uint64_t base, uint64_t bytes) {
  std::array<ChannelLane, CHANNELS> lanes;
  for (uint64_t addr = base; addr < base + bytes; addr += SUPERBLOCK_BYTES)
    lanes[place(superblock_of(addr), env.set_w()).channel].superblocks.push_back(addr);
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    env.checker().check(!lanes[channel].superblocks.empty(),
                        "no superblock of the region in channel %u", channel);
  return lanes;
}

uint64_t write_beats(const std::vector<TxnPtr>& writes) {
  uint64_t beats = 0;
  for (const TxnPtr& txn : writes) beats += txn->beats_sent;
  return beats;
}

// Port p streams over the superblocks of a resident clean region that are
// placed in channel p. A port moves at most one beat per cycle, so contiguous
// streams that share channels could not reach the four channels' peak. Writes
// are 512-byte full-sector bursts that walk forward once, so each sets new
// dirty bits. In the mixed stream read and write bursts alternate, the reads
// loop over the first 64 KiB of the port's superblocks and the writes start
// after it. Bandwidth is host R and W beats over four beats per cycle.
int stream_resident(Env& env, bool mixed, const char* name) {
  if (!start(env)) return env.finish();
  quiet_hosts(env);
  const uint64_t base      = 0x60000000;
  const uint64_t region    = HOST_PORTS * 384 * 1024;
  const uint64_t read_area = 64 * 1024;
  const unsigned burst     = 512;
  if (!prefill_clean(env, base, region)) return env.finish();
  const std::array<ChannelLane, CHANNELS> lanes = channel_lanes(env, base, region);
  if (env.checker().failed() > 0) return env.finish();

  std::array<uint64_t, HOST_PORTS> next_read{}, next_write{};
  std::array<uint64_t, HOST_PORTS> issued{};
  std::vector<TxnPtr> writes;
  bool wrapped = false;
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      HostPort& host          = env.host(port);
      const ChannelLane& lane = lanes[port];
      while (host.queued() < 4) {
        const bool read = mixed && issued[port]++ % 2 == 0;
        if (read) {
          env.submit(port, make_read(lane.address(next_read[port]), 15, 5, BURST_INCR,
                                     next_read[port] / burst % 4, 0x4));
          next_read[port] = (next_read[port] + burst) % read_area;
          continue;
        }
        const uint64_t offset = mixed ? read_area + next_write[port] : next_write[port];
        if (offset + burst > lane.bytes()) wrapped = true;
        TxnPtr write = make_write(lane.address(offset), 15, 5, BURST_INCR,
                                  8 + next_write[port] / burst % 4, 0x8, env.random());
        writes.push_back(write);
        env.submit(port, write);
        next_write[port] += burst;
      }
    }
  };

  const int64_t warmup = 1000, window = 10000;
  env.step(warmup);
  uint64_t read_before = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) read_before += env.read_beats(port);
  const uint64_t write_before = write_beats(writes);
  std::array<DramStats, CHANNELS> before;
  for (unsigned c = 0; c < CHANNELS; ++c) before[c] = env.dram(c).stats();
  env.step(window);
  uint64_t read_after = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) read_after += env.read_beats(port);
  const uint64_t reads  = read_after - read_before;
  const uint64_t wrote  = write_beats(writes) - write_before;
  env.on_cycle = nullptr;

  uint64_t refreshes = 0, columns = 0, activates = 0;
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramStats& after = env.dram(c).stats();
    refreshes += after.refreshes_all_bank - before[c].refreshes_all_bank +
                 after.refreshes_per_bank - before[c].refreshes_per_bank;
    columns += after.reads + after.writes - before[c].reads - before[c].writes;
    activates += after.activates - before[c].activates;
  }
  const double share_of_peak = double(reads + wrote) / double(CHANNELS * window);
  std::printf("%s bandwidth: %.1f%% of the four channels' peak (%llu read and %llu write beats "
              "in %lld cycles, %llu column commands, %llu activates, %llu refreshes), target "
              "85%%, measured by make test\n",
              name, 100.0 * share_of_peak, static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(wrote), static_cast<long long>(window),
              static_cast<unsigned long long>(columns), static_cast<unsigned long long>(activates),
              static_cast<unsigned long long>(refreshes));

  env.checker().check(!wrapped, "the write stream ran past its clean region");
  env.checker().check(refreshes > 0, "no refresh ran during the measurement");
  env.checker().check(wrote > 0, "no write beat in the window");
  if (mixed) env.checker().check(reads > 0, "no read beat in the window");
  env.checker().check(share_of_peak >= 0.85, "%s bandwidth %.1f%% below the 85%% target", name,
                      100.0 * share_of_peak);
  env.drain(400000);
  env.clean_and_compare();
  return env.finish();
}

int stream_write_4port(Env& env) { return stream_resident(env, false, "streaming write"); }

int stream_mix_4port(Env& env) { return stream_resident(env, true, "streaming read and write"); }

// =============================================================================
// Lookup rate of write hits
// =============================================================================

// One-beat writes cover four words of a clean present sector whole (L2), so
// every lookup of the first pass is a hit that sets a new dirty bit. Port p
// writes only superblocks placed in channel p, so each slice gets two ports,
// one for each of its channels. The two ports offer up to two sector requests
// per cycle to the slice, and its two channels take one WR per cycle between
// them, so one lookup per cycle is the limit. A second pass over the same
// sectors, already dirty, is measured for comparison only.
struct LookupRate {
  std::array<double, 2> rate{};
  double   b_latency = 0.0;
  uint64_t writes    = 0;
};

LookupRate write_hit_pass(Env& env, const std::array<ChannelLane, CHANNELS>& lanes,
                          bool* wrapped) {
  std::array<uint64_t, HOST_PORTS> next{};
  std::vector<TxnPtr> writes;
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        if (next[port] + 64 > lanes[port].bytes()) *wrapped = true;
        const uint64_t addr = lanes[port].address(next[port]) + 32 * (next[port] / 64 % 2);
        TxnPtr write = make_write(addr, 0, 5, BURST_INCR, next[port] / 64 % 8, 0x8, env.random());
        writes.push_back(write);
        env.submit(port, write);
        next[port] += 64;
      }
    }
  };

  const int64_t warmup = 500, window = 2000;
  env.step(warmup);
  std::array<uint32_t, 2> lookups{};
  for (unsigned slice = 0; slice < 2; ++slice)
    lookups[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  const int64_t begin = env.cycle();
  env.step(window);
  LookupRate result;
  for (unsigned slice = 0; slice < 2; ++slice) {
    const uint32_t counted = env.slice_counter(slice, reg::SL_LOOKUP) - lookups[slice];
    result.rate[slice] = double(counted) / double(env.cycle() - begin);
  }
  const int64_t end = env.cycle();
  env.on_cycle = nullptr;
  env.drain(400000);

  int64_t total = 0;
  for (const TxnPtr& txn : writes) {
    if (txn->addr_cycle < begin || txn->addr_cycle >= end) continue;
    total += txn->done_cycle - txn->addr_cycle;
    ++result.writes;
  }
  result.b_latency = result.writes ? double(total) / double(result.writes) : 0.0;
  return result;
}

int write_hit_lookup_rate(Env& env) {
  if (!start(env)) return env.finish();
  quiet_hosts(env);
  const uint64_t base   = 0x1000000;
  const uint64_t region = HOST_PORTS * 96 * 1024;
  if (!prefill_clean(env, base, region)) return env.finish();
  const std::array<ChannelLane, CHANNELS> lanes = channel_lanes(env, base, region);
  if (env.checker().failed() > 0) return env.finish();

  const uint32_t misses = env.slice_counter(0, reg::SL_MISS) + env.slice_counter(1, reg::SL_MISS);
  bool wrapped = false;
  const LookupRate first  = write_hit_pass(env, lanes, &wrapped);
  const LookupRate second = write_hit_pass(env, lanes, &wrapped);
  const uint32_t missed =
      env.slice_counter(0, reg::SL_MISS) + env.slice_counter(1, reg::SL_MISS) - misses;
  for (const LookupRate* pass : {&first, &second})
    std::printf("write-hit lookups per cycle, %s: slice 0 %.3f, slice 1 %.3f, AW to B %.1f "
                "cycles on average over %llu writes, target 0.85 of one per cycle for new dirty "
                "bits, measured by make test\n",
                pass == &first ? "new dirty bits" : "sectors already dirty", pass->rate[0],
                pass->rate[1], pass->b_latency, static_cast<unsigned long long>(pass->writes));

  env.checker().check(!wrapped, "the write stream ran past its clean region");
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);
  for (unsigned slice = 0; slice < 2; ++slice)
    env.checker().check(first.rate[slice] >= 0.85,
                        "slice %u: %.3f write-hit lookups per cycle that set new dirty bits, "
                        "below 0.85", slice, first.rate[slice]);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& feature_tests();

// The feature, prefetch, refresh and review-case tests join this list
const std::vector<TestEntry>& perf_tests() {
  static std::vector<TestEntry> list = {
      {"dr05_write_around_rate", dr05_write_around_rate},
      {"miss_stream_activates", miss_stream_activates},
      {"pointer_chase_far_bytes", pointer_chase_far_bytes},
      {"stream_write_4port", stream_write_4port},
      {"stream_mix_4port", stream_mix_4port},
      {"write_hit_lookup_rate", write_hit_lookup_rate},
  };
  static const bool joined = [] {
    for (const TestEntry& entry : feature_tests()) list.push_back(entry);
    return true;
  }();
  (void)joined;
  return list;
}

}  // namespace bdz
