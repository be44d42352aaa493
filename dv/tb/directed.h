// =============================================================================
// directed.h : shared helpers of the directed top-level tests
// =============================================================================

#ifndef BDZ_TB_DIRECTED_H
#define BDZ_TB_DIRECTED_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "tb/tests.h"

namespace bdz {
namespace directed {

constexpr uint8_t NO_ALLOC    = 0x0;
constexpr uint8_t READ_ALLOC  = 0x4;
constexpr uint8_t WRITE_ALLOC = 0x8;

// partition whose way mask is programmed to way 0 alone
constexpr uint8_t ONE_WAY = 1;

inline bool begin(Env& env) {
  env.reset(8);
  for (unsigned port = 0; port < HOST_PORTS; ++port) env.host(port).timing() = HostTiming();
  return env.wait_ready();
}

inline void cache_ctrl(Env& env, bool hint, bool touch, bool prefetch) {
  const uint32_t value = (hint ? 0x1u : 0u) | (touch ? 0x2u : 0u) | (prefetch ? 0x10u : 0u) | 0x400u;
  env.checker().check(env.apb_write(reg::CACHE_CTRL, value), "CACHE_CTRL write refused");
}

// Power-down and self-refresh disabled, idle counts at their reset values
constexpr uint32_t PD_OFF = 0x00400000;
constexpr uint32_t SR_OFF = 0x10000000;

// Allocation on the hint alone, no prefetch, power-down off, self-refresh as
// given and far reads of a fixed latency, so every fill is a single demand
// sector whose data comes at a known time
inline void fill_bound_setup(Env& env, unsigned far_latency, uint32_t sr_ctrl = SR_OFF) {
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, sr_ctrl), "SR_CTRL write refused");
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = far_latency;
    far.latency_max  = far_latency;
  }
}

inline void one_way_partition(Env& env) {
  env.checker().check(env.apb_write(reg::WAY_MASK0, 0xFFFFFF1F), "WAY_MASK0 write refused");
}

// Superblocks of one slice and set, searched upwards from a start
inline std::vector<uint64_t> same_set(Env& env, unsigned slice, uint32_t set, unsigned count,
                               uint64_t from) {
  std::vector<uint64_t> list;
  for (uint64_t sb = from; list.size() < count; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice == slice && where.set == set) list.push_back(sb);
  }
  return list;
}

inline std::vector<uint64_t> in_slice(Env& env, unsigned slice, unsigned count, uint64_t from) {
  std::vector<uint64_t> list;
  for (uint64_t sb = from; list.size() < count; ++sb)
    if (place(sb, env.set_w()).slice == slice) list.push_back(sb);
  return list;
}

inline uint64_t sector_addr(uint64_t sb, unsigned sector) {
  return sb * SUPERBLOCK_BYTES + sector * SECTOR_BYTES;
}

inline TxnPtr full_write(Env& env, uint64_t addr, uint8_t cache, uint8_t user = 0, uint8_t id = 1) {
  TxnPtr txn = make_write(sector_base(addr), 1, 5, BURST_INCR, id, cache, env.random());
  txn->user  = user;
  return txn;
}

inline TxnPtr sector_read(uint64_t addr, uint8_t cache, uint8_t user = 0, uint8_t id = 2) {
  TxnPtr txn = make_read(sector_base(addr), 1, 5, BURST_INCR, id, cache);
  txn->user  = user;
  return txn;
}

inline bool perform(Env& env, unsigned port, const TxnPtr& txn, int64_t limit = 60000) {
  if (!env.checker().check(env.submit(port, txn), "host %u: request to 0x%llx could not be queued",
                           port, static_cast<unsigned long long>(txn->addr)))
    return false;
  return env.run_until([&] { return txn->done; }, limit, "a directed transaction");
}

inline bool wait_all(Env& env, const std::vector<TxnPtr>& list, int64_t limit, const char* what) {
  return env.run_until(
      [&] {
        for (const TxnPtr& txn : list)
          if (!txn->done) return false;
        return true;
      },
      limit, what);
}

inline Sector sector_data(const AxiTxn& txn) {
  Sector data{};
  for (unsigned beat = 0; beat < 2 && beat < txn.rdata.size(); ++beat)
    std::copy(txn.rdata[beat].begin(), txn.rdata[beat].end(), data.begin() + 32 * beat);
  return data;
}

// Hosts drained, far memory idle, and time for queued DRAM writes
inline void settle(Env& env, unsigned cycles = 300) {
  env.drain();
  env.run_until([&] { return env.far(0).idle() && env.far(1).idle(); }, 50000,
                "far memory to go idle");
  env.step(cycles);
}

// Steps to an absolute cycle. A slipped schedule fails, because the sample
// would no longer fall where the test places it.
inline bool run_to(Env& env, int64_t cycle, const char* what) {
  if (!env.checker().check(env.cycle() <= cycle, "schedule slipped: %s due at cycle %lld, now %lld",
                           what, static_cast<long long>(cycle),
                           static_cast<long long>(env.cycle())))
    return false;
  env.step(unsigned(cycle - env.cycle()));
  return true;
}

// =============================================================================
// Superblocks spread over the channels' banks
// =============================================================================

struct RowSample {
  uint64_t sb      = 0;
  unsigned slice   = 0;
  unsigned channel = 0;
  uint32_t set     = 0;
  unsigned bank    = 0;
  unsigned row     = 0;
};

// Two superblocks per channel on different banks, each alone in its
// tag-cache line, 257 superblocks apart so that no next-line fetch reaches
// another one. Entry 4 x group + channel is the group's sample of a channel.
inline std::vector<RowSample> pick_row_samples(Env& env, uint64_t first) {
  std::array<std::vector<RowSample>, CHANNELS> per_channel;
  std::array<uint32_t, CHANNELS> banks{};
  std::array<std::vector<uint32_t>, 2> lines;
  unsigned found = 0;
  for (uint64_t sb = first; found < 2 * CHANNELS; sb += 257) {
    const Placement where = place(sb, env.set_w());
    const uint32_t line   = env.line_of_set(where.set);
    if (per_channel[where.channel].size() >= 2 || (banks[where.channel] >> where.bank(0)) & 1)
      continue;
    if (env.reserved(where.set)) continue;
    if (std::count(lines[where.slice].begin(), lines[where.slice].end(), line)) continue;
    banks[where.channel] |= 1u << where.bank(0);
    lines[where.slice].push_back(line);
    RowSample sample;
    sample.sb      = sb;
    sample.slice   = where.slice;
    sample.channel = where.channel;
    sample.set     = where.set;
    per_channel[where.channel].push_back(sample);
    ++found;
  }
  std::vector<RowSample> list;
  for (unsigned group = 0; group < 2; ++group)
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      list.push_back(per_channel[channel][group]);
  return list;
}

// Sectors 0 to 3 of every sample written with every cache hint, and the bank
// and row of each found in the DRAM models
inline bool make_rows_resident(Env& env, std::vector<RowSample>& samples) {
  const uint8_t every_hint = 0xF;
  unsigned      port       = 0;
  for (const RowSample& sample : samples)
    env.submit(port++ % HOST_PORTS, make_write(sample.sb * SUPERBLOCK_BYTES, 7, 5, BURST_INCR,
                                               0x1, every_hint, env.random()));
  settle(env, 500);
  for (RowSample& sample : samples) {
    const Placement where = place(sample.sb, env.set_w());
    int way = -1;
    for (unsigned index = 0; index < 4 && way < 0; ++index)
      if (env.dram(where.channel).written(where.bank(index), where.row(index), 0)) way = int(index);
    if (!env.checker().check(way >= 0, "superblock 0x%llx not found in the DRAM",
                             static_cast<unsigned long long>(sample.sb)))
      return false;
    sample.bank = where.bank(unsigned(way));
    sample.row  = where.row(unsigned(way));
  }
  return env.checker().failed() == 0;
}


// One far read, seen at its AR and done once no far port holds it open. The
// ports' read hooks are chained while the probe is installed.
class FarProbe {
 public:
  explicit FarProbe(Env& env) : env_(env) {
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      saved_[port] = env_.far(port).on_read;
      env_.far(port).on_read = [this, port](uint64_t sector) {
        if (saved_[port]) saved_[port](sector);
        if (sector == sector_) seen_ = true;
      };
    }
  }
  FarProbe(const FarProbe&) = delete;
  FarProbe& operator=(const FarProbe&) = delete;

  void arm(uint64_t sector) {
    sector_ = sector;
    seen_   = false;
  }
  uint64_t sector() const { return sector_; }
  bool seen() const { return seen_; }
  bool done() const {
    return seen_ && !env_.far(0).read_open(sector_) && !env_.far(1).read_open(sector_);
  }
  void remove() {
    for (unsigned port = 0; port < FAR_PORTS; ++port) env_.far(port).on_read = saved_[port];
  }

 private:
  Env&                          env_;
  uint64_t                      sector_ = ~0ull;
  bool                          seen_   = false;
  std::function<void(uint64_t)> saved_[FAR_PORTS];
};

}  // namespace directed
}  // namespace bdz

#endif
