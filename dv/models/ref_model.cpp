// =============================================================================
// ref_model.cpp : transaction-level model of the cached memory image
// =============================================================================

#include "models/ref_model.h"

#include "models/placement.h"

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

// A word may be written to DRAM poisoned only if a version of its sector
// that can still be in flight, one whose AW came before now, holds it
// poisoned. A write that covers the word whole clears it (E5).
bool RefModel::may_be_poisoned(uint64_t sector_addr, unsigned word, int64_t cycle) const {
  auto found = chains_.find(sector_addr);
  if (found == chains_.end()) return false;
  const Chain& line = found->second;
  for (uint64_t index = line.base; index <= line.top(); ++index) {
    const Version& version = line.at(index);
    if (version.aw_cycle < cycle && ((version.unknown >> (8 * word)) & 0xFF)) return true;
  }
  return false;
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

// =============================================================================
// Residency
// =============================================================================

namespace {

constexpr int64_t QUIET_CYCLES = 64;

const char* sector_list(uint32_t mask, char* text, size_t size) {
  size_t used = 0;
  text[0] = 0;
  for (unsigned sector = 0; sector < 32 && used + 4 < size; ++sector)
    if ((mask >> sector) & 1)
      used += std::snprintf(text + used, size - used, used ? " %u" : "%u", sector);
  return text;
}

}  // namespace

SuperblockState& RefModel::state(uint64_t sb) {
  auto found = superblocks_.find(sb);
  if (found != superblocks_.end()) return found->second;
  SuperblockState& fresh = superblocks_[sb];
  fresh.far_fail.fill(std::numeric_limits<int64_t>::min());
  fresh.last_event.fill(std::numeric_limits<int64_t>::min() / 2);
  return fresh;
}

const SuperblockState* RefModel::superblock(uint64_t sb) const {
  auto found = superblocks_.find(sb);
  return found == superblocks_.end() ? nullptr : &found->second;
}

// Requests done more than PREFETCH_SLACK cycles ago can no longer explain a
// far read
std::vector<SuperblockRequest>& RefModel::requests(uint64_t sb, int64_t now) {
  std::vector<SuperblockRequest>& list = requests_[sb];
  size_t kept = 0;
  for (size_t index = 0; index < list.size(); ++index)
    if (list[index].done_cycle == CYCLE_NEVER || list[index].done_cycle + PREFETCH_SLACK >= now)
      list[kept++] = list[index];
  list.resize(kept);
  return list;
}

// Sectors of open requests of one kind whose address handshake came before
// the given cycle
uint32_t RefModel::open_sectors(uint64_t sb, bool writes, int64_t before, int64_t now) {
  uint32_t sectors = 0;
  for (const SuperblockRequest& request : requests(sb, now))
    if (request.write == writes && request.done_cycle == CYCLE_NEVER && request.addr_cycle < before)
      sectors |= request.sectors;
  return sectors;
}

bool RefModel::allocate(uint64_t sb, unsigned slice, uint32_t set, unsigned way, int64_t cycle,
                        std::string* why) {
  SuperblockState& sbs = state(sb);
  char list[128];
  bool good = true;
  std::ostringstream text;
  if (sbs.resident) {
    text << "superblock 0x" << std::hex << sb << std::dec << " allocated in slice " << slice
         << " set " << set << " way " << way << " while it holds slice " << sbs.slice << " set "
         << sbs.set << " way " << sbs.way;
    good = false;
  } else if (sbs.writeback) {
    text << "superblock 0x" << std::hex << sb << std::dec << " allocated again with dirty sectors "
         << sector_list(sbs.writeback, list, sizeof list) << " of its eviction at cycle "
         << sbs.left << " not yet written back";
    good = false;
  }
  if (!good && why) *why = text.str();

  sbs.resident        = true;
  sbs.slice           = slice;
  sbs.set             = set;
  sbs.way             = way;
  sbs.since           = cycle;
  sbs.present         = 0;
  sbs.dirty           = 0;
  sbs.writeback       = 0;
  sbs.maybe_writeback = 0;
  sbs.settled         = 0;

  // Requests in flight, or done so recently that their tag update may still
  // be on its way, may have made the allocation or may wait on it
  uint32_t writing = 0, recent = sbs.far_open;
  for (const SuperblockRequest& request : requests(sb, cycle)) {
    const bool live = request.done_cycle == CYCLE_NEVER || request.done_cycle + QUIET_CYCLES > cycle;
    if (live && request.write) writing |= request.sectors;
  }
  for (unsigned sector = 0; sector < 32; ++sector)
    if (sbs.last_event[sector] + QUIET_CYCLES > cycle) recent |= 1u << sector;
  sbs.maybe_present = writing | recent;
  sbs.maybe_dirty   = writing;
  return good;
}

// A dirty sector with a request or far event in the last QUIET_CYCLES may owe
// nothing, because the tag write of the lookup that evicted the superblock can
// reach the RAM after the B of a write whose final lookup came later and
// missed
void RefModel::depart(uint64_t sb, int64_t cycle, bool dropped) {
  SuperblockState& sbs = state(sb);
  if (!sbs.resident) return;
  uint32_t recent = 0;
  for (unsigned sector = 0; sector < 32; ++sector)
    if (sbs.last_event[sector] + QUIET_CYCLES > cycle) recent |= 1u << sector;
  sbs.resident        = false;
  sbs.left            = cycle;
  sbs.claimed         = 0;
  sbs.writeback       = dropped ? 0 : sbs.dirty & ~recent;
  sbs.maybe_writeback = dropped ? 0 : (sbs.maybe_dirty | sbs.dirty) & ~sbs.writeback;
  sbs.present = sbs.dirty = sbs.maybe_present = sbs.maybe_dirty = sbs.settled = 0;
}

void RefModel::request_open(uint64_t key, uint64_t sb, uint32_t sectors, bool write,
                            int64_t cycle) {
  requests(sb, cycle).push_back(SuperblockRequest{key, write, sectors, cycle, CYCLE_NEVER});
  SuperblockState& sbs = state(sb);
  for (unsigned sector = 0; sector < 32; ++sector)
    if ((sectors >> sector) & 1) sbs.last_event[sector] = cycle;
  if (write) sbs.claimed &= ~sectors;
  if (write && sbs.resident) {
    sbs.maybe_present |= sectors & ~sbs.present;
    sbs.maybe_dirty |= sectors & ~sbs.dirty;
  }
}

// A write that completes OKAY into a superblock resident since before its AW
// handshake hit, so its sectors are present and dirty. A sector written back
// by a clean while the write was open is dirty if the write-back carried an
// older version than the write's, because the write then waited for the
// clean and replayed (section 8.1). Any other outcome is left open until the
// tag probe settles it.
void RefModel::request_done(uint64_t key, uint64_t sb, uint32_t sectors, bool write, bool okay,
                            int64_t addr_cycle, int64_t cycle, const uint64_t* versions) {
  for (SuperblockRequest& request : requests(sb, cycle))
    if (request.key == key && request.done_cycle == CYCLE_NEVER) request.done_cycle = cycle;
  SuperblockState& sbs = state(sb);
  for (unsigned sector = 0; sector < 32; ++sector)
    if ((sectors >> sector) & 1) sbs.last_event[sector] = cycle;
  if (!write || !sbs.resident) return;
  for (unsigned sector = 0; sector < 32; ++sector) {
    const uint32_t bit = 1u << sector;
    if (!(sectors & bit)) continue;
    const bool hit = okay && sbs.since < addr_cycle && sbs.far_fail[sector] < addr_cycle;
    if (!hit) {
      sbs.maybe_present |= bit & ~sbs.present;
      sbs.maybe_dirty |= bit & ~sbs.dirty;
      continue;
    }
    if (!(sbs.present & bit)) sbs.present_since[sector] = cycle;
    sbs.present |= bit;
    sbs.maybe_present &= ~bit;
    sbs.settled &= ~bit;
    if (sbs.written_back[sector] >= addr_cycle) {
      const uint64_t sector_addr = (sb << 11) | (uint64_t(sector) << 6);
      const bool after = versions && versions[sector] &&
                         applied_before_writeback(sector_addr, versions[sector]) == 0;
      if (!after) {
        sbs.maybe_dirty |= bit & ~sbs.dirty;
        continue;
      }
      ++rewritten_after_clean_;
    }
    sbs.dirty |= bit;
    sbs.maybe_dirty &= ~bit;
  }
}

// 1 if the last far write of the sector carried this version or a later
// one, 0 if it carried an older one, and -1 if its data matches this version
// or a later one as well, so the two cannot be told apart
int RefModel::applied_before_writeback(uint64_t sector_addr, uint64_t version) const {
  auto found = chains_.find(sector_addr);
  if (found == chains_.end()) return -1;
  const Chain& line = found->second;
  if (version < line.base || version > line.top()) return -1;
  if (line.last_far >= version) return 1;
  const Version& carried = line.at(line.last_far);
  for (uint64_t index = version; index <= line.top(); ++index) {
    const Version& later = line.at(index);
    if (same_bytes(later.bytes, carried.bytes, ~(later.unknown | carried.unknown))) return -1;
  }
  return 0;
}

// A far read of a present sector needs a request to the superblock that was
// looked up before the sector became present: a bypass, a fill or the
// prefetch of a fill that met the sector absent.
bool RefModel::far_read_issued(uint64_t sector_addr, int64_t cycle, std::string* why) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  SuperblockState& sbs = state(sb);
  sbs.far_open |= 1u << sector;
  sbs.claimed &= ~(1u << sector);
  ++sbs.far_reads[sector];
  sbs.last_event[sector] = cycle;
  if (!sbs.resident) return true;
  if (!(sbs.present & (1u << sector))) {
    sbs.maybe_present |= 1u << sector;
    return true;
  }
  for (const SuperblockRequest& request : requests(sb, cycle))
    if (request.addr_cycle <= sbs.present_since[sector]) return true;
  if (why) {
    std::ostringstream text;
    text << "far read of sector 0x" << std::hex << sector_addr << std::dec
         << ", present since cycle " << sbs.present_since[sector] << " in slice " << sbs.slice
         << " set " << sbs.set << " way " << sbs.way
         << ", and no request to the superblock is older";
    *why = text.str();
  }
  return false;
}

// A good far read installs its sector unless a read that may have bypassed
// the cache, because it met the superblock before this allocation, is open
void RefModel::far_read_done(uint64_t sector_addr, bool okay, int64_t ar_cycle, int64_t cycle) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  const uint32_t bit = 1u << sector;
  SuperblockState& sbs = state(sb);
  if (sbs.far_reads[sector] && --sbs.far_reads[sector] == 0) sbs.far_open &= ~bit;
  sbs.last_event[sector] = cycle;
  if (!okay) sbs.far_fail[sector] = cycle;
  if (!sbs.resident) return;
  // A partial write whose fetch fails goes around instead (E7), even after
  // its B, so the sector is no longer certain
  if (!okay) {
    sbs.maybe_present |= bit;
    sbs.maybe_dirty |= sbs.dirty & bit;
    sbs.present &= ~bit;
    sbs.dirty &= ~bit;
    sbs.settled &= ~bit;
    return;
  }
  const bool bypass = (open_sectors(sb, false, sbs.since, cycle) & bit) || ar_cycle < sbs.since;
  if (bypass || (sbs.present & bit)) {
    sbs.maybe_present |= bit & ~sbs.present;
    return;
  }
  sbs.present |= bit;
  sbs.maybe_present &= ~bit;
  sbs.settled &= ~bit;
  sbs.present_since[sector] = cycle;
  ++installs_;
}

uint64_t RefModel::last_far_aw(uint64_t sector_addr) {
  Chain& line = chain(sector_addr);
  return line.last_far >= line.base ? line.at(line.last_far).aw_cycle : CYCLE_NEVER;
}

// A far write of a resident superblock is a clean write-back of a dirty
// sector, a write-around decided before the allocation, or a partial write
// whose fetch failed. Of a departed one it is a write-back owed by the
// eviction, or else a write-around.
bool RefModel::far_write_sector(uint64_t sector_addr, int64_t cycle, std::string* why) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  const uint32_t bit = 1u << sector;
  SuperblockState& sbs = state(sb);
  sbs.last_event[sector] = cycle;
  if (!sbs.resident) {
    if ((sbs.writeback | sbs.maybe_writeback) & bit) {
      sbs.writeback &= ~bit;
      sbs.maybe_writeback &= ~bit;
      ++writebacks_;
    } else {
      ++write_arounds_;
    }
    return true;
  }

  const bool rewriting = open_sectors(sb, true, CYCLE_NEVER, cycle) & bit;
  if ((sbs.dirty | sbs.maybe_dirty) & bit) {
    sbs.written_back[sector] = cycle;
    sbs.dirty &= ~bit;
    sbs.maybe_dirty = rewriting ? (sbs.maybe_dirty | bit) : (sbs.maybe_dirty & ~bit);
    ++clean_writebacks_;
    return true;
  }
  const int64_t version_aw = static_cast<int64_t>(last_far_aw(sector_addr));
  if (version_aw < sbs.since || sbs.far_fail[sector] >= sbs.since) {
    ++write_arounds_;
    return true;
  }
  if (why) {
    std::ostringstream text;
    text << "far write of sector 0x" << std::hex << sector_addr << std::dec
         << ", which is resident in slice " << sbs.slice << " set " << sbs.set << " way "
         << sbs.way << " since cycle " << sbs.since << " and not dirty";
    *why = text.str();
  }
  return false;
}

bool RefModel::owed_writebacks(uint64_t sb, std::string* why) const {
  const SuperblockState* sbs = superblock(sb);
  if (!sbs || !sbs->writeback) return false;
  if (why) {
    char list[128];
    std::ostringstream text;
    text << "superblock 0x" << std::hex << sb << std::dec << " left the cache at cycle "
         << sbs->left << " and dirty sectors " << sector_list(sbs->writeback, list, sizeof list)
         << " never reached far memory";
    *why = text.str();
  }
  return true;
}

// Quiet sectors take the outcome that the tag entry shows, where the model
// allows either
uint32_t RefModel::quiet_sectors(uint64_t sb, int64_t cycle) {
  SuperblockState& sbs = state(sb);
  uint32_t busy = sbs.far_open;
  for (const SuperblockRequest& request : requests(sb, cycle))
    if (request.done_cycle == CYCLE_NEVER) busy |= request.sectors;
  for (unsigned sector = 0; sector < 32; ++sector)
    if (sbs.last_event[sector] + QUIET_CYCLES > cycle) busy |= 1u << sector;
  return ~busy;
}

// A tag may mark a sector present before its fill is sent to far memory, so
// an unexplained present bit is held as a claim that a far read or a host
// write must meet
void RefModel::claim_present(uint64_t sb, uint32_t sectors, int64_t cycle) {
  SuperblockState& sbs = state(sb);
  for (unsigned sector = 0; sector < 32; ++sector) {
    const uint32_t bit = 1u << sector;
    if (!(sectors & bit) || (sbs.claimed & bit)) continue;
    sbs.claimed |= bit;
    sbs.claimed_at[sector] = cycle;
  }
  sbs.maybe_present |= sectors & ~sbs.present;
}

void RefModel::withdraw_claims(uint64_t sb, uint32_t sectors) { state(sb).claimed &= ~sectors; }

std::vector<std::pair<uint64_t, uint32_t>> RefModel::stale_claims(int64_t before) {
  std::vector<std::pair<uint64_t, uint32_t>> stale;
  for (auto& [sb, sbs] : superblocks_) {
    if (!sbs.claimed) continue;
    uint32_t old = 0;
    for (unsigned sector = 0; sector < 32; ++sector)
      if (((sbs.claimed >> sector) & 1) && sbs.claimed_at[sector] < before) old |= 1u << sector;
    if (old) stale.emplace_back(sb, old);
  }
  return stale;
}

// A clean shows its sectors clean in its own tag write, ahead of their
// write-back, so a sector whose dirty bit that write clears stays open
uint32_t RefModel::settle(uint64_t sb, uint32_t present, uint32_t dirty, int64_t cycle,
                          uint32_t cleaned) {
  SuperblockState& sbs = state(sb);
  if (!sbs.resident) return 0;
  const uint32_t quiet = quiet_sectors(sb, cycle) & ~sbs.claimed;
  const uint32_t open_present = sbs.maybe_present & quiet;
  const uint32_t open_dirty = sbs.maybe_dirty & quiet & ~cleaned;
  for (unsigned sector = 0; sector < 32; ++sector)
    if ((open_present & present & ~sbs.present) & (1u << sector)) sbs.present_since[sector] = cycle;
  sbs.settled |= open_present & present & ~sbs.present;
  sbs.present |= open_present & present;
  sbs.dirty |= open_dirty & dirty;
  sbs.maybe_present &= ~open_present;
  sbs.maybe_dirty &= ~open_dirty;
  return open_present | open_dirty;
}

// A fill marks its sectors present at its lookup, and a prefetch dropped
// after that lookup (a write to its sector in the hazard table) is cleared by
// the owner's fix-up, which can come long after the sector went quiet. A
// present bit that only the tag ever showed may therefore be withdrawn.
uint32_t RefModel::withdraw_settled(uint64_t sb, uint32_t present) {
  SuperblockState& sbs = state(sb);
  const uint32_t dropped = sbs.settled & ~present;
  sbs.present &= ~dropped;
  sbs.maybe_dirty |= sbs.dirty & dropped;
  sbs.dirty &= ~dropped;
  sbs.settled &= ~dropped;
  return dropped;
}

}  // namespace bdz
