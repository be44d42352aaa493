// =============================================================================
// far_memory.h : AXI4 subordinate model of DDR5 far memory
// =============================================================================

#pragma once

#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <unordered_map>
#include <vector>

#include "models/ref_model.h"
#include "tb/axi.h"
#include "tb/checker.h"

namespace bdz {

// =============================================================================
// Image
// =============================================================================

// Sparse byte image; a sector never written reads as a hash of its address
class FarImage {
 public:
  Sector read(uint64_t sector_addr) const;
  void write(uint64_t sector_addr, const Sector& data, uint64_t mask);
  bool poisoned(uint64_t sector_addr, unsigned beat) const;
  void set_poison(uint64_t sector_addr, unsigned beat, bool poison);
  static Sector pattern(uint64_t sector_addr);
  const std::unordered_map<uint64_t, Sector>& written() const { return sectors_; }

 private:
  std::unordered_map<uint64_t, Sector>  sectors_;
  std::unordered_map<uint64_t, uint8_t> poison_;
};

// =============================================================================
// Pins
// =============================================================================

struct FarDrive {
  bool     awready = false;
  bool     wready  = false;
  bool     bvalid  = false;
  uint8_t  bid     = 0;
  uint8_t  bresp   = 0;
  bool     arready = false;
  bool     rvalid  = false;
  uint8_t  rid     = 0;
  Beat     rdata{};
  uint8_t  rresp   = 0;
  bool     rlast   = false;
  bool     ruser   = false;
};

struct FarSense {
  bool     awvalid = false;
  uint8_t  awid    = 0;
  uint64_t awaddr  = 0;
  uint8_t  awlen   = 0;
  uint8_t  awsize  = 0;
  uint8_t  awburst = 0;
  bool     wvalid  = false;
  Beat     wdata{};
  uint32_t wstrb   = 0;
  bool     wlast   = false;
  bool     wuser   = false;
  bool     bready  = false;
  bool     arvalid = false;
  uint8_t  arid    = 0;
  uint64_t araddr  = 0;
  uint8_t  arlen   = 0;
  uint8_t  arsize  = 0;
  uint8_t  arburst = 0;
  bool     rready  = false;
};

// =============================================================================
// Settings
// =============================================================================

struct FarSettings {
  unsigned latency_min   = 90;   // address handshake to the first R beat
  unsigned latency_max   = 150;
  double   arready_rate  = 1.0;
  double   awready_rate  = 1.0;
  double   wready_rate   = 1.0;
  double   rvalid_rate   = 1.0;  // chance a ready beat is presented this cycle
  double   bvalid_rate   = 1.0;
  bool     interleave    = true;   // R beats of different reads may interleave
  double   read_slverr   = 0.0;
  double   read_poison   = 0.0;
  double   write_slverr  = 0.0;
  unsigned max_reads     = 64;
  unsigned max_writes    = 32;
  unsigned write_latency = 0;      // last W beat to B, 0 takes half a read latency
};

struct FarStats {
  uint64_t reads          = 0;
  uint64_t write_bursts   = 0;
  uint64_t write_sectors  = 0;
  uint64_t write_beats    = 0;
  uint64_t poisoned_beats = 0;
  unsigned peak_reads     = 0;
  unsigned peak_writes    = 0;
};

// =============================================================================
// Model
// =============================================================================

class FarMemory {
 public:
  FarMemory(unsigned index, FarImage& image, Checker& checker, const int64_t& cycle,
            uint64_t seed);

  void edge(const FarSense& sense);
  void reset();

  const FarDrive& drive() const { return drive_; }
  FarSettings& settings() { return settings_; }
  const FarStats& stats() const { return stats_; }
  bool idle() const { return reads_.empty() && writes_.empty() && w_beats_.empty(); }
  size_t open_writes() const { return writes_.size(); }

  // called once per sector when a write burst takes effect, poison one bit per beat
  std::function<void(uint64_t sector_addr, const Sector& data, uint64_t mask, uint8_t poison)>
      on_write;
  // called when the B of a burst is presented
  std::function<void(uint64_t addr, unsigned beats, uint8_t resp)> on_response;
  // latency of a read of this sector, or 0 for a random one
  std::function<unsigned(uint64_t sector_addr)> read_latency;

  // Directed errors, each used by the next access that meets the sector
  void fail_read(uint64_t sector_addr, bool poison) { failing_reads_[sector_addr] = poison; }
  void fail_write(uint64_t sector_addr) { failing_writes_.insert(sector_addr); }
  bool read_open(uint64_t sector_addr) const;
  // called for every far read address handshake
  std::function<void(uint64_t sector_addr)> on_read;
  // the environment's own read hooks, which tests leave alone
  std::function<void(uint64_t sector_addr)> on_read_accept;
  std::function<void(uint64_t sector_addr, int64_t ar_cycle, bool okay)> on_read_done;

 private:
  struct Read {
    uint8_t  id;
    uint64_t addr;
    int64_t  ready;
    int64_t  accepted = 0;
    unsigned beat = 0;
    bool     failed = false;
    bool     error  = false;
    bool     poison = false;
    bool     sampled = false;
    Sector   data{};
  };

  struct WBeat {
    Beat     data;
    uint32_t strb;
    bool     last;
    bool     poison;
  };

  struct Write {
    uint8_t           id;
    uint64_t          addr;
    unsigned          beats;
    std::vector<Beat> data;
    std::vector<uint32_t> strb;
    std::vector<bool> poison;
    int64_t           ready = -1;
  };

  void check_hold(const FarSense& sense);
  void accept_read(const FarSense& sense);
  void accept_write(const FarSense& sense);
  void attach_beats();
  bool finish_write(Write& write);
  void advance();
  unsigned latency();

  unsigned        index_;
  FarImage&       image_;
  Checker&        checker_;
  const int64_t&  cycle_;
  std::mt19937_64 random_;
  FarSettings     settings_;
  FarStats        stats_;
  FarDrive        drive_;

  std::map<uint8_t, Read>  reads_;
  std::map<uint64_t, bool> failing_reads_;
  std::set<uint64_t>       failing_writes_;
  std::deque<Write>        writes_;
  std::set<uint8_t>        write_ids_;
  std::deque<WBeat>        w_beats_;
  int                      r_current_ = -1;
  int                      b_current_ = -1;

  FarSense last_{};
  bool     aw_waiting_ = false;
  bool     w_waiting_  = false;
  bool     ar_waiting_ = false;
};

}  // namespace bdz
