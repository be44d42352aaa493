// =============================================================================
// ref_model.h : transaction-level model of the cached memory image
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <limits>
#include <string>
#include <unordered_map>
#include <vector>

namespace bdz {

using Sector = std::array<uint8_t, 64>;

constexpr int64_t CYCLE_NEVER = std::numeric_limits<int64_t>::max();

// =============================================================================
// Model
// =============================================================================

// Every sector keeps the chain of its host write versions. Version 0 is the
// far image when the sector was first touched. The testbench never lets two
// unordered writers overlap on one sector, so the chain is a total order, and
// a read may return any version between the last one acknowledged before its
// AR handshake and the last one whose AW handshake came before its data.
class RefModel {
 public:
  using ImageReader = std::function<Sector(uint64_t sector_addr)>;

  explicit RefModel(ImageReader reader) : reader_(std::move(reader)) {}

  // Host side
  uint64_t host_write(uint64_t sector_addr, const Sector& data, uint64_t mask,
                      int64_t aw_cycle);
  void host_write_done(uint64_t sector_addr, uint64_t version, int64_t b_cycle);
  bool check_read(uint64_t sector_addr, const Sector& data, uint64_t mask,
                  int64_t ar_cycle, int64_t last_cycle, std::string* why);

  // Far side
  bool far_write(uint64_t sector_addr, const Sector& data, uint64_t mask, uint8_t poison_beats,
                 std::string* why);

  // Errors
  void poison(uint64_t sector_addr, uint64_t byte_mask);
  void lose(uint64_t sector_addr, int64_t cycle);
  std::vector<uint64_t> matching(uint64_t sector_addr, const Sector& data, uint64_t mask);
  int64_t version_aw(uint64_t sector_addr, uint64_t index);
  bool far_covers(uint64_t sector_addr, const Sector& image, uint8_t image_poison,
                  int64_t command_cycle, std::string* why);

  // Image
  Sector latest(uint64_t sector_addr);
  bool pending_far(uint64_t sector_addr) const;
  void for_each_sector(
      const std::function<void(uint64_t, const Sector&, uint64_t unknown)>& visit) const;
  size_t sectors() const { return chains_.size(); }
  uint64_t host_writes() const { return host_writes_; }
  uint64_t far_writes() const { return far_writes_; }

  void set_oldest_open_read(int64_t cycle) { oldest_open_read_ = cycle; }
  void reset() { chains_.clear(); }

 private:
  // unknown marks the bytes of poisoned words, whose value is undefined
  struct Version {
    int64_t  aw_cycle;
    int64_t  b_cycle;
    Sector   bytes;
    uint64_t unknown = 0;
  };

  struct Chain {
    uint64_t            base     = 0;
    uint64_t            last_far = 0;
    std::deque<Version> versions;
    uint64_t top() const { return base + versions.size() - 1; }
    const Version& at(uint64_t index) const { return versions[index - base]; }
    Version& at(uint64_t index) { return versions[index - base]; }
  };

  Chain& chain(uint64_t sector_addr);
  void prune(Chain& chain);

  ImageReader                            reader_;
  std::unordered_map<uint64_t, Chain>    chains_;
  int64_t                                oldest_open_read_ = CYCLE_NEVER;
  uint64_t                               host_writes_      = 0;
  uint64_t                               far_writes_       = 0;
};

std::string hex_bytes(const Sector& data, uint64_t mask);
uint8_t beats_of(uint64_t byte_mask);

}  // namespace bdz
