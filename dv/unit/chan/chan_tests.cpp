// =============================================================================
// chan_tests.cpp : channel scheduler unit tests
// =============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "chan_bench.h"
#include "chan_policy.h"

namespace bdz {
namespace {

// =============================================================================
// Traffic
// =============================================================================

struct Traffic {
  std::vector<unsigned> banks;
  unsigned              rows      = 4;
  unsigned              cols      = 32;
  unsigned              write_pct = 35;
  unsigned              mask_pct  = 25;
  unsigned              hz_pct    = 60;
  unsigned              busy_min  = 200;
  unsigned              busy_max  = 3000;
  unsigned              gap_max   = 600;
  unsigned              long_gap  = 0;  // occasional gap beyond the idle thresholds
  unsigned              long_pct  = 0;
  unsigned              backlog   = 4;
};

std::vector<unsigned> all_banks() {
  std::vector<unsigned> banks;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) banks.push_back(bank);
  return banks;
}

unsigned pick(std::mt19937_64& rng, unsigned low, unsigned high) {
  return low + static_cast<unsigned>(rng() % (high - low + 1));
}

// Rows of a bank are spread over the whole row range
unsigned row_of(unsigned bank, unsigned index) {
  return (bank * 131 + index * 517 + 3) % DRAM_ROWS;
}

ChanRequest random_request(ChanBench& bench, const Traffic& traffic) {
  std::mt19937_64& rng = bench.rng();
  ChanRequest      request;
  request.bank       = traffic.banks[rng() % traffic.banks.size()];
  request.row        = row_of(request.bank, rng() % traffic.rows);
  request.col        = rng() % traffic.cols;
  request.write      = rng() % 100 < traffic.write_pct;
  request.lookup_hit = ((request.bank ^ request.col) & 1) != 0;
  if (request.write) {
    if (rng() % 100 < traffic.mask_pct) {
      request.wmask = static_cast<uint8_t>(rng());
      if (request.wmask == 0xff) request.wmask = 0x7e;
    }
    if (rng() % 100 < traffic.hz_pct) {
      const int slot = bench.take_wslot();
      if (slot >= 0) {
        request.hz_valid = true;
        request.wslot    = static_cast<unsigned>(slot);
      }
    }
  }
  bench.fill_random(request);
  return request;
}

// Bursts of requests at a random rate, separated by idle gaps
void run_traffic(ChanBench& bench, const Traffic& traffic, uint64_t cycles) {
  std::mt19937_64& rng = bench.rng();
  const uint64_t   end = bench.cycle() + cycles;
  while (bench.cycle() < end) {
    const uint64_t busy_end = bench.cycle() + pick(rng, traffic.busy_min, traffic.busy_max);
    const unsigned rate     = pick(rng, 10, 100);
    while (bench.cycle() < busy_end && bench.cycle() < end) {
      if (bench.staged() < traffic.backlog && rng() % 100 < rate)
        bench.push(random_request(bench, traffic), pick(rng, 3, 6));
      bench.step();
    }
    unsigned gap = pick(rng, 0, traffic.gap_max);
    if (traffic.long_gap && rng() % 100 < traffic.long_pct)
      gap = pick(rng, traffic.long_gap, traffic.long_gap * 3 / 2);
    bench.run(gap);
  }
}

ChanSettings random_settings(std::mt19937_64& rng) {
  ChanSettings settings;
  DramTiming&  t = settings.timing;
  t.t_rcd        = pick(rng, 1, 14);
  t.t_rp         = pick(rng, 1, 14);
  t.t_ras        = pick(rng, 1, 30);
  t.t_rc         = pick(rng, 1, 44);
  t.t_rl         = pick(rng, 1, 16);
  t.t_wl         = pick(rng, 2, 6);
  t.t_ccd        = pick(rng, 2, 4);
  t.t_rrd        = pick(rng, 1, 4);
  t.t_faw        = pick(rng, 1, 24);
  t.t_wr         = pick(rng, 1, 14);
  t.t_rtp        = pick(rng, 1, 6);
  t.t_wtr        = pick(rng, 1, 8);
  t.t_rtw        = pick(rng, std::max(1, int(t.t_rl) + 2 - int(t.t_wl)), 16);
  t.t_rfcab      = pick(rng, 1, 320);
  t.t_rfcpb      = pick(rng, 1, 144);
  t.t_refi       = pick(rng, std::max(400u, 3 * t.t_rfcab), 3510);
  t.t_xp         = pick(rng, 1, 8);
  t.t_xs         = pick(rng, 1, 340);
  t.t_cke        = pick(rng, 1, 6);

  settings.age_cap      = pick(rng, 0, 512);
  settings.row_idle     = pick(rng, 1, 64);
  settings.wr_hi        = pick(rng, 2, 40);
  settings.wr_lo        = pick(rng, 0, settings.wr_hi - 1);
  settings.ref_postpone = pick(rng, 0, 10);
  settings.pd_enable    = rng() & 1;
  settings.pd_idle      = pick(rng, 8, 200);
  settings.sr_enable    = rng() & 1;
  settings.sr_idle      = pick(rng, 300, 3000);
  return settings;
}

// =============================================================================
// Test context
// =============================================================================

struct Context {
  uint64_t seed;
  int      only_run;
  Checker* checker;
  int64_t* clock;

  std::unique_ptr<ChanBench> bench(const ChanSettings& settings, uint64_t salt = 0) {
    auto made = std::make_unique<ChanBench>(*checker, clock, seed * 7919 + salt, settings);
    made->reset(pick(made->rng(), 2, 8));
    return made;
  }
};

void close(ChanBench& bench, const char* label, uint64_t drain_limit = 0) {
  if (drain_limit == 0) drain_limit = 2 * bench.settings().channel_bound() + 20000;
  bench.drain(drain_limit);
  bench.finish();
  bench.print_summary(label);
}

// =============================================================================
// Tests
// =============================================================================

void chan_rand_default(Context& context) {
  ChanSettings settings;
  auto         bench = context.bench(settings);
  Traffic      traffic;
  traffic.banks        = all_banks();
  traffic.long_gap     = 4600;
  traffic.long_pct     = 8;
  std::mt19937_64& rng = bench->rng();
  for (unsigned phase = 0; phase < 8; ++phase) {
    bench->set_row_hold(static_cast<uint16_t>(rng() & rng()));
    bench->set_backpressure(phase % 2 ? Backpressure::RANDOM : Backpressure::NONE, 85);
    run_traffic(*bench, traffic, 25000);
  }
  bench->set_row_hold(0);
  close(*bench, "chan_rand_default");
  context.checker->check(bench->stats().accepted > 5000, "only %" PRIu64 " requests",
                         bench->stats().accepted);
}

void chan_rand_timings(Context& context) {
  for (unsigned run = 0; run < 8; ++run) {
    if (context.only_run >= 0 && static_cast<unsigned>(context.only_run) != run) continue;
    std::mt19937_64    rng(context.seed * 104729 + 17 * run);
    const ChanSettings settings = random_settings(rng);
    std::printf("chan_rand_timings: run %u: %s\n", run, settings.describe().c_str());
    auto    bench = context.bench(settings, run + 1);
    Traffic traffic;
    traffic.banks    = all_banks();
    traffic.rows     = 1 + run % 6;
    traffic.long_gap = settings.sr_idle + 200;
    traffic.long_pct = 5;
    for (unsigned phase = 0; phase < 5; ++phase) {
      bench->set_row_hold(static_cast<uint16_t>(rng() & rng() & rng()));
      bench->set_backpressure(phase % 2 ? Backpressure::RANDOM : Backpressure::NONE, 80);
      run_traffic(*bench, traffic, 8000);
    }
    bench->set_row_hold(0);
    char label[48];
    std::snprintf(label, sizeof label, "chan_rand_timings run %u", run);
    close(*bench, label);
  }
}

// One bank streams row hits while refresh falls due under it
void chan_row_hit_refresh(Context& context) {
  const unsigned bank = 5;
  const unsigned row  = 100;
  for (unsigned postpone : {8u, 3u, 1u}) {
    ChanSettings settings;
    settings.ref_postpone  = postpone;
    auto             bench = context.bench(settings, postpone);
    std::mt19937_64& rng   = bench->rng();
    const unsigned   ticks = postpone + 5;
    const uint64_t   start = bench->cycle();
    const uint64_t   end   = start + settings.timing.t_init + ticks * settings.timing.t_refi;
    unsigned         col   = 0;
    while (bench->cycle() < end) {
      if (bench->staged() < 3) {
        ChanRequest request;
        request.bank  = bank;
        request.row   = row;
        request.col   = col++ % DRAM_COLUMNS;
        request.write = rng() % 100 < 20;
        bench->fill_random(request);
        bench->push(request, 3);
      }
      bench->step();
    }
    char label[48];
    std::snprintf(label, sizeof label, "chan_row_hit_refresh P=%u", postpone);
    close(*bench, label);

    const DramStats& dram    = bench->dram().stats();
    const int        most    = dram.max_refresh_debt[bank];
    const uint64_t   refresh = bench->stats().refpb[bank] + dram.refreshes_all_bank;
    std::printf("%s: bank %u owed at most %d, refreshed %" PRIu64 " times, %" PRIu64 " activates\n",
                label, bank, most, refresh, bench->stats().acts[bank]);
    context.checker->check(most <= static_cast<int>(postpone) + 1, "%s: bank %u owed %d refreshes",
                           label, bank, most);
    if (postpone >= 1)
      context.checker->check(most >= 2, "%s: the stream bank never postponed a refresh", label);
    context.checker->check(refresh + postpone + 2 >= ticks,
                           "%s: bank %u refreshed %" PRIu64 " times in %u intervals", label, bank,
                           refresh, ticks);
    context.checker->check(bench->stats().acts[bank] >= 2,
                           "%s: the stream never reopened its row after a refresh", label);
  }
}

// Few columns, many collisions, reordering encouraged by the settings
void chan_same_column_order(Context& context) {
  for (unsigned variant = 0; variant < 2; ++variant) {
    ChanSettings settings;
    if (variant == 1) {
      settings.age_cap  = 8;
      settings.row_idle = 4;
      settings.wr_hi    = 4;
      settings.wr_lo    = 1;
    }
    auto             bench = context.bench(settings, variant + 1);
    std::mt19937_64& rng   = bench->rng();
    Traffic          traffic;
    traffic.banks     = {2, 9};
    traffic.rows      = 2;
    traffic.cols      = 4;
    traffic.write_pct = 50;
    traffic.mask_pct  = 50;
    traffic.gap_max   = 40;
    traffic.backlog   = 8;
    run_traffic(*bench, traffic, 40000);

    // Directed: write, read, masked write, read of one column, with a row
    // conflict in the same bank between them
    for (unsigned round = 0; round < 200; ++round) {
      const unsigned col = rng() % 4;
      for (unsigned step = 0; step < 5; ++step) {
        ChanRequest request;
        request.bank  = 2;
        request.row   = row_of(2, step == 2 ? 1 : 0);
        request.col   = col;
        request.write = step == 0 || step == 3;
        if (step == 3) request.wmask = static_cast<uint8_t>(0x5a ^ (rng() & 0x0f));
        bench->fill_random(request);
        bench->push(request, 1);
      }
      bench->run(pick(rng, 0, 12));
    }
    char label[48];
    std::snprintf(label, sizeof label, "chan_same_column_order variant %u", variant);
    close(*bench, label);
    const auto& stats = bench->stats();
    context.checker->check(stats.raw_pairs > 500 && stats.war_pairs > 500 && stats.waw_pairs > 500,
                           "%s: too few same-column pairs", label);
  }
}

void chan_backpressure(Context& context) {
  ChanSettings settings;
  auto         bench = context.bench(settings);
  Traffic      traffic;
  traffic.banks     = all_banks();
  traffic.write_pct = 25;
  traffic.gap_max   = 200;
  traffic.backlog   = 8;
  bench->set_backpressure(Backpressure::LONG);

  // At least 60,000 cycles, and on until the goal is met or 240,000 cycles
  // have passed
  const uint64_t start = bench->cycle();
  const auto     met   = [&] {
    return bench->refused_beats() > 10000 && bench->stats().reads_done > 2000;
  };
  while (bench->cycle() - start < 60000 || (!met() && bench->cycle() - start < 240000))
    run_traffic(*bench, traffic, 5000);
  std::printf("chan_backpressure: %" PRIu64 " cycles of traffic\n", bench->cycle() - start);
  bench->set_backpressure(Backpressure::NONE);
  close(*bench, "chan_backpressure");
  context.checker->check(met(),
                         "read return held off for %" PRIu64 " cycles over %" PRIu64 " reads",
                         bench->refused_beats(), bench->stats().reads_done);
}

// Idle channel, then idle after traffic with rows held open
void chan_idle_refresh(Context& context) {
  ChanSettings settings;
  settings.pd_enable      = false;
  settings.sr_enable      = false;
  auto              bench = context.bench(settings);
  const DramTiming& t     = settings.timing;

  const unsigned ticks = 12;
  bench->run(t.t_init + ticks * t.t_refi + 300);
  const DramStats& dram = bench->dram().stats();
  int              most = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    most = std::max(most, dram.max_refresh_debt[bank]);
  std::printf("chan_idle_refresh: idle %u intervals: REFAB %" PRIu64 ", REFPB %" PRIu64
              ", debt at most %d\n",
              ticks, dram.refreshes_all_bank, dram.refreshes_per_bank, most);
  context.checker->check(dram.refreshes_all_bank + 1 >= ticks && dram.refreshes_all_bank <= ticks,
                         "idle: %" PRIu64 " REFAB in %u intervals", dram.refreshes_all_bank, ticks);
  context.checker->check(dram.refreshes_per_bank == 0, "idle: %" PRIu64 " REFPB",
                         dram.refreshes_per_bank);
  context.checker->check(most <= 1, "idle: a bank owed %d refreshes", most);

  // Rows held open after traffic: the held banks postpone until forced, and
  // stay near the limit while held, and the other banks are refreshed
  const uint16_t held     = 0x0482;
  const unsigned postpone = settings.postpone();
  Traffic        traffic;
  traffic.banks = all_banks();
  bench->set_row_hold(held);
  run_traffic(*bench, traffic, 6000);
  bench->drain(2 * settings.channel_bound());
  uint16_t held_open = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if ((held >> bank & 1) && bench->dram().bank_open(bank)) held_open |= 1u << bank;
  context.checker->check(held_open != 0, "held: no held row open after traffic");

  std::array<int, DRAM_BANKS> held_most;
  held_most.fill(INT_MIN);
  for (uint64_t i = 0; i < (postpone + 6) * uint64_t(t.t_refi); ++i) {
    bench->step();
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      held_most[bank] = std::max(held_most[bank], bench->dram().refresh_debt(bank));
  }
  int held_final = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    if (!(held >> bank & 1)) held_final = std::max(held_final, bench->dram().refresh_debt(bank));
    if (held_open >> bank & 1)
      context.checker->check(held_most[bank] >= static_cast<int>(postpone) + 1,
                             "held: bank %u owed at most %d with its row held, P + 1 = %u", bank,
                             held_most[bank], postpone + 1);
  }
  std::printf("chan_idle_refresh: rows held in banks %04x, open %04x, debt at most", held,
              held_open);
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) std::printf(" %d", held_most[bank]);
  std::printf("\n");
  context.checker->check(held_final <= 1, "held: a bank not held owes %d refreshes", held_final);

  // Hold released: all-bank refresh again
  bench->set_row_hold(0);
  const uint64_t before = dram.refreshes_all_bank;
  bench->run(10 * t.t_refi);
  int final_most = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    final_most = std::max(final_most, bench->dram().refresh_debt(bank));
  context.checker->check(dram.refreshes_all_bank >= before + 7,
                         "idle after the hold: %" PRIu64 " REFAB in 10 intervals",
                         dram.refreshes_all_bank - before);
  context.checker->check(final_most <= 1, "idle after the hold: a bank owes %d refreshes",
                         final_most);
  close(*bench, "chan_idle_refresh");
}

// Row hits over four banks, a new row every 32 sectors
void chan_stream_util(Context& context) {
  ChanSettings          settings;
  auto                  bench   = context.bench(settings);
  const unsigned        banks[] = {0, 5, 10, 15};
  std::vector<unsigned> rows    = {7, 300, 900, 1500};
  unsigned              next    = 0;
  const auto            feed    = [&](bool write) {
    if (bench->staged() >= 4) return;
    const unsigned lane = next % 4;
    const unsigned col  = (next / 4) % DRAM_COLUMNS;
    ChanRequest    request;
    request.bank  = banks[lane];
    request.row   = rows[lane];
    request.col   = col;
    request.write = write;
    bench->fill_random(request);
    bench->push(request, 3);
    ++next;
    if (col == DRAM_COLUMNS - 1 && lane == 3)
      for (unsigned& row : rows) row = (row + 1) % DRAM_ROWS;
  };

  double utilization[2] = {};
  for (unsigned pass = 0; pass < 2; ++pass) {
    const bool     write  = pass == 1;
    const unsigned warm   = 3000;
    const unsigned window = 40000;
    for (unsigned i = 0; i < warm; ++i) {
      feed(write);
      bench->step();
    }
    const uint64_t beats = bench->dram().stats().bus_busy_beats;
    const uint64_t acts  = bench->dram().stats().activates;
    const uint64_t refs  = bench->dram().stats().refreshes_per_bank;
    for (unsigned i = 0; i < window; ++i) {
      feed(write);
      bench->step();
    }
    const DramStats& dram = bench->dram().stats();
    utilization[pass]     = 100.0 * static_cast<double>(dram.bus_busy_beats - beats) / window;
    std::printf(
        "chan_stream_util: %s stream data-bus utilization %.1f%% over %u cycles "
        "(%" PRIu64 " ACT, %" PRIu64 " REFPB), target 85%%\n",
        write ? "write" : "read", utilization[pass], window, dram.activates - acts,
        dram.refreshes_per_bank - refs);
    bench->drain(2 * settings.channel_bound());
  }
  close(*bench, "chan_stream_util");
  context.checker->check(utilization[0] >= 85.0, "read stream utilization %.1f%% below 85%%",
                         utilization[0]);
}

void chan_power_states(Context& context) {
  struct Variant {
    bool     pd;
    bool     sr;
    unsigned pd_idle;
    unsigned sr_idle;
    unsigned postpone;
    unsigned refi;
  };
  const Variant variants[] = {
      {true, false, 40, 4096, 2, 700},
      {true, true, 30, 800, 8, 1755},
      {false, true, 64, 500, 8, 1755},
  };
  unsigned index = 0;
  for (const Variant& variant : variants) {
    ChanSettings settings;
    settings.pd_enable     = variant.pd;
    settings.sr_enable     = variant.sr;
    settings.pd_idle       = variant.pd_idle;
    settings.sr_idle       = variant.sr_idle;
    settings.ref_postpone  = variant.postpone;
    settings.timing.t_refi = variant.refi;
    auto             bench = context.bench(settings, ++index);
    std::mt19937_64& rng   = bench->rng();
    char             label[48];
    std::snprintf(label, sizeof label, "chan_power_states variant %u", index);

    // A held row stays open across power-down
    if (variant.pd) {
      bench->run(settings.timing.t_init + 20);
      bench->set_row_hold(1u << 3);
      ChanRequest request;
      request.bank = 3;
      request.row  = 77;
      bench->fill_random(request);
      bench->push(request);
      bench->drain(settings.channel_bound());
      const uint64_t refreshes = bench->dram().stats().refreshes_all_bank;
      for (unsigned i = 0; i < 2000 && bench->dram().power() == DramPower::UP; ++i) bench->step();
      const bool down = bench->dram().power() == DramPower::POWER_DOWN;
      context.checker->check(down, "%s: no power-down with one row held", label);
      if (down && bench->dram().stats().refreshes_all_bank == refreshes)
        context.checker->check(bench->dram().bank_open(3) && bench->dram().open_row(3) == 77,
                               "%s: held row of bank 3 closed before power-down", label);
      bench->set_row_hold(0);
    }

    Traffic traffic;
    traffic.banks    = all_banks();
    traffic.busy_min = 20;
    traffic.busy_max = 400;
    traffic.gap_max  = 3 * settings.pd_idle;
    traffic.long_gap = (variant.sr ? variant.sr_idle : 2000) + 400;
    traffic.long_pct = 30;
    // Holds keep the channel out of self-refresh, so every other phase has none
    for (unsigned phase = 0; phase < 4; ++phase) {
      bench->set_row_hold(phase % 2 ? 0 : static_cast<uint16_t>(rng() & rng()));
      run_traffic(*bench, traffic, 12000);
    }
    // Long idle stretch, in which refresh must still be served
    bench->set_row_hold(0);
    bench->drain(2 * settings.channel_bound());
    bench->run(6 * variant.refi);
    close(*bench, label);

    const auto& stats = bench->stats();
    std::printf("%s: PDE %" PRIu64 " PDX %" PRIu64 " SRE %" PRIu64 " SRX %" PRIu64 "\n", label,
                stats.pde, stats.pdx, stats.sre, stats.srx);
    if (variant.pd)
      context.checker->check(stats.pde >= 10 && stats.pdx >= 5,
                             "%s: power-down entered %" PRIu64 " times, left %" PRIu64 " times",
                             label, stats.pde, stats.pdx);
    if (variant.sr)
      context.checker->check(stats.sre >= 3 && stats.srx >= 2,
                             "%s: self-refresh entered %" PRIu64 " times, left %" PRIu64 " times",
                             label, stats.sre, stats.srx);
  }
}

// Resets in mid-traffic, each followed by a request in its first cycle
void chan_reset_traffic(Context& context) {
  ChanSettings     settings;
  auto             bench = context.bench(settings);
  std::mt19937_64& rng   = bench->rng();
  Traffic          traffic;
  traffic.banks   = all_banks();
  traffic.gap_max = 100;
  for (unsigned round = 0; round < 4; ++round) {
    run_traffic(*bench, traffic, pick(rng, 2000, 8000));
    bench->reset(pick(rng, 1, 8));
    ChanRequest first = random_request(*bench, traffic);
    first.write       = round % 2;
    bench->fill_random(first);
    bench->push(first, 0);
    ChanRequest again = first;
    again.write       = !first.write;
    bench->push(again, 0);
  }
  run_traffic(*bench, traffic, 4000);
  close(*bench, "chan_reset_traffic");
}

// Injected flips reach exactly the next WR
void chan_inject(Context& context) {
  ChanSettings settings;
  settings.pd_enable = false;
  settings.sr_enable = false;
  auto bench         = context.bench(settings);
  bench->run(settings.timing.t_init + 10);
  for (unsigned round = 0; round < 4; ++round) {
    const bool double_bit = round % 2;
    bench->inject_next_write(double_bit);
    bench->run(4);
    for (unsigned col = 0; col < 2; ++col) {
      ChanRequest write;
      write.bank  = 4 + round;
      write.row   = 9;
      write.col   = col;
      write.write = true;
      bench->fill_random(write);
      bench->push(write);
      bench->drain(settings.channel_bound());
      ChanRequest read = write;
      read.write       = false;
      bench->push(read);
      bench->drain(settings.channel_bound());
    }
  }
  close(*bench, "chan_inject");
  context.checker->check(bench->stats().injected == 4, "%" PRIu64 " writes injected",
                         bench->stats().injected);
}

// Reads on banks 0 to 7 and writes on banks 8 to 15, with columns apart, so
// that no read and write meet on a bank and only the policy orders them
void chan_sched_policy(Context& context) {
  struct Variant {
    unsigned wr_hi;
    unsigned wr_lo;
    unsigned age_cap;
    bool     watermarks;
  };

  // Writes held behind reads must stay below the cap in the watermark rounds
  const Variant variants[] = {{12, 4, 1000, true}, {24, 8, 256, true}, {16, 6, 64, false}};
  unsigned      index      = 0;
  for (const Variant& variant : variants) {
    ChanSettings settings;
    settings.wr_hi     = variant.wr_hi;
    settings.wr_lo     = variant.wr_lo;
    settings.age_cap   = variant.age_cap;
    settings.pd_enable = false;
    settings.sr_enable = false;
    auto              bench = context.bench(settings, ++index);
    std::mt19937_64&  rng   = bench->rng();
    const DramTiming& t     = settings.timing;
    Checker&          check = *context.checker;
    PolicyMonitor     monitor(check, settings);
    bench->set_observer(&monitor);
    char label[48];
    std::snprintf(label, sizeof label, "chan_sched_policy variant %u", index);
    std::printf("%s: %s\n", label, settings.describe().c_str());
    bench->run(t.t_init + 20);

    const auto request = [&](bool write, unsigned bank, unsigned row, unsigned col) {
      ChanRequest made;
      made.write = write;
      made.bank  = bank;
      made.row   = row;
      made.col   = col;
      bench->fill_random(made);
      bench->push(made, 0);
    };
    const auto read_at  = [&](unsigned lane, unsigned col) {
      request(false, lane % 4, row_of(lane % 4, 0), col % 16);
    };
    const auto write_at = [&](unsigned lane, unsigned col) {
      request(true, 8 + lane % 4, row_of(8 + lane % 4, 0), 16 + col % 16);
    };
    const auto quiet    = [&]() {
      bench->drain(settings.channel_bound());
      bench->run(40);
    };

    // Writes held below wr_hi behind a steady read stream
    for (unsigned round = 0; round < (variant.watermarks ? 4u : 0u); ++round) {
      const int64_t start = static_cast<int64_t>(bench->cycle());
      for (unsigned lane = 0; lane < 4; ++lane) read_at(lane, round);
      unsigned writes = 0;
      unsigned reads  = 4;
      for (unsigned i = 0; i < 3 * settings.wr_hi + 20; ++i) {
        if (bench->staged() < 2) {
          if (i % 3 == 2 && writes + 1 < settings.wr_hi) {
            write_at(writes, writes + round);
            ++writes;
          } else {
            read_at(reads, reads / 4);
            ++reads;
          }
        }
        bench->step();
      }
      quiet();
      int64_t last_read   = -1;
      int64_t first_write = INT64_MAX;
      for (unsigned bank = 0; bank < 12; ++bank) {
        if (bank >= 4 && bank < 8) continue;
        int64_t  accepted = start;
        uint64_t id       = 0;
        while ((id = monitor.find(bank, row_of(bank, 0), accepted, &accepted)) != 0) {
          const int64_t issued = monitor.issued_at(id);
          if (bank < 4) last_read = std::max(last_read, issued);
          if (bank >= 8) first_write = std::min(first_write, issued);
          ++accepted;
        }
      }
      check.check(first_write > last_read,
                  "%s: below wr_hi round %u: first WR at %" PRId64 " before the last RD at %" PRId64,
                  label, round, first_write, last_read);
    }

    // Exactly wr_hi writes start a batch, which ends at wr_lo. In odd rounds
    // the last writes come back to back once reads are waiting, so that the
    // batch is sure to start before its first WR and more writes join it.
    for (unsigned round = 0; round < (variant.watermarks ? 4u : 0u); ++round) {
      const uint64_t batches = monitor.counts().batches;
      const unsigned extra   = round % 2 ? (settings.wr_hi > 16 ? 3 : 6) : 0;
      const unsigned backlog = round % 2 ? 5 : 6;
      unsigned       writes  = 0;
      unsigned       reads   = 0;
      unsigned       after   = 0;
      bool           burst   = false;
      for (unsigned i = 0; i < 4000 && after < 40; ++i) {
        if (bench->staged() == 0) {
          const bool last = writes + 1 >= settings.wr_hi;
          burst           = burst || (extra && last && monitor.queued_reads() >= 4);
          if (writes < settings.wr_hi + extra &&
              ((burst && monitor.queued_reads() >= 3) ||
               ((!extra || !last) && (i % 2 == 1 || monitor.queued_reads() >= backlog)))) {
            write_at(writes, writes + 5 * round);
            ++writes;
          } else if (monitor.queued_reads() < backlog) {
            read_at(reads, reads / 4 + round);
            ++reads;
          }
        }
        if (monitor.counts().batches > batches && monitor.last_batch_closed()) ++after;
        bench->step();
      }
      quiet();
      const bool seen = monitor.counts().batches == batches + 1 && monitor.last_batch_closed();
      check.check(seen, "%s: watermark round %u: %" PRIu64 " write batches, closed %d", label,
                  round, monitor.counts().batches - batches, monitor.last_batch_closed());
      if (seen)
        check.check(monitor.last_batch_length() == settings.wr_hi + extra - settings.wr_lo,
                    "%s: watermark round %u: batch of %u WR from %u writes down to %u", label,
                    round, monitor.last_batch_length(), settings.wr_hi + extra, settings.wr_lo);
    }

    // Row hits ahead of two conflicts, which go oldest first at the age cap
    for (unsigned round = 0; round < 2; ++round) {
      const unsigned bank     = 5;
      const unsigned hit_row  = row_of(bank, round);
      const unsigned rows[2]  = {row_of(bank, 2 + round), row_of(bank, 3 + round)};
      const int64_t  start    = static_cast<int64_t>(bench->cycle());
      const uint64_t refresh  = monitor.refreshes(bank);
      uint64_t       ids[2]   = {};
      int64_t        taken[2] = {-1, -1};
      unsigned       col      = 0;
      const uint64_t limit    = 4 * settings.age_cap + 2000;
      for (uint64_t i = 0; i < limit; ++i) {
        if (i == 40) request(false, bank, rows[0], 3);
        if (i == 50) request(false, bank, rows[1], 4);
        for (unsigned k = 0; k < 2; ++k) {
          int64_t accepted = 0;
          if (!ids[k]) ids[k] = monitor.find(bank, rows[k], start, &accepted);
          if (ids[k] && taken[k] < 0) taken[k] = monitor.issued_at(ids[k]);
        }
        if (taken[0] >= 0 && taken[1] >= 0 && bench->cycle() > static_cast<uint64_t>(taken[1]) + 40)
          break;
        if (bench->staged() == 0 && monitor.queued_reads() < 4) request(false, bank, hit_row, col++ % DRAM_COLUMNS);
        bench->step();
      }
      quiet();

      const bool    refreshed = monitor.refreshes(bank) != refresh;
      const int64_t slack     = POLICY_SETTLE + t.t_ras + t.t_rtp + t.t_rp + t.t_rcd + 16 +
                            (refreshed ? t.t_rfcab + t.t_rp : 0);
      int64_t accepted[2] = {};
      for (unsigned k = 0; k < 2; ++k) monitor.find(bank, rows[k], start, &accepted[k]);
      if (!check.check(taken[0] >= 0 && taken[1] >= 0,
                       "%s: age cap round %u: conflicts issued at %" PRId64 " and %" PRId64, label,
                       round, taken[0], taken[1]))
        continue;
      const int64_t cap = settings.age_cap;
      check.check(taken[0] >= accepted[0] + cap && taken[0] <= accepted[0] + cap + slack,
                  "%s: age cap round %u: first conflict accepted at %" PRId64 " issued at %" PRId64
                  ", expected %" PRId64 " to %" PRId64,
                  label, round, accepted[0], taken[0], accepted[0] + cap, accepted[0] + cap + slack);
      check.check(taken[1] > taken[0] && taken[1] <= accepted[1] + cap + 2 * slack,
                  "%s: age cap round %u: second conflict accepted at %" PRId64 " issued at %" PRId64
                  ", after %" PRId64 " and by %" PRId64,
                  label, round, accepted[1], taken[1], taken[0], accepted[1] + cap + 2 * slack);
      const unsigned hits = monitor.issued_between(bank, hit_row, accepted[0], taken[0]);
      check.check(hits >= settings.age_cap / (4 * t.t_ccd),
                  "%s: age cap round %u: only %u row hits served while the conflict waited %" PRId64
                  " cycles",
                  label, round, hits, taken[0] - accepted[0]);
    }

    // Mixed traffic in bursts, with row conflicts on both sides
    for (unsigned burst = 0; burst < 12; ++burst) {
      const unsigned length    = pick(rng, 300, 1500);
      const unsigned rate      = pick(rng, 30, 100);
      const unsigned write_pct = pick(rng, 10, 70);
      for (unsigned i = 0; i < length; ++i) {
        const size_t queued = monitor.queued_reads() + monitor.queued_writes();
        if (bench->staged() < 2 && queued < 28 && rng() % 100 < rate) {
          const bool     write = rng() % 100 < write_pct;
          const unsigned bank  = (write ? 8 : 0) + rng() % 8;
          const unsigned col   = (write ? 16 : 0) + rng() % 16;
          request(write, bank, row_of(bank, rng() % 3), col);
        }
        bench->step();
      }
      bench->run(pick(rng, 0, 300));
    }

    close(*bench, label);
    monitor.flush();
    monitor.print(label);
    const PolicyMonitor::Counts& counts = monitor.counts();
    const unsigned rounds = variant.watermarks ? 4 : 0;
    // The bench is sure of a batch only with wr_hi + 2 settled writes, which
    // the channel often drains first, so the batch is bounded by its length
    // in the watermark rounds and its RD rule is not required to arm
    check.check(counts.read_armed >= 100 && counts.hit_armed >= 100 && counts.cap_armed >= 2 &&
                    counts.batches >= rounds,
                "%s: too few cycles in which the policy could be broken", label);
    bench->set_observer(nullptr);
  }
}

// Acceptance and WR of one write, and the refreshes around it
class FillWatch : public ChanObserver {
 public:
  explicit FillWatch(unsigned bank) : bank_(bank) {}

  void accepted(uint64_t id, const ChanRequest& request, int64_t cycle) override {
    if (request.write && request.bank == bank_) {
      fill_id     = id;
      accepted_at = cycle;
    }
  }
  void command(const DramPins& pins, uint64_t id, int64_t cycle) override {
    if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) last_refresh = cycle;
    if (pins.cmd == DRAM_REFPB && pins.bank % DRAM_BANKS == bank_) held_refreshed = cycle;
    if (pins.cmd == DRAM_WR && id != 0 && id == fill_id) written_at = cycle;
  }
  void edge_done(int64_t) override {}
  void abandoned() override {}

  void retarget(unsigned bank) {
    bank_          = bank;
    fill_id        = 0;
    accepted_at    = -1;
    written_at     = -1;
    held_refreshed = -1;
  }

  uint64_t fill_id        = 0;
  int64_t  accepted_at    = -1;
  int64_t  written_at     = -1;
  int64_t  last_refresh   = -1;
  int64_t  held_refreshed = -1;

 private:
  unsigned bank_;
};

// Fill writes to a bank held for them, each pushed just after the burst of
// per-bank refreshes that follows a refresh tick
void chan_fill_hold_refresh(Context& context) {
  // The WR of a fill must follow the last R beat of its far read within 64
  // cycles (specification 5.7), and the channel accepts it later than that
  constexpr int64_t  BOUND   = 64;
  constexpr unsigned SAMPLES = 32;

  ChanSettings settings;
  settings.pd_enable     = false;
  settings.sr_enable     = false;
  auto             bench = context.bench(settings);
  std::mt19937_64& rng   = bench->rng();
  Checker&         check = *context.checker;
  FillWatch        watch(0);
  bench->set_observer(&watch);

  unsigned measured = 0, over = 0, held_refreshes = 0;
  int64_t  worst = 0;
  for (unsigned sample = 0; sample < SAMPLES; ++sample) {
    const unsigned bank = (5 * sample + 3) % DRAM_BANKS;
    watch.retarget(bank);
    bench->set_row_hold(static_cast<uint16_t>(1u << bank));

    // Tick, then four quiet cycles after its refresh burst
    const int64_t tick = bench->next_refresh_tick();
    while (static_cast<int64_t>(bench->cycle()) < tick + 2) bench->step();
    while (static_cast<int64_t>(bench->cycle()) < watch.last_refresh + 4) bench->step();
    if (watch.held_refreshed >= 0) ++held_refreshes;

    ChanRequest request;
    request.write = true;
    request.bank  = bank;
    request.row   = row_of(bank, rng() % 4);
    request.col   = rng() % DRAM_COLUMNS;
    bench->fill_random(request);
    bench->push(request, 1);
    for (unsigned i = 0; i < 1000 && watch.written_at < 0; ++i) bench->step();
    if (!check.check(watch.written_at >= 0 && watch.accepted_at >= 0,
                     "sample %u: fill write to bank %u not issued", sample, bank))
      break;

    // Refreshes between the two events are excluded by the rule
    if (watch.last_refresh < watch.accepted_at) {
      const int64_t wait = watch.written_at - watch.accepted_at;
      ++measured;
      worst = std::max(worst, wait);
      if (wait > BOUND) ++over;
      check.check(wait <= BOUND,
                  "sample %u: WR of the fill to held bank %u %" PRId64
                  " cycles after its acceptance, refreshed at %" PRId64 ", accepted at %" PRId64,
                  sample, bank, wait, watch.held_refreshed, watch.accepted_at);
    }
    bench->set_row_hold(0);
    bench->run(pick(rng, 50, 400));
  }
  bench->set_observer(nullptr);
  std::printf("chan_fill_hold_refresh: %u samples, worst %" PRId64 " cycles against %" PRId64
              ", %u over, %u held banks refreshed after a tick\n",
              measured, worst, BOUND, over, held_refreshes);
  close(*bench, "chan_fill_hold_refresh");
  check.check(measured >= SAMPLES / 2, "only %u samples without a refresh", measured);
}

// A held bank keeps an idle channel out of self-refresh for longer than
// sr_idle (specification 11.6), so the fill write that follows is timed as
// with sr_enable clear and must meet the 64 cycles of 5.7
void chan_fill_hold_self_refresh(Context& context) {
  constexpr int64_t BOUND = 64;
  Checker&          check = *context.checker;
  for (unsigned variant = 0; variant < 2; ++variant) {
    ChanSettings settings;
    settings.pd_enable     = variant == 1;
    settings.pd_idle       = 40;
    settings.sr_enable     = true;
    settings.sr_idle       = 300;
    auto             bench = context.bench(settings, variant + 1);
    std::mt19937_64& rng   = bench->rng();
    FillWatch        watch(0);
    bench->set_observer(&watch);
    char label[48];
    std::snprintf(label, sizeof label, "chan_fill_hold_self_refresh variant %u", variant);
    bench->run(settings.timing.t_init + 20);

    unsigned measured = 0, entered = 0;
    int64_t  worst = 0;
    for (unsigned sample = 0; sample < 8; ++sample) {
      const unsigned bank = (7 * sample + 2) % DRAM_BANKS;
      watch.retarget(bank);
      bench->set_row_hold(static_cast<uint16_t>(1u << bank));
      const uint64_t sre_before = bench->stats().sre;
      bench->run(settings.sr_idle + pick(rng, 200, 900));
      check.check(bench->stats().sre == sre_before && bench->dram().power() != DramPower::SELF_REFRESH,
                  "%s sample %u: self-refresh entered with bank %u held", label, sample, bank);

      ChanRequest request;
      request.write = true;
      request.bank  = bank;
      request.row   = row_of(bank, rng() % 4);
      request.col   = rng() % DRAM_COLUMNS;
      bench->fill_random(request);
      bench->push(request, 1);
      for (unsigned i = 0; i < 2000 && watch.written_at < 0; ++i) bench->step();
      if (!check.check(watch.written_at >= 0, "%s sample %u: fill write not issued", label, sample))
        break;
      // The bound is stated with power-down off
      if (watch.last_refresh < watch.accepted_at && !settings.pd_enable) {
        const int64_t wait = watch.written_at - watch.accepted_at;
        ++measured;
        worst = std::max(worst, wait);
        check.check(wait <= BOUND, "%s sample %u: WR of the fill %" PRId64 " cycles after acceptance",
                    label, sample, wait);
      }

      // Without the hold the same idle time ends in self-refresh
      bench->set_row_hold(0);
      for (unsigned i = 0; i < settings.sr_idle + 2000; ++i) {
        bench->step();
        if (bench->dram().power() == DramPower::SELF_REFRESH) break;
      }
      if (bench->dram().power() == DramPower::SELF_REFRESH) ++entered;
    }
    bench->set_observer(nullptr);
    std::printf("%s: %u samples, worst %" PRId64 " cycles against %" PRId64
                ", self-refresh after %u of 8 holds ended\n",
                label, measured, worst, BOUND, entered);
    close(*bench, label);
    if (!settings.pd_enable)
      check.check(measured >= 6, "%s: only %u samples without a refresh", label, measured);
    check.check(entered == 8, "%s: self-refresh after only %u of 8 holds", label, entered);
  }
}

// Commands of an idle channel after its last column command
class IdleWatch : public ChanObserver {
 public:
  struct Event {
    uint8_t cmd;
    int64_t cycle;
  };

  void accepted(uint64_t, const ChanRequest&, int64_t) override {}
  void command(const DramPins& pins, uint64_t, int64_t cycle) override {
    events.push_back({pins.cmd, cycle});
  }
  void edge_done(int64_t) override {}
  void abandoned() override {}

  std::vector<Event> events;
};

// A row left open by a read or write is closed by PREA when self-refresh
// falls due, because sr_idle is below row_idle. The rows are read back after
// SRX on the next round.
void cov_prea_sre(Context& context) {
  constexpr unsigned SR_IDLE  = 64;
  constexpr unsigned ROW_IDLE = 200;
  // Testbench allowance for read return and write data after the column command
  constexpr int64_t  LATE     = 48;
  constexpr unsigned ROUNDS   = 8;
  Checker&           check    = *context.checker;
  for (unsigned variant = 0; variant < 2; ++variant) {
    ChanSettings settings;
    settings.row_idle  = ROW_IDLE;
    settings.sr_enable = true;
    settings.sr_idle   = SR_IDLE;
    settings.pd_enable = variant == 1;
    settings.pd_idle   = 24;
    auto              bench = context.bench(settings, variant + 1);
    std::mt19937_64&  rng   = bench->rng();
    const DramTiming& t     = settings.timing;
    IdleWatch         watch;
    bench->set_observer(&watch);
    char label[40];
    std::snprintf(label, sizeof label, "cov_prea_sre variant %u", variant);
    bench->run(t.t_init + 20);

    // Expected commands from the last column command on
    std::vector<uint8_t> expected = {DRAM_PREA, DRAM_SRE};
    if (settings.pd_enable) expected = {DRAM_PDE, DRAM_PDX, DRAM_PREA, DRAM_SRE};

    std::vector<ChanRequest> written;
    unsigned                 pairs = 0;
    for (unsigned round = 0; round < ROUNDS; ++round) {
      // Keep refresh ticks out of the round
      while (bench->next_refresh_tick() - static_cast<int64_t>(bench->cycle()) <
             static_cast<int64_t>(t.t_xs + SR_IDLE + LATE + 400))
        bench->step();
      watch.events.clear();
      const bool woken = bench->dram().power() == DramPower::SELF_REFRESH;

      // One request per bank, a read of an earlier write or a new write
      std::vector<unsigned> banks = all_banks();
      std::shuffle(banks.begin(), banks.end(), rng);
      banks.resize(pick(rng, 1, 3));
      std::array<int, DRAM_BANKS> row_of_bank;
      row_of_bank.fill(-1);
      for (unsigned bank : banks) {
        std::vector<const ChanRequest*> earlier;
        for (const ChanRequest& old : written)
          if (old.bank == bank) earlier.push_back(&old);
        ChanRequest request;
        if (!earlier.empty() && rng() % 2) {
          request       = *earlier[rng() % earlier.size()];
          request.write = false;
          request.wmask = 0;
        } else {
          request.write = true;
          request.bank  = bank;
          request.row   = row_of(bank, rng() % 4);
          request.col   = rng() % DRAM_COLUMNS;
          if (rng() % 4 == 0) request.wmask = 0x3c;
          bench->fill_random(request);
          written.push_back(request);
        }
        row_of_bank[bank] = static_cast<int>(request.row);
        bench->push(request, 1);
      }
      if (!check.check(bench->drain(settings.channel_bound()), "%s round %u: requests not done",
                       label, round))
        break;

      // Idle into self-refresh, noting which rows were open just before PREA
      std::array<bool, DRAM_BANKS>     open_at_prea{};
      std::array<unsigned, DRAM_BANKS> row_at_prea{};
      bool                             prea_seen = false;
      for (unsigned i = 0; i < SR_IDLE + ROW_IDLE + 1000; ++i) {
        std::array<bool, DRAM_BANKS>     open{};
        std::array<unsigned, DRAM_BANKS> row{};
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
          open[bank] = bench->dram().bank_open(bank);
          row[bank]  = bench->dram().open_row(bank);
        }
        bench->step();
        if (!prea_seen && !watch.events.empty() && watch.events.back().cmd == DRAM_PREA) {
          prea_seen    = true;
          open_at_prea = open;
          row_at_prea  = row;
        }
        if (bench->dram().power() == DramPower::SELF_REFRESH) break;
      }

      // SRX first when woken, then the rows and the last column command
      const auto& events = watch.events;
      if (woken)
        check.check(!events.empty() && events.front().cmd == DRAM_SRX,
                    "%s round %u: first command after the wake is not SRX", label, round);
      size_t last_column = events.size();
      for (size_t i = 0; i < events.size(); ++i)
        if (events[i].cmd == DRAM_RD || events[i].cmd == DRAM_WR) last_column = i;
      if (!check.check(last_column < events.size(), "%s round %u: no column command", label, round))
        break;
      static const char* const names[] = {"NOP", "ACT",   "RD",    "WR",  "PRE", "PREA",
                                          "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
      std::vector<uint8_t> tail;
      std::string          seen;
      for (size_t i = last_column + 1; i < events.size(); ++i) {
        tail.push_back(events[i].cmd);
        seen += std::string(" ") + (events[i].cmd < 12 ? names[events[i].cmd] : "?");
      }
      if (!check.check(tail == expected, "%s round %u: after the last column command%s, not%s",
                       label, round, seen.c_str(),
                       settings.pd_enable ? " PDE PDX PREA SRE" : " PREA SRE"))
        continue;
      ++pairs;

      // PREA after sr_idle idle cycles and before row_idle closed the rows
      const int64_t column = events[last_column].cycle;
      const int64_t prea   = events[events.size() - 2].cycle;
      check.check(prea - column >= SR_IDLE && prea - column <= SR_IDLE + LATE,
                  "%s round %u: PREA %" PRId64 " cycles after the last column command, sr_idle %u",
                  label, round, prea - column, SR_IDLE);
      for (unsigned bank : banks) {
        check.check(open_at_prea[bank] && row_at_prea[bank] == unsigned(row_of_bank[bank]),
                    "%s round %u: row %d of bank %u not open at PREA", label, round,
                    row_of_bank[bank], bank);
      }
    }
    bench->set_observer(nullptr);
    close(*bench, label);
    std::printf("%s: PREA then SRE in %u of %u rounds, SRE %" PRIu64 " SRX %" PRIu64 "\n", label,
                pairs, ROUNDS, bench->stats().sre, bench->stats().srx);
    check.check(pairs == ROUNDS, "%s: PREA then SRE in only %u of %u rounds", label, pairs, ROUNDS);
  }
}

// A hold that rises in the cycle in which the channel would choose SRE, or
// the PREA ahead of it, keeps the channel out of self-refresh (specification
// 11.6). Quiet rounds without a hold give the distance from the WR to each
// command, and the later rounds raise the hold at that distance or up to two
// cycles before it. Variant 1 leaves its row open for PREA.
void chan_hold_rise_sre(Context& context) {
  constexpr unsigned SR_IDLE = 64;
  constexpr unsigned HOLD    = 120;
  constexpr unsigned ROUNDS  = 11;
  constexpr unsigned MEASURE = 3;  // rounds 1 and 2 measure, round 0 settles refresh
  Checker&           check   = *context.checker;
  for (unsigned variant = 0; variant < 2; ++variant) {
    ChanSettings settings;
    settings.sr_enable = true;
    settings.sr_idle   = SR_IDLE;
    settings.pd_enable = variant == 1;
    settings.pd_idle   = 24;
    settings.row_idle  = variant == 1 ? 200 : 8;
    auto              bench = context.bench(settings, variant + 1);
    std::mt19937_64&  rng   = bench->rng();
    const DramTiming& t     = settings.timing;
    IdleWatch         watch;
    bench->set_observer(&watch);
    char label[40];
    std::snprintf(label, sizeof label, "chan_hold_rise_sre variant %u", variant);
    bench->run(t.t_init + 20);

    int64_t  to_sre = -1, to_prea = -1;
    unsigned kept = 0, entered = 0, exact_sre = 0, exact_prea = 0;
    for (unsigned round = 0; round < ROUNDS; ++round) {
      // Keep refresh ticks out of the round
      while (bench->next_refresh_tick() - static_cast<int64_t>(bench->cycle()) <
             static_cast<int64_t>(t.t_xs + SR_IDLE + HOLD + 800))
        bench->step();
      watch.events.clear();

      const unsigned bank = (5 * round + 1) % DRAM_BANKS;
      ChanRequest    request;
      request.write = true;
      request.bank  = bank;
      request.row   = row_of(bank, rng() % 4);
      request.col   = rng() % DRAM_COLUMNS;
      bench->fill_random(request);
      bench->push(request, 1);
      if (!check.check(bench->drain(settings.channel_bound()), "%s round %u: write not done", label,
                       round))
        break;
      int64_t column = -1;
      for (const auto& event : watch.events)
        if (event.cmd == DRAM_WR) column = event.cycle;
      if (!check.check(column >= 0, "%s round %u: no WR", label, round)) break;

      // Quiet rounds: the distances from WR to PREA and SRE must repeat
      if (round < MEASURE) {
        for (unsigned i = 0; i < SR_IDLE + 2000; ++i) {
          bench->step();
          if (bench->dram().power() == DramPower::SELF_REFRESH) break;
        }
        int64_t sre = -1, prea = -1;
        for (const auto& event : watch.events) {
          if (event.cmd == DRAM_SRE) sre = event.cycle;
          if (event.cmd == DRAM_PREA) prea = event.cycle;
        }
        if (!check.check(sre > column, "%s round %u: no SRE after the WR", label, round)) break;
        if (!check.check((prea > column) == (variant == 1), "%s round %u: PREA %s", label, round,
                         variant == 1 ? "missing" : "with the row closed"))
          break;
        if (round == 0) continue;
        if (prea < 0) prea = column - 1;  // no PREA, so nothing to compare
        if (to_sre < 0) {
          to_sre  = sre - column;
          to_prea = prea - column;
        }
        check.check(sre - column == to_sre && prea - column == to_prea,
                    "%s round %u: PREA and SRE %" PRId64 " and %" PRId64
                    " cycles after the WR, %" PRId64 " and %" PRId64 " before",
                    label, round, prea - column, sre - column, to_prea, to_sre);
        continue;
      }

      // The hold is driven from the cycle in which the command would be
      // chosen, or one or two cycles earlier, and neither PREA nor SRE may
      // come until it ends
      const bool    aim_prea = variant == 1 && round >= 7;
      const int64_t early    = (round % 2 == 1) ? 0 : (round % 4 == 0 ? 1 : 2);
      const int64_t rise     = column + (aim_prea ? to_prea : to_sre) - 1 - early;
      if (early == 0) ++(aim_prea ? exact_prea : exact_sre);
      if (!check.check(static_cast<int64_t>(bench->cycle()) <= rise,
                       "%s round %u: write drained after the expected command", label, round))
        break;
      while (static_cast<int64_t>(bench->cycle()) < rise) bench->step();
      check.check(bench->dram().power() != DramPower::SELF_REFRESH,
                  "%s round %u: self-refresh before the hold rose", label, round);
      bench->set_row_hold(static_cast<uint16_t>(1u << bank));
      bench->run(HOLD);
      bench->set_row_hold(0);
      int64_t held = -1;
      uint8_t held_cmd = DRAM_NOP;
      for (const auto& event : watch.events)
        if ((event.cmd == DRAM_SRE || event.cmd == DRAM_PREA) && event.cycle > rise &&
            event.cycle <= rise + HOLD && held < 0) {
          held     = event.cycle;
          held_cmd = event.cmd;
        }
      if (check.check(held < 0, "%s round %u: %s %" PRId64 " cycles after the hold of bank %u rose",
                      label, round, held_cmd == DRAM_SRE ? "SRE" : "PREA", held - rise, bank))
        ++kept;

      // Self-refresh once the hold ends
      for (unsigned i = 0; i < SR_IDLE + 2000; ++i) {
        bench->step();
        if (bench->dram().power() == DramPower::SELF_REFRESH) break;
      }
      if (bench->dram().power() == DramPower::SELF_REFRESH) ++entered;
    }
    bench->set_observer(nullptr);
    close(*bench, label);
    const unsigned holds = ROUNDS - MEASURE;
    char prea_text[32] = "no PREA";
    if (to_prea >= 0) std::snprintf(prea_text, sizeof prea_text, "PREA %" PRId64, to_prea);
    std::printf("%s: WR to SRE %" PRId64
                " cycles (%s), %u of %u holds (%u rising with SRE, %u with PREA) kept both out, "
                "self-refresh after %u\n",
                label, to_sre, prea_text, kept, holds, exact_sre, exact_prea, entered);
    check.check(kept == holds && entered == holds,
                "%s: %u holds kept PREA and SRE out and %u ended in self-refresh, of %u", label,
                kept, entered, holds);
  }
}

// =============================================================================
// Table
// =============================================================================
// Refresh against waiting requests
// =============================================================================

// Every command with its bank, and the request that a column command serves
class CommandLog : public ChanObserver {
 public:
  struct Event {
    uint8_t  cmd;
    unsigned bank;
    uint64_t id;
    int64_t  cycle;
  };

  void accepted(uint64_t id, const ChanRequest&, int64_t cycle) override {
    taken.push_back({DRAM_NOP, 0, id, cycle});
  }
  void command(const DramPins& pins, uint64_t id, int64_t cycle) override {
    events.push_back({pins.cmd, unsigned(pins.bank % DRAM_BANKS), id, cycle});
  }
  void edge_done(int64_t) override {}
  void abandoned() override {}

  void clear() {
    events.clear();
    taken.clear();
  }

  std::vector<Event> events;
  std::vector<Event> taken;
};

// Steps until the DRAM's next refresh tick is exactly ahead cycles away
void run_to_tick(ChanBench& bench, int64_t ahead) {
  while (bench.next_refresh_tick() - static_cast<int64_t>(bench.cycle()) != ahead) bench.step();
}

// A read that wakes a channel from power-down, after a tick in power-down
// left the banks owing a refresh. Its ACT or RD is the first command after
// PDX, at the first legal cycle, and a closed bank's RD follows its ACT by
// tRCD.
void chan_wake_refresh(Context& context) {
  ChanSettings settings;
  settings.sr_enable      = false;
  settings.pd_idle        = 20;
  settings.row_idle       = 255;
  auto              bench = context.bench(settings);
  const DramTiming& t     = settings.timing;
  Checker&          check = *context.checker;
  CommandLog        log;
  bench->set_observer(&log);
  bench->run(t.t_init + 20);

  // The request reaches the channel 3 to 5 cycles after its wake, so it
  // comes before, at or after the first cycle that t_xp allows
  const unsigned open_bank = 3;
  const unsigned open_row  = 77;
  const unsigned leads[]   = {4, 4, 3, 3, 5, 5};
  for (unsigned round = 0; round < 6; ++round) {
    const bool closed = round % 2 == 1;
    char       label[48];
    std::snprintf(label, sizeof label, "chan_wake_refresh round %u (%s)", round,
                  closed ? "closed bank" : "open row");

    // A write opens the row, and the channel powers down before the tick
    run_to_tick(*bench, 100);
    const int64_t tick = bench->next_refresh_tick();
    ChanRequest   write;
    write.write      = true;
    write.bank       = open_bank;
    write.row        = open_row;
    write.col        = round;
    write.lookup_hit = true;
    bench->fill_random(write);
    bench->push(write, 3);
    while (static_cast<int64_t>(bench->cycle()) < tick + 40) bench->step();
    unsigned owing = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      if (bench->dram().refresh_debt(bank) >= 1) ++owing;
    if (!check.check(bench->dram().power() == DramPower::POWER_DOWN &&
                         bench->dram().bank_open(open_bank) && owing >= 1,
                     "%s: not in power-down with the row open and %u banks owing", label, owing))
      break;

    // The read
    log.clear();
    ChanRequest read;
    read.bank       = closed ? 9 : open_bank;
    read.row        = closed ? 500 : open_row;
    read.col        = round;
    read.lookup_hit = true;
    bench->push(read, leads[round]);
    if (!check.check(bench->drain(settings.channel_bound()), "%s: read not done", label)) break;

    int64_t pdx = -1, first = -1, act = -1, rd = -1, refresh = -1;
    uint8_t first_cmd = DRAM_NOP;
    for (const auto& event : log.events) {
      if (event.cmd == DRAM_PDX && pdx < 0) pdx = event.cycle;
      if (pdx >= 0 && event.cycle > pdx && first < 0) {
        first     = event.cycle;
        first_cmd = event.cmd;
      }
      if (event.cmd == DRAM_ACT && act < 0) act = event.cycle;
      if (event.cmd == DRAM_RD && rd < 0) rd = event.cycle;
      if ((event.cmd == DRAM_REFAB || event.cmd == DRAM_REFPB) && refresh < 0)
        refresh = event.cycle;
    }
    const int64_t taken = log.taken.empty() ? -1 : log.taken.front().cycle;
    std::printf("%s: taken %" PRId64 ", PDX %" PRId64 ", ACT %" PRId64 ", RD %" PRId64
                ", first refresh %" PRId64 "\n",
                label, taken, pdx, act, rd, refresh);
    if (!check.check(pdx >= 0 && rd > pdx && taken >= 0, "%s: no PDX before the RD", label))
      break;
    const int64_t earliest = std::max<int64_t>(pdx + t.t_xp, taken + 1);
    check.check(first_cmd == (closed ? DRAM_ACT : DRAM_RD),
                "%s: first command after PDX is %u, not the read's own", label, first_cmd);
    check.check(first == earliest, "%s: first command at %" PRId64 ", earliest legal %" PRId64,
                label, first, earliest);
    if (closed)
      check.check(rd == act + std::max<int64_t>(t.t_rcd, 3),
                  "%s: RD %" PRId64 " cycles after its ACT, tRCD %u", label, rd - act, t.t_rcd);

    // Idle again with rows open that are not held, the channel postpones
    // what it owes and powers down with the rows open (specification 11.5
    // and 11.6). The next tick is more than half an interval away.
    std::array<int, DRAM_BANKS> owed;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) owed[bank] = bench->dram().refresh_debt(bank);
    const uint64_t refreshes =
        bench->dram().stats().refreshes_all_bank + bench->dram().stats().refreshes_per_bank;
    bench->run(t.t_refi / 2);
    unsigned changed = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      if (bench->dram().refresh_debt(bank) != owed[bank]) ++changed;
    const uint64_t later =
        bench->dram().stats().refreshes_all_bank + bench->dram().stats().refreshes_per_bank;
    check.check(later == refreshes && changed == 0,
                "%s: %" PRIu64 " refreshes in the half interval after the read, %u debts changed",
                label, later - refreshes, changed);
    check.check(bench->dram().power() == DramPower::POWER_DOWN &&
                    bench->dram().bank_open(read.bank) && bench->dram().open_row(read.bank) == read.row,
                "%s: not in power-down with the read's row open half an interval later", label);
  }
  bench->set_observer(nullptr);
  close(*bench, "chan_wake_refresh");
}

// An idle channel leaves an open row alone at a refresh tick: the bank
// postpones until row_idle has passed, and a hit in that time finds its row.
void chan_idle_open_row(Context& context) {
  ChanSettings settings;
  settings.pd_enable      = false;
  settings.sr_enable      = false;
  settings.row_idle       = 255;
  auto              bench = context.bench(settings);
  const DramTiming& t     = settings.timing;
  Checker&          check = *context.checker;
  CommandLog        log;
  bench->set_observer(&log);
  bench->run(t.t_init + 20);

  const unsigned bank = 6;
  const unsigned row  = 321;
  for (unsigned round = 0; round < 4; ++round) {
    const bool with_read = round % 2 == 1;
    char       label[48];
    std::snprintf(label, sizeof label, "chan_idle_open_row round %u", round);

    run_to_tick(*bench, 30);
    log.clear();
    ChanRequest write;
    write.write = true;
    write.bank  = bank;
    write.row   = row;
    write.col   = round;
    bench->fill_random(write);
    bench->push(write, 3);
    bench->run(100);
    if (with_read) {
      ChanRequest read;
      read.bank       = bank;
      read.row        = row;
      read.col        = round;
      read.lookup_hit = true;
      bench->push(read, 3);
    }
    bench->run(t.t_refi / 2);

    int64_t  wr = -1, rd = -1, pre = -1, bank_ref = -1;
    unsigned acts = 0;
    for (const auto& event : log.events) {
      if (event.cmd == DRAM_WR && wr < 0) wr = event.cycle;
      if (event.cmd == DRAM_RD && rd < 0) rd = event.cycle;
      if (event.cmd == DRAM_ACT && event.bank == bank) ++acts;
      if (event.cmd == DRAM_PRE && event.bank == bank && pre < 0) pre = event.cycle;
      if ((event.cmd == DRAM_REFAB || (event.cmd == DRAM_REFPB && event.bank == bank)) &&
          bank_ref < 0)
        bank_ref = event.cycle;
    }
    const int64_t last_use = with_read ? rd : wr;
    std::printf("%s: WR %" PRId64 ", RD %" PRId64 ", PRE %" PRId64 ", refresh of the bank %" PRId64
                "\n",
                label, wr, rd, pre, bank_ref);
    if (!check.check(wr >= 0 && (!with_read || rd > wr), "%s: the requests were not served",
                     label))
      break;
    check.check(acts == 1, "%s: %u ACT to the bank, the hit lost its row", label, acts);
    check.check(pre >= last_use + static_cast<int64_t>(settings.row_idle),
                "%s: row closed %" PRId64 " cycles after its last use, row_idle %u", label,
                pre - last_use, settings.row_idle);
    check.check(bank_ref > pre, "%s: the bank was not refreshed after its row closed", label);
  }
  bench->set_observer(nullptr);
  close(*bench, "chan_idle_open_row");
}

// Row-hit events come only from column commands of lookup hits
void chan_row_hit_mark(Context& context) {
  ChanSettings settings;
  settings.pd_enable = false;
  settings.sr_enable = false;
  auto     bench     = context.bench(settings);
  Checker& check     = *context.checker;
  bench->run(settings.timing.t_init + 20);

  // Fills, write-backs and writes to absent sectors, then hits, to one row
  for (const bool mark : {false, true}) {
    const uint64_t before = bench->row_hit_events();
    unsigned       count  = 0;
    for (unsigned col = 0; col < 24; ++col) {
      ChanRequest request;
      request.bank       = 2;
      request.row        = 40;
      request.col        = col;
      request.write      = col % 3 == 0;
      request.lookup_hit = mark;
      bench->fill_random(request);
      bench->push(request, 3);
      bench->run(2);
      ++count;
    }
    bench->drain(settings.channel_bound());
    const uint64_t events = bench->row_hit_events() - before;
    std::printf("chan_row_hit_mark: %s: %u requests, %" PRIu64 " row-hit events\n",
                mark ? "lookup hits" : "no lookup hits", count, events);
    // the first request of the unmarked pass opens the row
    if (mark)
      check.check(events == count, "lookup hits to an open row: %" PRIu64 " row-hit events of %u",
                  events, count);
    else
      check.check(events == 0, "no lookup hit: %" PRIu64 " row-hit events", events);
  }
  close(*bench, "chan_row_hit_mark");
}

// A read of an idle open row, taken around the end of the row's idle time.
// An idle close may be chosen from cycle C - 1 + row_idle on, with C the edge
// of the row's last column command (the row-close check's reading of
// specification 11.8), or later where the DRAM timings bind. A read that
// comes while its row is open, or is announced then and comes within
// WAKE_KEEP cycles, must find the row open: no PRE or ACT to its bank, and
// its RD at the first edge that the timings allow.
void chan_row_idle_arrival(Context& context) {
  struct Variant {
    bool     power_down;
    unsigned row_idle;
    unsigned t_xp;
  };
  const Variant variants[] = {
      {false, 4, 4},  {false, 32, 4}, {false, 200, 4}, {true, 32, 4},
      {true, 32, 1},  {true, 200, 4}, {true, 200, 1},
  };
  // Wake edge against the first cycle of an idle close, in power-down
  const int      wake_offsets[] = {-2, -1, 0, 1, 2, 40, 250};
  const unsigned leads[]        = {3, 4, 5, 6};
  Checker&       check          = *context.checker;

  unsigned next = 0;
  for (const Variant& variant : variants) {
    const unsigned index = next++;
    if (context.only_run >= 0 && static_cast<unsigned>(context.only_run) != index) continue;
    ChanSettings settings;
    settings.pd_enable   = variant.power_down;
    settings.pd_idle     = 16;
    settings.sr_enable   = false;
    settings.row_idle    = variant.row_idle;
    settings.timing.t_xp = variant.t_xp;
    auto              bench = context.bench(settings, index + 1);
    const DramTiming& t     = settings.timing;
    CommandLog        log;
    bench->set_observer(&log);
    char label[64];
    std::snprintf(label, sizeof label, "chan_row_idle_arrival variant %u", index);
    std::printf("%s: %s, row_idle %u, t_xp %u\n", label,
                variant.power_down ? "from power-down" : "powered up", variant.row_idle, t.t_xp);
    bench->run(t.t_init + 20);

    // Rounds: announcement lead (0 for none) and the read's offset
    struct Round {
      unsigned lead;
      bool     announce;
      int      offset;
      bool     write_opener;
    };
    std::vector<Round> rounds;
    if (variant.power_down) {
      unsigned count = 0;
      for (unsigned lead : leads)
        for (int offset : wake_offsets) rounds.push_back({lead, true, offset, count++ % 2 == 0});
    } else {
      for (unsigned lead : {0u, 3u, 6u}) {
        const int last  = lead ? static_cast<int>(lead) + 2 : 3;
        const int first =
            std::max(-3, static_cast<int>(lead) + 2 - static_cast<int>(variant.row_idle));
        for (int offset = first; offset <= last; ++offset)
          for (bool write_opener : {true, false})
            rounds.push_back({lead, lead != 0, offset, write_opener});
      }
    }

    unsigned judged = 0, kept = 0, late = 0, closed_before = 0, placed = 0, resent = 0;
    const int64_t settle_span  = variant.power_down ? variant.row_idle + t.t_rfcab + 300 : 0;
    const int64_t attempt_span = variant.row_idle + (variant.power_down ? 250 : 10) + 150;
    for (size_t number = 0; number < rounds.size(); ++number) {
      const Round&   round = rounds[number];
      const unsigned bank  = number % DRAM_BANKS;
      const unsigned row   = (37 * number + 11) % DRAM_ROWS;
      const unsigned col   = number % DRAM_COLUMNS;

      // The opener, and the wait for the read's cycle, clear of refresh ticks.
      // Once woken, a channel that owes refreshes stays up to pay them, so in
      // power-down it is first woken by a read of another row and left to
      // settle. Should the row still idle out before the wake, the opener is
      // sent again.
      int64_t  column = -1, expiry = 0, push_at = 0;
      bool     ready  = false;
      unsigned tries  = 0;
      while (tries < 3 && !ready) {
        ++tries;
        if (bench->next_refresh_tick() - static_cast<int64_t>(bench->cycle()) <
            settle_span + attempt_span) {
          const int64_t resume = bench->next_refresh_tick() + t.t_rfcab + 100;
          while (static_cast<int64_t>(bench->cycle()) < resume) bench->step();
        }
        if (variant.power_down) {
          const auto settled = [&]() {
            if (bench->dram().power() != DramPower::POWER_DOWN) return false;
            for (unsigned other = 0; other < DRAM_BANKS; ++other)
              if (bench->dram().refresh_debt(other) >= 1) return false;
            return true;
          };
          if (!settled()) {
            ChanRequest scratch;
            scratch.bank = bank;
            scratch.row  = (row + DRAM_ROWS / 2) % DRAM_ROWS;
            bench->push(scratch, 3);
            for (int64_t i = 0; i < settle_span && !settled(); ++i) bench->step();
          }
        }
        log.clear();
        ChanRequest opener;
        opener.write = round.write_opener;
        opener.bank  = bank;
        opener.row   = row;
        opener.col   = col;
        bench->fill_random(opener);
        bench->push(opener, 3);
        column          = -1;
        int64_t opened  = -1;
        for (uint64_t i = 0; i < settings.channel_bound() && column < 0; ++i) {
          bench->step();
          for (const auto& event : log.events) {
            if (event.cmd == DRAM_ACT && event.bank == bank) opened = event.cycle;
            if ((event.cmd == DRAM_RD || event.cmd == DRAM_WR) && !log.taken.empty() &&
                event.id == log.taken.front().id)
              column = event.cycle;
          }
        }
        if (column < 0) break;

        // The read is taken at the first cycle in which an idle close may be
        // chosen, plus the offset, or announced then in power-down. With a
        // small row_idle that cycle is set by the DRAM timings.
        const int64_t recovery = round.write_opener ? t.t_wl + 2 + t.t_wr : t.t_rtp;
        expiry = std::max<int64_t>(column - 1 + variant.row_idle, column + recovery - 1);
        if (opened >= 0) expiry = std::max<int64_t>(expiry, opened + t.t_ras - 1);
        push_at = expiry + round.offset - (variant.power_down ? 0 : round.lead);
        if (static_cast<int64_t>(bench->cycle()) > push_at) break;
        while (static_cast<int64_t>(bench->cycle()) < push_at) bench->step();
        ready = !variant.power_down ||
                (bench->dram().power() == DramPower::POWER_DOWN && bench->dram().bank_open(bank) &&
                 bench->dram().open_row(bank) == row);
      }
      resent += tries - 1;
      if (!check.check(ready,
                       "%s round %zu: opener WR/RD at %" PRId64 ", cycle %" PRId64
                       " not reached in %s with row %u of bank %u open",
                       label, number, column, push_at,
                       variant.power_down ? "power-down" : "time", row, bank))
        continue;
      ++placed;
      ChanRequest read;
      read.bank       = bank;
      read.row        = row;
      read.col        = col;
      read.lookup_hit = true;
      bench->push(read, round.lead, round.announce);
      if (!check.check(bench->drain(settings.channel_bound()), "%s round %zu: read not done",
                       label, number))
        break;

      // What the read met
      const int64_t wake  = round.announce ? push_at : -1;
      const int64_t taken = log.taken.size() >= 2 ? log.taken[1].cycle : -1;
      const uint64_t id   = log.taken.size() >= 2 ? log.taken[1].id : 0;
      int64_t rd = -1, pdx = -1, pre = -1, act = -1;
      for (const auto& event : log.events) {
        if (event.cycle <= column) continue;
        if (event.cmd == DRAM_RD && event.id == id && id != 0) rd = event.cycle;
        if (event.cmd == DRAM_PDX && pdx < 0 && event.cycle >= push_at) pdx = event.cycle;
        if (rd >= 0) continue;
        if (event.cmd == DRAM_PRE && event.bank == bank && pre < 0) pre = event.cycle;
        if (event.cmd == DRAM_ACT && event.bank == bank && act < 0) act = event.cycle;
      }
      if (!check.check(rd >= 0 && taken >= 0, "%s round %zu: no RD for the read", label, number))
        break;
      const bool    kept_open = pre < 0 && act < 0;
      const int64_t arrival   = wake >= 0 ? wake : taken;

      // Powered up, the row idles out before the next round
      if (!variant.power_down) bench->run(variant.row_idle + 60);

      // The row must stay open for a read that comes, or is announced, while
      // it is still open or before it may close
      const bool must_keep = taken - arrival <= static_cast<int64_t>(WAKE_KEEP) &&
                             (variant.power_down || arrival <= expiry || pre < 0 || pre > arrival);
      if (!must_keep) {
        ++closed_before;
        continue;
      }
      ++judged;
      int64_t earliest = std::max<int64_t>(taken + 1, column + t.t_ccd);
      if (round.write_opener) earliest = std::max<int64_t>(earliest, column + t.t_wl + 2 + t.t_wtr);
      if (pdx >= 0) earliest = std::max<int64_t>(earliest, pdx + t.t_xp);
      const bool on_time = rd == earliest;
      if (kept_open && on_time) ++kept;
      if (kept_open && !on_time) ++late;
      check.check(kept_open && on_time,
                  "%s round %zu: %s opener at %" PRId64 ", first close choice %" PRId64
                  ", i_wake %" PRId64 ", read taken %" PRId64 ", PDX %" PRId64 ", PRE %" PRId64
                  ", ACT %" PRId64 ", RD %" PRId64 ", expected RD %" PRId64 " with the row open",
                  label, number, round.write_opener ? "WR" : "RD", column, expiry, wake, taken,
                  pdx, pre, act, rd, earliest);
    }
    bench->set_observer(nullptr);
    close(*bench, label);
    std::printf("%s: %zu rounds, %u placed, %u openers sent again, %u reads that must find the "
                "row open, %u did on time, %u late, %u reads after the row closed\n",
                label, rounds.size(), placed, resent, judged, kept, late, closed_before);
    check.check(placed == rounds.size() && judged >= rounds.size() / 2,
                "%s: %u of %zu rounds placed, %u that must find the row open", label, placed,
                rounds.size(), judged);
  }
}

// =============================================================================
// Lowered ref_postpone
// =============================================================================

enum class Buildup { ASLEEP, HELD, TRAFFIC };

struct LoweringCase {
  unsigned from;    // ref_postpone before
  unsigned to;      // first lowering
  int      second;  // second lowering, or -1
  Buildup  buildup;
  bool     quick;   // t_refi >= 4 x t_rfcpb + 256
};

// Refresh timings on either side of 4 x t_rfcpb + 256, with t_refi above
// T_REF and t_rfcab. Self-refresh stays off, because SRX clears the debts.
ChanSettings lowering_settings(std::mt19937_64& rng, bool quick) {
  ChanSettings settings = random_settings(rng);
  DramTiming&  t        = settings.timing;
  if (quick) {
    t.t_rfcpb            = pick(rng, 1, 255);
    const unsigned least = 4 * t.t_rfcpb + 256;
    t.t_refi             = rng() % 3 == 0 ? least : pick(rng, least, std::min(4095u, least + 1200));
    t.t_rfcab            = pick(rng, 1, std::min(320u, t.t_refi / 2));
  } else {
    t.t_rfcpb             = pick(rng, 16, 255);
    t.t_rfcab             = pick(rng, 1, std::min(320u, 4 * t.t_rfcpb + 128));
    const unsigned lowest = static_cast<unsigned>(settings.refresh_term()) + 1;
    t.t_refi              = pick(rng, lowest, 4 * t.t_rfcpb + 255);
  }
  settings.sr_enable = false;
  settings.pd_idle   = pick(rng, 8, 64);
  return settings;
}

ChanRequest lowering_request(ChanBench& bench) {
  std::mt19937_64& rng = bench.rng();
  ChanRequest      request;
  request.bank       = rng() % DRAM_BANKS;
  request.row        = row_of(request.bank, rng() % 3);
  request.col        = rng() % DRAM_COLUMNS;
  request.write      = rng() % 100 < 30;
  request.lookup_hit = rng() & 1;
  bench.fill_random(request);
  return request;
}

// Requests around a lowering: none, random ones at a rate in percent, or
// row hits to every bank in turn, with a random request in five, so that
// each bank has a request queued and postpones its refreshes
struct Feed {
  unsigned rate    = 0;
  bool     stream  = false;
  unsigned counter = 0;

  void step(ChanBench& bench) {
    std::mt19937_64& rng = bench.rng();
    if (bench.staged() < 8 && stream) {
      bench.push(rng() % 5 == 0 ? lowering_request(bench) : next_hit(bench), 3);
    } else if (bench.staged() < 8 && rate && rng() % 100 < rate) {
      bench.push(lowering_request(bench), pick(rng, 3, 6));
    }
    bench.step();
  }

  ChanRequest next_hit(ChanBench& bench) {
    ChanRequest request;
    request.bank       = counter % DRAM_BANKS;
    request.row        = row_of(request.bank, 0);
    request.col        = (counter / DRAM_BANKS) % DRAM_COLUMNS;
    request.write      = bench.rng()() % 100 < 25;
    request.lookup_hit = true;
    bench.fill_random(request);
    ++counter;
    return request;
  }
};

// Steps through count DRAM ticks
void run_ticks(ChanBench& bench, unsigned count, Feed& feed) {
  for (unsigned tick = 0; tick < count; ++tick) {
    while (bench.next_refresh_tick() != static_cast<int64_t>(bench.cycle())) feed.step(bench);
    feed.step(bench);
  }
}

// Steps to ahead cycles before the next DRAM tick, which must be less than
// t_refi
void run_before_tick(ChanBench& bench, int64_t ahead, Feed& feed) {
  while (bench.next_refresh_tick() - static_cast<int64_t>(bench.cycle()) != ahead)
    feed.step(bench);
}

// Cycles from a lowering to the tick after it: mostly a few, sometimes
// anywhere in the interval
int64_t lowering_offset(ChanBench& bench) {
  std::mt19937_64& rng = bench.rng();
  if (rng() % 100 < 65) return pick(rng, 0, 8);
  return pick(rng, 9, bench.settings().timing.t_refi - 1);
}

// Waits of the requests taken while a window is open
class WindowWaits : public ChanObserver {
 public:
  explicit WindowWaits(const ChanBench& bench) : bench_(bench) {}

  void accepted(uint64_t id, const ChanRequest&, int64_t cycle) override {
    if (bench_.lowering().open) taken_[id] = cycle;
  }
  void command(const DramPins&, uint64_t id, int64_t cycle) override {
    auto found = taken_.find(id);
    if (found == taken_.end()) return;
    longest = std::max(longest, cycle - found->second);
    ++served;
    taken_.erase(found);
  }
  void edge_done(int64_t) override {}
  void abandoned() override { taken_.clear(); }

  int64_t  longest = 0;
  unsigned served  = 0;

 private:
  const ChanBench&                 bench_;
  std::map<uint64_t, int64_t>      taken_;
};

int most_owed(ChanBench& bench) {
  int most = INT_MIN;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    most = std::max(most, bench.dram().refresh_debt(bank));
  return most;
}

void run_lowering(Context& context, const LoweringCase& lowering, unsigned index) {
  static const char* const buildups[] = {"asleep", "held rows", "traffic"};
  Checker&                 check      = *context.checker;
  std::mt19937_64          rng(context.seed * 15485863 + 31 * index);
  ChanSettings             settings = lowering_settings(rng, lowering.quick);
  settings.ref_postpone             = lowering.from;
  settings.pd_enable = lowering.buildup == Buildup::ASLEEP || (rng() & 1);
  auto bench         = context.bench(settings, 100 + index);
  bench->run(3);

  const unsigned before = settings.postpone();
  const unsigned after  = std::min(lowering.to, 8u);
  const bool     nearby = lowering.buildup == Buildup::TRAFFIC || (rng() & 1);
  char           label[96];
  std::snprintf(label, sizeof label, "chan_postpone_lowered case %u (%u to %u%s%s, %s, %s)", index,
                lowering.from, lowering.to, lowering.second >= 0 ? " to " : "",
                lowering.second >= 0 ? std::to_string(lowering.second).c_str() : "",
                buildups[static_cast<int>(lowering.buildup)], nearby ? "requests" : "quiet");
  std::printf("%s: %s\n", label, settings.describe().c_str());
  std::printf("%s: T_REF %" PRIu64 ", t_refi %s 4 x t_rfcpb + 256, repay limit %" PRIu64
              " ticks\n",
              label, settings.refresh_term(), lowering.quick ? "at or above" : "below",
              settings.repay_ticks());

  // Debts built up by sleeping through ticks, by held rows or by a stream of
  // row hits to every bank. A forced refresh wakes a sleeping channel, which
  // then repays every debt, so the channel sleeps through P ticks at most.
  Feed     quiet;
  Feed     light{5};
  Feed     around{nearby ? 40u : 0u};
  uint16_t held = 0;
  switch (lowering.buildup) {
    case Buildup::ASLEEP:
      run_ticks(*bench, pick(rng, after + 2, before), quiet);
      break;
    case Buildup::HELD:
      for (unsigned count = pick(rng, 1, 4); count > 0; --count) {
        const unsigned bank = rng() % DRAM_BANKS;
        held |= static_cast<uint16_t>(1u << bank);
        ChanRequest request;
        request.bank = bank;
        request.row  = row_of(bank, 0);
        request.col  = rng() % DRAM_COLUMNS;
        bench->fill_random(request);
        bench->push(request, 3);
      }
      bench->set_row_hold(held);
      run_ticks(*bench, before + 2, light);
      break;
    case Buildup::TRAFFIC:
      around.stream = true;
      run_ticks(*bench, before + 2, around);
      break;
  }

  // Lowering, with requests from up to 40 cycles before it, within the
  // interval
  const int64_t offset = lowering_offset(*bench);
  const int64_t lead   = std::min<int64_t>(nearby ? pick(rng, 0, 40) : 0,
                                           settings.timing.t_refi - 1 - offset);
  if (lowering.buildup != Buildup::TRAFFIC) run_before_tick(*bench, offset + lead, quiet);
  run_before_tick(*bench, offset, around);
  const int owed = most_owed(*bench);
  WindowWaits waits(*bench);
  bench->set_observer(&waits);
  bench->set_postpone(lowering.to);
  check.check(owed > static_cast<int>(after) + 1,
              "%s: case not reached, most owed %d at the lowering, new P + 1 = %u", label, owed,
              after + 1);
  std::printf("%s: lowered at cycle %" PRIu64 ", %" PRId64 " cycles before a tick, most owed %d\n",
              label, bench->cycle(), offset, owed);

  // Second lowering, before tick 1 or 2 of the window
  if (lowering.second >= 0) {
    const unsigned ticks = pick(rng, 0, 1);
    run_ticks(*bench, ticks, around);
    run_before_tick(*bench, lowering_offset(*bench), around);
    std::printf("%s: lowered again at cycle %" PRIu64 ", after %u ticks, window %s\n", label,
                bench->cycle(), ticks, bench->lowering().open ? "open" : "closed");
    bench->set_postpone(static_cast<unsigned>(lowering.second));
  }

  // Until the window ends, which the bench holds to its limit, and one tick
  // on, with requests for one or two ticks after the lowering. Holds may
  // last through the window.
  const bool    keep_hold = rng() & 1;
  const int64_t start     = bench->lowering().start;
  const int64_t period    = settings.timing.t_refi;
  const int64_t limit =
      lowering.quick ? 6 * period : bench->lowering().deadline - start + 2 * period;
  const int64_t feed_end = start + pick(rng, 1, 2) * period;
  if (!keep_hold) bench->set_row_hold(0);
  while (bench->lowering().open && static_cast<int64_t>(bench->cycle()) - start < limit)
    (static_cast<int64_t>(bench->cycle()) < feed_end ? around : quiet).step(*bench);
  check.check(!bench->lowering().open && bench->lowering().closed_at >= start,
              "%s: the window of the lowering at cycle %" PRId64 " has not ended after %" PRId64
              " cycles",
              label, start, limit);
  run_ticks(*bench, 1, quiet);
  bench->set_row_hold(0);

  const LoweredPostpone& window = bench->lowering();
  std::printf("%s: window ended by tick %u, most owed at ticks 1 to %u:", label,
              window.closed_ticks, std::min<unsigned>(window.closed_ticks, 8));
  for (unsigned tick = 0; tick < std::min<unsigned>(window.closed_ticks, 8); ++tick)
    std::printf(" %d", window.most_owed[tick]);
  const unsigned final_postpone =
      lowering.second >= 0 ? std::min(static_cast<unsigned>(lowering.second), 8u) : after;
  std::printf(" (new P + 1 = %u, old P + 1 = %u)\n", final_postpone + 1, window.old_postpone + 1);
  std::printf("%s: %u requests taken in the window, longest wait %" PRId64
              ", T_CH %" PRIu64 " with the new P and %" PRIu64 " with the old\n",
              label, waits.served, waits.longest, settings.channel_bound(final_postpone),
              settings.channel_bound(window.old_postpone));
  bench->set_observer(nullptr);
  close(*bench, label);
}

// ref_postpone lowered a random number of cycles before a refresh tick, from
// 8 to 0, 8 to 2, 5 to 0, and twice in a row, each with refresh timings on
// both sides of t_refi = 4 x t_rfcpb + 256 and debts built up three ways
void chan_postpone_lowered(Context& context) {
  struct Kind {
    unsigned from;
    unsigned to;
    int      second;
  };
  const Kind    kinds[]    = {{8, 0, -1}, {8, 2, -1}, {5, 0, -1}, {8, 4, 0}};
  const Buildup buildups[] = {Buildup::ASLEEP, Buildup::HELD, Buildup::TRAFFIC};
  unsigned      index      = 0;
  for (const Buildup buildup : buildups)
    for (const bool quick : {true, false})
      for (const Kind& kind : kinds) {
        if (context.only_run < 0 || static_cast<unsigned>(context.only_run) == index)
          run_lowering(context, {kind.from, kind.to, kind.second, buildup, quick}, index);
        ++index;
      }
}


// =============================================================================
// Refresh owed at power-down
// =============================================================================

enum class Owed { OPEN_ROW, ALL_CLOSED, HELD_ROW };

struct OwedCase {
  Owed     kind;
  unsigned postpone;
  unsigned prior;  // ticks slept through before the write
  unsigned pd_idle;
  unsigned row_idle;
  int64_t  tick;  // cycles from the WR to the refresh tick
};

// Cycles from the push of a write to its WR, for a channel in power-down
// with every row closed at default timings. It only places the tick, which
// each case checks.
constexpr int64_t OWED_WRITE_DELAY = 12;

// A full-sector write wakes a channel asleep with every row closed, and a
// refresh tick follows its WR, so that every bank owes one more refresh with
// nothing queued. With the row left open and no refresh forced, the channel
// powers down pd_idle cycles after the last write beat and postpones
// (specification 11.5 and 11.6). With the row closed by row_idle it repays
// every debt by REFAB first, and with the row held it refreshes the other
// banks by REFPB and powers down with the held row open.
void run_owed(Context& context, const OwedCase& owed, unsigned index) {
  static const char* const kinds[] = {"open row", "all closed", "held row"};
  static const char* const names[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  Checker&                 check   = *context.checker;
  ChanSettings             settings;
  settings.ref_postpone   = owed.postpone;
  settings.pd_enable      = true;
  settings.pd_idle        = owed.pd_idle;
  settings.sr_enable      = false;
  settings.row_idle       = owed.row_idle;
  auto              bench = context.bench(settings, 300 + index);
  const DramTiming& t     = settings.timing;
  const int         limit = static_cast<int>(settings.postpone());
  const int64_t     late  = PD_LATE;
  CommandLog        log;
  bench->set_observer(&log);
  char label[112];
  std::snprintf(label, sizeof label,
                "chan_pd_refresh_owed case %u (%s, P %u, %u owed before, pd_idle %u, row_idle %u)",
                index, kinds[static_cast<int>(owed.kind)], owed.postpone, owed.prior, owed.pd_idle,
                owed.row_idle);
  bench->run(t.t_init + 20);

  // Asleep with every row closed through the earlier ticks
  for (unsigned tick = 0; tick < owed.prior; ++tick) {
    run_to_tick(*bench, 0);
    bench->step();
  }
  run_to_tick(*bench, OWED_WRITE_DELAY + owed.tick);
  bool asleep = bench->dram().power() == DramPower::POWER_DOWN;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    asleep = asleep && !bench->dram().bank_open(bank) &&
             bench->dram().refresh_debt(bank) == static_cast<int>(owed.prior);
  if (!check.check(asleep, "%s: not asleep with every row closed and %u owed before the write",
                   label, owed.prior)) {
    close(*bench, label);
    return;
  }

  // The write, held in the held-row case from its push on
  const unsigned bank = (5 * index + 2) % DRAM_BANKS;
  const unsigned row  = row_of(bank, index % 4);
  ChanRequest    write;
  write.write = true;
  write.bank  = bank;
  write.row   = row;
  write.col   = index % DRAM_COLUMNS;
  bench->fill_random(write);
  const int64_t tick = bench->next_refresh_tick();
  const int64_t next = tick + t.t_refi;
  log.clear();
  if (owed.kind == Owed::HELD_ROW) bench->set_row_hold(static_cast<uint16_t>(1u << bank));
  bench->push(write, 3);
  bench->step();
  const int64_t wake = bench->last_wake();

  // Commands until the channel powers down again, with the debts at the WR
  // and at the PDE
  int64_t                     wr = -1, pde = -1;
  bool                        row_at_pde = false;
  std::array<int, DRAM_BANKS> debt_at_wr{}, debt_at_pde{};
  size_t                      seen = 0;
  while (static_cast<int64_t>(bench->cycle()) < next - 16 && pde < 0) {
    bench->step();
    for (; seen < log.events.size(); ++seen) {
      const auto& event = log.events[seen];
      std::array<int, DRAM_BANKS>* debts = nullptr;
      if (event.cmd == DRAM_WR && wr < 0) {
        wr    = event.cycle;
        debts = &debt_at_wr;
      }
      if (event.cmd == DRAM_PDE && wr >= 0 && pde < 0) {
        pde        = event.cycle;
        row_at_pde = bench->dram().bank_open(bank) && bench->dram().open_row(bank) == row;
        debts      = &debt_at_pde;
      }
      if (debts)
        for (unsigned other = 0; other < DRAM_BANKS; ++other)
          (*debts)[other] = bench->dram().refresh_debt(other);
    }
  }
  const bool placed =
      check.check(wr >= 0 && wr < tick, "%s: WR at %" PRId64 ", not ahead of the tick at %" PRId64,
                  label, wr, tick) &&
      check.check(pde > tick,
                  "%s: WR at %" PRId64 ", tick at %" PRId64 ", PDE at %" PRId64
                  ": the tick is not between them",
                  label, wr, tick, pde);
  if (!placed) {
    bench->set_row_hold(0);
    close(*bench, label);
    return;
  }

  // The earliest PDE: pd_idle after the last write beat, and the end of any
  // refresh that the channel issued while the write was queued
  std::vector<CommandLog::Event> between;
  std::string                    sequence;
  int64_t                        earliest = wr + t.t_wl + 2 + owed.pd_idle;
  int64_t                        close_at = -1, first_refresh = -1, refresh_end = 0;
  for (const auto& event : log.events) {
    if (event.cmd == DRAM_REFAB || event.cmd == DRAM_REFPB) {
      if (event.cycle < wr)
        earliest = std::max<int64_t>(
            earliest, event.cycle + (event.cmd == DRAM_REFAB ? t.t_rfcab : t.t_rfcpb));
      if (event.cycle > wr && first_refresh < 0) first_refresh = event.cycle;
      if (event.cycle > wr && event.cycle < pde)
        refresh_end = event.cycle + (event.cmd == DRAM_REFAB ? t.t_rfcab : t.t_rfcpb);
    }
    if (event.cycle <= wr || event.cycle >= pde) continue;
    between.push_back(event);
    sequence += names[event.cmd < 12 ? event.cmd : 0];
    if (event.cmd == DRAM_PRE || event.cmd == DRAM_REFPB) sequence += std::to_string(event.bank);
    sequence += " ";
    if (event.cmd == DRAM_PRE && event.bank == bank && close_at < 0) close_at = event.cycle;
  }

  // What each bank owes once the tick has come, and whether that forces a
  // refresh
  std::array<int, DRAM_BANKS> owing;
  bool                        forced = false;
  for (unsigned other = 0; other < DRAM_BANKS; ++other) {
    owing[other] = debt_at_wr[other] + 1;
    forced       = forced || owing[other] > limit;
  }
  std::printf("%s: wake %+" PRId64 ", WR %" PRId64 ", tick %+" PRId64 ", PDE %+" PRId64
              " (earliest %+" PRId64 "), between: %s\n",
              label, wake - wr, wr, tick - wr, pde - wr, earliest - wr,
              sequence.empty() ? "none" : sequence.c_str());

  if (owed.kind == Owed::OPEN_ROW && !forced) {
    // Postponed: PDE alone, on time, with the row open
    check.check(between.empty(), "%s: commands between the WR and PDE: %s", label,
                sequence.c_str());
    check.check(pde <= earliest + late,
                "%s: PDE %" PRId64 " cycles after the WR, due by %" PRId64, label, pde - wr,
                earliest + late - wr);
    check.check(row_at_pde, "%s: row %u of bank %u not open at PDE", label, row, bank);
    for (unsigned other = 0; other < DRAM_BANKS; ++other)
      check.check(debt_at_pde[other] == owing[other], "%s: bank %u owes %d at PDE, expected %d",
                  label, other, debt_at_pde[other], owing[other]);

    // Asleep with the row open past row_idle
    const size_t  after = log.events.size();
    const int64_t until = wr + owed.row_idle + 64;
    while (static_cast<int64_t>(bench->cycle()) < until) bench->step();
    check.check(log.events.size() == after && bench->dram().power() == DramPower::POWER_DOWN &&
                    bench->dram().bank_open(bank),
                "%s: %zu commands after PDE, power-down left or the row closed by cycle %" PRId64,
                label, log.events.size() - after, until);
  } else if (owed.kind == Owed::OPEN_ROW) {
    // Forced: each bank over P is refreshed and the written row closed if its
    // bank is one of them, ahead of PDE
    uint32_t refreshed = 0, over = 0;
    for (unsigned other = 0; other < DRAM_BANKS; ++other)
      if (owing[other] > limit) over |= 1u << other;
    for (const auto& event : between) {
      if (event.cmd == DRAM_REFAB) refreshed = 0xffff;
      if (event.cmd == DRAM_REFPB) refreshed |= 1u << event.bank;
    }
    check.check((refreshed & over) == over && (!(over >> bank & 1) || close_at >= 0),
                "%s: forced refresh of banks %04x: refreshed %04x, PRE of bank %u at %" PRId64
                ": %s",
                label, over, refreshed, bank, close_at, sequence.c_str());
    for (unsigned other = 0; other < DRAM_BANKS; ++other)
      check.check(debt_at_pde[other] <= limit, "%s: bank %u owes %d at PDE, P %d", label, other,
                  debt_at_pde[other], limit);
  } else {
    // Repaid first. With every row closed, REFAB while no bank owes less than
    // zero and then REFPB for the banks that owe more. Around a held row,
    // REFPB to every other bank for what it owes.
    const bool                  held = owed.kind == Owed::HELD_ROW;
    std::array<int, DRAM_BANKS> per_bank{};
    unsigned                    refabs = 0, stray = 0, spacing = 0, order = 0;
    bool                        per_bank_seen = false;
    std::array<int64_t, DRAM_BANKS> last_pb;
    last_pb.fill(-1);
    for (size_t i = 0; i < between.size(); ++i) {
      const auto& event = between[i];
      if (!held && i == 0 && event.cmd == DRAM_PRE && event.bank == bank) continue;
      if (event.cmd == DRAM_REFAB && !held) {
        ++refabs;
        if (per_bank_seen) ++order;
        continue;
      }
      if (event.cmd != DRAM_REFPB || (held && event.bank == bank)) {
        ++stray;
        continue;
      }
      ++per_bank[event.bank];
      per_bank_seen = true;
      if (last_pb[event.bank] >= 0 &&
          event.cycle - last_pb[event.bank] < static_cast<int64_t>(t.t_rfcpb))
        ++spacing;
      last_pb[event.bank] = event.cycle;
    }
    check.check(stray == 0 && order == 0 && (held || close_at >= 0),
                "%s: expected %s then PDE, seen %s", label,
                held ? "REFPB to the other banks" : "PRE of the bank, REFAB and REFPB",
                sequence.c_str());
    int least = owing[0], most = owing[0];
    for (unsigned other = 1; other < DRAM_BANKS; ++other) {
      least = std::min(least, owing[other]);
      most  = std::max(most, owing[other]);
    }
    const int all_bank = held || least < 0 ? 0 : std::max(0, std::min(least + 1, most));
    check.check(static_cast<int>(refabs) == all_bank, "%s: %u REFAB before PDE, expected %d",
                label, refabs, all_bank);
    for (unsigned other = 0; other < DRAM_BANKS; ++other) {
      const bool kept   = held && other == bank;
      const int  rest   = owing[other] - all_bank;
      const int  repaid = kept ? 0 : std::max(0, rest);
      check.check(per_bank[other] == repaid, "%s: bank %u refreshed by REFPB %d times, expected %d",
                  label, other, per_bank[other], repaid);
      check.check(debt_at_pde[other] == rest - repaid, "%s: bank %u owes %d at PDE, expected %d",
                  label, other, debt_at_pde[other], rest - repaid);
    }
    check.check(spacing == 0, "%s: %u REFPB to one bank within t_rfcpb", label, spacing);
    if (held) check.check(row_at_pde, "%s: held row %u of bank %u not open at PDE", label, row, bank);
    if (!held && close_at >= 0 && first_refresh >= 0)
      check.check(first_refresh >= close_at + static_cast<int64_t>(t.t_rp),
                  "%s: refresh %" PRId64 " cycles after the PRE, t_rp %u", label,
                  first_refresh - close_at, t.t_rp);
    if (first_refresh >= 0)
      check.check(first_refresh >= wake + static_cast<int64_t>(WAKE_REFRESH),
                  "%s: refresh %" PRId64 " cycles after i_wake with nothing queued", label,
                  first_refresh - wake);
    earliest = std::max(earliest, refresh_end);
    check.check(pde <= earliest + late,
                "%s: PDE %" PRId64 " cycles after the WR, due by %" PRId64, label, pde - wr,
                earliest + late - wr);
  }

  bench->set_row_hold(0);
  bench->set_observer(nullptr);
  close(*bench, label);
}

// The cases: the filed one and its sweep over postponement, earlier debts,
// pd_idle and row_idle, then rows closed by row_idle and rows held. Where
// postponement cannot hold the new debt the refresh is forced. The shortest
// row_idle of the sweep outlasts the earliest PDE after a REFPB sent while
// the write was queued.
void chan_pd_refresh_owed(Context& context) {
  const DramTiming      t;
  std::vector<OwedCase> cases;
  const unsigned        pd_idles[]  = {8, 12, 17, 20, 24};
  const unsigned        row_idles[] = {120, 181, 255, 0};
  unsigned              number      = 0;
  for (unsigned postpone = 0; postpone <= 8; ++postpone)
    for (unsigned prior = 0; prior <= postpone; ++prior, ++number) {
      const unsigned pd_idle  = pd_idles[number % 5];
      unsigned       row_idle = row_idles[number % 4];
      if (row_idle == 0) row_idle = std::max(t.t_wl + 2 + pd_idle, t.t_rfcpb) + PD_LATE + 8;
      OwedCase owed{Owed::OPEN_ROW, postpone, prior, pd_idle, row_idle,
                    2 + static_cast<int64_t>(number % std::min(pd_idle, 8u))};
      if (postpone == 8 && (prior == 0 || prior == 3)) owed = {Owed::OPEN_ROW, 8, prior, 17, 181, 11};
      cases.push_back(owed);
    }
  const unsigned priors[]  = {0, 1, 3};
  const unsigned long_pd[] = {64, 100, 200};
  for (unsigned prior : priors)
    for (unsigned step = 0; step < 3; ++step)
      cases.push_back({Owed::ALL_CLOSED, 8, prior, long_pd[step], 8u << step, 11});
  for (unsigned prior : priors)
    for (unsigned step = 0; step < 3; ++step)
      cases.push_back({Owed::HELD_ROW, 8, prior, long_pd[step], row_idles[step], 11});

  for (unsigned index = 0; index < cases.size(); ++index)
    if (context.only_run < 0 || static_cast<unsigned>(context.only_run) == index)
      run_owed(context, cases[index], index);
}

// =============================================================================
// Idle close ahead of power-down
// =============================================================================

enum class Closing { HELD_BANK, UNEQUAL };

struct ClosingCase {
  Closing  kind;
  unsigned pd_idle;
  unsigned row_idle;
};

// What one case saw, relative to the PDE due edge
struct ClosingResult {
  bool    closed_first = false;  // the idle PRE came ahead of PDE
  int64_t offset       = 0;      // PRE edge less the PDE due edge
};

constexpr unsigned CLOSING_BANK   = 5;
constexpr unsigned CLOSING_HELD   = 0;
constexpr unsigned CLOSING_WRITES = 120;

// Stream of full-sector writes to one row of the closing bank, pushed in one
// cycle, so that one announcement leads them all
void push_closing_writes(ChanBench& bench, unsigned row) {
  for (unsigned n = 0; n < CLOSING_WRITES; ++n) {
    ChanRequest write;
    write.write = true;
    write.bank  = CLOSING_BANK;
    write.row   = row;
    write.col   = n % DRAM_COLUMNS;
    bench.fill_random(write);
    bench.push(write, 3);
  }
}

// Steps until the log holds a command that matches, or the limit passes
int64_t step_until(ChanBench& bench, const CommandLog& log, size_t& seen, int64_t limit,
                   uint8_t cmd) {
  while (static_cast<int64_t>(bench.cycle()) < limit) {
    bench.step();
    for (; seen < log.events.size(); ++seen) {
      if (log.events[seen].cmd != cmd) continue;
      return log.events[seen++].cycle;
    }
  }
  return -1;
}

// Longest wait that a command gives an idle channel before PDE, from the
// table of section 6.2
int64_t closing_wait(const DramTiming& t, uint8_t cmd) {
  switch (cmd) {
    case DRAM_WR:
      return t.t_wl + 2 + t.t_wr;
    case DRAM_PRE:
      return t.t_rp;
    case DRAM_REFAB:
      return t.t_rfcab;
    case DRAM_REFPB:
      return t.t_rfcpb;
    case DRAM_PDX:
      return t.t_xp;
    case DRAM_ACT:
      return std::max(t.t_ras, t.t_rcd);
    default:
      return 0;
  }
}

// A stream of writes leaves the closing bank open and owing a refresh, while
// REFAB is not allowed: bank 0 is held with its row closed, or every other
// bank owes -1 after a REFAB that followed a hold. The idle close of the
// closing bank comes around the edge at which PDE falls due, and once it has
// come, its REFPB must follow after t_rp and PDE after t_rfcpb
// (specification 11.4 to 11.6).
void run_closing(Context& context, const ClosingCase& closing, unsigned index,
                 ClosingResult& result) {
  static const char* const names[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  Checker&                 check   = *context.checker;
  ChanSettings             settings;
  settings.pd_enable      = true;
  settings.pd_idle        = closing.pd_idle;
  settings.sr_enable      = false;
  settings.row_idle       = closing.row_idle;
  auto              bench = context.bench(settings, 700 + index);
  const DramTiming& t     = settings.timing;
  const bool        held  = closing.kind == Closing::HELD_BANK;
  const unsigned    row   = row_of(CLOSING_BANK, index % 4);
  CommandLog        log;
  bench->set_observer(&log);
  char label[112];
  std::snprintf(label, sizeof label,
                "chan_pd_idle_close_refresh case %u (%s, pd_idle %u, row_idle %u)", index,
                held ? "held bank" : "unequal debts", closing.pd_idle, closing.row_idle);
  bench->run(t.t_init + 20);
  auto fail_setup = [&](const char* what) {
    check.check(false, "%s: %s", label, what);
    bench->set_row_hold(0);
    bench->set_observer(nullptr);
    close(*bench, label);
  };

  int64_t push = -1;
  size_t  seen = 0;
  if (held) {
    // Bank 0 held closed, and the stream across the first tick
    bench->set_row_hold(1u << CLOSING_HELD);
    run_to_tick(*bench, 130);
    bool asleep = bench->dram().power() == DramPower::POWER_DOWN;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      asleep = asleep && !bench->dram().bank_open(bank) && bench->dram().refresh_debt(bank) == 0;
    if (!asleep) return fail_setup("not asleep with every row closed and no debt owed");
    log.clear();
    push = static_cast<int64_t>(bench->cycle());
    push_closing_writes(*bench, row);
  } else {
    // The closing bank held through two ticks in power-down, then woken by
    // a read of its own, which leaves its row open and held, so the other
    // banks repay by REFPB
    bench->set_row_hold(1u << CLOSING_BANK);
    for (unsigned tick = 0; tick < 2; ++tick) {
      run_to_tick(*bench, 0);
      bench->step();
    }
    bench->run(10);
    bool asleep = bench->dram().power() == DramPower::POWER_DOWN;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      asleep = asleep && !bench->dram().bank_open(bank) && bench->dram().refresh_debt(bank) == 2;
    if (!asleep) return fail_setup("not asleep with every row closed and 2 owed by every bank");
    log.clear();
    ChanRequest read;
    read.bank       = CLOSING_BANK;
    read.row        = row;
    read.col        = 0;
    read.lookup_hit = true;
    bench->push(read, 3);
    const int64_t wake  = static_cast<int64_t>(bench->cycle());
    const int64_t limit = wake + 64 + 2 * DRAM_BANKS * (t.t_rfcpb + 8) + 200;
    unsigned      paid  = 0;
    while (paid < 2 * (DRAM_BANKS - 1) &&
           step_until(*bench, log, seen, limit, DRAM_REFPB) >= 0)
      ++paid;
    if (paid < 2 * (DRAM_BANKS - 1))
      return fail_setup("the other banks were not repaid by REFPB around the held open row");

    // The hold ends, the row closes for idleness and REFAB leaves every other
    // bank at -1. The stream is pushed during the REFAB, so that the closing
    // bank, which still owes one, opens its row again before its REFPB.
    bench->set_row_hold(0);
    const int64_t refab = step_until(*bench, log, seen, limit + t.t_rfcpb + 200, DRAM_REFAB);
    if (refab < 0) return fail_setup("no REFAB after the hold ended");
    push = static_cast<int64_t>(bench->cycle());
    push_closing_writes(*bench, row);
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
      const int expected = bank == CLOSING_BANK ? 1 : -1;
      if (bench->dram().refresh_debt(bank) != expected)
        return fail_setup("debts after the REFAB are not 1 for the closing bank and -1 elsewhere");
    }
    log.clear();
    seen = 0;
  }

  // Stream, idle close and power-down. The held stream runs across the next
  // tick, and the case ends ahead of the tick after it.
  const int64_t crossed   = held ? bench->next_refresh_tick() : -1;
  const int64_t next_tick = bench->next_refresh_tick() + (held ? t.t_refi : 0);
  const int64_t limit     = std::min<int64_t>(push + 2000, next_tick - 16);
  int64_t                     last_wr = -1, pde = -1;
  bool                        open_at_pde = false;
  std::array<int, DRAM_BANKS> debt_at_pde{};
  while (static_cast<int64_t>(bench->cycle()) < limit && pde < 0) {
    bench->step();
    for (; seen < log.events.size(); ++seen) {
      const auto& event = log.events[seen];
      if (event.cmd == DRAM_WR) last_wr = event.cycle;
      if (event.cmd == DRAM_PDE && last_wr >= 0 && bench->open_requests() == 0 &&
          bench->staged() == 0) {
        pde         = event.cycle;
        open_at_pde = bench->dram().bank_open(CLOSING_BANK);
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
          debt_at_pde[bank] = bench->dram().refresh_debt(bank);
      }
    }
  }
  int64_t first_wr = -1;
  for (const auto& event : log.events)
    if (event.cmd == DRAM_WR && first_wr < 0) first_wr = event.cycle;
  if (!check.check(pde > last_wr && last_wr >= 0,
                   "%s: no PDE after the last WR (at %" PRId64 ") by cycle %" PRId64, label,
                   last_wr, limit)) {
    bench->set_row_hold(0);
    bench->set_observer(nullptr);
    close(*bench, label);
    return;
  }
  if (held)
    check.check(first_wr < crossed && last_wr > crossed,
                "%s: the tick at %" PRId64 " is not inside the stream (WR %" PRId64 " to %" PRId64
                ")",
                label, crossed, first_wr, last_wr);

  // The idle close and what follows it, with the debts before the close
  const int64_t                    due = last_wr + t.t_wl + 2 + closing.pd_idle;
  int64_t                          pre = -1, refpb = -1, last_refresh = -1, bound = due;
  unsigned                         refabs = 0, stray = 0, closing_refpbs = 0;
  std::string                      sequence;
  std::array<unsigned, DRAM_BANKS> refreshed{};
  for (const auto& event : log.events) {
    if (event.cycle >= pde) break;
    bound = std::max(bound, event.cycle + closing_wait(t, event.cmd));
    if (event.cycle <= last_wr) continue;
    sequence += names[event.cmd < 12 ? event.cmd : 0];
    if (event.cmd == DRAM_PRE || event.cmd == DRAM_REFPB) sequence += std::to_string(event.bank);
    sequence += " ";
    if (event.cmd == DRAM_PRE && event.bank == CLOSING_BANK && pre < 0) {
      pre = event.cycle;
      continue;
    }
    if (pre >= 0 && event.cmd == DRAM_REFPB) {
      ++refreshed[event.bank];
      last_refresh = event.cycle;
      if (event.bank == CLOSING_BANK) {
        ++closing_refpbs;
        if (refpb < 0) refpb = event.cycle;
      }
      continue;
    }
    // The channel is not idle while the last write beats are due, so it may
    // still refresh a bank that is free
    if (event.cmd == DRAM_REFPB && event.cycle <= last_wr + t.t_wl + 2 &&
        !(held && event.bank == CLOSING_HELD) && event.bank != CLOSING_BANK)
      continue;
    if (event.cmd == DRAM_REFAB) ++refabs;
    ++stray;
  }
  bound += PD_LATE;
  auto after_wr = [last_wr](int64_t edge) {
    return edge < 0 ? std::string("none") : "+" + std::to_string(edge - last_wr);
  };
  std::printf("%s: last WR %" PRId64 ", PDE due %s, PRE of bank %u %s (%s), its REFPB %s, PDE %s "
              "(latest %s), after the WR: %s\n",
              label, last_wr, after_wr(due).c_str(), CLOSING_BANK, after_wr(pre).c_str(),
              pre < 0 ? "none" : (std::to_string(pre - due) + " from due").c_str(),
              after_wr(refpb).c_str(), after_wr(pde).c_str(), after_wr(bound).c_str(),
              sequence.empty() ? "none" : sequence.c_str());

  check.check(stray == 0 && refabs == 0,
              "%s: after the last WR, expected the PRE of bank %u and REFPB only, seen %s", label,
              CLOSING_BANK, sequence.c_str());
  check.check(pde <= bound, "%s: PDE %" PRId64 " cycles after the last WR, due by %" PRId64,
              label, pde - last_wr, bound - last_wr);
  if (pre < 0) {
    // PDE first, so the row stays open and the refresh is postponed
    check.check(open_at_pde, "%s: bank %u closed at PDE with no PRE after the last WR", label,
                CLOSING_BANK);
    bench->set_row_hold(0);
    bench->set_observer(nullptr);
    close(*bench, label);
    return;
  }
  result.closed_first = true;
  result.offset       = pre - due;

  // Once the row has closed, every unheld bank that owes is refreshed, the
  // closing bank after t_rp, and PDE comes t_rfcpb after the last of them
  check.check(closing_refpbs == 1,
              "%s: %u REFPB of bank %u between its PRE at %" PRId64 " and PDE at %" PRId64 ": %s",
              label, closing_refpbs, CLOSING_BANK, pre, pde, sequence.c_str());
  if (refpb >= 0)
    check.check(refpb >= pre + static_cast<int64_t>(t.t_rp),
                "%s: REFPB of bank %u %" PRId64 " cycles after its PRE, t_rp %u", label,
                CLOSING_BANK, refpb - pre, t.t_rp);
  if (last_refresh >= 0)
    check.check(pde >= last_refresh + static_cast<int64_t>(t.t_rfcpb),
                "%s: PDE %" PRId64 " cycles after the last REFPB, t_rfcpb %u", label,
                pde - last_refresh, t.t_rfcpb);
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    const bool kept     = held && bank == CLOSING_HELD;
    const int  before   = debt_at_pde[bank] + static_cast<int>(refreshed[bank]);
    const int  expected = kept ? before : std::min(before, 0);
    check.check(debt_at_pde[bank] == expected && (!kept || refreshed[bank] == 0),
                "%s: bank %u owes %d at PDE after %u REFPB, expected %d", label, bank,
                debt_at_pde[bank], refreshed[bank], expected);
  }
  if (held)
    check.check(debt_at_pde[CLOSING_HELD] >= 1, "%s: held bank %u owes %d at PDE", label,
                CLOSING_HELD, debt_at_pde[CLOSING_HELD]);

  bench->set_row_hold(0);
  bench->set_observer(nullptr);
  close(*bench, label);
}

// pd_idle 4 to 30 at row_idle 20, and for three more row_idle values the
// pd_idle values that end row_idle from 14 cycles before the PDE due edge to
// 4 after it. Each kind must see the close come first on every edge from
// t_rp + 4 to 4 cycles before the due edge, where PDE may not yet come.
void chan_pd_idle_close_refresh(Context& context) {
  const DramTiming         t;
  std::vector<ClosingCase> cases;
  for (Closing kind : {Closing::HELD_BANK, Closing::UNEQUAL}) {
    for (unsigned pd_idle = 4; pd_idle <= 30; ++pd_idle) cases.push_back({kind, pd_idle, 20});
    for (unsigned row_idle : {12u, 33u, 47u})
      for (int offset = -14; offset <= 4; ++offset) {
        const int pd_idle = static_cast<int>(row_idle) - static_cast<int>(t.t_wl + 2) - offset;
        if (pd_idle >= 4) cases.push_back({kind, static_cast<unsigned>(pd_idle), row_idle});
      }
  }

  std::map<int64_t, unsigned> closed_first[2];
  unsigned                    first_pde[2] = {0, 0};
  for (unsigned index = 0; index < cases.size(); ++index) {
    if (context.only_run >= 0 && static_cast<unsigned>(context.only_run) != index) continue;
    ClosingResult result;
    run_closing(context, cases[index], index, result);
    const unsigned kind = static_cast<unsigned>(cases[index].kind);
    if (result.closed_first)
      ++closed_first[kind][result.offset];
    else
      ++first_pde[kind];
  }
  if (context.only_run >= 0) return;

  static const char* const kinds[] = {"held bank", "unequal debts"};
  for (unsigned kind = 0; kind < 2; ++kind) {
    std::string spread;
    for (const auto& entry : closed_first[kind])
      spread += std::to_string(entry.first) + ":" + std::to_string(entry.second) + " ";
    std::printf("chan_pd_idle_close_refresh: %s, PRE ahead of PDE by offset from the due edge: "
                "%s; PDE first %u\n",
                kinds[kind], spread.c_str(), first_pde[kind]);
    for (int64_t offset = -static_cast<int64_t>(t.t_rp) - 4; offset <= -4; ++offset)
      context.checker->check(closed_first[kind].count(offset) > 0,
                             "chan_pd_idle_close_refresh: %s, no idle close came %" PRId64
                             " cycles from the PDE due edge",
                             kinds[kind], offset);
  }
}

// =============================================================================
// Request with no announcement
// =============================================================================

const char* command_name(uint8_t cmd) {
  static const char* const names[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  return cmd < 12 ? names[cmd] : "?";
}

enum class Setup { CLOSED, CLOSED_WRITE, CLOSED_OWED, OPEN, OPEN_OWED, OPEN_LATER };

// How a channel goes to sleep ahead of the request: in power-down or in
// self-refresh, with the row of an earlier write open or every row closed,
// and with the refresh ticks slept through before or after the entry
struct Scene {
  bool     self_refresh;
  Setup    setup;
  unsigned ticks;
  bool     pd_enable;
  unsigned pd_idle;
  unsigned sr_idle;
  unsigned row_idle;
};

enum class Ask { READ_ROW, WRITE_ROW, READ_CLOSED, WRITE_CLOSED };

constexpr int64_t  HINT_LATE        = INT64_MIN;  // arrival long after the entry
constexpr unsigned HINT_BANK        = 6;
constexpr unsigned HINT_CLOSED_BANK = 11;
constexpr unsigned HINT_COL         = 9;

struct HintCase {
  unsigned scene;
  Ask      ask;
  int64_t  offset;  // handshake edge less the entry edge, or HINT_LATE
};

ChanSettings hint_settings(const Scene& scene) {
  ChanSettings settings;
  settings.row_idle  = scene.row_idle;
  settings.pd_enable = scene.pd_enable;
  settings.pd_idle   = scene.pd_idle;
  settings.sr_enable = scene.self_refresh;
  settings.sr_idle   = scene.sr_idle;
  return settings;
}

// t_init and the write of the scene, pushed with no i_wake like every
// request of the test. Returns the edge from which the entry is looked for.
int64_t prepare_scene(ChanBench& bench, const Scene& scene) {
  const DramTiming& t = bench.settings().timing;
  if (scene.setup == Setup::CLOSED || scene.setup == Setup::CLOSED_OWED) return 0;
  bench.run(t.t_init + 20);

  if (scene.setup == Setup::OPEN_OWED && !scene.self_refresh) {
    for (unsigned tick = 0; tick < scene.ticks; ++tick) {
      run_to_tick(bench, 0);
      bench.step();
    }
    bench.run(10);
  } else if (scene.setup == Setup::OPEN_OWED) {
    // The write wakes the channel from self-refresh, and a tick follows its WR
    run_to_tick(bench, 250);
  } else {
    bench.run(scene.self_refresh ? 40 : 300);
  }
  ChanRequest write;
  write.write = true;
  write.bank  = HINT_BANK;
  write.row   = row_of(HINT_BANK, 1);
  write.col   = HINT_COL;
  bench.fill_random(write);
  bench.push(write, 3, false);
  return static_cast<int64_t>(bench.cycle());
}

// Steps until the log holds a PDE or SRE at or after an edge
int64_t step_to_entry(ChanBench& bench, const CommandLog& log, uint8_t entry, int64_t from,
                      int64_t limit) {
  for (;;) {
    for (const auto& event : log.events)
      if (event.cmd == entry && event.cycle >= from) return event.cycle;
    if (static_cast<int64_t>(bench.cycle()) >= limit) return -1;
    bench.step();
  }
}

// A request presented with i_wake low throughout must still wake a channel
// in power-down or self-refresh (specification 11.6), have its column
// command within T_CH of its handshake (10.2) and move the right data. The
// handshake lands on an edge measured from the entry of a first run of the
// same bench, or long after the entry. An open-row hit in power-down finds
// its row, because no close of 11.8 applies.
void run_hint(Context& context, const std::vector<Scene>& scenes, const HintCase& hint,
              unsigned index, int64_t entry_seen, uint64_t& worst, uint64_t& bound) {
  static const char* const setups[] = {"closed",     "closed by row_idle", "closed, owed after",
                                       "open",       "open, owed",         "open, owed after"};
  static const char* const asks[]   = {"read of the row", "write of the row", "read, closed bank",
                                       "write, closed bank"};
  Checker&          check    = *context.checker;
  const Scene&      scene    = scenes[hint.scene];
  ChanSettings      settings = hint_settings(scene);
  auto              bench    = context.bench(settings, 1100 + hint.scene);
  const DramTiming& t        = settings.timing;
  const uint8_t     entry    = scene.self_refresh ? DRAM_SRE : DRAM_PDE;
  const bool        late     = hint.offset == HINT_LATE;
  CommandLog        log;
  bench->set_observer(&log);
  char label[160];
  char offset[24] = "late";
  if (!late) std::snprintf(offset, sizeof offset, "%+" PRId64, hint.offset);
  std::snprintf(label, sizeof label,
                "chan_pd_request_no_hint case %u (%s, %s, %u ticks, pd %u/%u, sr %u/%u, "
                "row_idle %u, %s, arrival %s)",
                index, scene.self_refresh ? "self-refresh" : "power-down", setups[int(scene.setup)],
                scene.ticks, scene.pd_enable, scene.pd_idle, scene.self_refresh, scene.sr_idle,
                scene.row_idle, asks[int(hint.ask)], offset);

  const int64_t from  = prepare_scene(*bench, scene);
  const int64_t limit = from + scene.sr_idle + scene.pd_idle + 3 * t.t_refi;
  int64_t       target;
  if (late) {
    const int64_t edge = step_to_entry(*bench, log, entry, from, limit);
    if (!check.check(edge >= 0, "%s: no %s by cycle %" PRId64, label, command_name(entry), limit)) {
      bench->set_observer(nullptr);
      close(*bench, label);
      return;
    }
    entry_seen = edge;
    if (scene.setup == Setup::CLOSED_OWED || scene.setup == Setup::OPEN_LATER) {
      for (unsigned tick = 0; tick < scene.ticks; ++tick) {
        run_to_tick(*bench, 0);
        bench->step();
      }
      target = static_cast<int64_t>(bench->cycle()) + 40;
    } else {
      target = entry_seen + (scene.self_refresh ? 400 : 300);
    }
  } else {
    target = entry_seen + hint.offset;
  }

  // The request, pushed with no i_wake
  const unsigned bank = hint.ask == Ask::READ_ROW || hint.ask == Ask::WRITE_ROW ? HINT_BANK
                                                                                 : HINT_CLOSED_BANK;
  ChanRequest request;
  request.write      = hint.ask == Ask::WRITE_ROW || hint.ask == Ask::WRITE_CLOSED;
  request.bank       = bank;
  request.row        = row_of(bank, bank == HINT_BANK ? 1 : 2);
  request.col        = bank == HINT_BANK && !request.write ? HINT_COL : (index % DRAM_COLUMNS);
  request.lookup_hit = bank == HINT_BANK;
  const unsigned lead = 3;
  while (static_cast<int64_t>(bench->cycle()) < target - static_cast<int64_t>(lead)) bench->step();
  bench->fill_random(request);
  const size_t before = log.events.size();
  bench->push(request, lead, false);
  while (log.taken.empty() || log.taken.back().cycle < target) {
    if (static_cast<int64_t>(bench->cycle()) > target + 64) break;
    bench->step();
  }
  // State at the handshake
  const bool      placed = !log.taken.empty() && log.taken.back().cycle == target;
  const uint64_t  id     = log.taken.empty() ? 0 : log.taken.back().id;
  const DramPower state  = bench->dram().power();
  const bool      asleep = state != DramPower::UP;
  const bool      row_up = bench->dram().bank_open(HINT_BANK) &&
                      bench->dram().open_row(HINT_BANK) == row_of(HINT_BANK, 1);
  unsigned        open   = 0;
  int             most   = INT_MIN;
  for (unsigned other = 0; other < DRAM_BANKS; ++other) {
    if (bench->dram().bank_open(other)) ++open;
    most = std::max(most, bench->dram().refresh_debt(other));
  }
  check.check(placed, "%s: handshake at %" PRId64 ", not at %" PRId64, label,
              log.taken.empty() ? -1 : log.taken.back().cycle, target);
  const bool done = bench->drain(settings.channel_bound() + 200);
  check.check(done, "%s: request not done %" PRIu64 " cycles after its handshake", label,
              settings.channel_bound() + 200);

  // The scene reached: the entry where this run expects it, asleep at a
  // later handshake, the row kept in power-down, and the debts owed
  bool entered = false;
  for (const auto& event : log.events)
    entered = entered || (event.cmd == entry && event.cycle == entry_seen);
  if (late || hint.offset >= 1) {
    check.check(entered && asleep, "%s: %s at %" PRId64 " %s, %s at the handshake", label,
                command_name(entry), entry_seen, entered ? "seen" : "not seen",
                asleep ? "asleep" : "powered up");
  }
  const bool closed = scene.setup == Setup::CLOSED || scene.setup == Setup::CLOSED_WRITE ||
                      scene.setup == Setup::CLOSED_OWED;
  if (!scene.self_refresh && !closed)
    check.check(row_up, "%s: row of bank %u not open at the handshake", label, HINT_BANK);
  if (closed && (late || hint.offset >= 1))
    check.check(open == 0, "%s: %u rows open at the handshake", label, open);

  // A channel with every row closed may repay by REFAB on its way into
  // self-refresh, so debts are required there only where a row stays open
  // until the PREA
  const bool owes = scene.self_refresh ? scene.setup == Setup::OPEN_OWED
                                       : scene.setup == Setup::CLOSED_OWED ||
                                             scene.setup == Setup::OPEN_OWED ||
                                             scene.setup == Setup::OPEN_LATER;
  if (owes) check.check(most >= 1, "%s: no bank owes a refresh at the handshake", label);

  // Exit, column command and the row of a hit. The state at the handshake
  // and each later entry must be left by its own exit before the column
  // command.
  uint8_t owed_exit = state == DramPower::POWER_DOWN     ? DRAM_PDX
                      : state == DramPower::SELF_REFRESH ? DRAM_SRX
                                                         : DRAM_NOP;
  uint8_t exit_cmd  = DRAM_NOP;
  int64_t column = -1, exit_edge = -1;
  bool    touched = false, wrong_exit = false;
  for (size_t i = before; i < log.events.size(); ++i) {
    const auto& event = log.events[i];
    if (event.cycle <= target) continue;
    if (event.id == id && (event.cmd == DRAM_RD || event.cmd == DRAM_WR)) {
      column = event.cycle;
      break;
    }
    if (event.cmd == DRAM_PDE) owed_exit = DRAM_PDX;
    if (event.cmd == DRAM_SRE) owed_exit = DRAM_SRX;
    if (event.cmd == DRAM_PDX || event.cmd == DRAM_SRX) {
      wrong_exit = wrong_exit || event.cmd != owed_exit;
      owed_exit  = DRAM_NOP;
      exit_edge  = event.cycle;
      exit_cmd   = event.cmd;
    }
    if ((event.cmd == DRAM_ACT || event.cmd == DRAM_PRE || event.cmd == DRAM_PREA) &&
        (event.bank == bank || event.cmd == DRAM_PREA))
      touched = true;
  }
  char exit_text[32] = "no exit";
  if (exit_edge >= 0)
    std::snprintf(exit_text, sizeof exit_text, "%s %+" PRId64, command_name(exit_cmd),
                  exit_edge - target);
  std::printf("%s: entry %" PRId64 ", handshake %+" PRId64 " (%s, most owed %d), %s"
              ", column command %+" PRId64 ", T_CH %" PRIu64 "\n",
              label, entry_seen, target - entry_seen,
              state == DramPower::UP           ? "up"
              : state == DramPower::POWER_DOWN ? "in power-down"
                                               : "in self-refresh",
              most, exit_text, column < 0 ? -1 : column - target, settings.channel_bound());
  if (check.check(column >= 0, "%s: no column command for the request", label)) {
    const uint64_t waited = static_cast<uint64_t>(column - target);
    worst                 = std::max(worst, waited);
    bound                 = settings.channel_bound();
    check.check(waited <= settings.channel_bound(),
                "%s: column command %" PRIu64 " cycles after the handshake, T_CH %" PRIu64, label,
                waited, settings.channel_bound());
    check.check(owed_exit == DRAM_NOP && !wrong_exit,
                "%s: asleep at the handshake or after it, and not woken by the matching exit "
                "ahead of the column command",
                label);
    check.check(!asleep || exit_edge >= 0,
                "%s: no exit between the handshake and the column command", label);
    if (!scene.self_refresh && bank == HINT_BANK)
      check.check(!touched, "%s: row of bank %u closed or opened again ahead of its hit", label,
                  bank);
  }

  // Read the written sector back, again with no announcement
  if (request.write && done) {
    ChanRequest read = request;
    read.write       = false;
    read.wmask       = 0;
    bench->push(read, 3, false);
    check.check(bench->drain(settings.channel_bound() + 200), "%s: read-back not done", label);
  }
  check.check(bench->last_wake() < 0, "%s: i_wake driven at cycle %" PRId64, label,
              bench->last_wake());
  bench->set_observer(nullptr);
  close(*bench, label);
}

// Power-down scenes with pd_idle 8 to 120, then self-refresh scenes with
// power-down off and on and sr_idle 300 to 2500. Each request comes at the
// edge of the entry, up to two before it and up to six after it, or long
// after it, in places after refresh ticks slept through.
void chan_pd_request_no_hint(Context& context) {
  const DramTiming         t;
  const std::vector<Scene> scenes = {
      {false, Setup::CLOSED, 0, true, 40, 0, 255},
      {false, Setup::CLOSED_WRITE, 0, true, 8, 0, 8},
      {false, Setup::CLOSED_WRITE, 0, true, 100, 0, 20},
      {false, Setup::CLOSED_OWED, 1, true, 17, 0, 255},
      {false, Setup::CLOSED_OWED, 3, true, 120, 0, 255},
      {false, Setup::OPEN, 0, true, 17, 0, 255},
      {false, Setup::OPEN, 0, true, 120, 0, 255},
      {false, Setup::OPEN_OWED, 1, true, 8, 0, 255},
      {false, Setup::OPEN_OWED, 3, true, 40, 0, 255},
      {false, Setup::OPEN_LATER, 1, true, 17, 0, 255},
      {false, Setup::OPEN_LATER, 2, true, 100, 0, 255},
      {true, Setup::CLOSED, 0, false, 64, 300, 255},
      {true, Setup::CLOSED, 0, true, 24, 500, 255},
      {true, Setup::CLOSED_OWED, 1, true, 24, 2500, 255},
      {true, Setup::OPEN, 0, false, 64, 300, 255},
      {true, Setup::OPEN, 0, true, 17, 700, 255},
      {true, Setup::OPEN_OWED, 1, true, 40, 400, 255},
  };
  const std::vector<int64_t> power_down   = {-2, -1, 0, 1, 2, 6, HINT_LATE};
  const std::vector<int64_t> self_refresh = {-int64_t(t.t_rp) - 2, -2, -1, 0, 1, 2, HINT_LATE};
  const std::vector<int64_t> few          = {0, 1, HINT_LATE};
  const std::vector<int64_t> late         = {HINT_LATE};

  std::vector<HintCase> cases;
  for (unsigned number = 0; number < scenes.size(); ++number) {
    const Scene& scene  = scenes[number];
    const bool   closed = scene.setup == Setup::CLOSED || scene.setup == Setup::CLOSED_WRITE ||
                        scene.setup == Setup::CLOSED_OWED;
    const std::vector<int64_t>* arrival = scene.self_refresh ? &self_refresh : &power_down;
    if (scene.setup == Setup::OPEN_LATER ||
        (!scene.self_refresh && (scene.setup == Setup::CLOSED || scene.setup == Setup::CLOSED_OWED)))
      arrival = &late;
    else if (scene.ticks >= 3 || scene.setup == Setup::CLOSED_OWED)
      arrival = &few;
    for (int64_t offset : *arrival)
      for (Ask ask : {Ask::READ_ROW, Ask::WRITE_ROW, Ask::READ_CLOSED, Ask::WRITE_CLOSED})
        if (!closed || ask == Ask::READ_CLOSED || ask == Ask::WRITE_CLOSED)
          cases.push_back({number, ask, offset});
  }

  // Entry edge of each scene, from a first run that sends no request
  std::vector<int64_t> entries(scenes.size(), -1);
  uint64_t             worst = 0, bound = 0;
  for (unsigned index = 0; index < cases.size(); ++index) {
    if (context.only_run >= 0 && static_cast<unsigned>(context.only_run) != index) continue;
    const HintCase& hint  = cases[index];
    const Scene&    scene = scenes[hint.scene];
    if (hint.offset != HINT_LATE && entries[hint.scene] < 0) {
      ChanSettings settings = hint_settings(scene);
      auto         bench    = context.bench(settings, 1100 + hint.scene);
      CommandLog   log;
      bench->set_observer(&log);
      const int64_t from  = prepare_scene(*bench, scene);
      const int64_t limit = from + scene.sr_idle + scene.pd_idle + 3 * t.t_refi;
      entries[hint.scene] =
          step_to_entry(*bench, log, scene.self_refresh ? DRAM_SRE : DRAM_PDE, from, limit);
      bench->set_observer(nullptr);
      if (!context.checker->check(entries[hint.scene] >= 0,
                                  "chan_pd_request_no_hint scene %u: no entry in the first run",
                                  hint.scene))
        continue;
    }
    run_hint(context, scenes, hint, index, entries[hint.scene], worst, bound);
  }
  std::printf("chan_pd_request_no_hint: %zu cases, column command at most %" PRIu64
              " cycles after the handshake, T_CH %" PRIu64 "\n",
              cases.size(), worst, bound);
}

// =============================================================================
// Held open row beside an open row at power-down
// =============================================================================

struct HeldOpenCase {
  bool     held;      // bank of the first write held from its push on
  bool     announce;  // both writes announced by i_wake
  unsigned postpone;
  unsigned owed;      // ticks slept through before the writes
  unsigned pd_idle;
  unsigned row_idle;
  unsigned t_rfcpb;
};

// What one case saw, for the comparison of the two kinds
struct HeldOpenResult {
  bool    seen   = false;
  int64_t pde    = 0;  // PDE less the start of the idle stretch
  size_t  refpbs = 0;  // REFPB after the wake
};

// Two writes wake a channel asleep with every row closed and every bank
// owing owed refreshes, and open rows in bank held and bank open. With the
// row of bank held held, the idle channel refreshes by REFPB every
// precharged bank that is not held until none owes (specification 11.5)
// and then powers down, t_rfcpb after the last REFPB, with both rows open
// (11.6). With no hold, the open row that is not held lets no refresh start
// once the channel is idle, and PDE follows pd_idle with the debts kept.
// t_rfcpb is low enough that a REFPB every t_rfcpb cycles repays every bank
// before row_idle could close the open row.
void run_held_open(Context& context, const HeldOpenCase& held_open, unsigned index,
                   unsigned bank_held, unsigned bank_open, HeldOpenResult& result) {
  Checker&     check = *context.checker;
  ChanSettings settings;
  settings.timing.t_rfcpb = held_open.t_rfcpb;
  settings.ref_postpone   = held_open.postpone;
  settings.pd_enable      = true;
  settings.pd_idle        = held_open.pd_idle;
  settings.sr_enable      = false;
  settings.row_idle       = held_open.row_idle;
  auto              bench = context.bench(settings, 1500 + index);
  const DramTiming& t     = settings.timing;
  CommandLog        log;
  bench->set_observer(&log);
  char label[160];
  std::snprintf(label, sizeof label,
                "chan_pd_held_and_open case %u (%s, %s, P %u, %u owed, pd_idle %u, row_idle %u, "
                "t_rfcpb %u, banks %u and %u)",
                index, held_open.held ? "held row" : "no hold",
                held_open.announce ? "announced" : "unannounced", held_open.postpone,
                held_open.owed, held_open.pd_idle, held_open.row_idle, held_open.t_rfcpb,
                bank_held, bank_open);
  auto finish_case = [&]() {
    bench->set_row_hold(0);
    bench->set_observer(nullptr);
    close(*bench, label);
  };

  // Asleep with every row closed through the ticks
  bench->run(t.t_init + 20);
  for (unsigned tick = 0; tick < held_open.owed; ++tick) {
    run_to_tick(*bench, 0);
    bench->step();
  }
  bench->run(10);
  bool asleep = bench->dram().power() == DramPower::POWER_DOWN;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    asleep = asleep && !bench->dram().bank_open(bank) &&
             bench->dram().refresh_debt(bank) == static_cast<int>(held_open.owed);
  if (!check.check(asleep, "%s: not asleep with every row closed and %u owed by every bank",
                   label, held_open.owed))
    return finish_case();

  // The two writes, the first to a bank held from the push on
  const unsigned rows[2]  = {row_of(bank_held, index % 4), row_of(bank_open, 1 + index % 3)};
  const unsigned banks[2] = {bank_held, bank_open};
  const int64_t  next     = bench->next_refresh_tick();
  const int64_t  push     = static_cast<int64_t>(bench->cycle());
  log.clear();
  if (held_open.held) bench->set_row_hold(static_cast<uint16_t>(1u << bank_held));
  for (unsigned n = 0; n < 2; ++n) {
    ChanRequest write;
    write.write = true;
    write.bank  = banks[n];
    write.row   = rows[n];
    write.col   = (index + 7 * n) % DRAM_COLUMNS;
    bench->fill_random(write);
    bench->push(write, 3, held_open.announce);
  }
  bench->step();
  const int64_t wake = bench->last_wake();

  // Until the PDE after both WRs
  int64_t                     last_wr   = -1, pde = -1;
  unsigned                    writes    = 0;
  bool                        rows_open = false;
  std::array<int, DRAM_BANKS> debt_at_pde{};
  size_t                      seen      = 0;
  while (static_cast<int64_t>(bench->cycle()) < next - 16 && pde < 0) {
    bench->step();
    for (; seen < log.events.size(); ++seen) {
      const auto& event = log.events[seen];
      if (event.cmd == DRAM_WR) {
        ++writes;
        last_wr = event.cycle;
      }
      if (event.cmd == DRAM_PDE && writes == 2 && pde < 0) {
        pde       = event.cycle;
        rows_open = true;
        for (unsigned n = 0; n < 2; ++n)
          rows_open = rows_open && bench->dram().bank_open(banks[n]) &&
                      bench->dram().open_row(banks[n]) == rows[n];
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
          debt_at_pde[bank] = bench->dram().refresh_debt(bank);
      }
    }
  }
  if (!check.check(pde > last_wr && writes == 2,
                   "%s: %u WR, no PDE after them by cycle %" PRId64, label, writes, next - 16))
    return finish_case();

  // Commands from the wake to the PDE. The channel is idle from the cycle
  // after the last write beat, and the wait that each command explains is
  // that of the power-down entry check.
  const int64_t                   idle = last_wr + t.t_wl + 2;
  int64_t                         due  = idle + held_open.pd_idle;
  int64_t                         last_refresh = -1, first_idle_refresh = -1;
  unsigned                        stray = 0, spacing = 0, late_refresh = 0;
  std::array<int, DRAM_BANKS>     refreshed{};
  std::array<int64_t, DRAM_BANKS> last_pb;
  std::string                     sequence;
  last_pb.fill(-1);
  for (const auto& event : log.events) {
    if (event.cycle >= pde) break;
    const bool mine = event.bank == bank_held || event.bank == bank_open;
    sequence += command_name(event.cmd);
    if (event.cmd != DRAM_PDX) sequence += std::to_string(event.bank);
    sequence += " ";
    due = std::max<int64_t>(due, event.cycle + closing_wait(t, event.cmd));
    switch (event.cmd) {
      case DRAM_PDX:
        continue;
      case DRAM_ACT:
      case DRAM_WR:
        if (!mine) ++stray;
        continue;
      case DRAM_REFPB:
        break;
      default:
        ++stray;
        continue;
    }
    if (mine) ++stray;
    ++refreshed[event.bank];
    if (last_pb[event.bank] >= 0 &&
        event.cycle - last_pb[event.bank] < static_cast<int64_t>(t.t_rfcpb))
      ++spacing;
    last_pb[event.bank] = event.cycle;
    last_refresh        = event.cycle;
    if (event.cycle > last_wr && first_idle_refresh < 0) first_idle_refresh = event.cycle;
    if (event.cycle > idle) ++late_refresh;
  }
  result.seen   = true;
  result.pde    = pde - idle;
  result.refpbs = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) result.refpbs += refreshed[bank];
  std::printf("%s: from the push at %" PRId64 ": last WR %+" PRId64 ", idle %+" PRId64
              ", PDE %+" PRId64 " (due by %+" PRId64 "), %zu REFPB, the last %+" PRId64 ": %s\n",
              label, push, last_wr - push, idle - push, pde - push, due + PD_LATE - push,
              result.refpbs, last_refresh < 0 ? 0 : last_refresh - push, sequence.c_str());

  check.check(stray == 0, "%s: expected PDX, the two writes and REFPB to other banks, seen %s",
              label, sequence.c_str());
  check.check(spacing == 0, "%s: %u REFPB to one bank within t_rfcpb", label, spacing);
  check.check(rows_open, "%s: rows of banks %u and %u not both open at PDE", label, bank_held,
              bank_open);
  check.check(pde <= due + static_cast<int64_t>(PD_LATE),
              "%s: PDE %" PRId64 " cycles into the idle stretch, due by %" PRId64, label,
              pde - idle, due + PD_LATE - idle);
  if (last_refresh >= 0)
    check.check(pde >= last_refresh + static_cast<int64_t>(t.t_rfcpb),
                "%s: PDE %" PRId64 " cycles after the last REFPB, t_rfcpb %u", label,
                pde - last_refresh, t.t_rfcpb);
  if (held_open.announce && first_idle_refresh >= 0)
    check.check(first_idle_refresh >= wake + static_cast<int64_t>(WAKE_REFRESH),
                "%s: refresh %" PRId64 " cycles after i_wake with nothing queued", label,
                first_idle_refresh - wake);
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    const bool mine  = bank == bank_held || bank == bank_open;
    const int  owed  = static_cast<int>(held_open.owed);
    const int  left  = mine || !held_open.held ? owed - refreshed[bank] : 0;
    const int  times = mine ? 0 : held_open.held ? owed : refreshed[bank];
    check.check(refreshed[bank] == times && debt_at_pde[bank] == left,
                "%s: bank %u refreshed by %d REFPB and owing %d at PDE, expected %d and %d", label,
                bank, refreshed[bank], debt_at_pde[bank], times, left);
  }
  if (!held_open.held)
    check.check(late_refresh == 0, "%s: %u REFPB in the idle stretch with a row open and no hold",
                label, late_refresh);

  // Asleep with both rows open past row_idle, or up to the next tick
  const size_t  after = log.events.size();
  const int64_t until = std::min<int64_t>(last_wr + held_open.row_idle + 64, next - 16);
  while (static_cast<int64_t>(bench->cycle()) < until) bench->step();
  bool kept = log.events.size() == after && bench->dram().power() == DramPower::POWER_DOWN;
  for (unsigned n = 0; n < 2; ++n)
    kept = kept && bench->dram().bank_open(banks[n]) && bench->dram().open_row(banks[n]) == rows[n];
  check.check(kept, "%s: %zu commands after PDE, power-down left or a row closed by cycle %" PRId64,
              label, log.events.size() - after, until);
  finish_case();
}

// Every debt from 1 to P for P of 8, 3 and 1, each with and without the
// hold, with pd_idle from 8 to 150 and row_idle from 200 to 255. The writes
// are announced where pd_idle outlasts the 64 cycles after i_wake in which
// an idle channel starts no refresh.
void chan_pd_held_and_open(Context& context) {
  const unsigned pd_idles[]  = {8, 17, 40, 100, 150};
  const unsigned row_idles[] = {255, 230, 200};
  std::vector<HeldOpenCase> points;
  for (unsigned postpone : {8u, 3u, 1u})
    for (unsigned owed = 1; owed <= postpone; ++owed) {
      const unsigned number   = static_cast<unsigned>(points.size());
      const unsigned pd_idle  = pd_idles[number % 5];
      const unsigned row_idle = row_idles[number % 3];
      const bool     announce = pd_idle >= 100;
      const unsigned budget   = row_idle - 32 - (announce ? WAKE_REFRESH : 0);
      const unsigned t_rfcpb  = std::max(1u, std::min(72u, budget / ((DRAM_BANKS - 2) * owed)));
      points.push_back({true, announce, postpone, owed, pd_idle, row_idle, t_rfcpb});
    }

  unsigned refreshed = 0;
  for (unsigned number = 0; number < points.size(); ++number) {
    const unsigned bank_held = (3 * number + 1) % DRAM_BANKS;
    const unsigned bank_open = (bank_held + 5 + number % 7) % DRAM_BANKS;
    HeldOpenResult results[2];
    for (unsigned kind = 0; kind < 2; ++kind) {
      const unsigned index = 2 * number + kind;
      if (context.only_run >= 0 && static_cast<unsigned>(context.only_run) != index) continue;
      HeldOpenCase held_open = points[number];
      held_open.held         = kind == 0;
      run_held_open(context, held_open, index, bank_held, bank_open, results[kind]);
    }
    if (!results[0].seen || !results[1].seen) continue;
    std::printf("chan_pd_held_and_open: %u owed, P %u: PDE %+" PRId64 " with the hold after %zu "
                "REFPB, %+" PRId64 " without it after %zu\n",
                points[number].owed, points[number].postpone, results[0].pde, results[0].refpbs,
                results[1].pde, results[1].refpbs);
    if (results[0].refpbs > results[1].refpbs) ++refreshed;
  }
  if (context.only_run < 0)
    std::printf("chan_pd_held_and_open: %u of %zu debts refreshed further under the hold\n",
                refreshed, points.size());
}

// =============================================================================

struct TestEntry {
  const char* name;
  void (*run)(Context&);
};

const TestEntry TESTS[] = {
    {"chan_rand_default", chan_rand_default},
    {"chan_rand_timings", chan_rand_timings},
    {"chan_row_hit_refresh", chan_row_hit_refresh},
    {"chan_same_column_order", chan_same_column_order},
    {"chan_backpressure", chan_backpressure},
    {"chan_idle_refresh", chan_idle_refresh},
    {"chan_stream_util", chan_stream_util},
    {"chan_power_states", chan_power_states},
    {"chan_reset_traffic", chan_reset_traffic},
    {"chan_inject", chan_inject},
    {"chan_sched_policy", chan_sched_policy},
    {"chan_fill_hold_refresh", chan_fill_hold_refresh},
    {"chan_fill_hold_self_refresh", chan_fill_hold_self_refresh},
    {"cov_prea_sre", cov_prea_sre},
    {"chan_hold_rise_sre", chan_hold_rise_sre},
    {"chan_wake_refresh", chan_wake_refresh},
    {"chan_idle_open_row", chan_idle_open_row},
    {"chan_row_hit_mark", chan_row_hit_mark},
    {"chan_row_idle_arrival", chan_row_idle_arrival},
    {"chan_postpone_lowered", chan_postpone_lowered},
    {"chan_pd_refresh_owed", chan_pd_refresh_owed},
    {"chan_pd_idle_close_refresh", chan_pd_idle_close_refresh},
    {"chan_pd_request_no_hint", chan_pd_request_no_hint},
    {"chan_pd_held_and_open", chan_pd_held_and_open},
};

}  // namespace
}  // namespace bdz

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  std::string test;
  uint64_t    seed     = 1;
  int         only_run = -1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) {
      seed = std::strtoull(argv[i] + 6, nullptr, 0);
    } else if (std::strncmp(argv[i], "+run=", 5) == 0) {
      only_run = std::atoi(argv[i] + 5);
    } else if (std::strncmp(argv[i], "+trace=", 7) == 0) {
      char* rest            = nullptr;
      bdz::chan_trace_first = std::strtoll(argv[i] + 7, &rest, 0);
      bdz::chan_trace_last  = *rest == ':' ? std::strtoll(rest + 1, nullptr, 0) : INT64_MAX;
    } else if (argv[i][0] != '+') {
      test = argv[i];
    }
  }

  for (const bdz::TestEntry& entry : bdz::TESTS) {
    if (test != entry.name) continue;
    int64_t      clock = 0;
    bdz::Checker checker(&clock);
    bdz::Context run{seed, only_run, &checker, &clock};
    std::printf("%s: seed %" PRIu64 "\n", entry.name, seed);
    entry.run(run);
    std::printf("%s: %" PRIu64 " passed, %" PRIu64 " failed\n", entry.name, checker.passed(),
                checker.failed());
    return checker.failed() == 0 && checker.passed() > 0 ? 0 : 1;
  }
  std::printf("unknown test '%s'; tests are:", test.c_str());
  for (const bdz::TestEntry& entry : bdz::TESTS) std::printf(" %s", entry.name);
  std::printf("\n");
  return 2;
}
