// =============================================================================
// tests_models.cpp : directed tests from protocol-model counterexamples
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Common steps
// =============================================================================

// A read ordered after every write to its sector must return the newest data
void expect_latest(Env& env, unsigned port, uint64_t addr, uint8_t cache, const char* what) {
  TxnPtr read = sector_read(addr, cache, 0, 0x30);
  if (!perform(env, port, read)) return;
  env.checker().check(sector_data(*read) == env.ref().latest(addr),
                      "%s: read of 0x%llx after the last B returned older data", what,
                      static_cast<unsigned long long>(addr));
}

// Fills every way of every set of slice 0 with a dirty superblock, so that
// each later allocation there needs a second tracker entry for its victim
void dirty_slice0(Env& env) {
  unsigned port = 0;
  for (uint32_t set = 0; set < env.num_sets(); ++set)
    for (uint64_t sb : same_set(env, 0, set, 4, 0x4000))
      env.submit(port++ % HOST_PORTS, full_write(env, sector_addr(sb, sb % 32), WRITE_ALLOC));
  env.drain(400000);
  settle(env);
}

// Holds the slice 0 tracker near full with slow fills and held write-backs
std::vector<TxnPtr> load_tracker(Env& env, const std::vector<uint64_t>& fresh, size_t& next,
                                 unsigned count) {
  env.far(0).read_latency            = [](uint64_t) { return 1200u; };
  env.far(0).settings().awready_rate = 0.0;
  std::vector<TxnPtr> all;
  for (unsigned index = 0; index < count; ++index) {
    const uint64_t addr = sector_addr(fresh[next++], index % 32);
    TxnPtr miss = index % 2 ? full_write(env, addr, WRITE_ALLOC, 0, index % 16)
                            : sector_read(addr, READ_ALLOC, 0, index % 16);
    env.submit(index % 2, miss);
    all.push_back(miss);
  }
  env.step(count / 2 + 8);
  return all;
}

// =============================================================================
// Clean and eviction
// =============================================================================

// The only way holds A with sector 1 clean and sector 0 dirty. An allocating
// read of B evicts A around a whole-cache clean while far writes are held, so
// the clean must not complete before the write-back is acknowledged.
int model_m5_clean_waits_eviction(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);

  const int offsets[] = {-8, -4, -2, -1, 0, 1, 2, 4, 8, 16};
  unsigned trial = 0;
  for (int offset : offsets) {
    const uint32_t set = env.num_sets() - 1 - trial % 4;
    const std::vector<uint64_t> sbs = same_set(env, 0, set, 2, 0x10000 + 0x1000 * trial);
    const uint64_t a0 = sector_addr(sbs[0], 0);
    ++trial;

    perform(env, 0, sector_read(sector_addr(sbs[0], 1), READ_ALLOC, ONE_WAY, 2));
    perform(env, 0, full_write(env, a0, WRITE_ALLOC, ONE_WAY));
    settle(env);

    int64_t far_ack = -1;
    env.far(0).on_response = [&](uint64_t start, unsigned beats, uint8_t) {
      if (a0 >= start && a0 < start + 32ull * beats) far_ack = env.cycle();
    };
    env.far(0).settings().awready_rate = 0.0;
    const uint32_t evictions = env.slice_counter(0, reg::SL_EVICT);

    TxnPtr evicting = sector_read(sector_addr(sbs[1], 5), READ_ALLOC, ONE_WAY, 3);
    int64_t command = -1;
    if (offset < 0) {
      env.submit(1, evicting);
      env.step(-offset);
      command = env.maint_start(false, false);
    } else {
      command = env.maint_start(false, false);
      env.step(offset);
      env.submit(1, evicting);
    }

    const int64_t start = env.cycle();
    while (env.cycle() - start < 2500) {
      const uint32_t status = env.apb_read(reg::MAINT_STATUS);
      if (!env.checker().check((status & reg::MAINT_BUSY) && !(status & reg::MAINT_DONE),
                               "offset %d: clean completed with the write-back of A held", offset))
        break;
    }
    env.far(0).settings().awready_rate = 1.0;
    env.maint_wait(100000);
    env.checker().check(far_ack >= 0 && far_ack < env.cycle(),
                        "offset %d: clean done at %lld, far acknowledge of A sector 0 at %lld",
                        offset, static_cast<long long>(env.cycle()),
                        static_cast<long long>(far_ack));
    env.clean_covers(command, [](uint64_t) { return true; });
    env.run_until([&] { return evicting->done; }, 60000, "the evicting read");
    env.far(0).on_response = nullptr;
    settle(env);
    env.checker().check(env.slice_counter(0, reg::SL_EVICT) == evictions + 1,
                        "offset %d: SL_EVICT rose by %u, expected 1", offset,
                        env.slice_counter(0, reg::SL_EVICT) - evictions);
  }
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Far ordering
// =============================================================================

// Bypass read of B sector 0 with a slow far read, then a write-around of the
// same sector: the far write must wait until the far read has returned
int model_m6_far_write_hold(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, false, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 1, 24, 0x20000);

  uint64_t watched = ~0ull;
  int64_t  held_writes = 0;
  auto previous = env.far(1).on_write;
  env.far(1).on_write = [&, previous](uint64_t sector, const Sector& data, uint64_t mask,
                                      uint8_t poison) {
    if (sector == watched && env.far(1).read_open(sector)) {
      ++held_writes;
      env.checker().check(false, "far write of 0x%llx took effect with its read outstanding",
                          static_cast<unsigned long long>(sector));
    }
    previous(sector, data, mask, poison);
  };
  env.far(1).read_latency = [&](uint64_t sector) { return sector == watched ? 600u : 100u; };

  for (unsigned trial = 0; trial < 24; ++trial) {
    const uint64_t addr = sector_addr(sbs[trial], 0);
    watched = addr;
    const Sector old = env.ref().latest(addr);
    TxnPtr read  = sector_read(addr, NO_ALLOC, 0, 3);
    TxnPtr write = full_write(env, addr, NO_ALLOC, 0, 4);
    env.submit(0, read);
    env.step(trial % 12);
    env.submit(1, write);
    if (!wait_all(env, {read, write}, 60000, "the bypass read and the write-around")) break;
    // at offsets below two the write can reach the router first
    if (trial % 12 >= 2)
      env.checker().check(sector_data(*read) == old,
                          "trial %u: bypass read of 0x%llx returned data of the later write",
                          trial, static_cast<unsigned long long>(addr));
    expect_latest(env, 2, addr, NO_ALLOC, "bypass after write-around");
  }
  env.checker().note("%lld far writes overtook their read", static_cast<long long>(held_writes));
  env.far(1).on_write     = previous;
  env.far(1).read_latency = nullptr;
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Prefetch
// =============================================================================

// Write-around of B sector 1 held at the far port, then an allocating read of
// B sector 0 that evicts A: the next-hole prefetch of sector 1 must be dropped
int model_m7_prefetch_skips_hazard(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  one_way_partition(env);

  for (unsigned trial = 0; trial < 6; ++trial) {
    const std::vector<uint64_t> sbs = same_set(env, 0, 4 + trial, 2, 0x30000);
    const uint64_t b1 = sector_addr(sbs[1], 1);
    perform(env, 0, sector_read(sector_addr(sbs[0], 7), READ_ALLOC, ONE_WAY, 2));
    settle(env);

    int64_t early_reads = 0;
    bool    write_done  = false;
    env.far(0).on_read  = [&](uint64_t sector) {
      if (sector == b1 && !write_done) ++early_reads;
    };
    env.far(0).on_response = [&](uint64_t start, unsigned beats, uint8_t) {
      if (b1 >= start && b1 < start + 32ull * beats) write_done = true;
    };
    const uint32_t prefetched = env.slice_counter(0, reg::SL_FAR_PF);
    const uint32_t demand     = env.slice_counter(0, reg::SL_FAR_DMD);
    const uint32_t evictions  = env.slice_counter(0, reg::SL_EVICT);
    env.far(0).settings().awready_rate = 0.0;

    TxnPtr write = full_write(env, b1, NO_ALLOC, ONE_WAY, 4);
    env.submit(1, write);
    env.step(40 + 10 * trial);
    TxnPtr read = sector_read(sector_addr(sbs[1], 0), READ_ALLOC, ONE_WAY, 5);
    env.submit(0, read);
    env.run_until([&] { return read->done; }, 20000, "the allocating read of B sector 0");
    env.step(400);

    env.checker().check(early_reads == 0,
                        "trial %u: B sector 1 read from far memory over the held write", trial);
    env.checker().check(env.slice_counter(0, reg::SL_FAR_PF) == prefetched,
                        "trial %u: SL_FAR_PF rose from %u with the only candidate held", trial,
                        prefetched);
    env.checker().check(env.slice_counter(0, reg::SL_FAR_DMD) == demand + 1 &&
                            env.slice_counter(0, reg::SL_EVICT) == evictions + 1,
                        "trial %u: the read of B sector 0 was not a demand fill that evicted A",
                        trial);
    env.far(0).settings().awready_rate = 1.0;
    env.run_until([&] { return write->done; }, 20000, "the write-around");
    expect_latest(env, 2, b1, NO_ALLOC, "prefetch hole");
    env.far(0).on_read     = nullptr;
    env.far(0).on_response = nullptr;
    settle(env);
  }
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Retry queue
// =============================================================================

// Tracker full, an allocating read of X is parked while a write-around of the
// same sector arrives a few cycles later from another port, at offsets that
// place the write in the compare stage as the read is parked
int model_p2_retry_push_forward(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  dirty_slice0(env);

  const std::vector<uint64_t> fresh = in_slice(env, 0, 560, 0x200000);
  size_t next = 0;
  const unsigned counts[] = {31, 32, 33};
  unsigned trial = 0;
  for (unsigned count : counts) {
    for (unsigned offset = 0; offset < 5; ++offset, ++trial) {
      std::vector<TxnPtr> all = load_tracker(env, fresh, next, count);
      const uint64_t x      = sector_addr(fresh[next++], (3 * trial + 1) % 32);
      TxnPtr read  = sector_read(x, READ_ALLOC, 0, 0x20);
      TxnPtr write = full_write(env, x, NO_ALLOC, 0, 0x21);
      env.submit(2, read);
      env.step(offset);
      env.submit(3, write);
      all.push_back(read);
      all.push_back(write);
      env.step(1500);
      env.far(0).settings().awready_rate = 1.0;
      wait_all(env, all, 200000, "the misses, the read and the write-around");
      env.far(0).read_latency = nullptr;
      expect_latest(env, 2, x, NO_ALLOC, "parked read");
      expect_latest(env, 3, x, READ_ALLOC, "parked read");
    }
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// The parked read is re-issued while the tracker is still full and parked
// again; the write-around of its sector must stay behind it
int model_p3_retry_head_stays(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  dirty_slice0(env);

  const std::vector<uint64_t> fresh = in_slice(env, 0, 400, 0x300000);
  size_t next = 0;
  const unsigned gaps[] = {8, 20, 40, 80, 160, 320};
  unsigned trial = 0;
  for (unsigned gap : gaps) {
    std::vector<TxnPtr> all = load_tracker(env, fresh, next, 40);
    const uint64_t x      = sector_addr(fresh[next++], (5 * trial + 2) % 32);
    TxnPtr read  = sector_read(x, READ_ALLOC, 0, 0x20);
    TxnPtr write = full_write(env, x, NO_ALLOC, 0, 0x21);
    env.submit(2, read);
    env.step(gap);
    env.submit(3, write);
    all.push_back(read);
    all.push_back(write);

    // fills release single entries, so the read is re-issued and fails again
    env.step(2500);
    env.far(0).settings().awready_rate = 1.0;
    // a lost request would hold the drain at the end for its whole limit
    if (!wait_all(env, all, 200000, "the misses, the read and the write-around"))
      return env.finish();
    env.far(0).read_latency = nullptr;
    expect_latest(env, 2, x, NO_ALLOC, "re-parked read");
    expect_latest(env, 3, x, READ_ALLOC, "re-parked read");
    ++trial;
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Tracker ownership and release
// =============================================================================

// Allocating read of C sector 0 with a fixed far latency, a second allocating
// read of C sector 4 that waits on the owner, and a write-around of sector 4
// timed to reach the slice around the fill completion
int model_p4_owner_holds_replays(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned LATENCY = 300;
  const std::vector<uint64_t> sbs = in_slice(env, 0, 32, 0x40000);

  int64_t fill_issue = -1;
  uint64_t first = 0;
  env.far(0).read_latency = [](uint64_t) { return LATENCY; };
  env.far(0).on_read      = [&](uint64_t sector) {
    if (sector == first && fill_issue < 0) fill_issue = env.cycle();
  };

  unsigned trial = 0;
  for (int delta = -14; delta <= 16; delta += 2, ++trial) {
    const uint64_t c = sbs[trial];
    first = sector_addr(c, 0);
    fill_issue = -1;
    const uint64_t waiter = sector_addr(c, 4);

    TxnPtr owner  = sector_read(first, READ_ALLOC, 0, 2);
    env.submit(0, owner);
    env.run_until([&] { return fill_issue >= 0; }, 5000, "the far read of the fill");
    TxnPtr waiting = sector_read(waiter, READ_ALLOC, 0, 3);
    env.submit(1, waiting);
    while (env.cycle() < fill_issue + LATENCY + delta) env.step();
    TxnPtr third = full_write(env, waiter, NO_ALLOC, 0, 4);
    TxnPtr reread = sector_read(first, READ_ALLOC, 0, 5);
    env.submit(2, third);
    env.submit(3, reread);
    // a lost request would hold the drain at the end for its whole limit
    if (!wait_all(env, {owner, waiting, third, reread}, 60000, "the owner, waiter and third"))
      return env.finish();
    expect_latest(env, 2, waiter, NO_ALLOC, "waiter replay");
    expect_latest(env, 3, waiter, READ_ALLOC, "waiter replay");
  }
  env.far(0).read_latency = nullptr;
  env.far(0).on_read      = nullptr;
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Reads of A timed so that one of them is compared in the cycle the fill of
// A releases its tracker entry. Each read arrives at its own offset from the
// fill's far data, over a window wider than the fill's path to DRAM, and none
// may be lost.
int model_p5_tracker_release_forward(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned LATENCY = 250;
  const std::vector<uint64_t> sbs = in_slice(env, 1, 80, 0x50000);

  int64_t fill_issue = -1;
  uint64_t first = 0;
  env.far(1).read_latency = [](uint64_t) { return LATENCY; };
  env.far(1).on_read      = [&](uint64_t sector) {
    if (sector == first && fill_issue < 0) fill_issue = env.cycle();
  };

  unsigned trial = 0;
  for (int delta = -10; delta < 60; ++delta, ++trial) {
    const uint64_t a = sbs[trial];
    first = sector_addr(a, 6);
    fill_issue = -1;

    TxnPtr fill = sector_read(first, READ_ALLOC, 0, 2);
    env.submit(0, fill);
    env.run_until([&] { return fill_issue >= 0; }, 5000, "the far read of the fill");
    while (env.cycle() < fill_issue + LATENCY + delta) env.step();
    TxnPtr same  = sector_read(first, READ_ALLOC, 0, 3);
    TxnPtr other = sector_read(sector_addr(a, 9), READ_ALLOC, 0, 4);
    env.submit(1 + trial % 2, same);
    env.submit(2 - trial % 2, other);
    env.step(1);
    TxnPtr late = sector_read(sector_addr(a, 6 + trial % 3), NO_ALLOC, 0, 5);
    env.submit(3, late);
    // a lost read would hold the drain at the end for its whole limit
    if (!wait_all(env, {fill, same, other, late}, 20000, "reads of A around the fill release"))
      return env.finish();
  }
  env.far(1).read_latency = nullptr;
  env.far(1).on_read      = nullptr;
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Replacement
// =============================================================================

// Tree pseudo-LRU state of one set (section 5.3)
struct TreeLru {
  unsigned pair = 0, low = 0, high = 0;

  void touch(unsigned way) {
    if (way < 2) {
      pair = 1;
      low  = way == 0;
    } else {
      pair = 0;
      high = way == 2;
    }
  }
  unsigned victim() const { return pair == 0 ? low : 2 + high; }
};

// A set of four clean ways is brought to a known pseudo-LRU state, then one
// port reads way 0 and way 2 a few cycles apart, so that the second lookup
// reads the pseudo-LRU array in the cycle the first one writes it. The next
// allocation must replace the way that both accesses leave as the victim.
// Losing the first access would make the victim way 0 or way 2 instead.
int model_p6_plru_forward(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);

  unsigned trial = 0;
  for (unsigned gap = 0; gap < 8; ++gap) {
    for (unsigned order = 0; order < 2; ++order, ++trial) {
      const std::vector<uint64_t> sbs = same_set(env, 0, trial % env.num_sets(), 5,
                                                 0x60000 + 0x4000 * trial);
      TreeLru tree;
      for (unsigned way = 0; way < 4; ++way) {
        perform(env, 0, full_write(env, sector_addr(sbs[way], way), WRITE_ALLOC));
        tree.touch(way);
      }
      settle(env, 100);
      for (unsigned way : {1u, 3u}) {
        perform(env, 0, sector_read(sector_addr(sbs[way], way), NO_ALLOC, 0, 2));
        tree.touch(way);
        env.step(50);
      }

      const unsigned first = order ? 2 : 0, second = order ? 0 : 2;
      TxnPtr one = sector_read(sector_addr(sbs[first], first), NO_ALLOC, 0, 3);
      TxnPtr two = sector_read(sector_addr(sbs[second], second), NO_ALLOC, 0, 4);
      env.submit(0, one);
      env.step(gap);
      env.submit(0, two);
      wait_all(env, {one, two}, 20000, "the two hits");
      tree.touch(first);
      tree.touch(second);
      settle(env, 100);

      const unsigned victim    = tree.victim();
      const uint32_t evictions = env.slice_counter(0, reg::SL_EVICT);
      perform(env, 1, sector_read(sector_addr(sbs[4], 9), READ_ALLOC, 0, 5));
      settle(env, 100);
      env.checker().check(env.slice_counter(0, reg::SL_EVICT) == evictions + 1,
                          "gap %u order %u: the allocation did not replace a way", gap, order);
      for (unsigned way = 0; way < 4; ++way) {
        const uint32_t hits = env.slice_counter(0, reg::SL_HIT);
        perform(env, 2, sector_read(sector_addr(sbs[way], way), NO_ALLOC, 0, 6));
        const bool resident = env.slice_counter(0, reg::SL_HIT) == hits + 1;
        env.checker().check(resident == (way != victim),
                            "gap %u order %u: way %u is %s after the allocation, and the "
                            "pseudo-LRU victim is way %u",
                            gap, order, way, resident ? "resident" : "gone", victim);
      }
    }
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& model_tests() {
  static const std::vector<TestEntry> list = {
      {"model_m5_clean_waits_eviction", model_m5_clean_waits_eviction},
      {"model_m6_far_write_hold", model_m6_far_write_hold},
      {"model_m7_prefetch_skips_hazard", model_m7_prefetch_skips_hazard},
      {"model_p2_retry_push_forward", model_p2_retry_push_forward},
      {"model_p3_retry_head_stays", model_p3_retry_head_stays},
      {"model_p4_owner_holds_replays", model_p4_owner_holds_replays},
      {"model_p5_tracker_release_forward", model_p5_tracker_release_forward},
      {"model_p6_plru_forward", model_p6_plru_forward},
  };
  return list;
}

}  // namespace bdz
