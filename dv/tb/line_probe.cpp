// =============================================================================
// line_probe.cpp : tag-cache line state of each slice
// =============================================================================

#include "tb/line_probe.h"

#include <cstdlib>

namespace bdz {

LineProbe* LineProbe::active = nullptr;

int LineProbe::attach(const std::string& path) {
  const char*  name  = "g_slice[";
  const size_t found = path.find(name);
  if (found == std::string::npos) return -1;
  const int slice = std::atoi(path.c_str() + found + std::string(name).size());
  if (slice < 0 || slice >= int(SLICES)) return -1;
  slices_ |= 1u << slice;
  return slice;
}

void LineProbe::write(int handle, uint32_t line, const LineState& state) {
  if (handle < 0 || handle >= int(SLICES)) return;
  lines_[handle][line] = state;
  ++writes_;
}

LineState LineProbe::state(unsigned slice, uint32_t line) const {
  if (slice >= SLICES) return LineState();
  auto found = lines_[slice].find(line);
  return found == lines_[slice].end() ? LineState() : found->second;
}

void LineProbe::forget() {
  for (auto& lines : lines_) lines.clear();
}

}  // namespace bdz

// =============================================================================
// Calls from the bound monitor
// =============================================================================

extern "C" int bdz_line_probe_attach(const char* path) {
  return bdz::LineProbe::active ? bdz::LineProbe::active->attach(path) : -1;
}

extern "C" void bdz_line_probe_write(int handle, int line, int valid, int dirty, int next) {
  if (!bdz::LineProbe::active) return;
  bdz::LineProbe::active->write(handle, uint32_t(line),
                                bdz::LineState{valid != 0, dirty != 0, next != 0});
}
