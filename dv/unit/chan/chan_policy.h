// =============================================================================
// chan_policy.h : scheduling-policy monitor of the channel bench
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>

#include "chan_bench.h"

namespace bdz {

// Cycles from acceptance until a request must be seen by the scheduler, and
// from a change of queue state until a command must reflect it
constexpr int64_t POLICY_SETTLE = 6;

// WRs that the channel may have chosen but not yet driven, which its own
// write count no longer holds
constexpr unsigned POLICY_WR_IN_FLIGHT = 2;

class PolicyMonitor : public ChanObserver {
 public:
  PolicyMonitor(Checker& checker, const ChanSettings& settings);

  void accepted(uint64_t id, const ChanRequest& request, int64_t cycle) override;
  void command(const DramPins& pins, uint64_t id, int64_t cycle) override;
  void edge_done(int64_t cycle) override;
  void abandoned() override;

  // Verdicts still waiting for a refresh that would excuse them
  void flush();
  void print(const char* label) const;

  struct Counts {
    uint64_t read_armed     = 0;  // cycles in which a WR would break read priority
    uint64_t batch_armed    = 0;  // cycles in which a RD would break a write batch
    uint64_t hit_armed      = 0;  // cycles with a row hit and a conflict queued below the cap
    uint64_t cap_armed      = 0;  // ACTs to a bank with a request over the cap
    uint64_t batches        = 0;
    uint64_t batch_writes   = 0;
    uint64_t excused        = 0;  // verdicts dropped because the bank was refreshed
    uint64_t violations     = 0;
    uint64_t reads          = 0;
    uint64_t writes         = 0;
  };
  const Counts& counts() const { return counts_; }

  // Issue cycle of a request, or -1 while it is queued
  int64_t issued_at(uint64_t id) const;

  // Oldest request to a bank and row accepted at or after a cycle, 0 if none
  uint64_t find(unsigned bank, unsigned row, int64_t after, int64_t* accepted) const;

  // Requests to a bank and row issued within a window of cycles
  unsigned issued_between(unsigned bank, unsigned row, int64_t first, int64_t last) const;
  uint64_t refreshes(unsigned bank) const { return refreshes_[bank]; }
  size_t  queued_reads() const { return reads_queued_; }
  size_t  queued_writes() const { return writes_queued_; }

  // WRs issued from the start of the last write batch to the first RD after it
  unsigned last_batch_length() const { return last_batch_length_; }
  bool     last_batch_closed() const { return last_batch_closed_; }

 private:
  struct Queued {
    ChanRequest request;
    int64_t     accepted;
  };

  struct Verdict {
    int64_t     cycle;
    int64_t     deadline;
    uint16_t    banks;  // banks whose refresh would excuse it
    std::string text;
  };

  bool     refresh_blocked(unsigned bank, int64_t cycle) const;
  uint16_t ready_banks(bool write, int64_t cycle, uint64_t* oldest) const;
  void     refreshed(uint16_t banks, int64_t cycle);
  void     defer(int64_t cycle, uint16_t banks, const std::string& text);
  void     settle(int64_t cycle);
  void     check_close(unsigned bank, int64_t cycle);
  void     check_activate(unsigned bank, unsigned row, int64_t cycle);

  Checker&     check_;
  ChanSettings settings_;

  std::map<uint64_t, Queued>   queued_;  // by id, so oldest first
  std::map<uint64_t, int64_t>  issued_;
  std::map<uint64_t, Queued>   history_;
  std::array<uint64_t, DRAM_BANKS> refreshes_{};
  std::array<int, DRAM_BANKS>  open_row_{};
  std::array<int64_t, DRAM_BANKS> blocked_until_{};
  size_t                       reads_queued_  = 0;
  size_t                       writes_queued_ = 0;

  // The channel counts a write at most POLICY_SETTLE cycles after the bench
  // and drops it at its issue decision, so its count lies between the
  // writes the bench has held that long, less those in flight, and all the
  // writes the bench holds. A batch may be on once the bench holds wr_hi
  // writes, and is surely on while the settled count stays clear of both
  // watermarks by the writes in flight.
  bool    batch_possible_ = false;
  bool    batch_sure_     = false;
  int64_t possible_at_    = 0;
  int64_t sure_at_        = 0;
  int64_t over_cap_at_    = -1000000;

  unsigned batch_length_      = 0;
  bool     counting_batch_    = false;
  unsigned last_batch_length_ = 0;
  bool     last_batch_closed_ = false;

  std::deque<Verdict> verdicts_;
  Counts              counts_;
};

}  // namespace bdz
