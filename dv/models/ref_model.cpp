// =============================================================================
// ref_model.cpp : transaction-level model of the cached memory image
// =============================================================================

#include "models/ref_model.h"

#include <cstdio>
#include <sstream>

namespace bdz {

std::string hex_bytes(const Sector& data, uint64_t mask) {
  std::string text;
  char byte[4];
  for (int index = 63; index >= 0; --index) {
    if ((mask >> index) & 1) {
      std::snprintf(byte, sizeof byte, "%02x", data[index]);
      text += byte;
    } else {
      text += "..";
    }
    if (index % 8 == 0 && index != 0) text += '_';
  }
  return text;
}

uint8_t beats_of(uint64_t byte_mask) {
  return uint8_t(((byte_mask & 0xFFFFFFFFull) != 0) | (((byte_mask >> 32) != 0) << 1));
}

namespace {

// Bytes of the 64-bit words that a mask covers whole
uint64_t whole_words(uint64_t mask) {
  uint64_t words = 0;
  for (unsigned word = 0; word < 8; ++word)
    if (((mask >> (8 * word)) & 0xFF) == 0xFF) words |= 0xFFull << (8 * word);
  return words;
}

bool same_bytes(const Sector& left, const Sector& right, uint64_t mask) {
  for (unsigned index = 0; index < 64; ++index)
    if (((mask >> index) & 1) && left[index] != right[index]) return false;
  return true;
}

}  // namespace

// =============================================================================
// Chains
// =============================================================================

RefModel::Chain& RefModel::chain(uint64_t sector_addr) {
  auto found = chains_.find(sector_addr);
  if (found != chains_.end()) return found->second;
  Chain& fresh = chains_[sector_addr];
  fresh.versions.push_back(Version{std::numeric_limits<int64_t>::min(),
                                   std::numeric_limits<int64_t>::min(),
                                   reader_(sector_addr)});
  return fresh;
}

// A version can go once every open and future read starts after the next
// version was acknowledged, and far memory already holds a later one.
void RefModel::prune(Chain& chain) {
  while (chain.versions.size() > 1) {
    const Version& next = chain.versions[1];
    if (next.b_cycle >= oldest_open_read_ || chain.base + 1 > chain.last_far) break;
    chain.versions.pop_front();
    ++chain.base;
  }
}

// =============================================================================
// Host side
// =============================================================================

uint64_t RefModel::host_write(uint64_t sector_addr, const Sector& data, uint64_t mask,
                              int64_t aw_cycle) {
  Chain& line = chain(sector_addr);
  prune(line);
  Version next{aw_cycle, CYCLE_NEVER, line.versions.back().bytes,
               line.versions.back().unknown & ~whole_words(mask)};
  for (unsigned index = 0; index < 64; ++index)
    if ((mask >> index) & 1) next.bytes[index] = data[index];
  line.versions.push_back(next);
  ++host_writes_;
  return line.top();
}

void RefModel::host_write_done(uint64_t sector_addr, uint64_t version, int64_t b_cycle) {
  Chain& line = chain(sector_addr);
  if (version >= line.base && version <= line.top()) line.at(version).b_cycle = b_cycle;
}

bool RefModel::check_read(uint64_t sector_addr, const Sector& data, uint64_t mask,
                          int64_t ar_cycle, int64_t last_cycle, std::string* why) {
  Chain& line = chain(sector_addr);

  // oldest version the read may see: the last one acknowledged before AR
  uint64_t oldest = line.base;
  for (uint64_t index = line.top(); index > line.base; --index) {
    if (line.at(index).b_cycle < ar_cycle) {
      oldest = index;
      break;
    }
  }

  // newest version: the last one whose AW came before the data
  uint64_t newest = oldest;
  for (uint64_t index = line.top(); index > oldest; --index) {
    if (line.at(index).aw_cycle < last_cycle) {
      newest = index;
      break;
    }
  }

  // a version holding a poisoned word can only be returned with an error
  for (uint64_t index = oldest; index <= newest; ++index)
    if ((line.at(index).unknown & mask) == 0 && same_bytes(line.at(index).bytes, data, mask))
      return true;

  if (why) {
    std::ostringstream text;
    text << "sector 0x" << std::hex << sector_addr << std::dec << " versions " << oldest
         << ".." << newest << " of " << line.top() << "\n    read     "
         << hex_bytes(data, mask);
    for (uint64_t index = oldest; index <= newest && index < oldest + 4; ++index)
      text << "\n    allowed  " << hex_bytes(line.at(index).bytes, mask);
    *why = text.str();
  }
  return false;
}

// =============================================================================
// Far side
// =============================================================================

// A far write must carry a version newer than the last one written, so a clean
// sector or a second write-back of the same data has no match.
bool RefModel::far_write(uint64_t sector_addr, const Sector& data, uint64_t mask,
                         uint8_t poison_beats, std::string* why) {
  Chain& line = chain(sector_addr);
  ++far_writes_;
  for (uint64_t index = std::max(line.last_far + 1, line.base); index <= line.top(); ++index) {
    const Version& version = line.at(index);
    if (poison_beats != beats_of(version.unknown & mask)) continue;
    if (same_bytes(version.bytes, data, mask & ~version.unknown)) {
      line.last_far = index;
      return true;
    }
  }
  if (why) {
    std::ostringstream text;
    text << "sector 0x" << std::hex << sector_addr << std::dec;
    if (line.top() <= line.last_far) {
      text << " written to far memory with no host write since version " << line.last_far;
    } else {
      text << " carries none of versions " << line.last_far + 1 << ".." << line.top();
    }
    text << ", poison on beats 0x" << unsigned(poison_beats) << "\n    written  "
         << hex_bytes(data, mask) << "\n    latest   "
         << hex_bytes(line.versions.back().bytes, mask & ~line.versions.back().unknown);
    *why = text.str();
  }
  return false;
}

// =============================================================================
// Errors
// =============================================================================

// The newest version was written to DRAM with these words corrupted
void RefModel::poison(uint64_t sector_addr, uint64_t byte_mask) {
  chain(sector_addr).versions.back().unknown |= byte_mask;
}

// Dirty data dropped without write-back: the sector reverts to what far
// memory holds, which becomes the newest version
void RefModel::lose(uint64_t sector_addr, int64_t cycle) {
  Chain& line = chain(sector_addr);
  const Version& far = line.at(line.last_far);
  line.versions.push_back(Version{cycle, cycle, far.bytes, far.unknown});
  line.last_far = line.top();
}

std::vector<uint64_t> RefModel::matching(uint64_t sector_addr, const Sector& data,
                                         uint64_t mask) {
  Chain& line = chain(sector_addr);
  std::vector<uint64_t> found;
  for (uint64_t index = line.base; index <= line.top(); ++index)
    if ((line.at(index).unknown & mask) == 0 && same_bytes(line.at(index).bytes, data, mask))
      found.push_back(index);
  return found;
}

int64_t RefModel::version_aw(uint64_t sector_addr, uint64_t index) {
  Chain& line = chain(sector_addr);
  return index >= line.base && index <= line.top() ? line.at(index).aw_cycle : CYCLE_NEVER;
}

// Far memory holds the newest version acknowledged before the command, or a
// later one
bool RefModel::far_covers(uint64_t sector_addr, const Sector& image, uint8_t image_poison,
                          int64_t command_cycle, std::string* why) {
  Chain& line = chain(sector_addr);
  uint64_t need = line.base;
  for (uint64_t index = line.top(); index > line.base; --index) {
    if (line.at(index).b_cycle < command_cycle) {
      need = index;
      break;
    }
  }
  for (uint64_t index = need; index <= line.top(); ++index) {
    const Version& version = line.at(index);
    if (same_bytes(version.bytes, image, ~version.unknown) &&
        (beats_of(version.unknown) & ~image_poison) == 0)
      return true;
  }
  if (why) {
    std::ostringstream text;
    text << "sector 0x" << std::hex << sector_addr << std::dec << " needs version " << need
         << " or later of " << line.top() << "\n    far      " << hex_bytes(image, ~0ull)
         << "\n    needed   " << hex_bytes(line.at(need).bytes, ~line.at(need).unknown);
    *why = text.str();
  }
  return false;
}

// =============================================================================
// Image
// =============================================================================

Sector RefModel::latest(uint64_t sector_addr) { return chain(sector_addr).versions.back().bytes; }

bool RefModel::pending_far(uint64_t sector_addr) const {
  auto found = chains_.find(sector_addr);
  return found != chains_.end() && found->second.top() > found->second.last_far;
}

void RefModel::for_each_sector(
    const std::function<void(uint64_t, const Sector&, uint64_t)>& visit) const {
  for (const auto& [address, line] : chains_)
    visit(address, line.versions.back().bytes, line.versions.back().unknown);
}

}  // namespace bdz
