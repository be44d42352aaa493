// =============================================================================
// tests_tag_pipe.cpp : tag pipeline slot share and retry tests
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tb/directed.h"
#include "tb/maint_share.h"
#include "tb/tests_dt.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Helpers
// =============================================================================

using maint_share::NewDirtyStream;
using maint_share::one_per_set;
using maint_share::slice_sum;
using maint_share::way_power;

std::array<uint32_t, 2> slice_lookups(Env& env) {
  return {env.slice_counter(0, reg::SL_LOOKUP), env.slice_counter(1, reg::SL_LOOKUP)};
}

// One resident clean superblock in way 0 of every set, with one way enabled
std::array<std::vector<uint64_t>, 2> fill_way0(Env& env) {
  std::array<std::vector<uint64_t>, 2> sbs = {one_per_set(env, 0, 0x20000),
                                              one_per_set(env, 1, 0x20000)};
  for (unsigned slice = 0; slice < 2; ++slice) {
    for (unsigned index = 0; index < sbs[slice].size(); ++index) {
      for (unsigned quarter = 0; quarter < 4; ++quarter) {
        const unsigned port = 2 * slice + quarter % 2;
        env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a prefill slot");
        env.submit(port, make_read(sbs[slice][index] * SUPERBLOCK_BYTES + 512 * quarter, 15, 5,
                                   BURST_INCR, quarter, READ_ALLOC));
      }
    }
  }
  settle(env);
  const uint32_t evictions = slice_sum(env, reg::SL_EVICT);
  env.checker().check(evictions == 0, "%u evictions while way 0 was filled", evictions);
  return sbs;
}

// =============================================================================
// DR-27: host share of lookup slots under drains and maintenance
// =============================================================================

// With one way enabled, one resident clean superblock per set fills way 0.
// Ports 0 and 1 feed slice 0 and ports 2 and 3 slice 1 with one-beat writes
// that each set a new dirty bit, visiting every set before the next sector,
// so no two writes in the update buffer merge and each needs a RAM cycle of
// its own. Alone they get one lookup in two slots. A grow to four ways then
// writes an init entry with every maintenance lookup. Maintenance may take
// one slot in eight with its drains, so the host must keep 7 lookups in 16.
// The window allows UB_ENTRIES / 2 lookups less, because the update buffer
// may hold up to UB_ENTRIES more entries at the start of the window than at
// its end, and each extra drain takes a RAM cycle at one lookup per two.
// Host and walk then fill the RAM cycles exactly, so without the allowance
// the check would depend on where the window edges fall.
int dr27_maint_share_drains(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  if (!way_power(env, 1, 100000)) return env.finish();

  NewDirtyStream stream{env, fill_way0(env)};
  const uint32_t misses = slice_sum(env, reg::SL_MISS);
  stream.start();

  constexpr int64_t WARMUP = 200, QUIET = 400, SETTLE = 50, WINDOW = 600;
  env.step(WARMUP);
  std::array<uint32_t, 2> before = slice_lookups(env);
  int64_t start = env.cycle();
  env.step(QUIET);
  std::array<uint32_t, 2> after = slice_lookups(env);
  std::array<double, 2> quiet{};
  for (unsigned slice = 0; slice < 2; ++slice)
    quiet[slice] = double(after[slice] - before[slice]) / double(env.cycle() - start);

  const int64_t grow = env.cycle();
  env.checker().check(env.apb_write(reg::WAY_PWR_CMD, 4), "WAY_PWR_CMD 4 refused");
  env.step(SETTLE);
  before = slice_lookups(env);
  start  = env.cycle();
  env.step(WINDOW);
  after = slice_lookups(env);
  const int64_t cycles = env.cycle() - start;
  const bool growing = env.apb_read(reg::WAY_PWR_STATUS) & reg::WAY_PWR_BUSY;
  const bool short_of_writes = stream.ran_out;

  uint32_t status = 0;
  do {
    status = env.apb_read(reg::WAY_PWR_STATUS);
  } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - grow < 200000);
  const int64_t grow_cycles = env.cycle() - grow;
  env.on_cycle = nullptr;
  env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == 4,
                      "WAY_PWR_STATUS 0x%x after the grow to 4 ways", status);
  env.apb_write(reg::IRQ_STATUS, reg::IRQ_PWR_DONE);

  constexpr unsigned UB_ENTRIES = 8;
  const double       share      = 7.0 / 16.0;
  const double       least      = share * double(cycles) - UB_ENTRIES / 2;
  for (unsigned slice = 0; slice < 2; ++slice) {
    const uint32_t lookups = after[slice] - before[slice];
    const double   rate    = double(lookups) / double(cycles);
    std::printf("slice %u: host lookups per cycle %.4f alone and %.4f during the grow (%u in %lld "
                "cycles), limit %.4f less %u lookups (%.1f), measured by make test\n",
                slice, quiet[slice], rate, lookups, static_cast<long long>(cycles), share,
                UB_ENTRIES / 2, least);
    env.checker().check(double(lookups) >= least,
                        "slice %u: %u host lookups in %lld cycles during the grow, below the 7 in "
                        "16 of T_SLOT less %u", slice, lookups, static_cast<long long>(cycles),
                        UB_ENTRIES / 2);
  }
  std::printf("grow of 3 ways by %u sets took %lld cycles\n", env.num_sets(),
              static_cast<long long>(grow_cycles));
  env.checker().check(growing, "the grow ended inside the measured window");
  env.checker().check(!short_of_writes, "the write stream ran out inside the measured window");
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// DR-29: maintenance turns that meet a closed S0
// =============================================================================

// The write hits of dr27_maint_share_drains close S0 in runs, because the
// update buffer fills. A grow from one way to four writes an init entry with
// every lookup, and each entry owes a drain turn, so the walk issues one
// lookup in 16 cycles if no turn is lost or late. The grow takes three
// lookups per set (specification, section 8.5) and must finish within 16
// cycles per lookup plus MARGIN, which covers the first turn, the pipeline
// and drain of the last lookup, the settle cycles and the status reads. Each
// trial starts the grow at another offset into the stream.
int dr29_maint_turn_closed(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  if (!way_power(env, 1, 100000)) return env.finish();
  NewDirtyStream stream{env, fill_way0(env)};
  const uint32_t misses = slice_sum(env, reg::SL_MISS);

  constexpr unsigned TRIALS = 3, ADDED_WAYS = 3;
  constexpr int64_t  WARMUP = 200, MARGIN = 64;
  const unsigned     lookups = ADDED_WAYS * env.num_sets();
  const int64_t      limit   = 16 * int64_t(lookups) + MARGIN;

  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    stream.start();
    env.step(WARMUP + 3 * trial);
    const std::array<uint32_t, 2> before = slice_lookups(env);
    const int64_t start = env.cycle();
    env.checker().check(env.apb_write(reg::WAY_PWR_CMD, 4), "WAY_PWR_CMD 4 refused");
    uint32_t status = 0;
    do {
      status = env.apb_read(reg::WAY_PWR_STATUS);
    } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - start < 200000);
    const int64_t                 cycles = env.cycle() - start;
    const std::array<uint32_t, 2> after  = slice_lookups(env);
    const bool short_of_writes = stream.ran_out;
    env.on_cycle = nullptr;
    env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == 4,
                        "trial %u: WAY_PWR_STATUS 0x%x after the grow to 4 ways", trial, status);
    env.apb_write(reg::IRQ_STATUS, reg::IRQ_PWR_DONE);

    std::printf("trial %u: grow of %u lookups per slice took %lld cycles (%.2f per lookup), "
                "limit %lld, host lookups per cycle %.4f and %.4f, measured by make test\n",
                trial, lookups, static_cast<long long>(cycles), double(cycles) / lookups,
                static_cast<long long>(limit), double(after[0] - before[0]) / double(cycles),
                double(after[1] - before[1]) / double(cycles));
    env.checker().check(cycles <= limit,
                        "trial %u: the grow took %lld cycles, above %lld for one lookup in 16 "
                        "cycles", trial, static_cast<long long>(cycles),
                        static_cast<long long>(limit));
    env.checker().check(!short_of_writes, "trial %u: the write stream ran out during the grow",
                        trial);

    // back to one way, with clean data for the next stream
    settle(env);
    if (!way_power(env, 1, 100000)) break;
    if (env.maint_start(false, false) < 0 || !env.maint_wait(100000)) break;
  }
  const uint32_t missed = slice_sum(env, reg::SL_MISS) - misses;
  env.checker().check(missed == 0, "%u write lookups missed over resident data", missed);

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Retry queue: a re-issued lookup that hits
// =============================================================================

// A range clean walks slice 0 over superblocks D1 to D4 and X with far
// writes held. D1 and D2 have all 32 sectors dirty, so D1 fills the eviction
// buffer and D2 then holds the engine. The walk passes about 200 absent
// superblocks before D3, which leaves time for both. D3 and D4 then fill both
// eviction queue places, and the clean lookup of X finds none and waits in
// the maintenance park while the host reads of X go on hitting. Once far
// memory moves, the clean of X takes an entry that owns X, and the reads
// keep selecting that entry after its write-backs are acknowledged.
int cov_retry_hit(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  constexpr unsigned TRIALS = 2, GAP = 200, X_SECTORS = 4;

  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    const std::vector<uint64_t> line = in_slice(env, 0, GAP + 24, 0x40000 + 0x1000 * trial);
    const uint64_t d1 = line[0], d2 = line[8], d3 = line[GAP + 8], d4 = line[GAP + 16];
    const uint64_t x = line[GAP + 23];

    // dirty superblocks of the walk
    for (uint64_t sb : {d1, d2})
      for (unsigned quarter = 0; quarter < 4; ++quarter)
        env.submit(quarter, make_write(sb * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                                       quarter, WRITE_ALLOC, env.random()));
    env.submit(0, full_write(env, sector_addr(d3, 5), WRITE_ALLOC, 0, 4));
    env.submit(1, full_write(env, sector_addr(d4, 6), WRITE_ALLOC, 0, 5));
    for (unsigned sector = 0; sector < X_SECTORS; ++sector)
      env.submit(2 + sector % 2, full_write(env, sector_addr(x, sector), WRITE_ALLOC, 0, 6));
    settle(env);

    // reads of X from every port while the walk runs
    env.far(0).settings().awready_rate = 0.0;
    unsigned next = 0;
    env.on_cycle = [&] {
      for (unsigned port = 0; port < HOST_PORTS; ++port)
        while (env.host(port).queued() < 4) {
          env.submit(port, sector_read(sector_addr(x, next % X_SECTORS), NO_ALLOC, 0, next % 8));
          ++next;
        }
    };
    env.maint_range(d1, x);
    const int64_t command = env.maint_start(false, true);
    env.step(2500);
    env.far(0).settings().awready_rate = 1.0;
    const bool done = command >= 0 && env.maint_wait(200000);
    env.on_cycle = nullptr;
    env.drain();
    if (!done) break;

    env.clean_covers(command, [&](uint64_t sector) {
      const uint64_t sb = superblock_of(sector);
      return sb >= d1 && sb <= x;
    });
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// A range clean of a superblock that every port reads
// =============================================================================

// X has all 32 sectors dirty, and the four ports read its present sectors
// without a break while a range clean of X alone runs, first as a clean and
// then as a clean-invalidate. Each lookup of X selects the clean's tracker
// entry and a done entry makes it join the wait list, so the stream can hold
// the entry long after its write-backs are acknowledged. The command must end
// once far memory has acknowledged them (specification 8.3), within T_SLOT
// for its one walk lookup and T_OWN* for the owner of X (10.2 and 10.4).
int clean_hot_superblock(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t x = in_slice(env, 0, 1, 0x48000)[0];

  int64_t l_far = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    const FarSettings& far = env.far(port).settings();
    l_far = std::max<int64_t>(l_far, int64_t(far.latency_max) + 128);
    l_far = std::max<int64_t>(l_far, int64_t(far.write_latency) + 128);
  }
  constexpr int64_t M = 64, Q_F = 64, E = 32, F_W = 32, POLL = 32;
  const int64_t d_w   = (32 * M + Q_F + E + F_W - 1) / F_W * (l_far + 8);
  const int64_t limit = t_slot_cycles() + t_ch_cycles(DramTiming(), 256, 8) + d_w + 12;

  for (unsigned trial = 0; trial < 2; ++trial) {
    const bool invalidate = trial == 1;
    for (unsigned quarter = 0; quarter < 4; ++quarter)
      env.submit(quarter, make_write(x * SUPERBLOCK_BYTES + 512 * quarter, 15, 5, BURST_INCR,
                                     quarter, WRITE_ALLOC, env.random()));
    settle(env);

    std::vector<TxnPtr> reads;
    unsigned next = 0;
    env.on_cycle = [&] {
      for (unsigned port = 0; port < HOST_PORTS; ++port)
        while (env.host(port).queued() < 4) {
          TxnPtr read = sector_read(sector_addr(x, next % 32), NO_ALLOC, 0, next % 8);
          env.submit(port, read);
          reads.push_back(read);
          ++next;
        }
    };
    env.step(200);

    env.maint_range(x, x);
    const int64_t command = env.maint_start(invalidate, true);
    uint32_t status = reg::MAINT_BUSY;
    while (command >= 0 && (status & reg::MAINT_BUSY) && env.cycle() - command <= limit) {
      env.step(POLL);
      status = env.apb_read(reg::MAINT_STATUS);
    }
    const bool    busy   = command < 0 || (status & reg::MAINT_BUSY);
    const int64_t cycles = env.cycle() - command;
    const size_t  served = std::count_if(reads.begin(), reads.end(),
                                         [](const TxnPtr& read) { return read->done; });
    env.on_cycle = nullptr;

    std::printf("trial %u: %s of X %s after %lld cycles under %zu reads of X, bound %lld, "
                "measured by make test\n",
                trial, invalidate ? "clean-invalidate" : "clean", busy ? "still busy" : "done",
                static_cast<long long>(cycles), served, static_cast<long long>(limit));
    env.checker().check(served >= 64, "trial %u: only %zu reads of X served, so the stream did "
                        "not run", trial, served);
    env.checker().check(!busy, "trial %u: the range clean of X under reads did not end within "
                        "%lld cycles", trial, static_cast<long long>(limit));
    env.drain();
    if (busy) break;
    env.apb_write(reg::IRQ_STATUS, reg::IRQ_MAINT_DONE);
    env.clean_covers(command, [&](uint64_t sector) { return superblock_of(sector) == x; });
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Retry queue: a read parked for a line entry, re-issued as a hit
// =============================================================================

// In a DRAM-tag build, X is resident with sector 3 present, and its set is
// out of the tag cache, because set Z of the same line was looked up after
// it. Each of the four line entries of slice 0 then waits on an old set with
// a fill outstanding: three for SLOW_READ cycles and one for MEDIUM_READ.
// P, a read of X sector 3, finds no line entry and is parked in the retry
// queue (C25). C, a read of a set whose line is invalid, is parked for the
// same reason one cycle later, and B, a read of X sector 3 from a third port,
// matches P in the queue and is parked behind C. When the medium fill
// returns, that line entry installs its set and is freed, and P takes it and
// fills the line of X. C passes only once P has been performed and has freed
// the entry again, so B comes back to a set in the tag cache and hits, long
// before the slow fills return. Neither P nor B may touch far memory.
int retry_line_short_hit(Env& env) {
  tag_cache::Geometry geometry;
  if (!tag_cache::dt_begin(env, geometry)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);

  constexpr unsigned SLICE = 0, WAITING = 4, SECTOR = 3, SLOW_SECTOR = 5;
  constexpr unsigned SLOW_READ = 6000, MEDIUM_READ = 1500, FAST_READ = 60;
  constexpr uint32_t FIRST_LINE = 0x20, LINE_STEP = 8;
  auto at = [&](uint32_t line, uint32_t line_tag) {
    return env.superblock_at(SLICE, geometry.set_of(line, line_tag), 0x300);
  };

  // old sets with one resident superblock each, X, and Z on the line of X
  std::array<uint64_t, WAITING> old_sb{}, new_sb{};
  for (unsigned index = 0; index < WAITING; ++index) {
    old_sb[index] = at(FIRST_LINE + LINE_STEP * index, 1);
    new_sb[index] = at(FIRST_LINE + LINE_STEP * index, 2);
  }
  const uint32_t x_line = FIRST_LINE + LINE_STEP * WAITING;
  const uint64_t x = at(x_line, 1), z = at(x_line, 2);
  const uint64_t y = at(x_line + LINE_STEP, 1);
  for (unsigned index = 0; index < WAITING; ++index)
    perform(env, index, sector_read(sector_addr(old_sb[index], 0), READ_ALLOC, ONE_WAY, 1));
  perform(env, 0, full_write(env, sector_addr(x, SECTOR), WRITE_ALLOC, ONE_WAY, 2));
  perform(env, 1, sector_read(sector_addr(z, 0), READ_ALLOC, ONE_WAY, 3));
  settle(env);

  // an outstanding fill in each old set, and a line miss behind each
  unsigned x_reads = 0;
  int64_t medium_back = -1;
  for (unsigned far = 0; far < FAR_PORTS; ++far)
    env.far(far).read_latency = [&](uint64_t addr) {
      const uint64_t sb = superblock_of(addr);
      if (sb == x) ++x_reads;
      if (sb == old_sb[WAITING - 1]) {
        medium_back = env.cycle() + MEDIUM_READ;
        return MEDIUM_READ;
      }
      for (unsigned index = 0; index + 1 < WAITING; ++index)
        if (sb == old_sb[index]) return SLOW_READ;
      return FAST_READ;
    };
  std::vector<TxnPtr> all;
  for (unsigned index = 0; index < WAITING; ++index) {
    all.push_back(sector_read(sector_addr(old_sb[index], SLOW_SECTOR), NO_ALLOC, 0, 4));
    env.submit(index, all.back());
  }
  env.step(100);
  const int64_t slow_issued = env.cycle();
  for (unsigned index = 0; index < WAITING; ++index) {
    all.push_back(sector_read(sector_addr(new_sb[index], 0), NO_ALLOC, 0, 5));
    env.submit(index, all.back());
    env.step(300);
  }

  // P, C and B one cycle apart
  TxnPtr p = sector_read(sector_addr(x, SECTOR), NO_ALLOC, 0, 6);
  TxnPtr c = sector_read(sector_addr(y, 0), NO_ALLOC, 0, 6);
  TxnPtr b = sector_read(sector_addr(x, SECTOR), NO_ALLOC, 0, 7);
  env.submit(0, p);
  env.step(1);
  env.submit(1, c);
  env.step(1);
  env.submit(2, b);
  all.push_back(p);
  all.push_back(c);
  all.push_back(b);

  const bool done = wait_all(env, all, 40000, "the reads of the test");
  std::printf("B issued at %lld, done at %lld, medium fill back at %lld, slow fills back after "
              "%lld, %u far reads of X, measured by make test\n",
              static_cast<long long>(b->addr_cycle), static_cast<long long>(b->done_cycle),
              static_cast<long long>(medium_back),
              static_cast<long long>(slow_issued + SLOW_READ - 100), x_reads);
  env.checker().check(done && b->done_cycle > medium_back, "B completed before a line entry was "
                      "freed, so it was not parked");
  env.checker().check(done && b->done_cycle < slow_issued + SLOW_READ - 100, "B waited for the "
                      "slow fills");
  env.checker().check(x_reads == 0, "%u far reads of X, whose sector is present", x_reads);
  for (unsigned far = 0; far < FAR_PORTS; ++far) env.far(far).read_latency = nullptr;
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& tag_pipe_tests() {
  static const std::vector<TestEntry> list = {
      {"dr27_maint_share_drains", dr27_maint_share_drains},
      {"dr29_maint_turn_closed", dr29_maint_turn_closed},
      {"cov_retry_hit", cov_retry_hit},
      {"clean_hot_superblock", clean_hot_superblock},
      {"retry_line_short_hit", retry_line_short_hit},
  };
  return list;
}

}  // namespace bdz
