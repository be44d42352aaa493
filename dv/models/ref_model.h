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

// Present and dirty sectors of one superblock as the effects stage of the tag
// pipeline writes them, in lookup order. The ports check them: a claimed
// sector was marked present with no fill seen yet, and an installed one had
// its fill or a host write complete.
struct SuperblockState {
  bool     resident  = false;
  unsigned slice     = 0;
  uint32_t set       = 0;
  unsigned way       = 0;
  int64_t  since     = 0;
  int64_t  left      = 0;
  int64_t  released  = 0;  // last write-back or far read since it left
  uint32_t present   = 0;
  uint32_t dirty     = 0;
  uint32_t installed = 0;
  uint32_t claimed   = 0;
  uint32_t far_open  = 0;
  std::array<uint8_t, 32>  owed{};
  std::array<int64_t, 32>  claimed_at{};
  std::array<int64_t, 32>  present_since{};
  std::array<int64_t, 32>  cleaned_at{};
  std::array<int64_t, 32>  written_back{};
  std::array<int64_t, 32>  far_fail{};
  std::array<uint64_t, 32> clean_version{};
  std::array<uint16_t, 32> far_reads{};
  std::array<uint16_t, 32> fill_reads{};

  uint32_t owed_mask() const;
};

// Cases that the testbench cannot decide from the ports and the tag writes,
// and lets pass. Each use is counted.
enum class Exemption : unsigned {
  LATE_REQUEST,
  WAYS_CHANGED,
  POISON_UNPLACED,
  UE_OWNER,
  COUNT
};

const char* exemption_name(Exemption kind);

// A host burst's view of one superblock, for the far-read rules
struct SuperblockRequest {
  uint64_t key;
  bool     write;
  uint32_t sectors;
  uint32_t partial;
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

  // Residency: allocations, departures and sector bits come from the
  // effects-stage tag writes, and the host and far ports check them. Each
  // returns false with a reason on a rule broken.
  bool allocate(uint64_t sb, unsigned slice, uint32_t set, unsigned way, int64_t cycle,
                std::string* why);
  void depart(uint64_t sb, int64_t cycle, bool dropped);
  bool tag_update(uint64_t sb, uint32_t present, uint32_t dirty, bool maint, int64_t cycle,
                  std::string* why);
  void request_open(uint64_t key, uint64_t sb, uint32_t sectors, bool write, int64_t cycle,
                    uint32_t partial = 0);
  bool request_done(uint64_t key, uint64_t sb, uint32_t sectors, bool write, bool okay,
                    int64_t addr_cycle, int64_t cycle, const uint64_t* versions,
                    std::string* why);
  int applied_before_writeback(uint64_t sector_addr, uint64_t version) const;
  bool far_read_issued(uint64_t sector_addr, int64_t cycle, std::string* why);
  void far_read_done(uint64_t sector_addr, bool okay, int64_t ar_cycle, int64_t cycle);
  bool far_write_sector(uint64_t sector_addr, int64_t cycle, std::string* why);
  bool owed_writebacks(uint64_t sb, std::string* why) const;
  std::vector<std::pair<uint64_t, uint32_t>> stale_claims(int64_t before);
  void withdraw_claims(uint64_t sb, uint32_t sectors);
  const SuperblockState* superblock(uint64_t sb) const;
  const std::map<uint64_t, SuperblockState>& superblocks() const { return superblocks_; }
  uint64_t last_far_aw(uint64_t sector_addr);

  uint64_t writebacks() const { return writebacks_; }
  uint64_t clean_writebacks() const { return clean_writebacks_; }
  uint64_t write_arounds() const { return write_arounds_; }
  uint64_t installs() const { return installs_; }

  // Exemptions used since construction, kept across resets
  void excuse(Exemption kind) { ++excused_[unsigned(kind)]; }
  uint64_t excused(Exemption kind) const { return excused_[unsigned(kind)]; }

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
  bool carried(uint64_t sb, unsigned sector, uint64_t version, std::string* why);
  static void install(SuperblockState& sbs, unsigned sector);
  uint32_t open_sectors(uint64_t sb, bool writes, int64_t before, int64_t now,
                        bool partial = false);

  ImageReader                            reader_;
  std::unordered_map<uint64_t, Chain>    chains_;
  std::map<uint64_t, SuperblockState>    superblocks_;
  std::unordered_map<uint64_t, std::vector<SuperblockRequest>> requests_;
  uint64_t                               writebacks_       = 0;
  uint64_t                               clean_writebacks_ = 0;
  uint64_t                               write_arounds_    = 0;
  uint64_t                               installs_         = 0;
  std::array<uint64_t, unsigned(Exemption::COUNT)> excused_{};
  int64_t                                oldest_open_read_ = CYCLE_NEVER;
  uint64_t                               host_writes_      = 0;
  uint64_t                               far_writes_       = 0;
};

std::string hex_bytes(const Sector& data, uint64_t mask);
uint8_t beats_of(uint64_t byte_mask);

}  // namespace bdz
