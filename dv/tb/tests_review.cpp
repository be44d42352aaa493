// =============================================================================
// tests_review.cpp : directed cases of the plan's review findings
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <set>
#include <vector>

#include "tb/directed.h"
#include "tb/tag_probe.h"
#include "tb/tests.h"
#include "tb/tests_dt.h"

namespace bdz {

namespace {

using namespace directed;

constexpr unsigned CLEAN_SLICE    = 0;
constexpr unsigned TAG_WAYS       = 4;
constexpr unsigned STREAM_SECTORS = SUPERBLOCK_BYTES / SECTOR_BYTES;

// =============================================================================
// Bound terms
// =============================================================================

// Terms of specification section 10.4 for the default registers, with L_far
// taken as the far model's longest latency plus 128 cycles of queueing, as
// the testbench's completion check takes it
struct JointBound {
  int64_t l_far;
  int64_t t_ch;
  int64_t t_own;
  int64_t t_0;
  int64_t read;  // one sector, no write ahead, K + n at most RB
};

JointBound joint_bound(Env& env, int64_t t_slot) {
  constexpr int64_t Q_PQ = 4, M = 64, Q_F = 64, F_R = 64, F_W = 32, E = 32, RB = 128;
  auto ceil_div = [](int64_t a, int64_t b) { return (a + b - 1) / b; };
  JointBound bound;
  bound.l_far = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    const FarSettings& far = env.far(port).settings();
    bound.l_far = std::max<int64_t>(bound.l_far, int64_t(far.latency_max) + 128);
    bound.l_far = std::max<int64_t>(bound.l_far, int64_t(far.write_latency) + 128);
  }
  const DramTiming timing;
  bound.t_ch          = t_ch_cycles(timing, 256, 8);
  const int64_t d_w   = ceil_div(32 * M + Q_F + E, F_W) * (bound.l_far + 8);
  const int64_t d_r   = ceil_div(Q_F + 1, F_R) * (bound.l_far + 2);
  bound.t_own         = bound.t_ch + d_w + 12;
  const int64_t t_fr  = d_w + bound.t_ch + d_r;
  const int64_t t_rel = 4 + 2 * bound.t_own + t_fr + bound.t_ch;
  const int64_t t_adm = Q_PQ * t_slot + t_rel;
  bound.t_0  = t_adm + 4 + 2 * bound.t_own + t_fr + 2 * bound.t_ch + timing.t_rl + 12;
  bound.read = bound.t_0 + 2 * RB;
  return bound;
}

// T_SLOT with the I_H term of section 10.6
int64_t line_slot_cycles() {
  constexpr int64_t W_S = 128, R_Q = 64, M = 64, L_E = 4;
  const int64_t i_h = 2 * (2 * W_S + R_Q + 8 + L_E);
  return (8 * (2 * (W_S + R_Q + 4) + 3 * R_Q + M + 19 + i_h) + 6) / 7;
}

// Host requests of the run, their longest wait and the completions in slice 0
struct WaitLog {
  int64_t  longest      = 0;
  int64_t  longest_addr = -1;
  uint64_t done         = 0;
  int64_t  last_done    = -1;
  int64_t  longest_gap  = 0;
  int64_t  gap_from     = 0;
  int64_t  gap_to       = 0;

  void take(const AxiTxn& txn) {
    if (txn.done_cycle - txn.addr_cycle > longest) {
      longest      = txn.done_cycle - txn.addr_cycle;
      longest_addr = txn.addr_cycle;
    }
    ++done;
  }
  void completion(int64_t cycle) {
    if (last_done >= 0 && cycle - last_done > longest_gap) {
      longest_gap = cycle - last_done;
      gap_from    = last_done;
      gap_to      = cycle;
    }
    last_done = cycle;
  }
};

// =============================================================================
// DR-37: host retries behind a long clean that keeps every returned unit
// =============================================================================

// Slice 0 holds 3,072 fully dirty superblocks in one range. Ports 0 and 1
// write, and port 2 reads, new superblocks of 16 other sets of slice 0 whose
// four ways hold dirty host data, so each of them is an allocating miss with
// a dirty victim that needs a tracker entry and an eviction credit. A range
// clean of the dirty range then needs the same units for 64 far beats per
// superblock, and far reads take 30 to 40 cycles. Port 3 reads a resident
// clean superblock of slice 0 once every 2,000 cycles. Every request must
// complete within the joint bound of section 10.4, which the testbench
// checks for each one, and each of port 3's read hits within T_0* + 2 x RB.
int dr37_clean_host_retry(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = 30;
    far.latency_max  = 40;
  }
  TagProbe* probe = TagProbe::active;
  if (!env.checker().check(probe != nullptr && probe->park_complete(),
                           "no tag probe or maintenance park monitor attached"))
    return env.finish();

  // fully dirty range in slice 0
  constexpr unsigned DIRTY_SBS = 3072;
  constexpr uint64_t RANGE     = 0x800000;
  const std::vector<uint64_t> dirty = in_slice(env, CLEAN_SLICE, DIRTY_SBS, RANGE);
  const uint64_t first = dirty.front();
  const uint64_t last  = dirty.back();
  std::set<uint32_t> used_sets;
  for (uint64_t sb : dirty) used_sets.insert(place(sb, env.set_w()).set);

  // resident clean superblock for the read hits, and the sets of the misses
  constexpr unsigned MISS_SETS = 16;
  std::vector<uint32_t> miss_sets;
  uint32_t hit_set = 0;
  for (uint32_t set = 1; miss_sets.size() <= MISS_SETS; set += 97) {
    const uint32_t candidate = set % env.num_sets();
    if (used_sets.count(candidate)) continue;
    used_sets.insert(candidate);
    if (miss_sets.size() < MISS_SETS)
      miss_sets.push_back(candidate);
    else
      hit_set = candidate;
    if (miss_sets.size() == MISS_SETS && hit_set != 0) break;
  }
  const uint64_t hit_sb = env.superblock_at(CLEAN_SLICE, hit_set, 3);
  for (unsigned quarter = 0; quarter < 4; ++quarter)
    env.submit(3, make_read(hit_sb * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                            uint8_t(quarter), READ_ALLOC));

  unsigned submitted = 0;
  for (uint64_t sb : dirty)
    for (unsigned quarter = 0; quarter < 4; ++quarter) {
      const unsigned port = submitted++ % HOST_PORTS;
      env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
      env.submit(port, make_write(sb * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                                  uint8_t(quarter), WRITE_ALLOC, env.random()));
    }

  // four dirty host superblocks in each miss set
  std::array<uint32_t, MISS_SETS> next_tag{};
  for (unsigned index = 0; index < MISS_SETS; ++index)
    for (next_tag[index] = 0x100; next_tag[index] < 0x104; ++next_tag[index]) {
      const uint64_t sb = env.superblock_at(CLEAN_SLICE, miss_sets[index], next_tag[index]);
      const unsigned port = index % HOST_PORTS;
      env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
      env.submit(port, full_write(env, sector_addr(sb, 0), WRITE_ALLOC, 0, 4));
    }
  settle(env);

  unsigned dirty_full = 0;
  for (uint64_t sb : dirty) {
    const Placement where = place(sb, env.set_w());
    for (unsigned way = 0; way < TAG_WAYS; ++way) {
      const TagEntry& entry = probe->entry(CLEAN_SLICE, way, where.set);
      if (entry.valid &&
          env.superblock_at(CLEAN_SLICE, where.set, tag_of_stored(entry.tag, env.set_w())) == sb &&
          entry.dirty == 0xFFFFFFFFu)
        ++dirty_full;
    }
  }
  env.checker().check(dirty_full == DIRTY_SBS, "%u of %u superblocks of the range fully dirty "
                      "before the clean", dirty_full, DIRTY_SBS);

  // misses with dirty victims from ports 0 to 2, read hits from port 3
  const JointBound bound = joint_bound(env, t_slot_cycles());
  WaitLog waits;
  std::vector<TxnPtr> hits;
  unsigned miss_index = 0;
  int64_t  next_hit   = 0;
  bool     traffic_on = true;
  auto note_done = [&](AxiTxn& txn) {
    waits.take(txn);
    waits.completion(txn.done_cycle);
  };
  env.on_cycle = [&] {
    if (!traffic_on) return;
    for (unsigned port = 0; port < 3; ++port)
      while (env.host(port).queued() < 4) {
        const unsigned index = miss_index++ % MISS_SETS;
        const uint64_t sb = env.superblock_at(CLEAN_SLICE, miss_sets[index], next_tag[index]++);
        TxnPtr txn = port < 2 ? full_write(env, sector_addr(sb, 1), WRITE_ALLOC, 0, uint8_t(port))
                              : sector_read(sector_addr(sb, 1), READ_ALLOC, 0, 2);
        txn->on_done = note_done;
        env.submit(port, txn);
      }
    if (env.cycle() >= next_hit && (hits.empty() || hits.back()->done)) {
      TxnPtr txn = sector_read(sector_addr(hit_sb, unsigned(hits.size() % STREAM_SECTORS)),
                               NO_ALLOC, 0, 7);
      txn->on_done = note_done;
      env.submit(3, txn);
      hits.push_back(txn);
      next_hit = env.cycle() + 2000;
    }
  };
  constexpr int64_t WARMUP = 4000, POLL = 64, CAP = 1500000;
  env.step(WARMUP);
  const WaitLog before_walk = waits;
  const ParkCounts parks    = probe->park_counts(CLEAN_SLICE);
  const uint32_t evictions  = env.slice_counter(CLEAN_SLICE, reg::SL_EVICT);
  const uint32_t lookups    = env.slice_counter(CLEAN_SLICE, reg::SL_LOOKUP);
  const size_t   hits_from  = hits.size();
  waits = WaitLog();

  // the clean, with traffic until it ends or the run's cap passes
  env.maint_range(first, last);
  const int64_t command = env.maint_start(false, true);
  bool busy = command >= 0;
  while (busy && env.cycle() - command < CAP) {
    env.step(POLL);
    busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
  }
  const int64_t clean_cycles = env.cycle() - command;
  traffic_on = false;
  int64_t open_longest = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port)
    env.host(port).for_each_open([&](const AxiTxn& txn) {
      if (txn.addr_cycle >= 0) open_longest = std::max(open_longest, env.cycle() - txn.addr_cycle);
    });
  const ParkCounts& now = probe->park_counts(CLEAN_SLICE);
  const uint32_t evicted = env.slice_counter(CLEAN_SLICE, reg::SL_EVICT) - evictions;
  const uint32_t looked  = env.slice_counter(CLEAN_SLICE, reg::SL_LOOKUP) - lookups;

  int64_t hit_longest = 0;
  unsigned hit_count = 0;
  for (size_t index = hits_from; index < hits.size(); ++index) {
    const TxnPtr& txn = hits[index];
    if (txn->addr_cycle < 0 || txn->addr_cycle < command) continue;
    ++hit_count;
    const int64_t wait = txn->done ? txn->done_cycle - txn->addr_cycle
                                   : env.cycle() - txn->addr_cycle;
    hit_longest = std::max(hit_longest, wait);
    env.checker().check(txn->done && wait <= bound.read, "read hit to slice %u at AR %lld %s "
                        "after %lld cycles, bound %lld (section 10.4)", CLEAN_SLICE,
                        static_cast<long long>(txn->addr_cycle),
                        txn->done ? "completed" : "still open", static_cast<long long>(wait),
                        static_cast<long long>(bound.read));
  }

  std::printf("dr37_clean_host_retry: %u fully dirty superblocks, range clean %s after %lld "
              "cycles, %u slice %u lookups and %u evictions meanwhile, measured by make "
              "test-dt\n",
              dirty_full, busy ? "still busy" : "done", static_cast<long long>(clean_cycles),
              looked, CLEAN_SLICE, evicted);
  std::printf("dr37_clean_host_retry: before the clean %llu host requests done, longest wait "
              "%lld cycles. During it %llu done, longest wait %lld cycles (AR or AW at %lld), "
              "longest gap between completions %lld cycles (%lld to %lld), %lld for the "
              "longest still open. Bound of a one-sector read %lld (section 10.4, L_far %lld)\n",
              static_cast<unsigned long long>(before_walk.done),
              static_cast<long long>(before_walk.longest),
              static_cast<unsigned long long>(waits.done), static_cast<long long>(waits.longest),
              static_cast<long long>(waits.longest_addr), static_cast<long long>(waits.longest_gap),
              static_cast<long long>(waits.gap_from), static_cast<long long>(waits.gap_to),
              static_cast<long long>(open_longest), static_cast<long long>(bound.read),
              static_cast<long long>(bound.l_far));
  std::printf("dr37_clean_host_retry: %u read hits during the clean, longest %lld cycles. "
              "Maintenance park: %llu parked, %llu cancels, %llu passed, %llu credits returned\n",
              hit_count, static_cast<long long>(hit_longest),
              static_cast<unsigned long long>(now.parked - parks.parked),
              static_cast<unsigned long long>(now.cancelled - parks.cancelled),
              static_cast<unsigned long long>(now.passed - parks.passed),
              static_cast<unsigned long long>(now.credits - parks.credits));
  env.checker().check(!busy, "the range clean did not end within %lld cycles",
                      static_cast<long long>(CAP));
  env.checker().check(hit_count > 0, "no read hit was issued during the clean");
  env.checker().check(evicted > 0, "no host miss evicted a victim during the clean");

  env.on_cycle = nullptr;
  env.drain(400000);
  if (!busy)
    env.clean_covers(command, [&](uint64_t sector) {
      const uint64_t sb = superblock_of(sector);
      return sb >= first && sb <= last;
    });
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DT-15: the line fill of a command's last lookup under a full pipeline
// =============================================================================

// Four ports stream 16-beat read hits over 64 resident superblocks of slice
// 0, in sets on other lines than that of X. X is fully dirty, and its line
// then takes another set of the same line (Y), so the clean's only lookup
// misses the line. The fill's read slot, install and replays come only in
// maintenance turns. The clean must end within the walk lookup, the read
// slot, the install and the replay, each T_SLOT (section 10.6), the fill's
// two channel commands and fixed cycles (T_FILL with no old owner), and
// T_OWN* for the write-back of X (10.4). Once SL_LINE_MISS shows the clean's
// line miss, reads of Y and of a third set of the line are issued, and must
// end within the same bound plus the admission of their own port queue.
int dt15_clean_line_turn(Env& env) {
  tag_cache::Geometry geometry;
  if (!tag_cache::dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);

  const uint32_t set_x  = 0x80;
  const uint32_t set_y  = set_x + geometry.lines();
  const uint32_t set_z  = set_x + 2 * geometry.lines();
  const uint64_t clean  = env.superblock_at(CLEAN_SLICE, set_x, 1);
  const uint64_t other  = env.superblock_at(CLEAN_SLICE, set_y, 1);
  const uint64_t third  = env.superblock_at(CLEAN_SLICE, set_z, 1);

  // resident stream data, four ways of 16 sets on other lines
  std::vector<uint64_t> resident;
  for (uint32_t set = 0x10; set < 0x20; ++set)
    for (uint32_t tag = 1; tag <= TAG_WAYS; ++tag)
      resident.push_back(env.superblock_at(CLEAN_SLICE, set, tag));
  for (size_t index = 0; index < resident.size(); ++index)
    tag_cache::make_resident(env, resident[index], index % HOST_PORTS);
  for (unsigned quarter = 0; quarter < 4; ++quarter) {
    env.run_until([&] { return env.host(0).queued() < 8; }, 100000, "a write slot");
    env.submit(0, make_write(clean * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                             uint8_t(quarter), WRITE_ALLOC, env.random()));
  }
  settle(env);
  tag_cache::make_resident(env, third, 1);
  settle(env);
  tag_cache::make_resident(env, other, 2);
  settle(env);
  const bool line_other = env.line_holds(CLEAN_SLICE, set_y) && !env.line_holds(CLEAN_SLICE, set_x);
  env.checker().check(line_other, "line 0x%x of slice %u does not hold set 0x%x alone before the "
                      "clean", geometry.line_of(set_x), CLEAN_SLICE, set_y);

  std::vector<uint64_t> next(HOST_PORTS, 0);
  bool traffic_on = true;
  env.on_cycle = [&] {
    if (!traffic_on) return;
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      while (env.host(port).queued() < 4) {
        const uint64_t sb = resident[(next[port]++ * 7 + port * 16) % resident.size()];
        env.submit(port, make_read(sb * SUPERBLOCK_BYTES + 512 * (next[port] % 4), 15, 5,
                                   BURST_INCR, uint8_t(port), NO_ALLOC));
      }
  };
  constexpr int64_t WARMUP = 1000, QUIET = 2000, POLL = 16;
  env.step(WARMUP);
  const uint32_t quiet_lookups = env.slice_counter(CLEAN_SLICE, reg::SL_LOOKUP);
  env.step(QUIET);
  const double host_rate =
      double(env.slice_counter(CLEAN_SLICE, reg::SL_LOOKUP) - quiet_lookups) / double(QUIET);
  const tag_cache::LineCounters lines_before = tag_cache::line_counters(env);

  // bound of the clean, and of the reads that meet its fill
  const int64_t    t_slot  = line_slot_cycles();
  const JointBound joint   = joint_bound(env, t_slot);
  const int64_t    k_f     = 2 + 7 + 1 + 5 + 6;
  const int64_t    fill    = 3 * t_slot + 2 * joint.t_ch + DramTiming().t_rl + k_f;
  const int64_t    limit   = t_slot + fill + joint.t_own;
  const int64_t    read_limit = limit + 4 * t_slot;

  env.maint_range(clean, clean);
  const int64_t command = env.maint_start(false, true);
  std::vector<TxnPtr> line_reads;
  bool busy = command >= 0;
  int64_t done_cycle = -1;
  auto reads_done = [&] {
    for (const TxnPtr& txn : line_reads)
      if (!txn->done) return false;
    return line_reads.size() == 2;
  };
  int64_t missed = -1;
  while (command >= 0 && env.cycle() - command <= limit && (busy || !reads_done())) {
    if (missed < 0 && env.slice_counter(CLEAN_SLICE, reg::SL_LINE_MISS) !=
                          lines_before.miss[CLEAN_SLICE])
      missed = env.cycle();
    if (line_reads.empty() && missed >= 0) {
      line_reads.push_back(sector_read(sector_addr(other, 3), NO_ALLOC, 0, 9));
      env.submit(0, line_reads.back());
    }
    if (line_reads.size() == 1 && env.cycle() - missed >= 32) {
      line_reads.push_back(sector_read(sector_addr(third, 4), NO_ALLOC, 0, 9));
      env.submit(1, line_reads.back());
    }
    env.step(POLL);
    if (busy) {
      busy = env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY;
      if (!busy) done_cycle = env.cycle();
    }
  }
  const int64_t stream_end = env.cycle();
  traffic_on = false;
  const tag_cache::LineCounters lines = tag_cache::line_counters(env) - lines_before;
  const bool line_x = env.line_holds(CLEAN_SLICE, set_x);

  // what happens once the stream stops
  bool late = false;
  while (busy && !late && env.cycle() - stream_end < 100000)
    late = !(env.apb_read(reg::MAINT_STATUS) & reg::MAINT_BUSY);
  std::printf("dt15_clean_line_turn: slice %u ran %.3f host lookups per cycle before the clean, "
              "clean of superblock 0x%llx (set 0x%x, line 0x%x) %s, bound %lld (T_SLOT %lld, "
              "T_CH %lld, T_OWN* %lld), measured by make test\n",
              CLEAN_SLICE, host_rate, static_cast<unsigned long long>(clean), set_x,
              geometry.line_of(set_x),
              busy ? (late ? "ended only after the stream stopped" : "never ended") : "done",
              static_cast<long long>(limit), static_cast<long long>(t_slot),
              static_cast<long long>(joint.t_ch), static_cast<long long>(joint.t_own));
  if (!busy)
    std::printf("dt15_clean_line_turn: the clean took %lld cycles\n",
                static_cast<long long>(done_cycle - command));
  std::printf("dt15_clean_line_turn: over the stream %u line misses, %u line write-backs in "
              "slice %u, line then holds set 0x%x: %s\n",
              lines.miss[CLEAN_SLICE], lines.wb[CLEAN_SLICE], CLEAN_SLICE, set_x,
              line_x ? "yes" : "no");
  env.checker().check(missed >= 0, "the clean's lookup never missed the line (SL_LINE_MISS)");
  if (missed >= 0)
    std::printf("dt15_clean_line_turn: the clean's line miss counted %lld cycles after the "
                "command, the reads of the line issued then\n",
                static_cast<long long>(missed - command));
  env.checker().check(!busy, "the range clean of one superblock did not end within %lld cycles "
                      "under the read stream", static_cast<long long>(limit));
  for (const TxnPtr& txn : line_reads) {
    const int64_t wait = txn->done ? txn->done_cycle - txn->addr_cycle
                                   : stream_end - txn->addr_cycle;
    std::printf("dt15_clean_line_turn: read of 0x%llx %s after %lld cycles\n",
                static_cast<unsigned long long>(txn->addr), txn->done ? "done" : "still open",
                static_cast<long long>(wait));
    env.checker().check(txn->done && txn->addr_cycle >= 0 && wait <= read_limit,
                        "read of 0x%llx on the clean's line %s after %lld cycles, bound %lld",
                        static_cast<unsigned long long>(txn->addr),
                        txn->done ? "completed" : "still open", static_cast<long long>(wait),
                        static_cast<long long>(read_limit));
  }
  env.checker().check(line_reads.size() == 2, "only %zu reads of the line were issued",
                      line_reads.size());

  env.on_cycle = nullptr;
  env.drain(400000);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& review_tests() {
  static const std::vector<TestEntry> list = {
      {"dr37_clean_host_retry", dr37_clean_host_retry},
      {"dt15_clean_line_turn", dt15_clean_line_turn},
  };
  return list;
}

}  // namespace bdz
