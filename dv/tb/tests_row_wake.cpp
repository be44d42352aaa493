// =============================================================================
// tests_row_wake.cpp : open rows against waking reads and the row idle time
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

constexpr uint32_t PD_SHORT      = (16u << 16) | 1u;
constexpr uint32_t SCHED_DEFAULT = 0x00200100;
constexpr uint8_t  CACHE_ALL     = 0xF;
constexpr int64_t  NEVER         = INT64_MIN / 4;

// Cycle of the read's ACT of a closed bank, counted from the AR handshake
// (architecture, section 2.7)
constexpr int64_t ACT_SLOT = 6;

// =============================================================================
// Pin log
// =============================================================================

struct Command {
  int64_t  cycle;
  unsigned cmd;
  unsigned bank;
  unsigned row;
};

// Commands of the four channels as the DRAM models take them, the refresh
// ticks, and the last cycle in which a bank of each channel owed more than P
// refreshes, so that a forced refresh may come first. A tick is the debt sum
// of channel 0 rising by 16 once the refresh of the same edge is counted back.
// It takes over env.on_cycle.
class PinLog {
 public:
  PinLog(Env& env, int postpone) : env_(env), postpone_(postpone) {
    sum_ = debt_sum(0);
    env_.on_cycle = [this] { sample(); };
  }
  PinLog(const PinLog&) = delete;
  PinLog& operator=(const PinLog&) = delete;
  ~PinLog() { env_.on_cycle = nullptr; }

  const std::vector<Command>& log(unsigned channel) const { return log_[channel]; }
  const std::vector<int64_t>& ticks() const { return ticks_; }
  int64_t last_tick() const { return ticks_.empty() ? NEVER : ticks_.back(); }
  int64_t owed_over(unsigned channel) const { return owed_over_[channel]; }

  bool tick_between(int64_t from, int64_t to) const {
    for (int64_t tick : ticks_)
      if (tick > from && tick < to) return true;
    return false;
  }

  bool next_tick(int64_t limit) {
    const size_t seen = ticks_.size();
    return env_.run_until([&] { return ticks_.size() != seen; }, limit, "a refresh tick");
  }

  // First command of a kind and bank after a cycle, or NEVER
  int64_t first_after(unsigned channel, int64_t after, unsigned cmd, int bank = -1) const {
    for (const Command& command : log_[channel])
      if (command.cycle > after && command.cmd == cmd && (bank < 0 || int(command.bank) == bank))
        return command.cycle;
    return NEVER;
  }

  int64_t last_before(unsigned channel, int64_t before, unsigned cmd, int bank = -1) const {
    int64_t found = NEVER;
    for (const Command& command : log_[channel])
      if (command.cycle < before && command.cmd == cmd && (bank < 0 || int(command.bank) == bank))
        found = command.cycle;
    return found;
  }

 private:
  int debt_sum(unsigned channel) const {
    int sum = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) sum += env_.dram(channel).refresh_debt(bank);
    return sum;
  }

  // The pins were sampled at the edge before the cycle count moved on
  void sample() {
    const int64_t edge = env_.cycle() - 1;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramPins& pins = env_.dram_pins(channel);
      if (pins.cmd != DRAM_NOP) log_[channel].push_back({edge, pins.cmd, pins.bank, pins.row});
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
        if (env_.dram(channel).refresh_debt(bank) > postpone_) owed_over_[channel] = edge;
    }
    const DramPins& pins = env_.dram_pins(0);
    const int sum   = debt_sum(0);
    const int taken = pins.cmd == DRAM_REFAB ? 16 : pins.cmd == DRAM_REFPB ? 1 : 0;
    if (sum - sum_ + taken == int(DRAM_BANKS)) ticks_.push_back(edge);
    sum_ = sum;
  }

  Env&                                       env_;
  int                                        postpone_;
  int                                        sum_ = 0;
  std::vector<int64_t>                       ticks_;
  std::array<std::vector<Command>, CHANNELS> log_;
  std::array<int64_t, CHANNELS>              owed_over_{NEVER, NEVER, NEVER, NEVER};
};

const char* command_name(unsigned cmd) {
  static const char* const NAMES[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  return cmd < 12 ? NAMES[cmd] : "?";
}

// Commands of a channel from one cycle to another, as offsets from the first
void print_commands(const PinLog& pins, unsigned channel, int64_t from, int64_t to) {
  std::printf("    commands:");
  for (const Command& command : pins.log(channel)) {
    if (command.cycle < from || command.cycle > to) continue;
    std::printf(" %s", command_name(command.cmd));
    if (command.cmd <= DRAM_PRE || command.cmd == DRAM_REFPB) std::printf("(%u)", command.bank);
    std::printf("@%lld", static_cast<long long>(command.cycle - from));
  }
  std::printf("\n");
}

// =============================================================================
// Helpers
// =============================================================================

int ref_postpone(Env& env) { return std::min<int>(env.apb_read(reg::REF_CTRL) & 0xF, 8); }

bool all_asleep(Env& env) {
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    if (env.dram(channel).power() != DramPower::POWER_DOWN) return false;
  return true;
}

bool nothing_owed(Env& env) {
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      if (env.dram(channel).refresh_debt(bank) > 0) return false;
  return true;
}

struct Latencies {
  unsigned count = 0;
  int64_t  best  = INT64_MAX;
  int64_t  worst = -1;

  void add(int64_t cycles) {
    ++count;
    best  = std::min(best, cycles);
    worst = std::max(worst, cycles);
  }
  long long low() const { return count ? best : -1; }
  long long high() const { return worst; }
};

// =============================================================================
// Read that wakes a channel with its row open
// =============================================================================

struct WakeTally {
  unsigned  reached   = 0;
  unsigned  left_out  = 0;
  unsigned  with_tick = 0;
  unsigned  quiet     = 0;
  unsigned  met       = 0;
  int64_t   shortest  = INT64_MAX;
  int64_t   longest   = -1;
  Latencies latency;
};

// A full-sector write of sector s opens row R of each sample's bank, and its
// channel powers down with R open. A read of s then wakes the channel after
// the chosen time in power-down, which in a tick round spans a refresh tick.
// Reads go one at a time, so each is alone in the block. The row must still
// be open for the read: no PRE or ACT of its bank and the first R beat within
// 10 + t_rl of the AR handshake (specification, sections 11.8 and 15).
bool wake_round(Env& env, PinLog& pins, const std::vector<RowSample>& group, unsigned sector,
                int64_t tick, int64_t lead, const std::array<int64_t, CHANNELS>& downs,
                int64_t bound, int postpone, WakeTally& tally) {
  if (tick >= 0 && !run_to(env, tick - lead, "the writes before the tick")) return false;

  // one write per channel, each waited for
  std::array<int64_t, CHANNELS> written{};
  for (unsigned index = 0; index < group.size(); ++index) {
    const RowSample& sample = group[index];
    const int64_t from   = env.cycle() - 1;
    TxnPtr write = full_write(env, sector_addr(sample.sb, sector), CACHE_ALL, 0, 0x41);
    if (!perform(env, 1, write, 4000)) return false;
    const bool seen = env.run_until(
        [&] { return pins.first_after(sample.channel, from, DRAM_WR, int(sample.bank)) != NEVER; },
        2000, "the WR of the write");
    if (!seen) return false;
    written[index] = pins.first_after(sample.channel, from, DRAM_WR, int(sample.bank));
  }

  // every channel powers down after its write
  std::array<int64_t, CHANNELS> entry{};
  const bool down = env.run_until(
      [&] {
        for (unsigned index = 0; index < group.size(); ++index)
          if (pins.first_after(group[index].channel, written[index], DRAM_PDE) == NEVER)
            return false;
        return true;
      },
      1000, "power-down after the writes");
  if (!env.checker().check(down, "a channel did not power down after its write")) return false;
  for (unsigned index = 0; index < group.size(); ++index)
    entry[index] = pins.first_after(group[index].channel, written[index], DRAM_PDE);

  // reads in the order of their planned cycles
  std::array<int64_t, CHANNELS> planned{};
  std::array<unsigned, CHANNELS> order{};
  for (unsigned index = 0; index < group.size(); ++index) {
    planned[index] =
        tick >= 0 ? std::max(entry[index] + 40, tick + 8) : entry[index] + downs[index];
    order[index]   = index;
  }
  std::sort(order.begin(), order.begin() + group.size(),
            [&](unsigned a, unsigned b) { return planned[a] < planned[b]; });

  int64_t free_from = env.cycle(), lag = 1;
  for (unsigned position = 0; position < group.size(); ++position) {
    const unsigned index = order[position];
    const RowSample& sample = group[index];
    const DramChannel& dram = env.dram(sample.channel);
    if (!run_to(env, std::max(planned[index] - lag, free_from), "the read")) return false;
    const int64_t submitted = env.cycle();

    const bool asleep   = dram.power() == DramPower::POWER_DOWN;
    const bool row_open = dram.bank_open(sample.bank) && dram.open_row(sample.bank) == sample.row;
    const bool line_ok  = env.line_holds(sample.slice, sample.set);
    TxnPtr read = sector_read(sector_addr(sample.sb, sector), NO_ALLOC, 0, 0x42);
    if (!perform(env, 0, read, 4000)) return false;
    free_from = env.cycle() + 8;
    lag       = read->addr_cycle - submitted;

    const int64_t ar = read->addr_cycle, first = read->first_cycle;
    const int64_t latency = first - ar, slept = ar - entry[index];
    bool stayed = true;
    for (const Command& command : pins.log(sample.channel))
      stayed = stayed && !(command.cycle > entry[index] && command.cycle <= ar);
    const bool ticked = pins.tick_between(entry[index], ar);
    const bool forced = pins.owed_over(sample.channel) >= entry[index];

    std::printf("  channel %u bank %u row 0x%x sector %u: WR at %lld, PDE %lld, AR after %lld "
                "cycles in power-down%s, first beat %lld cycles after AR\n",
                sample.channel, sample.bank, sample.row, sector,
                static_cast<long long>(written[index] - ar),
                static_cast<long long>(entry[index] - ar),
                static_cast<long long>(slept), ticked ? " with a tick" : "",
                static_cast<long long>(latency));
    print_commands(pins, sample.channel, ar, first);

    const bool reached = asleep && stayed && row_open && line_ok;
    if (!env.checker().check(reached,
                             "channel %u bank %u: case not reached at the read (in power-down %d, "
                             "no command since PDE %d, row 0x%x open %d, line holds the set %d)",
                             sample.channel, sample.bank, asleep, stayed, sample.row, row_open,
                             line_ok))
      continue;
    ++tally.reached;
    if (forced) {
      ++tally.left_out;
      env.checker().note("channel %u: a bank owed more than %d refreshes during the sample, "
                         "left out",
                         sample.channel, postpone);
      continue;
    }
    ++(ticked ? tally.with_tick : tally.quiet);
    tally.shortest = std::min(tally.shortest, slept);
    tally.longest  = std::max(tally.longest, slept);
    tally.latency.add(latency);

    int64_t closed = NEVER, opened = NEVER, column = NEVER;
    for (const Command& command : pins.log(sample.channel)) {
      if (command.cycle < ar || command.cycle > first) continue;
      if ((command.cmd == DRAM_PRE && command.bank == sample.bank) || command.cmd == DRAM_PREA)
        closed = closed == NEVER ? command.cycle : closed;
      if (command.cmd == DRAM_ACT && command.bank == sample.bank)
        opened = opened == NEVER ? command.cycle : opened;
      if (command.cmd == DRAM_RD && command.bank == sample.bank)
        column = column == NEVER ? command.cycle : column;
    }
    bool good = env.checker().check(closed == NEVER,
                                    "channel %u bank %u: row closed at AR + %lld by the read that "
                                    "woke the channel (section 11.8)",
                                    sample.channel, sample.bank,
                                    static_cast<long long>(closed - ar));
    good = env.checker().check(opened == NEVER,
                               "channel %u bank %u: ACT at AR + %lld for a read of the open row",
                               sample.channel, sample.bank, static_cast<long long>(opened - ar)) &&
           good;
    good = env.checker().check(column != NEVER, "channel %u bank %u: no RD before the first beat",
                               sample.channel, sample.bank) &&
           good;
    good = env.checker().check(latency <= bound,
                               "channel %u bank %u: read that woke the channel after %lld cycles "
                               "in power-down%s took %lld cycles to its first beat, target %lld "
                               "(10 + t_rl)",
                               sample.channel, sample.bank, static_cast<long long>(slept),
                               ticked ? " with a tick" : "", static_cast<long long>(latency),
                               static_cast<long long>(bound)) &&
           good;
    tally.met += good;
  }
  settle(env, 64);
  return true;
}

// Power-down off until no bank owes a refresh, then on with pd_idle 16 until
// every channel sleeps. Clearing pd_enable does not wake a channel, so a read
// of sector 0 of the first sample of each channel does.
bool pay_debts(Env& env, const std::vector<RowSample>& samples) {
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    if (env.dram(channel).power() == DramPower::POWER_DOWN)
      perform(env, 2, sector_read(sector_addr(samples[channel].sb, 0), NO_ALLOC, 0, 0x43), 4000);
  const bool paid = env.run_until([&] { return nothing_owed(env); }, 4000, "the refresh debts");
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_SHORT), "PD_CTRL write refused");
  const bool asleep = env.run_until([&] { return all_asleep(env); }, 2000, "power-down");
  return env.checker().check(paid && asleep, "debts not paid (%d) or channels awake (%d)", paid,
                             asleep);
}

// Six rounds of four samples, one per channel, alternate between a round
// with no tick in power-down and a round with one. The quiet rounds plan 40
// to 250 cycles in power-down, the longest for the channel written first,
// and the tick rounds start their writes 120 to 200 cycles before the tick
// and read from 8 cycles after it.
int row_wake_open_row(Env& env) {
  if (!begin(env)) return env.finish();
  const DramTiming& timing = env.dram(0).timing();
  const int64_t bound  = 10 + timing.t_rl;
  const int64_t period = timing.t_refi;
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_SHORT), "PD_CTRL write refused");
  env.checker().check(env.apb_read(reg::SCHED_CTRL) == SCHED_DEFAULT,
                      "SCHED_CTRL not at its reset value");
  const int postpone = ref_postpone(env);

  std::vector<RowSample> samples = pick_row_samples(env, 0x24001);
  if (!make_rows_resident(env, samples)) return env.finish();

  PinLog pins(env, postpone);
  if (!pins.next_tick(2 * period)) return env.finish();

  constexpr unsigned ROUNDS      = 6;
  constexpr int64_t  QUIET_SPAN  = 900;
  static const int64_t DOWNS[3][CHANNELS] = {{250, 160, 90, 40}, {230, 140, 70, 50},
                                              {220, 150, 100, 45}};
  static const int64_t LEADS[3]           = {120, 160, 200};
  WakeTally tally;
  for (unsigned round = 0; round < ROUNDS; ++round) {
    const std::vector<RowSample> group(samples.begin() + CHANNELS * (round % 2),
                                    samples.begin() + CHANNELS * (round % 2 + 1));
    const unsigned sector = 4 + round;
    if (!pay_debts(env, samples)) break;
    int64_t next = pins.last_tick() + period;
    bool ran = false;
    if (round % 2 == 0) {
      if (next - env.cycle() < QUIET_SPAN) {
        if (!run_to(env, next + 16, "the quiet round") || !pay_debts(env, samples)) break;
      }
      std::array<int64_t, CHANNELS> downs{};
      std::copy(DOWNS[round / 2], DOWNS[round / 2] + CHANNELS, downs.begin());
      ran = wake_round(env, pins, group, sector, -1, 0, downs, bound, postpone, tally);
    } else {
      const int64_t lead = LEADS[round / 2];
      while (next - lead <= env.cycle()) next += period;
      ran = wake_round(env, pins, group, sector, next, lead, {}, bound, postpone, tally);
    }
    if (!ran) break;
  }

  std::printf("read hit waking its channel with the row open: %u of %u reads reached the case, "
              "%u left out for a forced refresh, %u kept with a tick in power-down and %u without, "
              "%lld to %lld cycles in power-down, %u within the target\n",
              tally.reached, ROUNDS * CHANNELS, tally.left_out, tally.with_tick, tally.quiet,
              static_cast<long long>(tally.quiet + tally.with_tick ? tally.shortest : -1),
              static_cast<long long>(tally.longest), tally.met);
  std::printf("open-row read hit latency after power-down: %lld to %lld cycles over %u samples, "
              "target %lld (10 + tRL), measured by make test\n",
              tally.latency.low(), tally.latency.high(), tally.latency.count,
              static_cast<long long>(bound));
  env.checker().check(tally.with_tick >= 8, "only %u samples kept with a tick in power-down",
                      tally.with_tick);
  env.checker().check(tally.quiet >= 8, "only %u samples kept without a tick in power-down",
                      tally.quiet);
  env.checker().check(tally.shortest <= 40 && tally.longest >= 250,
                      "power-down lengths of %lld to %lld cycles do not span 40 to 250",
                      static_cast<long long>(tally.shortest),
                      static_cast<long long>(tally.longest));

  env.on_cycle = nullptr;
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Read hit arriving as its row's idle time runs out
// =============================================================================

struct ArrivalTally {
  unsigned  open        = 0;
  unsigned  closed      = 0;
  unsigned  precharging = 0;
  unsigned  left_out    = 0;
  Latencies open_latency;
  Latencies closed_latency;
};

// A refresh issued before the AR handshake that still holds the read's bank
// or its ACT (the rules of lat_closed_bank_hit)
bool refresh_before(const PinLog& pins, const DramTiming& timing, unsigned channel, unsigned bank,
                    int64_t ar) {
  for (const Command& command : pins.log(channel)) {
    if (command.cycle >= ar) break;
    const int64_t age = ar - command.cycle;
    if (command.cmd == DRAM_REFAB && age <= int64_t(timing.t_rfcab)) return true;
    if (command.cmd == DRAM_SRX && age <= int64_t(timing.t_xs)) return true;
    if (command.cmd == DRAM_REFPB && command.bank == bank && age <= int64_t(timing.t_rfcpb))
      return true;
    if (command.cmd == DRAM_REFPB && age <= int64_t(timing.t_rrd)) return true;
  }
  return false;
}

// A read of sector 1 opens the row, and a read of sector 2 follows its RD by
// a swept gap, so that the row's idle time runs out from well after the
// second read reaches the channel to well before its AR handshake. A PRE of
// the bank on the pins up to AR + 1 was chosen before the slice announced the
// read, which makes the read a closed-bank hit. A later PRE or any ACT of the
// bank before the first beat closes the row for idleness after the read was
// announced (section 11.8).
void arrival_sweep(Env& env, PinLog& pins, const std::vector<RowSample>& samples, unsigned row_idle,
                   int postpone, ArrivalTally& tally) {
  const DramTiming& timing = env.dram(0).timing();
  const int64_t open_bound   = 10 + timing.t_rl;
  const int64_t closed_bound = open_bound + timing.t_rcd;
  env.checker().check(env.apb_write(reg::SCHED_CTRL, (row_idle << 16) | 0x100u),
                      "SCHED_CTRL write refused");
  unsigned next = 0;
  int64_t  lag  = 1;
  for (int64_t gap = 15; gap <= int64_t(row_idle) + 14; ++gap) {
    const RowSample& sample = samples[next++ % samples.size()];
    const DramChannel& dram = env.dram(sample.channel);
    env.run_until([&] { return !dram.bank_open(sample.bank); }, 2000, "the bank to close");
    env.step(16);

    // opening read, and the handshake lag of the port
    const int64_t from = env.cycle() - 1;
    TxnPtr opener = sector_read(sector_addr(sample.sb, 1), NO_ALLOC, 0, 0x51);
    const int64_t submitted = env.cycle();
    if (!perform(env, 0, opener, 4000)) return;
    lag = opener->addr_cycle - submitted;
    const int64_t opened = pins.first_after(sample.channel, from, DRAM_RD, int(sample.bank));
    if (!env.checker().check(opened != NEVER, "channel %u bank %u: no RD of the opening read",
                             sample.channel, sample.bank))
      continue;

    if (!run_to(env, opened + gap - lag, "the read hit")) continue;
    TxnPtr read = sector_read(sector_addr(sample.sb, 2), NO_ALLOC, 0, 0x52);
    if (!perform(env, 0, read, 4000)) return;
    const int64_t ar = read->addr_cycle, first = read->first_cycle, latency = first - ar;

    int64_t precharge = NEVER;
    for (const Command& command : pins.log(sample.channel))
      if (command.cycle > opened && command.cycle <= ar + 1 &&
          ((command.cmd == DRAM_PRE && command.bank == sample.bank) || command.cmd == DRAM_PREA))
        precharge = command.cycle;
    const bool is_closed = precharge != NEVER;

    std::printf("  row_idle %u, channel %u bank %u: AR %lld after the opening RD, ", row_idle,
                sample.channel, sample.bank, static_cast<long long>(ar - opened));
    if (is_closed)
      std::printf("PRE at AR %+lld", static_cast<long long>(precharge - ar));
    else
      std::printf("no PRE up to AR + 1");
    std::printf(", first beat %lld cycles after AR\n", static_cast<long long>(latency));
    print_commands(pins, sample.channel, ar, first);

    if (refresh_before(pins, timing, sample.channel, sample.bank, ar) ||
        pins.owed_over(sample.channel) >= opened) {
      ++tally.left_out;
      env.checker().note("channel %u: refresh before the AR handshake or owed past %d, sample "
                         "left out",
                         sample.channel, postpone);
      continue;
    }

    unsigned activates = 0, closes = 0;
    bool row_ok = true, column = false;
    for (const Command& command : pins.log(sample.channel)) {
      if (command.cycle <= ar + 1 || command.cycle > first) continue;
      const bool own = command.bank == sample.bank;
      if (command.cmd == DRAM_ACT && own) {
        ++activates;
        row_ok = row_ok && command.row == sample.row;
      }
      if ((command.cmd == DRAM_PRE && own) || command.cmd == DRAM_PREA) ++closes;
      if (command.cmd == DRAM_RD && own) column = true;
    }
    env.checker().check(column, "channel %u bank %u: no RD before the first beat", sample.channel,
                        sample.bank);

    if (!is_closed) {
      ++tally.open;
      tally.open_latency.add(latency);
      env.checker().check(closes == 0,
                          "row_idle %u, channel %u bank %u: row closed after AR + 1 with a read "
                          "of it announced (AR %lld after the opening RD, section 11.8)",
                          row_idle, sample.channel, sample.bank,
                          static_cast<long long>(ar - opened));
      env.checker().check(activates == 0,
                          "row_idle %u, channel %u bank %u: %u ACT for a read hit of the open row",
                          row_idle, sample.channel, sample.bank, activates);
      env.checker().check(latency <= open_bound,
                          "row_idle %u, channel %u bank %u: open-row read hit (AR %lld after the "
                          "opening RD) took %lld cycles, target %lld (10 + t_rl)",
                          row_idle, sample.channel, sample.bank,
                          static_cast<long long>(ar - opened), static_cast<long long>(latency),
                          static_cast<long long>(open_bound));
      continue;
    }

    // A PRE at AR or AR + 1 still holds the bank for t_rp past the read's ACT
    // slot, so the closed-bank figure moves by that much and no more
    const int64_t held  = std::max<int64_t>(0, precharge + timing.t_rp - (ar + ACT_SLOT));
    const int64_t limit = closed_bound + held;
    if (held > 0)
      ++tally.precharging;
    else
      ++tally.closed;
    tally.closed_latency.add(latency);
    env.checker().check(activates == 1 && row_ok && closes == 0,
                        "row_idle %u, channel %u bank %u: closed-bank hit issued %u ACT (row "
                        "0x%x %s) and %u PRE after AR + 1",
                        row_idle, sample.channel, sample.bank, activates, sample.row,
                        row_ok ? "kept" : "not used", closes);
    env.checker().check(latency <= limit,
                        "row_idle %u, channel %u bank %u: closed-bank hit (PRE at AR %+lld) took "
                        "%lld cycles, target %lld (10 + t_rl + t_rcd%s)",
                        row_idle, sample.channel, sample.bank,
                        static_cast<long long>(precharge - ar), static_cast<long long>(latency),
                        static_cast<long long>(limit), held ? " and the rest of t_rp" : "");
  }
}

// Power-down and self-refresh off. Sweeps at row_idle 32 and 24 over eight
// superblocks on four channels.
int row_idle_arrival(Env& env) {
  if (!begin(env)) return env.finish();
  const DramTiming& timing = env.dram(0).timing();
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  const int postpone = ref_postpone(env);

  std::vector<RowSample> samples = pick_row_samples(env, 0x24001);
  if (!make_rows_resident(env, samples)) return env.finish();

  PinLog pins(env, postpone);
  static const unsigned ROW_IDLES[2] = {32, 24};
  for (unsigned row_idle : ROW_IDLES) {
    ArrivalTally tally;
    arrival_sweep(env, pins, samples, row_idle, postpone, tally);
    std::printf("row_idle %u: %u open-row hits, %u closed-bank hits, %u closed-bank hits with "
                "t_rp running at the ACT slot, %u left out for refresh\n",
                row_idle, tally.open, tally.closed, tally.precharging, tally.left_out);
    std::printf("row_idle %u: open-row read hit latency %lld to %lld cycles over %u samples, "
                "target %lld (10 + tRL); closed-bank %lld to %lld cycles over %u samples, target "
                "%lld (10 + tRL + tRCD), measured by make test\n",
                row_idle, tally.open_latency.low(), tally.open_latency.high(),
                tally.open_latency.count, static_cast<long long>(10 + timing.t_rl),
                tally.closed_latency.low(), tally.closed_latency.high(),
                tally.closed_latency.count,
                static_cast<long long>(10 + timing.t_rl + timing.t_rcd));
    env.checker().check(tally.open >= 4, "row_idle %u: only %u open-row samples", row_idle,
                        tally.open);
    env.checker().check(tally.closed >= 4, "row_idle %u: only %u closed-bank samples", row_idle,
                        tally.closed);
  }

  env.checker().check(env.apb_write(reg::SCHED_CTRL, SCHED_DEFAULT), "SCHED_CTRL write refused");
  env.on_cycle = nullptr;
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& row_wake_tests() {
  static const std::vector<TestEntry> list = {
      {"row_wake_open_row", row_wake_open_row},
      {"row_idle_arrival", row_idle_arrival},
  };
  return list;
}

}  // namespace bdz
