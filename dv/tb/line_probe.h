// =============================================================================
// line_probe.h : tag-cache line state of each slice
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>

namespace bdz {

struct LineState {
  bool valid = false;
  bool dirty = false;
  bool next  = false;
};

// Mirror of the line state writes. Lines start invalid after reset, so only
// lines written since then are held.
class LineProbe {
 public:
  static constexpr unsigned SLICES = 2;

  static LineProbe* active;

  int attach(const std::string& path);
  void write(int handle, uint32_t line, const LineState& state);
  LineState state(unsigned slice, uint32_t line) const;
  bool complete() const { return slices_ == (1u << SLICES) - 1; }
  uint64_t writes() const { return writes_; }
  void forget();

 private:
  std::unordered_map<uint32_t, LineState> lines_[SLICES];
  unsigned                                slices_ = 0;
  uint64_t                                writes_ = 0;
};

}  // namespace bdz
