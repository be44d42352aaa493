// =============================================================================
// tag_probe.cpp : tag writes at the update buffer and the RAMs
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

// The effects stage carries the entry without check bits and the tag at its
// widest, which the stored tag must not exceed
TagEntry TagProbe::decode_effect(const uint32_t words[4]) {
  TagEntry entry = decode(words, MAX_TAG);
  entry.check    = 0;
  return entry;
}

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

// =============================================================================
// SECDED of a tag entry
// =============================================================================

namespace {

constexpr unsigned CHECK_BITS = 8;

// Data bit i is the i-th 8-bit vector of odd weight three or more, in order
// of weight and then value. Check bit j is the unit vector j.
struct DataColumns {
  std::vector<uint8_t> column;

  DataColumns() {
    for (unsigned weight = 3; weight <= CHECK_BITS; weight += 2)
      for (unsigned value = 0; value < (1u << CHECK_BITS); ++value)
        if (unsigned(__builtin_popcount(value)) == weight) column.push_back(uint8_t(value));
  }
};

uint8_t data_column(unsigned index) {
  static const DataColumns columns;
  return index < columns.column.size() ? columns.column[index] : 0;
}

// dirty, present, valid and tag from bit 0 up, as stored
bool data_bit(const TagEntry& entry, unsigned bit) {
  if (bit < 32) return (entry.dirty >> bit) & 1;
  if (bit < 64) return (entry.present >> (bit - 32)) & 1;
  if (bit == 64) return entry.valid;
  return (entry.tag >> (bit - 65)) & 1;
}

void flip_data_bit(TagEntry& entry, unsigned bit) {
  if (bit < 32)
    entry.dirty ^= 1u << bit;
  else if (bit < 64)
    entry.present ^= 1u << (bit - 32);
  else if (bit == 64)
    entry.valid = !entry.valid;
  else
    entry.tag ^= 1u << (bit - 65);
}

}  // namespace

uint8_t TagProbe::check_bits(const TagEntry& entry, unsigned tag_bits) {
  uint8_t check = 0;
  for (unsigned bit = 0; bit < 65 + tag_bits; ++bit)
    if (data_bit(entry, bit)) check ^= data_column(bit);
  return check;
}

// A single-bit error, in a data or a check bit, is corrected in place. Any
// other nonzero syndrome is uncorrectable and leaves the entry as stored.
TagCheck TagProbe::correct(TagEntry& entry, unsigned tag_bits) {
  const uint8_t syndrome = check_bits(entry, tag_bits) ^ entry.check;
  if (syndrome == 0) return TagCheck::CLEAN;
  if (__builtin_popcount(syndrome) == 1) {
    entry.check ^= syndrome;
    return TagCheck::CORRECTED;
  }
  for (unsigned bit = 0; bit < 65 + tag_bits; ++bit) {
    if (data_column(bit) != syndrome) continue;
    flip_data_bit(entry, bit);
    return TagCheck::CORRECTED;
  }
  return TagCheck::UNCORRECTABLE;
}

// =============================================================================
// RAM writes
// =============================================================================

void TagProbe::write(int handle, uint32_t addr, const uint32_t words[4]) {
  if (handle < 0 || size_t(handle) >= rams_.size()) return;
  Ram& ram = rams_[handle];
  if (addr >= ram.entries.size()) return;
  ram.entries[addr] = decode(words, ram.tag_bits);
  pending_.push_back(TagWrite{ram.slice, ram.way, addr, ram.entries[addr]});
}

// =============================================================================
// Effects-stage writes
// =============================================================================

int TagProbe::attach_effects(const std::string& path) {
  const int slice = index_after(path, "g_slice[");
  if (slice < 0 || slice >= int(SLICES)) return -1;
  effect_slices_ |= 1u << slice;
  return slice;
}

void TagProbe::effect(int handle, uint32_t set, unsigned way, const uint32_t words[4], bool init,
                      bool maint) {
  if (handle < 0 || handle >= int(SLICES) || way >= WAYS) return;
  TagWrite write{unsigned(handle), way, set, decode_effect(words)};
  write.init  = init;
  write.maint = maint;
  effects_.push_back(write);
}

std::vector<TagWrite> TagProbe::take_effects() {
  std::vector<TagWrite> writes;
  writes.swap(effects_);
  return writes;
}

// =============================================================================
// Maintenance park
// =============================================================================

int TagProbe::attach_park(const std::string& path) {
  const int slice = index_after(path, "g_slice[");
  if (slice < 0 || slice >= int(SLICES)) return -1;
  park_slices_ |= 1u << slice;
  return slice;
}

void TagProbe::park(int handle, bool parked, bool cancelled, bool passed, bool credit) {
  if (handle < 0 || handle >= int(SLICES)) return;
  ParkCounts& counts = park_[handle];
  counts.parked += parked;
  counts.cancelled += cancelled;
  counts.passed += passed;
  counts.credits += credit;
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
  effects_.clear();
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

extern "C" int bdz_probe_attach_effects(const char* path) {
  return bdz::TagProbe::active ? bdz::TagProbe::active->attach_effects(path) : -1;
}

extern "C" void bdz_probe_effect(int handle, int set, int way, unsigned word0, unsigned word1,
                                 unsigned word2, unsigned word3, int init, int maint) {
  if (!bdz::TagProbe::active) return;
  const uint32_t words[4] = {word0, word1, word2, word3};
  bdz::TagProbe::active->effect(handle, uint32_t(set), unsigned(way), words, init != 0,
                                maint != 0);
}

extern "C" int bdz_probe_attach_park(const char* path) {
  return bdz::TagProbe::active ? bdz::TagProbe::active->attach_park(path) : -1;
}

extern "C" void bdz_probe_park(int handle, int parked, int cancelled, int passed, int credit) {
  if (bdz::TagProbe::active)
    bdz::TagProbe::active->park(handle, parked != 0, cancelled != 0, passed != 0, credit != 0);
}

extern "C" void bdz_probe_row_port(int width) {
  if (bdz::TagProbe::active) bdz::TagProbe::active->row_port(unsigned(width));
}
