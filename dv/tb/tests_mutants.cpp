// =============================================================================
// tests_mutants.cpp : directed tests of prefetch and far-write rules
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Helpers
// =============================================================================

std::string sector_list(const std::set<unsigned>& sectors) {
  std::string text;
  for (unsigned sector : sectors) text += " " + std::to_string(sector);
  return text.empty() ? " none" : text;
}

// =============================================================================
// Prefetch candidate rule
// =============================================================================

// Prefetch rule applied to the testbench's own record of one superblock
struct PrefetchRule {
  std::vector<unsigned> history;
  std::set<unsigned>    present;

  int candidate(unsigned demand) const {
    const size_t count = history.size();
    if (count >= 3) {
      const int s0 = int(history[count - 3]), s1 = int(history[count - 2]);
      const int s2 = int(history[count - 1]);
      const int step = s2 - s1;
      if (step != 0 && s1 - s0 == step && s2 + step >= 0 && s2 + step < int(SECTORS_PER_SB))
        return present.count(unsigned(s2 + step)) ? -1 : s2 + step;
    }
    for (unsigned offset = 1; offset < SECTORS_PER_SB; ++offset) {
      const unsigned sector = (demand + offset) % SECTORS_PER_SB;
      if (!present.count(sector)) return int(sector);
    }
    return -1;
  }
};

struct StrideCase {
  const char*           name;
  std::vector<unsigned> sectors;
  bool                  partial_write;
};

// Demand fills of one superblock per case, each followed by a check that far
// memory saw exactly the demand sector and the candidate of the prefetch rule
int pf_stride_rule(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);

  const std::vector<StrideCase> cases = {
      {"stride +3", {0, 3, 6}, false},
      {"stride -3", {20, 17, 14}, false},
      {"stride +2", {5, 7, 9}, false},
      {"stride +3 through a prefetched hit", {0, 3, 6, 9, 12}, false},
      {"stride -2 near the top", {31, 29, 27}, false},
      {"stride out of range", {10, 20, 30}, false},
      {"stride +4 by partial writes", {1, 5, 9}, true},
      {"stride +5 long", {2, 7, 12, 17, 22}, false},
  };

  std::array<std::set<unsigned>, FAR_PORTS> seen;
  std::array<uint64_t, FAR_PORTS>           watched{};
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).on_read = [&seen, &watched, port](uint64_t sector) {
      if (sector / SUPERBLOCK_BYTES == watched[port])
        seen[port].insert(unsigned(sector % SUPERBLOCK_BYTES / SECTOR_BYTES));
      else
        seen[port].insert(SECTORS_PER_SB);
    };
  }

  uint64_t sb = 0x31000;
  for (const StrideCase& test_case : cases) {
    sb += 7;
    const unsigned slice = place(sb, env.set_w()).slice;
    watched[slice] = sb;
    PrefetchRule rule;
    for (unsigned sector : test_case.sectors) {
      seen[slice].clear();
      const bool hit = rule.present.count(sector) != 0;
      rule.history.push_back(sector);
      const int expected = hit ? -1 : rule.candidate(sector);
      TxnPtr txn;
      if (test_case.partial_write) {
        txn = make_write(sector_addr(sb, sector), 1, 5, BURST_INCR, 1, WRITE_ALLOC, env.random());
        txn->wstrb[0] = 0x0000FF0Fu;
        txn->wstrb[1] = 0xFFFF0000u;
      } else {
        txn = make_read(sector_addr(sb, sector), 1, 5, BURST_INCR, 2, READ_ALLOC);
      }
      perform(env, 0, txn);
      settle(env);

      std::set<unsigned> wanted;
      if (!hit) wanted.insert(sector);
      if (expected >= 0) wanted.insert(unsigned(expected));
      env.checker().check(seen[slice] == wanted,
                          "%s: access to sector %u of superblock 0x%llx read far sectors%s, "
                          "expected%s",
                          test_case.name, sector, static_cast<unsigned long long>(sb),
                          sector_list(seen[slice]).c_str(), sector_list(wanted).c_str());
      rule.present.insert(sector);
      if (expected >= 0) rule.present.insert(unsigned(expected));
    }

    // hits on the prefetched sectors count as useful and return the data
    for (unsigned sector : rule.present)
      perform(env, 1, make_read(sector_addr(sb, sector), 1, 5, BURST_INCR, 3, READ_ALLOC));
    settle(env);
  }

  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).on_read = nullptr;
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Write-backs among write-arounds
// =============================================================================

// Dirty victims are evicted on every allocation of one set per slice while
// other ports write around the cache and read the same sectors back after B.
// Far writes are slow, so write-backs and write-arounds are outstanding
// together and every read meets a write-around still in the hazard table.
int far_write_mix(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far  = env.far(port).settings();
    far.write_latency = 400;
    far.latency_min   = 60;
    far.latency_max   = 200;
    far.awready_rate  = 0.7;
    far.wready_rate   = 0.8;
  }

  std::vector<uint64_t> victims;
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint64_t sb : same_set(env, slice, 9, 12, 0x52000)) victims.push_back(sb);
  std::array<std::vector<uint64_t>, HOST_PORTS> around;
  for (unsigned port = 1; port < HOST_PORTS; ++port)
    for (unsigned index = 0; index < 6; ++index) around[port].push_back(0x66000 + 97 * index + port);

  const unsigned rounds = 240;
  std::array<unsigned, HOST_PORTS> issued{};
  std::array<TxnPtr, HOST_PORTS>   pending{};
  std::array<bool, HOST_PORTS>     read_next{};
  std::uniform_int_distribution<unsigned> pick(0, 1u << 30);
  while (true) {
    bool more = false;

    // allocating writes that evict the dirty superblock before them
    if (issued[0] < rounds) {
      more = true;
      if (env.host(0).queued() < 2) {
        const uint64_t sb     = victims[issued[0] % victims.size()];
        const unsigned sector = pick(env.random()) % 28;
        const unsigned len    = 2 * (1 + pick(env.random()) % 4) - 1;
        TxnPtr txn = make_write(sector_addr(sb, sector), len, 5, BURST_INCR, issued[0] % 4,
                                WRITE_ALLOC, env.random());
        txn->user  = ONE_WAY;
        if (env.submit(0, txn)) ++issued[0];
      }
    }

    // write-around, then a read of the same sectors once its B is in
    for (unsigned port = 1; port < HOST_PORTS; ++port) {
      if (pending[port] && !pending[port]->done) {
        more = true;
        continue;
      }
      if (issued[port] >= rounds) continue;
      more = true;
      const uint64_t sb     = around[port][pick(env.random()) % around[port].size()];
      const unsigned sector = pick(env.random()) % 29;
      TxnPtr txn;
      if (read_next[port]) {
        txn = make_read(pending[port]->addr, pending[port]->len, 5, BURST_INCR, port, NO_ALLOC);
      } else {
        txn = make_write(sector_addr(sb, sector), 2 * (1 + pick(env.random()) % 3) - 1, 5,
                         BURST_INCR, port, NO_ALLOC, env.random());
        if (pick(env.random()) % 2) txn->wstrb[0] &= 0x0FF0FFFFu;
      }
      if (env.submit(port, txn)) {
        pending[port] = txn;
        if (read_next[port]) ++issued[port];
        read_next[port] = !read_next[port];
      }
    }
    if (!more) break;
    env.step();
  }
  settle(env);
  const uint32_t evictions =
      env.slice_counter(0, reg::SL_EVICT) + env.slice_counter(1, reg::SL_EVICT);
  // An allocation that finds way 0 owned by a victim still being written back
  // has no allowed way and goes around, so far fewer than one eviction per
  // allocating write is expected with slow far writes.
  env.checker().check(evictions >= 16, "only %u evictions", evictions);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Fill-buffer turns between the two channels of a slice
// =============================================================================

// Channel A of slice 0 takes a dense stream of allocating read misses, so the
// fill buffer's read port is busy with demand responses and A's fill writes.
// Single misses to channel B are dropped into the stream, and each B fill
// must reach its DRAM channel within 64 cycles of its last far R beat
// (section 5.7). Far reads take a fixed 100 cycles so data returns at full
// rate.
int fill_turns_channels(Env& env) {
  constexpr unsigned SAMPLES = 12;
  constexpr int64_t  BOUND   = 64;

  if (!begin(env)) return env.finish();
  fill_bound_setup(env, 100);

  // Superblocks of slice 0 by channel
  std::vector<uint64_t> stream_sbs, probe_sbs;
  unsigned channel_a = 0, channel_b = 1;
  for (uint64_t sb = 4096; stream_sbs.size() < 4096 || probe_sbs.size() < SAMPLES; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice != 0) continue;
    if (where.channel == channel_a && stream_sbs.size() < 4096) stream_sbs.push_back(sb);
    if (where.channel == channel_b && probe_sbs.size() < SAMPLES) probe_sbs.push_back(sb);
  }

  // Far read of the probe: seen at its AR, done when its last R beat is taken
  FarProbe           probe(env);
  int64_t            probe_ready = -1;

  // Stream of unit-stride allocating reads, 16 open per port
  size_t   next_sb = 0;
  unsigned next_sector[HOST_PORTS] = {};
  uint64_t port_sb[HOST_PORTS]     = {};
  for (unsigned port = 0; port < HOST_PORTS; ++port) port_sb[port] = stream_sbs[next_sb++];
  bool streaming = true;

  // Channel B commands: first WR and any refresh since the probe's far data
  int64_t b_write   = -1;
  bool    b_refresh = false;

  env.on_cycle = [&] {
    if (probe_ready < 0 && probe.done()) probe_ready = env.cycle();
    const DramPins& pins = env.dram_pins(channel_b);
    if (probe_ready >= 0 && b_write < 0) {
      if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) b_refresh = true;
      if (pins.cmd == DRAM_WR) b_write = env.cycle();
    }
    if (!streaming) return;
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      HostPort& host = env.host(port);
      while (host.open_reads() + host.queued() < 16 && next_sb < stream_sbs.size()) {
        env.submit(port, make_read(sector_addr(port_sb[port], next_sector[port]), 0, 5,
                                   BURST_INCR, uint8_t(port), READ_ALLOC));
        if (++next_sector[port] == SECTORS_PER_SB) {
          next_sector[port] = 0;
          port_sb[port]     = stream_sbs[next_sb++];
        }
      }
    }
  };

  unsigned measured = 0, over = 0;
  int64_t  worst = 0;
  env.step(2000);
  for (unsigned sample = 0; sample < SAMPLES; ++sample) {
    probe.arm(sector_addr(probe_sbs[sample], sample % SECTORS_PER_SB));
    probe_ready  = -1;
    b_write      = -1;
    b_refresh    = false;
    TxnPtr read  = make_read(probe.sector(), 0, 5, BURST_INCR, 0xF0, READ_ALLOC);
    if (!env.checker().check(env.submit(sample % HOST_PORTS, read), "probe read not queued"))
      break;
    env.run_until([&] { return probe_ready >= 0; }, 20000, "the probe's far read");
    env.run_until([&] { return b_write >= 0; }, 20000, "the probe's fill write");
    env.run_until([&] { return read->done; }, 20000, "the probe read");
    if (b_write < 0 || b_refresh) continue;
    const int64_t wait = b_write - probe_ready;
    ++measured;
    worst = std::max(worst, wait);
    if (wait > BOUND) ++over;
    env.checker().check(wait <= BOUND, "sample %u: fill WR on channel %u %lld cycles after its far data",
                        sample, channel_b, static_cast<long long>(wait));
    env.step(500 + 97 * sample);
  }

  streaming = false;
  env.on_cycle = nullptr;
  std::printf("fill_turns_channels: %u samples, worst %lld cycles against %lld, %u over\n",
              measured, static_cast<long long>(worst), static_cast<long long>(BOUND), over);
  env.checker().check(measured >= SAMPLES / 2, "only %u samples without a refresh", measured);
  settle(env);
  probe.remove();
  env.clean_and_compare();
  return env.finish();
}


// =============================================================================
// Self-refresh held off while a fill is outstanding
// =============================================================================

// One allocating read miss at a time to channel 1 of slice 0, with far reads
// of exactly 1,000 cycles and an sr_idle of 300, so the channel is idle long
// enough for self-refresh while the fill is outstanding. The tracker holds the
// fill's bank, which keeps the channel out of self-refresh (section 11.6), so
// the WR of the fill must follow the last R beat of its far read within 64
// cycles (section 5.7). After each fill the channel must enter self-refresh.
int fill_hold_self_refresh(Env& env) {
  constexpr unsigned SAMPLES = 6;
  constexpr int64_t  BOUND   = 64;
  constexpr unsigned CHANNEL = 1;

  if (!begin(env)) return env.finish();
  fill_bound_setup(env, 1000, (300u << 16) | 1u);

  std::vector<uint64_t> probe_sbs;
  for (uint64_t sb = 8192; probe_sbs.size() < SAMPLES; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice == 0 && where.channel == CHANNEL) probe_sbs.push_back(sb);
  }

  FarProbe           probe(env);
  int64_t            probe_ready = -1;

  // Channel commands from the probe's far read on
  int64_t  write_at = -1;
  bool     refresh  = false;
  unsigned sre_open = 0, sre_after = 0;
  bool     fill_done = false;
  env.on_cycle = [&] {
    if (probe_ready < 0 && probe.done()) probe_ready = env.cycle();
    const DramPins& pins = env.dram_pins(CHANNEL);
    if (pins.cmd == DRAM_SRE) ++(fill_done ? sre_after : sre_open);
    if (probe_ready >= 0 && write_at < 0) {
      if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) refresh = true;
      if (pins.cmd == DRAM_WR) write_at = env.cycle();
    }
  };

  unsigned measured = 0, entered = 0;
  int64_t  worst = 0;
  env.step(2000);
  for (unsigned sample = 0; sample < SAMPLES; ++sample) {
    probe.arm(sector_addr(probe_sbs[sample], (5 * sample) % SECTORS_PER_SB));
    probe_ready  = -1;
    write_at     = -1;
    refresh      = false;
    sre_open     = 0;
    sre_after    = 0;
    fill_done    = false;
    TxnPtr read  = make_read(probe.sector(), 0, 5, BURST_INCR, 0x40 + sample, READ_ALLOC);
    if (!env.checker().check(env.submit(sample % HOST_PORTS, read), "probe read not queued"))
      break;
    env.run_until([&] { return probe_ready >= 0; }, 20000, "the probe's far read");
    env.run_until([&] { return write_at >= 0; }, 20000, "the probe's fill write");
    env.run_until([&] { return read->done; }, 20000, "the probe read");
    fill_done = true;
    env.checker().check(sre_open == 0, "sample %u: %u SRE on channel %u while the fill was held",
                        sample, sre_open, CHANNEL);
    if (write_at >= 0 && !refresh) {
      const int64_t wait = write_at - probe_ready;
      ++measured;
      worst = std::max(worst, wait);
      env.checker().check(wait <= BOUND,
                          "sample %u: fill WR on channel %u %lld cycles after its far data",
                          sample, CHANNEL, static_cast<long long>(wait));
    }
    env.run_until([&] { return sre_after > 0; }, 3000, "self-refresh after the fill");
    if (sre_after > 0) ++entered;
    env.step(200);
  }

  env.on_cycle = nullptr;
  std::printf("fill_hold_self_refresh: %u samples, worst %lld cycles against %lld, "
              "self-refresh after %u of %u fills\n",
              measured, static_cast<long long>(worst), static_cast<long long>(BOUND), entered,
              SAMPLES);
  env.checker().check(measured >= SAMPLES / 2, "only %u samples without a refresh", measured);
  env.checker().check(entered == SAMPLES, "self-refresh after only %u of %u fills", entered,
                      SAMPLES);
  probe.remove();
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Same-sector requests arriving together
// =============================================================================

// A write of sector S is admitted, and a few cycles later two other ports
// read S in the same cycle while the write still holds S in the hazard
// table. Both reads must complete within the completion bound with data of
// an allowed version (sections 6.1 and 10.4), and a read after the last B
// returns the write. Sector 0 of superblock 0 is among the targets, which is
// the address that idle ports present.
int same_sector_arrivals(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned pairs[][2] = {{0, 1}, {1, 2}, {2, 3}, {0, 2}, {1, 3}, {0, 3}};

  for (unsigned trial = 0; trial < 36; ++trial) {
    const unsigned first = pairs[trial % 6][0], second = pairs[trial % 6][1];
    unsigned writer = 0;
    while (writer == first || writer == second) ++writer;
    const uint64_t addr =
        trial % 4 == 3 ? 0 : sector_addr(0x24000 + 7 * trial, (3 * trial) % 32);
    const uint8_t cache = trial % 2 ? WRITE_ALLOC : NO_ALLOC;

    TxnPtr write = make_write(addr, 1, 5, BURST_INCR, 1, cache, env.random());
    TxnPtr one   = make_read(addr, 1, 5, BURST_INCR, 2, trial % 3 ? READ_ALLOC : NO_ALLOC);
    TxnPtr two   = make_read(addr, 1, 5, BURST_INCR, 3, NO_ALLOC);
    env.submit(writer, write);
    env.step(2 + trial % 3);
    env.submit(first, one);
    env.submit(second, two);
    // a lost request would hold the drain at the end for its whole limit
    if (!env.run_until([&] { return write->done && one->done && two->done; }, 20000,
                       "two same-sector reads that arrived together"))
      return env.finish();

    TxnPtr after = make_read(addr, 1, 5, BURST_INCR, 4, NO_ALLOC);
    if (!perform(env, first, after)) return env.finish();
    Sector data{};
    for (unsigned beat = 0; beat < 2; ++beat)
      std::copy(after->rdata[beat].begin(), after->rdata[beat].end(), data.begin() + 32 * beat);
    env.checker().check(data == env.ref().latest(addr),
                        "trial %u: read of 0x%llx after the last B returned older data", trial,
                        static_cast<unsigned long long>(addr));
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& cov_tests();

// The cover-point and register tests join this list
const std::vector<TestEntry>& mutant_tests() {
  static std::vector<TestEntry> list = {
      {"pf_stride_rule", pf_stride_rule},
      {"far_write_mix", far_write_mix},
      {"fill_turns_channels", fill_turns_channels},
      {"fill_hold_self_refresh", fill_hold_self_refresh},
      {"same_sector_arrivals", same_sector_arrivals},
  };
  static const bool joined = [] {
    for (const TestEntry& entry : cov_tests()) list.push_back(entry);
    return true;
  }();
  (void)joined;
  return list;
}

}  // namespace bdz
