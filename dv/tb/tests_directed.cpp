// =============================================================================
// tests_directed.cpp : directed review, corner-case and error tests
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Transactions
// =============================================================================

// One sector with the byte strobes of a 64-bit mask
TxnPtr masked_write(Env& env, uint64_t addr, uint64_t mask, uint8_t cache, uint8_t user = 0,
                    uint8_t id = 1) {
  TxnPtr txn   = full_write(env, addr, cache, user, id);
  txn->wstrb[0] = uint32_t(mask);
  txn->wstrb[1] = uint32_t(mask >> 32);
  return txn;
}

// Some but not all bytes of one 64-bit word
uint64_t partial_word(std::mt19937_64& random, unsigned word) {
  return (1 + random() % 254) << (8 * word);
}

// Sparse strobes with a partly covered word and no empty beat
uint64_t sparse_mask(std::mt19937_64& random) {
  while (true) {
    const uint64_t mask = random() & random();
    if (uint32_t(mask) && (mask >> 32) && mask != ~0ull && (mask & 0xFF) != 0xFF) return mask;
  }
}

std::string resp_text(const AxiTxn& txn) {
  std::string text;
  for (uint8_t value : txn.rresp) text += value == RESP_OKAY ? " OKAY" : " SLVERR";
  return text;
}

bool every_resp(const AxiTxn& txn, uint8_t resp) {
  if (txn.rresp.empty()) return false;
  for (uint8_t value : txn.rresp)
    if (value != resp) return false;
  return true;
}

// =============================================================================
// Registers
// =============================================================================

void inject_near(Env& env, unsigned channel, bool two_bits) {
  env.apb_write(reg::ERR_INJ_NEAR, 1u | (channel << 4) | (two_bits ? 0x100u : 0u));
}

void inject_tag(Env& env, unsigned slice, bool two_bits) {
  env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4) | (two_bits ? 0x100u : 0u));
}

// The arm bit clears once the corruption has been applied
void wait_injected(Env& env, uint16_t addr) {
  const int64_t start = env.cycle();
  while (env.apb_read(addr) & 1) {
    if (env.cycle() - start > 5000) {
      env.checker().check(false, "injection at 0x%03x still armed after 5000 cycles", addr);
      return;
    }
  }
}

// Near injection flips data bit 0, and bit 1 for a double flip, of one word
// and writes the check bits unchanged, so DRAM differs from the model there only
void expect_injected(Env& env, uint64_t addr, unsigned way, unsigned word, bool two_bits) {
  const Placement where = place(superblock_of(addr), env.set_w());
  const Sector expected = env.ref().latest(addr);
  for (unsigned beat = 0; beat < 2; ++beat) {
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
    env.dram(where.channel)
        .peek(where.bank(way), where.row(way), sector_index_of(addr), beat, data, check);
    for (unsigned lane = 0; lane < DRAM_WORDS; ++lane) {
      const unsigned index = 4 * beat + lane;
      uint64_t model = 0;
      for (unsigned byte = 0; byte < 8; ++byte)
        model |= uint64_t(expected[8 * index + byte]) << (8 * byte);
      const uint64_t flips = index == word ? (two_bits ? 3 : 1) : 0;
      env.checker().check((data[lane] ^ model) == flips,
                          "DRAM word %u of 0x%llx differs from the model by 0x%llx, expected 0x%llx",
                          index, static_cast<unsigned long long>(addr),
                          static_cast<unsigned long long>(data[lane] ^ model),
                          static_cast<unsigned long long>(flips));
    }
  }
}

void expect_counter(Env& env, uint16_t addr, uint32_t expected, const char* name) {
  const uint32_t value = env.apb_read(addr);
  env.checker().check(value == expected, "%s reads %u, expected %u", name, value, expected);
}

void expect_log(Env& env, unsigned kind, unsigned unit, unsigned way, uint32_t set,
                uint64_t addr, bool overflow = false) {
  const uint32_t info = env.apb_read(reg::ERR_LOG_INFO);
  const uint32_t seen_set = env.apb_read(reg::ERR_LOG_SET) & 0xFFFF;
  const uint64_t seen_addr = env.apb_read(reg::ERR_LOG_ADDR_LO) |
                             (uint64_t(env.apb_read(reg::ERR_LOG_ADDR_HI) & 0xFFF) << 32);
  env.checker().check(info & 1, "ERR_LOG_INFO.valid not set (0x%08x)", info);
  env.checker().check(((info >> 1) & 1) == overflow, "ERR_LOG_INFO.overflow is %u, expected %d",
                      (info >> 1) & 1, overflow);
  env.checker().check(((info >> 4) & 7) == kind && ((info >> 8) & 3) == unit &&
                          ((info >> 12) & 3) == way,
                      "ERR_LOG_INFO kind %u unit %u way %u, expected %u %u %u", (info >> 4) & 7,
                      (info >> 8) & 3, (info >> 12) & 3, kind, unit, way);
  env.checker().check(seen_set == set, "ERR_LOG_SET reads %u, expected %u", seen_set, set);
  env.checker().check(seen_addr == addr, "ERR_LOG_ADDR reads 0x%llx, expected 0x%llx",
                      static_cast<unsigned long long>(seen_addr),
                      static_cast<unsigned long long>(addr));
}

void expect_irq(Env& env, uint32_t bit, bool line, const char* name) {
  const uint32_t status = env.apb_read(reg::IRQ_STATUS);
  env.checker().check(status & bit, "IRQ_STATUS.%s not set (0x%02x)", name, status);
  env.checker().check(env.irq() == line, "o_irq is %d with IRQ_STATUS 0x%02x", env.irq(), status);
}

uint32_t slice_sum(Env& env, uint16_t offset) {
  return env.slice_counter(0, offset) + env.slice_counter(1, offset);
}

// =============================================================================
// Background traffic
// =============================================================================

// Random bursts on the first ports, fed from the cycle hook so that register
// accesses can run in between
void start_traffic(Env& env, const TrafficProfile& profile, unsigned ports,
                   std::function<void()> extra = nullptr) {
  auto shared = std::make_shared<TrafficProfile>(profile);
  env.on_cycle = [&env, shared, ports, extra] {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    for (unsigned port = 0; port < ports; ++port) {
      if (env.host(port).queued() >= 2) continue;
      const bool write = chance(env.random()) >= shared->read_share;
      env.submit(port, make_txn(env.random(), *shared, write));
    }
    if (extra) extra();
  };
}

void stop_traffic(Env& env) { env.on_cycle = nullptr; }

// =============================================================================
// Review cases
// =============================================================================

// Victim with dirty sector k and a full write of sector k of the superblock
// that replaces it, with one allowed way
int dr01_victim_new_row_write(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  one_way_partition(env);
  const std::vector<uint64_t> sbs = same_set(env, 0, 9, 4, 0x1000);

  for (unsigned round = 0; round < 16; ++round) {
    const uint64_t sb     = sbs[round % sbs.size()];
    const unsigned sector = 3 + 7 * (round / 4);
    const unsigned port   = round % 2;
    TxnPtr write = make_write(sector_addr(sb, sector), 7, 5, BURST_INCR, 1, WRITE_ALLOC,
                              env.random());
    write->user = ONE_WAY;
    if (round % 2 == 0) {
      perform(env, port, write);
    } else {
      env.submit(port, write);
    }

    // the victim's sectors now come from far memory
    if (round > 0) {
      const uint64_t victim = sbs[(round - 1) % sbs.size()];
      const unsigned first  = 3 + 7 * ((round - 1) / 4);
      perform(env, 2 + port,
              make_read(sector_addr(victim, first), 7, 5, BURST_INCR, 2, NO_ALLOC));
    }
  }
  settle(env);
  const uint32_t evictions = slice_sum(env, reg::SL_EVICT);
  env.checker().check(evictions >= 15, "%u evictions, at least 15 expected", evictions);
  env.clean_and_compare();
  return env.finish();
}

// Partial-word write hit with an allocating miss to the same set, one allowed
// way, at offsets around the write
int dr02_rmw_victim_race(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  const std::vector<uint64_t> sbs = same_set(env, 1, 5, 6, 0x2000);

  for (unsigned trial = 0; trial < 24; ++trial) {
    const uint64_t a      = sbs[trial % 3];
    const uint64_t b      = sbs[3 + trial % 3];
    const unsigned sector = (5 * trial) % 32;
    perform(env, 0, full_write(env, sector_addr(a, sector), WRITE_ALLOC, ONE_WAY));
    env.step(60);

    const int offset = int(trial % 11) - 3;
    TxnPtr rmw = masked_write(env, sector_addr(a, sector), partial_word(env.random(), trial % 8),
                              NO_ALLOC, ONE_WAY, 3);
    TxnPtr miss = sector_read(sector_addr(b, (sector + 5) % 32), READ_ALLOC, ONE_WAY, 4);
    if (offset < 0) {
      env.submit(1, miss);
      env.step(-offset);
      env.submit(0, rmw);
    } else {
      env.submit(0, rmw);
      env.step(offset);
      env.submit(1, miss);
    }
    wait_all(env, {rmw, miss}, 60000, "the partial write and the miss");
    perform(env, 2, sector_read(sector_addr(a, sector), NO_ALLOC, 0, 5));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Partial-word write hit with a range clean of its superblock
int dr02_rmw_clean_race(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 0, 8, 0x2400);

  for (unsigned trial = 0; trial < 16; ++trial) {
    const uint64_t a      = sbs[trial % sbs.size()];
    const unsigned sector = (7 * trial) % 32;
    perform(env, 0, full_write(env, sector_addr(a, sector), WRITE_ALLOC));
    env.step(60);
    env.maint_range(a, a);

    const int offset = int(trial % 8) - 2;
    TxnPtr rmw = masked_write(env, sector_addr(a, sector), partial_word(env.random(), trial % 8),
                              NO_ALLOC, 0, 3);
    int64_t command = -1;
    if (offset < 0) {
      command = env.maint_start(trial % 2, true);
      env.step(-offset);
      env.submit(0, rmw);
    } else {
      env.submit(0, rmw);
      env.step(offset);
      command = env.maint_start(trial % 2, true);
    }
    env.maint_wait(100000);
    env.clean_covers(command, [&](uint64_t s) { return superblock_of(s) == a; });
    env.run_until([&] { return rmw->done; }, 60000, "the partial write");
    perform(env, 1, sector_read(sector_addr(a, sector), NO_ALLOC, 0, 5));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Tracker filled by allocating misses, then an allocating read and a
// write-around of one sector from two ports
int dr03_retry_queue_order(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);

  // every way of every set of slice 0 valid and dirty, so that each
  // allocation takes a second entry for its victim
  unsigned port = 0;
  for (uint32_t set = 0; set < env.num_sets(); ++set)
    for (uint64_t sb : same_set(env, 0, set, 4, 0x4000))
      env.submit(port++ % HOST_PORTS, full_write(env, sector_addr(sb, sb % 32), WRITE_ALLOC));
  env.drain(400000);
  settle(env);

  const std::vector<uint64_t> fresh = in_slice(env, 0, 300, 0x200000);
  size_t next = 0;
  const unsigned counts[] = {24, 34, 44, 54, 62};
  for (unsigned trial = 0; trial < 5; ++trial) {
    // Slow far reads and held far writes keep fills and victims owned, and
    // allocating writes leave dirty victims for the next trial.
    env.far(0).read_latency = [](uint64_t) { return 1200u; };
    env.far(0).settings().awready_rate = 0.0;
    std::vector<TxnPtr> all;
    for (unsigned index = 0; index < counts[trial]; ++index) {
      const uint64_t addr = sector_addr(fresh[next++], index % 32);
      TxnPtr miss = index % 2 ? full_write(env, addr, WRITE_ALLOC, 0, index % 16)
                              : sector_read(addr, READ_ALLOC, 0, index % 16);
      env.submit(index % 2, miss);
      all.push_back(miss);
    }
    env.step(counts[trial] / 2 + 8);

    const uint64_t x      = fresh[next++];
    const unsigned sector = (5 * trial + 1) % 32;
    TxnPtr read  = sector_read(sector_addr(x, sector), READ_ALLOC, 0, 0x20);
    TxnPtr write = full_write(env, sector_addr(x, sector), NO_ALLOC, 0, 0x21);
    env.submit(2, read);
    env.step(1 + trial);
    env.submit(3, write);
    all.push_back(read);
    all.push_back(write);
    env.step(1500);
    env.far(0).settings().awready_rate = 1.0;
    wait_all(env, all, 200000, "the misses, the read and the write-around");
    env.far(0).read_latency = nullptr;

    // ordered after the write's B, so it must see the write
    perform(env, 2, sector_read(sector_addr(x, sector), NO_ALLOC, 0, 0x22));
    perform(env, 3, sector_read(sector_addr(x, sector), READ_ALLOC, 0, 0x23));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Port 0 rewrites one sector in a loop while port 1 reads it. Requests are
// admitted in age order, so writes whose AW comes well after the read's AR
// cannot be seen by the read.
int dr04_hazard_reader_starvation(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  const uint64_t sb   = in_slice(env, 0, 1, 0x5000)[0];
  const uint64_t addr = sector_addr(sb, 7);
  perform(env, 0, full_write(env, addr, WRITE_ALLOC));
  settle(env);

  constexpr int64_t SPLIT_SLACK = 32;
  unsigned issued = 0;
  auto feed = [&] {
    while (env.host(0).queued() < 4) {
      TxnPtr write = issued % 2 ? masked_write(env, addr, sparse_mask(env.random()), NO_ALLOC)
                                : full_write(env, addr, NO_ALLOC);
      write->id = issued % 4;
      env.submit(0, write);
      ++issued;
    }
  };

  for (unsigned round = 0; round < 3; ++round) {
    for (int64_t count = 0; count < 300; ++count) {
      feed();
      env.step();
    }
    TxnPtr read = sector_read(addr, READ_ALLOC, 0, 9);
    env.submit(1, read);
    const unsigned before = issued;
    const int64_t  start  = env.cycle();
    while (!read->done && env.cycle() - start < 6000) {
      feed();
      env.step();
    }
    if (!read->done) env.run_until([&] { return read->done; }, 100000, "the starved read");
    if (!read->done) break;

    const std::vector<uint64_t> found =
        env.ref().matching(addr, sector_data(*read), ~0ull);
    int64_t earliest = CYCLE_NEVER;
    for (uint64_t index : found) earliest = std::min(earliest, env.ref().version_aw(addr, index));
    env.checker().check(!found.empty() && earliest <= read->addr_cycle + SPLIT_SLACK,
                        "round %u: read with AR at %lld returned a write whose AW came at %lld",
                        round, static_cast<long long>(read->addr_cycle),
                        static_cast<long long>(earliest));
    env.checker().note("round %u: read took %lld cycles while %u writes were issued", round,
                       static_cast<long long>(read->done_cycle - read->addr_cycle),
                       issued - before);
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Double-bit near error, a partial write into the word, reads of the word and
// an eviction of the sector
int dr06_poison_partial_write(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  const std::vector<uint64_t> sbs = same_set(env, 1, 12, 2, 0x3000);
  const Placement where = place(sbs[0], env.set_w());
  const uint64_t addr = sector_addr(sbs[0], 9);

  perform(env, 0, full_write(env, addr, WRITE_ALLOC, ONE_WAY));
  settle(env);
  inject_near(env, where.channel, true);
  perform(env, 0, full_write(env, addr, NO_ALLOC, ONE_WAY));
  wait_injected(env, reg::ERR_INJ_NEAR);
  settle(env);
  expect_injected(env, addr, 0, 0, true);
  env.ref().poison(addr, 0xFF);

  // the merged write keeps the word poisoned and is answered OKAY
  perform(env, 0, masked_write(env, addr, 0x07, NO_ALLOC, ONE_WAY));
  settle(env);

  TxnPtr narrow  = make_read(addr + 4, 0, 2, BURST_INCR, 6, NO_ALLOC);
  narrow->may_fail = true;
  perform(env, 1, narrow);
  env.checker().check(every_resp(*narrow, RESP_SLVERR), "read of bytes 4 to 7 answered%s",
                      resp_text(*narrow).c_str());
  TxnPtr whole = sector_read(addr, NO_ALLOC, ONE_WAY, 7);
  whole->may_fail = true;
  perform(env, 1, whole);
  env.checker().check(every_resp(*whole, RESP_SLVERR), "read of the sector answered%s",
                      resp_text(*whole).c_str());
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 3, "ERR_CNT_NEAR_UE");
  expect_log(env, reg::ERR_NEAR, where.channel, 0, where.set, addr, true);
  expect_irq(env, reg::IRQ_NEAR_UE, true, "near_ue");

  // eviction writes the sector with WUSER on the beat of the bad word
  perform(env, 2, full_write(env, sector_addr(sbs[1], 9), WRITE_ALLOC, ONE_WAY));
  settle(env);
  env.checker().check(env.image().poisoned(addr, 0) && !env.image().poisoned(addr, 1),
                      "far poison of the evicted sector is %d %d, expected 1 0",
                      env.image().poisoned(addr, 0), env.image().poisoned(addr, 1));
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 4, "ERR_CNT_NEAR_UE");

  // far memory returns it poisoned
  TxnPtr far_read = sector_read(addr, NO_ALLOC, ONE_WAY, 8);
  far_read->may_fail = true;
  perform(env, 3, far_read);
  env.checker().check(every_resp(*far_read, RESP_SLVERR), "far read of poisoned data not SLVERR");
  expect_counter(env, reg::ERR_CNT_FAR_RD, 1, "ERR_CNT_FAR_RD");
  expect_log(env, reg::ERR_NEAR, where.channel, 0, where.set, addr, true);

  // a whole write makes the sector good again
  perform(env, 0, full_write(env, addr, WRITE_ALLOC, ONE_WAY));
  perform(env, 1, sector_read(addr, NO_ALLOC, ONE_WAY, 9));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Write-around held by stalled far writes, then a clean: completion must
// follow the far acknowledge
int dr07_clean_waits_write_around(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 1, 4, 0x7000);

  for (unsigned variant = 0; variant < 2; ++variant) {
    const bool     range = variant == 0;
    const uint64_t sb    = sbs[variant];
    const uint64_t addr  = sector_addr(sb, 12);
    int64_t far_ack = -1;
    env.far(1).on_response = [&](uint64_t start, unsigned beats, uint8_t) {
      if (addr >= start && addr < start + 32ull * beats) far_ack = env.cycle();
    };
    env.far(1).settings().awready_rate = 0.0;

    perform(env, 0, full_write(env, addr, NO_ALLOC));
    env.step(50);
    env.checker().check(far_ack < 0, "write-around acknowledged with far writes stalled");
    if (range) env.maint_range(sb, sb);
    const int64_t command = env.maint_start(false, range);

    const int64_t start = env.cycle();
    while (env.cycle() - start < 3000) {
      const uint32_t status = env.apb_read(reg::MAINT_STATUS);
      if (!env.checker().check((status & reg::MAINT_BUSY) && !(status & reg::MAINT_DONE),
                               "%s clean completed with its write-around not acknowledged",
                               range ? "range" : "whole-cache"))
        break;
    }
    env.far(1).settings().awready_rate = 1.0;
    env.maint_wait(100000);
    env.checker().check(far_ack >= 0 && far_ack < env.cycle(),
                        "clean done at %lld, far acknowledge at %lld",
                        static_cast<long long>(env.cycle()), static_cast<long long>(far_ack));
    env.clean_covers(command, [&](uint64_t s) { return !range || superblock_of(s) == sb; });
    env.far(1).on_response = nullptr;
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A write that has its B but waits behind a victim read-out when a
// whole-cache clean is issued
int dr15_clean_snapshot_wait_list(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  const std::vector<uint64_t> first  = same_set(env, 0, 2, 2, 0x8000);
  const std::vector<uint64_t> second = same_set(env, 0, 19, 2, 0x8000);

  // two victims with every sector dirty
  for (unsigned sector = 0; sector < 32; sector += 4) {
    for (uint64_t sb : {first[0], second[0]}) {
      TxnPtr write = make_write(sector_addr(sb, sector), 7, 5, BURST_INCR, 1, WRITE_ALLOC,
                                env.random());
      write->user = ONE_WAY;
      env.submit(0, write);
    }
  }
  settle(env);

  // the first eviction fills the eviction buffer while far writes are held
  env.far(0).settings().awready_rate = 0.0;
  perform(env, 0, full_write(env, sector_addr(first[1], 0), WRITE_ALLOC, ONE_WAY));
  env.step(200);
  TxnPtr late = full_write(env, sector_addr(second[1], 5), WRITE_ALLOC, ONE_WAY, 2);
  env.submit(1, late);
  env.run_until([&] { return late->done; }, 5000, "the B of the write behind the victim");
  if (!late->done)
    env.checker().note("the write behind the victim had no B with far writes held");
  const int64_t command = env.maint_start(false, false);
  env.step(1500);
  const uint32_t status = env.apb_read(reg::MAINT_STATUS);
  env.checker().check(status & reg::MAINT_BUSY, "clean done with far writes held");
  env.far(0).settings().awready_rate = 1.0;
  env.maint_wait(200000);
  env.clean_covers(command, [](uint64_t) { return true; });
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Many data values through the poison path: each word of a sector poisoned
// in turn, rewritten partly several times, read and healed
int dr16_poison_pattern(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 0, 1, 0x9000)[0];
  const Placement where = place(sb, env.set_w());
  const uint64_t addr = sector_addr(sb, 4);
  perform(env, 0, full_write(env, addr, WRITE_ALLOC));
  settle(env);

  constexpr unsigned REPEATS = 6;
  for (unsigned word = 0; word < 8; ++word) {
    const uint64_t bytes = 0xFFull << (8 * word);
    inject_near(env, where.channel, true);
    perform(env, 0, masked_write(env, addr, bytes, NO_ALLOC));
    wait_injected(env, reg::ERR_INJ_NEAR);
    settle(env, 100);
    expect_injected(env, addr, 0, word, true);
    env.ref().poison(addr, bytes);

    for (unsigned repeat = 0; repeat < REPEATS; ++repeat) {
      perform(env, 0, masked_write(env, addr, partial_word(env.random(), word), NO_ALLOC));
      TxnPtr read = sector_read(addr, NO_ALLOC, 0, 3);
      read->may_fail = true;
      perform(env, 1, read);
      env.checker().check(every_resp(*read, RESP_SLVERR),
                          "word %u, write %u: poisoned sector read answered%s", word, repeat,
                          resp_text(*read).c_str());
    }
    perform(env, 0, masked_write(env, addr, bytes, NO_ALLOC));
    perform(env, 1, sector_read(addr, NO_ALLOC, 0, 4));
  }
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 8 * 2 * REPEATS, "ERR_CNT_NEAR_UE");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Two same-ID reads that bypass the cache, with a write-around between them
int dr17_bypass_read_order(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, false, false, false);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().latency_min = 30;
    env.far(port).settings().latency_max = 400;
  }
  const std::vector<uint64_t> sbs = in_slice(env, 1, 40, 0xA000);

  for (unsigned trial = 0; trial < 40; ++trial) {
    const uint64_t addr = sector_addr(sbs[trial], trial % 32);
    TxnPtr first  = sector_read(addr, NO_ALLOC, 0, 3);
    TxnPtr second = sector_read(addr, NO_ALLOC, 0, 3);
    TxnPtr write  = full_write(env, addr, NO_ALLOC, 0, 4);
    env.submit(0, first);
    env.step(trial % 5);
    env.submit(1, write);
    env.step(trial % 7);
    env.submit(0, second);
    if (!wait_all(env, {first, second, write}, 60000, "the reads and the write")) break;

    const std::vector<uint64_t> old_side = env.ref().matching(addr, sector_data(*first), ~0ull);
    const std::vector<uint64_t> new_side = env.ref().matching(addr, sector_data(*second), ~0ull);
    env.checker().check(!old_side.empty() && !new_side.empty() &&
                            new_side.back() >= old_side.front(),
                        "trial %u: second read of 0x%llx returned older data than the first",
                        trial, static_cast<unsigned long long>(addr));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Host lookups with back-to-back whole-cache cleans against the same traffic
// without them. Maintenance may take at most one slot in eight.
int dr18_maint_share(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  std::vector<uint64_t> resident;
  for (unsigned index = 0; index < 64; ++index) resident.push_back(0xB000 + index);
  for (unsigned index = 0; index < resident.size(); ++index)
    env.submit(index % HOST_PORTS, make_write(resident[index] * SUPERBLOCK_BYTES, 15, 5,
                                              BURST_INCR, 1, WRITE_ALLOC, env.random()));
  settle(env);
  env.maint_start(false, false);
  env.maint_wait(100000);

  std::vector<uint64_t> next(HOST_PORTS, 0);
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        const uint64_t sb = resident[(next[port]++ * 7 + port * 16) % resident.size()];
        env.submit(port, make_read(sb * SUPERBLOCK_BYTES, 15, 5, BURST_INCR, port, READ_ALLOC));
      }
    }
  };
  env.step(1000);

  struct Window {
    uint32_t lookups;
    uint64_t beats;
    int64_t  cycles;
  };
  auto measure = [&](bool cleans, unsigned* count) {
    uint64_t beats = 0;
    for (unsigned port = 0; port < HOST_PORTS; ++port) beats += env.read_beats(port);
    const uint32_t lookups = slice_sum(env, reg::SL_LOOKUP);
    const int64_t  start   = env.cycle();
    while (env.cycle() - start < 4000) {
      if (!cleans) {
        env.step();
        continue;
      }
      if (env.maint_start(false, false) < 0 || !env.maint_wait(100000)) break;
      ++*count;
    }
    Window window{slice_sum(env, reg::SL_LOOKUP) - lookups, 0, env.cycle() - start};
    for (unsigned port = 0; port < HOST_PORTS; ++port) window.beats += env.read_beats(port);
    window.beats -= beats;
    return window;
  };
  unsigned cleans = 0;
  const Window quiet = measure(false, &cleans);
  const Window busy  = measure(true, &cleans);
  env.on_cycle = nullptr;

  const double lookup_ratio = (double(busy.lookups) / busy.cycles) /
                              std::max(1e-9, double(quiet.lookups) / quiet.cycles);
  const double beat_ratio = (double(busy.beats) / busy.cycles) /
                            std::max(1e-9, double(quiet.beats) / quiet.cycles);
  std::printf("host lookups per cycle %.3f without and %.3f with %u cleans (ratio %.3f), R beats "
              "ratio %.3f\n",
              double(quiet.lookups) / quiet.cycles, double(busy.lookups) / busy.cycles, cleans,
              lookup_ratio, beat_ratio);
  env.checker().check(cleans >= 2, "only %u cleans completed under host traffic", cleans);
  env.checker().check(lookup_ratio >= 0.8, "host lookup rate fell to %.3f of its rate during the "
                      "cleans", lookup_ratio);
  env.checker().check(beat_ratio >= 0.8, "host read rate fell to %.3f of its rate during the "
                      "cleans", beat_ratio);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A write whose lookup finds an uncorrectable tag error
int dr19_tag_ue_write_release(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 1, 1, 0xC000)[0];
  const Placement where = place(sb, env.set_w());
  const uint64_t one = sector_addr(sb, 1), two = sector_addr(sb, 2), three = sector_addr(sb, 3);

  perform(env, 0, full_write(env, one, WRITE_ALLOC));
  settle(env);
  inject_tag(env, 1, true);
  perform(env, 0, full_write(env, two, NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_TAG);
  env.step(100);

  TxnPtr dropped = full_write(env, three, NO_ALLOC, 0, 5);
  dropped->may_fail = true;
  perform(env, 1, dropped);
  env.checker().check(dropped->bresp == RESP_SLVERR, "write meeting the tag error got BRESP %u",
                      dropped->bresp);
  for (uint64_t addr : {one, two, three}) env.ref().lose(addr, env.cycle());

  // the hazard entry and the write buffer slot were released
  perform(env, 2, full_write(env, three, WRITE_ALLOC, 0, 6));
  perform(env, 3, sector_read(three, NO_ALLOC, 0, 7));
  perform(env, 3, sector_read(one, NO_ALLOC, 0, 8));
  expect_counter(env, reg::ERR_CNT_TAG_UE, 1, "ERR_CNT_TAG_UE");
  expect_log(env, reg::ERR_TAG, 1, 0, where.set, three);
  expect_irq(env, reg::IRQ_TAG_UE, true, "tag_ue");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Corner cases
// =============================================================================

// Sparse write to an absent sector while another port reads it
int sparse_write_absent_read(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 0, 1, 0xD000)[0];
  perform(env, 0, full_write(env, sector_addr(sb, 0), WRITE_ALLOC));
  settle(env);

  for (unsigned sector = 1; sector < 32; ++sector) {
    const uint64_t addr = sector_addr(sb, sector);
    TxnPtr write = masked_write(env, addr, sparse_mask(env.random()), NO_ALLOC, 0, 3);
    TxnPtr read  = sector_read(addr, sector % 2 ? READ_ALLOC : NO_ALLOC, 0, 4);
    const int offset = int(sector % 9) - 3;
    if (offset < 0) {
      env.submit(1, read);
      env.step(-offset);
      env.submit(0, write);
    } else {
      env.submit(0, write);
      env.step(offset);
      env.submit(1, read);
    }
    wait_all(env, {write, read}, 60000, "the sparse write and the read");
    perform(env, 2, sector_read(addr, NO_ALLOC, 0, 5));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Allocation into, and a clean-invalidate of, a superblock whose prefetch
// fill is still outstanding
int evict_prefetch_outstanding(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  one_way_partition(env);
  const std::vector<uint64_t> sbs = same_set(env, 0, 3, 4, 0xE000);

  for (unsigned round = 0; round < 2; ++round) {
    const uint64_t a = sbs[2 * round], b = sbs[2 * round + 1];
    const uint64_t slow = sector_addr(a, 11);
    perform(env, 0, full_write(env, sector_addr(a, 0), WRITE_ALLOC, ONE_WAY));
    settle(env);
    env.far(0).read_latency = [slow](uint64_t sector) { return sector == slow ? 3000u : 100u; };

    // demand fill of sector 10, prefetch of the next hole, sector 11
    perform(env, 0, sector_read(sector_addr(a, 10), READ_ALLOC, ONE_WAY, 2));
    env.step(20);
    const bool open = env.far(0).read_open(slow);
    env.checker().check(open, "round %u: no prefetch of sector 11 outstanding", round);

    if (round == 1) {
      env.maint_range(a, a);
      env.maint_start(true, true);
    }
    perform(env, 1, full_write(env, sector_addr(b, 11), WRITE_ALLOC, ONE_WAY));
    env.checker().check(env.far(0).read_open(slow) || !open,
                        "round %u: prefetch returned before the allocating write was done", round);
    if (round == 1) env.maint_wait(100000);
    settle(env);
    env.far(0).read_latency = nullptr;
    for (unsigned sector : {0u, 10u, 11u})
      perform(env, 2, sector_read(sector_addr(a, sector), NO_ALLOC, ONE_WAY, 3));
    perform(env, 3, sector_read(sector_addr(b, 11), NO_ALLOC, ONE_WAY, 4));
  }
  const uint32_t prefetches = slice_sum(env, reg::SL_FAR_PF);
  env.checker().check(prefetches >= 2, "%u prefetches counted, 2 expected", prefetches);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Uncorrectable tag error in one way of a set whose four ways hold dirty
// data: that way's dirty sectors are lost, the others survive
int tag_ue_dirty_set(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = same_set(env, 0, 21, 4, 0xF000);
  const Placement where = place(sbs[0], env.set_w());

  // an empty set fills from way 0 upwards
  for (unsigned way = 0; way < 4; ++way) {
    perform(env, 0, full_write(env, sector_addr(sbs[way], way), WRITE_ALLOC));
    perform(env, 0, full_write(env, sector_addr(sbs[way], way + 8), WRITE_ALLOC));
    settle(env, 100);
  }
  inject_tag(env, 0, true);
  perform(env, 0, full_write(env, sector_addr(sbs[2], 20), NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_TAG);
  env.step(100);

  TxnPtr failed = sector_read(sector_addr(sbs[2], 0), NO_ALLOC, 0, 3);
  failed->may_fail = true;
  perform(env, 1, failed);
  env.checker().check(every_resp(*failed, RESP_SLVERR), "read meeting the tag error not SLVERR");
  for (unsigned sector : {2u, 10u, 20u}) env.ref().lose(sector_addr(sbs[2], sector), env.cycle());
  expect_log(env, reg::ERR_TAG, 0, 2, where.set, sector_addr(sbs[2], 0));
  expect_counter(env, reg::ERR_CNT_TAG_UE, 1, "ERR_CNT_TAG_UE");

  for (unsigned way = 0; way < 4; ++way)
    for (unsigned sector : {way, way + 8, 20u})
      perform(env, 2, sector_read(sector_addr(sbs[way], sector), NO_ALLOC, 0, 4));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Way shrink 4 to 2 to 1 and grow back to 4 under allocating traffic. Once a
// shrink has completed, and after a grace for DRAM commands already queued,
// no row of a removed way is opened.
int way_shutdown_under_alloc(Env& env) {
  if (!begin(env)) return env.finish();
  for (unsigned port = 0; port < HOST_PORTS; ++port) {
    HostTiming& timing = env.host(port).timing();
    timing.addr_rate   = 0.6;
    timing.rready_rate = 0.8;
  }
  TrafficProfile profile;
  profile.read_share    = 0.5;
  profile.incr_share    = 0.8;
  profile.wrap_share    = 0.1;
  profile.max_len       = 7;
  profile.narrow_share  = 0.1;
  profile.sparse_strobe = 0.1;
  profile.alloc_hint    = 0.8;
  profile.superblocks   = in_slice(env, 0, 80, 0x10000);
  for (uint64_t sb : in_slice(env, 1, 80, 0x10000)) profile.superblocks.push_back(sb);

  constexpr int64_t GRACE = 2000;
  unsigned allowed = 4;
  int64_t  since   = 0;
  const unsigned row_bits = env.set_w() - 5;
  start_traffic(env, profile, HOST_PORTS, [&] {
    if (env.cycle() - since < GRACE) return;
    for (unsigned c = 0; c < CHANNELS; ++c) {
      const DramPins& pins = env.dram_pins(c);
      if (pins.cmd != DRAM_ACT) continue;
      const unsigned way = (pins.row >> row_bits) & 3;
      env.checker().check(way < allowed, "channel %u: ACT to row 0x%x of way %u with %u ways", c,
                          pins.row, way, allowed);
    }
  });
  env.step(3000);

  for (unsigned target : {2u, 1u, 4u}) {
    if (target == 4) allowed = 4;
    const bool accepted = env.apb_write(reg::WAY_PWR_CMD, target);
    env.checker().check(accepted, "WAY_PWR_CMD %u refused", target);
    const int64_t start = env.cycle();
    uint32_t status = 0;
    do {
      status = env.apb_read(reg::WAY_PWR_STATUS);
    } while (accepted && (status & reg::WAY_PWR_BUSY) && env.cycle() - start < 300000);
    env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == target,
                        "WAY_PWR_STATUS 0x%x after the command for %u ways", status, target);
    env.checker().note("way power to %u took %lld cycles", target,
                       static_cast<long long>(env.cycle() - start));
    expect_irq(env, reg::IRQ_PWR_DONE, true, "pwr_done");
    env.apb_write(reg::IRQ_STATUS, reg::IRQ_PWR_DONE);
    allowed = target;
    since   = env.cycle();
    env.step(3000);
  }
  stop_traffic(env);
  settle(env);
  const uint32_t allocations = slice_sum(env, reg::SL_ALLOC);
  env.checker().check(allocations > 100, "only %u allocations", allocations);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Errors
// =============================================================================

int err_tag_ce(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 0, 1, 0x11000)[0];
  perform(env, 0, full_write(env, sector_addr(sb, 1), WRITE_ALLOC));
  settle(env);
  inject_tag(env, 0, false);
  perform(env, 0, full_write(env, sector_addr(sb, 2), NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_TAG);
  env.step(100);

  perform(env, 1, sector_read(sector_addr(sb, 1), NO_ALLOC, 0, 3));
  perform(env, 1, sector_read(sector_addr(sb, 2), NO_ALLOC, 0, 4));
  expect_counter(env, reg::ERR_CNT_TAG_CE, 1, "ERR_CNT_TAG_CE");
  expect_counter(env, reg::ERR_CNT_TAG_UE, 0, "ERR_CNT_TAG_UE");
  env.checker().check(!(env.apb_read(reg::ERR_LOG_INFO) & 1), "a correctable error was logged");
  expect_irq(env, reg::IRQ_CE, false, "ce");
  env.apb_write(reg::IRQ_ENABLE, 0x7F);
  env.step(2);
  env.checker().check(env.irq(), "o_irq low with IRQ_STATUS.ce set and enabled");
  env.apb_write(reg::IRQ_STATUS, reg::IRQ_CE);
  env.step(2);
  env.checker().check(!env.irq(), "o_irq high after IRQ_STATUS.ce was cleared");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int err_tag_ue(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 0, 1, 0x12000)[0];
  const Placement where = place(sb, env.set_w());
  perform(env, 0, full_write(env, sector_addr(sb, 1), WRITE_ALLOC));
  settle(env);
  inject_tag(env, 0, true);
  perform(env, 0, full_write(env, sector_addr(sb, 2), NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_TAG);
  env.step(100);

  TxnPtr read = sector_read(sector_addr(sb, 1), NO_ALLOC, 0, 3);
  read->may_fail = true;
  perform(env, 1, read);
  env.checker().check(every_resp(*read, RESP_SLVERR), "read meeting the tag error not SLVERR");
  for (unsigned sector : {1u, 2u}) env.ref().lose(sector_addr(sb, sector), env.cycle());
  expect_counter(env, reg::ERR_CNT_TAG_UE, 1, "ERR_CNT_TAG_UE");
  expect_log(env, reg::ERR_TAG, 0, 0, where.set, sector_addr(sb, 1));
  expect_irq(env, reg::IRQ_TAG_UE, true, "tag_ue");

  // the way was invalidated, so the superblock misses and allocates again
  perform(env, 1, sector_read(sector_addr(sb, 1), READ_ALLOC, 0, 4));
  perform(env, 1, sector_read(sector_addr(sb, 2), NO_ALLOC, 0, 5));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int err_near_ce(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 1, 1, 0x13000)[0];
  const Placement where = place(sb, env.set_w());
  const uint64_t addr = sector_addr(sb, 6);
  perform(env, 0, full_write(env, addr, WRITE_ALLOC));
  settle(env);
  inject_near(env, where.channel, false);
  perform(env, 0, full_write(env, addr, NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_NEAR);
  settle(env);
  expect_injected(env, addr, 0, 0, false);

  // corrected for the reader and left as it is in DRAM
  perform(env, 1, sector_read(addr, NO_ALLOC, 0, 3));
  expect_counter(env, reg::ERR_CNT_NEAR_CE, 1, "ERR_CNT_NEAR_CE");
  perform(env, 1, sector_read(addr, NO_ALLOC, 0, 4));
  expect_counter(env, reg::ERR_CNT_NEAR_CE, 2, "ERR_CNT_NEAR_CE");
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 0, "ERR_CNT_NEAR_UE");
  env.checker().check(!(env.apb_read(reg::ERR_LOG_INFO) & 1), "a correctable error was logged");
  expect_irq(env, reg::IRQ_CE, false, "ce");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int err_near_ue(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 0, 1, 0x14000)[0];
  const Placement where = place(sb, env.set_w());
  const uint64_t addr = sector_addr(sb, 17);
  perform(env, 0, full_write(env, addr, WRITE_ALLOC));
  settle(env);
  inject_near(env, where.channel, true);
  perform(env, 0, full_write(env, addr, NO_ALLOC));
  wait_injected(env, reg::ERR_INJ_NEAR);
  settle(env);
  expect_injected(env, addr, 0, 0, true);
  env.ref().poison(addr, 0xFF);

  TxnPtr read = sector_read(addr, NO_ALLOC, 0, 3);
  read->may_fail = true;
  perform(env, 1, read);
  env.checker().check(every_resp(*read, RESP_SLVERR), "read of a poisoned sector answered%s",
                      resp_text(*read).c_str());
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 1, "ERR_CNT_NEAR_UE");
  expect_log(env, reg::ERR_NEAR, where.channel, 0, where.set, addr);
  expect_irq(env, reg::IRQ_NEAR_UE, true, "near_ue");

  // the sector stays poisoned until a write covers the word
  TxnPtr again = sector_read(addr, NO_ALLOC, 0, 4);
  again->may_fail = true;
  perform(env, 1, again);
  env.checker().check(every_resp(*again, RESP_SLVERR), "second read of the sector answered%s",
                      resp_text(*again).c_str());
  perform(env, 0, full_write(env, addr, NO_ALLOC));
  perform(env, 1, sector_read(addr, NO_ALLOC, 0, 5));
  expect_counter(env, reg::ERR_CNT_NEAR_UE, 2, "ERR_CNT_NEAR_UE");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int err_far_read(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 0, 2, 0x15000);
  perform(env, 0, full_write(env, sector_addr(sbs[0], 0), WRITE_ALLOC));
  settle(env);

  // failed demand fill: SLVERR, not installed, fetched again next time
  const uint64_t fill = sector_addr(sbs[0], 3);
  const Placement where = place(sbs[0], env.set_w());
  env.far(0).fail_read(fill, false);
  TxnPtr read = sector_read(fill, READ_ALLOC, 0, 3);
  read->may_fail = true;
  perform(env, 1, read);
  env.checker().check(every_resp(*read, RESP_SLVERR), "read with a failed fill not SLVERR");
  expect_counter(env, reg::ERR_CNT_FAR_RD, 1, "ERR_CNT_FAR_RD");
  expect_log(env, reg::ERR_FAR_READ, 0, 0, where.set, fill);
  expect_irq(env, reg::IRQ_FAR_RD_ERR, true, "far_rd_err");
  const uint64_t reads = env.far(0).stats().reads;
  perform(env, 1, sector_read(fill, READ_ALLOC, 0, 4));
  env.checker().check(env.far(0).stats().reads > reads, "failed fill was installed");

  // poisoned bypass read
  const uint64_t bypass = sector_addr(sbs[1], 8);
  env.far(0).fail_read(bypass, true);
  TxnPtr poisoned = sector_read(bypass, NO_ALLOC, 0, 5);
  poisoned->may_fail = true;
  perform(env, 1, poisoned);
  env.checker().check(every_resp(*poisoned, RESP_SLVERR), "poisoned bypass read not SLVERR");
  expect_counter(env, reg::ERR_CNT_FAR_RD, 2, "ERR_CNT_FAR_RD");
  expect_log(env, reg::ERR_FAR_READ, 0, 0, where.set, fill, true);

  // a partial write whose fetch fails goes around with its strobes
  const uint64_t merge = sector_addr(sbs[0], 5);
  env.far(0).fail_read(merge, false);
  perform(env, 2, masked_write(env, merge, sparse_mask(env.random()), NO_ALLOC));
  settle(env);
  expect_counter(env, reg::ERR_CNT_FAR_RD, 3, "ERR_CNT_FAR_RD");
  perform(env, 3, sector_read(merge, READ_ALLOC, 0, 6));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

int err_far_write(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 1, 2, 0x16000);

  // write-around answered with SLVERR by far memory
  const uint64_t around = sector_addr(sbs[0], 9);
  const Placement where = place(sbs[0], env.set_w());
  env.far(1).fail_write(around);
  perform(env, 0, full_write(env, around, NO_ALLOC));
  settle(env);
  expect_counter(env, reg::ERR_CNT_FAR_WR, 1, "ERR_CNT_FAR_WR");
  expect_log(env, reg::ERR_FAR_WRITE, 1, 0, where.set, around);
  expect_irq(env, reg::IRQ_FAR_WR_ERR, true, "far_wr_err");

  // write-back answered with SLVERR
  const uint64_t back = sector_addr(sbs[1], 2);
  perform(env, 0, full_write(env, back, WRITE_ALLOC));
  settle(env);
  env.far(1).fail_write(back);
  env.maint_range(sbs[1], sbs[1]);
  env.maint_start(false, true);
  env.maint_wait(100000);
  expect_counter(env, reg::ERR_CNT_FAR_WR, 2, "ERR_CNT_FAR_WR");
  expect_log(env, reg::ERR_FAR_WRITE, 1, 0, where.set, around, true);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Same-column order at the channel (DR-20)
// =============================================================================

// Column commands to one sector of a set, in any of the given ways, with
// their cycles
struct ColumnWatch {
  unsigned  channel = 0;
  Placement where{};
  unsigned  ways = 4;
  unsigned  col  = 0;
  std::vector<int64_t> reads;
  std::vector<int64_t> writes;

  void attach(Env& env, uint64_t sb, unsigned way_count, unsigned sector) {
    where   = place(sb, env.set_w());
    channel = where.channel;
    ways    = way_count;
    col     = sector;
    reads.clear();
    writes.clear();
    env.dram(channel).on_column = [this, &env](bool write, unsigned bank, unsigned row,
                                               unsigned at_col) {
      if (at_col != col) return;
      for (unsigned way = 0; way < ways; ++way)
        if (bank == where.bank(way) && row == where.row(way))
          (write ? writes : reads).push_back(env.cycle());
    };
  }

  void detach(Env& env) { env.dram(channel).on_column = nullptr; }
};

// Hits from ports 2 and 3 to superblocks of other sets in one channel, all
// reads or all full-sector writes, which keep the channel's queue and the
// slice's lookup slots busy while a race is run
struct ChannelLoad {
  std::vector<uint64_t> sbs;
  std::array<uint64_t, HOST_PORTS> next{};
  bool writes  = false;
  bool running = false;

  void prepare(Env& env, uint64_t x, uint64_t from, bool write_load) {
    const Placement own = place(x, env.set_w());
    writes = write_load;
    for (uint64_t sb = from; sbs.size() < 6; ++sb) {
      const Placement where = place(sb, env.set_w());
      if (where.channel == own.channel && where.set != own.set) sbs.push_back(sb);
    }
    for (uint64_t sb : sbs)
      for (unsigned sector = 0; sector < 16; sector += 8)
        perform(env, 2, make_read(sector_addr(sb, sector), 15, 5, BURST_INCR, 1, READ_ALLOC));
  }

  void feed(Env& env) {
    if (!running) return;
    for (unsigned port = 2; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        const uint64_t addr = sector_addr(sbs[(next[port] + port) % sbs.size()],
                                          (next[port] * 3 + port) % 16);
        env.submit(port, writes ? full_write(env, addr, NO_ALLOC, 0, 8 + port)
                                : sector_read(addr, NO_ALLOC, 0, 8 + port));
        ++next[port];
      }
    }
  }
};

// X sector 5 is present and clean. A write hit of it (L2) is followed by a
// range clean-invalidate of X written over APB at -40 to +16 cycles from the
// write's submission, and X is then read back from far memory through the
// cache. Each offset is run with no other traffic, then with reads and then
// with writes from two other ports to X's channel, which take lookup slots
// and hold the write's WR in the channel queue. The clean's read-out of
// column 5 must carry the write's data. The case is reached when the
// read-out RD comes before the write's WR.
int dr20_clean_after_write_hit(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned sector = 5;
  const int64_t  close  = 16;
  const std::vector<uint64_t> pool = same_set(env, 0, 9, 40, 0xB0000);
  std::array<ChannelLoad, 3> loads;
  loads[1].prepare(env, pool[0], 0xB4000, false);
  loads[2].prepare(env, pool[0], 0xB4000, true);
  settle(env);
  size_t next = 0;
  ColumnWatch watch;
  unsigned trials = 0, with_readout = 0, reached = 0, near = 0;
  int64_t nearest = INT64_MAX, first_apart = INT64_MAX, last_apart = INT64_MIN;

  for (unsigned trial = 0; trial < 3 * 57; ++trial) {
    const unsigned kind = trial / 57;
    const int offset = int(trial % 57) - 40;
    ChannelLoad& load = loads[kind];
    const uint64_t x = pool[next++ % pool.size()];
    const uint64_t addr = sector_addr(x, sector);
    perform(env, 0, sector_read(addr, READ_ALLOC, 0, 1));
    settle(env, 100);
    env.maint_range(x, x);

    TxnPtr write = full_write(env, addr, NO_ALLOC, 0, 2);
    watch.attach(env, x, 4, sector);
    bool launched = false, refused = false;
    int64_t accepted = -1;
    env.on_cycle = [&] {
      if (!load.sbs.empty()) load.feed(env);
      if (!launched || accepted >= 0 || env.apb_busy()) return;
      accepted = env.cycle();
      refused  = env.apb_slverr();
    };
    load.running = !load.sbs.empty();
    env.step(load.running ? 200 : 0);
    auto launch = [&] {
      launched = true;
      env.apb_start(true, reg::MAINT_CMD, 0x7);
    };
    if (offset < 0) {
      launch();
      env.step(-offset);
      env.submit(0, write);
    } else {
      env.submit(0, write);
      env.step(offset);
      launch();
    }
    wait_all(env, {write}, 40000, "the write hit");
    env.run_until([&] { return accepted >= 0; }, 100, "the MAINT_CMD write");
    load.running = false;
    env.on_cycle = nullptr;
    env.checker().check(!refused, "offset %d: MAINT_CMD refused", offset);
    env.maint_wait(100000);
    settle(env, 200);
    watch.detach(env);
    const int64_t apart = accepted - write->last_w_cycle;
    first_apart = std::min(first_apart, apart);
    last_apart  = std::max(last_apart, apart);

    // the clean's read-out of column 5 against the write's WR
    int64_t gap = 0;
    if (!watch.reads.empty() && !watch.writes.empty()) {
      ++with_readout;
      gap = watch.reads.front() - watch.writes.front();
      nearest = std::min(nearest, gap);
      reached += gap < 0;
      near += gap >= 0 && gap < close;
    }
    env.checker().note("load %u offset %d: MAINT_CMD PREADY %lld cycles after the last W "
                       "handshake, %zu WR and %zu RD of column %u, RD %lld cycles after the WR",
                       kind, offset, static_cast<long long>(apart), watch.writes.size(),
                       watch.reads.size(), sector, static_cast<long long>(gap));

    // X has left the cache, so this read fetches the sector from far memory
    perform(env, 2, sector_read(addr, NO_ALLOC, 0, 3));
    ++trials;
  }
  std::printf("DR-20 clean after write hit: %u trials, MAINT_CMD PREADY %lld to %lld cycles "
              "from the last W handshake, %u with a read-out of the written column, %u reached "
              "(read-out RD ahead of the write's WR), %u more within %lld cycles after it, "
              "smallest RD minus WR %lld cycles\n",
              trials, static_cast<long long>(first_apart), static_cast<long long>(last_apart),
              with_readout, reached, near, static_cast<long long>(close),
              static_cast<long long>(with_readout ? nearest : 0));
  env.checker().check(with_readout > 0, "no offset produced a read-out of the written sector");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// The cache is shrunk to one way. X sector 5 is present and clean, and a
// read hit of it is followed at -6 to +12 cycles by an allocating full-sector
// write of sector 5 of Y, in the same set, which replaces X in the same row
// and column without a read-out. Each offset is run twice with no other
// traffic, then with reads and then with writes from two other ports to the
// channel. The read must return X's data. The case is reached when the
// write's WR comes before the read's RD.
int dr20_read_hit_new_row_write(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  if (!env.checker().check(env.apb_write(reg::WAY_PWR_CMD, 1), "WAY_PWR_CMD 1 refused"))
    return env.finish();
  const int64_t start = env.cycle();
  uint32_t status = 0;
  do {
    status = env.apb_read(reg::WAY_PWR_STATUS);
  } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - start < 200000);
  if (!env.checker().check(!(status & reg::WAY_PWR_BUSY) && (status & 7) == 1,
                           "WAY_PWR_STATUS 0x%x after the shrink to one way", status))
    return env.finish();

  const unsigned sector = 5;
  const int64_t  close  = 16;
  const std::vector<uint64_t> pool = same_set(env, 1, 7, 240, 0xB8000);
  std::array<ChannelLoad, 3> loads;
  loads[1].prepare(env, pool[0], 0xBC000, false);
  loads[2].prepare(env, pool[0], 0xBC000, true);
  settle(env);
  size_t next = 0;
  ColumnWatch watch;
  unsigned trials = 0, both_seen = 0, reached = 0, near = 0;
  int64_t nearest = INT64_MAX;

  for (unsigned trial = 0; trial < 3 * 38; ++trial) {
    const unsigned kind = trial / 38;
    const int offset = int(trial % 38 / 2) - 6;
    ChannelLoad& load = loads[kind];
    env.on_cycle = [&] { load.feed(env); };
    const uint64_t x = pool[next++ % pool.size()], y = pool[next++ % pool.size()];
    const uint64_t x_addr = sector_addr(x, sector);
    perform(env, 0, sector_read(x_addr, READ_ALLOC, 0, 1));
    settle(env, 100);

    TxnPtr read  = sector_read(x_addr, NO_ALLOC, 0, 2);
    TxnPtr write = full_write(env, sector_addr(y, sector), WRITE_ALLOC, 0, 3);
    watch.attach(env, x, 1, sector);
    load.running = !load.sbs.empty();
    env.step(load.running ? 200 : 0);
    if (offset < 0) {
      env.submit(1, write);
      env.step(-offset);
      env.submit(0, read);
    } else {
      env.submit(0, read);
      env.step(offset);
      env.submit(1, write);
    }
    wait_all(env, {read, write}, 40000, "the read hit and the write");
    load.running = false;
    settle(env, 200);
    watch.detach(env);

    // the read's RD is the first RD of the column after the trial began
    if (!watch.reads.empty() && !watch.writes.empty()) {
      ++both_seen;
      const int64_t gap = watch.writes.front() - watch.reads.front();
      nearest = std::min(nearest, gap);
      reached += gap < 0;
      near += gap >= 0 && gap < close;
    }
    ++trials;
  }
  env.on_cycle = nullptr;
  std::printf("DR-20 read hit then new-row write: %u trials, %u with the read's RD and the "
              "write's WR in one column, %u reached (WR ahead of the read's RD), %u more within "
              "%lld cycles after it, smallest WR minus RD %lld cycles\n",
              trials, both_seen, reached, near, static_cast<long long>(close),
              static_cast<long long>(both_seen ? nearest : 0));
  env.checker().check(both_seen > 0, "no trial showed the read's RD and the write's WR");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Router record order (DR-26)
// =============================================================================

// Port 0 writes sector 3 of a new superblock X whole with no allocation hint,
// so the write goes around, and port 1 reads it with the hint, so the read
// allocates and fills. Far AWREADY is slow and far reads take 10 cycles, and
// port 2 reads another superblock of the slice throughout, so admission is
// contended. The read's AR is swept from about 3 cycles before to 3 after
// the write's last W beat, 200 times on new superblocks. A far read of a
// sector must never be issued while a far write of it is open (section 12.3),
// and a read of X after the write's B must return the write.
int dr26_router_record_order(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 0, sector = 3;
  const std::vector<uint64_t> pool = in_slice(env, slice, 201, 0xD0000);
  const uint64_t other = pool[0];
  for (unsigned first = 0; first < 32; first += 8)
    perform(env, 2, make_read(sector_addr(other, first), 15, 5, BURST_INCR, 1, READ_ALLOC));
  settle(env);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = 10;
    far.latency_max  = 10;
    far.awready_rate = 0.05;
  }

  // far writes open from AW to B, by port and ID, and reads that met one
  std::map<std::pair<unsigned, uint8_t>, std::vector<uint64_t>> open_writes;
  std::map<uint64_t, unsigned> writing;
  unsigned overlaps = 0;
  env.on_far_pins = [&](unsigned port, const FarSense& sense, const FarDrive& drive) {
    if (sense.awvalid && drive.awready) {
      std::vector<uint64_t>& sectors = open_writes[{port, sense.awid}];
      for (unsigned beat = 0; beat <= sense.awlen; beat += 2) {
        sectors.push_back(sector_base(sense.awaddr + 32ull * beat));
        ++writing[sectors.back()];
      }
    }
    if (sense.arvalid && drive.arready && writing[sector_base(sense.araddr)] > 0) {
      ++overlaps;
      env.checker().check(false, "far %u: AR of sector 0x%llx while a far write of it is open",
                          port, static_cast<unsigned long long>(sector_base(sense.araddr)));
    }
    if (drive.bvalid && sense.bready) {
      auto found = open_writes.find({port, drive.bid});
      if (found == open_writes.end()) return;
      for (uint64_t addr : found->second) --writing[addr];
      open_writes.erase(found);
    }
  };

  std::vector<TxnPtr> background;
  bool loading = true;
  unsigned next_read = 0;
  env.on_cycle = [&] {
    while (loading && env.host(2).queued() < 3) {
      background.push_back(sector_read(sector_addr(other, next_read++ % 32), NO_ALLOC, 0, 9));
      env.submit(2, background.back());
    }
  };

  int64_t earliest = INT64_MAX, latest = INT64_MIN;
  unsigned filled = 0;
  for (unsigned trial = 0; trial < 200; ++trial) {
    const uint64_t addr = sector_addr(pool[1 + trial], sector);
    const int delay = int(trial % 9) - 2;
    TxnPtr write = full_write(env, addr, NO_ALLOC, 0, 1);
    TxnPtr read  = sector_read(addr, READ_ALLOC, 0, 2);
    const uint32_t fills = env.slice_counter(slice, reg::SL_FAR_DMD);
    if (delay < 0) {
      env.submit(1, read);
      env.step(-delay);
      env.submit(0, write);
    } else {
      env.submit(0, write);
      env.step(delay);
      env.submit(1, read);
    }
    wait_all(env, {write, read}, 40000, "the write and the read");
    filled += env.slice_counter(slice, reg::SL_FAR_DMD) != fills;
    const int64_t apart = read->addr_cycle - write->last_w_cycle;
    earliest = std::min(earliest, apart);
    latest   = std::max(latest, apart);

    // after the write's B the read must see the write
    perform(env, 3, sector_read(addr, NO_ALLOC, 0, 3));
  }
  loading = false;
  env.on_cycle = nullptr;
  settle(env);
  env.on_far_pins = nullptr;
  std::printf("DR-26: 200 trials, read AR %lld to %lld cycles from the write's last W beat, %u "
              "with a demand far read of the slice, %u far reads that met an open far write of "
              "their sector\n",
              static_cast<long long>(earliest), static_cast<long long>(latest), filled, overlaps);
  env.checker().check(earliest <= -3 && latest >= 3, "the sweep covered %lld to %lld cycles",
                      static_cast<long long>(earliest), static_cast<long long>(latest));
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Tag injection setting
// =============================================================================

// One tag injection is armed at a time, and every ERR_INJ_TAG write replaces
// the setting of both slices. Writing arm as 0 cancels an armed injection,
// arming slice 0 disarms slice 1, and arming again after a corrupted write
// corrupts the next one. Each tag write is a full write of a new sector of a
// resident superblock, and a later read of that superblock counts a CE only
// if its entry was corrupted.
int err_inj_tag_cancel(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t x = in_slice(env, 1, 1, 0xC4000)[0];
  const uint64_t y = in_slice(env, 0, 1, 0xC4000)[0];
  perform(env, 0, full_write(env, sector_addr(x, 0), WRITE_ALLOC));
  perform(env, 0, full_write(env, sector_addr(y, 0), WRITE_ALLOC));
  settle(env);
  unsigned next_x = 1, next_y = 1, expected = 0;

  // a tag write of X or Y, then a read that finds any corruption
  auto tag_write = [&](uint64_t sb, unsigned& next, unsigned port) {
    perform(env, port, full_write(env, sector_addr(sb, next++), NO_ALLOC, 0, 4));
    env.step(50);
    perform(env, port, sector_read(sector_addr(sb, 0), NO_ALLOC, 0, 5));
    env.step(50);
  };
  auto arm_reads = [&](uint32_t want, const char* when) {
    const uint32_t value = env.apb_read(reg::ERR_INJ_TAG) & 0x111;
    env.checker().check(value == want, "ERR_INJ_TAG reads 0x%03x %s, expected 0x%03x", value,
                        when, want);
  };

  // arm 0 cancels
  env.apb_write(reg::ERR_INJ_TAG, 0x011);
  arm_reads(0x011, "after arming slice 1");
  env.apb_write(reg::ERR_INJ_TAG, 0x010);
  arm_reads(0x010, "after writing arm as 0");
  tag_write(x, next_x, 1);
  expect_counter(env, reg::ERR_CNT_TAG_CE, expected,
                 "ERR_CNT_TAG_CE after a cancelled injection");

  // arming slice 0 disarms slice 1
  env.apb_write(reg::ERR_INJ_TAG, 0x011);
  env.apb_write(reg::ERR_INJ_TAG, 0x001);
  tag_write(x, next_x, 1);
  expect_counter(env, reg::ERR_CNT_TAG_CE, expected,
                 "ERR_CNT_TAG_CE after a tag write of slice 1 with slice 0 armed");
  arm_reads(0x001, "with slice 0 armed and only slice 1 written");
  tag_write(y, next_y, 2);
  ++expected;
  expect_counter(env, reg::ERR_CNT_TAG_CE, expected,
                 "ERR_CNT_TAG_CE after the corrupted write of Y");
  arm_reads(0x000, "after the corrupted write of Y");

  // re-armed after each corrupted write
  for (unsigned round = 0; round < 3; ++round) {
    env.apb_write(reg::ERR_INJ_TAG, 0x011);
    tag_write(x, next_x, 3);
    ++expected;
    expect_counter(env, reg::ERR_CNT_TAG_CE, expected,
                   "ERR_CNT_TAG_CE after a re-armed injection");
    arm_reads(0x010, "after the corrupted write of X");
  }

  // cancelling slice 1 by a write that names slice 0
  env.apb_write(reg::ERR_INJ_TAG, 0x011);
  env.apb_write(reg::ERR_INJ_TAG, 0x000);
  tag_write(x, next_x, 1);
  tag_write(y, next_y, 2);
  expect_counter(env, reg::ERR_CNT_TAG_CE, expected,
                 "ERR_CNT_TAG_CE after a cancel written with slice 0");
  expect_counter(env, reg::ERR_CNT_TAG_UE, 0, "ERR_CNT_TAG_UE");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A write that waits behind a range clean's write-back of its sector and
// dirties it again, then a second clean of the superblock
int clean_rewrite_behind_writeback(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb   = in_slice(env, 0, 1, 0x8000).front();
  const uint64_t addr = sector_addr(sb, 22);
  unsigned acks = 0;
  int64_t  ack  = -1;
  env.far(0).on_response = [&](uint64_t start, unsigned beats, uint8_t) {
    if (addr < start || addr >= start + 32ull * beats) return;
    ++acks;
    ack = env.cycle();
  };

  perform(env, 0, full_write(env, addr, WRITE_ALLOC));
  settle(env);

  // first clean, held at its write-back while a write to the sector arrives
  env.far(0).settings().awready_rate = 0.0;
  env.maint_range(sb, sb);
  const int64_t first = env.maint_start(false, true);
  env.step(100);
  TxnPtr write = full_write(env, addr, NO_ALLOC, 0, 3);
  env.submit(1, write);
  env.step(200);
  env.checker().check(!write->done, "write B sent while a clean held its superblock");
  env.far(0).settings().awready_rate = 1.0;
  env.maint_wait(100000);
  env.clean_covers(first, [&](uint64_t s) { return superblock_of(s) == sb; });
  env.run_until([&] { return write->done; }, 60000, "the write behind the clean");
  env.checker().check(acks == 1 && ack > write->addr_cycle,
                      "first clean: %u write-backs of the sector, last acknowledged at %lld, "
                      "write's AW at %lld",
                      acks, static_cast<long long>(ack), static_cast<long long>(write->addr_cycle));
  settle(env);

  // the write's data is dirty again and goes back exactly once
  acks = 0;
  const int64_t second = env.maint_start(false, true);
  env.maint_wait(100000);
  env.clean_covers(second, [&](uint64_t s) { return superblock_of(s) == sb; });
  env.checker().check(acks == 1, "second clean: %u write-backs of the rewritten sector", acks);
  env.far(0).on_response = nullptr;
  perform(env, 2, sector_read(addr, NO_ALLOC, 0, 5));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A prefetch dropped behind a write-around. The partial write of sector 0
// allocates and marks 0 and its prefetch candidate 1 present, the candidate
// meets the write-around of 1 in the hazard table and is dropped, and only
// the fix-up after the slow fetch of 0 clears 1. A merged read of 5 writes
// the tag in between, once 1 has been quiet for longer than the model waits.
int pf_drop_behind_write_around(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  const uint64_t sb = in_slice(env, 0, 1, 0xE000).front();
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().write_latency = 300;
    env.far(port).read_latency = [sb](uint64_t sector) {
      return sector == sector_addr(sb, 0) ? 2000u : 100u;
    };
  }

  unsigned reads_of_0 = 0, reads_of_1 = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    env.far(port).on_read = [&, sb](uint64_t sector) {
      reads_of_0 += sector == sector_addr(sb, 0);
      reads_of_1 += sector == sector_addr(sb, 1);
    };

  std::vector<TxnPtr> all;
  all.push_back(full_write(env, sector_addr(sb, 1), NO_ALLOC, 0, 1));
  env.submit(1, all.back());
  env.step(40);
  all.push_back(make_write(sector_addr(sb, 0), 0, 5, BURST_INCR, 2, WRITE_ALLOC, env.random()));
  env.submit(2, all.back());
  env.step(800);
  all.push_back(sector_read(sector_addr(sb, 5), NO_ALLOC, 0, 3));
  env.submit(3, all.back());
  wait_all(env, all, 60000, "the write-around, the partial write and the read");
  env.step(2500);

  // the candidate matched the write-around, so it is never fetched (C12)
  env.checker().check(reads_of_0 == 1 && reads_of_1 == 0,
                      "far reads of sector 0: %u, of sector 1: %u (1 and 0 expected)", reads_of_0,
                      reads_of_1);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().write_latency = 0;
    env.far(port).read_latency = nullptr;
    env.far(port).on_read = nullptr;
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A clean superblock invalidated by a range walk while host read hits take
// every lookup slot, and read without allocation throughout. Reads behind the
// walk miss and bypass while the invalidation may still wait in the tag
// update buffer, which the far-read check must allow.
int inv_read_behind_walk(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  std::vector<uint64_t> resident;
  for (uint32_t set = 0; set < env.num_sets(); ++set)
    for (uint64_t sb : same_set(env, 0, set, 2, 0xD000)) resident.push_back(sb);
  for (unsigned index = 0; index < resident.size(); ++index)
    env.submit(index % HOST_PORTS, make_write(resident[index] * SUPERBLOCK_BYTES, 63, 5,
                                              BURST_INCR, 1, WRITE_ALLOC, env.random()));
  settle(env);
  env.maint_start(false, false);
  env.maint_wait(100000);

  unsigned trials = 0;
  for (unsigned trial = 0; trial < 8; ++trial) {
    const uint64_t target = resident[(trial * 13) % resident.size()];
    std::vector<uint64_t> others;
    for (uint64_t sb : resident)
      if (sb != target) others.push_back(sb);
    uint64_t next = trial, sector = 0;
    uint8_t  id = 0;
    env.on_cycle = [&] {
      for (unsigned port = 1; port < HOST_PORTS; ++port) {
        while (env.host(port).queued() < 4) {
          const uint64_t sb = others[(next++ * 7 + port * 11) % others.size()];
          env.submit(port, make_read(sb * SUPERBLOCK_BYTES, 15, 5, BURST_INCR, port, READ_ALLOC));
        }
      }
      while (env.host(0).queued() < 4)
        env.submit(0, sector_read(sector_addr(target, sector++ % 32), NO_ALLOC, 0, id++ % 8));
    };
    env.step(500);
    env.maint_range(target, target);
    if (env.maint_start(true, true) < 0 || !env.maint_wait(100000)) break;
    env.step(500);
    env.on_cycle = nullptr;
    settle(env);
    ++trials;
  }
  env.checker().check(trials == 8, "only %u of 8 range clean-invalidates completed", trials);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& directed_tests() {
  static const std::vector<TestEntry> list = {
      {"dr01_victim_new_row_write", dr01_victim_new_row_write},
      {"dr02_rmw_victim_race", dr02_rmw_victim_race},
      {"dr02_rmw_clean_race", dr02_rmw_clean_race},
      {"dr03_retry_queue_order", dr03_retry_queue_order},
      {"dr04_hazard_reader_starvation", dr04_hazard_reader_starvation},
      {"dr06_poison_partial_write", dr06_poison_partial_write},
      {"dr07_clean_waits_write_around", dr07_clean_waits_write_around},
      {"dr15_clean_snapshot_wait_list", dr15_clean_snapshot_wait_list},
      {"dr16_poison_pattern", dr16_poison_pattern},
      {"dr17_bypass_read_order", dr17_bypass_read_order},
      {"dr18_maint_share", dr18_maint_share},
      {"dr19_tag_ue_write_release", dr19_tag_ue_write_release},
      {"sparse_write_absent_read", sparse_write_absent_read},
      {"evict_prefetch_outstanding", evict_prefetch_outstanding},
      {"tag_ue_dirty_set", tag_ue_dirty_set},
      {"way_shutdown_under_alloc", way_shutdown_under_alloc},
      {"err_tag_ce", err_tag_ce},
      {"err_tag_ue", err_tag_ue},
      {"err_near_ce", err_near_ce},
      {"err_near_ue", err_near_ue},
      {"err_far_read", err_far_read},
      {"err_far_write", err_far_write},
      {"dr20_clean_after_write_hit", dr20_clean_after_write_hit},
      {"dr20_read_hit_new_row_write", dr20_read_hit_new_row_write},
      {"err_inj_tag_cancel", err_inj_tag_cancel},
      {"dr26_router_record_order", dr26_router_record_order},
      {"inv_read_behind_walk", inv_read_behind_walk},
      {"clean_rewrite_behind_writeback", clean_rewrite_behind_writeback},
      {"pf_drop_behind_write_around", pf_drop_behind_write_around},
  };
  return list;
}

}  // namespace bdz
