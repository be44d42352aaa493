// =============================================================================
// tests_pd_probe.cpp : sparse traffic against the power-down rule
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb/directed.h"
#include "tb/power_watch.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

constexpr uint8_t  CACHE_ALL     = 0xF;
constexpr uint32_t SCHED_DEFAULT = 0x00200100;
constexpr uint32_t PD_DEFAULT    = (64u << 16) | 1u;
constexpr uint32_t SR_DEFAULT    = (4096u << 16) | 1u;
constexpr uint32_t CACHE_DEFAULT = 0x413;
constexpr unsigned RESIDENTS     = 4;  // per channel
constexpr unsigned PHASES        = 12;
constexpr uint16_t CH_IDLE       = 0x18;

// =============================================================================
// Settings of a phase
// =============================================================================

struct Phase {
  unsigned postpone    = 8;
  bool     pd_enable   = true;
  unsigned pd_idle     = 64;
  unsigned row_idle    = 32;
  bool     sr_enable   = false;
  unsigned sr_idle     = 4096;
  bool     far_slow    = false;
  bool     prefetch    = true;
  unsigned actions     = 12;
};

unsigned between(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

// The first phase is fixed at pd_idle 17 and row_idle 181, so that a row that
// a write opens outlasts pd_idle by far, with refresh at its reset value and
// self-refresh off
Phase draw_phase(std::mt19937_64& random, unsigned index) {
  Phase phase;
  if (index == 0) {
    phase.pd_idle  = 17;
    phase.row_idle = 181;
    return phase;
  }
  phase.postpone  = between(random, 0, 8);
  phase.pd_enable = random() % 10 != 0;
  switch (random() % 4) {
    case 0:  phase.pd_idle = between(random, 1, 8); break;
    case 1:  phase.pd_idle = between(random, 9, 40); break;
    case 2:  phase.pd_idle = between(random, 41, 200); break;
    default: phase.pd_idle = between(random, 201, 600); break;
  }
  phase.row_idle  = random() % 2 ? between(random, 4, 40) : between(random, 120, 255);
  phase.sr_enable = random() % 5 < 2;
  phase.sr_idle   = between(random, 200, 3000);
  phase.far_slow  = random() % 2;
  phase.prefetch  = random() % 3 != 0;
  phase.actions   = between(random, 10, 16);
  return phase;
}

// =============================================================================
// Pools
// =============================================================================

// Resident superblocks per channel and fresh ones for misses, in sets that
// hold data
struct Pools {
  std::array<std::vector<uint64_t>, CHANNELS> resident;
  std::array<std::vector<uint64_t>, CHANNELS> fresh;
  std::array<size_t, CHANNELS>                next_fresh{};
};

Pools make_pools(Env& env) {
  Pools pools;
  for (uint64_t sb = 0x31000; ; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (env.reserved(where.set)) continue;
    auto& list = pools.resident[where.channel];
    if (list.size() < RESIDENTS) list.push_back(sb);
    bool full = true;
    for (const auto& each : pools.resident) full = full && each.size() >= RESIDENTS;
    if (full) break;
  }
  for (uint64_t sb = 0x52000; ; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (env.reserved(where.set)) continue;
    auto& list = pools.fresh[where.channel];
    if (list.size() < 400) list.push_back(sb);
    bool full = true;
    for (const auto& each : pools.fresh) full = full && each.size() >= 400;
    if (full) break;
  }
  return pools;
}

uint64_t next_fresh(Pools& pools, unsigned channel) {
  const auto& list = pools.fresh[channel];
  return list[pools.next_fresh[channel]++ % list.size()];
}

// =============================================================================
// Traffic
// =============================================================================

enum Action {
  WRITE_OPEN,     // full sector, every hint, to a resident superblock
  READ_RESIDENT,  // open row or closed bank
  READ_MISS,      // allocating read of a fresh superblock
  PARTIAL_ABSENT, // sparse write of a fresh sector, a read-merge-write
  WRITE_NEW_ROW,  // full sector of a fresh superblock
  ROW_HITS,       // a few reads of one resident row
  CLEAN_ONE,      // range clean of a resident superblock
  ACTIONS
};

struct Counts {
  std::array<unsigned, ACTIONS> actions{};
  unsigned refused   = 0;
  unsigned lowerings = 0;  // lowerings that left a debt above the new P
};

void act(Env& env, Pools& pools, Action action, std::vector<TxnPtr>& open,
         Counts& counts) {
  std::mt19937_64& random = env.random();
  const unsigned channel  = unsigned(random() % CHANNELS);
  const auto& residents   = pools.resident[channel];
  const uint64_t resident = residents[random() % residents.size()];
  const unsigned port     = unsigned(resident % HOST_PORTS);
  const unsigned sector   = unsigned(random() % 8);
  TxnPtr txn;
  switch (action) {
    case WRITE_OPEN:
      txn = full_write(env, sector_addr(resident, sector), CACHE_ALL, 0, 0x11);
      break;
    case READ_RESIDENT:
      txn = sector_read(sector_addr(resident, sector), NO_ALLOC, 0, 0x12);
      break;
    case READ_MISS:
      txn = sector_read(sector_addr(next_fresh(pools, channel), unsigned(random() % 32)),
                        READ_ALLOC, 0, 0x13);
      break;
    case PARTIAL_ABSENT: {
      const uint64_t sb = random() % 2 ? resident : next_fresh(pools, channel);
      txn = full_write(env, sector_addr(sb, 8 + unsigned(random() % 24)), WRITE_ALLOC, 0, 0x14);
      for (uint32_t& strobe : txn->wstrb) strobe &= uint32_t(random()) | 1u;
      break;
    }
    case WRITE_NEW_ROW:
      txn = full_write(env, sector_addr(next_fresh(pools, channel), unsigned(random() % 32)),
                       WRITE_ALLOC, 0, 0x15);
      break;
    case ROW_HITS: {
      for (unsigned index = 0; index < 3; ++index) {
        TxnPtr read = sector_read(sector_addr(resident, (sector + index) % 8), NO_ALLOC, 0, 0x16);
        if (env.submit(port, read)) open.push_back(read);
        env.step(between(random, 2, 20));
      }
      ++counts.actions[action];
      return;
    }
    case CLEAN_ONE:
      env.drain();
      env.maint_range(resident, resident);
      if (env.maint_start(false, true) >= 0) env.maint_wait(40000);
      ++counts.actions[action];
      return;
    default:
      return;
  }
  if (!env.submit(port, txn)) {
    ++counts.refused;
    return;
  }
  open.push_back(txn);
  ++counts.actions[action];
}

Action draw_action(std::mt19937_64& random) {
  static const unsigned WEIGHTS[ACTIONS] = {5, 5, 4, 2, 2, 2, 1};
  unsigned total = 0;
  for (unsigned weight : WEIGHTS) total += weight;
  unsigned pick = unsigned(random() % total);
  for (unsigned index = 0; index < ACTIONS; ++index) {
    if (pick < WEIGHTS[index]) return Action(index);
    pick -= WEIGHTS[index];
  }
  return WRITE_OPEN;
}

unsigned draw_gap(std::mt19937_64& random) {
  switch (random() % 8) {
    case 0:
    case 1:  return between(random, 4, 60);
    case 2:
    case 3:
    case 4:  return between(random, 60, 500);
    default: return between(random, 500, 3500);
  }
}

// Quiet ports and far memory, so that settings may change (section 13.5)
void quiet(Env& env, std::vector<TxnPtr>& open) {
  wait_all(env, open, 200000, "the phase's requests");
  open.clear();
  settle(env, 64);
}

void set_far(Env& env, bool slow) {
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = slow ? 400 : 90;
    far.latency_max  = slow ? 1500 : 150;
  }
}

int most_debt(Env& env) {
  int most = DRAM_DEBT_MIN;
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      most = std::max(most, env.dram(channel).refresh_debt(bank));
  return most;
}

// =============================================================================
// Test
// =============================================================================

// Phases of sparse traffic with long idle gaps, each under its own refresh,
// power-down, row idle, self-refresh and far latency settings, with the
// power watch on throughout. Every flagged run fails.
int pd_idle_refresh_rand(Env& env) {
  if (!begin(env)) return env.finish();
  std::mt19937_64& random = env.random();
  Pools pools = make_pools(env);

  // four sectors of each resident superblock, written with every hint
  std::vector<TxnPtr> open;
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    for (uint64_t sb : pools.resident[channel])
      for (unsigned sector = 0; sector < 8; sector += 2) {
        TxnPtr write = make_write(sector_addr(sb, sector), 3, 5, BURST_INCR, 0x10, CACHE_ALL,
                                  random);
        if (env.submit(unsigned(sb % HOST_PORTS), write)) open.push_back(write);
      }
  quiet(env, open);

  PowerWatch watch(env);
  auto set = [&](uint16_t addr, uint32_t data) {
    env.checker().check(watch.write(addr, data), "write of 0x%03x refused", addr);
  };
  unsigned pde_fill = 0, pde_fill_owed = 0;
  watch.on_flag = [&](const PowerCase& found) {
    env.checker().check(false, "channel %u powered up and idle past cycle %lld (pd_idle %u, idle "
                        "from %lld, no refresh forced, self-refresh not due)",
                        found.channel, static_cast<long long>(found.due), found.pd_idle,
                        static_cast<long long>(found.idle_from));
  };
  watch.on_close = [&](const PowerCase& found) {
    std::printf("[%8lld] power case: %s\n", static_cast<long long>(env.cycle()),
                PowerWatch::describe(found).c_str());
  };
  watch.on_power_down = [&](unsigned channel, bool owed, bool) {
    if (!watch.fill_open(channel)) return;
    ++pde_fill;
    pde_fill_owed += owed;
  };
  watch.install();

  // CH_IDLE and the DRAM models' powered-up NOP cycles, for the figures only
  std::array<uint64_t, CHANNELS> nop_before{};
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    set(reg::CHANNEL_BASE + 0x40 * channel + CH_IDLE, 0);
    nop_before[channel] = env.dram(channel).stats().idle_cycles;
  }

  Counts counts;
  unsigned postpone = 8;
  for (unsigned index = 0; index < PHASES; ++index) {
    const Phase phase = draw_phase(random, index);

    // A lowering from a high P after a long sleep leaves debts to repay
    if (phase.postpone + 4 <= postpone) {
      set(reg::SR_CTRL, SR_DEFAULT & ~1u);
      set(reg::PD_CTRL, (16u << 16) | 1u);
      env.step(between(random, 4000, 9000));
    }
    set(reg::REF_CTRL, phase.postpone);
    if (most_debt(env) > int(std::min(phase.postpone, 8u)) + 1) ++counts.lowerings;
    postpone = phase.postpone;
    set(reg::PD_CTRL, (phase.pd_idle << 16) | (phase.pd_enable ? 1u : 0u));
    set(reg::SR_CTRL, (phase.sr_idle << 16) | (phase.sr_enable ? 1u : 0u));
    set(reg::SCHED_CTRL, (phase.row_idle << 16) | 0x100u);
    set(reg::CACHE_CTRL, 0x403u | (phase.prefetch ? 0x10u : 0u));
    set_far(env, phase.far_slow);
    std::printf("[%8lld] phase %u: ref_postpone %u, pd_enable %d pd_idle %u, row_idle %u, "
                "sr_enable %d sr_idle %u, far latency %s, prefetch %d, %u actions\n",
                static_cast<long long>(env.cycle()), index, phase.postpone, phase.pd_enable,
                phase.pd_idle, phase.row_idle, phase.sr_enable, phase.sr_idle,
                phase.far_slow ? "400 to 1500" : "90 to 150", phase.prefetch, phase.actions);

    for (unsigned step = 0; step < phase.actions; ++step) {
      act(env, pools, draw_action(random), open, counts);
      env.step(draw_gap(random));
    }
    quiet(env, open);
  }

  // defaults back before the final clean
  set(reg::REF_CTRL, 8);
  set(reg::PD_CTRL, PD_DEFAULT);
  set(reg::SR_CTRL, SR_DEFAULT);
  set(reg::SCHED_CTRL, SCHED_DEFAULT);
  set(reg::CACHE_CTRL, CACHE_DEFAULT);
  set_far(env, false);
  env.step(500);
  watch.finish();

  const PowerWatch::Tally total = watch.total();
  std::printf("actions: %u open-row writes, %u resident reads, %u misses, %u partial writes, "
              "%u new-row writes, %u row-hit runs, %u cleans, %u refused; %u lowerings of "
              "ref_postpone left a debt to repay\n",
              counts.actions[WRITE_OPEN], counts.actions[READ_RESIDENT],
              counts.actions[READ_MISS], counts.actions[PARTIAL_ABSENT],
              counts.actions[WRITE_NEW_ROW], counts.actions[ROW_HITS], counts.actions[CLEAN_ONE],
              counts.refused, counts.lowerings);
  std::printf("power watch (slack %lld): %llu powered-up cycles, %llu of them idle, %llu with "
              "pd_enable clear, %llu with a refresh forced, %llu with self-refresh due, %llu under "
              "the rule, %llu past it, %llu past it but for admissions; %llu PDE, %llu ending a judged run, %llu with a refresh "
              "owed, %llu with a row open and a refresh owed, %u with a fill outstanding (%u "
              "owing); judged PDE from %lld to %lld cycles after the rule; %zu runs flagged\n",
              static_cast<long long>(PowerWatch::SLACK),
              static_cast<unsigned long long>(total.up_cycles),
              static_cast<unsigned long long>(total.idle_up),
              static_cast<unsigned long long>(total.pd_off),
              static_cast<unsigned long long>(total.forced),
              static_cast<unsigned long long>(total.sr_due),
              static_cast<unsigned long long>(total.judged),
              static_cast<unsigned long long>(total.excess),
              static_cast<unsigned long long>(total.admitted),
              static_cast<unsigned long long>(total.power_downs),
              static_cast<unsigned long long>(total.pde_judged),
              static_cast<unsigned long long>(total.pde_owed),
              static_cast<unsigned long long>(total.pde_open_owed), pde_fill, pde_fill_owed,
              static_cast<long long>(total.pde_judged ? total.pde_earliest : 0),
              static_cast<long long>(total.pde_judged ? total.pde_latest : 0),
              watch.cases().size());
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const PowerWatch::Tally& part = watch.tally(channel);
    const uint32_t counted = env.channel_counter(channel, CH_IDLE);
    std::printf("  channel %u: %llu powered-up idle cycles, %llu past the rule, %llu PDE; "
                "CH_IDLE %u, %llu powered-up NOP cycles in the DRAM model\n",
                channel, static_cast<unsigned long long>(part.idle_up),
                static_cast<unsigned long long>(part.excess),
                static_cast<unsigned long long>(part.power_downs), counted,
                static_cast<unsigned long long>(env.dram(channel).stats().idle_cycles -
                                                nop_before[channel]));
  }

  // the cases the rule is about must have been met
  env.checker().check(total.pde_open_owed >= 8,
                      "only %llu judged power-downs with a row open and a refresh owed",
                      static_cast<unsigned long long>(total.pde_open_owed));
  env.checker().check(pde_fill >= 2, "only %u power-downs with a fill outstanding", pde_fill);
  env.checker().check(counts.lowerings >= 1, "no lowering of ref_postpone left a debt to repay");
  env.checker().check(counts.actions[READ_MISS] > 0 && counts.actions[WRITE_OPEN] > 0,
                      "the traffic missed a kind of request");

  watch.remove();
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& pd_probe_tests() {
  static const std::vector<TestEntry> list = {
      {"pd_idle_refresh_rand", pd_idle_refresh_rand},
  };
  return list;
}

}  // namespace bdz
