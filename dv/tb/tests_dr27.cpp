// =============================================================================
// tests_dr27.cpp : maintenance turns, owed drains and the host share
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "tb/maint_share.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace maint_share;

// =============================================================================
// DR-27: host share under write hits and a range clean-invalidate
// =============================================================================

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
  const int64_t  stops    = int64_t(replayed) * (runs.waiter_count - 8);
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
                          runs.waiter_count + host_writes + START;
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
              unsigned(runs.owners.size()), runs.waiter_count);
  env.checker().check(replayed >= runs.owners.size() / 2, "only %u of %zu runs replayed",
                      replayed, runs.owners.size());

  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-27: turns pending behind replays with S0 full
// =============================================================================

// As dr27_turn_pending_replays, but the fills of the runs hold no bank that
// the write stream uses, and the waiters of a run come from the two ports of
// its own slice, so that the stream can take every S0 slot that the replays
// and maintenance leave. The runs take two sets of the even channel of each
// slice, and the stream leaves out the way-0 superblocks of that channel
// whose bank is the way-3 bank of a run set. Turns then fall due on a full
// S0, and a turn that meets a replay run waits for its end.
//
// The walk needs one turn per lookup and one per tag write. Between its first
// RAM write and its k-th after that, the walk takes 2 k turns, and a turn may
// drain the entry of a host write at the head instead, at most one per host
// RAM write. At most two turns are kept, so a walk that falls further behind
// one turn in eight cycles than those and two kept turns shows that the count
// stopped behind two kept turns, the older one pending past eight cycles.
// The count
// stops only while two turns are kept and neither is served, at most r - 7
// cycles in a run of r replays (a turn may already be a cycle old when the
// run starts) and one cycle per S0 closed for a drain of a host entry, S
// cycles in all. Maintenance must still get every turn that falls due less
// the two kept, ceil((n - S - START) / 8) - 2 turns in the walk's n cycles.
int dr27_turn_pending_full_s0(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned STREAM_SECTORS = 16, RUN_SETS = 2;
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

  // run sets, and the stream without their banks
  std::array<std::vector<uint32_t>, SLICES> run_sets;
  std::array<std::vector<uint64_t>, SLICES> stream_sbs;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    std::vector<unsigned> run_banks;
    for (uint64_t sb : host[slice]) {
      const Placement where = place(sb, env.set_w());
      if (where.channel % 2 || run_sets[slice].size() == RUN_SETS) continue;
      run_sets[slice].push_back(where.set);
      run_banks.push_back(where.bank(3));
    }
    for (uint64_t sb : host[slice]) {
      const Placement where = place(sb, env.set_w());
      const bool shared = where.channel % 2 == 0 &&
                          std::count(run_banks.begin(), run_banks.end(), where.bank(0)) > 0;
      if (!shared) stream_sbs[slice].push_back(sb);
    }
  }

  DirtyHitStream stream{env, stream_sbs, STREAM_SECTORS};
  ReplayRuns     runs{env, 0x90000};
  runs.own_ports = true;
  runs.accept    = [&](uint64_t sb) {
    const Placement where = place(sb, env.set_w());
    const std::vector<uint32_t>& sets = run_sets[where.slice];
    return std::count(sets.begin(), sets.end(), where.set) > 0;
  };
  RamWatch watch(env);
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
  const LookupSample after = sample_lookups(env);
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !(status & reg::MAINT_BUSY),
                      "the clean-invalidate did not complete");
  settle(env);

  int64_t most_lag = 0;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    int64_t  walk_end = command;
    unsigned walk_writes = 0, host_writes = 0;
    std::vector<int64_t> walk_cycles;
    for (const RamWrite& write : watch.writes(slice))
      if (write.cycle >= command && (write.way == 1 || write.way == 2)) {
        ++walk_writes;
        walk_end = write.cycle;
        walk_cycles.push_back(write.cycle);
      }
    for (const RamWrite& write : watch.writes(slice))
      if (write.cycle >= command && write.cycle <= walk_end && write.way != 1 && write.way != 2)
        ++host_writes;
    int64_t longest_gap = 0, lag = 0;
    for (size_t index = 1; index < walk_cycles.size(); ++index)
      longest_gap = std::max(longest_gap, walk_cycles[index] - walk_cycles[index - 1]);
    for (size_t index = 1; index < walk_cycles.size(); ++index) {
      int64_t host_drains = 0;
      for (const RamWrite& write : watch.writes(slice))
        host_drains += write.cycle > walk_cycles[0] && write.cycle <= walk_cycles[index] &&
                       write.way != 1 && write.way != 2;
      lag = std::max(lag, (walk_cycles[index] - walk_cycles[0]) / 8 - 2 * int64_t(index) -
                              host_drains);
    }
    most_lag = std::max(most_lag, lag);

    unsigned replayed = 0;
    for (size_t run = slice; run < runs.owners.size(); run += SLICES) {
      const TxnPtr& owner = runs.owners[run];
      bool waited = owner->done && owner->first_cycle >= command && owner->first_cycle <= walk_end;
      for (const TxnPtr& read : runs.waiters[run])
        waited = waited && read->done && read->first_cycle > owner->first_cycle;
      replayed += waited;
    }

    const int64_t n       = walk_end - command;
    const int64_t turns   = int64_t(walk_lookups[slice]) + walk_writes;
    const int64_t stops   = int64_t(replayed) * (int64_t(runs.waiter_count) - 7) + host_writes;
    const int64_t due     = ceil_div(std::max<int64_t>(0, n - stops - START), 8);
    const int64_t lookups = after.count[slice] - before.count[slice];
    const int64_t free    = n - lookups - turns - host_writes;
    std::printf("dr27_turn_pending_full_s0 slice %u: walk of %u lookups and %u tag writes (%lld "
                "turns) took %lld cycles, %lld without pending turns, %u replay runs, stops up to "
                "%lld, %lld turns due less 2, %lld host lookups, at most %lld S0 slots left, "
                "longest gap between walk RAM writes %lld, most turns behind one in eight "
                "%lld, measured by make test\n",
                slice, walk_lookups[slice], walk_writes, static_cast<long long>(turns),
                static_cast<long long>(n), static_cast<long long>(8 * turns + START), replayed,
                static_cast<long long>(stops), static_cast<long long>(due - 2),
                static_cast<long long>(lookups), static_cast<long long>(std::max<int64_t>(0, free)),
                static_cast<long long>(longest_gap), static_cast<long long>(lag));
    env.checker().check(turns >= due - 2, "slice %u: maintenance got %lld turns in %lld cycles, "
                        "below the %lld that fell due less two kept", slice,
                        static_cast<long long>(turns), static_cast<long long>(n),
                        static_cast<long long>(due - 2));
    env.checker().check(replayed > 0, "slice %u: no replay run inside the walk", slice);
  }
  env.checker().check(most_lag > 2, "the walk never fell more than two turns behind one in "
                      "eight, so no turn was seen pending past eight cycles");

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
      {"dr27_turn_pending_full_s0", dr27_turn_pending_full_s0},
  };
  return list;
}

}  // namespace bdz
