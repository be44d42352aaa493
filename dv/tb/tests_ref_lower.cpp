// =============================================================================
// tests_ref_lower.cpp : ref_postpone lowered shortly before a refresh tick
// =============================================================================

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

constexpr uint32_t PD_QUICK       = (16u << 16) | 1u;
constexpr uint32_t SR_QUICK       = (32u << 16) | 1u;
constexpr uint32_t POSTPONE_RESET = 8;
constexpr unsigned TICKS_ABOVE    = 3;
constexpr unsigned TICKS_WATCHED  = 6;
constexpr int64_t  WAKE_DELAY     = 100;
constexpr int64_t  APB_EDGES      = 2;

// The channel's count of a bank lags its own commands, and a command can be
// chosen a cycle or two before the DRAM samples it. A command is therefore
// judged only when its bank owed more than P + 1 at each of the four edges
// before it.
constexpr int64_t CHOICE_LAG = 4;

// =============================================================================
// Debt watch
// =============================================================================

// Refresh ticks, debts and power state of the four channels, as the DRAM
// models see them. A tick is the debt sum of a channel rising by 16 once the
// refresh of the same edge is counted back. It takes over env.on_cycle.
class DebtWatch {
 public:
  explicit DebtWatch(Env& env) : env_(env), period_(env.dram(0).timing().t_refi) {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) sums_[channel] = debt_sum(channel);
    env_.on_cycle = [this] { sample(); };
  }
  DebtWatch(const DebtWatch&) = delete;
  DebtWatch& operator=(const DebtWatch&) = delete;
  ~DebtWatch() { env_.on_cycle = nullptr; }

  bool find_phase(int64_t limit) {
    return env_.run_until([&] { return phase_ >= 0; }, limit, "the first refresh tick");
  }

  // First tick of the phase after an edge, in self-refresh too
  int64_t tick_after(int64_t edge) const {
    const int64_t passed = edge < phase_ ? -1 : (edge - phase_) / period_;
    return phase_ + (passed + 1) * period_;
  }

  int64_t last_tick(unsigned channel) const { return last_tick_[channel]; }
  int64_t last_entry(unsigned channel) const { return last_pde_[channel]; }
  int64_t last_exit(unsigned channel) const { return last_pdx_[channel]; }

  // Ticks after the write are counted and judged against the new P + 1
  void arm(int ceiling, int64_t write_edge) {
    armed_      = true;
    ceiling_    = ceiling;
    write_edge_ = write_edge;
    excess_commands_ = 0;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      ticks_since_[channel] = 0;
      peaks_[channel].fill(INT_MIN);
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        const bool fits = env_.dram(channel).refresh_debt(bank) <= ceiling;
        last_fit_[channel][bank]  = fits ? write_edge : INT64_MIN / 2;
        first_fit_[channel][bank] = fits ? write_edge : -1;
      }
    }
  }
  void disarm() { armed_ = false; }

  unsigned ticks_since(unsigned channel) const { return ticks_since_[channel]; }
  int peak(unsigned channel, unsigned tick) const { return peaks_[channel][tick]; }
  unsigned excess_commands() const { return excess_commands_; }

  // First edge after the write at which a bank owed P + 1 or less
  int64_t first_fit(unsigned channel, unsigned bank) const { return first_fit_[channel][bank]; }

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
      const DramPins& pins     = env_.dram_pins(channel);
      const DramChannel& dram  = env_.dram(channel);

      // DRAM limits at every edge
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        const int debt = dram.refresh_debt(bank);
        if ((debt > DRAM_DEBT_MAX || debt < DRAM_DEBT_MIN) && limit_reports_ < 8) {
          ++limit_reports_;
          env_.checker().check(false, "channel %u bank %u owes %d at edge %lld, outside %d to %d",
                               channel, bank, debt, static_cast<long long>(edge), DRAM_DEBT_MIN,
                               DRAM_DEBT_MAX);
        }
      }

      // tick, with a refresh of the same edge counted back
      const int sum   = debt_sum(channel);
      const int taken = pins.cmd == DRAM_REFAB ? 16 : pins.cmd == DRAM_REFPB ? 1 : 0;
      if (pins.cmd != DRAM_SRX && sum - sums_[channel] + taken == int(DRAM_BANKS))
        take_tick(channel, edge);
      sums_[channel] = sum;

      // requests served while their bank owes above P + 1
      const bool request = pins.cmd == DRAM_ACT || pins.cmd == DRAM_RD || pins.cmd == DRAM_WR;
      if (armed_ && request && edge > write_edge_ &&
          last_fit_[channel][pins.bank] < edge - CHOICE_LAG) {
        ++excess_commands_;
        env_.checker().check(false,
                             "channel %u: %s of bank %u at edge %lld (%lld after the write), "
                             "bank owing %d, above P + 1 = %d since edge %lld or earlier",
                             channel, command_name(pins.cmd), pins.bank,
                             static_cast<long long>(edge),
                             static_cast<long long>(edge - write_edge_),
                             dram.refresh_debt(pins.bank), ceiling_,
                             static_cast<long long>(edge - CHOICE_LAG));
      }
      if (armed_)
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
          if (dram.refresh_debt(bank) > ceiling_) continue;
          if (first_fit_[channel][bank] < 0) first_fit_[channel][bank] = edge;
          last_fit_[channel][bank] = edge;
        }

      if (pins.cmd == DRAM_PDE) last_pde_[channel] = edge;
      if (pins.cmd == DRAM_PDX) last_pdx_[channel] = edge;
    }
  }

  void take_tick(unsigned channel, int64_t edge) {
    if (phase_ < 0) phase_ = edge;
    env_.checker().check((edge - phase_) % period_ == 0,
                         "channel %u: tick at edge %lld is off the phase of edge %lld and t_refi "
                         "%lld",
                         channel, static_cast<long long>(edge), static_cast<long long>(phase_),
                         static_cast<long long>(period_));
    last_tick_[channel] = edge;
    if (!armed_ || edge <= write_edge_) return;

    const unsigned index = ++ticks_since_[channel];
    const DramChannel& dram = env_.dram(channel);
    int most = DRAM_DEBT_MIN;
    unsigned worst = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      if (dram.refresh_debt(bank) > most) {
        most  = dram.refresh_debt(bank);
        worst = bank;
      }
    if (index <= TICKS_WATCHED) peaks_[channel][index - 1] = most;
    if (index > TICKS_ABOVE)
      env_.checker().check(most <= ceiling_,
                           "channel %u: tick %u after the write (edge %lld) leaves bank %u "
                           "owing %d, above P + 1 = %d",
                           channel, index, static_cast<long long>(edge), worst, most, ceiling_);
  }

  static const char* command_name(unsigned cmd) {
    return cmd == DRAM_ACT ? "ACT" : cmd == DRAM_RD ? "RD" : "WR";
  }

  Env&                                                     env_;
  const int64_t                                            period_;
  int64_t                                                  phase_ = -1;
  unsigned                                                 limit_reports_ = 0;
  std::array<int, CHANNELS>                                sums_{};
  std::array<int64_t, CHANNELS>                            last_tick_{-1, -1, -1, -1};
  std::array<int64_t, CHANNELS>                            last_pde_{-1, -1, -1, -1};
  std::array<int64_t, CHANNELS>                            last_pdx_{-1, -1, -1, -1};
  bool                                                     armed_      = false;
  int                                                      ceiling_    = 0;
  int64_t                                                  write_edge_ = 0;
  unsigned                                                 excess_commands_ = 0;
  std::array<unsigned, CHANNELS>                           ticks_since_{};
  std::array<std::array<int, TICKS_WATCHED>, CHANNELS>     peaks_{};
  std::array<std::array<int64_t, DRAM_BANKS>, CHANNELS>    last_fit_{};
  std::array<std::array<int64_t, DRAM_BANKS>, CHANNELS>    first_fit_{};
};

// =============================================================================
// Resident sectors
// =============================================================================

struct Resident {
  uint64_t sb      = 0;
  unsigned channel = 0;
  int      bank    = -1;
};

// Two superblocks per channel in sets of their own, sector 0 written with the
// allocation hint
std::vector<Resident> make_residents(Env& env) {
  std::vector<Resident> list;
  std::array<unsigned, CHANNELS> per_channel{};
  std::vector<uint32_t> sets;
  for (uint64_t sb = 0x5A001; list.size() < 2 * CHANNELS; sb += 11) {
    const Placement where = place(sb, env.set_w());
    const uint32_t key = where.set * 2 + where.slice;
    if (per_channel[where.channel] >= 2 || env.reserved(where.set) ||
        std::count(sets.begin(), sets.end(), key))
      continue;
    ++per_channel[where.channel];
    sets.push_back(key);
    Resident resident;
    resident.sb      = sb;
    resident.channel = where.channel;
    list.push_back(resident);
  }
  std::stable_sort(list.begin(), list.end(), [](const Resident& a, const Resident& b) {
    return a.channel < b.channel;
  });

  for (const Resident& resident : list)
    env.submit(resident.channel, full_write(env, sector_addr(resident.sb, 0), WRITE_ALLOC, 0,
                                            uint8_t(0x50 + resident.channel)));
  settle(env, 500);

  // bank of each sector, from the DRAM model
  for (Resident& resident : list) {
    const Placement where = place(resident.sb, env.set_w());
    for (unsigned way = 0; way < 4 && resident.bank < 0; ++way)
      if (env.dram(where.channel).written(where.bank(way), where.row(way), 0))
        resident.bank = int(where.bank(way));
    env.checker().check(resident.bank >= 0, "superblock 0x%llx not found in the DRAM",
                        static_cast<unsigned long long>(resident.sb));
  }
  return list;
}

// =============================================================================
// Lowering cases
// =============================================================================

struct Lowering {
  const char* name;
  uint32_t    postpone;  // new ref_postpone
  unsigned    asleep;    // ticks slept through with ref_postpone 8
  int64_t     offset;    // cycles from PREADY to the next tick
  bool        reads;     // one read per resident sector right after the write
};

bool all_in(Env& env, DramPower power) {
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    if (env.dram(channel).power() != power) return false;
  return true;
}

// Self-refresh clears every debt. One read per channel after a skipped tick
// takes the channels out of it, and they power down owing nothing.
bool clear_debts(Env& env, DebtWatch& watch, const std::vector<Resident>& residents,
                 int64_t& first_tick) {
  const int64_t period = env.dram(0).timing().t_refi;
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_QUICK), "SR_CTRL write refused");
  if (!env.run_until([&] { return all_in(env, DramPower::SELF_REFRESH); }, 2 * period,
                     "self-refresh in every channel"))
    return false;
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");

  const int64_t skipped = watch.tick_after(env.cycle());
  if (!run_to(env, skipped + WAKE_DELAY, "the wake reads")) return false;
  std::vector<TxnPtr> reads;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    reads.push_back(sector_read(sector_addr(residents[2 * channel].sb, 0), NO_ALLOC, 0,
                                uint8_t(0x58 + channel)));
    env.submit(channel, reads.back());
  }
  if (!wait_all(env, reads, period / 2, "the wake reads")) return false;
  first_tick = skipped + period;
  return env.run_until([&] { return all_in(env, DramPower::POWER_DOWN); },
                       first_tick - 100 - env.cycle(), "power-down after the wake reads");
}

bool run_case(Env& env, DebtWatch& watch, const std::vector<Resident>& residents,
              const Lowering& lowering) {
  const int64_t period = env.dram(0).timing().t_refi;
  const int     ceiling = int(std::min<uint32_t>(lowering.postpone, 8)) + 1;
  std::printf("%s\n", lowering.name);
  env.checker().check(env.apb_write(reg::REF_CTRL, POSTPONE_RESET), "REF_CTRL write refused");
  int64_t first_tick = 0;
  if (!clear_debts(env, watch, residents, first_tick)) return false;

  // PREADY comes offset cycles before the tick that follows the sleep
  const int64_t tick = first_tick + int64_t(lowering.asleep) * period;
  if (!run_to(env, tick - lowering.offset - APB_EDGES, "the REF_CTRL write")) return false;

  // every channel has slept through the ticks and every bank owes one per tick
  bool reached = true;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramChannel& dram = env.dram(channel);
    int least = INT_MAX, most = INT_MIN;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
      least = std::min(least, dram.refresh_debt(bank));
      most  = std::max(most, dram.refresh_debt(bank));
    }
    const bool asleep = dram.power() == DramPower::POWER_DOWN &&
                        watch.last_entry(channel) < first_tick &&
                        watch.last_exit(channel) < watch.last_entry(channel) &&
                        watch.last_tick(channel) == tick - period;
    const bool owing = least == int(lowering.asleep) && most == int(lowering.asleep);
    reached = reached && asleep && owing;
    env.checker().check(asleep && owing,
                        "channel %u: case not reached (asleep through the ticks %d, debts %d to "
                        "%d, expected %u)",
                        channel, asleep, least, most, lowering.asleep);
  }

  env.checker().check(env.apb_write(reg::REF_CTRL, lowering.postpone), "REF_CTRL write refused");
  const int64_t ready = env.cycle() - 1;
  env.checker().check(tick - ready == lowering.offset,
                      "PREADY of REF_CTRL %lld cycles before the tick, expected %lld",
                      static_cast<long long>(tick - ready),
                      static_cast<long long>(lowering.offset));
  watch.arm(ceiling, ready);
  std::printf("  REF_CTRL %u with PREADY at edge %lld, next tick at edge %lld\n", lowering.postpone,
              static_cast<long long>(ready), static_cast<long long>(tick));

  // reads of banks that owe above the new P + 1
  std::vector<TxnPtr> reads;
  std::vector<int> owed;
  if (lowering.reads)
    for (unsigned index = 0; index < residents.size(); ++index) {
      const Resident& resident = residents[index];
      const DramChannel& dram = env.dram(resident.channel);
      owed.push_back(resident.bank < 0 ? INT_MIN : dram.refresh_debt(unsigned(resident.bank)));
      reads.push_back(sector_read(sector_addr(resident.sb, 0), NO_ALLOC, 0, uint8_t(0x60 + index)));
      env.checker().check(env.submit(resident.channel, reads.back()), "port %u: read not queued",
                          resident.channel);
    }

  const int64_t last = tick + int64_t(TICKS_WATCHED - 1) * period;
  if (!run_to(env, last + 8, "the end of the case")) return false;
  if (lowering.reads) wait_all(env, reads, 4 * period, "the reads after the write");
  watch.disarm();

  // debts at the ticks after the write
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    env.checker().check(watch.ticks_since(channel) == TICKS_WATCHED,
                        "channel %u: %u ticks seen after the write, expected %u", channel,
                        watch.ticks_since(channel), TICKS_WATCHED);
    std::printf("  channel %u, most owed at ticks 1 to %u after the write:", channel,
                TICKS_WATCHED);
    for (unsigned index = 0; index < TICKS_WATCHED; ++index)
      std::printf(" %d", watch.peak(channel, index));
    std::printf(" (P + 1 = %d)\n", ceiling);
  }
  env.checker().check(watch.last_tick(0) == last, "last tick at edge %lld, expected %lld",
                      static_cast<long long>(watch.last_tick(0)), static_cast<long long>(last));

  // each read must have found its bank above the new P + 1
  for (unsigned index = 0; index < reads.size(); ++index) {
    const Resident& resident = residents[index];
    const TxnPtr& read = reads[index];
    const bool above = owed[index] > ceiling;
    reached = reached && above;
    env.checker().check(above, "channel %u bank %d owed %d at the read, not above P + 1 = %d",
                        resident.channel, resident.bank, owed[index], ceiling);
    const int64_t fit =
        resident.bank < 0 ? -1 : watch.first_fit(resident.channel, unsigned(resident.bank));
    std::printf("  read of channel %u bank %d owing %d: bank down to P + 1 at %lld and first "
                "beat at %lld cycles after the write\n",
                resident.channel, resident.bank, owed[index],
                static_cast<long long>(fit < 0 ? -1 : fit - ready),
                static_cast<long long>(read->done ? read->first_cycle - ready : -1));
  }
  std::printf("  %u requests' commands to banks above P + 1, case %s\n", watch.excess_commands(),
              reached ? "reached" : "not reached");
  return true;
}

// PD_CTRL pd_enable with pd_idle 16, self-refresh off and no host traffic
// around the write. Four cases lower ref_postpone from 8 to 0 with every bank
// owing one refresh, PREADY 3 to 6 cycles before the next tick. Two more
// lower it after five and eight ticks asleep, to 0 and to 2, and read every
// resident sector at once.
int ref_postpone_lowered(Env& env) {
  if (!begin(env)) return env.finish();
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_QUICK), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  const std::vector<Resident> residents = make_residents(env);
  if (env.checker().failed() > 0) return env.finish();

  DebtWatch watch(env);
  if (!watch.find_phase(2 * env.dram(0).timing().t_refi)) return env.finish();

  static const Lowering CASES[] = {
      {"ref_postpone 8 to 0, PREADY 3 cycles before the tick", 0, 1, 3, false},
      {"ref_postpone 8 to 0, PREADY 4 cycles before the tick", 0, 1, 4, false},
      {"ref_postpone 8 to 0, PREADY 5 cycles before the tick", 0, 1, 5, false},
      {"ref_postpone 8 to 0, PREADY 6 cycles before the tick", 0, 1, 6, false},
      {"ref_postpone 8 to 0 after five ticks asleep, then reads", 0, 5, 4, true},
      {"ref_postpone 8 to 2 after eight ticks asleep, then reads", 2, 8, 5, true},
  };
  for (const Lowering& lowering : CASES)
    if (!run_case(env, watch, residents, lowering)) break;

  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& ref_lower_tests() {
  static const std::vector<TestEntry> list = {
      {"ref_postpone_lowered", ref_postpone_lowered},
  };
  return list;
}

}  // namespace bdz
