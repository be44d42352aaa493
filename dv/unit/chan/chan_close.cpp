// =============================================================================
// chan_close.cpp : row-close checker of the channel bench
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>

#include "chan_bench.h"

namespace bdz {

// =============================================================================
// PRE
// =============================================================================

// Every PRE must close its row for one of the reasons of specification 11.8:
// a conflict to be served, a forced refresh, or row_idle cycles with no
// request for the row. The command on the pins at edge P was chosen in cycle
// P - 1 from the inputs of that cycle, so a request whose handshake is in
// that cycle already counts for its row, and so does a hold of the bank.
void ChanBench::check_close(const DramPins& pins) {
  const unsigned bank   = pins.bank % DRAM_BANKS;
  const int64_t  choice = cycle_ - 1;
  const int      row    = open_row_[bank];

  // Forced refresh, in the channel's count of the bank
  const int lead = next_tick(cycle_) - cycle_ <= static_cast<int64_t>(TICK_LEAD) ? 1 : 0;
  if (debt_before_[bank] + lead >= static_cast<int>(settings_.postpone()) + 1) {
    ++closes_[CLOSE_FORCED];
    return;
  }

  // Queued requests to the bank
  bool    conflict = false;
  bool    wanted   = false;
  int64_t arrival  = choice;
  for (const auto& entry : open_) {
    const Open& open = entry.second;
    if (open.issued >= 0 || open.request.bank != bank || open.accepted > choice) continue;
    if (static_cast<int>(open.request.row) == row) {
      wanted  = true;
      arrival = std::min(arrival, open.accepted);
    } else {
      conflict = true;
    }
  }
  if (conflict) {
    ++closes_[CLOSE_CONFLICT];
    return;
  }

  char text[256];
  if (row < 0) {
    std::snprintf(text, sizeof text,
                  "PRE of precharged bank %u with no request queued to it and no forced refresh",
                  bank);
    close_failed(FAULT_NO_ROW, text);
    return;
  }
  if (wanted) {
    std::snprintf(text, sizeof text,
                  "PRE of bank %u closed row %d with a request for it queued, the oldest taken at "
                  "cycle %" PRId64 "%s",
                  bank, row, arrival, arrival == choice ? ", the cycle of the choice" : "");
    close_failed(arrival == choice ? FAULT_ARRIVING : FAULT_WANTED, text);
    return;
  }

  // Idle time, from the last cycle in which a request for the row was queued.
  // The request of a column command is still queued in the cycle of its
  // choice, one cycle before its edge. Whether the choice of the close may
  // itself be the row_idle-th idle cycle is not settled by the wording, so
  // that one cycle is allowed: a column command at C lets the PRE come at
  // C + row_idle.
  const auto    found = last_wanted_.find((bank << 16) | static_cast<unsigned>(row));
  int64_t       last  = row_changed_[bank] - 1;
  if (found != last_wanted_.end()) last = std::max(last, found->second);
  const int64_t idle  = choice - last;
  if (idle < static_cast<int64_t>(settings_.row_idle)) {
    std::snprintf(text, sizeof text,
                  "PRE of bank %u closed row %d after %" PRId64 " idle cycles, row_idle %u", bank,
                  row, idle, settings_.row_idle);
    close_failed(FAULT_EARLY, text);
    return;
  }
  if (hold_picked_ >> bank & 1) {
    std::snprintf(text, sizeof text, "PRE of bank %u closed row %d held by i_row_hold", bank, row);
    close_failed(FAULT_HELD, text);
    return;
  }

  // No idle close within WAKE_KEEP cycles of i_wake while nothing is queued.
  // A PRE at the edge of the wake was chosen before it, so it is not counted.
  if (unissued_ == 0 && wake_earlier_ >= 0 &&
      cycle_ - wake_earlier_ <= static_cast<int64_t>(WAKE_KEEP)) {
    std::snprintf(text, sizeof text,
                  "PRE of bank %u closed idle row %d %" PRId64
                  " cycles after i_wake, with no request queued",
                  bank, row, cycle_ - wake_earlier_);
    close_failed(FAULT_WAKE, text);
    return;
  }
  ++closes_[CLOSE_IDLE];
}

// =============================================================================
// PREA
// =============================================================================

// A PREA is the one ahead of self-refresh, so the next command is SRE,
// unless a request, an announcement or a hold came from the cycle of its
// choice on (specification 11.6)
void ChanBench::check_after_prea(const DramPins& pins) {
  if (prea_pending_ < 0) return;
  const int64_t prea = prea_pending_;
  prea_pending_      = -1;
  if (pins.cmd == DRAM_SRE) {
    ++closes_[CLOSE_PREA];
    return;
  }
  if (std::max({wake_earlier_, last_accept_, held_earlier_}) >= prea - 1) return;
  static const char* const names[] = {"NOP", "ACT",   "RD",    "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  char text[160];
  std::snprintf(text, sizeof text, "PREA at cycle %" PRId64 " followed by %s, not SRE", prea,
                pins.cmd < 12 ? names[pins.cmd] : "?");
  close_failed(FAULT_PREA, text);
}

void ChanBench::close_failed(CloseFault fault, const std::string& text) {
  if (close_wrong_ == 0) close_wrong_first_ = cycle_;
  ++close_wrong_;
  ++close_faults_[fault];
  if (close_wrong_ <= 8) check_.note("row close: %s", text.c_str());
}

}  // namespace bdz
