// =============================================================================
// tests_slot.cpp : slot bound and admission behind one port-queue head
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

// admission places of each channel queue and of the far request queue
constexpr int64_t PLACES = 16;

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

// T_SLOT of section 10.2, with the read slots and installs I_H of section
// 10.6 in a DRAM-tag build
int64_t slot_bound(bool dram_tags) {
  const int64_t lookups  = 2 * (W_S + R_Q + 4) + 3 * R_Q + M + 19;
  const int64_t installs = dram_tags ? 2 * (2 * W_S + R_Q + 8 + L_E) : 0;
  return ceil_div(8 * (lookups + installs), 7);
}

// Terms of the joint bound (section 10.4) for one T_SLOT and the default
// registers
struct JointTerms {
  int64_t t_ch  = 0;
  int64_t t_own = 0;
  int64_t t_fr  = 0;
  int64_t t_rel = 0;
  int64_t t_adm = 0;
};

JointTerms joint_terms(int64_t l_far, int64_t t_slot) {
  const DramTiming timing;
  const int64_t d_w = ceil_div(32 * M + Q_F + E, F_W) * (l_far + 8);
  const int64_t d_r = ceil_div(Q_F + 1, F_R) * (l_far + 2);
  JointTerms terms;
  terms.t_ch  = t_ch_cycles(timing, 256, 8);
  terms.t_own = terms.t_ch + d_w + 12;
  terms.t_fr  = d_w + terms.t_ch + d_r;
  terms.t_rel = 4 + 2 * terms.t_own + terms.t_fr + terms.t_ch;
  terms.t_adm = Q_PQ * t_slot + terms.t_rel;
  return terms;
}

// Completion bounds of a DRAM-tag build (section 10.6) for the default
// registers: T_ADM^, a read burst with no write ahead and K + n within one
// return buffer, and a write burst with no write ahead from its last W beat
struct LineBounds {
  int64_t admit = 0;
  int64_t read  = 0;
  int64_t write = 0;
};

LineBounds line_bounds(int64_t l_far) {
  const DramTiming timing;
  const int64_t    t_slot = slot_bound(true);
  const JointTerms joint  = joint_terms(l_far, t_slot);
  const int64_t t_0    = joint.t_adm + 4 + 2 * joint.t_own + joint.t_fr + 2 * joint.t_ch +
                         timing.t_rl + 12;
  const int64_t t_h    = joint.t_adm + joint.t_rel;
  const int64_t k_f    = 2 + 7 + 1 + 5 + 6;
  const int64_t t_old  = t_0 + 16 * t_h + joint.t_own;
  const int64_t t_fill = t_old + 3 * t_slot + 2 * joint.t_ch + timing.t_rl + k_f;
  const int64_t t_line = W_S * t_fill;
  const int64_t t_rel_line = joint.t_rel + t_line;
  const int64_t t_adm_line = Q_PQ * t_slot + t_rel_line;
  const int64_t t_0_line   = t_adm_line + t_line + 4 + 2 * joint.t_own + joint.t_fr +
                             2 * joint.t_ch + timing.t_rl + 12;
  LineBounds bounds;
  bounds.admit = t_adm_line;
  bounds.read  = t_0_line + 2 * RB;
  bounds.write = t_adm_line + 4 + 2 * joint.t_own + 32;
  return bounds;
}

// A write hit at the head of its port queue is looked up within T_SLOT once
// a waiter's final lookup has given back a queue place. The owner of a fill
// is taken as released by the fill's WR, which comes within 64 cycles of its
// last R beat (section 5.7), and the lookup pipeline and the B return add the
// 4 and 32 cycles of section 10.3.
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

// L_far of the held fills or of the far model, whichever is longer, with
// 128 cycles of R queueing as in the testbench's own bounds
int64_t far_latency(Env& env) {
  int64_t latency = SLOW;
  for (unsigned port = 0; port < FAR_PORTS; ++port)
    latency = std::max<int64_t>(latency, env.far(port).settings().latency_max);
  return latency + 2 * 64;
}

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

// SL_LOOKUP of the slice, read back to back on the register port while the
// hooks keep running
class LookupSampler {
 public:
  explicit LookupSampler(Env& env) : env_(env) {}

  void start() { running_ = true; }

  void stop() {
    running_ = false;
    env_.run_until([&] { return !env_.apb_busy(); }, 64, "the last SL_LOOKUP read");
  }

  void tick() {
    if (env_.apb_busy()) return;
    if (asked_) samples_.emplace_back(env_.cycle(), env_.apb_result());
    asked_ = running_;
    if (running_) env_.apb_start(false, reg::SLICE_BASE + 0x40 * SLICE + reg::SL_LOOKUP, 0);
  }

  // lookups from the first sample to the last one at or before a cycle
  uint32_t until(int64_t cycle) const {
    uint32_t last = samples_.front().second;
    for (const auto& sample : samples_)
      if (sample.first <= cycle) last = sample.second;
    return last - samples_.front().second;
  }

  // first sample whose count equals that of a later cycle
  int64_t steady_from(int64_t cycle) const {
    const uint32_t count = until(cycle);
    for (const auto& sample : samples_)
      if (sample.second - samples_.front().second == count) return sample.first;
    return cycle;
  }

  bool empty() const { return samples_.empty(); }
  int64_t first() const { return samples_.front().first; }

 private:
  Env&                                      env_;
  bool                                      running_ = false;
  bool                                      asked_   = false;
  std::vector<std::pair<int64_t, uint32_t>> samples_;
};

// Requests entering the channel queues of the slice: the column reads of the
// flood's sectors, in any way, and the writes of the probe's superblock
class RequestWatch {
 public:
  RequestWatch(Env& env, const std::set<uint64_t>& flood_sectors, uint64_t probe_sb) : env_(env) {
    for (uint64_t sector : flood_sectors) {
      const Placement where = place(superblock_of(sector), env_.set_w());
      for (unsigned way = 0; way < 4; ++way)
        flood_keys_.insert(key(where.channel, where.bank(way), where.row(way),
                               sector_index_of(sector)));
    }
    const Placement target = place(probe_sb, env_.set_w());
    for (unsigned way = 0; way < 4; ++way)
      probe_keys_.insert(key(target.channel, target.bank(way), target.row(way), 0));
    if (!ChannelProbe::active) return;
    saved_ = ChannelProbe::active->on_request;
    ChannelProbe::active->on_request = [this](unsigned channel, bool write, unsigned bank,
                                              unsigned row, unsigned col) {
      if (saved_) saved_(channel, write, bank, row, col);
      if (!write && flood_keys_.count(key(channel, bank, row, col)))
        flood_reads_.push_back(env_.cycle());
      if (write && probe_keys_.count(key(channel, bank, row, 0)))
        probe_writes_.push_back(env_.cycle());
    };
  }
  RequestWatch(const RequestWatch&) = delete;
  RequestWatch& operator=(const RequestWatch&) = delete;
  ~RequestWatch() {
    if (ChannelProbe::active) ChannelProbe::active->on_request = saved_;
  }

  bool attached() const { return ChannelProbe::active != nullptr; }

  unsigned probe_writes(int64_t after, int64_t until) const {
    return unsigned(std::count_if(probe_writes_.begin(), probe_writes_.end(),
                                  [&](int64_t cycle) { return cycle > after && cycle <= until; }));
  }

  // first request at or after a cycle, -1 if none
  int64_t first_flood_read(int64_t from) const { return first_of(flood_reads_, from); }
  int64_t first_probe_write(int64_t from) const { return first_of(probe_writes_, from); }

 private:
  static uint64_t key(unsigned channel, unsigned bank, unsigned row, unsigned col) {
    return (uint64_t(channel) << 48) | (uint64_t(bank) << 40) | (uint64_t(row) << 8) | col;
  }
  static int64_t first_of(const std::vector<int64_t>& cycles, int64_t from) {
    for (int64_t cycle : cycles)
      if (cycle >= from) return cycle;
    return -1;
  }

  Env&                 env_;
  std::set<uint64_t>   flood_keys_;
  std::set<uint64_t>   probe_keys_;
  std::vector<int64_t> flood_reads_;
  std::vector<int64_t> probe_writes_;
  std::function<void(unsigned, bool, unsigned, unsigned, unsigned)> saved_;
};

// =============================================================================
// One round
// =============================================================================

// Figures of one round. The release is the last R beat of the held fills of
// the first owner to have all of them back. The slice is closed from the
// first SL_LOOKUP sample that shows its count at the release.
struct Round {
  int64_t  release     = -1;
  int64_t  unloaded    = 0;
  int64_t  held        = -1;
  int64_t  head_wait   = 0;
  unsigned probe_after = 0;
  unsigned addressed   = 0;
  unsigned early       = 0;
  int64_t  waiting     = 0;
  int64_t  flood_start = 0;
  int64_t  closed      = 0;
  int64_t  first_read  = -1;
  int64_t  first_probe = -1;
  bool     watched     = false;
  int64_t  flood_last  = 0;
  std::vector<TxnPtr> flood;
};

// Fills of HELD sectors of each owner are held at far memory, and the three
// flood ports send two-sector reads, every one of which waits (section 5.1
// or 5.9). Each port sends one burst per read it may have outstanding
// (section 3.5). The probe port writes to a resident superblock on the other
// channel of the slice throughout, but is idle when the flood starts, so
// that each of its lookups from then on is seen as a write request.
Round run_round(Env& env, const std::vector<uint64_t>& owners,
                const std::set<uint64_t>& flood_sectors,
                const std::function<TxnPtr(unsigned port, unsigned index)>& flood_read,
                ProbeWrites& probe, uint64_t probe_sb) {
  Round round;
  std::set<uint64_t> held;
  for (uint64_t sb : owners)
    for (unsigned sector = 1; sector <= HELD; ++sector) held.insert(sector_addr(sb, sector));
  HeldFills     fills(env, held);
  LookupSampler lookups(env);
  env.on_cycle = [&] {
    fills.tick();
    probe.tick();
    lookups.tick();
  };

  // unloaded probe latency
  const size_t first = probe.done().size();
  probe.start();
  env.run_until([&] { return probe.done().size() >= first + 8; }, 20000,
                "the unloaded probe writes");
  for (size_t index = first; index < probe.done().size(); ++index)
    round.unloaded = std::max(round.unloaded,
                              probe.done()[index]->done_cycle - probe.done()[index]->last_w_cycle);
  probe.stop();

  // owners: one demand fill of the held sectors each
  std::vector<TxnPtr> owned;
  for (size_t index = 0; index < owners.size(); ++index) {
    owned.push_back(make_read(sector_addr(owners[index], 1), 2 * HELD - 1, 5, BURST_INCR,
                              uint8_t(0x40 + index), NO_ALLOC));
    env.submit(0, owned.back());
  }
  env.run_until([&] { return fills.all_asked() && probe.idle(); }, 5000,
                "the held fills at far memory");
  env.step(B_RETURN);

  RequestWatch requests(env, flood_sectors, probe_sb);
  round.watched = requests.attached();
  lookups.start();
  env.run_until([&] { return !lookups.empty(); }, 64, "the first SL_LOOKUP sample");
  round.flood_start = env.cycle();
  const size_t before = probe.done().size();
  for (unsigned port = 0; port < FLOOD_PORTS; ++port)
    for (unsigned index = 0; index < BURSTS; ++index) {
      round.flood.push_back(flood_read(port, index));
      env.submit(port, round.flood.back());
    }
  probe.start();
  env.run_until([&] { return fills.all_returned(); }, 4 * SLOW, "the held fills");
  lookups.stop();

  round.release = INT64_MAX;
  for (uint64_t sb : owners) round.release = std::min(round.release, fills.owner_done(sb));
  wait_all(env, round.flood, 100000, "the flood reads");
  wait_all(env, owned, 10000, "the owners' reads");
  env.step(200);
  probe.stop();
  env.run_until([&] { return probe.idle(); }, 20000, "the last probe write");
  env.on_cycle = nullptr;

  // Every lookup of the probe shows as one write request, and every other
  // lookup of the slice before the release is one of the flood, which waits
  round.waiting = int64_t(lookups.until(round.release)) -
                  requests.probe_writes(lookups.first(), round.release);
  round.closed      = lookups.steady_from(round.release);
  round.first_read  = requests.first_flood_read(round.release);
  round.first_probe = requests.first_probe_write(round.release);

  for (size_t index = before; index < probe.done().size(); ++index) {
    const TxnPtr& write = probe.done()[index];
    if (write->done_cycle < round.release) continue;
    if (write->last_w_cycle < round.release) {
      round.held      = std::max(round.held, write->done_cycle - write->last_w_cycle);
      round.head_wait = std::max(round.head_wait, write->done_cycle - round.release);
    } else {
      ++round.probe_after;
      round.head_wait = std::max(round.head_wait, write->done_cycle - write->last_w_cycle);
    }
  }

  for (const TxnPtr& read : round.flood) {
    round.addressed += read->addr_cycle >= 0 && read->addr_cycle < round.release;
    round.early += read->done_cycle < round.release;
    round.flood_last = std::max(round.flood_last, read->done_cycle);
  }
  return round;
}

// Admission of the slice during one round (section 10.1). The flood reads
// wait for their owners and hold their places, so the slice closes with
// exactly the waiting lookups that the free places allow, and admits nothing
// more, the probe write included, until a waiter's final lookup after the
// release gives a place back. The probe write held across the release waits
// for admission within T_ADM, and its superblock has no owner, so its B
// follows the lookup within the pipeline and the B return.
void check_admission(Env& env, const char* test, unsigned number, const Round& round,
                     int64_t expected, int64_t t_adm) {
  std::printf("%s: round %u: probe write unloaded %lld cycles, held %lld cycles across the "
              "release, %u flood reads addressed and %u answered before the release, %lld "
              "flood lookups of slice %u before it, closed %lld cycles after the flood started "
              "and %lld before the release, first flood read request %lld and probe write "
              "request %lld cycles after the release\n",
              test, number, static_cast<long long>(round.unloaded),
              static_cast<long long>(round.held), round.addressed, round.early,
              static_cast<long long>(round.waiting), SLICE,
              static_cast<long long>(round.closed - round.flood_start),
              static_cast<long long>(round.release - round.closed),
              static_cast<long long>(round.first_read - round.release),
              static_cast<long long>(round.first_probe - round.release));
  if (!env.checker().check(round.watched, "%s: no channel probe, so the flood's reads and the "
                           "probe's writes are not seen", test))
    return;
  env.checker().check(round.early == 0, "%s: round %u: %u flood reads were answered before "
                      "their owner was released", test, number, round.early);
  env.checker().check(round.waiting <= PLACES, "%s: round %u: %lld lookups waited before the "
                      "release, the queue places allow %lld", test, number,
                      static_cast<long long>(round.waiting), static_cast<long long>(PLACES));
  env.checker().check(round.waiting == expected, "%s: round %u: %lld lookups waited before the "
                      "release, the free places of this traffic give %lld", test, number,
                      static_cast<long long>(round.waiting), static_cast<long long>(expected));
  env.checker().check(round.release - round.closed >= SLOW / 2, "%s: round %u: the slice took a "
                      "lookup %lld cycles before the release", test, number,
                      static_cast<long long>(round.release - round.closed));
  env.checker().check(round.held >= SLOW / 2, "%s: round %u: no probe write waited across the "
                      "release (held %lld cycles)", test, number,
                      static_cast<long long>(round.held));
  env.checker().check(round.first_read >= 0 && round.first_probe > round.first_read,
                      "%s: round %u: the probe write request came %lld cycles after the release, "
                      "before the first waiter's column read (%lld)", test, number,
                      static_cast<long long>(round.first_probe - round.release),
                      static_cast<long long>(round.first_read - round.release));
  env.checker().check(round.held <= t_adm + PIPELINE + B_RETURN, "%s: round %u: the probe write "
                      "took %lld cycles from its last W beat, T_ADM %lld allows %lld", test,
                      number, static_cast<long long>(round.held), static_cast<long long>(t_adm),
                      static_cast<long long>(t_adm + PIPELINE + B_RETURN));
}

// =============================================================================
// Slot bound behind waiting lookups
// =============================================================================

// Four owners on channel 0 of slice 0 hold their fills for SLOW cycles, and
// 192 reads of the held sectors are offered, each of which waits for its
// owner. The probe port sends write hits to a superblock on channel 1, one
// at a time, so each is alone at the head of its port queue. From the first
// owner release, replays, retries and the other ports' heads go first, and
// the probe's B must follow within T_SLOT and the allowance above. In a
// DRAM-tag build every line used stays in the tag cache and T_SLOT adds I_H.
//
// Every flood read holds a place of the far request queue and one of
// channel 0 until its replay. When the flood starts no other request holds
// either kind: the owners' lookups queued no channel command and their far
// reads have all left the far queue, and the probe is idle. A probe write
// admitted during the flood gives its places back at its own lookup. The
// slice therefore closes with all 16 places of both queues held by waiting
// flood reads, and the probe write then waits for a far place.
int slot_wait_store_full(Env& env) {
  if (!begin(env)) return env.finish();
  quiet_settings(env);
  const char*   test   = "slot_wait_store_full";
  const int64_t t_slot = slot_bound(env.dram_tags());
  const int64_t bound  = t_slot + FILL_WRITE + PIPELINE + B_RETURN;
  const int64_t l_far  = far_latency(env);
  const int64_t t_adm  = env.dram_tags() ? line_bounds(l_far).admit
                                         : joint_terms(l_far, t_slot).t_adm;
  constexpr unsigned OWNERS = 4, ROUNDS = 3;
  constexpr int64_t  WAITING = PLACES;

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
  int64_t longest = 0, longest_held = 0;
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const std::vector<uint64_t>& round_owners = owners[number];
    bool lines_held = true;
    for (uint64_t sb : round_owners)
      lines_held = lines_held && env.line_holds(SLICE, place(sb, env.set_w()).set);
    lines_held = lines_held && env.line_holds(SLICE, place(target, env.set_w()).set);
    const uint32_t line_misses = env.slice_counter(SLICE, reg::SL_LINE_MISS);

    std::set<uint64_t> flood_sectors;
    for (uint64_t sb : round_owners)
      for (unsigned sector = 1; sector <= HELD; ++sector)
        flood_sectors.insert(sector_addr(sb, sector));

    const Round round = run_round(
        env, round_owners, flood_sectors,
        [&](unsigned port, unsigned index) {
          const uint64_t sb = round_owners[(port + index) % round_owners.size()];
          return make_read(sector_addr(sb, 1), 2 * HELD - 1, 5, BURST_INCR,
                           uint8_t((index + port) % 8), NO_ALLOC);
        },
        probe, target);
    settle(env);
    const uint32_t fills = env.slice_counter(SLICE, reg::SL_LINE_MISS) - line_misses;

    check_admission(env, test, number, round, WAITING, t_adm);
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
    longest      = std::max(longest, round.head_wait);
    longest_held = std::max(longest_held, round.held);
  }

  std::printf("%s: longest head wait %lld cycles against T_SLOT %lld plus %lld (%.3f of the "
              "bound), probe write held up to %lld cycles against T_ADM %lld, measured by make "
              "test\n", test, static_cast<long long>(longest), static_cast<long long>(t_slot),
              static_cast<long long>(bound - t_slot), double(longest) / double(bound),
              static_cast<long long>(longest_held), static_cast<long long>(t_adm));
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Line waits behind a closed slice
// =============================================================================

// The owner X of one set of a tag-cache line holds its fills, and the flood
// reads resident superblocks of the other 15 sets of that line. The first
// takes a line entry, which waits for X (section 5.9 step 1), and every
// later lookup of the line joins its list until the slice closes. After the
// release the line is filled once per set, each pass performing its own set
// and putting the others back with their nodes while the slice stays closed.
// Every request must complete with its data and within the bound of section
// 10.6.
//
// Every flood read holds a far request queue place and a place of its own
// channel, 0 or 1, until it is performed. The owner's far reads have left
// the far queue and the probe is idle when the flood starts, and a probe
// write gives its places back at its own lookup, so however the flood
// splits between the two channels, the 16 far places run out first or
// together, and the slice closes with 16 flood lookups waiting.
int slot_line_wait_store_full(Env& env) {
  Geometry geometry;
  if (!dt_begin(env, geometry)) return env.finish();
  quiet_settings(env);
  const char* test = "slot_line_wait_store_full";
  constexpr uint32_t LINES[] = {0x35, 0x4A};
  constexpr unsigned ROUNDS  = 2;
  constexpr int64_t  WAITING = PLACES;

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

  const LineBounds bounds = line_bounds(far_latency(env));

  ProbeWrites probe(env, target);
  int64_t longest_read = 0, longest_write = 0;
  for (unsigned number = 0; number < ROUNDS; ++number) {
    const uint32_t line = LINES[number];
    const std::vector<uint64_t>& round_sharers = sharers[number];
    const bool owner_line = env.line_holds(SLICE, place(owners[number], env.set_w()).set);
    const LineCounters counters = line_counters(env);
    BlockWatch watch(env, geometry);
    const int64_t start = env.cycle();

    std::set<uint64_t> flood_sectors;
    for (uint64_t sb : round_sharers)
      for (unsigned sector = 0; sector < 2; ++sector) flood_sectors.insert(sector_addr(sb, sector));

    const Round round = run_round(
        env, {owners[number]}, flood_sectors,
        [&](unsigned port, unsigned index) {
          const uint64_t sb = round_sharers[(port * BURSTS + index) % round_sharers.size()];
          return make_read(sector_addr(sb, 0), 3, 5, BURST_INCR, uint8_t((index + port) % 8),
                           NO_ALLOC);
        },
        probe, target);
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

    check_admission(env, test, number, round, WAITING, bounds.admit);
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
              "%lld of section 10.6 (T_ADM^ %lld), measured by make test\n", test,
              static_cast<long long>(longest_read), static_cast<long long>(longest_write),
              static_cast<long long>(bounds.read), static_cast<long long>(bounds.write),
              static_cast<long long>(bounds.admit));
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
