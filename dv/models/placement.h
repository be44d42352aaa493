// =============================================================================
// placement.h : address to slice, set, channel, bank and row
// =============================================================================

#pragma once

#include <cstdint>

#include "tb/tag_probe.h"

namespace bdz {

// =============================================================================
// Address fields
// =============================================================================

constexpr unsigned SECTOR_BYTES      = 64;
constexpr unsigned SUPERBLOCK_BYTES  = 2048;
constexpr unsigned SECTORS_PER_SB    = 32;
constexpr unsigned SB_BITS           = 33;
constexpr unsigned ADDR_BITS         = 44;
constexpr uint64_t ADDR_MASK         = (1ull << ADDR_BITS) - 1;

inline uint64_t superblock_of(uint64_t addr) { return (addr & ADDR_MASK) >> 11; }
inline unsigned sector_index_of(uint64_t addr) { return (addr >> 6) & 31; }
inline uint64_t sector_base(uint64_t addr) { return addr & ADDR_MASK & ~uint64_t(63); }

inline unsigned parity64(uint64_t value) { return __builtin_parityll(value); }

// =============================================================================
// Channel, bank and row of a set
// =============================================================================

// channel within the slice: set[0] and the odd bits of set
inline unsigned channel_bit_of(uint32_t set, unsigned set_w) {
  unsigned c = set & 1;
  for (unsigned bit = 1; bit < set_w; bit += 2) c ^= (set >> bit) & 1;
  return c;
}

// 4-bit groups of set[S-1:5] folded by XOR
inline unsigned bank_fold_of(uint32_t set, unsigned set_w) {
  unsigned fold = 0;
  for (unsigned bit = 5; bit < set_w; ++bit) fold ^= ((set >> bit) & 1) << ((bit - 5) % 4);
  return fold;
}

inline unsigned bank_of(uint32_t set, unsigned way, unsigned set_w) {
  return ((((set >> 1) & 15) ^ bank_fold_of(set, set_w)) + 4 * way) & 15;
}

inline uint32_t row_of(uint32_t set, unsigned way, unsigned set_w) {
  return (way << (set_w - 5)) | (set >> 5);
}

// =============================================================================
// Placement of a superblock
// =============================================================================

struct Placement {
  unsigned slice;
  uint32_t set;
  uint32_t tag;
  unsigned channel;
  unsigned bank_base;
  unsigned row_bits;
  uint32_t row_low;

  unsigned bank(unsigned way) const { return (bank_base + 4 * way) & 15; }
  unsigned row(unsigned way) const { return (way << row_bits) | row_low; }
};

// set_w = log2(NUM_SETS)
inline Placement place(uint64_t sb, unsigned set_w) {
  Placement where{};
  const uint32_t set_mask = (1u << set_w) - 1;
  where.slice     = parity64(sb & ((1ull << SB_BITS) - 1));
  where.set       = static_cast<uint32_t>((sb >> 1) ^ (sb >> (set_w + 1))) & set_mask;
  where.tag       = static_cast<uint32_t>(sb >> (set_w + 1));
  where.channel   = 2 * where.slice + channel_bit_of(where.set, set_w);
  where.bank_base = bank_of(where.set, 0, set_w);
  where.row_bits  = set_w - 5;
  where.row_low   = where.set >> 5;
  return where;
}

// Next superblock of a unit-stride stream in the same slice: the member of
// pair SB[32:1] + 1 whose parity gives the slice
inline uint64_t next_superblock_in_slice(uint64_t sb) {
  const unsigned slice = parity64(sb & ((1ull << SB_BITS) - 1));
  const uint64_t pair  = ((sb >> 1) + 1) & ((1ull << (SB_BITS - 1)) - 1);
  return (pair << 1) | (slice ^ parity64(pair));
}

// =============================================================================
// Tag cache lines
// =============================================================================

// line_w = log2(min(NUM_SETS, TAG_CACHE_SETS)); tags are in DRAM when it is
// below set_w
inline bool dram_tags(unsigned set_w, unsigned line_w) { return line_w < set_w; }

inline uint32_t line_of(uint32_t set, unsigned line_w) { return set & ((1u << line_w) - 1); }
inline uint32_t line_tag_of(uint32_t set, unsigned line_w) { return set >> line_w; }

// The stored tag field is {line tag, tag}, 32 - line_w bits
inline unsigned stored_tag_bits(unsigned line_w) { return 32 - line_w; }

inline uint32_t stored_tag_of(uint32_t set, uint32_t tag, unsigned set_w, unsigned line_w) {
  return (line_tag_of(set, line_w) << (32 - set_w)) | tag;
}

inline uint32_t set_of_stored(uint32_t line, uint32_t stored, unsigned set_w, unsigned line_w) {
  return ((stored >> (32 - set_w)) << line_w) | line;
}

inline uint32_t tag_of_stored(uint32_t stored, unsigned set_w) {
  return stored & ((1u << (32 - set_w)) - 1);
}

// Way 3 of a set whose top five bits are ones holds tag blocks
inline bool reserved_set(uint32_t set, unsigned set_w, unsigned line_w) {
  return dram_tags(set_w, line_w) && (set >> (set_w - 5)) == 31;
}

// =============================================================================
// Home of a set's tag block
// =============================================================================

struct TagHome {
  unsigned channel;
  unsigned bank;
  uint32_t row;
  unsigned column;
  uint32_t reserved;  // reserved set whose way-3 row holds the block
};

// The block goes to the other channel of the slice, into the way-3 row of
// the reserved set that carries s[S-1:6], at column s[5:1]
inline TagHome home_of(unsigned slice, uint32_t set, unsigned set_w) {
  const unsigned other = channel_bit_of(set, set_w) ^ 1;
  uint32_t reserved    = (31u << (set_w - 5)) | ((set >> 6) << 1);
  reserved |= channel_bit_of(reserved, set_w) ^ other;

  TagHome home;
  home.channel  = 2 * slice + other;
  home.bank     = bank_of(reserved, 3, set_w);
  home.row      = row_of(reserved, 3, set_w);
  home.column   = (set >> 1) & 31;
  home.reserved = reserved;
  return home;
}

// Set whose block lives at a DRAM location, false if none does
inline bool set_of_home(unsigned channel, unsigned bank, uint32_t row, unsigned column,
                        unsigned set_w, unsigned* slice, uint32_t* set) {
  const unsigned row_bits = set_w - 5;
  const uint32_t high     = row & ((1u << row_bits) - 1);
  if (channel >= 4 || bank >= 16 || column >= 32 || (row >> row_bits) != 3 ||
      (high >> (row_bits - 5)) != 31)
    return false;

  // reserved set from the row and bank, its set[0] from the channel
  const unsigned home_bit = channel & 1;
  uint32_t reserved = (high << 5) | ((((bank - 12) & 15) ^ bank_fold_of(high << 5, set_w)) << 1);
  reserved |= channel_bit_of(reserved, set_w) ^ home_bit;

  uint32_t value = (((reserved >> 1) & ((1u << (set_w - 6)) - 1)) << 6) | (column << 1);
  value |= channel_bit_of(value, set_w) ^ home_bit ^ 1;
  *slice = channel >> 1;
  *set   = value;
  return true;
}

// =============================================================================
// Tag block
// =============================================================================

// One 64-byte sector: entry w at bits [128 w +: E] as the tag RAM stores it,
// check bits included, and the pseudo-LRU bits at [120 +: 3]. Bit i of the
// block is bit i % 64 of word i / 64, and word k is word k % 4 of beat k / 4.
constexpr unsigned TAG_BLOCK_WORDS = 8;
constexpr unsigned TAG_BLOCK_PLRU  = 120;

struct TagBlock {
  TagEntry entries[4];
  unsigned plru       = 0;
  bool     spare_zero = true;  // every bit outside entries and pseudo-LRU is zero
};

inline unsigned tag_entry_bits(unsigned tag_bits) { return TagProbe::FIXED_BITS + tag_bits; }

inline TagBlock decode_tag_block(const uint64_t words[TAG_BLOCK_WORDS], unsigned tag_bits) {
  TagBlock       block;
  const unsigned width = tag_entry_bits(tag_bits);
  for (unsigned way = 0; way < 4; ++way) {
    uint64_t       pair[2] = {words[2 * way], words[2 * way + 1]};
    const uint32_t code[4] = {uint32_t(pair[0]), uint32_t(pair[0] >> 32), uint32_t(pair[1]),
                              uint32_t(pair[1] >> 32)};
    block.entries[way]     = TagProbe::decode(code, tag_bits);
    if (way == 0) block.plru = unsigned(pair[1] >> (TAG_BLOCK_PLRU - 64)) & 7;

    // clear the code word and pseudo-LRU, then anything left is spare
    pair[1] &= ~(uint64_t(way == 0 ? 7 : 0) << (TAG_BLOCK_PLRU - 64));
    pair[0] = 0;
    if (width >= 128) pair[1] = 0;
    else pair[1] &= ~((1ull << (width - 64)) - 1);
    block.spare_zero = block.spare_zero && pair[1] == 0;
  }
  return block;
}

inline void encode_tag_block(const TagBlock& block, unsigned tag_bits,
                             uint64_t words[TAG_BLOCK_WORDS]) {
  for (unsigned word = 0; word < TAG_BLOCK_WORDS; ++word) words[word] = 0;
  for (unsigned way = 0; way < 4; ++way) {
    const TagEntry& entry = block.entries[way];
    const uint64_t  low   = (uint64_t(entry.present) << 32) | entry.dirty;
    const uint64_t  tag   = entry.tag & ((1ull << tag_bits) - 1);
    uint64_t high = uint64_t(entry.valid) | (tag << 1) | (uint64_t(entry.check) << (1 + tag_bits));
    words[2 * way]     = low;
    words[2 * way + 1] = high;
  }
  words[1] |= uint64_t(block.plru & 7) << (TAG_BLOCK_PLRU - 64);
}

// Block written at initialization: four invalid entries that carry the line
// tag, with good check bits, and pseudo-LRU zero
inline TagBlock invalid_tag_block(uint32_t set, unsigned set_w, unsigned line_w) {
  TagBlock       block;
  const unsigned tag_bits = stored_tag_bits(line_w);
  for (TagEntry& entry : block.entries) {
    entry.written = true;
    entry.tag     = stored_tag_of(set, 0, set_w, line_w);
    entry.check   = TagProbe::check_bits(entry, tag_bits);
  }
  return block;
}

}  // namespace bdz
