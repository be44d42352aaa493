// =============================================================================
// tag_probe_macro.cpp : tag RAM writes assembled from netlist macros
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb/tag_probe.h"

namespace bdz {
namespace {

constexpr unsigned MACRO_DEPTH = 2048;
constexpr unsigned MACRO_WIDTH = 39;
constexpr unsigned ADDR_BITS   = 32;

int index_after(const std::string& path, const char* name) {
  const size_t found = path.find(name);
  if (found == std::string::npos) return -1;
  return std::atoi(path.c_str() + found + std::string(name).size());
}

// =============================================================================
// Macro array of one tag RAM
// =============================================================================

struct MacroRam {
  unsigned slice;
  unsigned way;
  unsigned banks  = 0;
  unsigned cols   = 0;
  int      handle = -1;

  std::vector<std::array<uint32_t, 4>> words;
  std::vector<uint32_t>                columns_written;
};

struct Macro {
  size_t   ram;
  unsigned bank;
  unsigned col;
};

class MacroTags {
 public:
  // The tag RAMs sit under a slice and a way, and every macro of one is
  // named by its bank and column in the wrapper's generate blocks
  int attach(const std::string& path) {
    const int slice = index_after(path, "g_slice[");
    const int way   = index_after(path, "g_way[");
    const int bank  = index_after(path, "g_bank[");
    const int col   = index_after(path, "g_col[");
    if (slice < 0 || way < 0 || bank < 0 || col < 0 || col >= 4) return -1;
    size_t ram = 0;
    while (ram < rams_.size() &&
           (rams_[ram].slice != unsigned(slice) || rams_[ram].way != unsigned(way)))
      ++ram;
    if (ram == rams_.size()) rams_.push_back(MacroRam{unsigned(slice), unsigned(way)});
    rams_[ram].banks = std::max(rams_[ram].banks, unsigned(bank) + 1);
    rams_[ram].cols  = std::max(rams_[ram].cols, unsigned(col) + 1);
    macros_.push_back(Macro{ram, unsigned(bank), unsigned(col)});
    return static_cast<int>(macros_.size() - 1);
  }

  // A row of a bank is written in all its columns in one cycle, and the
  // entry goes to the probe once the last column is in
  void write(int handle, uint32_t addr, uint32_t low, uint32_t high) {
    if (handle < 0 || size_t(handle) >= macros_.size() || !attach_rams()) return;
    const Macro& macro = macros_[handle];
    MacroRam&    ram   = rams_[macro.ram];
    const uint32_t set = macro.bank * MACRO_DEPTH + addr;
    if (ram.handle < 0 || set >= ram.words.size()) return;

    std::array<uint32_t, 4>& words = ram.words[set];
    for (unsigned bit = 0; bit < MACRO_WIDTH; ++bit) {
      const unsigned at    = macro.col * MACRO_WIDTH + bit;
      const uint32_t value = bit < 32 ? (low >> bit) & 1u : (high >> (bit - 32)) & 1u;
      words[at / 32] = (words[at / 32] & ~(1u << (at % 32))) | (value << (at % 32));
    }
    ram.columns_written[set] |= 1u << macro.col;
    if (ram.columns_written[set] != (1u << ram.cols) - 1) return;
    ram.columns_written[set] = 0;
    TagProbe::active->write(ram.handle, set, words.data());
  }

 private:
  // Entry width follows the tag package: the tag takes the address bits that
  // the set index leaves
  bool attach_rams() {
    if (attached_) return true;
    if (!TagProbe::active) return false;
    attached_ = true;
    for (MacroRam& ram : rams_) {
      const unsigned depth = ram.banks * MACRO_DEPTH;
      const unsigned width = ADDR_BITS - unsigned(__builtin_ctz(depth)) + TagProbe::FIXED_BITS;
      if (width > ram.cols * MACRO_WIDTH || ram.cols * MACRO_WIDTH > 128) continue;
      const std::string name =
          "g_slice[" + std::to_string(ram.slice) + "].g_way[" + std::to_string(ram.way) + "]";
      ram.handle = TagProbe::active->attach(name, int(depth), int(width));
      ram.words.assign(depth, std::array<uint32_t, 4>{});
      ram.columns_written.assign(depth, 0);
    }
    return true;
  }

  std::vector<MacroRam> rams_;
  std::vector<Macro>    macros_;
  bool                  attached_ = false;
};

MacroTags macro_tags;

}  // namespace
}  // namespace bdz

// =============================================================================
// Calls from the bound monitor
// =============================================================================

extern "C" int bdz_macro_probe_attach(const char* path) { return bdz::macro_tags.attach(path); }

extern "C" void bdz_macro_probe_write(int handle, int addr, unsigned low, unsigned high) {
  bdz::macro_tags.write(handle, uint32_t(addr), low, high);
}
