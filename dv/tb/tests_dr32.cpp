// =============================================================================
// tests_dr32.cpp : kept turns at rest and maintenance merges
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb/maint_share.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace maint_share;

constexpr uint32_t IRQ_ALL = 0x7F;

// =============================================================================
// Unloaded bounds
// =============================================================================

// A hit to a closed bank returns within 10 + t_rl + t_rcd (specification,
// section 15). A miss takes the same path with the far round trip in place of
// the DRAM access, so its bound adds L_far. A write's B needs only its final
// lookup (section 3.4) and is held to the hit bound.
struct Unloaded {
  int64_t hit;
  int64_t miss;
};

Unloaded unloaded_bounds(Env& env, int64_t far_latency) {
  const DramTiming& timing = env.dram(0).timing();
  const int64_t hit = 10 + int64_t(timing.t_rl) + int64_t(timing.t_rcd);
  return Unloaded{hit, hit + far_latency};
}

bool check_latency(Env& env, const char* what, const TxnPtr& txn, int64_t bound) {
  const int64_t cycles = txn->done_cycle - txn->addr_cycle;
  std::printf("  %-28s address handshake at %lld, done after %lld cycles, bound %lld\n", what,
              static_cast<long long>(txn->addr_cycle), static_cast<long long>(cycles),
              static_cast<long long>(bound));
  return env.checker().check(txn->done && cycles <= bound,
                             "%s took %lld cycles from its address handshake, above %lld", what,
                             static_cast<long long>(cycles), static_cast<long long>(bound));
}

// =============================================================================
// DR-32: kept turns after a walk that ends among replays
// =============================================================================

// Replay runs on superblocks of the even channel of each slice, from ports 2
// and 3 with 24 waiters every 48 cycles, keep S0 busy with replays for a
// large part of the time, so that turns are kept when a range
// clean-invalidate ends. The run that is under way at the end is seen as
// waiters that are still open after their owner returned when the completion
// interrupt rises. In the cycle after o_irq is seen high, ports 0 and 1
// present a read hit, a write hit and a bypass read to superblocks of the odd
// channels, which share no set or bank with the runs. A kept turn
// that closed the router without a maintenance lookup would leave them
// unserved until the watchdog. Each must complete within its unloaded bound
// plus a margin of: the replays still to come (they go ahead of new
// requests), two kept turns and the turn of the period (24), eight drains of
// the update buffer, and T_REF for a refresh ahead of the DRAM access. Odd
// trials leave dirty sectors in the range, so the command completes only
// after their write-backs and later than the walk.
int dr32_walk_end_replays(Env& env) {
  if (!begin(env)) return env.finish();
  constexpr unsigned FAR_LATENCY = 48;
  fill_bound_setup(env, FAR_LATENCY);
  env.checker().check(env.apb_write(reg::WAY_MASK0, 0xFFFFFF8F), "WAY_MASK0 write refused");
  env.apb_write(reg::IRQ_STATUS, IRQ_ALL);
  const Unloaded unloaded = unloaded_bounds(env, FAR_LATENCY);
  const int64_t  t_ref    = t_ref_cycles(env.dram(0).timing());

  // resident superblocks of the odd channels for the hits
  auto odd_channel = [&](uint64_t sb) { return place(sb, env.set_w()).channel % 2 == 1; };
  std::vector<uint64_t> resident;
  for (uint64_t sb = 0x50000; resident.size() < 8; ++sb)
    if (odd_channel(sb)) resident.push_back(sb);
  for (uint64_t sb : resident)
    perform(env, 0, make_write(sector_addr(sb, 0), 7, 5, BURST_INCR, 1, WRITE_ALLOC,
                               env.random()));
  settle(env);

  constexpr unsigned TRIALS = 6;
  constexpr int64_t  WARMUP = 300;
  unsigned under_way = 0;
  int64_t  worst_admit = 0;
  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    const std::vector<uint64_t> range = clean_range(env, 0x60000 + 0x400 * trial, 48, 2);
    if (trial % 2)
      for (size_t index = 0; index < range.size(); index += 2)
        perform(env, 1, full_write(env, sector_addr(range[index], 1), WRITE_ALLOC, 0, 7));
    settle(env);

    ReplayRuns runs{env, 0x90000 + 0x4000 * trial};
    runs.ports   = {2, 3};
    runs.accept  = [&](uint64_t sb) { return !odd_channel(sb); };
    runs.origin  = env.cycle();

    std::vector<TxnPtr> accesses;
    int64_t  seen    = -1;
    unsigned pending = 0, open_runs = 0;
    env.on_cycle = [&] {
      runs.feed();
      if (seen >= 0 || !env.irq()) return;
      seen = env.cycle();
      runs.stopped = true;
      for (size_t run = 0; run < runs.owners.size(); ++run) {
        unsigned open = 0;
        for (const TxnPtr& read : runs.waiters[run]) open += !read->done;
        pending += open;
        open_runs += runs.owners[run]->done && open > 0;
      }
      const uint64_t hit_sb = resident[trial % resident.size()];
      accesses = {sector_read(sector_addr(hit_sb, 2 + trial % 4), NO_ALLOC, 0, 0x20),
                  full_write(env, sector_addr(hit_sb, 6), WRITE_ALLOC, 0, 0x21),
                  sector_read(sector_addr(resident.back() + 0x1000 + trial * 64, 3), NO_ALLOC, 0,
                              0x22)};
      env.submit(0, accesses[0]);
      env.submit(1, accesses[1]);
      env.submit(1, accesses[2]);
      env.prime_hosts();
    };

    env.step(WARMUP + 5 * trial);
    env.maint_range(range.front(), range.back());
    const int64_t command = env.maint_start(true, true);
    const bool done = env.run_until([&] { return seen >= 0; }, 40000, "the clean's interrupt");
    const bool served = done && wait_all(env, accesses, 20000, "the accesses after completion");
    env.on_cycle = nullptr;
    if (!done || !served) break;

    const int64_t margin = int64_t(pending) + 24 + 8 + t_ref;
    const int64_t admit  = accesses[0]->first_cycle - (8 + int64_t(env.dram(0).timing().t_rl)) -
                          seen;
    worst_admit = std::max(worst_admit, admit);
    under_way += open_runs > 0;
    std::printf("trial %u: clean-invalidate of %zu superblocks%s completed %lld cycles after "
                "the command, %u replays of %u runs still to come, margin %lld, first host "
                "lookup admitted at most %lld cycles after completion was seen\n",
                trial, range.size(), trial % 2 ? " with dirty sectors" : "",
                static_cast<long long>(seen - command), pending, open_runs,
                static_cast<long long>(margin), static_cast<long long>(admit));
    env.checker().check(accesses[0]->addr_cycle <= seen + 2 && accesses[2]->addr_cycle <= seen + 2,
                        "trial %u: the reads were not accepted in the cycles after completion",
                        trial);
    check_latency(env, "read hit", accesses[0], unloaded.hit + margin);
    check_latency(env, "write hit, to its B", accesses[1], unloaded.hit + margin);
    check_latency(env, "bypass read", accesses[2], unloaded.miss + margin);

    env.apb_write(reg::IRQ_STATUS, IRQ_ALL);
    env.checker().check(env.maint_wait(1000), "trial %u: MAINT_STATUS not done", trial);
    settle(env);
  }
  std::printf("dr32_walk_end_replays: %u of %u trials ended with a replay run under way, "
              "admission at most %lld cycles after completion, measured by make test\n",
              under_way, TRIALS, static_cast<long long>(worst_admit));
  env.checker().check(under_way * 2 >= TRIALS, "only %u of %u walks ended with a replay run "
                      "under way", under_way, TRIALS);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-32: first access after the tag initialization
// =============================================================================

// Turns fall due while the initialization closes S0, so two may be kept when
// it ends, with no maintenance command. A bypass read on port 0 and a full
// write into a new superblock on port 1 are presented from the first cycle
// after reset, so their handshakes fall in the first cycle in which a port is
// ready. Each must complete within its unloaded bound plus two kept turns and
// the turn of the period (24) and eight drains of the update buffer.
int dr32_first_access_after_init(Env& env) {
  constexpr unsigned FAR_LATENCY = 40, TRIALS = 3;
  const Unloaded unloaded = unloaded_bounds(env, FAR_LATENCY);
  const int64_t  margin   = 24 + 8;
  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    env.reset(8 + trial);
    for (unsigned port = 0; port < HOST_PORTS; ++port) env.host(port).timing() = HostTiming();
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      env.far(port).settings().latency_min = FAR_LATENCY;
      env.far(port).settings().latency_max = FAR_LATENCY;
    }
    const uint64_t sb = 0x70000 + 0x100 * trial;
    TxnPtr read  = sector_read(sector_addr(sb, 4), NO_ALLOC, 0, 0x30);
    TxnPtr write = full_write(env, sector_addr(sb + 1, 5), WRITE_ALLOC, 0, 0x31);
    env.submit(0, read);
    env.submit(1, write);
    env.prime_hosts();
    if (!env.wait_ready()) break;
    if (!wait_all(env, {read, write}, 20000, "the accesses after initialization")) break;

    const int64_t ready = env.first_host_ready();
    std::printf("trial %u: first port ready %lld cycles after reset, AR at %lld, AW at %lld, "
                "margin %lld\n",
                trial, static_cast<long long>(ready - env.last_reset_release()),
                static_cast<long long>(read->addr_cycle - env.last_reset_release()),
                static_cast<long long>(write->addr_cycle - env.last_reset_release()),
                static_cast<long long>(margin));
    env.checker().check(read->addr_cycle == ready && write->addr_cycle == ready,
                        "trial %u: the handshakes (%lld, %lld) missed the first ready cycle %lld",
                        trial, static_cast<long long>(read->addr_cycle),
                        static_cast<long long>(write->addr_cycle),
                        static_cast<long long>(ready));
    check_latency(env, "bypass read", read, unloaded.miss + margin);
    check_latency(env, "write into a new superblock", write, unloaded.hit + margin);
  }
  std::printf("dr32_first_access_after_init: unloaded bounds %lld (hit and B) and %lld (miss), "
              "measured by make test\n",
              static_cast<long long>(unloaded.hit), static_cast<long long>(unloaded.miss));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-34: clean lookups that merge into host entries
// =============================================================================

// Write hits that each set a new dirty bit in another set of way 0, as in
// NewDirtyStream, with every write kept for the merge count
struct TrackedStream {
  struct Write {
    uint32_t set;
    unsigned sector;
    TxnPtr   txn;
  };

  Env&                                      env;
  std::array<std::vector<uint64_t>, SLICES> sbs;
  std::array<unsigned, SLICES>              next{};
  std::array<std::vector<Write>, SLICES>    writes;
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
        const uint32_t set    = index % sbs[slice].size();
        const unsigned sector = index / sbs[slice].size();
        TxnPtr write = make_write(sector_addr(sbs[slice][set], sector), 0, 5, BURST_INCR,
                                  index % 8, WRITE_ALLOC, env.random());
        env.submit(port, write);
        writes[slice].push_back(Write{set, sector, write});
      }
    }
  }
};

// Slots of one slice over a walk window, split by who opened each tag entry
struct MergeSlots {
  int64_t  cycles        = 0;
  int64_t  lookups       = 0;
  unsigned walk_lookups  = 0;
  unsigned ram_writes    = 0;
  unsigned clean_writes  = 0;  // RAM writes that clear dirty bits
  unsigned merged_writes = 0;  // of those, entries that a host write opened
  unsigned merged_host   = 0;  // host writes whose new dirty bit was cleaned in the buffer

  unsigned opened() const { return clean_writes - merged_writes; }
  int64_t maint_slots() const { return int64_t(walk_lookups) + opened(); }
  int64_t host_slots() const { return lookups + int64_t(ram_writes) - opened(); }
};

// A clean RAM write carries a host entry when it clears the new dirty bit of
// a host write that was done (B given) before it and that no RAM write ever
// showed, so the host entry and the clean's change drained as one.
MergeSlots count_merges(const RamWatch& watch, const TrackedStream& stream, unsigned slice,
                        int64_t from, int64_t to) {
  MergeSlots slots;
  slots.cycles = to - from;
  for (const RamWrite& write : watch.writes(slice)) {
    if (write.cycle < from || write.cycle >= to || write.way != 0) continue;
    ++slots.ram_writes;
    if (!(write.before.dirty & ~write.after.dirty)) continue;
    ++slots.clean_writes;
    unsigned carried = 0;
    for (const TrackedStream::Write& host : stream.writes[slice]) {
      const uint32_t bit = 1u << host.sector;
      if (host.set != write.set || !host.txn->done || host.txn->done_cycle >= write.cycle ||
          (write.before.dirty & bit) || (write.after.dirty & bit))
        continue;
      ++carried;
    }
    slots.merged_writes += carried > 0;
    slots.merged_host += carried;
  }
  return slots;
}

// Way 0 of every set holds a clean superblock, and ports 0 and 1 feed slice
// 0 and ports 2 and 3 slice 1 with write hits that each set a new dirty bit
// in another set, so every host write opens an update-buffer entry. A range
// clean over the same superblocks clears their dirty bits, and a clean lookup
// that meets the entry of a host write still in the buffer merges into it.
// Only the entries that a clean lookup opens owe an empty turn (specification,
// section 8.4), so in any n slots maintenance takes at most ceil(n / 8) + 2
// (its lookups and the drains of its own entries) and the host keeps the
// rest, at least 7 lookups in 16 slots. The window is the walk, from the
// command to the last RAM write of a clean, sampled every POLL cycles, and
// the lookup floor allows four lookups for entries that the buffer may hold
// at one edge of the window and not the other.
int dr34_clean_merge_host_entries(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().latency_min = 8;
    env.far(port).settings().latency_max = 8;
  }
  const std::array<std::vector<uint64_t>, SLICES> host = fill_way0(env, 0x20000);
  uint64_t first = host[0][0], last = host[0][0];
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint64_t sb : host[slice]) {
      first = std::min(first, sb);
      last  = std::max(last, sb);
    }
  const uint32_t misses = slice_sum(env, reg::SL_MISS);

  TrackedStream stream{env, host};
  RamWatch      watch(env);
  if (!watch.start()) return env.finish();
  std::array<int64_t, SLICES> port_full{};
  bool walking = false;
  env.on_cycle = [&] {
    watch.sample();
    stream.feed();
    if (walking)
      for (unsigned port = 0; port < HOST_PORTS; ++port)
        port_full[port / 2] += env.host(port).open_writes() >= 32;
  };

  constexpr int64_t WARMUP = 200, POLL = 16;
  env.step(WARMUP);
  env.maint_range(first, last);
  const LookupSample before = sample_lookups(env);
  std::array<uint64_t, FAR_PORTS> far_sectors{};
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    far_sectors[port] = env.far(port).stats().write_sectors;
  const int64_t command = env.maint_start(false, true);
  walking = true;
  std::vector<LookupSample> samples;
  bool busy = true;
  while (busy && env.cycle() - command < 40000) {
    samples.push_back(sample_lookups(env));
    busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
    if (busy) env.step(POLL);
  }
  const int64_t completion = env.cycle() - command;
  walking = false;
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    far_sectors[port] = env.far(port).stats().write_sectors - far_sectors[port];
  const bool short_of_writes = stream.ran_out;
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !busy, "the range clean did not complete");
  env.checker().check(!short_of_writes, "the write stream ran out during the walk");

  unsigned merged = 0;
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    int64_t last_clean = before.cycle[slice];
    for (const RamWrite& write : watch.writes(slice))
      if (write.cycle >= command && write.way == 0 && (write.before.dirty & ~write.after.dirty))
        last_clean = write.cycle;
    LookupSample after = before;
    for (const LookupSample& sample : samples)
      if (sample.cycle[slice] <= last_clean) after = sample;
    MergeSlots slots = count_merges(watch, stream, slice, before.cycle[slice], after.cycle[slice]);
    slots.lookups = after.count[slice] - before.count[slice];
    const MergeSlots whole = count_merges(watch, stream, slice, command, last_clean + 1);
    slots.walk_lookups = unsigned(host[slice].size());
    if (after.cycle[slice] <= last_clean) slots.walk_lookups -= 1;

    const int64_t n          = slots.cycles;
    const int64_t maint_cap  = ceil_div(n, 8) + 2;
    const double  host_floor = 7.0 * double(n) / 16.0 - 4.0;
    std::printf("dr34_clean_merge_host_entries slice %u: %lld cycles, %lld host lookups (%.2f per "
                "16 slots, floor %.1f), %u walk lookups and %u drains of clean entries (%.2f per "
                "16 slots, at most %lld), %u clean RAM writes of which %u carried %u host writes, "
                "host slots %lld, walk of %zu superblocks at %.4f lookups per cycle, measured by "
                "make test\n",
                slice, static_cast<long long>(n), static_cast<long long>(slots.lookups),
                16.0 * double(slots.lookups) / double(n), host_floor, slots.walk_lookups,
                slots.opened(), 16.0 * double(slots.maint_slots()) / double(n),
                static_cast<long long>(maint_cap), slots.clean_writes, slots.merged_writes,
                slots.merged_host, static_cast<long long>(slots.host_slots()), host[slice].size(),
                double(host[slice].size()) / double(last_clean - command));
    env.checker().check(slots.maint_slots() <= maint_cap, "slice %u: maintenance took %lld slots "
                        "of %lld, above ceil(n / 8) + 2 = %lld", slice,
                        static_cast<long long>(slots.maint_slots()), static_cast<long long>(n),
                        static_cast<long long>(maint_cap));
    env.checker().check(double(slots.lookups) >= host_floor, "slice %u: %lld host lookups in %lld "
                        "cycles, below 7 in 16 less four (%.1f)", slice,
                        static_cast<long long>(slots.lookups), static_cast<long long>(n),
                        host_floor);
    env.checker().check(slots.host_slots() >= n - maint_cap, "slice %u: the host used %lld slots "
                        "of %lld, below the %lld that maintenance must leave it", slice,
                        static_cast<long long>(slots.host_slots()), static_cast<long long>(n),
                        static_cast<long long>(n - maint_cap));
    merged += whole.merged_writes;

    // what held the host back: writes waiting for a cleaned superblock keep
    // their port's open writes, and the far writes of the clean
    unsigned in_window = 0, waited = 0;
    int64_t  longest = 0, total = 0;
    for (const TrackedStream::Write& write : stream.writes[slice]) {
      const AxiTxn& txn = *write.txn;
      if (txn.addr_cycle < command || txn.addr_cycle > last_clean || !txn.done) continue;
      const int64_t latency = txn.done_cycle - txn.addr_cycle;
      ++in_window;
      waited += latency > 64;
      total += latency;
      longest = std::max(longest, latency);
    }
    std::printf("slice %u: %u host writes accepted in the walk, %u of them with B more than 64 "
                "cycles after AW, mean %.1f and longest %lld cycles, port-cycles at 32 open "
                "writes %lld of %lld, far sectors written %llu (%.3f per cycle of the clean)\n",
                slice, in_window, waited, in_window ? double(total) / in_window : 0.0,
                static_cast<long long>(longest), static_cast<long long>(port_full[slice]),
                static_cast<long long>(2 * completion),
                static_cast<unsigned long long>(far_sectors[slice]),
                double(far_sectors[slice]) / double(completion));
  }
  std::printf("range clean completed %lld cycles after the command, %u clean RAM writes carried "
              "host entries\n", static_cast<long long>(completion), merged);
  env.checker().check(merged > 0, "no clean lookup merged into an entry that a host write opened");
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Host read hits during a clean of dirty superblocks
// =============================================================================

// Way 0 of every set holds a superblock with sectors 0 to 3 dirty, and ways
// 1 to 3 hold clean superblocks of which sector 1 is present. Ports 0 and 1
// read sector 1 of the clean superblocks of slice 0 and ports 2 and 3 those
// of slice 1, and a range clean walks the dirty superblocks. The reads hit
// superblocks that the clean never owns, and they need no hazard entry, write
// buffer slot or far request. While they wait, maintenance may take at most
// ceil(n / 8) + 2 of n slots (specification, section 8.4), and the clean's
// read-out of four sectors per superblock takes channel time that the hits
// would use, so the host must keep at least the smaller of n - ceil(n / 8) - 2
// lookups and its rate without the clean times n, less four per walk lookup.
// The window runs from the command to the last RAM write of a clean.
int clean_dirty_read_share(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().latency_min = 48;
    env.far(port).settings().latency_max = 48;
  }
  constexpr unsigned DIRTY_SECTORS = 4;
  const std::array<std::vector<uint64_t>, SLICES> dirty = fill_way0(env, 0x20000);
  uint64_t first = dirty[0][0], last = dirty[0][0];
  for (unsigned slice = 0; slice < SLICES; ++slice)
    for (uint64_t sb : dirty[slice]) {
      first = std::min(first, sb);
      last  = std::max(last, sb);
      for (unsigned sector = 0; sector < DIRTY_SECTORS; ++sector) {
        const unsigned port = 2 * slice + sector % 2;
        env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
        env.submit(port, full_write(env, sector_addr(sb, sector), WRITE_ALLOC, 0, 1));
      }
    }
  const std::vector<uint64_t> readable = clean_range(env, 0x60000, 128, WAYS - 1);
  std::array<std::vector<uint64_t>, SLICES> reads;
  for (uint64_t sb : readable) reads[place(sb, env.set_w()).slice].push_back(sb);
  const uint32_t misses = slice_sum(env, reg::SL_MISS);

  std::array<unsigned, SLICES> next{};
  RamWatch watch(env);
  if (!watch.start()) return env.finish();
  env.on_cycle = [&] {
    watch.sample();
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      const unsigned slice = port / 2;
      while (env.host(port).queued() < 4) {
        const uint64_t sb = reads[slice][next[slice]++ % reads[slice].size()];
        env.submit(port, sector_read(sector_addr(sb, 1), NO_ALLOC, 0, next[slice] % 8));
      }
    }
  };

  constexpr int64_t WARMUP = 200, QUIET = 600, POLL = 16;
  env.step(WARMUP);
  auto channel_use = [&](unsigned slice) {
    const DramStats& one = env.dram(2 * slice).stats();
    const DramStats& two = env.dram(2 * slice + 1).stats();
    return std::make_pair(one.reads + two.reads, one.activates + two.activates);
  };
  std::array<std::pair<uint64_t, uint64_t>, SLICES> quiet_use, walk_use;
  for (unsigned slice = 0; slice < SLICES; ++slice) quiet_use[slice] = channel_use(slice);
  const LookupSample quiet_start = sample_lookups(env);
  env.step(QUIET);
  const LookupSample quiet_end = sample_lookups(env);
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const auto now = channel_use(slice);
    quiet_use[slice] = {now.first - quiet_use[slice].first, now.second - quiet_use[slice].second};
    walk_use[slice]  = now;
  }

  std::array<uint64_t, FAR_PORTS> far_sectors{};
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    far_sectors[port] = env.far(port).stats().write_sectors;
  env.maint_range(first, last);
  const LookupSample before = sample_lookups(env);
  const int64_t command = env.maint_start(false, true);
  std::vector<LookupSample> samples;
  bool busy = true;
  while (busy && env.cycle() - command < 40000) {
    samples.push_back(sample_lookups(env));
    busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
    if (busy) env.step(POLL);
  }
  const int64_t completion = env.cycle() - command;
  env.on_cycle = nullptr;
  env.checker().check(command >= 0 && !busy, "the range clean did not complete");

  for (unsigned slice = 0; slice < SLICES; ++slice) {
    const auto now = channel_use(slice);
    walk_use[slice] = {now.first - walk_use[slice].first, now.second - walk_use[slice].second};
    std::printf("slice %u channels: %.3f RD and %.3f ACT per cycle alone, %.3f RD and %.3f ACT "
                "per cycle from the command to completion\n", slice,
                double(quiet_use[slice].first) / QUIET, double(quiet_use[slice].second) / QUIET,
                double(walk_use[slice].first) / double(completion),
                double(walk_use[slice].second) / double(completion));
  }

  for (unsigned slice = 0; slice < SLICES; ++slice) {
    int64_t  last_clean = before.cycle[slice];
    unsigned cleaned    = 0;
    for (const RamWrite& write : watch.writes(slice))
      if (write.cycle >= command && write.way == 0 && (write.before.dirty & ~write.after.dirty)) {
        last_clean = write.cycle;
        ++cleaned;
      }
    LookupSample after = before;
    for (const LookupSample& sample : samples)
      if (sample.cycle[slice] <= last_clean) after = sample;
    const int64_t n       = after.cycle[slice] - before.cycle[slice];
    const int64_t lookups = after.count[slice] - before.count[slice];
    const double  quiet   = double(quiet_end.count[slice] - quiet_start.count[slice]) /
                          double(quiet_end.cycle[slice] - quiet_start.cycle[slice]);
    // The quiet count can hold one lookup more than the rate over its window,
    // because a lookup may fall on either edge of it.
    const double  quiet_low = double(quiet_end.count[slice] - quiet_start.count[slice] - 1) /
                              double(quiet_end.cycle[slice] - quiet_start.cycle[slice]);
    const double  share   = double(n - ceil_div(n, 8) - 2);
    const double  channel = quiet_low * double(n) - double(DIRTY_SECTORS * dirty[slice].size());
    const double  floor   = std::min(share, channel);
    const uint64_t far = env.far(slice).stats().write_sectors - far_sectors[slice];
    std::printf("clean_dirty_read_share slice %u: host read hits %.3f per cycle alone, %lld in "
                "%lld cycles of the walk (%.3f per cycle), floor %.1f (slot share %.0f, channel "
                "%.1f), %u superblocks cleaned at %.4f per cycle, %llu far sectors written in "
                "%lld cycles, measured by make test\n",
                slice, quiet, static_cast<long long>(lookups), static_cast<long long>(n),
                double(lookups) / double(n), floor, share, channel, cleaned,
                double(cleaned) / double(last_clean - command),
                static_cast<unsigned long long>(far), static_cast<long long>(completion));
    env.checker().check(double(lookups) >= floor, "slice %u: %lld host read hits in %lld cycles "
                        "of the clean, below %.1f", slice, static_cast<long long>(lookups),
                        static_cast<long long>(n), floor);
    env.checker().check(cleaned == dirty[slice].size(), "slice %u: %u of %zu dirty superblocks "
                        "cleaned", slice, cleaned, dirty[slice].size());
  }
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u read lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dr32_tests() {
  static const std::vector<TestEntry> list = {
      {"dr32_walk_end_replays", dr32_walk_end_replays},
      {"dr32_first_access_after_init", dr32_first_access_after_init},
      {"dr34_clean_merge_host_entries", dr34_clean_merge_host_entries},
      {"clean_dirty_read_share", clean_dirty_read_share},
  };
  return list;
}

}  // namespace bdz
