// =============================================================================
// chan_policy.cpp : scheduling-policy monitor of the channel bench
// =============================================================================

#include "chan_policy.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>

namespace bdz {

namespace {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char    text[320];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

}  // namespace

PolicyMonitor::PolicyMonitor(Checker& checker, const ChanSettings& settings)
    : check_(checker), settings_(settings) {
  open_row_.fill(-1);
  blocked_until_.fill(-1);
}

// =============================================================================
// Queue
// =============================================================================

void PolicyMonitor::accepted(uint64_t id, const ChanRequest& request, int64_t cycle) {
  queued_[id]  = {request, cycle};
  history_[id] = {request, cycle};
  ++(request.write ? writes_queued_ : reads_queued_);
}

void PolicyMonitor::abandoned() {
  queued_.clear();
  issued_.clear();
  history_.clear();
  verdicts_.clear();
  open_row_.fill(-1);
  blocked_until_.fill(-1);
  reads_queued_   = 0;
  writes_queued_  = 0;
  batch_possible_ = false;
  batch_sure_     = false;
  counting_batch_ = false;
}

int64_t PolicyMonitor::issued_at(uint64_t id) const {
  auto found = issued_.find(id);
  return found == issued_.end() ? -1 : found->second;
}

uint64_t PolicyMonitor::find(unsigned bank, unsigned row, int64_t after, int64_t* accepted) const {
  for (const auto& entry : history_) {
    const Queued& queued = entry.second;
    if (queued.request.bank != bank || queued.request.row != row || queued.accepted < after)
      continue;
    *accepted = queued.accepted;
    return entry.first;
  }
  return 0;
}

unsigned PolicyMonitor::issued_between(unsigned bank, unsigned row, int64_t first,
                                       int64_t last) const {
  unsigned count = 0;
  for (const auto& entry : issued_) {
    const Queued& queued = history_.at(entry.first);
    if (queued.request.bank == bank && queued.request.row == row && entry.second > first &&
        entry.second < last)
      ++count;
  }
  return count;
}

bool PolicyMonitor::refresh_blocked(unsigned bank, int64_t cycle) const {
  return cycle <= blocked_until_[bank];
}

// Banks of the requests of one kind that the scheduler has seen and that no
// refresh holds back
uint16_t PolicyMonitor::ready_banks(bool write, int64_t cycle, uint64_t* oldest) const {
  uint16_t banks = 0;
  *oldest        = 0;
  for (const auto& entry : queued_) {
    const Queued& queued = entry.second;
    if (queued.request.write != write || queued.accepted > cycle - POLICY_SETTLE) continue;
    if (refresh_blocked(queued.request.bank, cycle)) continue;
    banks |= static_cast<uint16_t>(1u << queued.request.bank);
    if (*oldest == 0) *oldest = entry.first;
  }
  return banks;
}

// =============================================================================
// Commands
// =============================================================================

void PolicyMonitor::command(const DramPins& pins, uint64_t id, int64_t cycle) {
  const DramTiming& t    = settings_.timing;
  const unsigned    bank = pins.bank % DRAM_BANKS;
  switch (pins.cmd) {
    case DRAM_ACT:
      check_activate(bank, pins.row, cycle);
      open_row_[bank] = pins.row;
      return;
    case DRAM_PRE:
      check_close(bank, cycle);
      open_row_[bank] = -1;
      return;
    case DRAM_PREA:
      for (unsigned other = 0; other < DRAM_BANKS; ++other) check_close(other, cycle);
      open_row_.fill(-1);
      return;
    case DRAM_REFPB:
      ++refreshes_[bank];
      refreshed(static_cast<uint16_t>(1u << bank), cycle);
      blocked_until_[bank] = cycle + t.t_rfcpb + POLICY_SETTLE;
      return;
    case DRAM_REFAB:
      for (uint64_t& count : refreshes_) ++count;
      refreshed(0xffff, cycle);
      blocked_until_.fill(cycle + t.t_rfcab + POLICY_SETTLE);
      return;
    case DRAM_RD:
    case DRAM_WR:
      break;
    default:
      return;
  }

  auto found = queued_.find(id);
  if (found == queued_.end()) return;
  const Queued   served = found->second;
  const bool     write  = pins.cmd == DRAM_WR;
  const bool     capped = cycle - over_cap_at_ <= POLICY_SETTLE;
  const bool     no_batch = !batch_possible_ && cycle - possible_at_ >= POLICY_SETTLE && !capped;
  const bool     in_batch = batch_sure_ && cycle - sure_at_ >= POLICY_SETTLE && !capped;
  uint64_t       oldest   = 0;
  const unsigned queued = static_cast<unsigned>(writes_queued_);

  // Read priority below the high watermark
  if (write && no_batch) {
    const uint16_t banks = ready_banks(false, cycle, &oldest);
    if (banks) {
      const Queued& read = queued_.at(oldest);
      defer(cycle, banks,
            format("WR bank %u col %u issued with %u writes queued (wr_hi %u, no batch) while the "
                   "read of bank %u row %u col %u, accepted at %" PRId64 ", was ready",
                   served.request.bank, served.request.col, queued, settings_.wr_hi,
                   read.request.bank, read.request.row, read.request.col, read.accepted));
    }
  }

  // Write batch down to the low watermark
  if (!write && in_batch) {
    const uint16_t banks = ready_banks(true, cycle, &oldest);
    if (banks) {
      const Queued& other = queued_.at(oldest);
      defer(cycle, banks,
            format("RD bank %u col %u issued in a write batch with %u writes queued (wr_lo %u) "
                   "while the write of bank %u col %u, accepted at %" PRId64 ", was ready",
                   served.request.bank, served.request.col, queued, settings_.wr_lo,
                   other.request.bank, other.request.col, other.accepted));
    }
  }

  if (write) {
    ++counts_.writes;
    if (counting_batch_) ++batch_length_;
  } else {
    ++counts_.reads;
    if (counting_batch_ && batch_length_ > 0) {
      last_batch_length_ = batch_length_;
      last_batch_closed_ = true;
      counting_batch_    = false;
      counts_.batch_writes += batch_length_;
    }
  }
  --(write ? writes_queued_ : reads_queued_);
  issued_[id] = cycle;
  queued_.erase(found);
}

// A row with a hit queued is closed only for a request over the age cap or
// for a refresh
void PolicyMonitor::check_close(unsigned bank, int64_t cycle) {
  const int row = open_row_[bank];
  if (row < 0 || cycle - over_cap_at_ <= POLICY_SETTLE) return;
  for (const auto& entry : queued_) {
    const Queued& hit = entry.second;
    if (hit.request.bank != bank || static_cast<int>(hit.request.row) != row ||
        hit.accepted > cycle - POLICY_SETTLE)
      continue;
    defer(cycle, static_cast<uint16_t>(1u << bank),
          format("bank %u row %d closed with the %s of col %u, accepted at %" PRId64
                 ", queued as a row hit and no request over the age cap",
                 bank, row, hit.request.write ? "write" : "read", hit.request.col, hit.accepted));
    return;
  }
}

// An ACT to a bank with requests over the age cap opens the row of the
// oldest of them
void PolicyMonitor::check_activate(unsigned bank, unsigned row, int64_t cycle) {
  const int64_t over = cycle - static_cast<int64_t>(settings_.age_cap) - POLICY_SETTLE - 4;
  for (const auto& entry : queued_) {
    const Queued& oldest = entry.second;
    if (oldest.request.bank != bank) continue;
    if (oldest.accepted > over) return;
    ++counts_.cap_armed;
    if (oldest.request.row != row) {
      ++counts_.violations;
      check_.check(false,
                   "ACT bank %u row %u while the oldest request over the age cap, the %s of row "
                   "%u col %u accepted at %" PRId64 ", needs another row",
                   bank, row, oldest.request.write ? "write" : "read", oldest.request.row,
                   oldest.request.col, oldest.accepted);
    }
    return;
  }
}

// =============================================================================
// Verdicts
// =============================================================================

// A bank that is refreshed shortly after a verdict was closed for a forced
// refresh, which goes ahead of any request
void PolicyMonitor::defer(int64_t cycle, uint16_t banks, const std::string& text) {
  const int64_t deadline = cycle + settings_.timing.t_rp + 2 * POLICY_SETTLE + 4;
  verdicts_.push_back({cycle, deadline, banks, text});
}

void PolicyMonitor::refreshed(uint16_t banks, int64_t cycle) {
  for (auto it = verdicts_.begin(); it != verdicts_.end();) {
    it->banks = static_cast<uint16_t>(it->banks & ~banks);
    if (it->banks == 0 && it->cycle <= cycle) {
      ++counts_.excused;
      it = verdicts_.erase(it);
    } else {
      ++it;
    }
  }
}

void PolicyMonitor::settle(int64_t cycle) {
  while (!verdicts_.empty() && verdicts_.front().deadline < cycle) {
    ++counts_.violations;
    check_.check(false, "policy at cycle %" PRId64 ": %s", verdicts_.front().cycle,
                 verdicts_.front().text.c_str());
    verdicts_.pop_front();
  }
}

void PolicyMonitor::flush() { settle(INT64_MAX); }

// =============================================================================
// Per cycle
// =============================================================================

void PolicyMonitor::edge_done(int64_t cycle) {
  const unsigned writes = static_cast<unsigned>(writes_queued_);

  // Write batch, as far as the bench can tell it
  unsigned seen = 0;
  for (const auto& entry : queued_)
    if (entry.second.request.write && entry.second.accepted <= cycle - POLICY_SETTLE) ++seen;
  if (writes >= settings_.wr_hi && !batch_possible_) {
    batch_possible_    = true;
    possible_at_       = cycle;
    counting_batch_    = true;
    batch_length_      = 0;
    last_batch_closed_ = false;
    ++counts_.batches;
  } else if (writes <= settings_.wr_lo && batch_possible_) {
    batch_possible_ = false;
    possible_at_    = cycle;
  }
  if (seen >= settings_.wr_hi + POLICY_WR_IN_FLIGHT && !batch_sure_) {
    batch_sure_ = true;
    sure_at_    = cycle;
  } else if (seen <= settings_.wr_lo + POLICY_WR_IN_FLIGHT && batch_sure_) {
    batch_sure_ = false;
    sure_at_    = cycle;
  }
  if (!queued_.empty() &&
      cycle - queued_.begin()->second.accepted + 1 >= static_cast<int64_t>(settings_.age_cap))
    over_cap_at_ = cycle;

  // How often each rule could have been broken
  const bool capped   = cycle - over_cap_at_ <= POLICY_SETTLE;
  const bool no_batch = !batch_possible_ && cycle - possible_at_ >= POLICY_SETTLE && !capped;
  const bool in_batch = batch_sure_ && cycle - sure_at_ >= POLICY_SETTLE && !capped;
  uint64_t   oldest   = 0;
  const bool read_ready  = ready_banks(false, cycle, &oldest) != 0;
  const bool write_ready = ready_banks(true, cycle, &oldest) != 0;
  if (no_batch && read_ready && write_ready) ++counts_.read_armed;
  if (in_batch && read_ready && write_ready) ++counts_.batch_armed;
  if (!capped) {
    bool armed = false;
    for (unsigned bank = 0; bank < DRAM_BANKS && !armed; ++bank) {
      if (open_row_[bank] < 0) continue;
      bool hit      = false;
      bool conflict = false;
      for (const auto& entry : queued_) {
        const Queued& queued = entry.second;
        if (queued.request.bank != bank || queued.accepted > cycle - POLICY_SETTLE) continue;
        (static_cast<int>(queued.request.row) == open_row_[bank] ? hit : conflict) = true;
      }
      armed = hit && conflict;
    }
    if (armed) ++counts_.hit_armed;
  }

  settle(cycle);
}

void PolicyMonitor::print(const char* label) const {
  std::printf("%s: policy: %" PRIu64 " RD, %" PRIu64 " WR, %" PRIu64 " batches with %" PRIu64
              " WR, armed cycles: read priority %" PRIu64 ", write batch %" PRIu64
              ", row hit %" PRIu64 ", ACTs over the cap %" PRIu64 ", refresh excusals %" PRIu64
              ", violations %" PRIu64 "\n",
              label, counts_.reads, counts_.writes, counts_.batches, counts_.batch_writes,
              counts_.read_armed, counts_.batch_armed, counts_.hit_armed, counts_.cap_armed,
              counts_.excused, counts_.violations);
}

}  // namespace bdz
