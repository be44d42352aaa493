// =============================================================================
// ref_model.h : transaction-level model of the cached memory image
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

namespace bdz {

using Sector = std::array<uint8_t, 64>;

constexpr int64_t CYCLE_NEVER = std::numeric_limits<int64_t>::max();

// =============================================================================
// Superblock state
// =============================================================================

// Present and dirty sectors of one superblock. A bit in maybe_present or
// maybe_dirty is allowed but not required, because a request that met the
// superblock while its residency changed may have hit, missed or gone around.
struct SuperblockState {
  bool     resident        = false;
  unsigned slice           = 0;
  uint32_t set             = 0;
  unsigned way             = 0;
  int64_t  since           = 0;
  uint32_t present         = 0;
  uint32_t dirty           = 0;
  uint32_t maybe_present   = 0;
  uint32_t maybe_dirty     = 0;
  uint32_t writeback       = 0;
  uint32_t maybe_writeback = 0;
  int64_t  left            = 0;
  uint32_t far_open        = 0;
  uint32_t claimed         = 0;
  uint32_t settled         = 0;  // present bits taken from the tag alone
  std::array<int64_t, 32>  claimed_at{};
  std::array<uint16_t, 32> far_reads{};
  std::array<int64_t, 32>  present_since{};
  std::array<int64_t, 32>  far_fail{};
  std::array<int64_t, 32>  last_event{};
  std::array<int64_t, 32>  written_back{};
};

// A host burst's view of one superblock, for the far-read rules
struct SuperblockRequest {
  uint64_t key;
  bool     write;
  uint32_t sectors;
  int64_t  addr_cycle;
  int64_t  done_cycle;
};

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
  bool may_be_poisoned(uint64_t sector_addr, unsigned word, int64_t cycle) const;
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
  void reset() {
    chains_.clear();
    superblocks_.clear();
    requests_.clear();
  }

  // Residency: allocation and departure come from the tag probe, the rest
  // from the host and far ports. Each returns false with a reason on a rule
  // broken.
  bool allocate(uint64_t sb, unsigned slice, uint32_t set, unsigned way, int64_t cycle,
                std::string* why);
  void depart(uint64_t sb, int64_t cycle, bool dropped);
  void request_open(uint64_t key, uint64_t sb, uint32_t sectors, bool write, int64_t cycle);
  void request_done(uint64_t key, uint64_t sb, uint32_t sectors, bool write, bool okay,
                    int64_t addr_cycle, int64_t cycle, const uint64_t* versions = nullptr);
  int applied_before_writeback(uint64_t sector_addr, uint64_t version) const;
  bool far_read_issued(uint64_t sector_addr, int64_t cycle, std::string* why);
  void far_read_done(uint64_t sector_addr, bool okay, int64_t ar_cycle, int64_t cycle);
  bool far_write_sector(uint64_t sector_addr, int64_t cycle, std::string* why);
  bool owed_writebacks(uint64_t sb, std::string* why) const;
  uint32_t quiet_sectors(uint64_t sb, int64_t cycle);
  void claim_present(uint64_t sb, uint32_t sectors, int64_t cycle);
  std::vector<std::pair<uint64_t, uint32_t>> stale_claims(int64_t before);
  void withdraw_claims(uint64_t sb, uint32_t sectors);
  uint32_t settle(uint64_t sb, uint32_t present, uint32_t dirty, int64_t cycle,
                  uint32_t cleaned = 0);
  uint32_t withdraw_settled(uint64_t sb, uint32_t present);
  const SuperblockState* superblock(uint64_t sb) const;
  const std::map<uint64_t, SuperblockState>& superblocks() const { return superblocks_; }
  uint64_t last_far_aw(uint64_t sector_addr);

  uint64_t writebacks() const { return writebacks_; }
  uint64_t clean_writebacks() const { return clean_writebacks_; }
  uint64_t write_arounds() const { return write_arounds_; }
  uint64_t installs() const { return installs_; }
  uint64_t rewritten_after_clean() const { return rewritten_after_clean_; }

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

  static constexpr int64_t PREFETCH_SLACK = 4096;

  SuperblockState& state(uint64_t sb);
  std::vector<SuperblockRequest>& requests(uint64_t sb, int64_t now);
  uint32_t open_sectors(uint64_t sb, bool writes, int64_t before, int64_t now);

  ImageReader                            reader_;
  std::unordered_map<uint64_t, Chain>    chains_;
  std::map<uint64_t, SuperblockState>    superblocks_;
  std::unordered_map<uint64_t, std::vector<SuperblockRequest>> requests_;
  uint64_t                               writebacks_       = 0;
  uint64_t                               clean_writebacks_ = 0;
  uint64_t                               write_arounds_    = 0;
  uint64_t                               installs_         = 0;
  uint64_t                               rewritten_after_clean_ = 0;
  int64_t                                oldest_open_read_ = CYCLE_NEVER;
  uint64_t                               host_writes_      = 0;
  uint64_t                               far_writes_       = 0;
};

std::string hex_bytes(const Sector& data, uint64_t mask);
uint8_t beats_of(uint64_t byte_mask);

}  // namespace bdz
