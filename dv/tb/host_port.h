// =============================================================================
// host_port.h : AXI4 manager model of one host port
// =============================================================================

#pragma once

#include <deque>
#include <functional>
#include <map>
#include <random>

#include "tb/axi.h"
#include "tb/checker.h"

namespace bdz {

// =============================================================================
// Pins
// =============================================================================

struct HostDrive {
  bool     awvalid = false;
  uint8_t  awid    = 0;
  uint64_t awaddr  = 0;
  uint8_t  awlen   = 0;
  uint8_t  awsize  = 0;
  uint8_t  awburst = 0;
  bool     awlock  = false;
  uint8_t  awcache = 0;
  uint8_t  awuser  = 0;
  bool     wvalid  = false;
  Beat     wdata{};
  uint32_t wstrb   = 0;
  bool     wlast   = false;
  bool     bready  = false;
  bool     arvalid = false;
  uint8_t  arid    = 0;
  uint64_t araddr  = 0;
  uint8_t  arlen   = 0;
  uint8_t  arsize  = 0;
  uint8_t  arburst = 0;
  bool     arlock  = false;
  uint8_t  arcache = 0;
  uint8_t  aruser  = 0;
  bool     rready  = false;
};

struct HostSense {
  bool    awready = false;
  bool    wready  = false;
  bool    bvalid  = false;
  uint8_t bid     = 0;
  uint8_t bresp   = 0;
  bool    arready = false;
  bool    rvalid  = false;
  uint8_t rid     = 0;
  Beat    rdata{};
  uint8_t rresp   = 0;
  bool    rlast   = false;
};

// =============================================================================
// Settings
// =============================================================================

struct HostTiming {
  double   addr_rate   = 1.0;  // chance an idle AW or AR channel presents the next request
  double   data_rate   = 1.0;  // chance an idle W channel presents the next beat
  double   rready_rate = 1.0;
  double   bready_rate = 1.0;
  unsigned max_reads   = 32;
  unsigned max_writes  = 32;
};

// =============================================================================
// Model
// =============================================================================

class HostPort {
 public:
  HostPort(unsigned index, Checker& checker, const int64_t& cycle, uint64_t seed);

  void queue(const TxnPtr& txn);
  void edge(const HostSense& sense);
  void reset();
  void prepare() { advance(); }

  const HostDrive& drive() const { return drive_; }
  HostTiming& timing() { return timing_; }

  bool idle() const;
  size_t queued() const { return aw_queue_.size() + ar_queue_.size(); }
  unsigned open_reads() const { return open_reads_; }
  unsigned open_writes() const { return open_writes_; }
  void for_each_open(const std::function<void(const AxiTxn&)>& visit) const;

  // hooks into the environment
  std::function<void(AxiTxn&)> on_address;
  std::function<void(AxiTxn&)> on_complete;

 private:
  void check_hold(const HostSense& sense);
  void take_read_beat(const HostSense& sense);
  void take_response(const HostSense& sense);
  void advance();

  unsigned     index_;
  Checker&     checker_;
  const int64_t& cycle_;
  std::mt19937_64 random_;
  HostTiming   timing_;
  HostDrive    drive_;

  std::deque<TxnPtr> aw_queue_;
  std::deque<TxnPtr> ar_queue_;
  std::deque<TxnPtr> w_queue_;
  TxnPtr             aw_current_;
  TxnPtr             ar_current_;
  bool               w_presenting_ = false;

  std::map<uint8_t, std::deque<TxnPtr>> reads_;
  std::map<uint8_t, std::deque<TxnPtr>> writes_;
  unsigned open_reads_  = 0;
  unsigned open_writes_ = 0;

  // last cycle's DUT outputs, for the hold checks
  HostSense last_{};
  bool      r_waiting_ = false;
  bool      b_waiting_ = false;
};

}  // namespace bdz
