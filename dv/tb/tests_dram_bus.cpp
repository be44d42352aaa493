// =============================================================================
// tests_dram_bus.cpp : data-bus latencies changed while the cache is idle
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Timing sets
// =============================================================================

struct BusTiming {
  const char* name;
  uint32_t    t_rl;
  uint32_t    t_wl;
  uint32_t    t_rtw;
  uint32_t    t_wtr;
  bool        needs_turnaround = false;
};

constexpr uint16_t T_RL  = reg::T_RCD + 4 * 4;
constexpr uint16_t T_WL  = reg::T_RCD + 4 * 5;
constexpr uint16_t T_WTR = reg::T_RCD + 4 * 11;
constexpr uint16_t T_RTW = reg::T_RCD + 4 * 12;

constexpr unsigned TXNS_PER_PORT = 250;
constexpr unsigned POOL_SIZE     = 48;

// =============================================================================
// Helpers
// =============================================================================

// The register and the four DRAM models change together, so the models take
// the new value from the first command after the APB write completes. Writes
// that raise t_rtw or t_wl or lower t_rl go first, so that every set in
// between keeps t_rtw at least t_rl + 2 - t_wl.
bool set_bus_timing(Env& env, const BusTiming& timing) {
  const DramTiming                             now    = env.dram(0).timing();
  std::array<std::pair<uint16_t, uint32_t>, 4> writes = {{
      {T_RL, timing.t_rl},
      {T_WL, timing.t_wl},
      {T_RTW, timing.t_rtw},
      {T_WTR, timing.t_wtr},
  }};
  auto relaxes = [&now](const std::pair<uint16_t, uint32_t>& write) {
    if (write.first == T_RL) return write.second < now.t_rl;
    if (write.first == T_WL) return write.second > now.t_wl;
    if (write.first == T_RTW) return write.second > now.t_rtw;
    return true;
  };
  std::stable_partition(writes.begin(), writes.end(), relaxes);

  for (const auto& write : writes) {
    if (!env.checker().check(env.apb_write(write.first, write.second),
                             "timing write at 0x%03x refused", write.first))
      return false;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      DramTiming model = env.dram(channel).timing();
      if (write.first == T_RL) model.t_rl = write.second;
      if (write.first == T_WL) model.t_wl = write.second;
      if (write.first == T_RTW) model.t_rtw = write.second;
      if (write.first == T_WTR) model.t_wtr = write.second;
      env.dram(channel).set_timing(model);
    }
  }
  return true;
}

struct ColumnCount {
  uint64_t reads  = 0;
  uint64_t writes = 0;
  uint64_t beats  = 0;
};

ColumnCount column_count(Env& env) {
  ColumnCount count;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramStats& stats = env.dram(channel).stats();
    count.reads += stats.reads;
    count.writes += stats.writes;
    count.beats += stats.bus_busy_beats;
  }
  return count;
}

// Mixed reads and writes over a small pool, so most of them hit and move data
// on the channels
void run_mixed(Env& env, const TrafficProfile& profile) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  std::array<unsigned, HOST_PORTS>       issued{};
  bool                                   more = true;
  while (more) {
    more = false;
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      if (issued[port] >= TXNS_PER_PORT) continue;
      more = true;
      if (env.host(port).queued() >= 2) continue;
      const bool write = chance(env.random()) >= profile.read_share;
      if (env.submit(port, make_txn(env.random(), profile, write))) ++issued[port];
    }
    env.step();
  }
}

int run_phases(Env& env, const std::vector<BusTiming>& phases) {
  env.reset(8);
  if (!env.wait_ready()) return env.finish();

  TrafficProfile profile;
  profile.read_share    = 0.5;
  profile.incr_share    = 0.8;
  profile.wrap_share    = 0.1;
  profile.narrow_share  = 0.1;
  profile.sparse_strobe = 0.1;
  profile.alloc_hint    = 0.9;
  profile.lock_share    = 0.0;
  profile.ids           = 8;
  for (unsigned index = 0; index < POOL_SIZE; ++index)
    profile.superblocks.push_back(env.random()() % 32768);

  for (const BusTiming& phase : phases) {
    settle(env);
    if (!set_bus_timing(env, phase)) return env.finish();
    const ColumnCount before = column_count(env);

    // WRs issued exactly t_rtw after the last RD of their channel
    std::array<int64_t, CHANNELS> last_read;
    last_read.fill(-1);
    uint64_t turnarounds = 0;
    env.on_cycle = [&] {
      for (unsigned channel = 0; channel < CHANNELS; ++channel) {
        const DramPins& pins = env.dram_pins(channel);
        if (pins.cmd == DRAM_RD) last_read[channel] = env.cycle();
        if (pins.cmd == DRAM_WR && last_read[channel] >= 0 &&
            env.cycle() - last_read[channel] == int64_t(phase.t_rtw))
          ++turnarounds;
      }
    };
    run_mixed(env, profile);
    settle(env);
    env.on_cycle = nullptr;
    const ColumnCount after = column_count(env);

    const uint64_t reads  = after.reads - before.reads;
    const uint64_t writes = after.writes - before.writes;
    std::printf("%s: t_rl %u t_wl %u t_rtw %u t_wtr %u, %llu RD, %llu WR, %llu beats, "
                "%llu WR t_rtw after a RD\n",
                phase.name, phase.t_rl, phase.t_wl, phase.t_rtw, phase.t_wtr,
                static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes),
                static_cast<unsigned long long>(after.beats - before.beats),
                static_cast<unsigned long long>(turnarounds));
    env.checker().check(reads > 100 && writes > 100,
                        "%s: only %llu RD and %llu WR reached the channels", phase.name,
                        static_cast<unsigned long long>(reads),
                        static_cast<unsigned long long>(writes));
    if (phase.needs_turnaround)
      env.checker().check(turnarounds > 0, "%s: no WR was issued t_rtw after a RD", phase.name);
  }

  settle(env);
  set_bus_timing(env, BusTiming{"default", 8, 3, 8, 4});
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================

// Each set keeps t_rtw + t_wl at t_rl + 2 or more, so a WR issued t_rtw after
// a RD has its first beat on the edge after the last read beat or later
int dram_bus_latency_change(Env& env) {
  return run_phases(env, {
                             {"default", 8, 3, 8, 4},
                             {"short latencies", 5, 2, 5, 1},
                             {"long latencies", 14, 9, 7, 2},
                             {"write latency above read", 6, 12, 2, 3},
                         });
}

// t_rtw at its minimum t_rl + 2 - t_wl puts the first beat of a WR issued
// t_rtw after a RD on the edge after the last read beat, so the data bus turns
// with no idle cycle
int dram_bus_short_rtw(Env& env) {
  return run_phases(env, {
                             {"t_rtw at its minimum", 14, 2, 14, 4, true},
                         });
}

const std::vector<TestEntry>& dram_bus_tests() {
  static const std::vector<TestEntry> list = {
      {"dram_bus_latency_change", dram_bus_latency_change},
      {"dram_bus_short_rtw", dram_bus_short_rtw},
  };
  return list;
}

}  // namespace bdz
