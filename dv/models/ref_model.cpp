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

const char* sector_list(uint32_t mask, char* text, size_t size) {
  size_t used = 0;
  text[0] = 0;
  for (unsigned sector = 0; sector < 32 && used + 4 < size; ++sector)
    if ((mask >> sector) & 1)
      used += std::snprintf(text + used, size - used, used ? " %u" : "%u", sector);
  return text;
}

const char* const EXEMPTION_NAMES[] = {"late_request", "ways_changed", "poison_unplaced",
                                       "ue_owner"};

}  // namespace

const char* exemption_name(Exemption kind) { return EXEMPTION_NAMES[unsigned(kind)]; }

SuperblockState& RefModel::state(uint64_t sb) {
  auto found = superblocks_.find(sb);
  if (found != superblocks_.end()) return found->second;
  SuperblockState& fresh = superblocks_[sb];
  fresh.far_fail.fill(std::numeric_limits<int64_t>::min());
  fresh.cleaned_at.fill(std::numeric_limits<int64_t>::min());
  return fresh;
}

const SuperblockState* RefModel::superblock(uint64_t sb) const {
  auto found = superblocks_.find(sb);
  return found == superblocks_.end() ? nullptr : &found->second;
}

uint32_t SuperblockState::owed_mask() const {
  uint32_t mask = 0;
  for (unsigned sector = 0; sector < 32; ++sector)
    if (owed[sector]) mask |= 1u << sector;
  return mask;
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
uint32_t RefModel::open_sectors(uint64_t sb, bool writes, int64_t before, int64_t now,
                                bool partial) {
  uint32_t sectors = 0;
  for (const SuperblockRequest& request : requests(sb, now))
    if (request.write == writes && request.done_cycle == CYCLE_NEVER && request.addr_cycle < before)
      sectors |= partial ? request.partial : request.sectors;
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
  } else if (sbs.owed_mask()) {
    text << "superblock 0x" << std::hex << sb << std::dec << " allocated again with dirty sectors "
         << sector_list(sbs.owed_mask(), list, sizeof list) << " of its eviction at cycle "
         << sbs.left << " not yet written back";
    good = false;
  }
  if (!good && why) *why = text.str();

  sbs.resident  = true;
  sbs.slice     = slice;
  sbs.set       = set;
  sbs.way       = way;
  sbs.since     = cycle;
  sbs.present   = 0;
  sbs.dirty     = 0;
  sbs.installed = 0;
  sbs.claimed   = 0;
  sbs.fill_reads.fill(0);
  return good;
}

// The dirty sectors of the entry as the effects stage last wrote it are owed
// to far memory once each, unless an uncorrectable tag error dropped them
void RefModel::depart(uint64_t sb, int64_t cycle, bool dropped) {
  SuperblockState& sbs = state(sb);
  if (!sbs.resident) return;
  sbs.resident = false;
  sbs.left     = cycle;
  sbs.released = cycle;
  if (!dropped)
    for (unsigned sector = 0; sector < 32; ++sector)
      if ((sbs.dirty >> sector) & 1) ++sbs.owed[sector];
  sbs.present = sbs.dirty = sbs.installed = sbs.claimed = 0;
}

// An effects-stage write of a resident superblock's entry, in lookup order.
// A new dirty bit needs a host write open to its sector. A new present bit is
// a claim that a fill, prefetch or the fetch of a partial write must meet,
// unless a write of the whole sector sets it dirty. A present bit may be dropped only before its sector was
// installed (a failed fill or a dropped prefetch), and a dirty bit is cleared
// only by a clean, which then owes the sector's write-back, or with its
// present bit.
bool RefModel::tag_update(uint64_t sb, uint32_t present, uint32_t dirty, bool maint,
                          int64_t cycle, std::string* why) {
  SuperblockState& sbs = state(sb);
  if (!sbs.resident) return true;
  const uint32_t writing     = open_sectors(sb, true, CYCLE_NEVER, cycle);
  const uint32_t merging     = open_sectors(sb, true, CYCLE_NEVER, cycle, true);
  const uint32_t set_present = present & ~sbs.present;
  const uint32_t set_dirty   = dirty & ~sbs.dirty;
  const uint32_t dropped     = sbs.present & ~present;
  const uint32_t cleared     = sbs.dirty & ~dirty;

  char list[128];
  std::ostringstream text;
  bool good = true;
  auto fault = [&](const char* what, uint32_t sectors) {
    text << (good ? "" : "; ") << "superblock 0x" << std::hex << sb << std::dec << " in slice "
         << sbs.slice << " set " << sbs.set << " way " << sbs.way << ": tag " << what << " "
         << sector_list(sectors, list, sizeof list);
    good = false;
  };
  if (set_dirty & ~writing) fault("marks dirty, with no host write open, sectors", set_dirty & ~writing);
  if (dirty & ~present) fault("marks dirty but not present sectors", dirty & ~present);
  if (maint && (set_present | set_dirty)) fault("of a maintenance lookup marks sectors", set_present | set_dirty);
  if (dropped & sbs.installed) fault("drops installed sectors", dropped & sbs.installed);
  if (!maint && (cleared & ~dropped)) fault("clears without a clean the dirty sectors", cleared & ~dropped);
  if (!good && why) *why = text.str();

  for (unsigned sector = 0; sector < 32; ++sector) {
    const uint32_t bit = 1u << sector;
    if (set_present & bit) {
      sbs.present_since[sector] = cycle;
      if (!(set_dirty & ~merging & bit)) {
        sbs.claimed |= bit;
        sbs.claimed_at[sector] = cycle;
      }
    }
    if (maint && (cleared & ~dropped & bit)) {
      ++sbs.owed[sector];
      sbs.cleaned_at[sector] = cycle;
    }
  }
  sbs.claimed &= ~dropped;
  sbs.installed &= ~dropped;
  sbs.present = present;
  sbs.dirty   = dirty;
  return good;
}

void RefModel::request_open(uint64_t key, uint64_t sb, uint32_t sectors, bool write,
                            int64_t cycle, uint32_t partial) {
  requests(sb, cycle).push_back(
      SuperblockRequest{key, write, sectors, partial, cycle, CYCLE_NEVER});
}

// A write that completes OKAY into a superblock resident since before its AW
// handshake hit, so the effects stage has marked its sectors present and
// dirty. They are installed unless the fetch of a partial write is still to
// come, which a write of the whole sector makes moot. A clean of the sector after the AW may have written the write's
// data back already, and then the write-back must carry the write's version
// or a later one, which is checked when both are known.
bool RefModel::request_done(uint64_t key, uint64_t sb, uint32_t sectors, bool write, bool okay,
                            int64_t addr_cycle, int64_t cycle, const uint64_t* versions,
                            std::string* why) {
  uint32_t whole = 0;
  for (SuperblockRequest& request : requests(sb, cycle)) {
    if (request.key != key || request.done_cycle != CYCLE_NEVER) continue;
    request.done_cycle = cycle;
    whole |= request.sectors & ~request.partial;
  }
  SuperblockState& sbs = state(sb);
  if (!write || !okay || !sbs.resident) return true;

  // A write that met the superblock before its allocation may have gone
  // around, while a fill held the sector present. It installed its sector
  // only where the tag shows it dirty.
  uint32_t absent = 0, clean = 0;
  bool good = true;
  for (unsigned sector = 0; sector < 32; ++sector) {
    const uint32_t bit = 1u << sector;
    if (!(sectors & bit)) continue;

    // After a failed far read of the sector, a partial write goes around
    // (E7), but a write of the whole sector replays and writes it in, so the
    // tag shows it dirty
    if (sbs.far_fail[sector] >= addr_cycle) {
      if (whole & sbs.present & sbs.dirty & bit) install(sbs, sector);
      continue;
    }
    const uint32_t fetched = ~sbs.claimed | whole;
    if (sbs.since >= addr_cycle) {
      if (sbs.dirty & fetched & bit) install(sbs, sector);
      continue;
    }
    if (sbs.present & fetched & bit) install(sbs, sector);
    if (!(sbs.present & bit)) {
      absent |= bit;
      continue;
    }
    if (sbs.dirty & bit) continue;
    if (sbs.cleaned_at[sector] <= addr_cycle) {
      clean |= bit;
      continue;
    }
    const uint64_t version = versions ? versions[sector] : 0;
    if (!version) continue;
    if (sbs.written_back[sector] >= sbs.cleaned_at[sector]) {
      std::string text;
      good = carried(sb, sector, version, &text) && good;
      if (!text.empty() && why) *why += text;
    } else {
      sbs.clean_version[sector] = std::max(sbs.clean_version[sector], version);
    }
  }
  if ((absent | clean) && why) {
    char list[128];
    std::ostringstream text;
    text << "superblock 0x" << std::hex << sb << std::dec << " in slice " << sbs.slice << " set "
         << sbs.set << " way " << sbs.way << ", resident since cycle " << sbs.since
         << ": a write with AW at cycle " << addr_cycle << " completed OKAY, and the tag shows";
    if (absent) text << " sectors " << sector_list(absent, list, sizeof list) << " absent";
    if (clean)
      text << (absent ? " and" : "") << " sectors " << sector_list(clean, list, sizeof list)
           << " clean with no clean since the AW";
    *why += text.str();
  }
  return good && !absent && !clean;
}

// The write-back of a clean that cleared a sector after a write's AW must
// carry that write's version or a later one, since the write completed with
// the sector clean. Data equal to such a version is taken as carrying it.
bool RefModel::carried(uint64_t sb, unsigned sector, uint64_t version, std::string* why) {
  const uint64_t sector_addr = (sb << 11) | (uint64_t(sector) << 6);
  if (applied_before_writeback(sector_addr, version) != 0) return true;
  if (why) {
    std::ostringstream text;
    text << "sector 0x" << std::hex << sector_addr << std::dec << " was cleaned at cycle "
         << state(sb).cleaned_at[sector] << " with an older version than write version "
         << version << ", which completed OKAY and left the sector clean in the tag";
    *why = text.str();
  }
  return false;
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

// A far read of a resident superblock meets a claim (a fill or prefetch that
// the effects stage marked present), or else it is a bypass of a request
// looked up before the sector became present, or before the allocation for
// an absent sector. So a hit never reads far memory.
bool RefModel::far_read_issued(uint64_t sector_addr, int64_t cycle, std::string* why) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  const uint32_t bit = 1u << sector;
  SuperblockState& sbs = state(sb);
  sbs.far_open |= bit;
  ++sbs.far_reads[sector];
  if (!sbs.resident) return true;
  if (sbs.claimed & bit) {
    sbs.claimed &= ~bit;
    ++sbs.fill_reads[sector];
    return true;
  }

  const bool present = sbs.present & bit;
  const int64_t before = present ? sbs.present_since[sector] : sbs.since;
  bool late = false;
  for (const SuperblockRequest& request : requests(sb, cycle)) {
    if (request.addr_cycle > before || !(request.sectors & bit)) continue;
    if (request.done_cycle == CYCLE_NEVER) return true;
    late = true;
  }
  if (late) {
    excuse(Exemption::LATE_REQUEST);
    return true;
  }
  if (why) {
    std::ostringstream text;
    text << "far read of sector 0x" << std::hex << sector_addr << std::dec << ", "
         << (present ? "present" : "absent, resident") << " since cycle " << before
         << " in slice " << sbs.slice << " set " << sbs.set << " way " << sbs.way
         << ", with no fill or prefetch that marked it present and no older request to it";
    *why = text.str();
  }
  return false;
}

// A good fill read installs its sector. A failed one leaves it to be dropped
// from the tag by the owner's fix-up (E7).
void RefModel::far_read_done(uint64_t sector_addr, bool okay, int64_t, int64_t cycle) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  const uint32_t bit = 1u << sector;
  SuperblockState& sbs = state(sb);
  if (sbs.far_reads[sector] && --sbs.far_reads[sector] == 0) sbs.far_open &= ~bit;
  if (!sbs.resident) sbs.released = std::max(sbs.released, cycle);
  if (!okay) sbs.far_fail[sector] = cycle;
  if (!sbs.resident) return;
  if (!okay) {
    sbs.installed &= ~bit;
    return;
  }
  if (!sbs.fill_reads[sector]) return;
  --sbs.fill_reads[sector];
  if (!(sbs.present & bit) || (sbs.installed & bit)) return;
  install(sbs, sector);
  ++installs_;
}

void RefModel::install(SuperblockState& sbs, unsigned sector) {
  sbs.installed |= 1u << sector;
  sbs.claimed &= ~(1u << sector);
}

uint64_t RefModel::last_far_aw(uint64_t sector_addr) {
  Chain& line = chain(sector_addr);
  return line.last_far >= line.base ? line.at(line.last_far).aw_cycle : CYCLE_NEVER;
}

// A far write pays a write-back owed by an eviction or a clean. Otherwise it
// is a write-around, which for a resident superblock must have been decided
// before the allocation or follow a failed fetch (E7).
bool RefModel::far_write_sector(uint64_t sector_addr, int64_t cycle, std::string* why) {
  const uint64_t sb = superblock_of(sector_addr);
  const unsigned sector = sector_index_of(sector_addr);
  SuperblockState& sbs = state(sb);
  if (sbs.owed[sector]) {
    --sbs.owed[sector];
    sbs.written_back[sector] = cycle;
    sbs.released = std::max(sbs.released, cycle);
    ++(sbs.resident ? clean_writebacks_ : writebacks_);
    const uint64_t version = sbs.clean_version[sector];
    sbs.clean_version[sector] = 0;
    return !version || carried(sb, sector, version, why);
  }
  if (!sbs.resident) {
    ++write_arounds_;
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
         << sbs.way << " since cycle " << sbs.since << " with no write-back owed";
    *why = text.str();
  }
  return false;
}

bool RefModel::owed_writebacks(uint64_t sb, std::string* why) const {
  const SuperblockState* sbs = superblock(sb);
  if (!sbs || !sbs->owed_mask()) return false;
  if (why) {
    char list[128];
    std::ostringstream text;
    text << "superblock 0x" << std::hex << sb << std::dec << " owes write-backs of sectors "
         << sector_list(sbs->owed_mask(), list, sizeof list)
         << " that never reached far memory (left the cache at cycle " << sbs->left << ")";
    *why = text.str();
  }
  return true;
}

void RefModel::withdraw_claims(uint64_t sb, uint32_t sectors) { state(sb).claimed &= ~sectors; }

std::vector<std::pair<uint64_t, uint32_t>> RefModel::stale_claims(int64_t before) {
  std::vector<std::pair<uint64_t, uint32_t>> stale;
  for (auto& [sb, sbs] : superblocks_) {
    if (!sbs.claimed || !sbs.resident) continue;
    uint32_t old = 0;
    for (unsigned sector = 0; sector < 32; ++sector)
      if (((sbs.claimed >> sector) & 1) && sbs.claimed_at[sector] < before) old |= 1u << sector;
    if (old) stale.emplace_back(sb, old);
  }
  return stale;
}

}  // namespace bdz
