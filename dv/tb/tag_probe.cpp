// =============================================================================
// tag_probe.cpp : tag RAM contents seen through the RAM write ports
// =============================================================================

#include "tb/tag_probe.h"

#include <cstdlib>

namespace bdz {

TagProbe* TagProbe::active = nullptr;

namespace {

// index of the generate block named in the instance path, or -1
int index_after(const std::string& path, const char* name) {
  const size_t found = path.find(name);
  if (found == std::string::npos) return -1;
  return std::atoi(path.c_str() + found + std::string(name).size());
}

}  // namespace

// The tag RAMs are the wrappers of the entry width under a slice and a way
int TagProbe::attach(const std::string& path, int depth, int width) {
  const int slice    = index_after(path, "g_slice[");
  const int way      = index_after(path, "g_way[");
  const int tag_bits = width - FIXED_BITS;
  if (tag_bits < 1 || tag_bits > int(MAX_TAG) || slice < 0 || way < 0 || slice >= int(SLICES) ||
      way >= int(WAYS))
    return -1;
  rams_.push_back(
      Ram{unsigned(slice), unsigned(way), unsigned(tag_bits), std::vector<TagEntry>(depth)});
  return static_cast<int>(rams_.size() - 1);
}

namespace {

uint32_t bits_at(const uint32_t words[4], unsigned low, unsigned count) {
  uint32_t value = 0;
  for (unsigned i = 0; i < count; ++i) {
    const unsigned bit = low + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

}  // namespace

TagEntry TagProbe::decode(const uint32_t words[4], unsigned tag_bits) {
  TagEntry entry;
  entry.written = true;
  entry.dirty   = words[0];
  entry.present = words[1];
  entry.valid   = words[2] & 1;
  entry.tag     = bits_at(words, 65, tag_bits);
  entry.check   = uint8_t(bits_at(words, 65 + tag_bits, 8));
  return entry;
}

void TagProbe::write(int handle, uint32_t addr, const uint32_t words[4]) {
  if (handle < 0 || size_t(handle) >= rams_.size()) return;
  Ram& ram = rams_[handle];
  if (addr >= ram.entries.size()) return;
  ram.entries[addr] = decode(words, ram.tag_bits);
  pending_.push_back(TagWrite{ram.slice, ram.way, addr, ram.entries[addr]});
}

std::vector<TagWrite> TagProbe::take() {
  std::vector<TagWrite> writes;
  writes.swap(pending_);
  return writes;
}

const TagEntry& TagProbe::entry(unsigned slice, unsigned way, uint32_t set) const {
  for (const Ram& ram : rams_)
    if (ram.slice == slice && ram.way == way && set < ram.entries.size()) return ram.entries[set];
  return unknown_;
}

// one RAM per slice and way, all of one depth
bool TagProbe::complete() const {
  if (rams_.size() != SLICES * WAYS) return false;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (unsigned way = 0; way < WAYS; ++way) {
      unsigned found = 0;
      for (const Ram& ram : rams_)
        found += ram.slice == slice && ram.way == way && ram.entries.size() == depth();
      if (found != 1) return false;
    }
  return true;
}

void TagProbe::forget() {
  for (Ram& ram : rams_)
    for (TagEntry& entry : ram.entries) entry = TagEntry();
  pending_.clear();
}

}  // namespace bdz

// =============================================================================
// Calls from the bound monitor
// =============================================================================

extern "C" int bdz_probe_attach(const char* path, int depth, int width) {
  return bdz::TagProbe::active ? bdz::TagProbe::active->attach(path, depth, width) : -1;
}

extern "C" void bdz_probe_write(int handle, int addr, unsigned word0, unsigned word1,
                                unsigned word2, unsigned word3) {
  if (!bdz::TagProbe::active) return;
  const uint32_t words[4] = {word0, word1, word2, word3};
  bdz::TagProbe::active->write(handle, uint32_t(addr), words);
}
