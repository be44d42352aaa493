// =============================================================================
// tests_pd_refresh.cpp : power-down of an idle channel that owes refreshes
// =============================================================================

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

constexpr uint8_t CACHE_ALL  = 0xF;
constexpr int64_t NEVER      = INT64_MIN / 4;
constexpr int64_t AGE_CAP    = 0x100;
constexpr int     REF_LIMIT  = 8;

// PDE may come up to two cycles after the pd_idle idle cycles that follow the
// last write beat, and a refresh or PDE two cycles after the wait of the
// command before it: one cycle to choose the command once the count or wait
// has run out, and one for the choice to reach o_dram_cmd (section 11.8)
constexpr int64_t SLACK = 2;

// Writes of a case are planned so that the tick comes this long after the
// state is reached at the earliest
constexpr int64_t MARGIN = 300;

// A refresh may start no sooner than this after a request is announced
constexpr int64_t ANNOUNCE_HOLD = 64;

// =============================================================================
// Pin log
// =============================================================================

struct Command {
  int64_t  cycle;
  unsigned cmd;
  unsigned bank;
  unsigned row;
  int      owed_most;
  int      owed_least;
  uint32_t open;
  std::array<int, DRAM_BANKS> debts;
};

struct Tick {
  int64_t cycle;
  int     owed_most;
};

// Commands of the four channels as the DRAM models take them, each with the
// debts and open banks after its edge, and the refresh ticks of each channel.
// A tick is the debt sum of a channel rising by 16 once the refresh of the
// same edge is counted back. It takes over env.on_cycle.
class PinLog {
 public:
  explicit PinLog(Env& env) : env_(env) {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) sums_[channel] = debt_sum(channel);
    env_.on_cycle = [this] { sample(); };
  }
  PinLog(const PinLog&) = delete;
  PinLog& operator=(const PinLog&) = delete;
  ~PinLog() { env_.on_cycle = nullptr; }

  const std::vector<Command>& log(unsigned channel) const { return log_[channel]; }
  const std::vector<Tick>& ticks(unsigned channel) const { return ticks_[channel]; }
  int64_t last_tick(unsigned channel) const {
    return ticks_[channel].empty() ? NEVER : ticks_[channel].back().cycle;
  }

  bool next_tick(int64_t limit) {
    const size_t seen = ticks_[0].size();
    return env_.run_until([&] { return ticks_[0].size() != seen; }, limit, "a refresh tick");
  }

  const Command* first_after(unsigned channel, int64_t after, unsigned cmd, int bank = -1) const {
    for (const Command& command : log_[channel])
      if (command.cycle > after && command.cmd == cmd && (bank < 0 || int(command.bank) == bank))
        return &command;
    return nullptr;
  }

  const Command* next_after(unsigned channel, int64_t after) const {
    for (const Command& command : log_[channel])
      if (command.cycle > after) return &command;
    return nullptr;
  }

  // Commands with from < cycle < to
  std::vector<Command> between(unsigned channel, int64_t from, int64_t to) const {
    std::vector<Command> list;
    for (const Command& command : log_[channel])
      if (command.cycle > from && command.cycle < to) list.push_back(command);
    return list;
  }

  const Tick* tick_after(unsigned channel, int64_t after) const {
    for (const Tick& tick : ticks_[channel])
      if (tick.cycle > after) return &tick;
    return nullptr;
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
      const DramPins& pins    = env_.dram_pins(channel);
      const DramChannel& dram = env_.dram(channel);
      int sum = 0, most = INT_MIN, least = INT_MAX;
      uint32_t open = 0;
      std::array<int, DRAM_BANKS> debts{};
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        const int debt = dram.refresh_debt(bank);
        debts[bank] = debt;
        sum += debt;
        most  = std::max(most, debt);
        least = std::min(least, debt);
        if (dram.bank_open(bank)) open |= 1u << bank;
      }
      const int taken = pins.cmd == DRAM_REFAB ? 16 : pins.cmd == DRAM_REFPB ? 1 : 0;
      if (sum - sums_[channel] + taken == int(DRAM_BANKS)) ticks_[channel].push_back({edge, most});
      sums_[channel] = sum;
      if (pins.cmd != DRAM_NOP)
        log_[channel].push_back({edge, pins.cmd, pins.bank, pins.row, most, least, open, debts});
    }
  }

  Env&                                       env_;
  std::array<int, CHANNELS>                  sums_{};
  std::array<std::vector<Tick>, CHANNELS>    ticks_;
  std::array<std::vector<Command>, CHANNELS> log_;
};

const char* command_name(unsigned cmd) {
  static const char* const NAMES[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  return cmd < 12 ? NAMES[cmd] : "?";
}

// Commands as offsets from a cycle
std::string command_list(const std::vector<Command>& list, int64_t origin) {
  std::string text;
  char item[48];
  for (const Command& command : list) {
    if (command.cmd <= DRAM_PRE || command.cmd == DRAM_REFPB)
      std::snprintf(item, sizeof item, " %s(%u)@%lld", command_name(command.cmd), command.bank,
                    static_cast<long long>(command.cycle - origin));
    else
      std::snprintf(item, sizeof item, " %s@%lld", command_name(command.cmd),
                    static_cast<long long>(command.cycle - origin));
    text += item;
  }
  return text.empty() ? " none" : text;
}

bool is_refresh(unsigned cmd) { return cmd == DRAM_REFAB || cmd == DRAM_REFPB; }

// Wait of section 11.3 that a command sets before the next one of an idle
// channel
int64_t wait_after(const DramTiming& timing, unsigned cmd) {
  switch (cmd) {
    case DRAM_PDX:   return timing.t_xp;
    case DRAM_PRE:
    case DRAM_PREA:  return timing.t_rp;
    case DRAM_REFAB: return timing.t_rfcab;
    case DRAM_REFPB: return timing.t_rfcpb;
    default:         return 0;
  }
}

// Refreshes that an idle channel with every row closed and no bank held
// issues until nothing is owed: REFAB while no bank owes less than zero, and
// otherwise REFPB to a bank that owes (section 11.5)
struct Repayment {
  unsigned all      = 0;
  unsigned per_bank = 0;
};

Repayment repayment(std::array<int, DRAM_BANKS> debts) {
  Repayment count;
  for (;;) {
    const int most  = *std::max_element(debts.begin(), debts.end());
    const int least = *std::min_element(debts.begin(), debts.end());
    if (most <= 0) return count;
    if (least >= 0) {
      for (int& debt : debts) --debt;
      ++count.all;
    } else {
      --*std::max_element(debts.begin(), debts.end());
      ++count.per_bank;
    }
  }
}

// =============================================================================
// Samples
// =============================================================================

// =============================================================================
// Channel state
// =============================================================================

bool owes(const DramChannel& dram) {
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if (dram.refresh_debt(bank) > 0) return true;
  return false;
}

bool any_open(const DramChannel& dram) {
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if (dram.bank_open(bank)) return true;
  return false;
}

// Every channel in power-down with its rows closed and nothing owed
bool rested(Env& env) {
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramChannel& dram = env.dram(channel);
    if (dram.power() != DramPower::POWER_DOWN || any_open(dram) || owes(dram)) return false;
  }
  return true;
}

uint32_t pd_ctrl(unsigned pd_idle, bool enable) { return (pd_idle << 16) | (enable ? 1u : 0u); }

// Power-down off, a read wakes every sleeping channel that has a row open or
// owes, the rows close for idleness and the idle channels repay their debts.
// Power-down is then turned on again and every channel enters it.
bool rest(Env& env, const std::vector<RowSample>& samples, unsigned pd_idle) {
  env.checker().check(env.apb_write(reg::PD_CTRL, pd_ctrl(pd_idle, false)),
                      "PD_CTRL write refused");
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramChannel& dram = env.dram(channel);
    if (dram.power() == DramPower::POWER_DOWN && (any_open(dram) || owes(dram)))
      if (!perform(env, channel,
                   sector_read(sector_addr(samples[channel].sb, 0), NO_ALLOC, 0, 0x43), 4000))
        return false;
  }
  const bool paid = env.run_until(
      [&] {
        for (unsigned channel = 0; channel < CHANNELS; ++channel)
          if (any_open(env.dram(channel)) || owes(env.dram(channel))) return false;
        return true;
      },
      6000, "the rows to close and the debts to be paid");
  env.checker().check(env.apb_write(reg::PD_CTRL, pd_ctrl(pd_idle, true)),
                      "PD_CTRL write refused");
  const bool asleep = env.run_until(
      [&] {
        for (unsigned channel = 0; channel < CHANNELS; ++channel)
          if (env.dram(channel).power() != DramPower::POWER_DOWN) return false;
        return true;
      },
      3000, "power-down");
  return env.checker().check(paid && asleep, "rows open or debts owed (%d) or channels awake (%d)",
                             !paid, !asleep);
}

// Every channel rested with MARGIN cycles or more to the next tick
bool prepare(Env& env, PinLog& pins, const std::vector<RowSample>& samples, unsigned pd_idle) {
  const int64_t period = env.dram(0).timing().t_refi;
  for (unsigned attempt = 0; attempt < 4; ++attempt) {
    if (!rest(env, samples, pd_idle)) return false;
    const int64_t next = pins.last_tick(0) + period;
    if (!rested(env)) continue;
    if (next - env.cycle() >= MARGIN) return true;
    if (!run_to(env, std::max(next + 16, env.cycle()), "the tick after a rest")) return false;
  }
  return env.checker().check(false, "no rested state found %lld cycles or more before a tick",
                             static_cast<long long>(MARGIN));
}

// =============================================================================
// Cases
// =============================================================================

// The owed refreshes come from ticks in power-down ahead of the writes, and
// the WR of each channel leads the next tick by the given cycles. An open
// case leaves the written row open, and a closed case lets it close for
// idleness ahead of PDE.
struct Case {
  unsigned pd_idle;
  unsigned row_idle;
  int      owed;
  bool     closed;
  bool     forced;
  int64_t  lead[CHANNELS];
};

// The first row is the case of the defect: pd_idle 17, row_idle 181, nothing
// owed, and the tick 11 cycles after the WR on channel 0
const Case CASES[] = {
    {17, 181, 0, false, true, {11, 3, 7, 16}},
    {8, 120, 1, false, false, {2, 4, 7, 10}},
    {24, 255, 2, false, false, {26, 2, 14, 20}},
    {12, 200, 3, false, false, {5, 14, 2, 10}},
    {20, 150, 4, false, true, {22, 9, 2, 16}},
    {10, 240, 4, false, false, {2, 12, 6, 9}},
    {24, 120, 0, false, false, {2, 9, 18, 26}},
    {8, 255, 3, false, false, {10, 6, 2, 3}},
    {15, 135, 2, false, false, {4, 17, 10, 2}},
    {22, 210, 1, false, false, {13, 2, 24, 7}},
    {64, 16, 2, true, false, {2, 5, 8, 11}},
    {100, 8, 4, true, false, {3, 6, 9, 2}},
    {200, 32, 0, true, false, {7, 2, 11, 4}},
    {600, 16, 1, true, false, {4, 10, 2, 7}},
};

struct Tally {
  unsigned open_reached   = 0;
  unsigned closed_reached = 0;
  unsigned forced_seen    = 0;
  int64_t  early          = INT64_MAX;
  int64_t  late           = INT64_MIN;
};

// One write's commands up to its PDE, against sections 11.5 and 11.6
struct Seen {
  int64_t wr  = NEVER;
  int64_t pde = NEVER;
  bool    ok  = false;
};

Seen check_sample(Env& env, const PinLog& pins, const Case& row, unsigned number,
                  const RowSample& sample, int64_t submitted, int owed, int64_t tick, Tally& tally) {
  const DramTiming& timing = env.dram(0).timing();
  const unsigned channel   = sample.channel;
  Seen seen;

  // wake-up and write
  const Command* write = pins.first_after(channel, submitted - 1, DRAM_WR, int(sample.bank));
  const Command* wake  = pins.first_after(channel, submitted - 1, DRAM_PDX);
  if (!env.checker().check(write && wake && wake->cycle < write->cycle,
                           "case %u channel %u: no PDX (%d) and WR (%d) of the write", number,
                           channel, wake != nullptr, write != nullptr))
    return seen;
  const int64_t wr   = write->cycle;
  const int64_t beat = wr + timing.t_wl + 1;
  seen.wr = wr;

  // Other banks may be refreshed per bank once the write is queued, where
  // that does not delay it (section 11.5). PDE and REFAB then wait for
  // t_rfcpb after the last of them (section 11.4).
  const std::vector<Command> before = pins.between(channel, wake->cycle, wr);
  unsigned activates = 0, strays = 0;
  int64_t refreshed = NEVER;
  for (const Command& command : before) {
    if (command.cmd == DRAM_ACT && command.bank == sample.bank && command.row == sample.row) {
      ++activates;
    } else if (command.cmd == DRAM_REFPB && command.bank != sample.bank) {
      refreshed = command.cycle + timing.t_rfcpb;
    } else {
      ++strays;
    }
  }
  env.checker().check(activates == 1 && strays == 0,
                      "case %u channel %u: commands from PDX to the WR were%s, expected ACT(%u) "
                      "and REFPB of other banks",
                      number, channel, command_list(before, wr).c_str(), sample.bank);

  // the tick falls after the WR and before the idle count runs out
  const bool reached = owed == row.owed && tick > wr && tick < beat + row.pd_idle;
  if (!env.checker().check(reached,
                           "case %u channel %u: case not reached (tick at WR %+lld, %d owed at "
                           "the write, planned %d)",
                           number, channel, static_cast<long long>(tick - wr), owed, row.owed))
    return seen;

  const Command* entry = pins.first_after(channel, wr, DRAM_PDE);
  const int64_t  pde   = entry ? entry->cycle : NEVER;
  seen.pde = pde;
  const std::vector<Command> after = pins.between(channel, wr, entry ? pde : env.cycle());
  std::printf("  case %u pd_idle %u row_idle %u owed %d, channel %u bank %u: PDX %lld,%s, WR 0, "
              "tick %+lld, last beat %+lld, PDE %s%lld, commands between:%s\n",
              number, row.pd_idle, row.row_idle, row.owed, channel, sample.bank,
              static_cast<long long>(wake->cycle - wr), command_list(before, wr).c_str(),
              static_cast<long long>(tick - wr), static_cast<long long>(beat - wr),
              entry ? "" : "none by ", static_cast<long long>((entry ? pde : env.cycle()) - wr),
              command_list(after, wr).c_str());
  if (!env.checker().check(entry != nullptr, "case %u channel %u: no PDE within %lld cycles of "
                                             "the WR",
                           number, channel, static_cast<long long>(env.cycle() - wr)))
    return seen;

  const int64_t idle_end = beat + row.pd_idle;
  bool good = true;
  if (!row.closed) {
    const int64_t earliest = std::max(idle_end, refreshed);
    ++tally.open_reached;
    tally.early = std::min(tally.early, pde - earliest);
    tally.late  = std::max(tally.late, pde - earliest);

    // an open row that is not held: no PRE and no refresh, PDE after pd_idle
    good = env.checker().check(after.empty(),
                               "case %u channel %u bank %u: commands between the WR and PDE:%s "
                               "(none with the row open and the refreshes postponable, sections "
                               "11.5 and 11.6)",
                               number, channel, sample.bank, command_list(after, wr).c_str());
    good = env.checker().check(pde >= earliest && pde <= earliest + SLACK,
                               "case %u channel %u: PDE at WR %+lld, expected %lld to %lld "
                               "(last beat %+lld, pd_idle %u, t_rfcpb of a REFPB ahead of the "
                               "WR to %+lld, section 11.6)",
                               number, channel, static_cast<long long>(pde - wr),
                               static_cast<long long>(earliest - wr),
                               static_cast<long long>(earliest + SLACK - wr),
                               static_cast<long long>(beat - wr), row.pd_idle,
                               static_cast<long long>(refreshed == NEVER ? 0 : refreshed - wr)) &&
           good;
    good = env.checker().check(entry->open == (1u << sample.bank) &&
                                   entry->owed_most == write->owed_most + 1,
                               "case %u channel %u: at PDE open banks 0x%04x (expected bank %u "
                               "alone), up to %d owed (expected %d)",
                               number, channel, entry->open, sample.bank, entry->owed_most,
                               write->owed_most + 1) &&
           good;
    seen.ok = good;
    return seen;
  }

  // closed row: PRE for idleness, the idle channel's refreshes, then PDE
  const bool precharged =
      !after.empty() && after[0].cmd == DRAM_PRE && after[0].bank == sample.bank;
  if (!env.checker().check(precharged, "case %u channel %u: first command after the WR is not "
                                       "PRE(%u):%s",
                           number, channel, sample.bank, command_list(after, wr).c_str()))
    return seen;
  const int64_t close = after[0].cycle;
  if (!env.checker().check(close + timing.t_rp + SLACK < idle_end &&
                               wake->cycle + ANNOUNCE_HOLD + SLACK < idle_end && tick < close,
                           "case %u channel %u: case not reached (PRE at WR %+lld, tick %+lld, "
                           "idle count ends %+lld)",
                           number, channel, static_cast<long long>(close - wr),
                           static_cast<long long>(tick - wr),
                           static_cast<long long>(idle_end - wr)))
    return seen;
  ++tally.closed_reached;

  const Repayment expected = repayment(after[0].debts);
  unsigned refabs = 0, refpbs = 0, others = 0;
  int64_t previous = close;
  int64_t limit    = std::max({close + int64_t(timing.t_rp), wake->cycle + ANNOUNCE_HOLD,
                                refreshed});
  int64_t last_wait = 0;
  for (size_t index = 1; index < after.size(); ++index) {
    const Command& command = after[index];
    if (!is_refresh(command.cmd)) {
      ++others;
      continue;
    }
    ++(command.cmd == DRAM_REFAB ? refabs : refpbs);
    good = env.checker().check(command.cycle <= limit + SLACK,
                               "case %u channel %u: %s at WR %+lld, expected by %+lld (after "
                               "%s at %+lld)",
                               number, channel, command_name(command.cmd),
                               static_cast<long long>(command.cycle - wr),
                               static_cast<long long>(limit + SLACK - wr),
                               index == 1 ? "PRE, announcement hold and t_rfcpb" : "refresh",
                               static_cast<long long>(previous - wr)) &&
           good;
    previous  = command.cycle;
    last_wait = wait_after(timing, command.cmd);
    limit     = previous + last_wait;
  }
  good = env.checker().check(others == 0 && refabs == expected.all && refpbs == expected.per_bank,
                             "case %u channel %u: %u REFAB, %u REFPB and %u other commands "
                             "between the PRE and PDE, expected %u REFAB and %u REFPB for debts "
                             "%d to %d (section 11.5)",
                             number, channel, refabs, refpbs, others, expected.all,
                             expected.per_bank, after[0].owed_least, after[0].owed_most) &&
         good;
  const int64_t due = refabs + refpbs ? std::max(idle_end, previous + last_wait) : idle_end;
  good = env.checker().check(pde >= idle_end && pde <= due + SLACK,
                             "case %u channel %u: PDE at WR %+lld, expected %lld to %lld (idle "
                             "count ends %+lld, last refresh %+lld, section 11.6)",
                             number, channel, static_cast<long long>(pde - wr),
                             static_cast<long long>(idle_end - wr),
                             static_cast<long long>(due + SLACK - wr),
                             static_cast<long long>(idle_end - wr),
                             static_cast<long long>(previous - wr)) &&
         good;
  good = env.checker().check(entry->open == 0 && entry->owed_most <= 0,
                             "case %u channel %u: at PDE open banks 0x%04x, up to %d owed "
                             "(expected every row closed and nothing owed)",
                             number, channel, entry->open, entry->owed_most) &&
         good;
  seen.ok = good;
  return seen;
}

// The debts stay owed in power-down until a tick takes one to P + 1. The
// channel then leaves power-down before the next tick, closes the row,
// repays every debt and enters power-down again, each command within the
// wait of the one before it.
void check_forced(Env& env, const PinLog& pins, unsigned number, const RowSample& sample,
                  const Seen& seen, Tally& tally) {
  const DramTiming& timing = env.dram(0).timing();
  const unsigned channel   = sample.channel;
  const Tick* forcing = nullptr;
  for (const Tick& tick : pins.ticks(channel))
    if (tick.cycle > seen.pde && tick.owed_most > REF_LIMIT) {
      forcing = &tick;
      break;
    }
  const Command* wake = pins.next_after(channel, seen.pde);
  if (!env.checker().check(forcing && wake, "case %u channel %u: no tick over %d owed (%d) or no "
                                            "command (%d) since PDE",
                           number, channel, REF_LIMIT, forcing != nullptr, wake != nullptr))
    return;
  const int64_t origin = forcing->cycle;
  // The channel's count leads the DRAM's by a cycle (section 11.5)
  env.checker().check(wake->cmd == DRAM_PDX && wake->cycle >= origin - 1 &&
                          wake->cycle < origin + int64_t(timing.t_refi),
                      "case %u channel %u: %s at %+lld from the tick that took the debt to %d, "
                      "expected PDX from it to the next tick",
                      number, channel, command_name(wake->cmd),
                      static_cast<long long>(wake->cycle - origin), forcing->owed_most);
  const Command* down = pins.first_after(channel, wake->cycle, DRAM_PDE);
  const std::vector<Command> awake =
      pins.between(channel, wake->cycle - 1, down ? down->cycle + 1 : env.cycle());
  std::printf("    forced: tick %lld cycles after PDE takes the debt to %d, then%s\n",
              static_cast<long long>(origin - seen.pde), forcing->owed_most,
              command_list(awake, origin).c_str());
  if (!env.checker().check(down != nullptr, "case %u channel %u: no PDE after the forced refresh",
                           number, channel))
    return;
  ++tally.forced_seen;

  unsigned refreshes = 0;
  for (size_t index = 1; index < awake.size(); ++index) {
    const Command& command = awake[index];
    const Command& before  = awake[index - 1];
    const bool allowed = command.cmd == DRAM_PRE || command.cmd == DRAM_PREA ||
                         is_refresh(command.cmd) || command.cmd == DRAM_PDE;
    refreshes += is_refresh(command.cmd);
    env.checker().check(allowed, "case %u channel %u: %s(%u) while repaying the forced refresh",
                        number, channel, command_name(command.cmd), command.bank);
    const int64_t due = before.cycle + wait_after(timing, before.cmd) + SLACK;
    env.checker().check(command.cycle <= due,
                        "case %u channel %u: %s at %+lld, expected by %+lld after %s at %+lld",
                        number, channel, command_name(command.cmd),
                        static_cast<long long>(command.cycle - origin),
                        static_cast<long long>(due - origin), command_name(before.cmd),
                        static_cast<long long>(before.cycle - origin));
  }
  env.checker().check(refreshes > 0 && down->open == 0 && down->owed_most <= 0,
                      "case %u channel %u: %u refreshes, open banks 0x%04x and up to %d owed at "
                      "PDE (expected every row closed and nothing owed)",
                      number, channel, refreshes, down->open, down->owed_most);
}

// Latency from the submission of a write to its WR, from a rested channel
bool measure_writes(Env& env, PinLog& pins, const std::vector<RowSample>& samples, unsigned group,
                    std::array<int64_t, 2 * CHANNELS>& latency) {
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const RowSample& sample    = samples[CHANNELS * group + channel];
    const int64_t submitted = env.cycle();
    TxnPtr write = full_write(env, sector_addr(sample.sb, 31), CACHE_ALL, 0, 0x61);
    if (!perform(env, channel, write, 4000)) return false;
    const bool seen = env.run_until(
        [&] { return pins.first_after(channel, submitted - 1, DRAM_WR, int(sample.bank)); }, 2000,
        "the WR of the write");
    if (!seen) return false;
    latency[CHANNELS * group + channel] =
        pins.first_after(channel, submitted - 1, DRAM_WR, int(sample.bank))->cycle - submitted;
    env.step(64);
  }
  return true;
}

bool run_case(Env& env, PinLog& pins, const std::vector<RowSample>& samples,
              const std::array<int64_t, 2 * CHANNELS>& latency, unsigned number, Tally& tally) {
  const Case& row          = CASES[number];
  const DramTiming& timing = env.dram(0).timing();
  const int64_t period     = timing.t_refi;
  const unsigned group     = number % 2;
  env.checker().check(env.apb_write(reg::SCHED_CTRL, (row.row_idle << 16) | AGE_CAP),
                      "SCHED_CTRL write refused");
  if (!prepare(env, pins, samples, row.pd_idle)) return false;

  // ticks in power-down with every row closed
  const int64_t quiet = env.cycle();
  for (int count = 0; count < row.owed; ++count)
    if (!pins.next_tick(2 * period)) return false;
  const int64_t tick = pins.last_tick(0) + period;

  // one write per channel, each timed so that its WR leads the tick
  std::array<int64_t, CHANNELS> due{};
  std::array<unsigned, CHANNELS> order{};
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    due[channel]   = tick - row.lead[channel] - latency[CHANNELS * group + channel];
    order[channel] = channel;
  }
  std::sort(order.begin(), order.end(), [&](unsigned a, unsigned b) { return due[a] < due[b]; });
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const std::vector<Command> early = pins.between(channel, quiet - 1, due[order[0]]);
    env.checker().check(early.empty(),
                        "case %u channel %u: commands in power-down with the rows closed and %d "
                        "owed:%s (none while no refresh is forced, section 11.6)",
                        number, channel, row.owed, command_list(early, quiet).c_str());
  }

  std::array<int64_t, CHANNELS> submitted{};
  std::array<int, CHANNELS> owed{};
  std::vector<TxnPtr> writes;
  for (unsigned channel : order) {
    const RowSample& sample = samples[CHANNELS * group + channel];
    if (!run_to(env, due[channel], "the write")) return false;
    env.checker().check(env.line_holds(sample.slice, sample.set),
                        "case %u channel %u: line does not hold set 0x%x at the write", number,
                        channel, sample.set);
    TxnPtr write = full_write(env, sector_addr(sample.sb, 4 + number), CACHE_ALL, 0, 0x62);
    submitted[channel] = env.cycle();
    owed[channel]      = INT_MIN;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      owed[channel] = std::max(owed[channel], env.dram(channel).refresh_debt(bank));
    if (!env.checker().check(env.submit(channel, write), "host %u: write could not be queued",
                             channel))
      return false;
    writes.push_back(write);
  }

  // every channel to its PDE
  const int64_t span = int64_t(row.row_idle) + (row.owed + 3) * int64_t(timing.t_rfcab) +
                       int64_t(row.pd_idle) + 400;
  env.run_until(
      [&] {
        for (unsigned channel = 0; channel < CHANNELS; ++channel) {
          const RowSample& sample = samples[CHANNELS * group + channel];
          const Command* write =
              pins.first_after(channel, submitted[channel] - 1, DRAM_WR, int(sample.bank));
          if (!write || !pins.first_after(channel, write->cycle, DRAM_PDE)) return false;
        }
        return true;
      },
      span, "power-down after the writes");
  if (!wait_all(env, writes, 4000, "the writes")) return false;

  std::array<Seen, CHANNELS> seen;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const Tick* next = pins.tick_after(channel, submitted[channel]);
    seen[channel] = check_sample(env, pins, row, number, samples[CHANNELS * group + channel],
                                 submitted[channel], owed[channel], next ? next->cycle : NEVER,
                                 tally);
  }
  if (!row.forced) return true;

  // the owed refreshes wait for the tick that forces one
  bool any = false;
  for (const Seen& sample : seen) any = any || sample.ok;
  if (!any) {
    env.checker().note("case %u: no channel powered down owing, forced refresh not checked",
                       number);
    return true;
  }
  const int64_t forced_by = tick + (REF_LIMIT + 1 - row.owed) * period + 2000;
  env.run_until(
      [&] {
        for (unsigned channel = 0; channel < CHANNELS; ++channel) {
          if (!seen[channel].ok) continue;
          const Command* wake = pins.first_after(channel, seen[channel].pde, DRAM_PDX);
          if (!wake || !pins.first_after(channel, wake->cycle, DRAM_PDE)) return false;
        }
        return true;
      },
      forced_by - env.cycle(), "the forced refreshes");
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    if (seen[channel].ok)
      check_forced(env, pins, number, samples[CHANNELS * group + channel], seen[channel], tally);
    else
      env.checker().note("case %u channel %u: forced refresh not checked", number, channel);
  }
  return true;
}

// Self-refresh off and REF_CTRL at its reset value. Ten cases leave the
// written row open and four let it close for idleness, each with one write
// per channel from power-down with every row closed.
int pd_refresh_open_row(Env& env) {
  if (!begin(env)) return env.finish();
  const DramTiming& timing = env.dram(0).timing();
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  env.checker().check(env.apb_read(reg::REF_CTRL) == REF_LIMIT, "REF_CTRL not at its reset value");

  std::vector<RowSample> samples = pick_row_samples(env, 0x24001);
  if (!make_rows_resident(env, samples)) return env.finish();

  PinLog pins(env);
  if (!pins.next_tick(2 * timing.t_refi)) return env.finish();

  // write latency of each sample from a rested channel
  std::array<int64_t, 2 * CHANNELS> latency{};
  for (unsigned group = 0; group < 2; ++group)
    if (!prepare(env, pins, samples, CASES[0].pd_idle) ||
        !measure_writes(env, pins, samples, group, latency))
      return env.finish();
  std::printf("submission to WR from power-down:");
  for (int64_t cycles : latency) std::printf(" %lld", static_cast<long long>(cycles));
  std::printf(" cycles\n");

  Tally tally;
  const unsigned count = sizeof CASES / sizeof CASES[0];
  for (unsigned number = 0; number < count; ++number)
    if (!run_case(env, pins, samples, latency, number, tally)) break;

  std::printf("power-down owing refreshes: %u open-row and %u closed-row samples reached, %u "
              "forced refreshes seen, open-row PDE %lld to %lld cycles after the idle count "
              "(allowed 0 to %lld)\n",
              tally.open_reached, tally.closed_reached, tally.forced_seen,
              static_cast<long long>(tally.open_reached ? tally.early : -1),
              static_cast<long long>(tally.open_reached ? tally.late : -1),
              static_cast<long long>(SLACK));
  env.checker().check(tally.open_reached == 40 && tally.closed_reached == 16,
                      "only %u of 40 open-row and %u of 16 closed-row samples reached",
                      tally.open_reached, tally.closed_reached);
  env.checker().check(tally.forced_seen == 8, "only %u of 8 forced refreshes seen",
                      tally.forced_seen);

  env.checker().check(env.apb_write(reg::SCHED_CTRL, 0x00200100), "SCHED_CTRL write refused");
  env.on_cycle = nullptr;
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& pd_refresh_tests() {
  static const std::vector<TestEntry> list = {
      {"pd_refresh_open_row", pd_refresh_open_row},
  };
  return list;
}

}  // namespace bdz
