// =============================================================================
// tests_dt.h : tag-cache geometry, homes and probes for DRAM-tag tests
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <unordered_map>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {
namespace tag_cache {

using namespace directed;

// =============================================================================
// Registers of DRAM-tag builds
// =============================================================================

constexpr uint16_t SL_LINE_HIT      = 0x28;
constexpr uint16_t SL_LINE_MISS     = 0x2C;
constexpr uint16_t SL_LINE_WB       = 0x30;
constexpr uint16_t SL_LINE_NEXT     = 0x34;
constexpr uint32_t CONFIG_DRAM_TAGS = 1u << 16;
constexpr uint32_t IRQ_LINE_LOST    = 1u << 7;
constexpr unsigned ERR_LINE_LOST    = 6;
constexpr uint16_t T_REFI           = reg::T_RCD + 4 * 13;

constexpr unsigned SLICES       = 2;
constexpr unsigned WAYS         = 4;
constexpr unsigned LINE_ENTRIES = 4;
constexpr unsigned DATA_ENTRIES = 60;

// =============================================================================
// Geometry
// =============================================================================

struct Geometry {
  unsigned set_w     = 0;
  unsigned line_w    = 0;
  bool     dram_tags = false;

  uint32_t sets() const { return 1u << set_w; }
  uint32_t lines() const { return 1u << line_w; }
  unsigned tag_w() const { return 32 - line_w; }
  uint32_t line_of(uint32_t set) const { return set & (lines() - 1); }
  uint32_t line_tag(uint32_t set) const { return set >> line_w; }
  uint32_t set_of(uint32_t line, uint32_t line_tag) const { return (line_tag << line_w) | line; }
  bool reserved(uint32_t set) const { return (set >> (set_w - 5)) == 31; }
};

// Reset with quiet host timing, then CONFIG. A build with tags in SRAM fails
// here, because none of these cases exist in it.
inline bool dt_begin(Env& env, Geometry& geometry) {
  if (!begin(env)) return false;
  const uint32_t config = env.apb_read(reg::CONFIG);
  geometry.set_w     = config & 31;
  geometry.line_w    = (config >> 8) & 31;
  geometry.dram_tags = config & CONFIG_DRAM_TAGS;
  if (!env.checker().check(geometry.dram_tags, "needs a DRAM-tag build: CONFIG reads 0x%08x, "
                           "dram_tags is 0", config))
    return false;
  return env.checker().check(geometry.set_w == env.set_w() && geometry.set_w >= 12 &&
                                 geometry.line_w >= 8 && geometry.line_w < geometry.set_w,
                             "CONFIG reads 0x%08x: set_w %u and line_w %u are no DRAM-tag build",
                             config, geometry.set_w, geometry.line_w);
}

// The worked example of the 4 GiB build, which keeps home_of honest
inline bool check_home_example(Env& env) {
  const TagHome home = home_of(1, 0x34AA3, 18);
  return env.checker().check(home.channel == 2 && home.bank == 7 && home.row == 0x7FD2 &&
                                 home.column == 17,
                             "home of set 0x3_4AA3 computed as channel %u bank %u row 0x%x col "
                             "%u, the worked example gives 2, 7, 0x7FD2, 17",
                             home.channel, home.bank, home.row, home.column);
}

inline bool tag_row(unsigned row, unsigned set_w) {
  return ((row >> (set_w - 10)) & 0x7F) == 0x7F;
}

// Superblocks of a set, tags counted upwards from a start
inline std::vector<uint64_t> set_superblocks(Env& env, unsigned slice, uint32_t set,
                                             unsigned count, uint32_t first_tag) {
  std::vector<uint64_t> list;
  for (uint32_t tag = first_tag; list.size() < count; ++tag)
    list.push_back(env.superblock_at(slice, set, tag));
  return list;
}

// =============================================================================
// Counters
// =============================================================================

struct LineCounters {
  std::array<uint32_t, SLICES> hit{}, miss{}, wb{}, next{};

  uint32_t all(const std::array<uint32_t, SLICES>& count) const { return count[0] + count[1]; }
};

inline LineCounters line_counters(Env& env) {
  LineCounters counters;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    counters.hit[slice]  = env.slice_counter(slice, SL_LINE_HIT);
    counters.miss[slice] = env.slice_counter(slice, SL_LINE_MISS);
    counters.wb[slice]   = env.slice_counter(slice, SL_LINE_WB);
    counters.next[slice] = env.slice_counter(slice, SL_LINE_NEXT);
  }
  return counters;
}

inline LineCounters operator-(const LineCounters& after, const LineCounters& before) {
  LineCounters delta;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    delta.hit[slice]  = after.hit[slice] - before.hit[slice];
    delta.miss[slice] = after.miss[slice] - before.miss[slice];
    delta.wb[slice]   = after.wb[slice] - before.wb[slice];
    delta.next[slice] = after.next[slice] - before.next[slice];
  }
  return delta;
}

// =============================================================================
// Block commands
// =============================================================================

// Requests and column commands at the homes of tag blocks, each named by its
// slice and set. A tag row is a way-3 row of a reserved set, so no data
// sector is ever placed there, and a command in one that is no home fails.
class BlockWatch {
 public:
  struct Command {
    int64_t  cycle;
    bool     write;
    bool     request;  // entry into the channel queue, else the column command
    unsigned slice;
    uint32_t set;
  };

  BlockWatch(Env& env, const Geometry& geometry) : env_(env), set_w_(geometry.set_w) {
    for (unsigned slice = 0; slice < SLICES; ++slice)
      for (uint32_t set = 0; set < geometry.sets(); ++set)
        homes_[key(home_of(slice, set, set_w_))] = (uint64_t(slice) << 32) | set;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      saved_[channel] = env_.dram(channel).on_column;
      env_.dram(channel).on_column = [this, channel](bool write, unsigned bank, unsigned row,
                                                     unsigned col) {
        if (saved_[channel]) saved_[channel](write, bank, row, col);
        take(channel, write, false, bank, row, col);
      };
    }
    if (ChannelProbe::active) {
      saved_request_ = ChannelProbe::active->on_request;
      ChannelProbe::active->on_request = [this](unsigned channel, bool write, unsigned bank,
                                                unsigned row, unsigned col) {
        if (saved_request_) saved_request_(channel, write, bank, row, col);
        take(channel, write, true, bank, row, col);
      };
    }
  }
  BlockWatch(const BlockWatch&) = delete;
  BlockWatch& operator=(const BlockWatch&) = delete;
  ~BlockWatch() {
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      env_.dram(channel).on_column = saved_[channel];
    if (ChannelProbe::active) ChannelProbe::active->on_request = saved_request_;
  }

  const std::vector<Command>& commands() const { return commands_; }
  bool requests_seen() const { return requests_seen_; }

  // column commands of one kind, of a slice or of one set, from a cycle on
  unsigned count(bool write, int slice = -1, int64_t set = -1, int64_t from = 0) const {
    unsigned total = 0;
    for (const Command& command : commands_)
      total += !command.request && command.write == write && command.cycle >= from &&
               (slice < 0 || command.slice == unsigned(slice)) &&
               (set < 0 || command.set == uint32_t(set));
    return total;
  }

  // cycle of the first such event at or after a cycle, -1 if none
  int64_t first(bool write, bool request, unsigned slice, uint32_t set, int64_t from) const {
    for (const Command& command : commands_)
      if (command.write == write && command.request == request && command.slice == slice &&
          command.set == set && command.cycle >= from)
        return command.cycle;
    return -1;
  }

 private:
  static uint64_t key(const TagHome& home) {
    return (uint64_t(home.channel) << 40) | (uint64_t(home.bank) << 32) |
           (uint64_t(home.row) << 8) | home.column;
  }

  void take(unsigned channel, bool write, bool request, unsigned bank, unsigned row,
            unsigned col) {
    if (!tag_row(row, set_w_)) return;
    requests_seen_ = requests_seen_ || request;
    const auto found = homes_.find(key(TagHome{channel, bank, row, col, 0}));
    if (!env_.checker().check(found != homes_.end(), "channel %u: %s %s in tag row 0x%x bank "
                              "%u col %u, which is no home", channel, write ? "WR" : "RD",
                              request ? "request" : "command", row, bank, col))
      return;
    commands_.push_back(Command{env_.cycle(), write, request, unsigned(found->second >> 32),
                                uint32_t(found->second)});
  }

  Env&                                    env_;
  unsigned                                set_w_;
  std::unordered_map<uint64_t, uint64_t>  homes_;
  std::vector<Command>                    commands_;
  bool                                    requests_seen_ = false;
  std::function<void(bool, unsigned, unsigned, unsigned)> saved_[CHANNELS];
  std::function<void(unsigned, bool, unsigned, unsigned, unsigned)> saved_request_;
};

// Each line fill reads its block once and each line write-back writes it
// once, so at a quiet point the block commands since a sample must equal the
// counters of the same span
inline void check_block_counts(Env& env, const BlockWatch& watch, const LineCounters& delta,
                               int64_t from, const char* when) {
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const unsigned reads  = watch.count(false, int(slice), -1, from);
    const unsigned writes = watch.count(true, int(slice), -1, from);
    std::printf("%s, slice %u: SL_LINE_HIT %u, SL_LINE_MISS %u, SL_LINE_NEXT %u, SL_LINE_WB %u, "
                "block RD %u, block WR %u\n",
                when, slice, delta.hit[slice], delta.miss[slice], delta.next[slice],
                delta.wb[slice], reads, writes);
    env.checker().check(reads == delta.miss[slice] + delta.next[slice],
                        "%s, slice %u: %u block reads against SL_LINE_MISS %u plus SL_LINE_NEXT "
                        "%u", when, slice, reads, delta.miss[slice], delta.next[slice]);
    env.checker().check(writes == delta.wb[slice], "%s, slice %u: %u block writes against "
                        "SL_LINE_WB %u", when, slice, writes, delta.wb[slice]);
  }
}

// =============================================================================
// Traffic
// =============================================================================

// Every sector of a superblock made present by allocating reads
inline void make_resident(Env& env, uint64_t sb, unsigned port, uint8_t user = 0) {
  for (unsigned quarter = 0; quarter < 4; ++quarter) {
    TxnPtr read = make_read(sb * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                            uint8_t(0x20 + quarter), READ_ALLOC);
    read->user = user;
    env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a read slot");
    env.submit(port, read);
  }
}

inline bool done_by(const TxnPtr& txn, int64_t cycle) {
  return txn->done && txn->done_cycle <= cycle;
}

inline int64_t latency(const TxnPtr& txn) { return txn->done_cycle - txn->addr_cycle; }

}  // namespace tag_cache
}  // namespace bdz
