// =============================================================================
// tests_slot.cpp : full wait store and retry queue behind one head
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "tb/tests_dt.h"

namespace bdz {

namespace {

using namespace tag_cache;

// =============================================================================
// Bounds
// =============================================================================

// queue sizes of specification section 10.1
constexpr int64_t Q_PQ = 4;
constexpr int64_t W_S  = 128;
constexpr int64_t R_Q  = 64;
constexpr int64_t M    = 64;
constexpr int64_t Q_F  = 64;
constexpr int64_t F_R  = 64;
constexpr int64_t F_W  = 32;
constexpr int64_t E    = 32;
constexpr int64_t RB   = 128;
constexpr int64_t L_E  = 4;

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

// T_SLOT of section 10.2, with the read slots and installs I_H of section
// 10.6 in a DRAM-tag build
int64_t slot_bound(bool dram_tags) {
  const int64_t lookups  = 2 * (W_S + R_Q + 4) + 3 * R_Q + M + 19;
  const int64_t installs = dram_tags ? 2 * (2 * W_S + R_Q + 8 + L_E) : 0;
  return ceil_div(8 * (lookups + installs), 7);
}

// Completion bounds of a DRAM-tag build (section 10.6) for the default
// registers: a read burst with no write ahead and K + n within one return
// buffer, and a write burst with no write ahead from its last W beat
struct LineBounds {
  int64_t read  = 0;
  int64_t write = 0;
};

LineBounds line_bounds(int64_t l_far) {
  const DramTiming timing;
  const int64_t t_ch   = t_ch_cycles(timing, 256, 8);
  const int64_t t_slot = slot_bound(true);
  const int64_t d_w    = ceil_div(32 * M + Q_F + E, F_W) * (l_far + 8);
  const int64_t d_r    = ceil_div(Q_F + 1, F_R) * (l_far + 2);
  const int64_t t_own  = t_ch + d_w + 12;
  const int64_t t_fr   = d_w + t_ch + d_r;
  const int64_t t_rel  = 4 + 2 * t_own + t_fr + t_ch;
  const int64_t t_adm  = Q_PQ * t_slot + t_rel;
  const int64_t t_0    = t_adm + 4 + 2 * t_own + t_fr + 2 * t_ch + timing.t_rl + 12;
  const int64_t t_h    = t_adm + t_rel;
  const int64_t k_f    = 2 + 7 + 1 + 5 + 6;
  const int64_t t_old  = t_0 + 16 * t_h + t_own;
  const int64_t t_fill = t_old + 3 * t_slot + 2 * t_ch + timing.t_rl + k_f;
  const int64_t t_line = W_S * t_fill;
  const int64_t t_rel_line = t_rel + t_line;
  const int64_t t_adm_line = Q_PQ * t_slot + t_rel_line;
  const int64_t t_0_line   = t_adm_line + t_line + 4 + 2 * t_own + t_fr + 2 * t_ch +
                             timing.t_rl + 12;
  LineBounds bounds;
  bounds.read  = t_0_line + 2 * RB;
  bounds.write = t_adm_line + 4 + 2 * t_own + 32;
  return bounds;
}

// A write hit at the head of its port queue is looked up within T_SLOT once
// the slice has a wait node to give again. The owner of a fill is taken as
// released by the fill's WR, which comes within 64 cycles of its last R beat
// (section 5.7), and the lookup pipeline and the B return add the 4 and 32
// cycles of section 10.3.
constexpr int64_t FILL_WRITE = 64;
constexpr int64_t PIPELINE   = 4;
constexpr int64_t B_RETURN   = 32;

// =============================================================================
// Traffic
// =============================================================================

constexpr unsigned SLICE       = 0;
constexpr unsigned PROBE_PORT  = 3;
constexpr unsigned FLOOD_PORTS = 3;
constexpr unsigned BURSTS      = 32;
constexpr unsigned HELD        = 2;      // sectors 1 and 2 of each owner
constexpr unsigned SLOW        = 2500;   // far latency of the held fills
constexpr unsigned SAMPLE      = 200;

// Allocation on the hint alone and no prefetch, so every fill is the
// demand sector, and the channels stay powered up for the fill write bound
void quiet_settings(Env& env) {
  cache_ctrl(env, true, false, false);
  env.checker().check(env.apb_write(reg::PD_CTRL, PD_OFF), "PD_CTRL write refused");
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");
}

// Superblocks of slice 0, each in a line of its own and with the line of
// its next superblock kept free, so that no next-line fetch replaces a line
// that the test uses. With tags in SRAM a line is a set.
class Picker {
 public:
  explicit Picker(Env& env) : env_(env) {}

  void keep_line(uint32_t line) { lines_.insert(line); }

  bool fits(uint64_t sb) const {
    const Placement where = place(sb, env_.set_w());
    const uint32_t  line  = env_.line_of_set(where.set);
    const uint32_t  next  = env_.line_of_set(env_.next_line_set(sb));
    return where.slice == SLICE && !env_.reserved(where.set) && !lines_.count(line) &&
           !lines_.count(next) && next != line;
  }

  void take(uint64_t sb) {
    lines_.insert(env_.line_of_set(place(sb, env_.set_w()).set));
    lines_.insert(env_.line_of_set(env_.next_line_set(sb)));
  }

  uint64_t on_channel(unsigned channel, uint64_t& from) {
    for (;; ++from) {
      if (!fits(from) || place(from, env_.set_w()).channel != channel) continue;
      take(from);
      return from++;
    }
  }

 private:
  Env&               env_;
  std::set<uint32_t> lines_;
};

// One full-sector write hit at a time from the probe port, each recorded
class ProbeWrites {
 public:
  ProbeWrites(Env& env, uint64_t sb) : env_(env), sb_(sb) {}

  void start() { running_ = true; }
  void stop() { running_ = false; }
  bool idle() const { return !open_; }
  const std::vector<TxnPtr>& done() const { return done_; }

  void tick() {
    if (open_ && open_->done) {
      done_.push_back(open_);
      open_.reset();
    }
    if (open_ || !running_) return;
    open_ = full_write(env_, sector_addr(sb_, next_ % SECTORS_PER_SB), WRITE_ALLOC, 0,
                       uint8_t(next_ % 16));
    ++next_;
    env_.submit(PROBE_PORT, open_);
  }

 private:
  Env&                env_;
  uint64_t            sb_;
  bool                running_ = false;
  unsigned            next_    = 0;
  TxnPtr              open_;
  std::vector<TxnPtr> done_;
};

// Address handshake and last R beat of each held far read
class HeldFills {
 public:
  HeldFills(Env& env, const std::set<uint64_t>& sectors) : env_(env), sectors_(sectors) {
    saved_ = env_.far(SLICE).on_read;
    env_.far(SLICE).on_read = [this](uint64_t sector) {
      if (saved_) saved_(sector);
      if (sectors_.count(sector) && !asked_.count(sector)) asked_[sector] = env_.cycle();
    };
    env_.far(SLICE).read_latency = [this](uint64_t sector) {
      return sectors_.count(sector) ? SLOW : 0u;
    };
  }
  HeldFills(const HeldFills&) = delete;
  HeldFills& operator=(const HeldFills&) = delete;
  ~HeldFills() {
    env_.far(SLICE).on_read      = saved_;
    env_.far(SLICE).read_latency = nullptr;
  }

  void tick() {
    for (const auto& [sector, cycle] : asked_)
      if (!returned_.count(sector) && !env_.far(SLICE).read_open(sector))
        returned_[sector] = env_.cycle();
  }

  bool all_asked() const { return asked_.size() == sectors_.size(); }
  bool all_returned() const { return returned_.size() == sectors_.size(); }

  // cycle by which every held sector of a superblock has returned
  int64_t owner_done(uint64_t sb) const {
    int64_t last = -1;
    for (const auto& [sector, cycle] : returned_)
      if (superblock_of(sector) == sb) last = std::max(last, cycle);
    return last;
  }

 private:
  Env&                          env_;
  std::set<uint64_t>            sectors_;
  std::map<uint64_t, int64_t>   asked_;
  std::map<uint64_t, int64_t>   returned_;
  std::function<void(uint64_t)> saved_;
};

// SL_LOOKUP of the slice, sampled while the hooks keep running
struct LookupTrace {
  std::vector<std::pair<int64_t, uint32_t>> samples;

  void take(Env& env) {
    samples.emplace_back(env.cycle(), env.slice_counter(SLICE, reg::SL_LOOKUP));
  }

  // lookups counted from the first sample to the last one at or before a cycle
  uint32_t until(int64_t cycle) const {
    uint32_t last = samples.front().second;
    for (const auto& sample : samples)
      if (sample.first <= cycle) last = sample.second;
    return last - samples.front().second;
  }
};

// =============================================================================
// One round
// =============================================================================

// Figures of one round. The release is the last R beat of the held fills of
// the first owner to have all of them back.
struct Round {
  int64_t  release     = -1;
  int64_t  unloaded    = 0;
  int64_t  held        = -1;
  int64_t  head_wait   = 0;
  unsigned probe_after = 0;
  unsigned addressed   = 0;
  unsigned early       = 0;
  int64_t  waiting     = 0;
  uint32_t late        = 0;
  int64_t  flood_last  = 0;
  std::vector<TxnPtr> flood;
};

// Fills of HELD sectors of each owner are held at far memory, and the three
// flood ports send two-sector reads of those sectors, every one of which
// waits for its owner (section 5.1). Each port sends one burst per read it
// may have outstanding (section 3.5). The probe port writes to a resident
// superblock on the other channel of the slice throughout.
Round run_round(Env& env, const std::vector<uint64_t>& owners,
                const std::function<TxnPtr(unsigned port, unsigned index)>& flood_read,
                ProbeWrites& probe) {
  Round round;
  std::set<uint64_t> held;
  for (uint64_t sb : owners)
    for (unsigned sector = 1; sector <= HELD; ++sector) held.insert(sector_addr(sb, sector));
  HeldFills fills(env, held);
  env.on_cycle = [&] {
    fills.tick();
    probe.tick();
  };

  // unloaded probe latency
  const size_t first = probe.done().size();
  probe.start();
  env.run_until([&] { return probe.done().size() >= first + 8; }, 20000,
                "the unloaded probe writes");
  for (size_t index = first; index < probe.done().size(); ++index)
    round.unloaded = std::max(round.unloaded,
                              probe.done()[index]->done_cycle - probe.done()[index]->last_w_cycle);

  // owners: one demand fill of the held sectors each
  std::vector<TxnPtr> owned;
  for (size_t index = 0; index < owners.size(); ++index) {
    owned.push_back(make_read(sector_addr(owners[index], 1), 2 * HELD - 1, 5, BURST_INCR,
                              uint8_t(0x40 + index), NO_ALLOC));
    env.submit(0, owned.back());
  }
  env.run_until([&] { return fills.all_asked(); }, 5000, "the held fills at far memory");

  LookupTrace trace;
  trace.take(env);
  const size_t before = probe.done().size();
  for (unsigned port = 0; port < FLOOD_PORTS; ++port)
    for (unsigned index = 0; index < BURSTS; ++index) {
      round.flood.push_back(flood_read(port, index));
      env.submit(port, round.flood.back());
    }
  while (!fills.all_returned() && env.cycle() < trace.samples.front().first + 4 * SLOW) {
    env.step(SAMPLE);
    trace.take(env);
  }
  env.checker().check(fills.all_returned(), "the held fills did not return");

  round.release = INT64_MAX;
  for (uint64_t sb : owners) round.release = std::min(round.release, fills.owner_done(sb));
  wait_all(env, round.flood, 100000, "the flood reads");
  wait_all(env, owned, 10000, "the owners' reads");
  env.step(200);
  probe.stop();
  env.run_until([&] { return probe.idle(); }, 20000, "the last probe write");
  env.on_cycle = nullptr;

  // Probe writes from the flood on. Each is looked up once, so the lookups
  // of the slice before the release less the probe writes done by then are
  // the flood lookups, every one of which waits for an owner.
  unsigned probe_lookups = 0;
  for (size_t index = before; index < probe.done().size(); ++index) {
    const TxnPtr& write = probe.done()[index];
    if (write->done_cycle < round.release) {
      ++probe_lookups;
    } else if (write->last_w_cycle < round.release) {
      round.held      = std::max(round.held, write->done_cycle - write->last_w_cycle);
      round.head_wait = std::max(round.head_wait, write->done_cycle - round.release);
    } else {
      ++round.probe_after;
      round.head_wait = std::max(round.head_wait, write->done_cycle - write->last_w_cycle);
    }
  }
  round.waiting = int64_t(trace.until(round.release)) - probe_lookups;
  round.late    = trace.until(round.release) - trace.until(round.release - 1000);

  for (const TxnPtr& read : round.flood) {
    round.addressed += read->addr_cycle >= 0 && read->addr_cycle < round.release;
    round.early += read->done_cycle < round.release;
    round.flood_last = std::max(round.flood_last, read->done_cycle);
  }
  return round;
}

// The port-level signs of a full wait store (C25): the flood reads wait for
// their owners, the probe write is refused until the release, the slice
// makes no lookup in the last 1000 cycles before it, and W_S flood lookups
// came first
void check_reached(Env& env, const char* test, unsigned number, const Round& round) {
  std::printf("%s: round %u: probe write unloaded %lld cycles, held %lld cycles across the "
              "release, %u flood reads addressed and %u answered before the release, %lld "
              "flood lookups of slice %u before it and %u lookups in its last 1000 cycles\n",
              test, number, static_cast<long long>(round.unloaded),
              static_cast<long long>(round.held), round.addressed, round.early,
              static_cast<long long>(round.waiting), SLICE, round.late);
  env.checker().check(round.early == 0, "%s: round %u: %u flood reads were answered before "
                      "their owner was released", test, number, round.early);
  env.checker().check(round.held >= SLOW / 2 && round.late == 0, "%s: round %u: the slice was "
                      "not closed (probe write held %lld cycles, %u lookups in the last 1000 "
                      "cycles)", test, number, static_cast<long long>(round.held), round.late);
  env.checker().check(round.waiting >= W_S, "%s: round %u: %lld lookups waited on their owners "
                      "before the slice closed, the wait store holds %lld", test, number,
                      static_cast<long long>(round.waiting), static_cast<long long>(W_S));
}

// =============================================================================
// Slot bound with the wait store full
// =============================================================================

// Four owners on channel 0 of slice 0 hold their fills for SLOW cycles, and
// the 192 reads of the held sectors offered are more than the 128 wait nodes
// and the retry queue take, so the slice must stop taking new requests
// (C25). The probe port sends write hits to a superblock on channel 1, whose
// credits the flood does not use, one at a time, so each is alone at the
// head of its port queue. From the first owner release, replays, retries and
// the other ports' heads go first, and the probe's B must follow within
// T_SLOT and the allowance above. In a DRAM-tag build every line used stays
// in the tag cache and T_SLOT adds I_H.
int slot_wait_store_full(Env& env) {
  if (!begin(env)) return env.finish();
  quiet_settings(env);
  const char*   test   = "slot_wait_store_full";
  const int64_t t_slot = slot_bound(env.dram_tags());
  const int64_t bound  = t_slot + FILL_WRITE + PIPELINE + B_RETURN;
  constexpr unsigned OWNERS = 4, ROUNDS = 3;

  Picker   picker(env);
  uint64_t from = 0x31000;
  const uint64_t target = picker.on_channel(2 * SLICE + 1, from);
  std::vector<std::vector<uint64_t>> owners(ROUNDS);
  for (auto& round : owners)
    for (unsigned index = 0; index < OWNERS; ++index)
      round.push_back(picker.on_channel(2 * SLICE, from));

  // the probe's superblock wholly present, each owner with sector 0
  perform(env, PROBE_PORT, make_write(target * SUPERBLOCK_BYTES, 63, 5, BURST_INCR, 1,
                                      WRITE_ALLOC, env.random()));
  for (const auto& round : owners)
    for (uint64_t sb : round) perform(env, 0, full_write(env, sector_addr(sb, 0), WRITE_ALLOC));
  settle(env);

  ProbeWrites probe(env, target);
  int64_t longest = 0;
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const std::vector<uint64_t>& round_owners = owners[number];
    bool lines_held = true;
    for (uint64_t sb : round_owners)
      lines_held = lines_held && env.line_holds(SLICE, place(sb, env.set_w()).set);
    lines_held = lines_held && env.line_holds(SLICE, place(target, env.set_w()).set);
    const uint32_t line_misses = env.slice_counter(SLICE, reg::SL_LINE_MISS);

    const Round round = run_round(
        env, round_owners,
        [&](unsigned port, unsigned index) {
          const uint64_t sb = round_owners[(port + index) % round_owners.size()];
          return make_read(sector_addr(sb, 1), 2 * HELD - 1, 5, BURST_INCR,
                           uint8_t((index + port) % 8), NO_ALLOC);
        },
        probe);
    settle(env);
    const uint32_t fills = env.slice_counter(SLICE, reg::SL_LINE_MISS) - line_misses;

    check_reached(env, test, number, round);
    std::printf("%s: round %u: head wait %lld cycles from the release, %u probe writes after "
                "it, last flood read %lld cycles after it, %u line fills\n",
                test, number, static_cast<long long>(round.head_wait), round.probe_after,
                static_cast<long long>(round.flood_last - round.release), fills);
    env.checker().check(lines_held && fills == 0, "%s: round %u: a line of the test was not "
                        "in the tag cache (%u line fills)", test, number, fills);
    env.checker().check(round.head_wait <= bound, "%s: round %u: the probe head waited %lld "
                        "cycles after the release, T_SLOT %lld allows %lld", test, number,
                        static_cast<long long>(round.head_wait), static_cast<long long>(t_slot),
                        static_cast<long long>(bound));
    longest = std::max(longest, round.head_wait);
  }

  std::printf("%s: longest head wait %lld cycles against T_SLOT %lld plus %lld (%.3f of the "
              "bound), measured by make test\n", test, static_cast<long long>(longest),
              static_cast<long long>(t_slot), static_cast<long long>(bound - t_slot),
              double(longest) / double(bound));
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Line waits with the wait store full
// =============================================================================

// The owner X of one set of a tag-cache line holds its fills, and the flood
// reads resident superblocks of the other 15 sets of that line. The first
// takes a line entry, which waits for X (section 5.9 step 1), and every
// later lookup of the line joins its list until the wait nodes run out and
// the slice closes. After the release the line is filled once per set, each
// pass performing its own set and putting the others back with their nodes,
// so put-backs meet a full wait store. Every request must complete with its
// data and within the bound of section 10.6.
int slot_line_wait_store_full(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  quiet_settings(env);
  const char* test = "slot_line_wait_store_full";
  constexpr uint32_t LINES[] = {0x35, 0x4A};
  constexpr unsigned ROUNDS  = 2;

  Picker picker(env);
  std::vector<uint64_t> owners;
  std::vector<std::vector<uint64_t>> sharers(ROUNDS);
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const uint32_t line = LINES[number];
    for (uint32_t line_tag = 0; line_tag < (1u << (geometry.set_w - geometry.line_w)); ++line_tag)
      env.checker().check(!geometry.reserved(geometry.set_of(line, line_tag)),
                          "line 0x%x holds reserved set 0x%x", line,
                          geometry.set_of(line, line_tag));
    picker.keep_line(line);
  }
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const uint32_t line = LINES[number];
    for (uint32_t line_tag = 0; line_tag < (1u << (geometry.set_w - geometry.line_w));
         ++line_tag) {
      // a superblock whose next one lands in none of the test's lines
      uint64_t sb = 0;
      for (uint32_t tag = 0x700;; ++tag) {
        sb = env.superblock_at(SLICE, geometry.set_of(line, line_tag), tag);
        const uint32_t next = geometry.line_of(env.next_line_set(sb));
        if (next != LINES[0] && next != LINES[1]) break;
      }
      picker.keep_line(geometry.line_of(env.next_line_set(sb)));
      if (line_tag == 0) owners.push_back(sb);
      else sharers[number].push_back(sb);
    }
  }
  uint64_t from = 0x52000;
  const uint64_t target = picker.on_channel(2 * SLICE + 1, from);

  // sharers with sectors 0 and 1 present, then each owner with sector 0, so
  // its line holds the owner's set, dirty
  perform(env, PROBE_PORT, make_write(target * SUPERBLOCK_BYTES, 63, 5, BURST_INCR, 1,
                                      WRITE_ALLOC, env.random()));
  for (unsigned number = 0; number < ROUNDS; ++number) {
    for (size_t index = 0; index < sharers[number].size(); ++index)
      perform(env, index % 3, make_read(sector_addr(sharers[number][index], 0), 3, 5, BURST_INCR,
                                        uint8_t(index % 8), READ_ALLOC));
    perform(env, 0, full_write(env, sector_addr(owners[number], 0), WRITE_ALLOC));
  }
  settle(env);

  int64_t l_far = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    l_far = std::max<int64_t>(l_far, env.far(port).settings().latency_max);
  const LineBounds bounds = line_bounds(std::max<int64_t>(l_far, SLOW) + 2 * 64);

  ProbeWrites probe(env, target);
  int64_t longest_read = 0, longest_write = 0;
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const uint32_t line = LINES[number];
    const std::vector<uint64_t>& round_sharers = sharers[number];
    const bool owner_line = env.line_holds(SLICE, place(owners[number], env.set_w()).set);
    const LineCounters counters = line_counters(env);
    BlockWatch watch(env, geometry);
    const int64_t start = env.cycle();

    const Round round = run_round(
        env, {owners[number]},
        [&](unsigned port, unsigned index) {
          const uint64_t sb = round_sharers[(port * BURSTS + index) % round_sharers.size()];
          return make_read(sector_addr(sb, 0), 3, 5, BURST_INCR, uint8_t((index + port) % 8),
                           NO_ALLOC);
        },
        probe);
    settle(env);
    const LineCounters delta = line_counters(env) - counters;

    // block reads of the line's sets, and the most that one read lived through
    std::vector<int64_t> fills;
    for (const BlockWatch::Command& command : watch.commands())
      if (!command.request && !command.write && command.slice == SLICE &&
          geometry.line_of(command.set) == line && command.cycle >= start)
        fills.push_back(command.cycle);
    unsigned most = 0;
    for (const TxnPtr& read : round.flood) {
      unsigned seen = 0;
      for (int64_t cycle : fills) seen += cycle > read->addr_cycle && cycle < read->done_cycle;
      most = std::max(most, seen);
      longest_read = std::max(longest_read, read->done_cycle - read->addr_cycle);
    }
    for (const TxnPtr& write : probe.done())
      if (write->done_cycle >= start)
        longest_write = std::max(longest_write, write->done_cycle - write->last_w_cycle);

    check_reached(env, test, number, round);
    std::printf("%s: round %u: line 0x%x, %zu block reads of its sets, at most %u during one "
                "read, SL_LINE_MISS %u, probe head wait %lld cycles from the release, last "
                "flood read %lld cycles after it\n",
                test, number, line, fills.size(), most, delta.miss[SLICE],
                static_cast<long long>(round.head_wait),
                static_cast<long long>(round.flood_last - round.release));
    env.checker().check(owner_line, "%s: round %u: line 0x%x did not hold the owner's set",
                        test, number, line);
    env.checker().check(fills.size() >= round_sharers.size(), "%s: round %u: %zu block reads "
                        "of line 0x%x for %zu sets waiting on it", test, number, fills.size(),
                        line, round_sharers.size());
  }

  env.checker().check(longest_read <= bounds.read, "%s: a flood read took %lld cycles, the "
                      "bound of section 10.6 is %lld", test, static_cast<long long>(longest_read),
                      static_cast<long long>(bounds.read));
  env.checker().check(longest_write <= bounds.write, "%s: a probe write took %lld cycles from "
                      "its last W beat, the bound of section 10.6 is %lld", test,
                      static_cast<long long>(longest_write), static_cast<long long>(bounds.write));
  std::printf("%s: longest flood read %lld cycles and probe write %lld cycles, against %lld and "
              "%lld of section 10.6, measured by make test\n", test,
              static_cast<long long>(longest_read), static_cast<long long>(longest_write),
              static_cast<long long>(bounds.read), static_cast<long long>(bounds.write));
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& slot_tests() {
  static const std::vector<TestEntry> list = {
      {"slot_wait_store_full", slot_wait_store_full},
      {"slot_line_wait_store_full", slot_line_wait_store_full},
  };
  return list;
}

}  // namespace bdz
