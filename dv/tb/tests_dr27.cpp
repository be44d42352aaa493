// =============================================================================
// tests_dr27.cpp : maintenance turns, owed drains and the host share
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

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

bool same_entry(const TagEntry& left, const TagEntry& right) {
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

bool way_power(Env& env, unsigned target, int64_t limit) {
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

uint32_t slice_sum(Env& env, uint16_t offset) {
  return env.slice_counter(0, offset) + env.slice_counter(1, offset);
}

// One superblock in every set of a slice
std::vector<uint64_t> one_per_set(Env& env, unsigned slice, uint64_t from) {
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

LookupSample sample_lookups(Env& env) {
  LookupSample sample;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    sample.cycle[slice] = env.cycle();
    sample.count[slice] = env.slice_counter(slice, reg::SL_LOOKUP);
  }
  return sample;
}

int64_t ceil_div(int64_t value, int64_t divisor) { return (value + divisor - 1) / divisor; }

// One resident superblock in way 0 of every set, all sectors present and
// clean, with the other ways empty and enabled
std::array<std::vector<uint64_t>, SLICES> fill_way0(Env& env, uint64_t from) {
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
unsigned turn_phase(const std::vector<RamWrite>& writes, int64_t from, int64_t to) {
  std::array<unsigned, 8> count{};
  for (const RamWrite& write : writes)
    if (write.cycle >= from && write.cycle < to) ++count[write.cycle % 8];
  return unsigned(std::max_element(count.begin(), count.end()) - count.begin());
}

// A host entry written by a merge that met its drain is drained twice in a
// row: the word without the merged bit, then the word with it
bool kept_head(const std::vector<RamWrite>& writes, size_t index) {
  if (index + 1 >= writes.size()) return false;
  const RamWrite& first = writes[index];
  const RamWrite& next  = writes[index + 1];
  return first.way == next.way && first.set == next.set && first.after.valid &&
         next.after.valid && first.after.tag == next.after.tag &&
         (next.after.dirty & ~first.after.dirty) != 0;
}

HostSlots count_slots(const RamWatch& watch, unsigned slice, const LookupSample& before,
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

bool check_host_slots(Env& env, const char* test, unsigned slice, const HostSlots& slots) {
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
// DR-27: host share under write hits and a range clean-invalidate
// =============================================================================

// A range of resident clean superblocks with at most three in any set, so
// that they fill ways 1 to 3 beside way 0
std::vector<uint64_t> clean_range(Env& env, uint64_t from, unsigned count, unsigned ways) {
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

// Way 0 of every set holds a clean superblock of the host stream, and ways
// 1 to 3 hold the clean superblocks of a range. Ports 0 and 1 feed slice 0
// and ports 2 and 3 slice 1 with write hits that each set a new dirty bit in
// another set of way 0, so each takes an update-buffer entry and a drain of
// its own. A range clean-invalidate then writes a tag with every lookup, and
// each of those entries owes a drain in a maintenance turn. The clean
// targets hold no dirty sector, so the walk moves no data.
int dr27_clean_share_new_entries(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  NewDirtyStream stream{env, fill_way0(env, 0x20000)};
  const std::vector<uint64_t> range = clean_range(env, 0x60000, 128, WAYS - 1);
  const uint32_t evictions = slice_sum(env, reg::SL_EVICT);
  const uint32_t misses    = slice_sum(env, reg::SL_MISS);
  env.checker().check(evictions == 0, "%u evictions while the ways were filled", evictions);

  RamWatch watch(env);
  if (!watch.start()) return env.finish();
  env.on_cycle = [&] {
    watch.sample();
    stream.feed();
  };

  constexpr int64_t WARMUP = 200, SETTLE = 50, WINDOW = 640;
  env.step(WARMUP);
  env.maint_range(range.front(), range.back());
  const int64_t command = env.maint_start(true, true);
  env.step(SETTLE);
  const LookupSample before = sample_lookups(env);
  env.step(WINDOW);
  const LookupSample after = sample_lookups(env);
  const bool busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
  const bool short_of_writes = stream.ran_out;
  const bool done = command >= 0 && env.maint_wait(200000);
  env.on_cycle = nullptr;

  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const HostSlots slots = count_slots(watch, slice, before, after, true, -1);
    check_host_slots(env, "dr27_clean_share_new_entries", slice, slots);
    env.checker().check(slots.maint_writes > 0, "slice %u: no clean-invalidate reached its RAM "
                        "inside the window", slice);
    env.checker().check(slots.kept_in_turn + slots.kept_other == 0,
                        "slice %u: %u host writes merged although every write takes its own "
                        "entry", slice, slots.kept_in_turn + slots.kept_other);
  }
  env.checker().check(busy, "the walk ended inside the measured window");
  env.checker().check(done, "the clean-invalidate did not complete");
  env.checker().check(!short_of_writes, "the write stream ran out inside the measured window");
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-27: host writes that merge into the head as it drains
// =============================================================================

// Write hits over sectors already dirty, which write no tag, so that the
// host fills S0 and every drain comes from a maintenance turn or from the
// pair writes below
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
void dirty_stream_sectors(Env& env, const std::array<std::vector<uint64_t>, SLICES>& host,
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

// Every TRAIN_SPACING cycles each slice starts a train of one-beat writes to
// one way-0 superblock, one every eight cycles, each setting a new dirty bit
// in sectors 16 to 31. The first takes an entry and the others merge into it
// while it waits. Drains in maintenance turns fall on one phase of the eight
// cycles, so a train whose writes reach the update buffer on that phase
// merges into the head in each of its drain cycles. The start of the train
// moves by one cycle from train to train to find that phase.
struct WriteTrains {
  static constexpr int64_t  TRAIN_SPACING = 24;
  static constexpr unsigned TRAIN_WRITES  = 8;

  Env&                                      env;
  std::array<std::vector<uint64_t>, SLICES> sbs;
  unsigned                                  first_sector;
  std::array<unsigned, SLICES>              trains{};
  int64_t                                   origin = 0;

  struct Write {
    int64_t  due;
    unsigned port;
    uint64_t addr;
  };
  std::vector<Write> writes;

  void feed() {
    if ((env.cycle() - origin) % TRAIN_SPACING == 0)
      for (unsigned slice = 0; slice < SLICES; ++slice) {
        const unsigned index = trains[slice]++;
        const uint64_t sb    = sbs[slice][index % sbs[slice].size()];
        const unsigned base  = first_sector + TRAIN_WRITES * ((index / sbs[slice].size()) % 2);
        for (unsigned write = 0; write < TRAIN_WRITES; ++write)
          writes.push_back(Write{env.cycle() + index % 8 + 8 * write, 2 * slice,
                                 sector_addr(sb, base + write)});
      }
    for (auto it = writes.begin(); it != writes.end();) {
      if (it->due > env.cycle()) {
        ++it;
        continue;
      }
      env.submit(it->port, make_write(it->addr, 0, 5, BURST_INCR, 9, WRITE_ALLOC, env.random()));
      it = writes.erase(it);
    }
  }
};

// The host stream writes no tag and keeps S0 busy, so a slice drains only in
// maintenance turns and when the pair entries need it. The walk is a range
// clean-invalidate of clean superblocks in ways 1 to 3, each lookup owing a
// drain. The window is the whole walk.
int dr27_clean_share_head_merge(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned STREAM_SECTORS = 16;
  const std::array<std::vector<uint64_t>, SLICES> host = fill_way0(env, 0x20000);
  dirty_stream_sectors(env, host, STREAM_SECTORS);
  const std::vector<uint64_t> range = clean_range(env, 0x60000, 128, WAYS - 1);
  const uint32_t misses = slice_sum(env, reg::SL_MISS);

  DirtyHitStream stream{env, host, STREAM_SECTORS};
  WriteTrains    trains{env, host, STREAM_SECTORS};
  RamWatch       watch(env);
  if (!watch.start()) return env.finish();
  trains.origin = env.cycle();
  env.on_cycle = [&] {
    watch.sample();
    trains.feed();
    stream.feed();
  };

  constexpr int64_t WARMUP = 400, SETTLE = 32, POLL = 16;
  env.step(WARMUP);
  env.maint_range(range.front(), range.back());
  const int64_t command = env.maint_start(true, true);
  env.step(SETTLE);
  const LookupSample before = sample_lookups(env);
  std::vector<LookupSample> samples;
  bool busy = true;
  while (busy && env.cycle() - command < 20000) {
    samples.push_back(sample_lookups(env));
    busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
    if (busy) env.step(POLL);
  }
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !busy, "the clean-invalidate did not complete");

  // The window of a slice ends at the last sample before its last walk drain
  unsigned kept_in_turn = 0;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    int64_t last_walk = before.cycle[slice];
    for (const RamWrite& write : watch.writes(slice))
      if (write.way != 0) last_walk = write.cycle;
    LookupSample after = before;
    for (const LookupSample& sample : samples)
      if (sample.cycle[slice] <= last_walk) after = sample;
    const unsigned turn = turn_phase(watch.writes(slice), before.cycle[slice],
                                     after.cycle[slice]);
    const HostSlots slots = count_slots(watch, slice, before, after, true, int(turn));
    std::printf("slice %u: maintenance turns on cycle phase %u of 8\n", slice, turn);
    check_host_slots(env, "dr27_clean_share_head_merge", slice, slots);
    kept_in_turn += slots.kept_in_turn;
  }
  std::printf("clean-invalidate of %zu superblocks took %lld cycles\n", range.size(),
              static_cast<long long>(env.cycle() - command));
  env.checker().check(kept_in_turn > 0, "no host write merged into the head in its drain cycle "
                      "in a maintenance turn");
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-27: maintenance turns behind replay runs
// =============================================================================

// Every RUN_SPACING cycles one slice gets a fresh superblock Y: an allocating
// read of sector 0 with partition 1, whose mask holds way 3 alone, and then
// WAITERS reads of the same sector from all ports while the far read is out.
// The reads join the owner's wait list and replay back to back once the fill
// is done, so S0 takes replays for WAITERS cycles and a maintenance turn that
// falls due in the run stays pending.
struct ReplayRuns {
  static constexpr int64_t  RUN_SPACING = 48;
  static constexpr unsigned WAITERS     = 24;
  static constexpr int64_t  WAITER_GAP  = 8;

  Env&                  env;
  uint64_t              next_sb;
  unsigned              runs = 0;
  int64_t               origin = 0;
  std::vector<TxnPtr>   owners;
  std::vector<std::vector<TxnPtr>> waiters;

  struct Read {
    int64_t  due;
    unsigned port;
    TxnPtr   txn;
  };
  std::vector<Read> reads;

  void feed() {
    if ((env.cycle() - origin) % RUN_SPACING == 0) {
      const unsigned slice = runs++ % SLICES;
      uint64_t sb = next_sb;
      while (place(sb, env.set_w()).slice != slice) ++sb;
      next_sb = sb + 1;
      TxnPtr owner = sector_read(sector_addr(sb, 0), READ_ALLOC, 1, 0x40);
      env.submit(slice * 2, owner);
      owners.push_back(owner);
      waiters.emplace_back();
      for (unsigned index = 0; index < WAITERS; ++index) {
        TxnPtr read = sector_read(sector_addr(sb, 0), NO_ALLOC, 1, uint8_t(0x41 + index));
        reads.push_back(Read{env.cycle() + WAITER_GAP, index % HOST_PORTS, read});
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

// The host stream of dr27_clean_share_head_merge keeps S0 busy without tag
// writes. The walk is a range clean-invalidate of clean superblocks in ways 1
// and 2, each lookup writing a tag that owes a drain, so the walk takes two
// turns per lookup. Turns fall due every eight counted cycles, and the count
// stops only while two turns are pending and neither is served (architecture,
// section 2.3.5). In a run of r replays the count can stop for at most r - 8
// cycles, and in a cycle whose S0 is closed for a drain of a host entry for at
// most one. A walk of M lookups per slice must therefore end within 16 M
// cycles plus those stops, one more run for the run under way at the end, and
// START cycles for its first turn, the pipeline and the status read. The fills
// of the runs hold their banks, so the write stream leaves some S0 slots free
// and maintenance may take them. The share of ceil(n / 8) + 2 turns is
// therefore printed and not checked.
int dr27_turn_pending_replays(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned STREAM_SECTORS = 16;
  const std::array<std::vector<uint64_t>, SLICES> host = fill_way0(env, 0x20000);
  dirty_stream_sectors(env, host, STREAM_SECTORS);
  const std::vector<uint64_t> range = clean_range(env, 0x60000, 80, 2);
  std::array<unsigned, SLICES> walk_lookups{};
  for (uint64_t sb : range) ++walk_lookups[place(sb, env.set_w()).slice];
  env.checker().check(env.apb_write(reg::WAY_MASK0, 0xFFFFFF8F), "WAY_MASK0 write refused");
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().latency_min = 48;
    env.far(port).settings().latency_max = 48;
  }

  DirtyHitStream stream{env, host, STREAM_SECTORS};
  ReplayRuns     runs{env, 0x90000};
  RamWatch       watch(env);
  if (!watch.start()) return env.finish();
  runs.origin = env.cycle();
  env.on_cycle = [&] {
    watch.sample();
    runs.feed();
    stream.feed();
  };

  constexpr int64_t WARMUP = 400, START = 32;
  env.step(WARMUP);
  env.maint_range(range.front(), range.back());
  const LookupSample before = sample_lookups(env);
  const int64_t command = env.maint_start(true, true);
  uint32_t status = reg::MAINT_BUSY;
  while ((status & reg::MAINT_BUSY) && env.cycle() - command < 40000)
    status = env.apb_read(reg::MAINT_STATUS);
  const int64_t walk_cycles = env.cycle() - command;
  const LookupSample after = sample_lookups(env);
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !(status & reg::MAINT_BUSY),
                      "the clean-invalidate did not complete");
  settle(env);

  const unsigned replayed = runs.replayed();
  const int64_t  stops    = int64_t(replayed) * (ReplayRuns::WAITERS - 8);
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    unsigned host_writes = 0, walk_writes = 0;
    for (const RamWrite& write : watch.writes(slice)) {
      if (write.cycle < command || write.cycle > command + walk_cycles) continue;
      if (write.way == 0 || write.way == 3)
        ++host_writes;
      else
        ++walk_writes;
    }
    const int64_t bound = 16 * int64_t(walk_lookups[slice]) + stops / SLICES +
                          ReplayRuns::WAITERS + host_writes + START;
    const int64_t turns = 2 * int64_t(walk_lookups[slice]);
    std::printf("dr27_turn_pending_replays slice %u: walk of %u lookups took %lld cycles against "
                "%lld, %u walk RAM writes, %u host RAM writes, %u host lookups, measured by make "
                "test\n", slice, walk_lookups[slice], static_cast<long long>(walk_cycles),
                static_cast<long long>(bound), walk_writes, host_writes,
                after.count[slice] - before.count[slice]);
    env.checker().check(walk_cycles <= bound, "slice %u: the walk took %lld cycles, above %lld "
                        "for two turns per lookup behind %u replay runs", slice,
                        static_cast<long long>(walk_cycles), static_cast<long long>(bound),
                        replayed);
    std::printf("slice %u: the walk took %lld turns in %lld cycles, ceil(n / 8) + 2 is %lld\n",
                slice, static_cast<long long>(turns), static_cast<long long>(walk_cycles),
                static_cast<long long>(ceil_div(walk_cycles, 8) + 2));
  }
  std::printf("%u of %u replay runs of %u reads waited for their owner\n", replayed,
              unsigned(runs.owners.size()), ReplayRuns::WAITERS);
  env.checker().check(replayed >= runs.owners.size() / 2, "only %u of %zu runs replayed",
                      replayed, runs.owners.size());

  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dr27_tests() {
  static const std::vector<TestEntry> list = {
      {"dr27_clean_share_new_entries", dr27_clean_share_new_entries},
      {"dr27_clean_share_head_merge", dr27_clean_share_head_merge},
      {"dr27_turn_pending_replays", dr27_turn_pending_replays},
  };
  return list;
}

}  // namespace bdz
