// =============================================================================
// tests_chan_wake.cpp : refresh against waking reads, open rows, row hits
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

constexpr unsigned ROW_IDLE_LONG  = 255;
constexpr uint32_t SCHED_DEFAULT  = 0x00200100;
constexpr uint32_t SCHED_ROW_IDLE = (ROW_IDLE_LONG << 16) | 256u;
constexpr int      POSTPONE       = 8;

// =============================================================================
// Channel watch
// =============================================================================

struct Command {
  int64_t  cycle;
  unsigned cmd;
  unsigned bank;
};

// Refresh ticks and commands of the four channels, as the DRAM models see
// them. A tick is the debt sum of a channel rising by 16 once the refresh of
// the same edge is counted back. It takes over env.on_cycle.
class ChannelWatch {
 public:
  explicit ChannelWatch(Env& env) : env_(env) {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      sums_[channel] = debt_sum(channel);
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        debt_before_[channel][bank] = env_.dram(channel).refresh_debt(bank);
        open_before_[channel][bank] = env_.dram(channel).bank_open(bank);
      }
    }
    env_.on_cycle = [this] { sample(); };
  }
  ChannelWatch(const ChannelWatch&) = delete;
  ChannelWatch& operator=(const ChannelWatch&) = delete;
  ~ChannelWatch() { env_.on_cycle = nullptr; }

  int64_t tick(unsigned channel) const { return tick_[channel]; }
  const std::vector<Command>& log(unsigned channel) const { return log_[channel]; }

  // Debt of every bank with the last tick counted, and its row state just
  // before that tick, since a PRE may share the tick's edge
  int debt_at_tick(unsigned channel, unsigned bank) const { return debt_at_tick_[channel][bank]; }
  bool open_at_tick(unsigned channel, unsigned bank) const { return open_at_tick_[channel][bank]; }

  // Power-down that has seen a tick since its PDE
  bool slept_through_tick(unsigned channel) const {
    return env_.dram(channel).power() == DramPower::POWER_DOWN && tick_[channel] > entry_[channel];
  }
  unsigned banks_owing(unsigned channel) const {
    unsigned count = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      count += env_.dram(channel).refresh_debt(bank) >= 1;
    return count;
  }

  int least_debt(unsigned channel) const {
    int least = DRAM_DEBT_MAX;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      least = std::min(least, env_.dram(channel).refresh_debt(bank));
    return least;
  }
  int most_debt(unsigned channel) const {
    int most = DRAM_DEBT_MIN;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      most = std::max(most, env_.dram(channel).refresh_debt(bank));
    return most;
  }

  // Steps to the next tick of channel 0, which every channel shares
  bool next_tick(int64_t limit) {
    const int64_t mark = tick_[0];
    return env_.run_until([&] { return tick_[0] != mark; }, limit, "a refresh tick");
  }

 private:
  int debt_sum(unsigned channel) const {
    int sum = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      sum += env_.dram(channel).refresh_debt(bank);
    return sum;
  }

  // The pins were sampled at the edge before the cycle count moved on
  void sample() {
    const int64_t edge = env_.cycle() - 1;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramPins& pins = env_.dram_pins(channel);
      const int sum   = debt_sum(channel);
      const int taken = pins.cmd == DRAM_REFAB ? 16 : pins.cmd == DRAM_REFPB ? 1 : 0;
      if (sum - sums_[channel] + taken == int(DRAM_BANKS)) {
        tick_[channel] = edge;
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
          debt_at_tick_[channel][bank] = debt_before_[channel][bank] + 1;
          open_at_tick_[channel][bank] = open_before_[channel][bank];
        }
      }
      sums_[channel] = sum;
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        debt_before_[channel][bank] = env_.dram(channel).refresh_debt(bank);
        open_before_[channel][bank] = env_.dram(channel).bank_open(bank);
      }
      if (pins.cmd == DRAM_PDE) entry_[channel] = edge;
      if (pins.cmd != DRAM_NOP) log_[channel].push_back({edge, pins.cmd, pins.bank});
    }
  }

  Env&                                                 env_;
  std::array<int, CHANNELS>                            sums_{};
  std::array<int64_t, CHANNELS>                        tick_{-1, -1, -1, -1};
  std::array<int64_t, CHANNELS>                        entry_{-1, -1, -1, -1};
  std::array<std::vector<Command>, CHANNELS>           log_;
  std::array<std::array<int, DRAM_BANKS>, CHANNELS>    debt_at_tick_{};
  std::array<std::array<bool, DRAM_BANKS>, CHANNELS>   open_at_tick_{};
  std::array<std::array<int, DRAM_BANKS>, CHANNELS>    debt_before_{};
  std::array<std::array<bool, DRAM_BANKS>, CHANNELS>   open_before_{};
};

// =============================================================================
// Helpers
// =============================================================================

// Way whose row of the superblock's set holds the sector in the DRAM model
int way_in_dram(Env& env, uint64_t sb, unsigned sector) {
  const Placement where = place(sb, env.set_w());
  for (unsigned way = 0; way < 4; ++way)
    if (env.dram(where.channel).written(where.bank(way), where.row(way), sector)) return int(way);
  return -1;
}

bool asleep(Env& env, unsigned channel) {
  return env.dram(channel).power() == DramPower::POWER_DOWN;
}

const char* command_name(unsigned cmd) {
  static const char* const NAMES[] = {"NOP", "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  return cmd < 12 ? NAMES[cmd] : "?";
}

// Commands of a channel between two cycles, as offsets from the first
void print_commands(const std::vector<Command>& log, int64_t from, int64_t to, const char* label) {
  std::printf("    %s:", label);
  unsigned refreshes = 0;
  for (const Command& command : log) {
    if (command.cycle < from || command.cycle > to) continue;
    if (command.cmd == DRAM_REFPB && ++refreshes > 3) continue;
    std::printf(" %s", command_name(command.cmd));
    if (command.cmd <= DRAM_PRE || command.cmd == DRAM_REFPB) std::printf("(%u)", command.bank);
    std::printf("@%lld", static_cast<long long>(command.cycle - from));
  }
  if (refreshes > 3) std::printf(", %u REFPB in all", refreshes);
  std::printf("\n");
}

// =============================================================================
// Read hit on a channel that wakes owing postponable refreshes
// =============================================================================

struct WakeSample {
  uint64_t sb       = 0;
  unsigned slice    = 0;
  unsigned channel  = 0;
  unsigned bank     = 0;
  unsigned row      = 0;
  unsigned home     = 0;  // home channel of a fetched block
  uint64_t partner  = 0;  // superblock whose block takes the line
  int64_t  baseline = -1;
};

struct Measure {
  TxnPtr  read;
  bool    reached = false;
  int64_t cycles  = -1;
};

// Sectors 0 to 3 of each superblock written with the allocation hint
void make_resident(Env& env, const std::vector<WakeSample>& samples) {
  unsigned port = 0;
  for (const WakeSample& sample : samples)
    env.submit(port++ % HOST_PORTS,
               make_write(sample.sb * SUPERBLOCK_BYTES, 7, 5, BURST_INCR, 0x1, WRITE_ALLOC,
                          env.random()));
  settle(env, 500);
}

// Two superblocks per channel on banks not used yet, each alone in its
// tag-cache line. Candidates lie 257 superblocks apart, so that no
// next-line fetch reaches another candidate's line.
std::vector<WakeSample> plain_samples(Env& env, uint64_t first) {
  std::vector<WakeSample> list;
  std::array<unsigned, CHANNELS> taken{};
  std::array<uint32_t, CHANNELS> banks{};
  std::array<std::vector<uint32_t>, 2> lines;
  for (uint64_t sb = first; list.size() < 2 * CHANNELS; sb += 257) {
    const Placement where = place(sb, env.set_w());
    const uint32_t line   = env.line_of_set(where.set);
    if (taken[where.channel] >= 2 || (banks[where.channel] >> where.bank(0)) & 1) continue;
    if (env.reserved(where.set)) continue;
    if (std::count(lines[where.slice].begin(), lines[where.slice].end(), line)) continue;
    ++taken[where.channel];
    banks[where.channel] |= 1u << where.bank(0);
    lines[where.slice].push_back(line);
    WakeSample sample;
    sample.sb      = sb;
    sample.slice   = where.slice;
    sample.channel = where.channel;
    list.push_back(sample);
  }

  // one sample per channel in each round
  std::stable_sort(list.begin(), list.end(), [](const WakeSample& a, const WakeSample& b) {
    return a.channel < b.channel;
  });
  std::vector<WakeSample> rounds;
  for (unsigned round = 0; round < 2; ++round)
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      rounds.push_back(list[2 * channel + round]);
  return rounds;
}

// Row of each resident sample, from the DRAM model
bool locate(Env& env, std::vector<WakeSample>& samples) {
  for (WakeSample& sample : samples) {
    const int way = way_in_dram(env, sample.sb, 0);
    if (!env.checker().check(way >= 0, "superblock 0x%llx not found in the DRAM",
                             static_cast<unsigned long long>(sample.sb)))
      return false;
    const Placement where = place(sample.sb, env.set_w());
    sample.bank = where.bank(unsigned(way));
    sample.row  = where.row(unsigned(way));
  }
  return true;
}

// Result of one measured read, judged against its bound
struct Tally {
  const char* name;
  unsigned    reached = 0;
  unsigned    met     = 0;
  int64_t     best    = INT64_MAX;
  int64_t     worst   = -1;

  void add(Env& env, const WakeSample& sample, const Measure& measure, int64_t bound) {
    if (!measure.reached || measure.cycles < 0) return;
    ++reached;
    best  = std::min(best, measure.cycles);
    worst = std::max(worst, measure.cycles);
    if (env.checker().check(measure.cycles <= bound,
                            "%s, superblock 0x%llx on channel %u bank %u: first beat after %lld "
                            "cycles, bound %lld",
                            name, static_cast<unsigned long long>(sample.sb), sample.channel,
                            sample.bank, static_cast<long long>(measure.cycles),
                            static_cast<long long>(bound)))
      ++met;
  }

  void report(Env& env, unsigned expected, const char* bound_text) {
    std::printf("%s: %u of %u reads reached the case, %u within %s, first beat %lld to %lld "
                "cycles\n",
                name, reached, expected, met, bound_text,
                static_cast<long long>(reached ? best : -1), static_cast<long long>(worst));
    env.checker().check(reached == expected, "%s: only %u of %u reads reached the case", name,
                        reached, expected);
  }
};

// A measured read wakes a channel that has slept through a tick and owes at
// least one refresh, none of them forced. A closed-bank sample comes after
// two such ticks, so every bank owes (no debt falls below -1). An open-row
// sample needs its row open.
Measure start_wake_read(Env& env, ChannelWatch& watch, const WakeSample& sample, unsigned sector,
                        bool open, unsigned port) {
  Measure measure;
  const DramChannel& dram = env.dram(sample.channel);
  const bool slept = watch.slept_through_tick(sample.channel);
  const int  least = watch.least_debt(sample.channel);
  const int  most  = watch.most_debt(sample.channel);
  const bool debts_ok = most >= 1 && most <= POSTPONE && (open || least >= 1);
  const bool row_ok = open ? dram.bank_open(sample.bank) && dram.open_row(sample.bank) == sample.row
                           : !dram.bank_open(sample.bank);
  const bool line_ok = env.line_holds(sample.slice, place(sample.sb, env.set_w()).set);
  measure.reached = slept && debts_ok && row_ok && line_ok;
  env.checker().check(measure.reached,
                      "superblock 0x%llx: case not reached at the read (asleep through a tick %d, "
                      "debts %d to %d, bank %u %s, line held %d)",
                      static_cast<unsigned long long>(sample.sb), slept, least, most, sample.bank,
                      dram.bank_open(sample.bank) ? "open" : "closed", line_ok);
  std::printf("  channel %u wakes with %u banks owing, debts %d to %d\n", sample.channel,
              watch.banks_owing(sample.channel), least, most);
  measure.read = sector_read(sector_addr(sample.sb, sector), NO_ALLOC, 0, uint8_t(0x20 + port));
  env.checker().check(env.submit(port, measure.read), "port %u: measured read not queued", port);
  return measure;
}

void finish_read(ChannelWatch& watch, const WakeSample& sample, Measure& measure,
                 const char* what) {
  if (!measure.read || !measure.read->done) return;
  measure.cycles = measure.read->first_cycle - measure.read->addr_cycle;
  std::printf("  %s, superblock 0x%llx channel %u bank %u: first beat %lld cycles after AR\n",
              what, static_cast<unsigned long long>(sample.sb), sample.channel, sample.bank,
              static_cast<long long>(measure.cycles));
  print_commands(watch.log(sample.channel), measure.read->addr_cycle, measure.read->first_cycle,
                 "data channel");
  if (sample.partner)
    print_commands(watch.log(sample.home), measure.read->addr_cycle, measure.read->first_cycle,
                   "home channel");
}

bool wait_reads(Env& env, std::vector<Measure*> list) {
  return env.run_until(
      [&] {
        for (const Measure* measure : list)
          if (measure->read && !measure->read->done) return false;
        return true;
      },
      20000, "the measured reads");
}

bool check_tick(Env& env, ChannelWatch& watch, int64_t expected) {
  return env.checker().check(watch.tick(0) == expected, "tick at cycle %lld, expected %lld",
                             static_cast<long long>(watch.tick(0)),
                             static_cast<long long>(expected));
}

// Each round takes one sample per channel, from the anchor tick on. A read
// of sector 0 wakes each channel to pay its debts, and the channel powers
// down again. A closed-bank round then sleeps through two ticks. An
// open-row round lengthens row_idle and opens the row with a second read
// shortly before the next tick, while nothing is owed.
bool plain_rounds(Env& env, ChannelWatch& watch, std::vector<WakeSample>& samples, bool open,
                  Tally& tally, int64_t bound, int64_t& anchor) {
  const int64_t period = env.dram(0).timing().t_refi;
  for (unsigned round = 0; round < 2; ++round) {
    const int64_t tick = anchor;
    const int64_t read_tick = tick + (open ? 1 : 2) * period;
    WakeSample* const chosen = &samples[CHANNELS * round];

    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      if (!run_to(env, tick + 300 + 40 * channel, "the read that pays the debts")) return false;
      env.submit(channel, sector_read(sector_addr(chosen[channel].sb, 0), NO_ALLOC, 0, 0x11));
    }

    if (open) {
      if (!run_to(env, read_tick - 300, "the row_idle change")) return false;
      env.checker().check(env.apb_write(reg::SCHED_CTRL, SCHED_ROW_IDLE), "SCHED_CTRL refused");
      for (unsigned channel = 0; channel < CHANNELS; ++channel) {
        if (!run_to(env, read_tick - 140 + 10 * channel, "the read that opens the row"))
          return false;
        env.checker().check(watch.most_debt(channel) <= 0,
                            "channel %u owes refreshes before the row is opened", channel);
        env.submit(channel, sector_read(sector_addr(chosen[channel].sb, 0), NO_ALLOC, 0, 0x12));
      }
    }

    std::array<Measure, CHANNELS> measures;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      if (!run_to(env, read_tick + 6 + (open ? 30 : 60) * channel, "the measured read"))
        return false;
      if (channel == 0) check_tick(env, watch, read_tick);
      measures[channel] = start_wake_read(env, watch, chosen[channel], open ? 2 : 1, open, channel);
    }
    wait_reads(env, {&measures[0], &measures[1], &measures[2], &measures[3]});
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      finish_read(watch, chosen[channel], measures[channel], tally.name);
      tally.add(env, chosen[channel], measures[channel], bound);
    }
    if (open)
      env.checker().check(env.apb_write(reg::SCHED_CTRL, SCHED_DEFAULT), "SCHED_CTRL refused");
    anchor = read_tick;
  }
  return true;
}

// Superblocks X that share a line with a partner Y of another line tag, one
// per slice in each round. Spaced as in plain_samples.
std::vector<WakeSample> fetched_samples(Env& env, uint64_t first, unsigned rounds) {
  std::array<std::vector<WakeSample>, 2> per_slice;
  for (uint64_t sb = first; per_slice[0].size() < rounds || per_slice[1].size() < rounds;
       sb += 257) {
    const uint64_t other  = sb ^ (uint64_t(1) << (env.line_w() + 1)) ^ 1;
    const Placement where = place(sb, env.set_w()), theirs = place(other, env.set_w());
    if (where.slice != theirs.slice || env.line_of_set(where.set) != env.line_of_set(theirs.set) ||
        where.set == theirs.set || env.reserved(where.set) || env.reserved(theirs.set))
      continue;
    if (per_slice[where.slice].size() >= rounds) continue;
    WakeSample sample;
    sample.sb      = sb;
    sample.slice   = where.slice;
    sample.channel = where.channel;
    sample.home    = env.home(where.slice, where.set).channel;
    sample.partner = other;
    per_slice[where.slice].push_back(sample);
  }
  std::vector<WakeSample> list;
  for (unsigned round = 0; round < rounds; ++round)
    for (unsigned slice = 0; slice < 2; ++slice) list.push_back(per_slice[slice][round]);
  return list;
}

// A range clean of the partner puts its block in the shared line
bool displace(Env& env, const WakeSample& sample) {
  env.maint_range(sample.partner, sample.partner);
  return env.maint_start(false, true) >= 0 && env.maint_wait(20000);
}

// The measured read must fetch its block while the data and home channels
// sleep. Without a tick neither owes anything. With one, both have slept
// through it and owe unforced refreshes.
Measure start_fetched_read(Env& env, ChannelWatch& watch, const WakeSample& sample, bool owed,
                           unsigned port) {
  Measure measure;
  const unsigned pair[2] = {sample.channel, sample.home};
  bool down = true, debts_ok = true;
  for (unsigned channel : pair) {
    down = down && asleep(env, channel) && (!owed || watch.slept_through_tick(channel));
    const int most = watch.most_debt(channel);
    debts_ok = debts_ok && (owed ? most >= 1 && most <= POSTPONE : most <= 0);
  }
  const bool line_ok = !env.line_holds(sample.slice, place(sample.sb, env.set_w()).set);
  measure.reached = down && debts_ok && line_ok;
  env.checker().check(measure.reached,
                      "superblock 0x%llx: case not reached at the %s read (asleep %d, debts at "
                      "most %d and %d, block in the line %d)",
                      static_cast<unsigned long long>(sample.sb), owed ? "owing" : "baseline",
                      down, watch.most_debt(sample.channel), watch.most_debt(sample.home),
                      !line_ok);
  if (owed)
    std::printf("  channels %u and %u wake with %u and %u banks owing\n", sample.channel,
                sample.home, watch.banks_owing(sample.channel), watch.banks_owing(sample.home));
  measure.read =
      sector_read(sector_addr(sample.sb, owed ? 2 : 1), NO_ALLOC, 0, uint8_t(0x30 + port));
  env.checker().check(env.submit(port, measure.read), "port %u: measured read not queued", port);
  return measure;
}

// Each round takes one sample per slice. Reads of sector 0 of the plain
// samples wake all four channels to pay their debts, the partners displace
// the blocks, and a read in mid-interval gives the latency without a tick.
// The blocks are displaced again, and a read after the next tick gives the
// latency with both channels owing.
bool fetched_rounds(Env& env, ChannelWatch& watch, std::vector<WakeSample>& fetched,
                    const std::vector<WakeSample>& plain, Tally& tally, int64_t anchor) {
  const int64_t period = env.dram(0).timing().t_refi;
  const unsigned rounds = unsigned(fetched.size() / 2);
  for (unsigned round = 0; round < rounds; ++round) {
    const int64_t tick = anchor;
    const int64_t next = tick + period;
    WakeSample* const pair = &fetched[2 * round];

    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      if (!run_to(env, tick + 400 + 20 * channel, "the read that pays the debts")) return false;
      env.submit(channel, sector_read(sector_addr(plain[channel].sb, 0), NO_ALLOC, 0, 0x11));
    }
    if (!run_to(env, tick + 560, "the first displacement")) return false;
    if (!displace(env, pair[0]) || !displace(env, pair[1])) return false;

    std::array<Measure, 2> baseline;
    for (unsigned slice = 0; slice < 2; ++slice) {
      if (!run_to(env, tick + 1000 + 100 * slice, "the read without a tick")) return false;
      baseline[slice] = start_fetched_read(env, watch, pair[slice], false, slice);
    }
    wait_reads(env, {&baseline[0], &baseline[1]});
    for (unsigned slice = 0; slice < 2; ++slice) {
      finish_read(watch, pair[slice], baseline[slice], "fetched block, no tick");
      pair[slice].baseline = baseline[slice].reached ? baseline[slice].cycles : -1;
    }

    if (!run_to(env, tick + 1250, "the second displacement")) return false;
    if (!displace(env, pair[0]) || !displace(env, pair[1])) return false;

    std::array<Measure, 2> owing;
    for (unsigned slice = 0; slice < 2; ++slice) {
      if (!run_to(env, next + 10 + 140 * slice, "the read after the tick")) return false;
      if (slice == 0) check_tick(env, watch, next);
      owing[slice] = start_fetched_read(env, watch, pair[slice], true, 2 + slice);
    }
    wait_reads(env, {&owing[0], &owing[1]});
    for (unsigned slice = 0; slice < 2; ++slice) {
      finish_read(watch, pair[slice], owing[slice], tally.name);
      if (pair[slice].baseline < 0) owing[slice].reached = false;
      tally.add(env, pair[slice], owing[slice], pair[slice].baseline);
    }
    anchor = next;
  }
  return true;
}

int lat_hit_refresh_owed(Env& env) {
  if (!begin(env)) return env.finish();
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  const DramTiming& timing = env.dram(0).timing();
  const int64_t open_bound   = 10 + timing.t_rl;
  const int64_t closed_bound = open_bound + timing.t_rcd;

  std::vector<WakeSample> plain = plain_samples(env, 0x24001);
  std::vector<WakeSample> fetched;
  if (env.dram_tags()) fetched = fetched_samples(env, 0x91A00, 4);
  std::vector<WakeSample> everything = plain;
  everything.insert(everything.end(), fetched.begin(), fetched.end());
  make_resident(env, everything);
  if (!locate(env, plain) || !locate(env, fetched) || env.checker().failed() > 0)
    return env.finish();

  // Rounds follow one another from the anchor tick
  ChannelWatch watch(env);
  if (!watch.next_tick(2 * timing.t_refi)) return env.finish();
  int64_t anchor = watch.tick(0);
  Tally closed{"closed bank, refresh owed"};
  Tally open{"open row, refresh owed"};
  const bool ran = plain_rounds(env, watch, plain, false, closed, closed_bound, anchor) &&
                   plain_rounds(env, watch, plain, true, open, open_bound, anchor);
  closed.report(env, 8, "10 + t_rl + t_rcd");
  open.report(env, 8, "10 + t_rl");

  // A fetched block must cost no more than the same read without a tick
  if (env.dram_tags()) {
    Tally block{"fetched block, refresh owed"};
    if (ran) fetched_rounds(env, watch, fetched, plain, block, anchor);
    block.report(env, unsigned(fetched.size()), "the same read without a tick");
  }

  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Open row kept while its bank postpones a refresh
// =============================================================================

// Power-down and self-refresh are off and row_idle is 255. Each round writes
// one fresh sector per channel so that its ACT comes shortly before a tick.
// The precharged banks are refreshed at the tick, while the open bank
// postpones. A read hit of the written sector 150 cycles after the WR must
// find the row open, and the row must then close no sooner than row_idle
// after the last column command and no later than 64 cycles past that.
int row_open_refresh_owed(Env& env) {
  if (!begin(env)) return env.finish();
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  env.checker().check(env.apb_write(reg::SCHED_CTRL, SCHED_ROW_IDLE), "SCHED_CTRL write refused");
  const int64_t period = env.dram(0).timing().t_refi;
  constexpr int64_t HIT_DELAY   = 150;
  constexpr int64_t EARLY_SLACK = 16;
  constexpr int64_t LATE_SLACK  = 64;

  // two fresh superblocks per channel, in sets of their own
  std::vector<uint64_t> fresh;
  std::array<unsigned, CHANNELS> per_channel{};
  std::vector<uint32_t> sets;
  for (uint64_t sb = 0x33001; fresh.size() < 2 * CHANNELS; sb += 7) {
    const Placement where = place(sb, env.set_w());
    const uint32_t key = where.set * 2 + where.slice;
    if (per_channel[where.channel] >= 2 || env.reserved(where.set) ||
        std::count(sets.begin(), sets.end(), key))
      continue;
    ++per_channel[where.channel];
    sets.push_back(key);
    fresh.push_back(sb);
  }
  std::stable_sort(fresh.begin(), fresh.end(), [&](uint64_t a, uint64_t b) {
    return place(a, env.set_w()).channel < place(b, env.set_w()).channel;
  });

  ChannelWatch watch(env);
  unsigned reached = 0, kept = 0, extra_activates = 0;
  for (unsigned round = 0; round < 2; ++round) {
    if (!watch.next_tick(2 * period)) break;
    const int64_t next = watch.tick(0) + period;

    // the write's ACT lands about 45 or 15 cycles before the tick
    const int64_t lead = round == 0 ? 60 : 30;
    std::array<uint64_t, CHANNELS> chosen{};
    std::array<size_t, CHANNELS> log_start{};
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      chosen[channel]    = fresh[2 * channel + round];
      log_start[channel] = watch.log(channel).size();
    }
    if (!run_to(env, next - lead, "the writes")) break;
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      env.submit(channel, full_write(env, sector_addr(chosen[channel], 0), WRITE_ALLOC, 0,
                                     uint8_t(0x40 + channel)));

    // The hit follows the write's WR, once the WR is seen
    struct Row {
      int64_t  act  = -1;
      int64_t  wr   = -1;
      unsigned bank = 0;
      TxnPtr   hit;
    };
    std::array<Row, CHANNELS> rows;
    auto find_write = [&](unsigned channel) {
      Row& row = rows[channel];
      const std::vector<Command>& log = watch.log(channel);
      for (size_t index = log_start[channel]; index < log.size() && row.wr < 0; ++index) {
        const Command& command = log[index];
        if (command.cmd == DRAM_ACT && row.act < 0) {
          row.act  = command.cycle;
          row.bank = command.bank;
        }
        if (command.cmd == DRAM_WR && row.act >= 0 && command.bank == row.bank)
          row.wr = command.cycle;
      }
      return row.wr >= 0;
    };
    const bool written = env.run_until(
        [&] {
          bool all = true;
          for (unsigned channel = 0; channel < CHANNELS; ++channel) {
            Row& row = rows[channel];
            if (!find_write(channel)) {
              all = false;
              continue;
            }
            if (!row.hit && env.cycle() >= row.wr + HIT_DELAY) {
              row.hit = sector_read(sector_addr(chosen[channel], 0), NO_ALLOC, 0,
                                    uint8_t(0x48 + channel));
              env.submit(channel, row.hit);
            }
            all = all && row.hit && row.hit->done;
          }
          return all;
        },
        3000, "the writes and the read hits");
    if (!written) break;
    env.step(ROW_IDLE_LONG + LATE_SLACK + 100);

    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const Row& row = rows[channel];
      const std::vector<Command>& log = watch.log(channel);

      // the tick must fall with the row open and its bank owing
      const bool tick_inside = row.act < next && next < row.hit->addr_cycle;
      const bool case_ok = tick_inside && watch.open_at_tick(channel, row.bank) &&
                           watch.debt_at_tick(channel, row.bank) >= 1;
      if (case_ok) ++reached;
      env.checker().check(case_ok,
                          "channel %u: case not reached (ACT %lld and hit %lld cycles from the "
                          "tick, bank %u debt %d at the tick)",
                          channel, static_cast<long long>(row.act - next),
                          static_cast<long long>(row.hit->addr_cycle - next), row.bank,
                          watch.debt_at_tick(channel, row.bank));

      // ACT and PRE of the bank from the write's ACT to well past row_idle
      unsigned activates = 0;
      int64_t  first_pre = -1, last_column = row.wr, refreshed = -1;
      for (size_t index = log_start[channel]; index < log.size(); ++index) {
        const Command& command = log[index];
        const bool own = command.cmd == DRAM_PREA || command.bank == row.bank;
        if (!own || command.cycle < row.act) continue;
        if (command.cmd == DRAM_ACT && command.cycle > row.act &&
            command.cycle <= row.hit->first_cycle)
          ++activates;
        if ((command.cmd == DRAM_RD || command.cmd == DRAM_WR) && first_pre < 0)
          last_column = command.cycle;
        if ((command.cmd == DRAM_PRE || command.cmd == DRAM_PREA) && first_pre < 0)
          first_pre = command.cycle;
        if (command.cmd == DRAM_REFPB && refreshed < 0) refreshed = command.cycle;
      }
      extra_activates += activates;
      std::printf("  channel %u bank %u: ACT %lld, WR %lld, tick 0, hit AR %lld, first PRE %lld, "
                  "REFPB %lld, ACTs for the hit %u (cycles from the tick)\n",
                  channel, row.bank, static_cast<long long>(row.act - next),
                  static_cast<long long>(row.wr - next),
                  static_cast<long long>(row.hit->addr_cycle - next),
                  static_cast<long long>(first_pre < 0 ? -1 : first_pre - next),
                  static_cast<long long>(refreshed < 0 ? -1 : refreshed - next), activates);
      const bool early = first_pre >= 0 && first_pre < last_column + ROW_IDLE_LONG - EARLY_SLACK;
      env.checker().check(!early,
                          "channel %u bank %u: row closed %lld cycles after its last column "
                          "command, row_idle %u",
                          channel, row.bank, static_cast<long long>(first_pre - last_column),
                          ROW_IDLE_LONG);
      env.checker().check(activates == 0, "channel %u bank %u: the read hit issued %u ACT",
                          channel, row.bank, activates);
      const int64_t open_for = (first_pre < 0 ? env.cycle() : first_pre) - last_column;
      env.checker().check(first_pre >= 0 && open_for <= ROW_IDLE_LONG + LATE_SLACK,
                          "channel %u bank %u: row open %lld cycles after its last column "
                          "command, row_idle %u",
                          channel, row.bank, static_cast<long long>(open_for), ROW_IDLE_LONG);
      if (case_ok && !early && activates == 0) ++kept;
    }
  }
  std::printf("open row owing a refresh: %u of 8 samples reached the case, %u kept their row "
              "for row_idle, %u extra ACTs\n",
              reached, kept, extra_activates);
  env.checker().check(reached == 8, "only %u of 8 samples reached the case", reached);

  env.checker().check(env.apb_write(reg::SCHED_CTRL, SCHED_DEFAULT), "SCHED_CTRL write refused");
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// SL_ROW_HIT against lookup hits
// =============================================================================

struct SliceCounts {
  uint32_t hit       = 0;
  uint32_t row_hit   = 0;
  uint32_t evict     = 0;
  uint32_t far_write = 0;
};

SliceCounts slice_counts(Env& env, unsigned slice) {
  return {env.slice_counter(slice, reg::SL_HIT), env.slice_counter(slice, reg::SL_ROW_HIT),
          env.slice_counter(slice, reg::SL_EVICT), env.slice_counter(slice, reg::SL_FAR_WR)};
}

// Four superblocks fill one set of slice 0 with three dirty sectors each,
// written whole into absent sectors. A fifth one evicts a victim, then an
// allocating read misses and a read hits. SL_ROW_HIT may rise only with
// SL_HIT, and never past it.
int row_hit_counter_lookups(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  settle(env, 100);

  uint32_t set = 3;
  while (env.reserved(set)) ++set;
  const std::vector<uint64_t> list = same_set(env, 0, set, 5, 0x5000);

  std::array<SliceCounts, 2> last = {slice_counts(env, 0), slice_counts(env, 1)};
  unsigned steps = 0;
  auto step_done = [&](const char* what, int hits, int evictions, int far_writes) {
    settle(env, 300);
    ++steps;
    for (unsigned slice = 0; slice < 2; ++slice) {
      const SliceCounts now = slice_counts(env, slice);
      const uint32_t hit_rise = now.hit - last[slice].hit;
      const uint32_t row_rise = now.row_hit - last[slice].row_hit;
      std::printf("  %-34s slice %u: SL_HIT %u (+%u), SL_ROW_HIT %u (+%u), SL_EVICT +%u, "
                  "SL_FAR_WR +%u\n",
                  what, slice, now.hit, hit_rise, now.row_hit, row_rise,
                  now.evict - last[slice].evict, now.far_write - last[slice].far_write);
      env.checker().check(row_rise <= hit_rise,
                          "%s: slice %u SL_ROW_HIT rose by %u with SL_HIT rising by %u", what,
                          slice, row_rise, hit_rise);
      env.checker().check(now.row_hit <= now.hit, "%s: slice %u SL_ROW_HIT %u exceeds SL_HIT %u",
                          what, slice, now.row_hit, now.hit);

      // the step must do what it is meant to on slice 0
      if (slice == 0 && hits >= 0)
        env.checker().check(hit_rise == uint32_t(hits), "%s: SL_HIT rose by %u, expected %d",
                            what, hit_rise, hits);
      if (slice == 0 && evictions >= 0)
        env.checker().check(now.evict - last[slice].evict == uint32_t(evictions),
                            "%s: SL_EVICT rose by %u, expected %d", what,
                            now.evict - last[slice].evict, evictions);
      if (slice == 0 && far_writes >= 0)
        env.checker().check(now.far_write - last[slice].far_write == uint32_t(far_writes),
                            "%s: SL_FAR_WR rose by %u, expected %d", what,
                            now.far_write - last[slice].far_write, far_writes);
      last[slice] = now;
    }
  };

  step_done("after the initialization", 0, 0, 0);
  for (unsigned index = 0; index < 4; ++index) {
    for (unsigned sector = 0; sector < 3; ++sector)
      perform(env, 0, full_write(env, sector_addr(list[index], sector), WRITE_ALLOC));
    step_done("three writes to absent sectors", 0, 0, 0);
  }
  perform(env, 0, full_write(env, sector_addr(list[4], 0), WRITE_ALLOC));
  step_done("fifth superblock, one eviction", 0, 1, 3);
  perform(env, 0, sector_read(sector_addr(list[4], 5), READ_ALLOC));
  step_done("allocating read of an absent sector", 0, 0, 0);
  perform(env, 0, sector_read(sector_addr(list[4], 0), NO_ALLOC));
  step_done("read hit", 1, 0, 0);

  // A read hit sent once a write's WR has reached the row must count once if
  // its RD found the row still open, which the DRAM commands show
  const Placement where = place(list[4], env.set_w());
  const int way = way_in_dram(env, list[4], 0);
  const unsigned bank = way < 0 ? 0 : where.bank(unsigned(way));
  ChannelWatch watch(env);
  const std::vector<Command>& log = watch.log(where.channel);
  auto command_after = [&](size_t from, unsigned cmd) {
    for (size_t index = from; index < log.size(); ++index)
      if (log[index].cmd == cmd && log[index].bank == bank) return index;
    return log.size();
  };
  perform(env, 0, full_write(env, sector_addr(list[4], 6), WRITE_ALLOC));
  env.run_until([&] { return command_after(0, DRAM_WR) < log.size(); }, 2000,
                "the WR of the write");
  const size_t written = command_after(0, DRAM_WR);
  const uint32_t row_hits_before = last[0].row_hit;
  perform(env, 0, sector_read(sector_addr(list[4], 0), NO_ALLOC));
  step_done("write, then a read hit in its row", 1, 0, 0);
  const size_t read = command_after(written, DRAM_RD);
  const bool row_open = way >= 0 && read < log.size() && command_after(written, DRAM_ACT) > read &&
                        command_after(written, DRAM_PRE) > read;
  env.checker().check(way >= 0 && read < log.size(), "no RD of the read hit seen on channel %u",
                      where.channel);
  if (row_open)
    env.checker().check(last[0].row_hit - row_hits_before == 1,
                        "read hit in an open row: SL_ROW_HIT rose by %u, expected 1",
                        last[0].row_hit - row_hits_before);
  std::printf("  the last read hit found its row %s\n", row_open ? "open" : "closed");

  std::printf("SL_ROW_HIT against SL_HIT: %u steps, slice 0 ends at SL_HIT %u and SL_ROW_HIT "
              "%u\n",
              steps, last[0].hit, last[0].row_hit);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& chan_wake_tests() {
  static const std::vector<TestEntry> list = {
      {"lat_hit_refresh_owed", lat_hit_refresh_owed},
      {"row_open_refresh_owed", row_open_refresh_owed},
      {"row_hit_counter_lookups", row_hit_counter_lookups},
  };
  return list;
}

}  // namespace bdz
