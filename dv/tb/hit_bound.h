// =============================================================================
// hit_bound.h : read hits on a quiet slice held to T_HIT
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "models/ref_model.h"
#include "tb/apb_driver.h"
#include "tb/axi.h"
#include "tb/checker.h"

namespace bdz {

struct HitTerms {
  int64_t t_hit = 0;  // one sector request
  int64_t t_ch  = 0;
};

class HitBound {
 public:
  static constexpr unsigned PORTS  = 4;
  static constexpr unsigned SLICES = 2;

  // Reads are judged this long after their last beat, so that a departure of
  // their superblock through the tag update buffer is seen first
  static constexpr int64_t SETTLE = 256;

  // A slice is quiet once T_CH and this margin have passed without far
  // traffic or maintenance, so that no request still waits for a far transfer
  static constexpr int64_t QUIET_MARGIN = 64;

  // RB of specification section 10.1
  static constexpr int64_t RETURN_BUFFER = 128;

  HitBound(Checker& checker, const int64_t& cycle, const RefModel& ref)
      : checker_(checker), cycle_(cycle), ref_(ref) {}

  // T_HIT and T_CH of the registers in force
  std::function<HitTerms()> terms;

  void opened(const AxiTxn& txn, const std::set<uint64_t>& sectors);
  void closed(const AxiTxn& txn, int64_t stalls);
  void sample(const std::array<bool, SLICES>& far_busy, const ApbDrive& drive,
              const ApbSense& sense);
  void settle(bool all);
  void forget();
  void report();

 private:
  struct Read {
    unsigned port;
    uint64_t serial;
    int64_t  ar;
    int64_t  done     = -1;
    int64_t  stalls   = 0;
    unsigned sectors  = 0;  // K + n
    unsigned slices   = 0;
    bool     present  = true;
    bool     okay     = true;
    bool     writes   = false;  // a host write open on its port or slices
    HitTerms at_ar;
    std::vector<std::pair<uint64_t, int64_t>> superblocks;
    std::vector<uint64_t>                     earlier;
  };
  struct Result {
    int64_t done;
    bool    checked;
  };

  static uint64_t key(unsigned port, uint64_t serial) { return (uint64_t(port) << 56) | serial; }
  void decide(const Read& read);

  Checker&        checker_;
  const int64_t&  cycle_;
  const RefModel& ref_;

  std::map<uint64_t, Read>                open_;
  std::map<uint64_t, unsigned>            write_slices_;
  std::array<std::set<uint64_t>, PORTS>   open_reads_;
  std::deque<Read>                        pending_;
  std::map<uint64_t, Result>              results_;
  std::array<unsigned, SLICES>            slice_writes_{};
  std::array<unsigned, PORTS>             port_writes_{};
  std::array<int64_t, SLICES>             slice_busy_{};
  std::array<int64_t, SLICES>             slice_written_{};
  std::array<int64_t, PORTS>              port_written_{};
  bool                                    maint_busy_ = false;
  bool                                    power_busy_ = false;

  uint64_t present_reads_ = 0;
  uint64_t checked_       = 0;
  uint64_t far_traffic_   = 0;
  uint64_t written_       = 0;
  uint64_t departed_      = 0;
  uint64_t behind_        = 0;
  uint64_t failed_        = 0;
  double   worst_fraction_ = 0;
  int64_t  worst_latency_  = -1;
  int64_t  worst_bound_    = 0;
  int64_t  worst_at_       = 0;
};

}  // namespace bdz
