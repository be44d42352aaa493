// =============================================================================
// chan_probe.h : channel requests held to T_CH, queue to column
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb/checker.h"

namespace bdz {

// Event kinds of chan_probe.sv
enum ChannelEvent { EVENT_COMMAND = 0, EVENT_REQUEST = 1, EVENT_REFUSED = 2, EVENT_BEAT = 3 };

class ChannelProbe {
 public:
  static constexpr unsigned CHANNELS = 4;
  static constexpr unsigned BANKS    = 16;

  static ChannelProbe* active;

  ChannelProbe(Checker& checker, const int64_t& cycle) : checker_(checker), cycle_(cycle) {}

  // T_CH with the P of specification 10.2, which after a lowering of
  // ref_postpone keeps the old value for a while, asked for at each request
  // and command
  std::function<int64_t()> bound;

  // Requests as they enter a channel queue, for tests that follow one place
  std::function<void(unsigned channel, bool write, unsigned bank, unsigned row, unsigned col)>
      on_request;

  int attach(const std::string& path);
  void event(int handle, int kind, unsigned code, unsigned bank, unsigned row, unsigned col);
  void forget(int64_t release);
  void sweep();
  void report(bool netlist);

 private:
  struct Request {
    int64_t  accepted;
    int64_t  bound;
    uint64_t refused_base;
    int64_t  allowance;
    bool     reported = false;
  };
  struct Channel {
    std::map<uint64_t, std::deque<Request>> queued;
    std::array<unsigned, BANKS>             open_row{};
    uint64_t                                refused = 0;
    int64_t                                 owed    = 0;
  };

  static uint64_t key(bool write, unsigned bank, unsigned row, unsigned col) {
    return (uint64_t(write) << 40) | (uint64_t(bank) << 32) | (uint64_t(row) << 8) | col;
  }
  int64_t limit(const Channel& channel, const Request& request);
  void column(unsigned index, bool write, unsigned bank, unsigned col);

  Checker&                      checker_;
  const int64_t&                cycle_;
  std::vector<int>              channel_of_;
  std::array<Channel, CHANNELS> channels_{};
  int64_t                       release_        = 0;
  uint64_t                      checked_        = 0;
  uint64_t                      unmatched_      = 0;
  int64_t                       worst_wait_     = -1;
  int64_t                       worst_bound_    = 0;
  double                        worst_fraction_ = 0;
  unsigned                      worst_channel_  = 0;
  int64_t                       worst_at_       = 0;
  int64_t                       most_allowed_   = 0;
};

}  // namespace bdz
