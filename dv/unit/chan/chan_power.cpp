// =============================================================================
// chan_power.cpp : power-down checker of the channel bench
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "chan_bench.h"

namespace bdz {

// =============================================================================
// Waits
// =============================================================================

// Longest wait after a command that the spacings of specification 11.4 can
// give an idle channel before its next command. A precharge spacing follows
// ACT, RD and WR, t_rp gates the refresh after a close, and PDE waits for
// the end of a refresh and for the exit time.
int64_t ChanBench::explained_wait(uint8_t cmd) const {
  const DramTiming& t = settings_.timing;
  switch (cmd) {
    case DRAM_ACT:
      return std::max(t.t_ras, t.t_rcd);
    case DRAM_RD:
      return std::max(t.t_rtp, t.t_rl + 2);
    case DRAM_WR:
      return t.t_wl + 2 + t.t_wr;
    case DRAM_PRE:
    case DRAM_PREA:
      return t.t_rp;
    case DRAM_REFAB:
      return t.t_rfcab;
    case DRAM_REFPB:
      return t.t_rfcpb;
    case DRAM_PDX:
      return t.t_xp;
    case DRAM_SRX:
      return t.t_xs;
    case DRAM_PDE:
    case DRAM_SRE:
      return t.t_cke;
    default:
      return 0;
  }
}

// =============================================================================
// Idle channel left powered up
// =============================================================================

// An idle, powered-up channel with pd_enable set must send PDE pd_idle cycles
// into its idle stretch (specification 11.6), unless a refresh is forced or
// self-refresh is due. Refreshes that 11.5 allows may come first, so each
// command sent meanwhile explains a wait of its own spacing. A NOP edge later
// than PD_LATE past both is reported once per stretch. The command at edge E
// was chosen in cycle E - 1, so the debts, power state and holds are those
// before the edge.
void ChanBench::follow_power_down(const DramPins& pins, DramPower power_before) {
  const DramTiming& t         = settings_.timing;
  const int64_t     edge      = cycle_;
  const int64_t     explained = pd_explained_;
  if (pins.cmd != DRAM_NOP)
    pd_explained_ = std::max(pd_explained_, edge + explained_wait(pins.cmd));

  const bool busy = !open_.empty() || !staged_.empty() || presenting_;
  if (busy) pd_idle_since_ = edge + 1;

  // Forced refresh in the channel's count, which may hold the next tick
  const int lead   = next_tick(edge) - edge <= static_cast<int64_t>(TICK_LEAD) ? 1 : 0;
  bool      forced = false;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    forced = forced || debt_before_[bank] + lead > static_cast<int>(settings_.postpone());

  // Self-refresh is due once sr_idle is reached with no hold in the two
  // cycles before the choice. The bench may start the idle count up to
  // PD_LATE cycles after the channel.
  const bool    held     = (hold_picked_ | hold_before_) != 0;
  const int64_t idle     = edge - pd_idle_since_;
  const bool    self_due = settings_.sr_enable && !held &&
                        idle + static_cast<int64_t>(PD_LATE) >= settings_.sr_idle;
  const bool ready = dram_rise_ >= 0 && edge > dram_rise_ + static_cast<int64_t>(t.t_init);

  if (!settings_.pd_enable || power_before != DramPower::UP || !ready || busy || forced ||
      self_due) {
    pd_exempt_   = edge;
    pd_reported_ = false;
    return;
  }

  const int64_t due =
      std::max({pd_idle_since_ + static_cast<int64_t>(settings_.pd_idle), explained, pd_exempt_ + 1});
  if (pins.cmd == DRAM_PDE) {
    ++pd_waits_;
    pd_worst_ = std::max(pd_worst_, edge - due);
    return;
  }
  if (pins.cmd != DRAM_NOP || pd_reported_ || edge <= due + static_cast<int64_t>(PD_LATE)) return;

  pd_reported_ = true;
  if (pd_late_ == 0) pd_late_first_ = cycle_;
  ++pd_late_;
  if (pd_late_ > 8) return;
  int most = debt_before_[0];
  for (unsigned bank = 1; bank < DRAM_BANKS; ++bank) most = std::max(most, debt_before_[bank]);
  uint32_t open = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if (open_row_[bank] >= 0) open |= 1u << bank;
  check_.note("power-down: idle since cycle %" PRId64 ", PDE due by %" PRId64
              " (pd_idle %u, spacings up to %" PRId64 "), no command at %" PRId64
              ", open banks %04x, held %04x, most owed %d, P %u",
              pd_idle_since_, due + PD_LATE, settings_.pd_idle, explained, edge, open,
              hold_picked_, most, settings_.postpone());
}

// =============================================================================
// PDE with a refresh left to issue
// =============================================================================

// With every open row held, an idle channel refreshes by REFAB or by REFPB
// each precharged bank that owes and is not held (specification 11.5), and
// PDE follows the last refresh (11.6). A PDE chosen while such a bank owes at
// least one refresh in the DRAM's count, which the channel's count never
// trails, is reported, unless i_wake came within WAKE_REFRESH cycles of the
// choice. The bench allows two more cycles for the channel to register the
// announcement. A hold in either of the two cycles before the PDE spares the
// bank, and an open row counts as held only if it was held in both.
void ChanBench::check_pde_refresh() {
  const uint16_t either = hold_picked_ | hold_before_;
  const uint16_t both   = hold_picked_ & hold_before_;
  uint32_t       owing  = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    if (open_row_[bank] >= 0) {
      if (!(both >> bank & 1)) return;
      continue;
    }
    if (!(either >> bank & 1) && debt_before_[bank] >= 1) owing |= 1u << bank;
  }
  ++pde_judged_;
  if (!owing) return;
  const int64_t choice = cycle_ - 1;
  if (wake_earlier_ >= 0 && choice - wake_earlier_ <= static_cast<int64_t>(WAKE_REFRESH) + 2) {
    ++pde_announced_;
    return;
  }
  if (pde_owing_ == 0) pde_owing_first_ = cycle_;
  ++pde_owing_;
  pde_owing_banks_ |= owing;
  if (pde_owing_ > 8) return;
  uint32_t open = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if (open_row_[bank] >= 0) open |= 1u << bank;
  check_.note("power-down: PDE with banks %04x owing and free to refresh, open banks %04x, held "
              "%04x, last i_wake at %" PRId64,
              owing, open, either, wake_earlier_);
}

// =============================================================================
// Results
// =============================================================================

void ChanBench::finish_power_down() {
  check_.check(pd_late_ == 0,
               "idle channel powered up past pd_idle and the spacings of its last commands %" PRIu64
               " times, first at cycle %" PRId64,
               pd_late_, pd_late_first_);
  check_.check(pde_owing_ == 0,
               "PDE while an idle channel could refresh a bank that owes %" PRIu64
               " times, first at cycle %" PRId64 ", banks %04x",
               pde_owing_, pde_owing_first_, pde_owing_banks_);
}

void ChanBench::print_power_down(const char* label) const {
  char worst[32] = "none";
  if (pd_waits_ > 0) std::snprintf(worst, sizeof worst, "%" PRId64, pd_worst_);
  std::printf("%s: power-down: %" PRIu64 " PDE ended a judged wait, latest %s cycles past its "
              "due edge (allowed %u); %" PRIu64 " PDE with every open row held, %" PRIu64
              " of them owing within %u cycles of i_wake; %" PRIu64 " late waits, %" PRIu64
              " PDE owing\n",
              label, pd_waits_, worst, PD_LATE, pde_judged_, pde_announced_, WAKE_REFRESH,
              pd_late_, pde_owing_);
}

}  // namespace bdz
