// =============================================================================
// tag_probe.h : tag writes at the update buffer and the RAMs
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace bdz {

// =============================================================================
// Tag entry
// =============================================================================

// Entry layout of the tag package: check bits above tag, valid, present and
// dirty, with the tag as wide as the set count leaves it
struct TagEntry {
  bool     written = false;
  uint32_t tag     = 0;
  bool     valid   = false;
  uint32_t present = 0;
  uint32_t dirty   = 0;
  uint8_t  check   = 0;
};

// Outcome of the SECDED check of a stored entry
enum class TagCheck { CLEAN, CORRECTED, UNCORRECTABLE };

// A write from the effects stage (S3) into the update buffer, or a drain of
// the buffer into a way RAM. Only effects-stage writes carry init and maint.
struct TagWrite {
  unsigned slice;
  unsigned way;
  uint32_t set;
  TagEntry entry;
  bool     init  = false;
  bool     maint = false;
};

// Maintenance park events and eviction credits returned in one slice. A
// cancel counts a parked lookup that was issued again and parked once more.
struct ParkCounts {
  uint64_t parked    = 0;
  uint64_t cancelled = 0;
  uint64_t passed    = 0;
  uint64_t credits   = 0;
};

// =============================================================================
// Probe
// =============================================================================

class TagProbe {
 public:
  static constexpr int      FIXED_BITS = 1 + 32 + 32 + 8;
  static constexpr unsigned MAX_TAG    = 27;
  static constexpr unsigned SLICES      = 2;
  static constexpr unsigned WAYS        = 4;

  static TagProbe* active;

  int attach(const std::string& path, int depth, int width);
  void write(int handle, uint32_t addr, const uint32_t words[4]);

  // Effects-stage writes, one monitor per slice
  int attach_effects(const std::string& path);
  void effect(int handle, uint32_t set, unsigned way, const uint32_t words[4], bool init,
              bool maint);
  std::vector<TagWrite> take_effects();
  bool effects_complete() const { return effect_slices_ == (1u << SLICES) - 1; }

  std::vector<TagWrite> take();
  const TagEntry& entry(unsigned slice, unsigned way, uint32_t set) const;
  unsigned attached() const { return static_cast<unsigned>(rams_.size()); }
  uint32_t depth() const { return rams_.empty() ? 0 : rams_[0].entries.size(); }
  bool complete() const;
  void forget();

  // Maintenance park of each slice
  int attach_park(const std::string& path);
  void park(int handle, bool parked, bool cancelled, bool passed, bool credit);
  const ParkCounts& park_counts(unsigned slice) const { return park_[slice % SLICES]; }
  bool park_complete() const { return park_slices_ == (1u << SLICES) - 1; }

  // Width of o_dram_row, all channels
  void     row_port(unsigned width) { row_port_bits_ = width; }
  unsigned row_port_bits() const { return row_port_bits_; }

  static TagEntry decode(const uint32_t words[4], unsigned tag_bits);
  static TagEntry decode_effect(const uint32_t words[4]);
  static uint8_t check_bits(const TagEntry& entry, unsigned tag_bits);
  static TagCheck correct(TagEntry& entry, unsigned tag_bits);
  unsigned tag_bits() const { return rams_.empty() ? 0 : rams_[0].tag_bits; }

 private:
  struct Ram {
    unsigned              slice;
    unsigned              way;
    unsigned              tag_bits;
    std::vector<TagEntry> entries;
  };

  std::vector<Ram>      rams_;
  std::vector<TagWrite> pending_;
  std::vector<TagWrite> effects_;
  unsigned              effect_slices_ = 0;
  ParkCounts            park_[SLICES];
  unsigned              park_slices_   = 0;
  unsigned              row_port_bits_ = 0;
  TagEntry              unknown_;
};

}  // namespace bdz
