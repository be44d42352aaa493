// =============================================================================
// env_tags.cpp : tag writes, residency and the tag backdoor
// =============================================================================

#include <algorithm>
#include <map>
#include <regex>
#include <vector>

#include "tb/env.h"

namespace bdz {

namespace {

uint64_t slot_key(unsigned slice, unsigned way, uint32_t set) {
  return (uint64_t(slice) << 40) | (uint64_t(way) << 32) | set;
}

// Set and way of a bank and row of a channel, the inverse of section 4.4
bool set_of_row(unsigned channel, unsigned bank, unsigned row, unsigned set_w, uint32_t* set,
                unsigned* way) {
  const unsigned row_bits = set_w - 5;
  if ((row >> row_bits) > 3) return false;
  *way = row >> row_bits;
  const uint32_t high = row & ((1u << row_bits) - 1);
  unsigned fold = 0;
  for (unsigned bit = 5; bit < set_w; ++bit) fold ^= ((high >> (bit - 5)) & 1) << ((bit - 5) % 4);
  const uint32_t value = (high << 5) | ((((bank - 4 * *way) & 15) ^ fold) << 1);
  unsigned low = channel & 1;
  for (unsigned bit = 1; bit < set_w; bit += 2) low ^= (value >> bit) & 1;
  *set = value | low;
  return true;
}

std::string sector_names(uint32_t mask) {
  std::string text;
  for (unsigned sector = 0; sector < 32; ++sector)
    if ((mask >> sector) & 1) text += (text.empty() ? "" : " ") + std::to_string(sector);
  return text;
}

std::string entry_text(const TagEntry& entry) {
  char text[96];
  std::snprintf(text, sizeof text, "valid %u tag 0x%x present 0x%08x dirty 0x%08x",
                unsigned(entry.valid), entry.tag, entry.present, entry.dirty);
  return text;
}

// The stored tag is as wide as the set count leaves it
bool same_entry(const TagEntry& left, const TagEntry& right, unsigned tag_bits) {
  const uint32_t mask = tag_bits >= 32 ? ~0u : (1u << tag_bits) - 1;
  return left.valid == right.valid && left.present == right.present &&
         left.dirty == right.dirty && (left.tag & mask) == (right.tag & mask);
}

// =============================================================================
// Home words
// =============================================================================

struct HomeWords {
  bool     written       = false;
  uint64_t words[TAG_BLOCK_WORDS] = {};
  unsigned uncorrectable = 0;  // one bit per word
};

// The near code has the first 64 columns of the tag-entry code (section 7.1),
// so a word is checked as the dirty and present fields of an empty entry
HomeWords read_home(const DramChannel& dram, const TagHome& home) {
  HomeWords block;
  if (home.row >= dram.rows() || dram.written_words(home.bank, home.row, home.column) != 0xff)
    return block;
  block.written = true;
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
    dram.peek(home.bank, home.row, home.column, beat, data, check);
    for (unsigned index = 0; index < DRAM_WORDS; ++index) {
      const unsigned word = DRAM_WORDS * beat + index;
      block.words[word]   = data[index];
      if (near_word_uncorrectable(data[index], check[index])) {
        block.uncorrectable |= 1u << word;
        continue;
      }
      TagEntry code;
      code.dirty   = uint32_t(data[index]);
      code.present = uint32_t(data[index] >> 32);
      code.check   = check[index];
      if (TagProbe::correct(code, 0) == TagCheck::CORRECTED)
        block.words[word] = (uint64_t(code.present) << 32) | code.dirty;
    }
  }
  return block;
}

// Ways whose code word has a bit in one of the words (section 4.9)
unsigned ways_in_words(unsigned words) {
  unsigned ways = 0;
  for (unsigned way = 0; way < TagProbe::WAYS; ++way)
    if ((words >> (2 * way)) & 3) ways |= 1u << way;
  return ways;
}

// An install writes a way with an uncorrectable word in the fetched block as
// an entry that does not decode (E9). Its own line tag may be unreadable, so
// the set may also be named by a way that the same install wrote and that
// still decodes.
bool fetched_error(const TagProbe& probe, const std::array<DramChannel, CHANNELS>& drams,
                   unsigned set_w, unsigned line_w, TagWrite& write) {
  TagEntry entry = write.entry;
  if (TagProbe::correct(entry, probe.tag_bits()) != TagCheck::UNCORRECTABLE) return false;
  const uint32_t line = line_of(write.set, line_w);
  std::vector<uint32_t> sets{write.set};
  for (unsigned way = 0; way < TagProbe::WAYS; ++way) {
    TagEntry other = probe.entry(write.slice, way, line);
    if (way != write.way && other.written &&
        TagProbe::correct(other, probe.tag_bits()) != TagCheck::UNCORRECTABLE)
      sets.push_back(set_of_stored(line, other.tag, set_w, line_w));
  }
  for (const uint32_t set : sets) {
    const TagHome home = home_of(write.slice, set, set_w);
    if ((ways_in_words(read_home(drams[home.channel], home).uncorrectable) >> write.way) & 1) {
      write.set = set;
      return true;
    }
  }
  return false;
}

}  // namespace

const char* Env::tag_source_name(TagSource source) {
  return source == TagSource::LINE ? " (tag cache)" : source == TagSource::HOME ? " (home)" : "";
}

// Rebuilds the superblock of a tag entry (section 4.5)
uint64_t Env::superblock_at(unsigned slice, uint32_t set, uint32_t tag) const {
  const unsigned width = set_w_;
  const uint32_t low   = (1u << width) - 1;
  uint64_t sb = (uint64_t(tag) << (width + 1)) | (uint64_t((set ^ tag) & low) << 1);
  sb |= (slice ^ parity64(sb)) & 1;
  return sb;
}

// E5: a word is written poisoned only if it read back uncorrectable, which
// the DRAM model still shows before the write, and the model holds it
// poisoned in a version that may be in flight. A sector that no tag entry
// names is judged by the DRAM alone, and counted as an exemption.
bool Env::poison_allowed(unsigned channel, unsigned bank, unsigned row, unsigned col,
                         unsigned beat, unsigned word) {
  if (bank >= DRAM_BANKS || row >= drams_[channel].rows() || col >= DRAM_COLUMNS) return false;
  uint64_t data[DRAM_WORDS];
  uint8_t  check[DRAM_WORDS];
  drams_[channel].peek(bank, row, col, beat, data, check);
  if (!near_word_uncorrectable(data[word], check[word])) return false;
  uint32_t set = 0;
  unsigned way = 0;
  if (!set_of_row(channel, bank, row, set_w_, &set, &way)) return false;

  // A tag block is never written poisoned, because a bad entry goes home as an
  // invalid one (E11). An uncorrectable word in a home is an injection's.
  if (way == 3 && reserved(set)) return false;
  auto found = slots_.find(slot_key(channel / 2, way, set));
  if (found == slots_.end() || !found->second.known || !found->second.valid) {
    ++poison_unplaced_;
    ref_.excuse(Exemption::POISON_UNPLACED);
    return true;
  }
  const uint64_t sector = (found->second.sb << 11) | (uint64_t(col) << 6);
  return ref_.may_be_poisoned(sector, DRAM_WORDS * beat + word, cycle_);
}

// =============================================================================
// Tag writes
// =============================================================================

// The effects stage writes the tag entries in lookup order, and the model
// takes residency and sector bits from those writes. The drains of the
// update buffer must then carry the newest of them into the RAMs. A drain
// loads its entry in the cycle before it writes, so the drains of a cycle are
// taken ahead of the effects-stage writes of the same cycle.
void Env::take_tag_writes() {
  if (residency_skipped_) {
    skipped_.drains += probe_.take().size();
    probe_.take_effects();
    return;
  }

  // an injection armed and due must be taken by the slice's next tag write
  std::array<unsigned, 2> due{}, counted{};
  for (unsigned slice = 0; slice < 2; ++slice)
    due[slice] = cycle_ >= inject_from_ ? inject_pending_[slice] : 0;

  for (TagWrite& write : probe_.take()) {
    widen_set(write, false);
    take_drain(write, counted);
  }
  for (TagWrite& write : probe_.take_effects()) {
    if (write.entry.valid || dram_tags_)
      checker_.check(write.entry.tag >> stored_tag_bits(line_w_) == 0,
                     "slice %u set %u way %u: tag 0x%x is wider than %u bits", write.slice,
                     write.set, write.way, write.entry.tag, stored_tag_bits(line_w_));
    widen_set(write, true);
    take_effect(write);
  }

  for (unsigned slice = 0; slice < 2; ++slice) {
    if (!due[slice] || !counted[slice] || inject_pending_[slice] != due[slice]) continue;
    checker_.check(false, "slice %u: %u tag entries written with a %s tag injection armed, and "
                   "none took it (section 13.8)", slice, counted[slice],
                   due[slice] == 3 ? "double" : "single");
    inject_pending_[slice] = 0;
  }

  // a present bit that no far read or host write explained in time
  if (cycle_ % 256 == 0) check_claims(cycle_ - CLAIM_LIMIT);
}

// With tags in DRAM, the tag RAMs and the update buffer are addressed by line
// and the set's top bits are the line tag in the stored tag field. The RAM
// address is the line alone. The effects stage hands the buffer its set field
// at the widest size, and the bits above the line may carry the whole set, so
// those must then match the line tag of the entry.
void Env::widen_set(TagWrite& write, bool effect) {
  if (!dram_tags_) return;
  const uint32_t line = line_of(write.set, line_w_);
  if (!effect)
    checker_.check(write.set < num_lines(), "slice %u way %u: tag RAM write to line %u of %u",
                   write.slice, write.way, write.set, num_lines());
  else if (write.set >= num_lines())
    checker_.check(write.set < num_sets() &&
                       line_tag_of(write.set, line_w_) == write.entry.tag >> (32 - set_w_),
                   "slice %u way %u: tag write to set %u, whose line tag %u differs from the "
                   "line tag %u of the entry written",
                   write.slice, write.way, write.set, line_tag_of(write.set, line_w_),
                   write.entry.tag >> (32 - set_w_));
  write.set = set_of_stored(line, write.entry.tag, set_w_, line_w_);
}

// A drain carries the newest effects-stage entry of its set and way, or the
// cleared entry of the initialization when there is none since reset. The
// initialization after reset and the writes of a grow take no injection.
void Env::take_drain(TagWrite& write, std::array<unsigned, 2>& counted) {
  const bool fetched = dram_tags_ && fetched_error(probe_, drams_, set_w_, line_w_, write);
  TagSlot& slot = slots_[slot_key(write.slice, write.way, write.set)];
  const bool init = !slot.known || slot.init;

  // A line fill writes the RAMs with another set. The entries of the set it
  // replaces left through the line's write-back, so none is owed a drain.
  bool installed = false;
  if (dram_tags_) {
    const uint64_t position = slot_key(write.slice, write.way, line_of(write.set, line_w_));
    auto before = ram_sets_.find(position);
    installed   = before == ram_sets_.end() || before->second != write.set;
    if (before != ram_sets_.end() && before->second != write.set) {
      auto left = slots_.find(slot_key(write.slice, write.way, before->second));
      if (left != slots_.end()) left->second.undrained = CYCLE_NEVER;
    }
    ram_sets_[position] = write.set;
  }

  // The model keeps the superblock of an E9 entry until the first lookup of
  // its set invalidates it (E2). Only a lookup of the new set can write the
  // slot, so that rule holds from the next cycle.
  if (fetched) {
    slot.corrupt            = 3;
    slot.uncorrectable_from = cycle_ + 1;
    return;
  }

  // every way of an uncorrectable word is installed so
  if (installed) {
    const TagHome  home = home_of(write.slice, write.set, set_w_);
    const unsigned ways = ways_in_words(read_home(drams_[home.channel], home).uncorrectable);
    checker_.check(!((ways >> write.way) & 1),
                   "slice %u set %u way %u: installed as %s from a home block whose words of "
                   "that way hold an uncorrectable one, where E9 installs an entry that does "
                   "not decode", write.slice, write.set, write.way,
                   entry_text(write.entry).c_str());
  }

  // An uncorrectable entry of a dirty line goes home as an invalid entry at
  // the line's write-back (E11), and no effects-stage write records it. The
  // install that brings the line back is where the RAM first shows it, so the
  // superblock leaves the model there, its dirty data lost.
  if (dram_tags_ && slot.known && slot.valid && slot.corrupt == 3 && !write.entry.valid &&
      !write.entry.present && !write.entry.dirty) {
    ref_.depart(slot.sb, cycle_, true);
    slot.left         = slot.sb;
    slot.left_dropped = true;
    slot.valid        = false;
    slot.entry        = write.entry;
    slot.undrained    = CYCLE_NEVER;
  }

  const unsigned flipped = take_injection(write, init);
  if (!init) ++counted[write.slice];

  if (slot.known)
    checker_.check(same_entry(write.entry, slot.entry, probe_.tag_bits()),
                   "slice %u set %u way %u: update buffer drained %s into the RAM, and the "
                   "newest entry the effects stage wrote there is %s",
                   write.slice, write.set, write.way, entry_text(write.entry).c_str(),
                   entry_text(slot.entry).c_str());
  else
    checker_.check(!write.entry.valid && !write.entry.present && !write.entry.dirty,
                   "slice %u set %u way %u: %s written into the RAM with no effects-stage write "
                   "since reset, where only the cleared entry of the initialization can be",
                   write.slice, write.set, write.way, entry_text(write.entry).c_str());

  // every write reaches its RAM within the buffer's bound (architecture 2.3.4)
  if (slot.undrained != CYCLE_NEVER) {
    const int64_t waited = cycle_ - slot.undrained;
    longest_drain_ = std::max(longest_drain_, waited);
    checker_.check(waited <= DRAIN_LIMIT,
                   "slice %u set %u way %u: tag write of cycle %lld reached the RAM after %lld "
                   "cycles, over %lld", write.slice, write.set, write.way,
                   static_cast<long long>(slot.undrained), static_cast<long long>(waited),
                   static_cast<long long>(DRAIN_LIMIT));
    slot.undrained = CYCLE_NEVER;
  }

  // Lookups whose arbitration stage comes after the drain read the stored
  // word, and their writes are seen from the third cycle after it
  slot.corrupt            = flipped;
  slot.uncorrectable_from = flipped == 3 ? cycle_ + 3 : CYCLE_NEVER;
}

// Every effects-stage write moves the model's residency: a new tag is an
// allocation, and the superblock it replaces departs with its dirty sectors
// owed to far memory. After an injected double flip or an E9 install, the
// first write by a lookup that read the stored word invalidates it, and
// nothing is owed (E2).
void Env::take_effect(const TagWrite& write) {
  ++tag_writes_;
  TagSlot& slot = slots_[slot_key(write.slice, write.way, write.set)];
  const TagEntry& entry = write.entry;

  uint64_t sb = 0;
  if (entry.valid) {
    sb = superblock_at(write.slice, write.set, tag_of_stored(entry.tag, set_w_));
    checker_.check(write.way != 3 || !reserved(write.set),
                   "superblock 0x%llx allocated in way 3 of reserved set %u of slice %u",
                   static_cast<unsigned long long>(sb), write.set, write.slice);
  }

  bool dropped = false;
  if (slot.uncorrectable_from != CYCLE_NEVER && cycle_ >= slot.uncorrectable_from) {
    checker_.check(!entry.valid, "slice %u set %u way %u: a lookup that read the "
                   "uncorrectable entry wrote %s instead of invalidating it (E2)", write.slice,
                   write.set, write.way, entry_text(entry).c_str());
    dropped = true;
  }
  slot.uncorrectable_from = CYCLE_NEVER;

  const bool same = slot.known && slot.valid && entry.valid && slot.sb == sb;
  if (slot.known && slot.valid && !same) {
    ref_.depart(slot.sb, cycle_, dropped);
    if (!entry.valid) {
      slot.left         = slot.sb;
      slot.left_dropped = dropped;
    }
  }
  if (entry.valid && !same) {
    ++allocations_;
    check_victim(write, sb);
    std::string why;
    const bool good = ref_.allocate(sb, write.slice, write.set, write.way, cycle_, &why);
    checker_.check(good, "tag write: %s", why.c_str());
  }
  if (entry.valid) {
    std::string why;
    const bool good = ref_.tag_update(sb, entry.present, entry.dirty, write.maint, cycle_, &why);
    checker_.check(good, "tag write: %s", why.c_str());
  }

  slot.known = true;
  slot.valid = entry.valid;
  slot.sb    = sb;
  slot.entry = entry;
  slot.init  = write.init;
  if (slot.undrained == CYCLE_NEVER) slot.undrained = cycle_;
}

// Flip width of the injection that a drain took, 0 for a clean entry.
// Section 13.8 names the flipped bits, so the entry is restored exactly.
unsigned Env::take_injection(TagWrite& write, bool init) {
  const TagEntry stored = write.entry;
  const TagCheck outcome = TagProbe::correct(write.entry, probe_.tag_bits());
  if (outcome == TagCheck::CLEAN) return 0;

  unsigned flipped = 1;
  if (outcome == TagCheck::UNCORRECTABLE) {
    flipped = 3;
    write.entry.tag ^= 3;
  }
  const bool restored = TagProbe::check_bits(write.entry, probe_.tag_bits()) == write.entry.check &&
                        write.entry.tag == (stored.tag ^ flipped) &&
                        write.entry.valid == stored.valid &&
                        write.entry.present == stored.present && write.entry.dirty == stored.dirty;
  const bool armed = !init && cycle_ >= inject_from_ && inject_pending_[write.slice] == flipped;
  injections_taken_ += restored && armed;
  checker_.check(restored && armed,
                 "slice %u set %u way %u: tag entry written with a %s error (tag 0x%x, check "
                 "0x%02x), %s",
                 write.slice, write.set, write.way, flipped == 1 ? "single-bit" : "multi-bit",
                 stored.tag, stored.check,
                 !restored ? "not the flip of tag bit 0 (and 1) that an injection makes"
                 : init    ? "by an initialization write, which takes no injection"
                           : "and no such injection armed in the slice");
  if (!init) inject_pending_[write.slice] = 0;
  return flipped;
}

// A claim is met by a far read or a host write of the sector, or withdrawn
// when the effects stage drops the present bit
void Env::check_claims(int64_t before) {
  for (const auto& [sb, sectors] : ref_.stale_claims(before)) {
    const SuperblockState& model = *ref_.superblock(sb);
    checker_.check(false,
                   "superblock 0x%llx in slice %u set %u way %u: tag marks sectors %s present, "
                   "and no fill, prefetch or write of them followed within %lld cycles",
                   static_cast<unsigned long long>(sb), model.slice, model.set, model.way,
                   sector_names(sectors).c_str(), static_cast<long long>(CLAIM_LIMIT));
    ref_.withdraw_claims(sb, sectors);
  }
}

// Victim rules of section 5.3 in lookup order: the way is enabled and
// allowed by some partition, and no lower way that every partition allows is
// invalid. Way settings take a few cycles, so that case is counted and let
// pass. Pseudo-LRU order among valid ways is not checked.
void Env::check_victim(const TagWrite& write, uint64_t sb) {
  uint32_t any = 0, every = 0xF;
  for (unsigned part = 0; part < 16; ++part) {
    const uint32_t mask = (way_masks_[part / 8] >> (4 * (part % 8))) & 0xF;
    any |= mask;
    every &= mask;
  }
  const bool settled = cycle_ > ways_changed_ + VICTIM_SETTLE;
  if (write.way >= alloc_ways_) {
    if (settled)
      checker_.check(false,
                     "superblock 0x%llx allocated in way %u of slice %u set %u with %u ways "
                     "enabled",
                     static_cast<unsigned long long>(sb), write.way, write.slice, write.set,
                     alloc_ways_);
    else
      ref_.excuse(Exemption::WAYS_CHANGED);
  }
  checker_.check((any >> write.way) & 1,
                 "superblock 0x%llx allocated in way %u, which no partition's way mask allows",
                 static_cast<unsigned long long>(sb), write.way);
  for (unsigned lower = 0; lower < write.way && lower < alloc_ways_; ++lower) {
    if (!((every >> lower) & 1)) continue;
    auto found = slots_.find(slot_key(write.slice, lower, write.set));
    if (found != slots_.end() && found->second.known && found->second.valid) continue;
    if (!settled) {
      ref_.excuse(Exemption::WAYS_CHANGED);
      break;
    }
    const TagSlot* slot = found != slots_.end() && found->second.known ? &found->second : nullptr;
    const SuperblockState* left = slot ? ref_.superblock(slot->left) : nullptr;
    if (left && !left->resident) {
      // Owned until far memory has acknowledged the write-backs
      if (left->owed_mask() || left->far_open) continue;

      // A fill or merge that owned the way finishes after an uncorrectable
      // tag error (E2), and no port shows when
      if (slot->left_dropped) {
        ref_.excuse(Exemption::UE_OWNER);
        break;
      }
      if (still_owned(write, slot->left, *left)) continue;
    }
    if (left && !left->resident && last_writeback(*left) > left->left)
      checker_.check(false,
                     "superblock 0x%llx allocated in way %u of slice %u set %u while way %u was "
                     "invalid, and superblock 0x%llx left it at cycle %lld with its last "
                     "write-back acknowledged at cycle %lld", static_cast<unsigned long long>(sb),
                     write.way, write.slice, write.set, lower,
                     static_cast<unsigned long long>(slot->left),
                     static_cast<long long>(left->left),
                     static_cast<long long>(last_writeback(*left) + 1));
    else
      checker_.check(false,
                     "superblock 0x%llx allocated in way %u of slice %u set %u while way %u was "
                     "invalid", static_cast<unsigned long long>(sb), write.way, write.slice,
                     write.set, lower);
    break;
  }
}

// Cycle in which the far model raised BVALID for the last write-back of a
// superblock's latest departure, or the departure itself when it owed none
int64_t Env::last_writeback(const SuperblockState& state) {
  int64_t last = state.left;
  for (unsigned sector = 0; sector < 32; ++sector)
    last = std::max(last, state.written_back[sector]);
  return last;
}

// Ownership of a way that a superblock left by a clean-invalidate (section
// 5.3). BREADY is held high, so the B handshake comes in the cycle after
// the far model raises BVALID. A lookup's effects-stage write is seen four
// cycles after its arbitration stage. With no write-back owed the way is
// allowed from the invalidating tag write, unless the clean-invalidate
// waited for an owner of the superblock with requests behind it.
bool Env::still_owned(const TagWrite& write, uint64_t left_sb, const SuperblockState& left) {
  const int64_t last = last_writeback(left);
  int64_t allowed_from = left.left;
  if (last != left.left) {
    const int64_t handshake   = last + 1;
    const int64_t arbitration = cycle_ - 4;

    // Each other victim or cleaned superblock of the slice whose ownership
    // ends meanwhile may hold the release for a cycle
    allowed_from = handshake + RELEASE_DELAY;
    for (const auto& [other_sb, other] : ref_.superblocks()) {
      if (other_sb == left_sb || other.resident || other.slice != write.slice) continue;
      const int64_t end = last_writeback(other);
      if (end >= handshake - 1 && end < arbitration) ++allowed_from;
    }
    if (arbitration < allowed_from) return true;
  }

  // Requests that waited for the superblock are looked up again first, and
  // the way stays owned until the last of them has been
  bool waiting = false;
  for (const auto& host : hosts_)
    host->for_each_open([&](const AxiTxn& txn) {
      const uint64_t span  = uint64_t(txn.beats()) << txn.size;
      const uint64_t first = txn.burst == BURST_WRAP ? txn.addr & ~(span - 1) : txn.addr;
      if (txn.addr_cycle < allowed_from && superblock_of(first) <= left_sb &&
          left_sb <= superblock_of(first + span - 1))
        waiting = true;
    });
  return waiting;
}

// =============================================================================
// Tag entries of a set
// =============================================================================

LineState Env::line_state(unsigned slice, uint32_t line) const {
  return line_probe_.state(slice, line);
}

// A valid line holds the set whose line tag its first entry that checks
// clean carries. Gated ways are not read.
bool Env::line_holds(unsigned slice, uint32_t set, unsigned ways) const {
  if (!dram_tags_) return true;
  const uint32_t line = line_of(set, line_w_);
  if (!line_state(slice, line).valid) return false;
  for (unsigned way = 0; way < ways && way < TagProbe::WAYS; ++way) {
    TagEntry entry = probe_.entry(slice, way, line);
    if (!entry.written || TagProbe::correct(entry, probe_.tag_bits()) == TagCheck::UNCORRECTABLE)
      continue;
    return entry.tag >> (32 - set_w_) == line_tag_of(set, line_w_);
  }
  return false;
}

// The home sector as the DRAM model holds it, every word written, single-bit
// errors corrected as an install corrects them (E10), and none uncorrectable
bool Env::home_block(unsigned slice, uint32_t set, TagBlock* block, std::string* why) const {
  const TagHome   home  = home_of(slice, set, set_w_);
  const HomeWords words = read_home(drams_[home.channel], home);
  char            text[160];
  std::snprintf(text, sizeof text, "at channel %u bank %u row 0x%x column %u", home.channel,
                home.bank, home.row, home.column);
  if (!words.written) {
    if (why) *why = std::string(text) + " not written since reset";
    return false;
  }
  if (words.uncorrectable) {
    if (why) *why = std::string(text) + " holds an uncorrectable word";
    return false;
  }
  *block = decode_tag_block(words.words, stored_tag_bits(line_w_));
  if (!block->spare_zero) {
    if (why) *why = std::string(text) + " has bits set outside its entries and pseudo-LRU";
    return false;
  }
  return true;
}

Env::SetTags Env::set_tags(unsigned slice, uint32_t set, unsigned ways) const {
  SetTags tags;
  if (!dram_tags_ || line_holds(slice, set, ways)) {
    tags.source = dram_tags_ ? TagSource::LINE : TagSource::RAM;
    for (unsigned way = 0; way < TagProbe::WAYS; ++way)
      tags.entries[way] = probe_.entry(slice, way, line_of(set, line_w_));
    return tags;
  }
  tags.source = TagSource::HOME;
  TagBlock block;
  tags.home_ok = home_block(slice, set, &block, &tags.home_problem);
  if (!tags.home_ok) return tags;
  for (unsigned way = 0; way < TagProbe::WAYS; ++way) tags.entries[way] = block.entries[way];
  tags.plru = block.plru;
  return tags;
}

// With tags in DRAM the compare needs the line state of both slices
bool Env::check_line_probe() {
  if (!dram_tags_) return true;
  return checker_.check(line_probe_.complete(), "no monitor of the tag-cache line state is "
                        "attached to both slices, so the tags cannot be compared");
}

// =============================================================================
// Tag backdoor
// =============================================================================

// Host ports and far ports quiet, then time for the tag update buffer
bool Env::wait_idle(int64_t limit) {
  if (!drain(limit)) return false;
  const bool quiet = run_until(
      [this] {
        for (auto& far : fars_)
          if (!far->idle()) return false;
        return true;
      },
      limit, "the far ports to go idle");
  step(IDLE_SETTLE);
  return quiet;
}

// Every enabled way of every set against the model: no superblock twice, the
// RAM holds the newest effects-stage entry, the model's residency, present
// and dirty sectors, and no write-back still owed
bool Env::compare_tags(const char* when, bool cleaned) {
  // A netlist whose tag RAMs no probe binds to skips the compare and says so
  if (options_.netlist && probe_.attached() == 0) {
    std::printf("[%8lld] tag compare %s skipped: no tag RAM of the netlist is probed\n",
                static_cast<long long>(cycle_), when);
    return true;
  }
  if (residency_skipped_) return compare_tag_rams(when, cleaned);
  if (!checker_.check(probe_.complete() && probe_.depth() == num_lines() &&
                          probe_.effects_complete(),
                      "tag probe attached %u RAMs of depth %u and %s, expected %u of depth %u "
                      "and both slices' update buffers",
                      probe_.attached(), probe_.depth(),
                      probe_.effects_complete() ? "both update buffers" : "not both update buffers",
                      TagProbe::SLICES * TagProbe::WAYS, num_lines()))
    return false;
  if (!check_line_probe()) return false;
  const unsigned ways = apb_read(reg::WAY_PWR_STATUS) & 7;
  checker_.check(ways == 1 || ways == 2 || ways == 4, "WAY_PWR_STATUS.ways reads %u", ways);

  std::map<uint64_t, std::string> seen;
  uint64_t valid = 0, wrong = 0, corrected = 0, from_home = 0;
  char place_text[96];
  for (unsigned slice = 0; slice < TagProbe::SLICES; ++slice) {
    for (uint32_t set = 0; set < num_sets(); ++set) {
      SetTags  tags       = set_tags(slice, set, ways);
      unsigned unreadable = 0;
      if (tags.source == TagSource::HOME) {
        ++from_home;

        // A near injection may leave an uncorrectable word in a home (section
        // 13.8). Its ways are installed as tag errors (E9), so they are left
        // out and the others compared.
        const TagHome   home  = home_of(slice, set, set_w_);
        const HomeWords words = read_home(drams_[home.channel], home);
        if (!tags.home_ok && words.written && words.uncorrectable) {
          const TagBlock block = decode_tag_block(words.words, stored_tag_bits(line_w_));
          unreadable           = ways_in_words(words.uncorrectable);
          tags.home_ok         = block.spare_zero;
          std::copy(block.entries, block.entries + TagProbe::WAYS, tags.entries);
        }
        if (!checker_.check(tags.home_ok, "%s: slice %u set %u: home block %s", when, slice, set,
                            tags.home_problem.c_str())) {
          ++wrong;
          continue;
        }
      }
      for (unsigned way = 0; way < ways && way < TagProbe::WAYS; ++way) {
        TagEntry entry = tags.entries[way];
        std::snprintf(place_text, sizeof place_text, "slice %u set %u way %u%s", slice, set, way,
                      tag_source_name(tags.source));
        if (!checker_.check(entry.written, "%s: tag entry %s not written since reset", when,
                            place_text)) {
          ++wrong;
          continue;
        }
        auto slot = slots_.find(slot_key(slice, way, set));
        if ((unreadable >> way) & 1) {
          if (slot != slots_.end() && slot->second.known && slot->second.valid)
            seen.emplace(slot->second.sb, place_text);
          checker_.note("%s: %s lies in an uncorrectable word of the home block, not compared "
                        "(E9)", when, place_text);
          continue;
        }

        // stored entry through SECDED (section 7.1)
        const unsigned injected = slot != slots_.end() ? slot->second.corrupt : 0;
        const TagCheck outcome = TagProbe::correct(entry, probe_.tag_bits());
        if (outcome == TagCheck::UNCORRECTABLE) {
          if (injected == 3) {
            if (slot->second.valid) seen.emplace(slot->second.sb, place_text);
            checker_.note("%s: %s holds an injected or fetched double-bit tag error, not "
                          "compared", when, place_text);
          } else {
            checker_.check(false, "%s: %s holds an uncorrectable tag entry that neither an "
                           "injection nor a fetched block explains", when, place_text);
            ++wrong;
          }
          continue;
        }
        if (outcome == TagCheck::CORRECTED) {
          ++corrected;
          checker_.note("%s: %s holds a single-bit tag error, compared as corrected", when,
                        place_text);
          if (!checker_.check(injected == 1, "%s: %s holds a single-bit tag error that no "
                              "injection explains", when, place_text)) {
            ++wrong;
            continue;
          }
        }

        // every entry carries its set's line tag, valid or not
        if (!checker_.check(entry.tag >> (32 - set_w_) == line_tag_of(set, line_w_),
                            "%s: %s carries line tag 0x%x, expected 0x%x", when, place_text,
                            entry.tag >> (32 - set_w_), line_tag_of(set, line_w_))) {
          ++wrong;
          continue;
        }

        // the update buffer has drained
        const bool known = slot != slots_.end() && slot->second.known;
        const TagEntry expected = known ? slot->second.entry : TagEntry();
        if (!checker_.check(known ? same_entry(entry, expected, probe_.tag_bits())
                                  : !entry.valid && !entry.present && !entry.dirty,
                            "%s: %s holds %s, and the newest effects-stage write is %s", when,
                            place_text, entry_text(entry).c_str(),
                            entry_text(expected).c_str())) {
          ++wrong;
          continue;
        }
        if (!entry.valid) continue;
        if (!checker_.check(!(reserved(set) && way == 3), "%s: %s is way 3 of a reserved set and "
                            "holds a superblock", when, place_text)) {
          ++wrong;
          continue;
        }
        const uint64_t sb = superblock_at(slice, set, tag_of_stored(entry.tag, set_w_));
        ++valid;
        auto twice = seen.emplace(sb, place_text);
        bool good = checker_.check(twice.second, "%s: superblock 0x%llx in two tag entries, %s and %s",
                                   when, static_cast<unsigned long long>(sb),
                                   twice.first->second.c_str(), place_text);
        good = checker_.check(!(entry.dirty & ~entry.present),
                              "%s: %s dirty sectors %s not present", when, place_text,
                              sector_names(entry.dirty & ~entry.present).c_str()) &&
               good;
        const SuperblockState* model = ref_.superblock(sb);
        if (!model || !model->resident || model->slice != slice || model->set != set ||
            model->way != way) {
          checker_.check(false, "%s: %s holds superblock 0x%llx, which the model does not place there",
                         when, place_text, static_cast<unsigned long long>(sb));
          ++wrong;
          continue;
        }
        good = checker_.check(entry.present == model->present && entry.dirty == model->dirty,
                              "%s: %s superblock 0x%llx present 0x%08x dirty 0x%08x, model "
                              "0x%08x and 0x%08x", when, place_text,
                              static_cast<unsigned long long>(sb), entry.present, entry.dirty,
                              model->present, model->dirty) &&
               good;
        good = checker_.check(entry.present == model->installed,
                              "%s: %s superblock 0x%llx present sectors %s were never filled or "
                              "written", when, place_text, static_cast<unsigned long long>(sb),
                              sector_names(entry.present & ~model->installed).c_str()) &&
               good;
        if (cleaned)
          good = checker_.check(entry.dirty == 0, "%s: %s superblock 0x%llx still dirty (0x%08x)",
                                when, place_text, static_cast<unsigned long long>(sb),
                                entry.dirty) &&
                 good;
        wrong += !good;
      }
    }
  }
  if (dram_tags_)
    checker_.note("tag compare %s: %llu of %u sets read from their home blocks", when,
                  static_cast<unsigned long long>(from_home), 2 * num_sets());

  check_claims(CYCLE_NEVER);

  // the model holds nothing that the tags lost, and owes no write-back
  uint64_t resident = 0;
  for (const auto& [sb, model] : ref_.superblocks()) {
    std::string why;
    if (ref_.owed_writebacks(sb, &why)) {
      checker_.check(false, "%s: %s", when, why.c_str());
      ++wrong;
    }
    if (!model.resident) continue;
    ++resident;
    if (!seen.count(sb)) {
      checker_.check(false, "%s: the model holds superblock 0x%llx in slice %u set %u way %u, the "
                     "tags do not",
                     when, static_cast<unsigned long long>(sb), model.slice, model.set, model.way);
      ++wrong;
    }
  }
  checker_.note("tag compare %s: %u ways, %llu valid entries, %llu corrected, %llu resident in "
                "the model, %llu entries wrong, %llu tag writes, %llu allocations, longest "
                "drain %lld cycles, %llu write-backs, %llu clean write-backs, %llu "
                "write-arounds, %llu installs",
                when, ways, static_cast<unsigned long long>(valid),
                static_cast<unsigned long long>(corrected),
                static_cast<unsigned long long>(resident), static_cast<unsigned long long>(wrong),
                static_cast<unsigned long long>(tag_writes_),
                static_cast<unsigned long long>(allocations_),
                static_cast<long long>(longest_drain_),
                static_cast<unsigned long long>(ref_.writebacks()),
                static_cast<unsigned long long>(ref_.clean_writebacks()),
                static_cast<unsigned long long>(ref_.write_arounds()),
                static_cast<unsigned long long>(ref_.installs()));
  return wrong == 0;
}

// =============================================================================
// Netlist without an update buffer
// =============================================================================

// A flattened netlist keeps no tag update buffer for the effects monitor to
// bind to, so the model never learns residency or sector bits. There, the
// checks that need them are counted as skipped and never as passed. An RTL
// run without the monitor fails, because those checks cannot run.
void Env::check_effects_probe() {
  residency_skipped_ = false;
  if (probe_.effects_complete()) return;
  if (!options_.netlist) {
    checker_.check(false, "no monitor of effects-stage tag writes is attached to both update "
                   "buffers, so residency and the tag compare cannot be checked");
    return;
  }
  residency_skipped_ = true;
  if (skip_printed_) return;
  skip_printed_ = true;
  checker_.note("residency, present and dirty, and write-back-once checks, and the tag compare "
                "against the model, skipped on this run: the netlist keeps no tag update "
                "buffer, so no monitor of effects-stage tag writes is attached and the model "
                "cannot follow residency. Data, far image and protocol checks run.");
}

// The tag RAMs alone, where the model has no residency to compare with: every
// entry written since reset and decoding clean, no superblock twice, dirty
// sectors present, and none dirty after a clean
bool Env::compare_tag_rams(const char* when, bool cleaned) {
  ++skipped_.compares;
  checker_.note("tag compare against the model %s skipped: no effects-stage writes seen", when);
  if (!checker_.check(probe_.complete() && probe_.depth() == num_lines(),
                      "tag probe attached %u RAMs of depth %u, expected %u of depth %u",
                      probe_.attached(), probe_.depth(), TagProbe::SLICES * TagProbe::WAYS,
                      num_lines()))
    return false;
  if (!check_line_probe()) return false;
  const unsigned ways = apb_read(reg::WAY_PWR_STATUS) & 7;
  checker_.check(ways == 1 || ways == 2 || ways == 4, "WAY_PWR_STATUS.ways reads %u", ways);

  std::map<uint64_t, std::string> seen;
  uint64_t valid = 0, wrong = 0;
  char place_text[96];
  for (unsigned slice = 0; slice < TagProbe::SLICES; ++slice) {
    for (uint32_t set = 0; set < num_sets(); ++set) {
      const SetTags tags = set_tags(slice, set, ways);
      if (!checker_.check(tags.home_ok, "%s: slice %u set %u: home block %s", when, slice, set,
                          tags.home_problem.c_str())) {
        ++wrong;
        continue;
      }
      for (unsigned way = 0; way < ways && way < TagProbe::WAYS; ++way) {
        TagEntry entry = tags.entries[way];
        std::snprintf(place_text, sizeof place_text, "slice %u set %u way %u%s", slice, set, way,
                      tag_source_name(tags.source));
        bool good = checker_.check(entry.written, "%s: tag entry %s not written since reset",
                                   when, place_text) &&
                    checker_.check(TagProbe::correct(entry, probe_.tag_bits()) == TagCheck::CLEAN,
                                   "%s: %s holds a tag entry that does not decode clean", when,
                                   place_text) &&
                    checker_.check(entry.tag >> (32 - set_w_) == line_tag_of(set, line_w_),
                                   "%s: %s carries line tag 0x%x", when, place_text,
                                   entry.tag >> (32 - set_w_));
        if (good && entry.valid) {
          ++valid;
          const uint64_t sb = superblock_at(slice, set, tag_of_stored(entry.tag, set_w_));
          auto twice = seen.emplace(sb, place_text);
          good = checker_.check(twice.second, "%s: superblock 0x%llx in two tag entries, %s "
                                "and %s", when, static_cast<unsigned long long>(sb),
                                twice.first->second.c_str(), place_text);
          good = checker_.check(!(entry.dirty & ~entry.present),
                                "%s: %s dirty sectors %s not present", when, place_text,
                                sector_names(entry.dirty & ~entry.present).c_str()) &&
                 good;
          good = checker_.check(!(reserved(set) && way == 3), "%s: %s is way 3 of a reserved "
                                "set and holds a superblock", when, place_text) &&
                 good;
          if (cleaned)
            good = checker_.check(entry.dirty == 0, "%s: %s still dirty (0x%08x)", when,
                                  place_text, entry.dirty) &&
                   good;
        }
        wrong += !good;
      }
    }
  }
  checker_.note("tag RAMs %s: %u ways, %llu valid entries, %llu entries wrong", when, ways,
                static_cast<unsigned long long>(valid), static_cast<unsigned long long>(wrong));
  return wrong == 0;
}

void Env::note_skipped_checks() {
  if (!residency_skipped_) return;
  checker_.note("checks skipped with no effects-stage writes seen: %llu drain compares, %llu "
                "far-read present checks, %llu write-completion residency checks, %llu "
                "far-write write-back checks, %llu tag compares against the model",
                static_cast<unsigned long long>(skipped_.drains),
                static_cast<unsigned long long>(skipped_.far_reads),
                static_cast<unsigned long long>(skipped_.completions),
                static_cast<unsigned long long>(skipped_.far_writes),
                static_cast<unsigned long long>(skipped_.compares));
}

// =============================================================================
// Exemption count
// =============================================================================

// The directed eviction, clean and way-shrink tests must end with none
void Env::check_exemptions() {
  static const std::regex free_of_exemptions("evict|victim|clean|shrink|shutdown|maint|walk|"
                                             "^dr01_|^dr07_");
  const bool required = std::regex_search(options_.test, free_of_exemptions);
  std::string text;
  uint64_t total = 0;
  for (unsigned kind = 0; kind < unsigned(Exemption::COUNT); ++kind) {
    const uint64_t count = ref_.excused(Exemption(kind));
    total += count;
    text += (kind ? ", " : "") + std::string(exemption_name(Exemption(kind))) + " " +
            std::to_string(count);
  }
  checker_.note("exemptions used: %s", text.c_str());
  if (required)
    checker_.check(total == 0, "%llu exemptions used in a directed eviction, clean or way "
                   "power test, which must need none", static_cast<unsigned long long>(total));
}

}  // namespace bdz
