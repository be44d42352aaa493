// =============================================================================
// tests.cpp : top-level tests
// =============================================================================

#include "tb/tests.h"

#include <algorithm>
#include <cstdio>
#include <vector>

namespace bdz {

namespace {

// =============================================================================
// Helpers
// =============================================================================

bool start(Env& env) {
  env.reset(8);
  return env.wait_ready();
}

// Loaded bus: random gaps on every channel and far latency around 120 cycles
void stress_timing(Env& env) {
  for (unsigned port = 0; port < HOST_PORTS; ++port) {
    HostTiming& timing = env.host(port).timing();
    timing.addr_rate   = 0.5 + 0.1 * port;
    timing.data_rate   = 0.7 + 0.05 * port;
    timing.rready_rate = 0.6 + 0.1 * port;
    timing.bready_rate = 0.9 - 0.1 * port;
  }
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = 60;
    far.latency_max  = 180;
    far.arready_rate = 0.8;
    far.awready_rate = 0.7;
    far.wready_rate  = 0.8;
    far.rvalid_rate  = 0.8;
    far.bvalid_rate  = 0.8;
  }
}

void quiet_timing(Env& env) {
  for (unsigned port = 0; port < HOST_PORTS; ++port) env.host(port).timing() = HostTiming();
}

// Superblocks scattered over 64 MiB and the top of the address space, with a
// few hot ones repeated so that requests meet on one sector
std::vector<uint64_t> scattered_pool(std::mt19937_64& random, unsigned count, unsigned hot) {
  std::vector<uint64_t> pool;
  for (unsigned index = 0; index < count; ++index) {
    const bool high = index % 16 == 15;
    const uint64_t sb = high ? ((1ull << 33) - 1 - random() % 4096) : random() % 32768;
    pool.push_back(sb);
  }
  for (unsigned index = 0; index < hot; ++index)
    for (unsigned copy = 0; copy < 8; ++copy) pool.push_back(pool[index]);
  return pool;
}

// Random traffic on all four ports until each has issued its share
void run_random(Env& env, const TrafficProfile& profile, unsigned per_port,
                int64_t stop_after = -1) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  std::array<unsigned, HOST_PORTS> issued{};
  const int64_t begin = env.cycle();
  while (true) {
    bool more = false;
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      if (issued[port] >= per_port) continue;
      more = true;
      if (env.host(port).queued() >= 2) continue;
      const bool write = chance(env.random()) >= profile.read_share;
      if (env.submit(port, make_txn(env.random(), profile, write))) ++issued[port];
    }
    if (!more) break;
    if (stop_after >= 0 && env.cycle() - begin >= stop_after) break;
    env.step();
  }
}

void report_slices(Env& env) {
  for (unsigned slice = 0; slice < 2; ++slice) {
    std::printf("slice %u: lookups %u hits %u misses %u allocations %u evictions %u far demand %u "
                "far prefetch %u far written %u\n",
                slice, env.slice_counter(slice, reg::SL_LOOKUP),
                env.slice_counter(slice, reg::SL_HIT), env.slice_counter(slice, reg::SL_MISS),
                env.slice_counter(slice, reg::SL_ALLOC), env.slice_counter(slice, reg::SL_EVICT),
                env.slice_counter(slice, reg::SL_FAR_DMD), env.slice_counter(slice, reg::SL_FAR_PF),
                env.slice_counter(slice, reg::SL_FAR_WR));
  }
}

uint32_t total_evictions(Env& env) {
  return env.slice_counter(0, reg::SL_EVICT) + env.slice_counter(1, reg::SL_EVICT);
}

// =============================================================================
// Functional tests
// =============================================================================

int smoke_write_read(Env& env) {
  if (!start(env)) return env.finish();
  const uint64_t addr = 0x12345000;
  TxnPtr write = make_write(addr, 3, 5, BURST_INCR, 0x11, 0xF, env.random());
  env.submit(0, write);
  env.run_until([&] { return write->done; }, 20000, "the write response");
  TxnPtr read = make_read(addr, 3, 5, BURST_INCR, 0x22, 0x4);
  env.submit(0, read);
  env.run_until([&] { return read->done; }, 20000, "the read data");
  if (read->done && write->done) {
    env.checker().note("write took %lld cycles, read took %lld",
                       static_cast<long long>(write->done_cycle - write->addr_cycle),
                       static_cast<long long>(read->done_cycle - read->addr_cycle));
  }
  env.clean_and_compare();
  return env.finish();
}

int rand_small_mixed(Env& env) {
  if (!start(env)) return env.finish();
  stress_timing(env);
  TrafficProfile profile;
  profile.read_share    = 0.5;
  profile.incr_share    = 0.8;
  profile.wrap_share    = 0.1;
  profile.narrow_share  = 0.15;
  profile.sparse_strobe = 0.15;
  profile.alloc_hint    = 0.5;
  profile.ids           = 16;
  profile.superblocks   = scattered_pool(env.random(), 384, 6);

  // A DRAM-tag build holds far more superblocks than the pool, so eight sets
  // get six superblocks each to force evictions there
  if (env.dram_tags()) {
    for (unsigned group = 0; group < 8; ++group) {
      const uint32_t set = uint32_t(env.random()() % env.num_sets());
      for (uint32_t tag = 0; tag < 6; ++tag)
        profile.superblocks.push_back(env.superblock_at(group % 2, set, 0x100 + tag));
    }
  }

  const unsigned txns = env.options().txns ? env.options().txns : 1500;
  run_random(env, profile, txns);
  env.drain();
  report_slices(env);
  env.checker().check(total_evictions(env) > 0, "no eviction happened");
  env.clean_and_compare();
  return env.finish();
}

int rand_bursts(Env& env) {
  if (!start(env)) return env.finish();
  stress_timing(env);
  TrafficProfile profile;
  profile.read_share    = 0.5;
  profile.incr_share    = 0.4;
  profile.wrap_share    = 0.3;
  profile.max_len       = 31;
  profile.narrow_share  = 0.6;
  profile.unaligned     = 0.6;
  profile.sparse_strobe = 0.4;
  profile.lock_share    = 0.1;
  profile.ids           = 256;
  profile.superblocks   = scattered_pool(env.random(), 96, 4);
  const unsigned txns = env.options().txns ? env.options().txns : 1200;
  run_random(env, profile, txns);
  env.drain();
  report_slices(env);
  env.clean_and_compare();
  return env.finish();
}

// Reset in mid-traffic and again during the initialization, each followed by
// an AXI and an APB access in the first cycle after reset ends
int reset_mid_traffic(Env& env) {
  if (!start(env)) return env.finish();
  stress_timing(env);
  TrafficProfile profile;
  profile.superblocks = scattered_pool(env.random(), 256, 4);
  profile.ids         = 8;

  auto first_cycle_access = [&](const char* which) {
    const uint64_t addr = profile.superblocks[0] * SUPERBLOCK_BYTES + 0x40;
    TxnPtr write = make_write(addr, 1, 5, BURST_INCR, 0x5, 0xF, env.random());
    TxnPtr read  = make_read(addr, 1, 5, BURST_INCR, 0x6, 0x4);
    env.submit(0, write);
    env.submit(1, read);
    env.prime_hosts();
    env.apb_start(false, reg::ID, 0);
    env.checker().check(env.host(0).drive().awvalid && env.host(1).drive().arvalid,
                        "requests not presented in the first cycle after the %s reset", which);
    env.run_until([&] { return !env.apb_busy(); }, 16, "the APB read after reset");
    env.checker().check(env.apb_result() == reg::ID_VALUE,
                        "ID read in the first cycle after the %s reset returned 0x%08x", which,
                        env.apb_result());
    return std::make_pair(write, read);
  };

  auto settle = [&](std::pair<TxnPtr, TxnPtr> access) {
    env.wait_ready();
    stress_timing(env);
    env.run_until([&] { return access.first->done && access.second->done; }, 50000,
                  "the requests of the first cycle after reset");
  };

  // reset with requests of every kind open
  run_random(env, profile, 100000, 4000);
  env.checker().note("reset in mid-traffic: %u reads and %u writes open on port 0",
                     env.host(0).open_reads(), env.host(0).open_writes());
  env.reset(10);
  quiet_timing(env);
  settle(first_cycle_access("mid-traffic"));
  run_random(env, profile, 300);

  // reset again in mid-traffic, and once more while the tags are initialized
  run_random(env, profile, 100000, 2000);
  env.reset(3);
  env.step(env.num_sets() / 2);
  env.reset(4);
  quiet_timing(env);
  settle(first_cycle_access("initialization"));

  run_random(env, profile, 600);
  env.drain();
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Latency
// =============================================================================

struct LatencySample {
  int64_t cycles;
  bool    refreshed;
  bool    activated;
  bool    power_down;
  bool    self_refresh;
};

// One read of one sector, measured from the AR handshake to the first R beat
LatencySample measure_read(Env& env, uint64_t addr) {
  const unsigned channel = place(superblock_of(addr), env.set_w()).channel;
  const DramStats before = env.dram(channel).stats();
  LatencySample sample{};
  sample.power_down = env.dram(channel).power() == DramPower::POWER_DOWN;
  TxnPtr read = make_read(addr, 1, 5, BURST_INCR, 0x3, 0x4);
  env.submit(0, read);
  env.run_until([&] { return read->done; }, 20000, "the latency read");
  const DramStats& after = env.dram(channel).stats();
  sample.cycles = read->first_cycle - read->addr_cycle;

  // a refresh or self-refresh exit that overlaps the read makes it loaded
  const int64_t reach = env.dram(channel).timing().t_rfcab + env.dram(channel).timing().t_xs;
  sample.self_refresh = after.self_refresh_cycles != before.self_refresh_cycles;
  sample.refreshed = env.last_refresh(channel) >= read->addr_cycle - reach || sample.self_refresh;
  sample.activated = after.activates != before.activates;
  return sample;
}

// Superblocks whose sectors 0 to 3 are made present by full-sector writes with
// the allocation hint
std::vector<uint64_t> resident_superblocks(Env& env, unsigned count) {
  std::vector<uint64_t> list;
  for (unsigned index = 0; index < count; ++index) {
    const uint64_t sb = 0x24000 + 3 * index;
    list.push_back(sb);
    env.submit(0, make_write(sb * SUPERBLOCK_BYTES, 7, 5, BURST_INCR, 0x1, 0xF, env.random()));
  }
  env.drain();
  env.step(500);
  return list;
}

int lat_open_row_hit(Env& env) {
  if (!start(env)) return env.finish();
  quiet_timing(env);
  const int64_t bound = 10 + env.dram(0).timing().t_rl;
  int64_t best = INT64_MAX, worst = 0;
  unsigned kept = 0;
  for (uint64_t sb : resident_superblocks(env, 8)) {
    measure_read(env, sb * SUPERBLOCK_BYTES);
    const LatencySample sample = measure_read(env, sb * SUPERBLOCK_BYTES + 64);
    if (sample.refreshed) {
      env.checker().note("superblock 0x%llx: refresh during the read, sample left out",
                         static_cast<unsigned long long>(sb));
      continue;
    }
    ++kept;
    best  = std::min(best, sample.cycles);
    worst = std::max(worst, sample.cycles);
    env.checker().check(!sample.activated, "superblock 0x%llx: open-row hit issued an ACT",
                        static_cast<unsigned long long>(sb));
    env.checker().check(sample.cycles <= bound,
                        "superblock 0x%llx: open-row hit took %lld cycles, target %lld",
                        static_cast<unsigned long long>(sb), static_cast<long long>(sample.cycles),
                        static_cast<long long>(bound));
  }
  env.checker().check(kept >= 4, "only %u samples free of refresh", kept);
  std::printf("open-row read hit latency: %lld to %lld cycles over %u samples, target %lld "
              "(10 + tRL), measured by make test\n",
              static_cast<long long>(best), static_cast<long long>(worst), kept,
              static_cast<long long>(bound));
  env.clean_and_compare();
  return env.finish();
}

int lat_closed_bank_hit(Env& env) {
  if (!start(env)) return env.finish();
  quiet_timing(env);
  const DramTiming& timing = env.dram(0).timing();
  const int64_t bound = 10 + timing.t_rl + timing.t_rcd;
  const std::vector<uint64_t> list = resident_superblocks(env, 16);

  // Self-refresh is turned off, because a channel left idle for sr_idle
  // cycles between its samples would otherwise meet the read in self-refresh.
  env.apb_write(reg::SR_CTRL, 4096u << 16);

  // refresh commands of every channel
  struct RefreshCommand {
    int64_t  cycle;
    unsigned cmd;
    unsigned bank;
  };
  std::array<std::vector<RefreshCommand>, CHANNELS> refreshes;
  env.on_cycle = [&] {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramPins& pins = env.dram_pins(channel);
      if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB || pins.cmd == DRAM_SRX)
        refreshes[channel].push_back({env.cycle(), pins.cmd, pins.bank});
    }
  };

  // A sample is loaded by an all-bank refresh or self-refresh exit still
  // busy at its AR handshake or issued before its first beat, by a per-bank
  // refresh of its own bank within t_rfcpb, or by any per-bank refresh
  // within t_rrd of it. The bank is that of way 0, which an empty set
  // allocates first.
  auto loaded = [&](uint64_t sb, int64_t from, int64_t to) {
    const Placement where = place(sb, env.set_w());
    for (const RefreshCommand& command : refreshes[where.channel]) {
      if (command.cycle > to) continue;
      const int64_t age = from - command.cycle;
      if (command.cmd == DRAM_REFAB && age <= int64_t(timing.t_rfcab)) return true;
      if (command.cmd == DRAM_SRX && age <= int64_t(timing.t_xs)) return true;
      if (command.cmd == DRAM_REFPB && command.bank == where.bank(0) &&
          age <= int64_t(timing.t_rfcpb))
        return true;
      if (command.cmd == DRAM_REFPB && age <= int64_t(timing.t_rrd)) return true;
    }
    return false;
  };

  // after the row idle time (32 cycles) and before power-down (64)
  // then again from power-down
  for (int mode = 0; mode < 2; ++mode) {
    const char* name = mode == 0 ? "closed bank" : "closed bank in power-down";
    int64_t best = INT64_MAX, worst = 0;
    unsigned kept = 0;
    for (uint64_t sb : list) {
      env.step(mode == 0 ? 48 : 400);

      // Refreshes fall due every few hundred cycles and each one takes the
      // channel out of power-down, so the read is started once it is back.
      const unsigned channel = place(sb, env.set_w()).channel;
      if (mode == 1)
        env.run_until([&] { return env.dram(channel).power() == DramPower::POWER_DOWN; }, 2000,
                      "power-down of an idle channel");
      const int64_t issued = env.cycle();
      const LatencySample sample = measure_read(env, sb * SUPERBLOCK_BYTES + 64 * (1 + mode));
      if (sample.self_refresh || loaded(sb, issued, env.cycle())) {
        env.checker().note("superblock 0x%llx: refresh during the read, sample left out",
                           static_cast<unsigned long long>(sb));
        continue;
      }
      ++kept;
      best  = std::min(best, sample.cycles);
      worst = std::max(worst, sample.cycles);
      env.checker().check(sample.activated, "superblock 0x%llx: %s hit issued no ACT",
                          static_cast<unsigned long long>(sb), name);
      if (mode == 1)
        env.checker().check(sample.power_down,
                            "superblock 0x%llx: channel not in power-down after 400 idle cycles",
                            static_cast<unsigned long long>(sb));
      env.checker().check(sample.cycles <= bound, "superblock 0x%llx: %s hit took %lld, target %lld",
                          static_cast<unsigned long long>(sb), name,
                          static_cast<long long>(sample.cycles), static_cast<long long>(bound));
    }
    env.checker().check(kept >= 4, "%s: only %u samples free of refresh", name, kept);
    std::printf("%s read hit latency: %lld to %lld cycles over %u samples, target %lld "
                "(10 + tRL + tRCD), measured by make test\n",
                name, static_cast<long long>(best), static_cast<long long>(worst), kept,
                static_cast<long long>(bound));
  }
  env.on_cycle = nullptr;
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Streaming bandwidth
// =============================================================================

// Each port fills its region with allocating writes, then reads it in a loop
int stream_regions(Env& env, uint64_t spacing, bool check_channels) {
  if (!start(env)) return env.finish();
  quiet_timing(env);
  const uint64_t base   = 0x40000000;
  const uint64_t region = 128 * 1024;
  const unsigned burst  = 512;

  for (uint64_t offset = 0; offset < region; offset += burst)
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      env.submit(port, make_write(base + port * spacing + offset, 15, 5, BURST_INCR, port, 0xF,
                                  env.random()));
  env.drain(400000);
  env.step(2000);

  std::array<uint64_t, HOST_PORTS> next{};
  auto feed = [&]() {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        env.submit(port, make_read(base + port * spacing + next[port], 15, 5, BURST_INCR,
                                   next[port] / burst % 4, 0x4));
        next[port] = (next[port] + burst) % region;
      }
    }
  };

  const int64_t warmup = 3000, window = 30000;
  for (int64_t count = 0; count < warmup; ++count) {
    feed();
    env.step();
  }
  uint64_t beats_before = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) beats_before += env.read_beats(port);
  std::array<DramStats, CHANNELS> before;
  for (unsigned c = 0; c < CHANNELS; ++c) before[c] = env.dram(c).stats();
  for (int64_t count = 0; count < window; ++count) {
    feed();
    env.step();
  }
  uint64_t beats = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) beats += env.read_beats(port);
  beats -= beats_before;

  uint64_t column_reads = 0, refreshes = 0;
  std::array<uint64_t, CHANNELS> per_channel{};
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramStats& after = env.dram(c).stats();
    per_channel[c] = after.reads - before[c].reads;
    column_reads += per_channel[c];
    refreshes += after.refreshes_all_bank - before[c].refreshes_all_bank +
                 after.refreshes_per_bank - before[c].refreshes_per_bank;
  }
  const double share = double(beats) / double(CHANNELS * window);
  std::printf("streaming read bandwidth: %.1f%% of the four channels' peak (%llu beats in %lld "
              "cycles), target 85%%, measured by make test\n",
              100.0 * share, static_cast<unsigned long long>(beats),
              static_cast<long long>(window));
  std::printf("column reads per channel:");
  for (unsigned c = 0; c < CHANNELS; ++c)
    std::printf(" %llu", static_cast<unsigned long long>(per_channel[c]));
  std::printf(", refreshes %llu\n", static_cast<unsigned long long>(refreshes));

  env.checker().check(refreshes > 0, "no refresh ran during the measurement");
  env.checker().check(share >= 0.85, "streaming bandwidth %.1f%% below the 85%% target",
                      100.0 * share);
  if (check_channels) {
    for (unsigned c = 0; c < CHANNELS; ++c)
      env.checker().check(column_reads > 0 && per_channel[c] * 10 >= column_reads,
                          "channel %u carried %llu of %llu column reads", c,
                          static_cast<unsigned long long>(per_channel[c]),
                          static_cast<unsigned long long>(column_reads));
  }

  env.drain();
  env.clean_and_compare();
  return env.finish();
}

int stream_resident_4port(Env& env) { return stream_regions(env, 128 * 1024, false); }

int stream_pow2_spacing(Env& env) { return stream_regions(env, 1024 * 1024, true); }

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& test_list() {
  static std::vector<TestEntry> list = {
      {"smoke_write_read", smoke_write_read},
      {"rand_small_mixed", rand_small_mixed},
      {"rand_bursts", rand_bursts},
      {"reset_mid_traffic", reset_mid_traffic},
      {"lat_open_row_hit", lat_open_row_hit},
      {"lat_closed_bank_hit", lat_closed_bank_hit},
      {"stream_resident_4port", stream_resident_4port},
      {"stream_pow2_spacing", stream_pow2_spacing},
  };
  static const bool joined = [] {
    for (const TestEntry& entry : directed_tests()) list.push_back(entry);
    for (const TestEntry& entry : perf_tests()) list.push_back(entry);
    for (const TestEntry& entry : mutant_tests()) list.push_back(entry);
    for (const TestEntry& entry : model_tests()) list.push_back(entry);
    for (const TestEntry& entry : tag_pipe_tests()) list.push_back(entry);
    for (const TestEntry& entry : dr27_tests()) list.push_back(entry);
    for (const TestEntry& entry : dr32_tests()) list.push_back(entry);
    for (const TestEntry& entry : clean_share_tests()) list.push_back(entry);
    for (const TestEntry& entry : dt_review_tests()) list.push_back(entry);
    for (const TestEntry& entry : dt_line_tests()) list.push_back(entry);
    for (const TestEntry& entry : dt_perf_tests()) list.push_back(entry);
    for (const TestEntry& entry : chan_wake_tests()) list.push_back(entry);
    for (const TestEntry& entry : dt_order_tests()) list.push_back(entry);
    for (const TestEntry& entry : dram_bus_tests()) list.push_back(entry);
    for (const TestEntry& entry : slot_tests()) list.push_back(entry);
    for (const TestEntry& entry : review_tests()) list.push_back(entry);
    for (const TestEntry& entry : ref_lower_tests()) list.push_back(entry);
    for (const TestEntry& entry : row_wake_tests()) list.push_back(entry);
    for (const TestEntry& entry : pd_refresh_tests()) list.push_back(entry);
    for (const TestEntry& entry : pd_probe_tests()) list.push_back(entry);
    return true;
  }();
  (void)joined;
  return list;
}

}  // namespace bdz
