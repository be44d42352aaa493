// =============================================================================
// test_placement.cpp : self-test of tag lines, homes and tag blocks
// =============================================================================

#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "models/placement.h"

using namespace bdz;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& why = "") {
  if (condition) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s%s%s\n", name.c_str(), why.empty() ? "" : ": ", why.c_str());
}

struct Build {
  const char* name;
  unsigned    set_w;
  unsigned    line_w;
};

// Set and way held at a channel, bank and row, undoing section 4.3 of the
// specification step by step
bool set_of_row(unsigned channel, unsigned bank, uint32_t row, unsigned set_w, uint32_t* set,
                unsigned* way) {
  const unsigned row_bits = set_w - 5;
  *way                    = row >> row_bits;
  if (*way > 3) return false;
  const uint32_t high = row & ((1u << row_bits) - 1);
  uint32_t       fold = 0;
  for (unsigned group = 0; group * 4 < row_bits; ++group) fold ^= (high >> (4 * group)) & 15;
  uint32_t value = (high << 5) | ((((bank + 16 - 4 * *way) & 15) ^ fold) << 1);
  unsigned parity = 0;
  for (unsigned bit = 1; bit < set_w; bit += 2) parity ^= (value >> bit) & 1;
  *set = value | ((channel & 1) ^ parity);
  return true;
}

// =============================================================================
// Homes
// =============================================================================

void test_homes(const Build& build) {
  const unsigned set_w    = build.set_w;
  const unsigned sets     = 1u << set_w;
  const unsigned rows     = sets / 8;
  const std::string label = build.name;

  std::vector<bool> taken(size_t(4) * 16 * rows * 32, false);
  std::vector<bool> tag_row(size_t(4) * 16 * rows, false);
  uint64_t shared = 0, outside = 0, twice = 0, wrong_inverse = 0, not_reserved = 0;
  uint64_t group_apart = 0;
  for (unsigned slice = 0; slice < 2; ++slice) {
    for (uint32_t set = 0; set < sets; ++set) {
      const TagHome  home = home_of(slice, set, set_w);
      const unsigned own  = 2 * slice + channel_bit_of(set, set_w);
      shared += home.channel == own;
      outside += home.channel / 2 != slice || home.row >= rows || home.bank >= 16 ||
                 home.column >= 32;
      if (home.row >= rows) continue;

      // a way-3 row of a reserved set of the same slice
      uint32_t held = 0;
      unsigned way  = 0;
      const bool placed = set_of_row(home.channel, home.bank, home.row, set_w, &held, &way);
      not_reserved += !placed || way != 3 || !reserved_set(held, set_w, build.line_w) ||
                      held != home.reserved;

      const size_t at = ((size_t(home.channel) * 16 + home.bank) * rows + home.row) * 32 +
                        home.column;
      twice += taken[at];
      taken[at] = true;
      tag_row[at / 32] = true;

      unsigned back_slice = 9;
      uint32_t back_set   = ~0u;
      wrong_inverse += !set_of_home(home.channel, home.bank, home.row, home.column, set_w,
                                    &back_slice, &back_set) ||
                       back_slice != slice || back_set != set;

      // the set of the neighbouring group with the same channel (s[5] and
      // s[0] flipped) shares the tag row, at the column of the other half
      const TagHome pair = home_of(slice, set ^ 33, set_w);
      group_apart += pair.channel != home.channel || pair.bank != home.bank ||
                     pair.row != home.row || pair.column != (home.column ^ 16);
    }
  }
  check(shared == 0, label + " home never in the set's own channel", std::to_string(shared));
  check(outside == 0, label + " home inside the slice and the stack", std::to_string(outside));
  check(not_reserved == 0, label + " home in a way-3 row of a reserved set",
        std::to_string(not_reserved));
  check(twice == 0, label + " no two sets share a home", std::to_string(twice));
  check(wrong_inverse == 0, label + " inverse returns the set", std::to_string(wrong_inverse));
  check(group_apart == 0, label + " neighbouring groups share a tag row",
        std::to_string(group_apart));

  // onto: every column of every reserved set's way-3 row is a home
  uint64_t uncovered = 0, reserved_rows = 0;
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint32_t set = 0; set < sets; ++set) {
      if (!reserved_set(set, set_w, build.line_w)) continue;
      ++reserved_rows;
      const unsigned channel = 2 * slice + channel_bit_of(set, set_w);
      const size_t   row_at  = (size_t(channel) * 16 + bank_of(set, 3, set_w)) * rows +
                            row_of(set, 3, set_w);
      for (unsigned column = 0; column < 32; ++column) uncovered += !taken[row_at * 32 + column];
    }
  check(reserved_rows == 2u * (sets >> 5), label + " one reserved set in 32");
  check(uncovered == 0, label + " every tag row column is a home", std::to_string(uncovered));

  uint64_t per_channel[4] = {};
  for (size_t at = 0; at < tag_row.size(); ++at) per_channel[at / (16 * size_t(rows))] += tag_row[at];
  for (unsigned channel = 0; channel < 4; ++channel)
    check(per_channel[channel] == (sets >> 6),
          label + " channel " + std::to_string(channel) + " tag rows",
          std::to_string(per_channel[channel]));

  check(!set_of_home(0, 0, 0, 0, set_w, nullptr, nullptr), label + " a data row is no home");
}

// =============================================================================
// Lines and streams
// =============================================================================

void test_lines(const Build& build) {
  const std::string label = build.name;
  std::mt19937_64   rng(7);
  bool              round_trip = true, widths = true;
  for (unsigned index = 0; index < 10000; ++index) {
    const uint64_t  sb    = rng() & ((1ull << SB_BITS) - 1);
    const Placement where = place(sb, build.set_w);
    const uint32_t  line  = line_of(where.set, build.line_w);
    const uint32_t  field = stored_tag_of(where.set, where.tag, build.set_w, build.line_w);
    widths &= line < (1u << build.line_w) &&
              (field >> stored_tag_bits(build.line_w)) == 0;
    round_trip &= set_of_stored(line, field, build.set_w, build.line_w) == where.set &&
                  tag_of_stored(field, build.set_w) == where.tag &&
                  line_tag_of(where.set, build.line_w) == field >> (32 - build.set_w);
  }
  check(widths, label + " line and stored tag widths");
  check(round_trip, label + " set and tag rebuilt from line and stored tag");

  // A stream in one slice visits every pair once, in order
  bool     stream = true;
  uint64_t sb     = rng() & ((1ull << SB_BITS) - 1);
  for (unsigned index = 0; index < 1000; ++index) {
    const uint64_t next = next_superblock_in_slice(sb);
    stream &= place(next, build.set_w).slice == place(sb, build.set_w).slice &&
              (next >> 1) == (((sb >> 1) + 1) & 0xFFFFFFFFull);
    sb = next;
  }
  check(stream, label + " next superblock in the slice");
  const uint64_t top = (1ull << SB_BITS) - 1;
  check(next_superblock_in_slice(top) >> 1 == 0, label + " stream wraps at the top pair");
}

// =============================================================================
// Tag blocks
// =============================================================================

void test_blocks(const Build& build) {
  const std::string label    = build.name;
  const unsigned    tag_bits = stored_tag_bits(build.line_w);
  std::mt19937_64   rng(11);

  bool round_trip = true, layout = true;
  for (unsigned index = 0; index < 2000; ++index) {
    TagBlock block;
    for (TagEntry& entry : block.entries) {
      entry.written = true;
      entry.valid   = rng() & 1;
      entry.tag     = uint32_t(rng()) & ((1u << tag_bits) - 1);
      entry.present = uint32_t(rng());
      entry.dirty   = uint32_t(rng()) & entry.present;
      entry.check   = TagProbe::check_bits(entry, tag_bits);
    }
    block.plru = rng() & 7;
    uint64_t words[TAG_BLOCK_WORDS];
    encode_tag_block(block, tag_bits, words);
    const TagBlock back = decode_tag_block(words, tag_bits);
    round_trip &= back.plru == block.plru && back.spare_zero;
    for (unsigned way = 0; way < 4; ++way) {
      const TagEntry& entry = back.entries[way];
      TagEntry        copy  = entry;
      round_trip &= entry.valid == block.entries[way].valid &&
                    entry.tag == block.entries[way].tag &&
                    entry.present == block.entries[way].present &&
                    entry.dirty == block.entries[way].dirty &&
                    entry.check == block.entries[way].check &&
                    TagProbe::correct(copy, tag_bits) == TagCheck::CLEAN;

      // entry w in words 2w and 2w+1: dirty low, present high, then valid
      layout &= uint32_t(words[2 * way]) == block.entries[way].dirty &&
                uint32_t(words[2 * way] >> 32) == block.entries[way].present &&
                (words[2 * way + 1] & 1) == block.entries[way].valid &&
                ((words[2 * way + 1] >> 1) & ((1ull << tag_bits) - 1)) == block.entries[way].tag;
    }
    layout &= ((words[1] >> 56) & 7) == block.plru;
  }
  check(round_trip, label + " block round trip");
  check(layout, label + " entry and pseudo-LRU bit positions");

  // a spare bit, and a flipped entry bit
  TagBlock block = invalid_tag_block((1u << build.set_w) - 3, build.set_w, build.line_w);
  uint64_t words[TAG_BLOCK_WORDS];
  encode_tag_block(block, tag_bits, words);
  words[7] |= 1ull << 63;
  check(!decode_tag_block(words, tag_bits).spare_zero, label + " spare bit seen");
  words[7] &= ~(1ull << 63);
  words[1] |= 1ull << 59;
  check(!decode_tag_block(words, tag_bits).spare_zero, label + " bit above pseudo-LRU is spare");
  words[1] &= ~(1ull << 59);
  words[4] ^= 1ull << 40;
  TagEntry flipped = decode_tag_block(words, tag_bits).entries[2];
  check(TagProbe::correct(flipped, tag_bits) == TagCheck::CORRECTED && flipped.present == 0,
        label + " single flip in entry 2 corrected");

  // the initialization block carries the line tag in every entry
  const uint32_t set     = (1u << build.set_w) - 3;
  const TagBlock initial = invalid_tag_block(set, build.set_w, build.line_w);
  bool           good    = initial.plru == 0;
  for (TagEntry entry : initial.entries)
    good &= !entry.valid && !entry.present && !entry.dirty &&
            set_of_stored(line_of(set, build.line_w), entry.tag, build.set_w, build.line_w) == set &&
            TagProbe::correct(entry, tag_bits) == TagCheck::CLEAN;
  check(good, label + " invalid block carries the line tag");
  check(tag_entry_bits(tag_bits) == 73 + tag_bits, label + " entry width");
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main() {
  const Build builds[] = {{"4 GiB", 18, 14}, {"small tag cache", 12, 8}};
  for (const Build& build : builds) {
    test_homes(build);
    test_lines(build);
    test_blocks(build);
  }

  // released placement of the default build, worked example of section 4.4
  const Placement example = place(0x13C96DA62ull, 14);
  check(example.slice == 1 && example.set == 0x141C && example.tag == 0x2792D &&
            example.channel == 3 && example.bank(2) == 12 && example.row(2) == 0x4A0,
        "worked example of the default build");
  check(tag_entry_bits(stored_tag_bits(14)) == 91, "4 GiB entry is 91 bits");
  check(!reserved_set(0x3FFF, 14, 14), "no reserved set with tags in SRAM");

  std::printf("placement: %d passed, %d failed\n", passed, failed);
  return failed > 0 ? 1 : 0;
}
