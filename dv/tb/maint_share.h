// =============================================================================
// maint_share.h : shared pieces of the maintenance slot-share tests
// =============================================================================

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {
namespace maint_share {

using namespace directed;

constexpr unsigned SLICES = 2;
constexpr unsigned WAYS   = 4;

// =============================================================================
// Tag RAM writes
// =============================================================================

// The probe keeps the last word written to every tag entry. A drain is seen
// as a change of that word, so every drain that a test counts must change its
// entry (a new dirty bit, or dirty bits cleared by a clean).
struct RamWrite {
  int64_t  cycle;
  unsigned way;
  uint32_t set;
  TagEntry before;
  TagEntry after;
};

inline bool same_entry(const TagEntry& left, const TagEntry& right) {
  return left.tag == right.tag && left.valid == right.valid && left.present == right.present &&
         left.dirty == right.dirty && left.check == right.check;
}

class RamWatch {
 public:
  explicit RamWatch(Env& env) : env_(env) {}

  bool start() {
    if (!env_.checker().check(TagProbe::active != nullptr, "no tag probe attached"))
      return false;
    for (unsigned slice = 0; slice < SLICES; ++slice) {
      writes_[slice].clear();
      for (unsigned way = 0; way < WAYS; ++way) {
        std::vector<TagEntry>& copy = shadow_[slice * WAYS + way];
        copy.assign(env_.num_sets(), TagEntry());
        for (uint32_t set = 0; set < env_.num_sets(); ++set)
          copy[set] = TagProbe::active->entry(slice, way, set);
      }
    }
    return true;
  }

  // called once per cycle after the edge
  void sample() {
    for (unsigned slice = 0; slice < SLICES; ++slice)
      for (unsigned way = 0; way < WAYS; ++way) {
        std::vector<TagEntry>& copy = shadow_[slice * WAYS + way];
        for (uint32_t set = 0; set < copy.size(); ++set) {
          const TagEntry& now = TagProbe::active->entry(slice, way, set);
          if (same_entry(now, copy[set])) continue;
          writes_[slice].push_back(RamWrite{env_.cycle(), way, set, copy[set], now});
          copy[set] = now;
        }
      }
  }

  const std::vector<RamWrite>& writes(unsigned slice) const { return writes_[slice]; }

 private:
  Env&                                         env_;
  std::array<std::vector<TagEntry>, SLICES * WAYS> shadow_;
  std::array<std::vector<RamWrite>, SLICES>    writes_;
};

// =============================================================================
// Helpers
// =============================================================================

inline bool way_power(Env& env, unsigned target, int64_t limit) {
  if (!env.checker().check(env.apb_write(reg::WAY_PWR_CMD, target), "WAY_PWR_CMD %u refused",
                           target))
    return false;
  const int64_t start = env.cycle();
  uint32_t status = 0;
  do {
    status = env.apb_read(reg::WAY_PWR_STATUS);
  } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - start < limit);
  env.apb_write(reg::IRQ_STATUS, reg::IRQ_PWR_DONE);
  return env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == target,
                             "WAY_PWR_STATUS 0x%x after the command for %u ways", status, target);
}

inline uint32_t slice_sum(Env& env, uint16_t offset) {
  return env.slice_counter(0, offset) + env.slice_counter(1, offset);
}

// One superblock in every set of a slice
inline std::vector<uint64_t> one_per_set(Env& env, unsigned slice, uint64_t from) {
  std::vector<uint64_t> list(env.num_sets(), 0);
  std::vector<bool> taken(env.num_sets(), false);
  unsigned left = env.num_sets();
  for (uint64_t sb = from; left > 0; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice != slice || taken[where.set]) continue;
    taken[where.set] = true;
    list[where.set]  = sb;
    --left;
  }
  return list;
}

// SL_LOOKUP of each slice with the cycle at which its read started. Every
// APB read takes the same number of cycles, so the difference of two start
// cycles is exactly the window between the two counter samples.
struct LookupSample {
  std::array<uint32_t, SLICES> count{};
  std::array<int64_t, SLICES>  cycle{};
};

inline LookupSample sample_lookups(Env& env) {
  LookupSample sample;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    sample.cycle[slice] = env.cycle();
    sample.count[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  }
  return sample;
}

inline int64_t ceil_div(int64_t value, int64_t divisor) {
  return (value + divisor - 1) / divisor;
}

// One resident superblock in way 0 of every set, all sectors present and
// clean, with the other ways empty and enabled
inline std::array<std::vector<uint64_t>, SLICES> fill_way0(Env& env, uint64_t from) {
  std::array<std::vector<uint64_t>, SLICES> sbs = {one_per_set(env, 0, from),
                                                   one_per_set(env, 1, from)};
  if (!way_power(env, 1, 100000)) return sbs;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint64_t sb : sbs[slice])
      for (unsigned quarter = 0; quarter < 4; ++quarter) {
        const unsigned port = 2 * slice + quarter % 2;
        env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a prefill slot");
        env.submit(port, make_read(sb * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                                   quarter, READ_ALLOC));
      }
  settle(env);
  way_power(env, WAYS, 100000);
  return sbs;
}

// Write hits that each set a new dirty bit in another set of way 0. Ports 0
// and 1 feed slice 0 and ports 2 and 3 slice 1, and every set is visited
// before the next sector, so no two writes in the update buffer merge.
struct NewDirtyStream {
  Env&                                      env;
  std::array<std::vector<uint64_t>, SLICES> sbs;
  std::array<unsigned, SLICES>              next{};
  bool                                      ran_out = false;

  void start() {
    next    = {};
    ran_out = false;
    env.on_cycle = [this] { feed(); };
  }

  // one write per sector, the first half of its words
  void feed() {
    const unsigned per_slice = env.num_sets() * SECTORS_PER_SB;
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      const unsigned slice = port / 2;
      while (env.host(port).queued() < 4) {
        if (next[slice] >= per_slice) {
          ran_out = true;
          break;
        }
        const unsigned index  = next[slice]++;
        const uint64_t sb     = sbs[slice][index % sbs[slice].size()];
        const unsigned sector = index / sbs[slice].size();
        env.submit(port, make_write(sector_addr(sb, sector), 0, 5, BURST_INCR, index % 8,
                                    WRITE_ALLOC, env.random()));
      }
    }
  }
};


// =============================================================================
// Slot accounting
// =============================================================================

// Every cycle of a slice is a lookup, a RAM write or idle. Maintenance may
// take at most ceil(n / 8) + 2 of any n consecutive slots (architecture,
// section 2.3.5), its own drains included. The host therefore keeps
// n - ceil(n / 8) - 2 slots for its lookups and the drains it owes. A drain
// owed by the host is one that removes an entry of a host write, or one that
// a host write made useless by merging into the head in a host slot. A
// merge into the head in a maintenance turn is paid by maintenance.
struct HostSlots {
  int64_t  cycles      = 0;
  uint32_t lookups     = 0;
  unsigned host_writes = 0;   // RAM writes of host entries
  unsigned maint_writes = 0;  // RAM writes of maintenance entries
  unsigned kept_in_turn = 0;  // host heads drained in a turn and kept by a merge
  unsigned kept_other   = 0;

  int64_t host_floor() const { return cycles - ceil_div(cycles, 8) - 2; }
  int64_t host_used() const { return int64_t(lookups) + host_writes - kept_in_turn; }
};

// Most frequent cycle phase of the RAM writes in a window. Under a host
// stream that writes no tag, drains happen only in maintenance turns, which
// fall due on one phase of the eight-cycle count.
inline unsigned turn_phase(const std::vector<RamWrite>& writes, int64_t from, int64_t to) {
  std::array<unsigned, 8> count{};
  for (const RamWrite& write : writes)
    if (write.cycle >= from && write.cycle < to) ++count[write.cycle % 8];
  return unsigned(std::max_element(count.begin(), count.end()) - count.begin());
}

// A host entry written by a merge that met its drain is drained twice in a
// row: the word without the merged bit, then the word with it
inline bool kept_head(const std::vector<RamWrite>& writes, size_t index) {
  if (index + 1 >= writes.size()) return false;
  const RamWrite& first = writes[index];
  const RamWrite& next  = writes[index + 1];
  return first.way == next.way && first.set == next.set && first.after.valid &&
         next.after.valid && first.after.tag == next.after.tag &&
         (next.after.dirty & ~first.after.dirty) != 0;
}

inline HostSlots count_slots(const RamWatch& watch, unsigned slice, const LookupSample& before,
                             const LookupSample& after, bool host_way0, int turn) {
  HostSlots slots;
  slots.cycles  = after.cycle[slice] - before.cycle[slice];
  slots.lookups = after.count[slice] - before.count[slice];
  const std::vector<RamWrite>& writes = watch.writes(slice);
  for (size_t index = 0; index < writes.size(); ++index) {
    const RamWrite& write = writes[index];
    if (write.cycle < before.cycle[slice] || write.cycle >= after.cycle[slice]) continue;
    const bool host = host_way0 ? write.way == 0 : write.after.valid;
    if (!host) {
      ++slots.maint_writes;
      continue;
    }
    ++slots.host_writes;
    if (!kept_head(writes, index)) continue;
    if (turn >= 0 && write.cycle % 8 == turn)
      ++slots.kept_in_turn;
    else
      ++slots.kept_other;
  }
  return slots;
}

inline bool check_host_slots(Env& env, const char* test, unsigned slice,
                             const HostSlots& slots) {
  std::printf("%s slice %u: %lld cycles, %u host lookups (7/16 of the cycles is %.1f), %u host "
              "RAM writes, %u maintenance RAM writes, %u heads kept by a merge in a maintenance "
              "turn and %u in other cycles, host slots %lld against at least %lld, measured by "
              "make test\n",
              test, slice, static_cast<long long>(slots.cycles), slots.lookups,
              7.0 * double(slots.cycles) / 16.0, slots.host_writes, slots.maint_writes,
              slots.kept_in_turn, slots.kept_other, static_cast<long long>(slots.host_used()),
              static_cast<long long>(slots.host_floor()));
  return env.checker().check(slots.host_used() >= slots.host_floor(),
                             "slice %u: the host used %lld slots of %lld, below the %lld that "
                             "maintenance must leave it", slice,
                             static_cast<long long>(slots.host_used()),
                             static_cast<long long>(slots.cycles),
                             static_cast<long long>(slots.host_floor()));
}

// =============================================================================
// Traffic
// =============================================================================

// A range of resident clean superblocks with at most three in any set, so
// that they fill ways 1 to 3 beside way 0
inline std::vector<uint64_t> clean_range(Env& env, uint64_t from, unsigned count,
                                         unsigned ways) {
  uint64_t first = from;
  for (;; ++first) {
    std::map<uint64_t, unsigned> per_set;
    bool fits = true;
    for (uint64_t sb = first; sb < first + count && fits; ++sb) {
      const Placement where = place(sb, env.set_w());
      fits = ++per_set[where.slice * env.num_sets() + where.set] <= ways;
    }
    if (fits) break;
  }
  std::vector<uint64_t> range;
  for (uint64_t sb = first; sb < first + count; ++sb) {
    range.push_back(sb);
    const unsigned port = range.size() % HOST_PORTS;
    env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a read slot");
    env.submit(port, sector_read(sector_addr(sb, 1), READ_ALLOC, 0, 3));
  }
  settle(env);
  return range;
}

// Write hits over sectors already dirty, which write no tag, so that the
// host fills S0 without drains of its own
struct DirtyHitStream {
  Env&                                      env;
  std::array<std::vector<uint64_t>, SLICES> sbs;
  unsigned                                  sectors;
  std::array<unsigned, SLICES>              next{};

  void feed() {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      const unsigned slice = port / 2;
      while (env.host(port).queued() < 4) {
        const unsigned index  = next[slice]++;
        const uint64_t sb     = sbs[slice][index % sbs[slice].size()];
        const unsigned sector = (index / sbs[slice].size()) % sectors;
        env.submit(port, make_write(sector_addr(sb, sector), 0, 5, BURST_INCR, index % 8,
                                    WRITE_ALLOC, env.random()));
      }
    }
  }
};

// Sectors 0 to 15 of every way-0 superblock made dirty for the stream
inline void dirty_stream_sectors(Env& env, const std::array<std::vector<uint64_t>, SLICES>& host,
                                 unsigned sectors) {
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint64_t sb : host[slice])
      for (unsigned sector = 0; sector < sectors; sector += 2) {
        const unsigned port = 2 * slice + (sector / 2) % 2;
        env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
        env.submit(port, make_write(sector_addr(sb, sector), 3, 5, BURST_INCR, 1, WRITE_ALLOC,
                                    env.random()));
      }
  settle(env);
}

// Every spacing cycles one slice gets a fresh superblock Y: an allocating
// read of sector 0 with partition 1, whose mask holds way 3 alone, and then
// waiter_count reads of the same sector from all ports while the far read is
// out. The reads join the owner's wait list and replay back to back once the
// fill is done, so S0 takes replays for that many cycles and a maintenance
// turn that falls due in the run stays pending.
struct ReplayRuns {
  Env&                  env;
  uint64_t              next_sb;
  int64_t               spacing = 48;
  unsigned              waiter_count = 24;
  int64_t               waiter_gap = 8;
  unsigned              runs = 0;
  int64_t               origin = 0;
  bool                  stopped = false;
  std::function<bool(uint64_t)> accept;  // superblocks that may carry a run
  std::vector<unsigned> ports;            // owner on the first, all ports if empty
  bool                  own_ports = false;  // the two ports of the run's slice alone
  std::vector<TxnPtr>   owners;
  std::vector<std::vector<TxnPtr>> waiters;

  struct Read {
    int64_t  due;
    unsigned port;
    TxnPtr   txn;
  };
  std::vector<Read> reads;

  void feed() {
    if (!stopped && (env.cycle() - origin) % spacing == 0) {
      const unsigned slice = runs++ % SLICES;
      uint64_t sb = next_sb;
      while (place(sb, env.set_w()).slice != slice || (accept && !accept(sb))) ++sb;
      next_sb = sb + 1;
      TxnPtr owner = sector_read(sector_addr(sb, 0), READ_ALLOC, 1, 0x40);
      env.submit(ports.empty() ? slice * 2 : ports[0], owner);
      owners.push_back(owner);
      waiters.emplace_back();
      for (unsigned index = 0; index < waiter_count; ++index) {
        TxnPtr read = sector_read(sector_addr(sb, 0), NO_ALLOC, 1, uint8_t(0x41 + index % 64));
        unsigned port = ports.empty() ? index % HOST_PORTS : ports[index % ports.size()];
        if (own_ports) port = 2 * slice + index % 2;
        reads.push_back(Read{env.cycle() + waiter_gap, port, read});
        waiters.back().push_back(read);
      }
    }
    for (auto it = reads.begin(); it != reads.end();) {
      if (it->due > env.cycle()) {
        ++it;
        continue;
      }
      env.submit(it->port, it->txn);
      it = reads.erase(it);
    }
  }

  // runs whose waiters all returned after the owner, so all of them waited
  unsigned replayed() const {
    unsigned count = 0;
    for (size_t run = 0; run < owners.size(); ++run) {
      bool waited = owners[run]->done;
      for (const TxnPtr& read : waiters[run])
        waited = waited && read->done && read->first_cycle > owners[run]->first_cycle;
      count += waited;
    }
    return count;
  }
};

}  // namespace maint_share
}  // namespace bdz
