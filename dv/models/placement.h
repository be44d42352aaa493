// =============================================================================
// placement.h : address to slice, set, channel, bank and row
// =============================================================================

#pragma once

#include <cstdint>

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
  where.slice = parity64(sb & ((1ull << SB_BITS) - 1));
  where.set   = static_cast<uint32_t>((sb >> 1) ^ (sb >> (set_w + 1))) & set_mask;
  where.tag   = static_cast<uint32_t>(sb >> (set_w + 1));

  // channel within the slice: set[0] and the odd bits of set
  unsigned c = where.set & 1;
  for (unsigned bit = 1; bit < set_w; bit += 2) c ^= (where.set >> bit) & 1;
  where.channel = 2 * where.slice + c;

  // bank: set[4:1] xor the folded high set bits
  unsigned fold = 0;
  for (unsigned bit = 5; bit < set_w; ++bit) fold ^= ((where.set >> bit) & 1) << ((bit - 5) % 4);
  where.bank_base = ((where.set >> 1) & 15) ^ fold;

  where.row_bits = set_w - 5;
  where.row_low  = where.set >> 5;
  return where;
}

}  // namespace bdz
