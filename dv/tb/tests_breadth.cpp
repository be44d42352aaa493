// =============================================================================
// tests_breadth.cpp : feature mix, prefetch, refresh and review-case tests
// =============================================================================

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb/directed.h"
#include "tb/tag_probe.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Helpers
// =============================================================================

// The environment prints only its first 40 failures, so a failure of this
// file's own checks past that is printed here as well
bool expect_true(Env& env, bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));

bool expect_true(Env& env, bool ok, const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (env.checker().check(ok, "%s", text)) return true;
  if (env.checker().failed() > 40)
    std::printf("[%8lld] FAIL %s\n", static_cast<long long>(env.cycle()), text);
  return false;
}

uint32_t slice_sum(Env& env, uint16_t offset) {
  return env.slice_counter(0, offset) + env.slice_counter(1, offset);
}

void expect_counter(Env& env, uint16_t addr, uint32_t expected, const char* name) {
  const uint32_t value = env.apb_read(addr);
  expect_true(env, value == expected, "%s reads %u, expected %u", name, value, expected);
}

bool every_resp(const AxiTxn& txn, uint8_t resp) {
  if (txn.rresp.empty()) return false;
  for (uint8_t value : txn.rresp)
    if (value != resp) return false;
  return true;
}

// Way of a resident superblock, found by the sector data in DRAM
int way_holding(Env& env, uint64_t addr) {
  const Placement where = place(superblock_of(addr), env.set_w());
  const Sector expected = env.ref().latest(sector_base(addr));
  for (unsigned way = 0; way < 4; ++way) {
    if (!env.dram(where.channel).written(where.bank(way), where.row(way), sector_index_of(addr)))
      continue;
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
    env.dram(where.channel)
        .peek(where.bank(way), where.row(way), sector_index_of(addr), 0, data, check);
    bool same = true;
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      uint64_t model = 0;
      for (unsigned byte = 0; byte < 8; ++byte)
        model |= uint64_t(expected[8 * word + byte]) << (8 * byte);
      same = same && data[word] == model;
    }
    if (same) return int(way);
  }
  return -1;
}

// A burst of a pool superblock that runs into the next one would reach the
// other slice
bool within_superblock(const AxiTxn& txn) {
  const uint64_t sb = superblock_of(txn.addr);
  for (unsigned beat = 0; beat < txn.beats(); ++beat)
    if (superblock_of(beat_address(txn, beat)) != sb) return false;
  return true;
}

struct LogEntry {
  bool     valid    = false;
  bool     overflow = false;
  unsigned kind     = 0;
  unsigned unit     = 0;
  unsigned way      = 0;
  uint32_t set      = 0;
  uint64_t addr     = 0;
};

LogEntry read_log(Env& env) {
  LogEntry entry;
  const uint32_t info = env.apb_read(reg::ERR_LOG_INFO);
  entry.valid    = info & 1;
  entry.overflow = (info >> 1) & 1;
  entry.kind     = (info >> 4) & 7;
  entry.unit     = (info >> 8) & 3;
  entry.way      = (info >> 12) & 3;
  entry.set      = env.apb_read(reg::ERR_LOG_SET) & 0xFFFF;
  entry.addr     = env.apb_read(reg::ERR_LOG_ADDR_LO) |
               (uint64_t(env.apb_read(reg::ERR_LOG_ADDR_HI) & 0xFFF) << 32);
  return entry;
}

void clear_log(Env& env) { env.apb_write(reg::ERR_LOG_INFO, 1); }

bool wait_way_power(Env& env, unsigned target, int64_t limit) {
  const int64_t start = env.cycle();
  uint32_t status = 0;
  do {
    status = env.apb_read(reg::WAY_PWR_STATUS);
  } while ((status & reg::WAY_PWR_BUSY) && env.cycle() - start < limit);
  return expect_true(env, !(status & reg::WAY_PWR_BUSY) && (status & 7) == target,
                             "WAY_PWR_STATUS 0x%x after the command for %u ways", status, target);
}

// =============================================================================
// Random feature mix
// =============================================================================

// Error events seen at the far ports, in order
struct FarEvent {
  int64_t  cycle;
  unsigned kind;
  unsigned unit;
  uint64_t addr;
};

class FeatureMix {
 public:
  explicit FeatureMix(Env& env) : env_(env) {}

  void run();

 private:
  void feed();
  void watch_far();
  void check_read(AxiTxn& txn);
  void quiesce(unsigned slice);
  void release();
  void range_maintenance();
  void whole_maintenance();
  void way_power();
  void mask_change();
  void far_errors();
  void tag_error(unsigned slice, bool two_bits);
  void near_error(unsigned slice, bool two_bits);
  int64_t clear_log_now();
  void check_log_after(int64_t cleared, const LogEntry& expected);
  uint64_t fresh(unsigned slice);
  uint64_t draw() { return env_.random()(); }

  Env&                  env_;
  TrafficProfile        profile_;
  std::vector<uint64_t> pools_[2];
  std::vector<uint64_t> both_;
  int                   only_slice_ = -1;
  bool                  feeding_    = true;
  std::vector<TxnPtr>   open_;

  std::map<uint64_t, bool> armed_reads_;
  std::vector<FarEvent>    events_;
  std::map<uint64_t, std::vector<int64_t>> failed_reads_;
  bool                     failure_in_flight_ = false;
  unsigned far_read_failures_  = 0;
  unsigned far_write_failures_ = 0;

  unsigned tag_ce_ = 0, tag_ue_ = 0, near_ce_ = 0, near_ue_ = 0;
  unsigned allowed_ways_  = 4;
  int64_t  ways_since_    = 0;
  uint64_t next_fresh_    = 0x30000;
};

// Partition 15 keeps all four ways, so the directed accesses can always allocate
constexpr uint8_t FULL_PART = 15;

void FeatureMix::feed() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  if (feeding_) {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      if (env_.host(port).queued() >= 2) continue;
      const bool write = chance(env_.random()) >= profile_.read_share;
      profile_.superblocks = only_slice_ < 0 ? both_ : pools_[only_slice_];
      TxnPtr txn = make_txn(env_.random(), profile_, write);
      if (!within_superblock(*txn)) continue;
      if (!write) {
        txn->may_fail = true;
        txn->on_done  = [this](AxiTxn& done) { check_read(done); };
      }
      if (env_.submit(port, txn)) open_.push_back(txn);
    }
  }

  // removed ways open no row once the shrink is done
  if (env_.cycle() - ways_since_ >= 2000) {
    const unsigned row_bits = env_.set_w() - 5;
    for (unsigned c = 0; c < CHANNELS; ++c) {
      const DramPins& pins = env_.dram_pins(c);
      if (pins.cmd != DRAM_ACT) continue;
      const unsigned way = (pins.row >> row_bits) & 3;
      expect_true(env_, way < allowed_ways_, "channel %u: ACT to row 0x%x of way %u with %u "
                           "ways", c, pins.row, way, allowed_ways_);
    }
  }
}

// A far read fails when it was armed or its far image is poisoned
void FeatureMix::watch_far() {
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env_.far(port).on_read = [this, port](uint64_t sector) {
      const bool armed = armed_reads_.erase(sector) > 0;
      if (!armed && !env_.image().poisoned(sector, 0) && !env_.image().poisoned(sector, 1))
        return;
      ++far_read_failures_;
      failed_reads_[sector].push_back(env_.cycle());
      events_.push_back({env_.cycle(), reg::ERR_FAR_READ, port, sector});
    };
    env_.far(port).on_response = [this, port](uint64_t addr, unsigned, uint8_t resp) {
      if (resp == RESP_OKAY) return;
      ++far_write_failures_;
      events_.push_back({env_.cycle(), reg::ERR_FAR_WRITE, port, addr});
    };
  }
}

// A read sector answered SLVERR must have met a failed far read of its own
// sector while the read was open
void FeatureMix::check_read(AxiTxn& txn) {
  for (unsigned beat = 0; beat < txn.beats(); ++beat) {
    if (txn.rresp[beat] == RESP_OKAY) continue;
    const uint64_t sector = sector_base(beat_address(txn, beat));
    bool explained = false;
    auto found = failed_reads_.find(sector);
    if (found != failed_reads_.end())
      for (int64_t cycle : found->second)
        explained = explained || (cycle >= txn.addr_cycle && cycle <= txn.done_cycle);
    expect_true(env_, explained, "host %u: read ID 0x%02x beat %u at 0x%llx answered %u with "
                         "no failed far read of its sector", txn.port, txn.id, beat,
                         static_cast<unsigned long long>(sector), txn.rresp[beat]);
  }
}

uint64_t FeatureMix::fresh(unsigned slice) {
  const uint64_t sb = in_slice(env_, slice, 1, next_fresh_)[0];
  next_fresh_ = sb + 1;
  return sb;
}

// Traffic moves to the other slice, and this slice's requests and far
// traffic finish
void FeatureMix::quiesce(unsigned slice) {
  only_slice_ = int(1 - slice);
  std::vector<TxnPtr> waiting;
  for (const TxnPtr& txn : open_)
    if (!txn->done) waiting.push_back(txn);
  open_ = waiting;
  wait_all(env_, waiting, 400000, "requests of the slice to finish");
  for (unsigned round = 0; round < 2; ++round) {
    env_.run_until([&] { return env_.far(slice).idle(); }, 100000, "far memory to go idle");
    env_.step(400);
  }
}

void FeatureMix::release() { only_slice_ = -1; }

// A failed far read is logged when its data returns, and its event is taken
// at the AR, so a failing read still open at the clear may be logged after it
int64_t FeatureMix::clear_log_now() {
  failure_in_flight_ = false;
  for (const FarEvent& event : events_)
    if (event.kind == reg::ERR_FAR_READ && env_.far(event.unit).read_open(event.addr))
      failure_in_flight_ = true;
  clear_log(env_);
  return env_.cycle();
}

void FeatureMix::check_log_after(int64_t cleared, const LogEntry& expected) {
  const LogEntry seen = read_log(env_);
  bool far_since = false;
  for (const FarEvent& event : events_) far_since = far_since || event.cycle >= cleared;
  const bool exact = seen.valid == expected.valid && seen.overflow == expected.overflow &&
                     seen.kind == expected.kind && seen.unit == expected.unit &&
                     seen.way == expected.way && seen.set == expected.set &&
                     seen.addr == expected.addr;
  if (far_since || (failure_in_flight_ && !exact)) {
    expect_true(env_, seen.valid && seen.overflow, "error log valid %d overflow %d after a "
                         "far error and an injected one", seen.valid, seen.overflow);
    return;
  }
  expect_true(env_, exact,
                       "error log valid %d overflow %d kind %u unit %u way %u set %u addr 0x%llx, "
                       "expected %d %d %u %u %u %u 0x%llx",
                       seen.valid, seen.overflow, seen.kind, seen.unit, seen.way, seen.set,
                       static_cast<unsigned long long>(seen.addr), expected.valid,
                       expected.overflow, expected.kind, expected.unit, expected.way, expected.set,
                       static_cast<unsigned long long>(expected.addr));
}

// Range clean or clean-invalidate of a random span of the pools under traffic
void FeatureMix::range_maintenance() {
  const std::vector<uint64_t>& pool = pools_[draw() % 2];
  uint64_t first = pool[draw() % pool.size()], last = pool[draw() % pool.size()];
  if (first > last) std::swap(first, last);
  const bool invalidate = draw() % 2;
  env_.maint_range(first, last);
  const int64_t issued = env_.maint_start(invalidate, true);
  if (issued < 0) return;
  env_.maint_wait(400000);
  env_.clean_covers(issued, [first, last](uint64_t sector) {
    const uint64_t sb = superblock_of(sector);
    return sb >= first && sb <= last;
  });
  env_.checker().note("range %s of superblocks 0x%llx to 0x%llx done",
                      invalidate ? "clean-invalidate" : "clean",
                      static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
}

void FeatureMix::whole_maintenance() {
  const bool invalidate = draw() % 2;
  const int64_t issued = env_.maint_start(invalidate, false);
  if (issued < 0) return;
  env_.maint_wait(400000);
  env_.clean_covers(issued, [](uint64_t) { return true; });
  env_.checker().note("whole-cache %s done", invalidate ? "clean-invalidate" : "clean");
}

// Shrink to two or one ways under traffic, then grow back to four
void FeatureMix::way_power() {
  const unsigned target = draw() % 2 ? 2 : 1;
  for (unsigned ways : {target, 4u}) {
    if (ways == 4) allowed_ways_ = 4;
    if (!expect_true(env_, env_.apb_write(reg::WAY_PWR_CMD, ways), "WAY_PWR_CMD %u refused",
                              ways))
      return;
    const int64_t start = env_.cycle();
    wait_way_power(env_, ways, 400000);
    env_.checker().note("way power to %u took %lld cycles", ways,
                        static_cast<long long>(env_.cycle() - start));
    allowed_ways_ = ways;
    ways_since_   = env_.cycle();
    env_.step(1500);
  }
}

// Random way masks for partitions 0 to 14, with empty masks among them
void FeatureMix::mask_change() {
  uint32_t low = 0, high = 0;
  for (unsigned part = 0; part < 8; ++part) low |= uint32_t(draw() % 16) << (4 * part);
  for (unsigned part = 0; part < 7; ++part) high |= uint32_t(draw() % 16) << (4 * part);
  high |= 0xFu << 28;
  env_.apb_write(reg::WAY_MASK0, low);
  env_.apb_write(reg::WAY_MASK1, high);
  env_.checker().note("way masks 0x%08x 0x%08x", low, high);
  env_.step(3000);
}

// Failing far reads and writes on random sectors of the pools
void FeatureMix::far_errors() {
  for (unsigned count = 0; count < 6; ++count) {
    const std::vector<uint64_t>& pool = pools_[draw() % 2];
    const uint64_t sector = sector_addr(pool[draw() % pool.size()], draw() % 32);
    const unsigned port = place(superblock_of(sector), env_.set_w()).slice;
    if (count % 3 == 2) {
      env_.far(port).fail_write(sector);
    } else {
      const bool poison = draw() % 2;
      armed_reads_[sector] = poison;
      env_.far(port).fail_read(sector, poison);
    }
  }
  env_.step(4000);
}

// Tag error in the entry of a fresh superblock on a quiet slice
void FeatureMix::tag_error(unsigned slice, bool two_bits) {
  quiesce(slice);
  const uint64_t sb = fresh(slice);
  const Placement where = place(sb, env_.set_w());
  const uint64_t first = sector_addr(sb, 3), second = sector_addr(sb, 9);
  const uint32_t allocations = env_.slice_counter(slice, reg::SL_ALLOC);
  perform(env_, draw() % 4, full_write(env_, first, WRITE_ALLOC, FULL_PART, 0x41));
  env_.step(300);
  if (!expect_true(env_, env_.slice_counter(slice, reg::SL_ALLOC) == allocations + 1,
                            "slice %u: directed write to 0x%llx did not allocate", slice,
                            static_cast<unsigned long long>(first))) {
    release();
    return;
  }
  const int way = way_holding(env_, first);
  expect_true(env_, way >= 0, "no way of set %u holds 0x%llx", where.set,
                       static_cast<unsigned long long>(first));

  const int64_t cleared = clear_log_now();
  env_.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4) | (two_bits ? 0x100u : 0u));
  perform(env_, draw() % 4, full_write(env_, second, NO_ALLOC, FULL_PART, 0x42));
  env_.step(300);

  TxnPtr read = sector_read(first, NO_ALLOC, FULL_PART, 0x43);
  read->may_fail = true;
  perform(env_, draw() % 4, read);
  if (two_bits) {
    ++tag_ue_;
    expect_true(env_, every_resp(*read, RESP_SLVERR),
                         "read meeting an uncorrectable tag error was not answered SLVERR");
    env_.ref().lose(first, env_.cycle());
    env_.ref().lose(second, env_.cycle());
    LogEntry expected;
    expected.valid = true;
    expected.kind  = reg::ERR_TAG;
    expected.unit  = slice;
    expected.way   = way < 0 ? 0 : unsigned(way);
    expected.set   = where.set;
    expected.addr  = first;
    check_log_after(cleared, expected);
  } else {
    ++tag_ce_;
    expect_true(env_, every_resp(*read, RESP_OKAY),
                         "read meeting a correctable tag error was not answered OKAY");
  }
  perform(env_, draw() % 4, sector_read(second, NO_ALLOC, FULL_PART, 0x44));
  expect_true(env_, !(env_.apb_read(reg::ERR_INJ_TAG) & 1), "ERR_INJ_TAG.arm still set");
  release();
}

// Near-data error in a fresh sector on a quiet slice, read by the host and
// then by a range clean
void FeatureMix::near_error(unsigned slice, bool two_bits) {
  quiesce(slice);
  const uint64_t sb = fresh(slice);
  const Placement where = place(sb, env_.set_w());
  const uint64_t addr = sector_addr(sb, 12);
  perform(env_, draw() % 4, full_write(env_, addr, WRITE_ALLOC, FULL_PART, 0x45));
  env_.step(300);
  const int way = way_holding(env_, addr);
  if (!expect_true(env_, way >= 0, "directed write to 0x%llx not found in DRAM",
                            static_cast<unsigned long long>(addr))) {
    release();
    return;
  }

  const int64_t cleared = clear_log_now();
  env_.apb_write(reg::ERR_INJ_NEAR, 1u | (where.channel << 4) | (two_bits ? 0x100u : 0u));
  perform(env_, draw() % 4, full_write(env_, addr, NO_ALLOC, FULL_PART, 0x46));
  env_.step(300);
  expect_true(env_, !(env_.apb_read(reg::ERR_INJ_NEAR) & 1), "ERR_INJ_NEAR.arm still set");
  if (two_bits) env_.ref().poison(addr, 0xFF);

  TxnPtr read = sector_read(addr, NO_ALLOC, FULL_PART, 0x47);
  read->may_fail = true;
  perform(env_, draw() % 4, read);
  expect_true(env_, every_resp(*read, two_bits ? RESP_SLVERR : RESP_OKAY),
                       "read of a sector with a %s near error answered %s",
                       two_bits ? "double" : "single", read->rresp.empty() ? "nothing" :
                       read->rresp[0] == RESP_OKAY ? "OKAY" : "SLVERR");

  // the clean reads the sector once more and writes it back
  env_.maint_range(sb, sb);
  const int64_t issued = env_.maint_start(false, true);
  if (issued >= 0) env_.maint_wait(100000);
  if (two_bits) {
    near_ue_ += 2;
    LogEntry expected;
    expected.valid    = true;
    expected.overflow = true;
    expected.kind     = reg::ERR_NEAR;
    expected.unit     = where.channel;
    expected.way      = unsigned(way);
    expected.set      = where.set;
    expected.addr     = addr;
    check_log_after(cleared, expected);
  } else {
    near_ce_ += 2;
  }
  release();
}

void FeatureMix::run() {
  for (unsigned port = 0; port < HOST_PORTS; ++port) {
    HostTiming& timing = env_.host(port).timing();
    timing.addr_rate   = 0.6 + 0.1 * port;
    timing.data_rate   = 0.8;
    timing.rready_rate = 0.7 + 0.1 * port;
    timing.bready_rate = 0.9;
  }
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env_.far(port).settings();
    far.latency_min  = 60;
    far.latency_max  = 160;
    far.arready_rate = 0.9;
    far.awready_rate = 0.8;
    far.rvalid_rate  = 0.9;
  }
  profile_.read_share    = 0.5;
  profile_.incr_share    = 0.7;
  profile_.wrap_share    = 0.15;
  profile_.max_len       = 7;
  profile_.narrow_share  = 0.15;
  profile_.sparse_strobe = 0.2;
  profile_.alloc_hint    = 0.6;
  profile_.ids           = 16;
  pools_[0] = in_slice(env_, 0, 96, 0x8000);
  pools_[1] = in_slice(env_, 1, 96, 0x8000);
  both_     = pools_[0];
  both_.insert(both_.end(), pools_[1].begin(), pools_[1].end());
  watch_far();
  env_.on_cycle = [this] { feed(); };
  env_.step(3000);

  const unsigned rounds = env_.options().txns ? env_.options().txns : 14;
  for (unsigned round = 0; round < rounds; ++round) {
    const unsigned action = draw() % 8;
    const unsigned slice  = draw() % 2;
    const bool two_bits   = draw() % 2;
    env_.checker().note("round %u: action %u", round, action);
    switch (action) {
      case 0: range_maintenance(); break;
      case 1: whole_maintenance(); break;
      case 2: way_power(); break;
      case 3: mask_change(); break;
      case 4: far_errors(); break;
      case 5: tag_error(slice, two_bits); break;
      case 6: near_error(slice, two_bits); break;
      default: env_.step(3000); break;
    }
  }

  // every kind of event at least once, whatever the seed drew
  tag_error(0, true);
  tag_error(1, false);
  near_error(1, true);
  near_error(0, false);
  far_errors();
  way_power();

  feeding_ = false;
  env_.drain(400000);
  env_.on_cycle = nullptr;
  env_.run_until([&] { return env_.far(0).idle() && env_.far(1).idle(); }, 100000,
                 "far memory to go idle");
  env_.apb_write(reg::WAY_MASK0, 0xFFFFFFFF);
  env_.apb_write(reg::WAY_MASK1, 0xFFFFFFFF);
  const uint32_t irq = env_.apb_read(reg::IRQ_STATUS);
  const uint32_t want = (tag_ue_ ? reg::IRQ_TAG_UE : 0) | (near_ue_ ? reg::IRQ_NEAR_UE : 0) |
                        (tag_ce_ + near_ce_ ? reg::IRQ_CE : 0) |
                        (far_read_failures_ ? reg::IRQ_FAR_RD_ERR : 0) |
                        (far_write_failures_ ? reg::IRQ_FAR_WR_ERR : 0);
  expect_true(env_, (irq & want) == want, "IRQ_STATUS 0x%02x lacks 0x%02x", irq, want);
  env_.clean_and_compare();

  expect_counter(env_, reg::ERR_CNT_TAG_CE, tag_ce_, "ERR_CNT_TAG_CE");
  expect_counter(env_, reg::ERR_CNT_TAG_UE, tag_ue_, "ERR_CNT_TAG_UE");
  expect_counter(env_, reg::ERR_CNT_NEAR_CE, near_ce_, "ERR_CNT_NEAR_CE");
  expect_counter(env_, reg::ERR_CNT_NEAR_UE, near_ue_, "ERR_CNT_NEAR_UE");
  expect_counter(env_, reg::ERR_CNT_FAR_RD, far_read_failures_, "ERR_CNT_FAR_RD");
  expect_counter(env_, reg::ERR_CNT_FAR_WR, far_write_failures_, "ERR_CNT_FAR_WR");
  env_.checker().note("tag CE %u UE %u, near CE %u UE %u, far read failures %u, far write "
                      "failures %u, sectors still armed to fail %zu",
                      tag_ce_, tag_ue_, near_ce_, near_ue_, far_read_failures_,
                      far_write_failures_, armed_reads_.size());
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env_.far(port).on_read     = nullptr;
    env_.far(port).on_response = nullptr;
  }
}

int rand_features(Env& env) {
  if (!begin(env)) return env.finish();
  FeatureMix mix(env);
  mix.run();
  return env.finish();
}

// =============================================================================
// Prefetch accuracy
// =============================================================================

// Model of one slice's accuracy throttle: a 64-entry table of recent
// prefetches replaced oldest first, and the outcomes of the last 16 judged,
// all useful after reset
class PrefetchJudge {
 public:
  explicit PrefetchJudge(unsigned threshold) : threshold_(threshold) {}

  bool throttled() const {
    unsigned useful = 0;
    for (bool outcome : outcomes_) useful += outcome;
    return useful < threshold_;
  }

  void fetched(uint64_t sector) {
    if (table_.size() == 64) {
      judge(table_.front().second);
      table_.erase(table_.begin());
    }
    table_.push_back({sector, false});
  }

  // a host lookup hit the sector
  void hit(uint64_t sector) {
    for (auto& entry : table_) {
      if (entry.first != sector || entry.second) continue;
      entry.second = true;
      judge(true);
      return;
    }
  }

 private:
  void judge(bool useful) {
    outcomes_.erase(outcomes_.begin());
    outcomes_.push_back(useful);
  }

  unsigned threshold_;
  std::vector<std::pair<uint64_t, bool>> table_;
  std::vector<bool> outcomes_ = std::vector<bool>(16, true);
};

// Far reads of every sector, counted by the test's hook
struct FarReads {
  std::map<uint64_t, unsigned> count;
  void attach(Env& env) {
    for (unsigned port = 0; port < FAR_PORTS; ++port)
      env.far(port).on_read = [this](uint64_t sector) { ++count[sector]; };
  }
  void detach(Env& env) {
    for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).on_read = nullptr;
  }
  unsigned of(uint64_t sector) const {
    auto found = count.find(sector);
    return found == count.end() ? 0 : found->second;
  }
};

// Demand fills of sector 0 in fresh superblocks of slice 0, each with sector 1
// as its only candidate. Wasted prefetches throttle the prefetcher to one
// candidate in 16, and prefetches that are hit bring it back to full rate.
int pf_throttle_recover(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  FarReads far;
  far.attach(env);
  PrefetchJudge judge(4);
  const std::vector<uint64_t> sbs = in_slice(env, 0, 320, 0x40000);
  size_t next = 0;

  unsigned throttled_candidates = 0, throttled_fetches = 0, full_misses = 0;
  uint32_t drops_expected = 0;
  const uint32_t drop_base = env.slice_counter(0, reg::SL_PF_DROP);

  // one demand fill, and a hit on its prefetch when `use` is set
  auto fill = [&](bool use) {
    const uint64_t sb = sbs[next++];
    const uint64_t candidate = sector_addr(sb, 1);
    const bool throttled = judge.throttled();
    perform(env, next % 4, sector_read(sector_addr(sb, 0), READ_ALLOC, 0, 2));
    env.run_until([&] { return env.far(0).idle(); }, 20000, "the prefetch to return");
    env.step(60);
    const bool fetched = far.of(candidate) > 0;
    if (throttled) {
      ++throttled_candidates;
      throttled_fetches += fetched;
      drops_expected += !fetched;
    } else {
      full_misses += !fetched;
      expect_true(env, fetched, "fill %zu: candidate sector 1 not fetched at full rate", next);
    }
    if (fetched) judge.fetched(candidate);
    if (use && fetched) {
      perform(env, next % 4, sector_read(candidate, NO_ALLOC, 0, 3));
      judge.hit(candidate);
      expect_true(env, far.of(candidate) == 1, "fill %zu: prefetched sector read again",
                          next);
    }
    return throttled;
  };

  // waste until the throttle engages, then 64 throttled candidates
  unsigned wasted_fills = 0;
  while (!judge.throttled() && wasted_fills < 100) {
    fill(false);
    ++wasted_fills;
  }
  const uint32_t prefetched_full = env.slice_counter(0, reg::SL_FAR_PF);
  for (unsigned count = 0; count < 64; ++count) fill(false);
  const unsigned wasted_candidates = throttled_candidates, wasted_fetches = throttled_fetches;
  expect_true(env, wasted_fetches >= 3 && wasted_fetches <= 5,
                      "%u of %u throttled candidates fetched, one in 16 expected", wasted_fetches,
                      wasted_candidates);
  const uint32_t drops_wasting = env.slice_counter(0, reg::SL_PF_DROP) - drop_base;
  expect_true(env, drops_wasting == drops_expected, "SL_PF_DROP rose by %u, %u candidates "
                      "were dropped", drops_wasting, drops_expected);
  std::printf("prefetch throttle: engaged after %u wasted fills (%u prefetches), then %u of %u "
              "candidates fetched, SL_PF_DROP %u\n",
              wasted_fills, prefetched_full, wasted_fetches, wasted_candidates, drops_wasting);

  // useful prefetches until full rate, then 24 fills at full rate
  unsigned recovery = 0;
  while (judge.throttled() && recovery < 200) {
    fill(true);
    ++recovery;
  }
  expect_true(env, !judge.throttled(), "throttle did not release after %u fills", recovery);
  const unsigned recovery_fetches = throttled_fetches - wasted_fetches;
  expect_true(env, recovery_fetches * 16 + 16 >= recovery && recovery_fetches * 16 <= recovery + 16,
              "%u of %u throttled candidates fetched while recovering, one in 16 expected",
              recovery_fetches, recovery);
  const uint32_t pf_before = env.slice_counter(0, reg::SL_FAR_PF);
  const uint32_t drop_before = env.slice_counter(0, reg::SL_PF_DROP);
  for (unsigned count = 0; count < 24; ++count) fill(true);
  expect_true(env, env.slice_counter(0, reg::SL_FAR_PF) - pf_before == 24,
                      "SL_FAR_PF rose by %u over 24 fills at full rate",
                      env.slice_counter(0, reg::SL_FAR_PF) - pf_before);
  expect_true(env, env.slice_counter(0, reg::SL_PF_DROP) == drop_before,
                      "SL_PF_DROP rose at full rate");
  expect_true(env, env.slice_counter(0, reg::SL_PF_DROP) - drop_base == drops_expected,
                      "SL_PF_DROP rose by %u in all, %u candidates were dropped",
                      env.slice_counter(0, reg::SL_PF_DROP) - drop_base, drops_expected);
  std::printf("prefetch throttle: released after %u useful fills, %u fills at full rate missed "
              "their prefetch\n", recovery, full_misses);
  far.detach(env);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Candidates dropped by the hazard probe never enter the table of recent
// prefetches, so 80 of them judge nothing and the next fills prefetch at
// full rate. Were they recorded, the table would fill and 16 of them would
// leave it unused, which throttles the prefetcher.
int pf_hazard_drop_not_wasted(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  FarReads far;
  far.attach(env);
  const std::vector<uint64_t> sbs = in_slice(env, 0, 100, 0x48000);
  const uint32_t pf_base = env.slice_counter(0, reg::SL_FAR_PF);

  unsigned held_fetched = 0;
  for (unsigned index = 0; index < 80; ++index) {
    const uint64_t sb = sbs[index];
    env.far(0).settings().awready_rate = 0.0;
    TxnPtr write = full_write(env, sector_addr(sb, 1), NO_ALLOC, 0, 4);
    env.submit(1, write);
    env.step(40);

    // A held AWREADY may hold the slice's far reads too (C24), so it is
    // released once the read's lookup has dropped the candidate
    TxnPtr read = sector_read(sector_addr(sb, 0), READ_ALLOC, 0, 5);
    env.submit(0, read);
    env.step(150);
    env.far(0).settings().awready_rate = 1.0;
    wait_all(env, {read, write}, 20000, "the read and the write-around");
    env.run_until([&] { return env.far(0).idle(); }, 20000, "far memory to go idle");
    env.step(100);
    held_fetched += far.of(sector_addr(sb, 1)) > 0;
  }
  expect_true(env, held_fetched == 0, "%u candidates fetched over a held write", held_fetched);
  expect_true(env, env.slice_counter(0, reg::SL_FAR_PF) == pf_base,
                      "SL_FAR_PF rose by %u with every candidate held",
                      env.slice_counter(0, reg::SL_FAR_PF) - pf_base);

  const uint32_t drops = env.slice_counter(0, reg::SL_PF_DROP);
  unsigned fetched = 0;
  for (unsigned index = 80; index < 100; ++index) {
    perform(env, index % 4, sector_read(sector_addr(sbs[index], 0), READ_ALLOC, 0, 6));
    env.run_until([&] { return env.far(0).idle(); }, 20000, "the prefetch to return");
    env.step(60);
    fetched += far.of(sector_addr(sbs[index], 1)) > 0;
  }
  std::printf("after 80 candidates dropped by the hazard probe: %u of 20 fills prefetched, "
              "SL_PF_DROP rose by %u\n", fetched, env.slice_counter(0, reg::SL_PF_DROP) - drops);
  expect_true(env, fetched == 20, "only %u of 20 fills prefetched after hazard drops", fetched);
  expect_true(env, env.slice_counter(0, reg::SL_PF_DROP) == drops,
                      "SL_PF_DROP rose after hazard drops");
  far.detach(env);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Refresh in a row-hit stream
// =============================================================================

// Three ports read the 32 sectors of one resident superblock in a loop, so
// its bank always has a row hit queued and is never precharged. The bank's
// refresh must be forced before its debt passes P + 1, and the stream must
// reopen the row and go on. Run with ref_postpone 8 and then 2.
//
// The refresh-to-RD bound covers refreshes issued after the bank's first RD
// of each phase. Before it the channel can be idle with nothing announced and
// issue a REFAB, which the first read must then wait out.
int refresh_row_hit_stream(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 1, 1, 0x50000)[0];
  const Placement where = place(sb, env.set_w());
  for (unsigned sector = 0; sector < 32; sector += 8) {
    TxnPtr write = make_write(sector_addr(sb, sector), 15, 5, BURST_INCR, 1, WRITE_ALLOC,
                              env.random());
    perform(env, 0, write);
  }
  settle(env);
  const int way = way_holding(env, sector_addr(sb, 0));
  if (!expect_true(env, way >= 0, "superblock 0x%llx not found in DRAM",
                           static_cast<unsigned long long>(sb)))
    return env.finish();
  const unsigned channel = where.channel, bank = where.bank(unsigned(way));
  const DramTiming& timing = env.dram(channel).timing();

  for (unsigned postpone : {8u, 2u}) {
    env.apb_write(0x028, postpone);
    env.step(600);

    int      worst_debt  = -100;
    unsigned refreshes   = 0, reads = 0, in_stream = 0;
    int64_t  refreshed_at = -1, worst_gap = 0;
    std::array<unsigned, HOST_PORTS> next{};
    env.on_cycle = [&] {
      for (unsigned port = 0; port < 3; ++port) {
        while (env.host(port).queued() < 4) {
          env.submit(port, sector_read(sector_addr(sb, (next[port] * 3 + port * 11) % 32),
                                       NO_ALLOC, 0, 8 + port));
          ++next[port];
        }
      }
      worst_debt = std::max(worst_debt, env.dram(channel).refresh_debt(bank));
      const DramPins& pins = env.dram_pins(channel);
      if (pins.cmd == DRAM_REFAB || (pins.cmd == DRAM_REFPB && pins.bank == bank)) {
        ++refreshes;
        if (reads > 0) {
          ++in_stream;
          refreshed_at = env.cycle();
        }
      }
      if (pins.cmd == DRAM_RD && pins.bank == bank) {
        ++reads;
        if (refreshed_at >= 0) worst_gap = std::max(worst_gap, env.cycle() - refreshed_at);
        refreshed_at = -1;
      }
    };
    const int64_t length = int64_t(timing.t_refi) * (postpone + 5);
    const uint64_t beats = env.read_beats(0) + env.read_beats(1) + env.read_beats(2);
    const int64_t start = env.cycle();
    env.step(length);
    env.on_cycle = nullptr;
    const uint64_t streamed = env.read_beats(0) + env.read_beats(1) + env.read_beats(2) - beats;
    env.drain();
    const int64_t bound = timing.t_rfcpb + timing.t_rcd + 64;
    std::printf("row-hit stream with ref_postpone %u: %u refreshes of bank %u over %lld cycles "
                "(%u after its first RD), highest debt %d (limit %u), longest refresh to next "
                "RD %lld cycles, %.2f R beats per cycle\n",
                postpone, refreshes, bank, static_cast<long long>(length), in_stream, worst_debt,
                postpone + 1, static_cast<long long>(worst_gap),
                double(streamed) / double(env.cycle() - start));
    expect_true(env, refreshes >= 3, "ref_postpone %u: only %u refreshes of the "
                        "streamed bank in %lld cycles", postpone, refreshes,
                        static_cast<long long>(length));
    expect_true(env, worst_debt <= int(postpone) + 1, "ref_postpone %u: bank debt reached %d",
                        postpone, worst_debt);
    expect_true(env, worst_gap <= bound, "ref_postpone %u: %lld cycles from a refresh of the "
                        "bank to its next RD, bound %lld", postpone,
                        static_cast<long long>(worst_gap), static_cast<long long>(bound));
    expect_true(env, double(streamed) >= 0.5 * double(length),
                        "ref_postpone %u: the stream moved only %llu beats", postpone,
                        static_cast<unsigned long long>(streamed));
  }
  const uint32_t postponed = env.channel_counter(channel, 0x14);
  expect_true(env, postponed > 0, "CH_POSTPONE of channel %u is zero", channel);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Review cases
// =============================================================================

// Ports 0 and 1 read the present sectors of H in a loop, so its set is hit
// about every other cycle, and ports 2 and 3 read superblocks of the same
// slice on its other channel, so the tag RAM is read in every cycle. A
// single-bit tag error is then written into H's entry by a write of its
// absent sector 31. That entry must reach the tag RAM through the update
// buffer while the stream runs, the error must be corrected once, and the
// stream must go on. The probe sees the RAM's write port, so the tag flip
// itself is reported when it shows there.
int dr09_tag_ce_streaming(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 0;
  const uint64_t hot = in_slice(env, slice, 1, 0x58000)[0];
  const Placement where = place(hot, env.set_w());
  std::vector<uint64_t> others;
  for (uint64_t sb : in_slice(env, slice, 200, 0x58100)) {
    const Placement other = place(sb, env.set_w());
    if (other.channel != where.channel && others.size() < 6) others.push_back(sb);
  }

  // H sectors 0 to 30 and the others whole, all resident
  for (unsigned sector = 0; sector < 31; ++sector)
    perform(env, 0, full_write(env, sector_addr(hot, sector), WRITE_ALLOC));
  for (uint64_t sb : others)
    for (unsigned sector = 0; sector < 32; sector += 8)
      perform(env, 1, make_write(sector_addr(sb, sector), 15, 5, BURST_INCR, 1, WRITE_ALLOC,
                                 env.random()));
  settle(env);
  const int way = way_holding(env, sector_addr(hot, 0));
  if (!expect_true(env, way >= 0 && TagProbe::active, "H not found in DRAM or no tag probe"))
    return env.finish();
  const uint32_t tag = TagProbe::active->entry(slice, unsigned(way), where.set).tag;
  expect_true(env, tag == where.tag, "tag RAM holds 0x%x for H, expected 0x%x", tag, where.tag);

  std::array<uint64_t, HOST_PORTS> next{};
  int64_t corrupted_at = -1, corrected_at = -1, drained_at = -1;
  struct Change {
    int64_t  cycle;
    unsigned way;
    uint32_t set, from, to;
  };
  std::vector<Change> changes;
  std::vector<uint32_t> tags(4 * env.num_sets(), ~0u);
  env.on_cycle = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 4) {
        const uint64_t addr = port < 2 ? sector_addr(hot, (next[port] * 7 + port) % 31)
                                       : sector_addr(others[(next[port] + port) % others.size()],
                                                     next[port] * 5 % 32);
        env.submit(port, sector_read(addr, NO_ALLOC, 0, 8 + port));
        ++next[port];
      }
    }
    const TagEntry& entry = TagProbe::active->entry(slice, unsigned(way), where.set);
    if (drained_at < 0 && (entry.present >> 31) & 1) drained_at = env.cycle();
    if (corrupted_at < 0 && entry.tag != tag) corrupted_at = env.cycle();
    if (corrupted_at >= 0 && corrected_at < 0 && entry.tag == tag) corrected_at = env.cycle();

    // any other tag change in the slice, for the report
    for (unsigned other_way = 0; other_way < 4; ++other_way) {
      for (uint32_t set = 0; set < env.num_sets(); ++set) {
        const TagEntry& seen = TagProbe::active->entry(slice, other_way, set);
        uint32_t& last = tags[other_way * env.num_sets() + set];
        if (seen.written && seen.valid && last != seen.tag && last != ~0u)
          changes.push_back({env.cycle(), other_way, set, last, seen.tag});
        if (seen.written && seen.valid) last = seen.tag;
      }
    }
  };

  auto beats = [&] {
    uint64_t total = 0;
    for (unsigned port = 0; port < HOST_PORTS; ++port) total += env.read_beats(port);
    return total;
  };
  env.step(2000);
  const uint64_t before = beats();
  const uint32_t lookups = env.slice_counter(slice, reg::SL_LOOKUP);
  env.step(2000);
  const double rate_before = double(beats() - before) / 2000.0;
  const double lookup_rate = double(env.slice_counter(slice, reg::SL_LOOKUP) - lookups) / 2000.0;

  env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4));
  TxnPtr write = full_write(env, sector_addr(hot, 31), NO_ALLOC, 0, 0x30);
  env.submit(0, write);
  const uint64_t after = beats();
  const int64_t injected = env.cycle();
  env.step(2000);
  const double rate_after = double(beats() - after) / double(env.cycle() - injected);
  const uint32_t corrected = env.apb_read(reg::ERR_CNT_TAG_CE);
  env.step(2000);
  const uint32_t later = env.apb_read(reg::ERR_CNT_TAG_CE);
  env.on_cycle = nullptr;
  env.drain();

  std::printf("DR-09: %.2f R beats and %.2f slice lookups per cycle before the error, %.2f R beats "
              "after it; H's entry drained %lld cycles after the write's B; tag flip seen by "
              "the probe %lld cycles after the write was queued, corrected entry %lld cycles "
              "after that; ERR_CNT_TAG_CE %u, then %u\n",
              rate_before, lookup_rate, rate_after,
              static_cast<long long>(drained_at < 0 || !write->done ? -1
                                                                    : drained_at - write->done_cycle),
              static_cast<long long>(corrupted_at < 0 ? -1 : corrupted_at - injected),
              static_cast<long long>(corrected_at < 0 ? -1 : corrected_at - corrupted_at),
              corrected, later);
  for (const Change& change : changes)
    env.checker().note("tag of slice %u set %u way %u changed from 0x%x to 0x%x", slice,
                       change.set, change.way, change.from, change.to);
  expect_true(env, write->done, "the write of H sector 31 did not complete");
  expect_true(env, write->done && drained_at >= 0 && drained_at - write->done_cycle <= 64,
              "H's entry with sector 31 reached the tag RAM %lld cycles after the write's B "
              "under streaming reads, bound 64",
              static_cast<long long>(drained_at < 0 || !write->done ? -1
                                                                    : drained_at - write->done_cycle));
  if (corrupted_at >= 0)
    expect_true(env, corrected_at >= 0 && corrected_at - corrupted_at <= 200,
                "the corrected entry of H reached the tag RAM %lld cycles after the error "
                "under streaming reads, bound 200",
                static_cast<long long>(corrected_at < 0 ? -1 : corrected_at - corrupted_at));
  expect_true(env, corrected >= 1, "ERR_CNT_TAG_CE is zero after the error was read");
  expect_true(env, later == corrected, "ERR_CNT_TAG_CE rose from %u to %u after correction",
                      corrected, later);
  expect_true(env, rate_after >= 0.8 * rate_before,
                      "R beats fell from %.2f to %.2f per cycle around the tag error", rate_before,
                      rate_after);
  expect_counter(env, reg::ERR_CNT_TAG_UE, 0, "ERR_CNT_TAG_UE");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Tree pseudo-LRU of section 5.3
struct TreeLru {
  unsigned b0 = 0, b1 = 0, b2 = 0;

  void touch(unsigned way) {
    if (way < 2) {
      b0 = 1;
      b1 = way == 0;
    } else {
      b0 = 0;
      b2 = way == 2;
    }
  }

  unsigned victim(unsigned allowed) const {
    const bool low_ok = allowed & 0x3, high_ok = allowed & 0xC;
    const bool high = b0 ? high_ok : !low_ok;
    if (high) {
      const unsigned pick = b2 ? 3 : 2;
      return (allowed >> pick) & 1 ? pick : 5 - pick;
    }
    const unsigned pick = b1 ? 1 : 0;
    return (allowed >> pick) & 1 ? pick : 1 - pick;
  }
};

// One set of slice 0 holds four dirty superblocks. Each trial sends two to
// eight back-to-back read hits to ways of the set from one port, so they reach
// the tag pipeline in order, then one or two allocating writes of new
// superblocks back to back. Each victim is identified by the far write-back
// of its dirty sector and must be the way that the tree model predicts.
int dr13_plru_order(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> pool = same_set(env, 0, 13, 60, 0x60000);
  std::array<uint64_t, 4> held{};
  TreeLru tree;
  size_t next = 0;

  std::vector<uint64_t> written_back;
  env.far(0).on_response = [&](uint64_t addr, unsigned, uint8_t) {
    written_back.push_back(superblock_of(addr));
  };

  // each superblock keeps one dirty sector, at an index of its own
  auto dirty_sector = [&](uint64_t sb) { return sector_addr(sb, unsigned(sb % 32)); };

  for (unsigned way = 0; way < 4; ++way) {
    held[way] = pool[next++];
    perform(env, 0, full_write(env, dirty_sector(held[way]), WRITE_ALLOC));
    tree.touch(way);
  }
  settle(env);
  for (unsigned way = 0; way < 4; ++way)
    expect_true(env, way_holding(env, dirty_sector(held[way])) == int(way),
                        "superblock %u of the empty set is not in way %u", way, way);

  unsigned trials = 0, victims = 0;
  while (next + 2 <= pool.size() && trials < 24) {
    ++trials;
    const uint32_t misses = env.slice_counter(0, reg::SL_MISS);
    const unsigned hits = 2 + env.random()() % 7;
    std::vector<TxnPtr> reads;
    for (unsigned count = 0; count < hits; ++count) {
      const unsigned way = env.random()() % 4;
      reads.push_back(sector_read(dirty_sector(held[way]), NO_ALLOC, 0, 2));
      env.submit(1, reads.back());
      tree.touch(way);
    }
    wait_all(env, reads, 20000, "the back-to-back hits");
    expect_true(env, env.slice_counter(0, reg::SL_MISS) == misses,
                        "trial %u: a hit of the set missed", trials);

    const unsigned count = 1 + env.random()() % 2;
    std::vector<unsigned> expected;
    std::vector<TxnPtr> writes;
    std::vector<uint64_t> fresh_sbs;
    unsigned allowed = 0xF;
    for (unsigned index = 0; index < count; ++index) {
      const unsigned way = tree.victim(allowed);
      expected.push_back(way);
      allowed &= ~(1u << way);
      tree.touch(way);
      fresh_sbs.push_back(pool[next++]);
      writes.push_back(full_write(env, dirty_sector(fresh_sbs.back()), WRITE_ALLOC, 0, 3));
      env.submit(2, writes.back());
    }
    written_back.clear();
    wait_all(env, writes, 20000, "the allocating writes");
    env.run_until([&] { return env.far(0).idle() && written_back.size() >= count; }, 20000,
                  "the victims' write-backs");
    env.step(300);

    std::vector<uint64_t> want;
    for (size_t index = 0; index < expected.size(); ++index) {
      want.push_back(held[expected[index]]);
      const int found = way_holding(env, dirty_sector(fresh_sbs[index]));
      expect_true(env, found == int(expected[index]),
                          "trial %u: new superblock %zu went to way %d, the tree gives way %u",
                          trials, index, found, expected[index]);
      held[expected[index]] = fresh_sbs[index];
      ++victims;
    }
    std::vector<uint64_t> seen = written_back;
    std::sort(seen.begin(), seen.end());
    std::sort(want.begin(), want.end());
    expect_true(env, seen == want, "trial %u: %zu superblocks written back, expected the "
                        "victims of ways %u%s", trials, seen.size(), expected[0],
                        expected.size() > 1 ? " and one more" : "");
  }
  std::printf("DR-13: %u trials, %u victims checked against the tree\n", trials, victims);
  env.far(0).on_response = nullptr;
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Age cap
// =============================================================================

// Bound T_CH of section 10.2 at the default postponement
int64_t channel_bound(const DramTiming& t, int64_t age_cap) {
  return t_ch_cycles(t, age_cap, 8);
}

// Ports 0 to 2 keep one bank busy with row hits to H, and port 3 reads C,
// which lies in another row of the same bank. Each read of C is resident, so
// it waits for no owner and no far traffic, and must finish within
// 4 x T_SLOT + T_CH + t_rl + 16 cycles of its AR (section 10.2). A smaller
// age_cap must shorten the wait.
int age_cap_bank_conflict(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.apb_write(reg::WAY_MASK0, 0xFFFFF2FF);
  const unsigned slice = 1;
  const uint64_t hot = in_slice(env, slice, 1, 0x68000)[0];
  const Placement where = place(hot, env.set_w());
  uint64_t other = 0;
  for (uint64_t sb : in_slice(env, slice, 400, 0x68100)) {
    const Placement candidate = place(sb, env.set_w());
    if (candidate.channel == where.channel && candidate.set != where.set &&
        candidate.bank(1) == where.bank(0)) {
      other = sb;
      break;
    }
  }
  if (!expect_true(env, other != 0, "no superblock in way 1 of the bank of H"))
    return env.finish();
  for (unsigned sector = 0; sector < 32; sector += 8)
    perform(env, 0, make_write(sector_addr(hot, sector), 15, 5, BURST_INCR, 1, WRITE_ALLOC,
                               env.random()));
  perform(env, 0, full_write(env, sector_addr(other, 0), WRITE_ALLOC, 2));
  settle(env);
  const int hot_way = way_holding(env, sector_addr(hot, 0));
  const int other_way = way_holding(env, sector_addr(other, 0));
  if (!expect_true(env, hot_way == 0 && other_way == 1,
                           "H in way %d and C in way %d, expected 0 and 1", hot_way, other_way))
    return env.finish();

  const DramTiming& timing = env.dram(where.channel).timing();
  int64_t previous_worst = 0;
  for (unsigned age_cap : {256u, 32u}) {
    env.apb_write(0x020, (32u << 16) | age_cap);
    env.step(200);
    std::array<uint64_t, 3> next{};
    env.on_cycle = [&] {
      for (unsigned port = 0; port < 3; ++port) {
        while (env.host(port).queued() < 6) {
          env.submit(port, sector_read(sector_addr(hot, (next[port] * 5 + port * 7) % 32),
                                       NO_ALLOC, 0, 8 + port));
          ++next[port];
        }
      }
    };
    env.step(500);
    const int64_t bound = 4 * t_slot_cycles() + channel_bound(timing, age_cap) + timing.t_rl + 16;
    const int64_t channel_only = age_cap + timing.t_ras + timing.t_rtp + timing.t_rp +
                                 timing.t_rcd + 22;
    int64_t worst = 0, total = 0;
    const unsigned samples = 16;
    for (unsigned sample = 0; sample < samples; ++sample) {
      TxnPtr read = sector_read(sector_addr(other, 0), NO_ALLOC, 0, 0x20);
      env.submit(3, read);
      env.run_until([&] { return read->done; }, 50000, "the read of the other row");
      const int64_t latency = read->done_cycle - read->addr_cycle;
      worst = std::max(worst, latency);
      total += latency;
      expect_true(env, latency <= bound, "age_cap %u: read of the other row took %lld cycles, "
                          "bound %lld", age_cap, static_cast<long long>(latency),
                          static_cast<long long>(bound));
      env.step(100 + env.random()() % 200);
    }
    env.on_cycle = nullptr;
    env.drain();
    std::printf("age_cap %u: read of another row of a bank busy with row hits took %.0f cycles "
                "on average, %lld at most, bound %lld (4 x T_SLOT + T_CH + t_rl + 16); the "
                "channel alone allows %lld from acceptance\n",
                age_cap, double(total) / samples, static_cast<long long>(worst),
                static_cast<long long>(bound), static_cast<long long>(channel_only));
    if (age_cap == 32)
      expect_true(env, worst < previous_worst, "age_cap 32 gave %lld cycles at most, no less "
                          "than %lld with 256", static_cast<long long>(worst),
                          static_cast<long long>(previous_worst));
    previous_worst = worst;
  }
  env.apb_write(0x020, 0x00200100);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Energy counters
// =============================================================================

// An idle-heavy load: every 6,000 cycles one port reads 16 new sectors of a
// fresh superblock and 8 resident ones. The channel and slice counters are
// read over APB and compared with the DRAM and far models.
int energy_idle_counters(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  // each channel's model counts are taken as its counters are cleared
  std::array<DramStats, CHANNELS> before;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    for (uint16_t offset : {0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20})
      env.apb_write(reg::CHANNEL_BASE + 0x40 * channel + offset, 0);
    before[channel] = env.dram(channel).stats();
  }
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint16_t offset = 0; offset < 0x28; offset += 4)
      env.apb_write(reg::SLICE_BASE + 0x40 * slice + offset, 0);
  const uint64_t far_before = env.far(0).stats().reads + env.far(1).stats().reads;
  const int64_t start = env.cycle();

  const std::vector<uint64_t> sbs = in_slice(env, 0, 12, 0x70000);
  std::vector<uint64_t> more = in_slice(env, 1, 12, 0x70000);
  FarReads far;
  far.attach(env);
  std::set<uint64_t> requested;
  for (unsigned round = 0; round < 12; ++round) {
    const uint64_t sb = round % 2 ? more[round] : sbs[round];
    std::vector<TxnPtr> reads;
    for (unsigned sector = 0; sector < 16; ++sector) {
      reads.push_back(sector_read(sector_addr(sb, sector), READ_ALLOC, 0, 2));
      requested.insert(sector_addr(sb, sector));
      env.submit(round % 4, reads.back());
    }
    if (round > 0) {
      const uint64_t last = (round - 1) % 2 ? more[round - 1] : sbs[round - 1];
      for (unsigned sector = 0; sector < 8; ++sector) {
        reads.push_back(sector_read(sector_addr(last, sector), NO_ALLOC, 0, 3));
        env.submit((round + 1) % 4, reads.back());
      }
    }
    wait_all(env, reads, 40000, "a burst of reads");
    env.step(6000);
  }
  env.run_until([&] { return env.far(0).idle() && env.far(1).idle(); }, 20000,
                "far memory to go idle");

  const int64_t cycles = env.cycle() - start;
  uint64_t activates = 0, columns = 0, idle = 0, model_idle = 0, power_down = 0, self_refresh = 0;
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramStats stats = env.dram(c).stats();
    const uint32_t act = env.channel_counter(c, reg::CH_ACT);
    const uint32_t rd  = env.channel_counter(c, reg::CH_RD);
    const uint32_t wr  = env.channel_counter(c, reg::CH_WR);
    const uint64_t model_pd = env.dram(c).stats().power_down_cycles - before[c].power_down_cycles;
    const uint32_t pd  = env.channel_counter(c, 0x1C);
    const uint64_t model_sr = env.dram(c).stats().self_refresh_cycles -
                              before[c].self_refresh_cycles;
    const uint32_t sr  = env.channel_counter(c, 0x20);
    const uint32_t channel_idle = env.channel_counter(c, 0x18);
    const uint64_t dram_idle = env.dram(c).stats().idle_cycles - before[c].idle_cycles;
    expect_true(env, act == stats.activates - before[c].activates &&
                            rd == stats.reads - before[c].reads &&
                            wr == stats.writes - before[c].writes,
                        "channel %u: CH_ACT %u CH_RD %u CH_WR %u, the DRAM model saw %llu %llu "
                        "%llu", c, act, rd, wr,
                        static_cast<unsigned long long>(stats.activates - before[c].activates),
                        static_cast<unsigned long long>(stats.reads - before[c].reads),
                        static_cast<unsigned long long>(stats.writes - before[c].writes));
    expect_true(env, pd + 8 >= model_pd && pd <= model_pd + 8,
                        "channel %u: CH_PD %u, the DRAM model saw %llu power-down cycles", c, pd,
                        static_cast<unsigned long long>(model_pd));
    expect_true(env, sr + 8 >= model_sr && sr <= model_sr + 8,
                        "channel %u: CH_SR %u, the DRAM model saw %llu self-refresh cycles", c, sr,
                        static_cast<unsigned long long>(model_sr));
    expect_true(env, channel_idle <= dram_idle + 8,
                        "channel %u: CH_IDLE %u above the %llu powered-up NOP cycles of the DRAM",
                        c, channel_idle, static_cast<unsigned long long>(dram_idle));
    activates += act;
    columns += rd + wr;
    idle += channel_idle;
    model_idle += dram_idle;
    power_down += pd;
    self_refresh += sr;
  }
  const uint32_t demand   = slice_sum(env, reg::SL_FAR_DMD);
  const uint32_t prefetch = slice_sum(env, reg::SL_FAR_PF);
  const uint64_t far_reads = env.far(0).stats().reads + env.far(1).stats().reads - far_before;
  expect_true(env, demand + prefetch == far_reads, "SL_FAR_DMD %u and SL_FAR_PF %u, far "
                      "memory saw %llu reads", demand, prefetch,
                      static_cast<unsigned long long>(far_reads));
  expect_true(env, columns > 0 && activates > 0, "no DRAM activity counted");
  unsigned unused = 0;
  for (const auto& [sector, count] : far.count) unused += requested.count(sector) ? 0 : count;
  far.detach(env);

  const double channel_cycles = double(CHANNELS) * double(cycles);
  std::printf("energy, idle-heavy load over %lld cycles: %.3f ACT per sector transfer (%llu ACT, "
              "%llu RD and WR), far bytes beyond demand %u by SL_FAR_PF against %u demand "
              "bytes, %u of them never requested by a host read, powered-up idle channel "
              "cycles %llu (%.1f%% of channel cycles), power-down %.1f%%, self-refresh "
              "%.1f%%, measured by make test\n",
              static_cast<long long>(cycles), double(activates) / double(columns),
              static_cast<unsigned long long>(activates), static_cast<unsigned long long>(columns),
              64 * prefetch, 64 * demand, 64 * unused,
              static_cast<unsigned long long>(idle), 100.0 * double(idle) / channel_cycles,
              100.0 * double(power_down) / channel_cycles,
              100.0 * double(self_refresh) / channel_cycles);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Write-back behind a queued read of its sector
// =============================================================================

// Far reads take 2,500 cycles, so 80 allocating reads with dirty victims fill
// all 64 fill slots of slice 0 and queue the rest. V (one allowed way, set S)
// is then read by bypass reads of its 32 sectors, which queue behind them,
// written whole so that it holds 32 dirty sectors, and evicted by an
// allocating write of W. Its 32 write-backs fill the eviction buffer and are
// held behind the queued reads of their own sectors (section 12.3). A demand
// fill of X with its prefetch and a write of the prefetched sector follow,
// then 16 more allocations with dirty victims. Everything must complete.
int wb_behind_prefetch_full(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);
  one_way_partition(env);
  const unsigned slice = 0;
  const uint32_t set = 9;
  const std::vector<uint64_t> vw = same_set(env, slice, set, 3, 0x78000);
  const uint64_t victim = vw[0], newcomer = vw[1], prefetched = vw[2];
  std::vector<uint64_t> fillers;
  for (uint64_t sb : in_slice(env, slice, 400, 0x78000))
    if (place(sb, env.set_w()).set != set && fillers.size() < 100) fillers.push_back(sb);

  // dirty residents in the other sets
  for (size_t index = 0; index < fillers.size(); index += 4) {
    std::vector<TxnPtr> writes;
    for (size_t part = index; part < index + 4 && part < fillers.size(); ++part) {
      writes.push_back(full_write(env, sector_addr(fillers[part], 3), WRITE_ALLOC, 0, 1));
      env.submit(part % 4, writes.back());
    }
    wait_all(env, writes, 20000, "the dirty residents");
  }
  settle(env);
  const uint32_t evictions = env.slice_counter(slice, reg::SL_EVICT);

  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).read_latency = [](uint64_t) {
    return 2500u;
  };

  std::vector<TxnPtr> all;
  auto launch = [&](unsigned port, const TxnPtr& txn) {
    env.submit(port, txn);
    all.push_back(txn);
  };
  const std::vector<uint64_t> fresh = in_slice(env, slice, 500, 0x7C000);
  size_t next = 0;
  auto allocations = [&](unsigned count) {
    for (unsigned index = 0; index < count; ++index) {
      while (place(fresh[next], env.set_w()).set == set) ++next;
      launch(2 + index % 2, sector_read(sector_addr(fresh[next++], 7), READ_ALLOC, 0, 4));
    }
  };

  allocations(80);
  env.step(400);
  for (unsigned sector = 0; sector < 32; ++sector)
    launch(1, sector_read(sector_addr(victim, sector), NO_ALLOC, 0, 5));
  env.step(200);
  for (unsigned sector = 0; sector < 32; ++sector)
    launch(0, full_write(env, sector_addr(victim, sector), WRITE_ALLOC, ONE_WAY, 6));
  env.step(600);
  launch(0, full_write(env, sector_addr(newcomer, 0), WRITE_ALLOC, ONE_WAY, 7));
  env.step(300);
  launch(1, sector_read(sector_addr(prefetched, 4), READ_ALLOC, 0, 8));
  env.step(60);
  launch(3, full_write(env, sector_addr(prefetched, 5), NO_ALLOC, 0, 9));
  allocations(16);

  const int64_t start = env.cycle();
  const bool done = wait_all(env, all, 200000, "every request of the stall case");
  std::printf("write-back behind queued reads: %zu requests %s after %lld cycles, %u evictions\n",
              all.size(), done ? "completed" : "still open",
              static_cast<long long>(env.cycle() - start),
              env.slice_counter(slice, reg::SL_EVICT) - evictions);
  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).read_latency = nullptr;
  if (!done) return env.finish();
  expect_true(env, env.slice_counter(slice, reg::SL_EVICT) - evictions >= 32,
                      "only %u evictions, the fills did not replace dirty victims",
                      env.slice_counter(slice, reg::SL_EVICT) - evictions);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Error log
// =============================================================================

// Two failing far reads of slice 0 whose data arrive back to back, two
// failing far writes answered back to back, and far read errors of both
// slices in one cycle followed by another. Each counter must count every
// event, and the log must keep the first with overflow set.
int err_log_same_source(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  env.expect_errors = true;
  const std::vector<uint64_t> sbs = in_slice(env, 0, 4, 0x88000);
  const uint64_t first = sector_addr(sbs[0], 2), second = sector_addr(sbs[1], 2);

  env.far(0).settings().interleave = false;
  env.far(0).read_latency = [&](uint64_t sector) {
    return sector == first ? 300u : sector == second ? 301u : 0u;
  };
  env.far(0).fail_read(first, false);
  env.far(0).fail_read(second, true);
  TxnPtr one = sector_read(first, NO_ALLOC, 0, 2), two = sector_read(second, NO_ALLOC, 0, 3);
  one->may_fail = two->may_fail = true;
  env.submit(0, one);
  env.submit(1, two);
  wait_all(env, {one, two}, 20000, "the two failing bypass reads");
  env.far(0).read_latency = nullptr;
  expect_true(env, every_resp(*one, RESP_SLVERR) && every_resp(*two, RESP_SLVERR),
                      "failing bypass reads not answered SLVERR");
  env.step(50);
  expect_counter(env, reg::ERR_CNT_FAR_RD, 2, "ERR_CNT_FAR_RD");
  LogEntry log = read_log(env);
  expect_true(env, log.valid && log.overflow && log.kind == reg::ERR_FAR_READ &&
                          log.unit == 0 && log.addr == first &&
                          log.set == place(sbs[0], env.set_w()).set,
                      "log after two far read errors: valid %d overflow %d kind %u unit %u addr "
                      "0x%llx, expected the first at 0x%llx with overflow",
                      log.valid, log.overflow, log.kind, log.unit,
                      static_cast<unsigned long long>(log.addr),
                      static_cast<unsigned long long>(first));
  clear_log(env);
  log = read_log(env);
  expect_true(env, !log.valid && !log.overflow, "log not cleared by writing valid");

  // write-arounds answered SLVERR back to back
  std::vector<uint64_t> order;
  env.far(0).on_response = [&](uint64_t addr, unsigned, uint8_t resp) {
    if (resp != RESP_OKAY) order.push_back(addr);
  };
  env.far(0).settings().write_latency = 200;
  const uint64_t third = sector_addr(sbs[2], 4), fourth = sector_addr(sbs[3], 4);
  env.far(0).fail_write(third);
  env.far(0).fail_write(fourth);
  TxnPtr three = full_write(env, third, NO_ALLOC, 0, 4), four = full_write(env, fourth, NO_ALLOC, 0, 5);
  env.submit(2, three);
  env.submit(3, four);
  wait_all(env, {three, four}, 20000, "the two write-arounds");
  env.run_until([&] { return order.size() >= 2; }, 20000, "the two failing far writes");
  env.far(0).on_response = nullptr;
  env.step(50);
  expect_counter(env, reg::ERR_CNT_FAR_WR, 2, "ERR_CNT_FAR_WR");
  log = read_log(env);
  const uint64_t earlier = order.empty() ? 0 : order[0];
  expect_true(env, log.valid && log.overflow && log.kind == reg::ERR_FAR_WRITE &&
                          log.addr == earlier,
                      "log after two far write errors: valid %d overflow %d kind %u addr 0x%llx, "
                      "expected the first at 0x%llx with overflow",
                      log.valid, log.overflow, log.kind, static_cast<unsigned long long>(log.addr),
                      static_cast<unsigned long long>(earlier));
  env.far(0).settings().write_latency = 0;
  clear_log(env);

  // far read errors of both slices in one cycle, and a second one of slice 0
  // two cycles later while the first events may still wait for the log
  const uint64_t other = sector_addr(in_slice(env, 1, 1, 0x88100)[0], 6);
  const uint64_t fifth = sector_addr(sbs[0], 9), sixth = sector_addr(sbs[1], 9);
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).settings().interleave = false;
    env.far(port).read_latency = [&](uint64_t sector) {
      return sector == fifth || sector == other ? 400u : sector == sixth ? 401u : 0u;
    };
  }
  env.far(0).fail_read(fifth, false);
  env.far(0).fail_read(sixth, false);
  env.far(1).fail_read(other, false);
  std::vector<TxnPtr> reads = {sector_read(fifth, NO_ALLOC, 0, 6), sector_read(other, NO_ALLOC, 0, 7),
                               sector_read(sixth, NO_ALLOC, 0, 8)};
  for (unsigned index = 0; index < reads.size(); ++index) {
    reads[index]->may_fail = true;
    env.submit(index, reads[index]);
  }
  wait_all(env, reads, 20000, "three failing bypass reads");
  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).read_latency = nullptr;
  env.step(50);
  expect_counter(env, reg::ERR_CNT_FAR_RD, 5, "ERR_CNT_FAR_RD");
  log = read_log(env);
  expect_true(env, log.valid && log.overflow && log.kind == reg::ERR_FAR_READ &&
                  (log.addr == fifth || log.addr == other),
              "log after three far read errors: valid %d overflow %d kind %u addr 0x%llx, "
              "expected 0x%llx or 0x%llx with overflow",
              log.valid, log.overflow, log.kind, static_cast<unsigned long long>(log.addr),
              static_cast<unsigned long long>(fifth), static_cast<unsigned long long>(other));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// ERR_INJ_TAG.arm stays set while the slice writes no tag entry, and clears
// once the corrupted entry is written. The corruption must land in that
// entry, which a later read finds.
int err_inj_tag_arm_hold(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const uint64_t sb = in_slice(env, 1, 1, 0x8C000)[0];
  perform(env, 0, full_write(env, sector_addr(sb, 1), WRITE_ALLOC));
  settle(env);

  env.apb_write(reg::ERR_INJ_TAG, 1u | (1u << 4));
  unsigned armed = 0;
  for (unsigned poll = 0; poll < 40; ++poll) {
    armed += env.apb_read(reg::ERR_INJ_TAG) & 1;
    env.step(20);
  }
  expect_true(env, armed == 40, "ERR_INJ_TAG.arm read clear %u times of 40 with no tag write",
                      40 - armed);

  // a read hit writes no tag entry
  perform(env, 1, sector_read(sector_addr(sb, 1), NO_ALLOC, 0, 2));
  expect_true(env, env.apb_read(reg::ERR_INJ_TAG) & 1, "ERR_INJ_TAG.arm cleared by a read hit");

  perform(env, 0, full_write(env, sector_addr(sb, 2), NO_ALLOC));
  env.step(50);
  expect_true(env, !(env.apb_read(reg::ERR_INJ_TAG) & 1),
                      "ERR_INJ_TAG.arm still set after the tag write");
  perform(env, 2, sector_read(sector_addr(sb, 1), NO_ALLOC, 0, 3));
  expect_counter(env, reg::ERR_CNT_TAG_CE, 1, "ERR_CNT_TAG_CE");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Review of the pipeline for 450 MHz
// =============================================================================

// One allowed way holds X with sector 5 present and clean. A write hit of
// X sector 5 (full or partial) meets, at offsets of -4 to +10 cycles, an
// allocating read of Z that evicts X, or a range clean of X. In the mirror
// case a read hit of X sector 5 meets an allocating full write of Z sector 5.
// The write-back must carry the write's data, the read must return X's data,
// and the final clean must leave the write in far memory.
int dr20_evict_read_after_write(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  const std::vector<uint64_t> pool = same_set(env, 0, 9, 120, 0x90000);
  size_t next = 0;
  unsigned trials = 0;

  for (unsigned variant = 0; variant < 4; ++variant) {
    for (int offset = -4; offset <= 10; offset += 2) {
      const uint64_t x = pool[next++], z = pool[next++];
      const uint64_t sector = sector_addr(x, 5);
      perform(env, 0, sector_read(sector, READ_ALLOC, ONE_WAY, 1));
      settle(env, 100);

      TxnPtr first, second;
      switch (variant) {
        case 0:
          first  = full_write(env, sector, NO_ALLOC, ONE_WAY, 2);
          second = sector_read(sector_addr(z, 1), READ_ALLOC, ONE_WAY, 3);
          break;
        case 1:
          first = full_write(env, sector, NO_ALLOC, ONE_WAY, 2);
          first->wstrb[0] = 0x00FFFF0F;
          second = sector_read(sector_addr(z, 1), READ_ALLOC, ONE_WAY, 3);
          break;
        case 2:
          first  = sector_read(sector, NO_ALLOC, ONE_WAY, 2);
          second = full_write(env, sector_addr(z, 5), WRITE_ALLOC, ONE_WAY, 3);
          break;
        default:
          first  = full_write(env, sector, NO_ALLOC, ONE_WAY, 2);
          second = nullptr;
          env.maint_range(x, x);
          break;
      }
      auto launch_second = [&] {
        if (second) {
          env.submit(1, second);
        } else {
          env.apb_start(true, reg::MAINT_CMD, 0x5);
        }
      };
      if (offset < 0) {
        launch_second();
        env.step(-offset);
        env.submit(0, first);
      } else {
        env.submit(0, first);
        env.step(offset);
        launch_second();
      }
      std::vector<TxnPtr> both = {first};
      if (second) both.push_back(second);
      wait_all(env, both, 40000, "the two requests");
      if (!second) env.maint_wait(100000);
      settle(env, 200);

      // the new data is seen from another port, and from far memory after
      // the superblock leaves the cache
      perform(env, 2, sector_read(sector, NO_ALLOC, 0, 4));
      ++trials;
    }
  }
  std::printf("DR-20: %u trials of a write or read hit meeting an eviction or clean\n", trials);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Y (one allowed way, dirty) is evicted while far writes take 3,000 cycles,
// and R1 (allocating read of Y), W2 (write of Y, no hint) and R3 (read of Y)
// wait on the victim. Meanwhile 0 to 48 allocations with dirty victims in
// other sets use up the eviction credits, so that R1's replay, a miss that
// needs a dirty victim, may be cancelled. Every request must complete, and
// reads of Y after W2's B must return W2's data.
int dr21_replay_cancel_order(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  one_way_partition(env);
  const unsigned slice = 0;
  const uint32_t set = 11;
  const std::vector<uint64_t> pool = same_set(env, slice, set, 40, 0x98000);
  std::vector<uint64_t> others;
  for (uint64_t sb : in_slice(env, slice, 2000, 0x9C000))
    if (place(sb, env.set_w()).set != set) others.push_back(sb);
  size_t next = 0, next_other = 0;

  // dirty residents everywhere else
  for (unsigned index = 0; index < 124; ++index)
    perform(env, index % 4, full_write(env, sector_addr(others[next_other++], 2), WRITE_ALLOC));
  const uint64_t first_y = pool[next++];
  perform(env, 0, full_write(env, sector_addr(first_y, 0), WRITE_ALLOC, ONE_WAY));
  settle(env);
  uint64_t resident = first_y;

  unsigned trials = 0;
  for (unsigned flood : {0u, 8u, 16u, 32u, 48u}) {
    for (int gap = 0; gap <= 4; gap += 2) {
      const uint64_t y = resident, x = pool[next++];
      for (unsigned port = 0; port < FAR_PORTS; ++port)
        env.far(port).settings().write_latency = 3000;

      std::vector<TxnPtr> all;
      all.push_back(full_write(env, sector_addr(x, 0), WRITE_ALLOC, ONE_WAY, 1));
      env.submit(0, all.back());
      env.step(30);
      TxnPtr r1 = sector_read(sector_addr(y, 0), READ_ALLOC, ONE_WAY, 2);
      TxnPtr w2 = full_write(env, sector_addr(y, 1), NO_ALLOC, 0, 3);
      TxnPtr r3 = sector_read(sector_addr(y, 1), NO_ALLOC, 0, 4);
      env.submit(1, r1);
      env.step(gap);
      env.submit(2, w2);
      env.step(gap);
      env.submit(3, r3);
      all.insert(all.end(), {r1, w2, r3});
      for (unsigned count = 0; count < flood; ++count) {
        TxnPtr fill = full_write(env, sector_addr(others[next_other++ % others.size()], 2),
                                 WRITE_ALLOC, 0, 5);
        if (env.submit(count % 4, fill)) all.push_back(fill);
      }
      env.step(200);
      for (unsigned port = 0; port < FAR_PORTS; ++port)
        env.far(port).settings().write_latency = 0;
      wait_all(env, all, 60000, "the waiting requests and the allocations");
      perform(env, 0, sector_read(sector_addr(y, 1), NO_ALLOC, 0, 6));
      settle(env, 100);
      resident = env.ref().superblock(y) && env.ref().superblock(y)->resident ? y : x;
      ++trials;
    }
  }
  std::printf("DR-21: %u trials of replays behind a victim with eviction credits used up\n",
              trials);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Resident superblocks of one slice, outside one set, read by ports 1 to 3
// in a loop so that the slice looks up in most cycles
struct BusySlice {
  std::vector<uint64_t> sbs;
  std::array<uint64_t, HOST_PORTS> next{};
  std::vector<TxnPtr> reads;

  void prepare(Env& env, unsigned slice, uint32_t skip_set, uint64_t from) {
    for (uint64_t sb : in_slice(env, slice, 200, from))
      if (place(sb, env.set_w()).set != skip_set && sbs.size() < 8) sbs.push_back(sb);
    for (uint64_t sb : sbs)
      for (unsigned sector = 0; sector < 32; sector += 8)
        perform(env, 1, make_write(sector_addr(sb, sector), 15, 5, BURST_INCR, 1, WRITE_ALLOC,
                                   env.random()));
  }

  void feed(Env& env) {
    for (unsigned port = 1; port < HOST_PORTS; ++port) {
      while (env.host(port).queued() < 3) {
        const uint64_t sb = sbs[(next[port] + port) % sbs.size()];
        reads.push_back(sector_read(sector_addr(sb, (next[port] * 7 + port) % 32), NO_ALLOC, 0,
                                    8 + port));
        env.submit(port, reads.back());
        ++next[port];
      }
    }
  }
};

// X holds dirty sector 3. With a double tag injection armed, port 0 writes
// sectors 7 to 30 of X back to back while ports 1 to 3 keep the slice busy,
// so X's entry drains rarely and the corrupted drain may leave a good entry
// in the update buffer over a bad RAM word. A lookup that forwards the
// entry must not report the error. An error that a lookup does find costs
// X's dirty data (E2), so every sector written before it is taken as lost.
// ERR_CNT_TAG_UE must equal the SLVERR responses to X.
int dr22_tag_ue_stale_word(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 0;
  BusySlice busy;
  busy.prepare(env, slice, ~0u, 0xA1000);
  settle(env);

  // six superblocks in sets that the busy reads leave alone
  std::set<uint32_t> taken;
  for (uint64_t sb : busy.sbs) taken.insert(place(sb, env.set_w()).set);
  std::vector<uint64_t> candidates;
  for (uint64_t sb : in_slice(env, slice, 400, 0xA0000)) {
    const uint32_t set = place(sb, env.set_w()).set;
    if (candidates.size() < 6 && taken.insert(set).second) candidates.push_back(sb);
  }
  if (!expect_true(env, candidates.size() == 6, "only %zu free sets for X", candidates.size()))
    return env.finish();

  unsigned errors_seen = 0;
  for (unsigned round = 0; round < 6; ++round) {
    const uint64_t x = candidates[round];
    perform(env, 0, full_write(env, sector_addr(x, 3), WRITE_ALLOC));
    settle(env, 100);
    const uint32_t ue_before = env.apb_read(reg::ERR_CNT_TAG_UE);
    env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4) | 0x100u);

    std::vector<TxnPtr> writes;
    env.on_cycle = [&] { busy.feed(env); };
    for (unsigned sector = 7; sector < 31; ++sector) {
      TxnPtr write = full_write(env, sector_addr(x, sector), NO_ALLOC, 0, 0x21);
      write->may_fail = true;
      writes.push_back(write);
      env.submit(0, write);
      env.step(round % 3);
    }
    wait_all(env, writes, 40000, "the writes to X");
    env.on_cycle = nullptr;
    env.drain();

    // a write answered SLVERR found the error and was dropped, and the
    // writes before it were lost with the way
    std::vector<unsigned> lost = {3};
    bool found = false;
    unsigned responses = 0;
    for (unsigned index = 0; index < writes.size(); ++index) {
      if (writes[index]->bresp != RESP_OKAY) {
        ++responses;
        found = true;
        lost.push_back(7 + index);
        continue;
      }
      if (!found) lost.push_back(7 + index);
    }
    if (found)
      for (unsigned sector : lost) env.ref().lose(sector_addr(x, sector), env.cycle());

    // reads of every sector, each one that finds the error losing the rest
    std::vector<unsigned> sectors = {3};
    for (unsigned sector = 7; sector < 31; ++sector) sectors.push_back(sector);
    for (unsigned sector : sectors) {
      TxnPtr read = sector_read(sector_addr(x, sector), NO_ALLOC, 0, 0x22);
      read->may_fail = true;
      perform(env, 0, read);
      if (every_resp(*read, RESP_OKAY)) continue;
      ++responses;
      expect_true(env, !found, "round %u: a second tag error found in X", round);
      found = true;
      for (unsigned other : lost) env.ref().lose(sector_addr(x, other), env.cycle());
      for (unsigned index = 0; index < writes.size(); ++index)
        if (writes[index]->bresp == RESP_OKAY) env.ref().lose(sector_addr(x, 7 + index), env.cycle());
    }
    const uint32_t ue = env.apb_read(reg::ERR_CNT_TAG_UE) - ue_before;
    expect_true(env, ue == responses, "round %u: ERR_CNT_TAG_UE rose by %u, %u responses to X "
                "were SLVERR", round, ue, responses);
    expect_true(env, ue <= 1, "round %u: %u tag errors found in one injection", round, ue);
    errors_seen += ue;
    env.checker().note("round %u: %s", round, ue ? "the error was found by a lookup of the RAM "
                       "word" : "the error was never found");
    settle(env, 100);
  }
  std::printf("DR-22: %u of 6 injections found by a lookup\n", errors_seen);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A stuck tag bit emulated by re-arming a single-bit injection before each of
// 50 reads of X, whose corrected write-back then drains with a new flip.
// Ports 1 to 3 read other sets of the slice throughout. Each read of X must
// return its data with OKAY, and count one lookup and one CE, and the other
// ports' reads must keep completing.
int dr23_tag_ce_stuck_bit(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 1;
  const uint64_t x = in_slice(env, slice, 1, 0xA8000)[0];
  BusySlice busy;
  busy.prepare(env, slice, place(x, env.set_w()).set, 0xA9000);
  perform(env, 0, full_write(env, sector_addr(x, 0), WRITE_ALLOC));
  settle(env);

  // the first corruption comes with a write of X
  env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4));
  perform(env, 0, full_write(env, sector_addr(x, 1), NO_ALLOC));
  env.step(50);

  const uint32_t lookups = env.slice_counter(slice, reg::SL_LOOKUP);
  const uint32_t corrected = env.apb_read(reg::ERR_CNT_TAG_CE);
  busy.reads.clear();
  env.on_cycle = [&] { busy.feed(env); };
  int64_t worst = 0;
  for (unsigned count = 0; count < 50; ++count) {
    env.run_until([&] { return !(env.apb_read(reg::ERR_INJ_TAG) & 1); }, 2000,
                  "ERR_INJ_TAG.arm to clear");
    env.apb_write(reg::ERR_INJ_TAG, 1u | (slice << 4));
    TxnPtr read = sector_read(sector_addr(x, count % 2), NO_ALLOC, 0, 0x31);
    read->may_fail = true;
    perform(env, 0, read);
    expect_true(env, every_resp(*read, RESP_OKAY), "read %u of X not answered OKAY", count);
    worst = std::max(worst, read->done_cycle - read->addr_cycle);
  }
  env.on_cycle = nullptr;
  env.drain();
  env.step(50);

  int64_t other_worst = 0;
  for (const TxnPtr& read : busy.reads)
    if (read->done) other_worst = std::max(other_worst, read->done_cycle - read->addr_cycle);
  const uint32_t lookup_rise = env.slice_counter(slice, reg::SL_LOOKUP) - lookups;
  const uint32_t ce_rise = env.apb_read(reg::ERR_CNT_TAG_CE) - corrected;
  std::printf("DR-23: 50 reads of X with a re-armed tag CE, %u lookups for them and %zu other "
              "reads, %u CE counted, slowest read of X %lld cycles, of the others %lld\n",
              lookup_rise, busy.reads.size(), ce_rise, static_cast<long long>(worst),
              static_cast<long long>(other_worst));
  expect_true(env, lookup_rise == 50 + busy.reads.size(), "SL_LOOKUP rose by %u for 50 reads of "
              "X and %zu other reads", lookup_rise, busy.reads.size());
  expect_true(env, ce_rise == 50, "ERR_CNT_TAG_CE rose by %u for 50 reads of X", ce_rise);
  expect_true(env, other_worst <= 400, "a read of another set took %lld cycles",
              static_cast<long long>(other_worst));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Pipeline model counterexamples
// =============================================================================

// Two lookups of one set whose tag writes matter, at gaps of -3 to +6 cycles
// between their submissions: a write hit that sets a new dirty bit of X, then
// a read of that sector or a write of another sector of X; and two allocating
// writes of new superblocks into one full set
int model_p8_s1_tag_forward(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 0;
  const uint32_t set = 6;
  const std::vector<uint64_t> pool = same_set(env, slice, set, 80, 0xB0000);
  size_t next = 0;
  unsigned trials = 0;

  for (int gap = -3; gap <= 6; ++gap) {
    for (unsigned variant = 0; variant < 3; ++variant) {
      std::vector<TxnPtr> pair;
      if (variant < 2) {
        const uint64_t x = pool[next++];
        for (unsigned sector = 3; sector < 6; ++sector)
          perform(env, 0, sector_read(sector_addr(x, sector), READ_ALLOC, 0, 1));
        settle(env, 100);
        pair.push_back(full_write(env, sector_addr(x, 3), NO_ALLOC, 0, 2));
        pair.push_back(variant == 0 ? sector_read(sector_addr(x, 3), NO_ALLOC, 0, 3)
                                    : full_write(env, sector_addr(x, 4), NO_ALLOC, 0, 3));
      } else {
        for (unsigned count = 0; count < 4; ++count)
          perform(env, count, full_write(env, sector_addr(pool[next++], 1), WRITE_ALLOC, 0, 1));
        settle(env, 100);
        pair.push_back(full_write(env, sector_addr(pool[next++], 2), WRITE_ALLOC, 0, 2));
        pair.push_back(full_write(env, sector_addr(pool[next++], 2), WRITE_ALLOC, 0, 3));
      }
      if (gap < 0) {
        env.submit(1, pair[1]);
        env.step(-gap);
        env.submit(0, pair[0]);
      } else {
        env.submit(0, pair[0]);
        env.step(gap);
        env.submit(1, pair[1]);
      }
      wait_all(env, pair, 40000, "the two lookups of one set");
      settle(env, 100);
      for (const TxnPtr& txn : pair)
        perform(env, 2, sector_read(txn->addr, NO_ALLOC, 0, 4));
      ++trials;
    }
  }
  std::printf("P8: %u trials of two lookups of one set\n", trials);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// A set of four dirty ways, two allocating writes into it at gaps of 0 to 6
// cycles from two ports, then a third. Each new superblock must land in the
// way that the tree gives, for the order in which the two arrived.
int model_p10_plru_forward(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> pool = same_set(env, 1, 17, 60, 0xB8000);
  size_t next = 0;
  TreeLru tree;
  auto dirty_sector = [&](uint64_t sb) { return sector_addr(sb, unsigned(sb % 32)); };
  for (unsigned way = 0; way < 4; ++way) {
    perform(env, 0, full_write(env, dirty_sector(pool[next++]), WRITE_ALLOC));
    tree.touch(way);
  }
  settle(env);

  unsigned trials = 0;
  for (unsigned gap = 0; gap <= 6 && next + 3 <= pool.size(); ++gap) {
    const uint64_t a = pool[next++], b = pool[next++], c = pool[next++];
    TxnPtr first = full_write(env, dirty_sector(a), WRITE_ALLOC, 0, 2);
    TxnPtr second = full_write(env, dirty_sector(b), WRITE_ALLOC, 0, 3);
    env.submit(0, first);
    env.step(gap);
    env.submit(1, second);
    wait_all(env, {first, second}, 40000, "the two allocations");
    settle(env);
    const int way_a = way_holding(env, dirty_sector(a));
    const int way_b = way_holding(env, dirty_sector(b));

    // either arrival order, with the first allocation's way owned
    bool matched = false;
    TreeLru after;
    for (unsigned order = 0; order < 2 && !matched; ++order) {
      TreeLru model = tree;
      const unsigned one = model.victim(0xF);
      model.touch(one);
      const unsigned two = model.victim(0xF & ~(1u << one));
      model.touch(two);
      const int want_a = order == 0 ? int(one) : int(two);
      const int want_b = order == 0 ? int(two) : int(one);
      if (way_a == want_a && way_b == want_b) {
        matched = true;
        after = model;
      }
    }
    expect_true(env, matched, "gap %u: new superblocks in ways %d and %d, not a tree order", gap,
                way_a, way_b);
    if (!matched) break;
    tree = after;

    const unsigned third = tree.victim(0xF);
    perform(env, 2, full_write(env, dirty_sector(c), WRITE_ALLOC, 0, 4));
    settle(env);
    expect_true(env, way_holding(env, dirty_sector(c)) == int(third),
                "gap %u: third superblock in way %d, the tree gives way %u", gap,
                way_holding(env, dirty_sector(c)), third);
    tree.touch(third);
    ++trials;
  }
  std::printf("P10: %u trials of back-to-back allocations in one set\n", trials);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Write hits that set new dirty bits of X at gaps of 0 to 5 cycles while
// three ports keep the slice busy, so X's entry drains only in idle cycles,
// then a range clean of X. Every dirty sector must be written back exactly
// once, and far memory must then equal the model.
int model_p11_drain_merge(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const unsigned slice = 1;
  const uint64_t x0 = in_slice(env, slice, 1, 0xC0000)[0];
  BusySlice busy;
  busy.prepare(env, slice, place(x0, env.set_w()).set, 0xC1000);
  std::set<uint32_t> taken;
  for (uint64_t sb : busy.sbs) taken.insert(place(sb, env.set_w()).set);
  std::vector<uint64_t> targets;
  for (uint64_t sb : in_slice(env, slice, 400, 0xC0000))
    if (targets.size() < 6 && !taken.count(place(sb, env.set_w()).set)) targets.push_back(sb);
  settle(env);

  std::map<uint64_t, unsigned> written;
  env.far(slice).on_response = [&](uint64_t addr, unsigned beats, uint8_t) {
    for (unsigned sector = 0; sector < beats / 2; ++sector) ++written[addr + 64 * sector];
  };
  unsigned trials = 0;
  for (size_t round = 0; round < targets.size(); ++round) {
    const uint64_t x = targets[round];
    for (unsigned sector = 0; sector < 32; sector += 8)
      perform(env, 0, sector_read(sector_addr(x, sector), READ_ALLOC, 0, 1));
    for (unsigned sector = 0; sector < 32; ++sector)
      perform(env, 0, sector_read(sector_addr(x, sector), NO_ALLOC, 0, 1));
    settle(env, 100);

    env.on_cycle = [&] { busy.feed(env); };
    std::vector<TxnPtr> writes;
    std::vector<unsigned> dirty;
    for (unsigned count = 0; count < 12; ++count) {
      const unsigned sector = (count * 5 + round) % 32;
      dirty.push_back(sector);
      writes.push_back(full_write(env, sector_addr(x, sector), NO_ALLOC, 0, 2));
      env.submit(0, writes.back());
      env.step((count + round) % 6);
    }
    wait_all(env, writes, 40000, "the write hits of X");
    env.on_cycle = nullptr;
    env.drain();

    written.clear();
    env.maint_range(x, x);
    if (env.maint_start(false, true) >= 0) env.maint_wait(100000);
    env.step(100);
    std::sort(dirty.begin(), dirty.end());
    dirty.erase(std::unique(dirty.begin(), dirty.end()), dirty.end());
    for (unsigned sector : dirty)
      expect_true(env, written[sector_addr(x, sector)] == 1,
                  "round %zu: dirty sector %u of X written back %u times by the clean", round,
                  sector, written[sector_addr(x, sector)]);
    unsigned total = 0;
    for (const auto& [addr, count] : written) total += count;
    expect_true(env, total == dirty.size(), "round %zu: the clean wrote %u sectors for %zu dirty",
                round, total, dirty.size());
    ++trials;
  }
  env.far(slice).on_response = nullptr;
  std::printf("P11: %u rounds of write hits merging in the update buffer\n", trials);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Fill write gate per channel (DR-28)
// =============================================================================

// Sixteen resident superblocks on channel A of slice 0, one per bank, take a
// steady stream of partial-word write hits from three ports, so channel A
// always holds read-merge-writes and queued merged writes. Single allocating
// reads of fresh superblocks on channel B, the slice's other channel, are
// dropped into that stream. The WR of each fill must follow the last R beat
// of its far read within 64 cycles (section 5.7), which holds only if the
// fill's order gate leaves channel A's queue and merge slots out.
int dr28_fill_gate_per_channel(Env& env) {
  constexpr unsigned SAMPLES    = 24;
  constexpr int64_t  BOUND      = 64;
  constexpr unsigned MERGE_SBS  = 16;
  constexpr unsigned OPEN_LIMIT = 24;
  constexpr int64_t  T_RFCAB    = 160;
  constexpr unsigned channel_a  = 0;
  constexpr unsigned channel_b  = 1;

  if (!begin(env)) return env.finish();
  fill_bound_setup(env, 100);

  // One superblock per set of channel A, and probes at most two to a set of B
  std::vector<uint64_t> merge_sbs, probe_sbs;
  std::set<uint32_t> merge_sets;
  std::map<uint32_t, unsigned> probe_sets;
  for (uint64_t sb = 0x5000; merge_sbs.size() < MERGE_SBS || probe_sbs.size() < SAMPLES; ++sb) {
    const Placement where = place(sb, env.set_w());
    if (where.slice != 0) continue;
    if (where.channel == channel_a && merge_sbs.size() < MERGE_SBS &&
        merge_sets.insert(where.set).second)
      merge_sbs.push_back(sb);
    if (where.channel == channel_b && probe_sbs.size() < SAMPLES && probe_sets[where.set] < 2) {
      ++probe_sets[where.set];
      probe_sbs.push_back(sb);
    }
  }

  // Merge targets written whole, so every sector is present
  std::vector<TxnPtr> fills;
  for (size_t index = 0; index < merge_sbs.size(); ++index) {
    TxnPtr txn = make_write(sector_addr(merge_sbs[index], 0), 63, 5, BURST_INCR, 1, WRITE_ALLOC,
                            env.random());
    env.submit(index % HOST_PORTS, txn);
    fills.push_back(txn);
  }
  wait_all(env, fills, 60000, "the merge targets to be written");
  settle(env);
  std::set<unsigned> merge_banks;
  for (uint64_t sb : merge_sbs) {
    const int way = way_holding(env, sector_addr(sb, 31));
    if (expect_true(env, way >= 0, "merge target 0x%llx not found in DRAM",
                    static_cast<unsigned long long>(sb)))
      merge_banks.insert(place(sb, env.set_w()).bank(unsigned(way)));
  }
  expect_true(env, merge_banks.size() == MERGE_SBS, "merge targets use %zu banks",
              merge_banks.size());

  // Far read of the probe, done when its last R beat is taken
  FarProbe probe(env);
  int64_t  probe_ready = -1;

  // Channel commands: merges on A as RD less WR, and B's fill WR
  int64_t  a_reads = 0, a_writes = 0, a_pending = 0;
  int64_t  b_write = -1;
  bool     b_refresh = false, b_other = false;
  bool     streaming = true;
  unsigned cursor[HOST_PORTS] = {};

  env.on_cycle = [&] {
    const DramPins& a_pins = env.dram_pins(channel_a);
    if (a_pins.cmd == DRAM_RD) ++a_reads;
    if (a_pins.cmd == DRAM_WR) ++a_writes;

    if (probe_ready < 0 && probe.done()) {
      probe_ready = env.cycle();
      a_pending   = a_reads - a_writes;
      // a refresh just before the data may still hold the bank (section 5.7)
      b_refresh   = env.last_refresh(channel_b) >= probe_ready - T_RFCAB;
    }
    const DramPins& b_pins = env.dram_pins(channel_b);
    if (probe_ready >= 0 && b_write < 0) {
      if (b_pins.cmd == DRAM_REFAB || b_pins.cmd == DRAM_REFPB) b_refresh = true;
      if (b_pins.cmd == DRAM_RD) b_other = true;
      if (b_pins.cmd == DRAM_WR) {
        b_write = env.cycle();
        b_other = b_other || b_pins.col != sector_index_of(probe.sector());
      }
    }

    // Partial-word write hits, ports 1 to 3 on their own sectors
    if (!streaming) return;
    for (unsigned port = 1; port < HOST_PORTS; ++port) {
      HostPort& host = env.host(port);
      if (host.open_writes() + host.queued() >= OPEN_LIMIT) continue;
      const unsigned step   = cursor[port]++;
      const uint64_t sb     = merge_sbs[step % MERGE_SBS];
      const unsigned sector = 3 * ((step / MERGE_SBS) % 10) + port - 1;
      const unsigned beat   = (step / (10 * MERGE_SBS)) % 2;
      TxnPtr txn = make_write(sector_addr(sb, sector) + BEAT_BYTES * beat, 0, 5, BURST_INCR,
                              uint8_t(port), WRITE_ALLOC, env.random());
      txn->wstrb[0] = 0xFu << (8 * (step % 4) + 2 * (step % 3));
      env.submit(port, txn);
    }
  };

  env.step(3000);
  const int64_t rd_before = a_reads, wr_before = a_writes, start = env.cycle();
  unsigned measured = 0, over = 0, loaded = 0;
  int64_t  worst = 0;
  std::vector<int64_t> pending;
  for (unsigned sample = 0; sample < SAMPLES; ++sample) {
    probe.arm(sector_addr(probe_sbs[sample], (5 * sample) % SECTORS_PER_SB));
    probe_ready  = -1;
    b_write      = -1;
    b_refresh    = false;
    b_other      = false;
    TxnPtr read  = make_read(probe.sector(), 0, 5, BURST_INCR, 0xE0, READ_ALLOC);
    if (!env.checker().check(env.submit(0, read), "probe read not queued")) break;
    env.run_until([&] { return probe_ready >= 0; }, 20000, "the probe's far read");
    env.run_until([&] { return b_write >= 0; }, 20000, "the probe's fill write");
    env.run_until([&] { return read->done; }, 20000, "the probe read");
    expect_true(env, !b_other, "sample %u: channel %u issued another column command before "
                "the fill's WR", sample, channel_b);
    if (b_write < 0 || b_refresh || b_other) continue;
    const int64_t wait = b_write - probe_ready;
    ++measured;
    worst = std::max(worst, wait);
    if (wait > BOUND) ++over;
    pending.push_back(a_pending);
    if (a_pending >= 8) ++loaded;
    expect_true(env, wait <= BOUND, "sample %u: fill WR on channel %u %lld cycles after its far "
                "data, with %lld merges open on channel %u", sample, channel_b,
                static_cast<long long>(wait), static_cast<long long>(a_pending), channel_a);
    env.step(300 + 37 * sample);
  }

  streaming = false;
  env.on_cycle = nullptr;
  const int64_t span = env.cycle() - start;
  std::sort(pending.begin(), pending.end());
  std::printf("dr28_fill_gate_per_channel: %u samples, worst %lld cycles against %lld, %u over, "
              "channel %u merges open at the far data: median %lld, %u samples at 8 or more, "
              "%lld RD and %lld WR on it over %lld cycles\n",
              measured, static_cast<long long>(worst), static_cast<long long>(BOUND), over,
              channel_a, pending.empty() ? 0ll : static_cast<long long>(pending[pending.size() / 2]),
              loaded, static_cast<long long>(a_reads - rd_before),
              static_cast<long long>(a_writes - wr_before), static_cast<long long>(span));
  expect_true(env, measured >= SAMPLES / 2, "only %u samples without a refresh", measured);
  expect_true(env, loaded * 2 >= measured, "channel %u held 8 or more open merges in only %u of "
              "%u samples", channel_a, loaded, measured);
  settle(env);
  probe.remove();
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Forced refresh of a bank held for a fill (DR-30)
// =============================================================================

// A refresh interval of 200 cycles and ref_postpone 2 make a bank held for a
// fill run out of postponement within a few ticks, so it is refreshed by force
// (section 11.5). Each sample is one allocating read miss into a resident
// superblock of one channel, and every other sample also reads a present
// sector of it, which opens the row that the hold then keeps open. In the
// first part the far read of the miss is given the latency that brings its
// data a swept distance after the tick that takes the held bank to P + 1, as
// counted by the DRAM model at the AR, so the first forced refresh of the
// hold, which closes an open row, falls just before the data. In the second
// part far reads take 1,000 cycles and start at a swept distance from a
// tick, so the data meets later forced refreshes of the hold.
//
// The fill's WR must come within 64 cycles of its last R beat, or within
// 64 + T_REF when a forced refresh of the fill's bank started before that
// beat and had not ended (REFPB plus t_rfcpb) by then, or when a forced
// refresh of the fill's bank started between the data and the WR (section
// 5.7). Any other refresh before the data allows nothing more. A sample with
// only a refresh of another bank between the two events is outside the bound
// and is only counted. A REFPB or REFAB issued before the hold rose comes more
// than T_REF before the data here, so the second exception of 5.7 does not
// arise.
int dr30_fill_forced_refresh(Env& env) {
  constexpr unsigned AIMED       = 24;
  constexpr unsigned SAMPLES     = 40;
  constexpr int64_t  BOUND       = 64;
  constexpr unsigned LONG_READ   = 1000;
  constexpr unsigned T_REFI      = 200;
  constexpr unsigned POSTPONE    = 2;
  constexpr uint16_t T_REFI_REG  = reg::T_RCD + 4 * 13;
  constexpr unsigned CHANNEL     = 1;
  constexpr int64_t  HOLD_RISE   = 8;

  if (!begin(env)) return env.finish();
  fill_bound_setup(env, LONG_READ);

  // Refresh settings, written before the first tick and copied to the DRAM models
  expect_true(env, env.apb_write(reg::REF_CTRL, POSTPONE), "REF_CTRL write refused");
  expect_true(env, env.apb_write(T_REFI_REG, T_REFI), "T_REFI write refused");
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    DramTiming timing = env.dram(channel).timing();
    timing.t_refi     = T_REFI;
    env.dram(channel).set_timing(timing);
  }

  // T_REF of section 10.2
  const DramTiming& t = env.dram(CHANNEL).timing();
  const int64_t c_act = c_act_cycles(t);
  const int64_t t_ref = t_ref_cycles(t);
  const int64_t exception_bound = BOUND + t_ref;

  // Two resident superblocks of the channel in different sets
  std::vector<uint64_t> sbs;
  for (uint64_t sb : in_slice(env, 0, 64, 0x61000)) {
    const Placement where = place(sb, env.set_w());
    if (sbs.size() < 2 && where.channel == CHANNEL &&
        (sbs.empty() || where.set != place(sbs[0], env.set_w()).set))
      sbs.push_back(sb);
  }
  if (!expect_true(env, sbs.size() == 2, "no two superblocks on channel %u", CHANNEL))
    return env.finish();
  std::array<unsigned, 2> banks{};
  for (unsigned index = 0; index < 2; ++index) {
    perform(env, index, full_write(env, sector_addr(sbs[index], 0), WRITE_ALLOC));
    settle(env);
    const int way = way_holding(env, sector_addr(sbs[index], 0));
    if (!expect_true(env, way >= 0, "superblock 0x%llx not found in DRAM",
                     static_cast<unsigned long long>(sbs[index])))
      return env.finish();
    banks[index] = place(sbs[index], env.set_w()).bank(unsigned(way));
  }

  // Refreshes of the channel from the probe's far read to the fill's WR
  struct Refresh {
    int64_t at;
    int64_t start;  // the PRE that closed the held row, if any
    bool    own;
  };
  FarProbe             probe(env);
  std::vector<Refresh> refreshes;
  int64_t  tick_at = -1, ar_at = -1, data_at = -1, write_at = -1, bank_pre = -1;
  bool     pre_last = false, other_column = false;
  unsigned bank = 0, column = 0;
  unsigned refab_held = 0, unforced = 0;
  int      highest_debt = -100;

  // Ticks are seen as the DRAM model's debt sum rising by 16
  std::array<int, 16> debts{};
  int debt_sum = 0;
  auto read_debts = [&] {
    debt_sum = 0;
    for (unsigned index = 0; index < 16; ++index) {
      debts[index] = env.dram(CHANNEL).refresh_debt(index);
      debt_sum += debts[index];
    }
  };
  read_debts();

  // Aimed far latency: the data comes aim cycles after the forcing tick
  bool    aiming = false;
  int64_t aim    = 0;
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    env.far(port).read_latency = [&](uint64_t sector) -> unsigned {
      if (!aiming || sector != probe.sector() || tick_at < 0) return 0;
      const int owed  = env.dram(CHANNEL).refresh_debt(bank);
      const int ticks = std::max(1, int(POSTPONE) + 1 - owed);
      const int64_t forcing = tick_at + int64_t(ticks) * T_REFI;
      return unsigned(std::clamp<int64_t>(forcing + aim - env.cycle(), t_ref + 40, LONG_READ));
    };
  }

  env.on_cycle = [&] {
    const DramPins& pins = env.dram_pins(CHANNEL);
    const int sum_before = debt_sum, own_before = debts[bank];
    read_debts();
    const int  taken = pins.cmd == DRAM_REFAB ? 16 : pins.cmd == DRAM_REFPB ? 1 : 0;
    const bool tick  = debt_sum - sum_before + taken == 16;
    if (tick) tick_at = env.cycle();

    if (ar_at < 0 && probe.seen()) ar_at = env.cycle();
    if (data_at < 0 && probe.done()) data_at = env.cycle();
    if (ar_at < 0 || write_at >= 0) return;

    // A held bank is refreshed only when forced, and never by REFAB. A tick
    // on the edge of the REFPB counts first (section 11.4).
    const bool held = env.cycle() >= ar_at + HOLD_RISE && data_at < 0;
    const int  owed = own_before + (tick ? 1 : 0);
    if (held) highest_debt = std::max(highest_debt, debts[bank]);
    if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) {
      const bool own = pins.cmd == DRAM_REFPB && pins.bank == bank;
      const bool after_pre = own && pre_last && env.cycle() - bank_pre <= c_act;
      refreshes.push_back({env.cycle(), after_pre ? bank_pre : env.cycle(), own});
      if (held && pins.cmd == DRAM_REFAB) ++refab_held;
      if (held && own && owed < int(POSTPONE) + 1) {
        ++unforced;
        expect_true(env, false, "REFPB of held bank %u owing %d, forced only at %u", bank, owed,
                    POSTPONE + 1);
      }
    }
    if (pins.cmd != DRAM_NOP && pins.cmd != DRAM_REFAB && pins.bank == bank) {
      pre_last = pins.cmd == DRAM_PRE;
      if (pre_last) bank_pre = env.cycle();
    }
    if (pins.cmd == DRAM_PREA) {
      pre_last = true;
      bank_pre = env.cycle();
    }
    if (data_at >= 0 && pins.cmd == DRAM_RD) other_column = true;
    if (data_at >= 0 && pins.cmd == DRAM_WR) {
      write_at     = env.cycle();
      other_column = other_column || pins.bank != bank || pins.col != column;
    }
  };

  unsigned forced = 0, forced_open = 0, plain = 0, excluded = 0, own_after = 0;
  int64_t  worst_forced = -1, worst_open = -1, worst_plain = -1, worst_excluded = -1;
  int64_t  lead_min = INT64_MAX, lead_max = -1;
  for (unsigned sample = 0; sample < SAMPLES; ++sample) {
    const unsigned index  = (sample / 2) % 2;
    const unsigned sector = 1 + 2 * (sample / 4) + sample % 2;
    bank   = banks[index];
    column = sector;
    aiming = sample < AIMED;
    aim    = -20 + 10 * int64_t(sample / 2);
    probe.arm(sector_addr(sbs[index], sector));
    ar_at = data_at = write_at = bank_pre = -1;
    pre_last     = false;
    other_column = false;
    refreshes.clear();

    // the second part starts at a swept distance from a tick
    const int64_t mark = tick_at;
    env.run_until([&] { return tick_at != mark; }, 4 * T_REFI, "a refresh tick");
    env.step(aiming ? 20 : (sample - AIMED) * 23 % T_REFI);
    TxnPtr hit;
    if (sample % 2 == 0) {
      hit = sector_read(sector_addr(sbs[index], 0), NO_ALLOC, 0, 3);
      env.submit(1, hit);
    }
    TxnPtr miss = sector_read(probe.sector(), READ_ALLOC, 0, uint8_t(0x10 + sample % 8));
    if (!expect_true(env, env.submit(0, miss), "sample %u: miss not queued", sample)) break;
    env.run_until([&] { return write_at >= 0 && miss->done && (!hit || hit->done); },
                  3 * LONG_READ + 4000, "the fill's WR and the reads");
    if (write_at < 0 || data_at < 0) continue;
    expect_true(env, !other_column, "sample %u: channel %u issued another column command "
                "before the fill's WR", sample, CHANNEL);

    // Classify by the refreshes around the far data. A forced refresh that
    // ended before the data, or any other refresh before it, allows nothing.
    const int64_t wait = write_at - data_at;
    bool    exception = false, between = false, own_between = false, closed = false;
    int64_t lead = -1;
    for (const Refresh& refresh : refreshes) {
      if (refresh.own && refresh.start < data_at) {
        if (refresh.at + t.t_rfcpb <= data_at) continue;
        exception = true;
        closed    = refresh.start != refresh.at;
        lead      = data_at - refresh.start;
      } else if (refresh.at >= data_at) {
        between     = true;
        own_between = own_between || refresh.own;
      }
    }
    std::printf("sample %2u: far read %lld, bank %2u, row %s, fill WR %lld cycles after the far "
                "data, %s\n", sample, static_cast<long long>(data_at - ar_at), bank,
                hit ? "opened" : "left", static_cast<long long>(wait),
                exception ? (closed ? "forced refresh with PRE under way at the data"
                                    : "forced refresh under way at the data")
                          : between ? "refresh after the data" : "no refresh in reach");
    if (exception) {
      ++forced;
      worst_forced = std::max(worst_forced, wait);
      if (closed) {
        ++forced_open;
        worst_open = std::max(worst_open, wait);
      }
      lead_min = std::min(lead_min, lead);
      lead_max = std::max(lead_max, lead);
      expect_true(env, wait <= exception_bound, "sample %u: fill WR on bank %u %lld cycles after "
                  "its far data, with a forced refresh started %lld cycles before it, bound %lld",
                  sample, bank, static_cast<long long>(wait), static_cast<long long>(lead),
                  static_cast<long long>(exception_bound));
    } else if (between) {
      ++excluded;
      worst_excluded = std::max(worst_excluded, wait);
      if (own_between) {
        ++own_after;
        expect_true(env, wait <= exception_bound, "sample %u: fill WR on bank %u %lld cycles "
                    "after its far data, with a forced refresh of its bank after the data, "
                    "bound %lld", sample, bank, static_cast<long long>(wait),
                    static_cast<long long>(exception_bound));
      }
    } else {
      ++plain;
      worst_plain = std::max(worst_plain, wait);
      expect_true(env, wait <= BOUND, "sample %u: fill WR on bank %u %lld cycles after its far "
                  "data with no refresh in reach, bound %lld", sample, bank,
                  static_cast<long long>(wait), static_cast<long long>(BOUND));
    }
    env.step(200);
  }
  env.on_cycle = nullptr;
  for (unsigned port = 0; port < FAR_PORTS; ++port) env.far(port).read_latency = nullptr;

  std::printf("dr30_fill_forced_refresh: %u samples, %u with a forced refresh of the fill's bank "
              "under way at its data (worst %lld cycles against 64 + T_REF = %lld, started %lld "
              "to %lld cycles before the data), %u of them closing the held row (worst %lld), %u "
              "with no refresh in reach (worst %lld against %lld), %u with a refresh started "
              "after the data (worst %lld, %u of them of the fill's bank, held to 64 + T_REF), "
              "highest debt of a held bank %d\n",
              SAMPLES, forced, static_cast<long long>(worst_forced),
              static_cast<long long>(exception_bound),
              static_cast<long long>(lead_max < 0 ? -1 : lead_min),
              static_cast<long long>(lead_max), forced_open, static_cast<long long>(worst_open),
              plain, static_cast<long long>(worst_plain), static_cast<long long>(BOUND), excluded,
              static_cast<long long>(worst_excluded), own_after, highest_debt);
  expect_true(env, forced >= 4, "only %u samples met a forced refresh of the held bank", forced);
  expect_true(env, forced_open >= 2, "only %u forced refreshes closed the held row", forced_open);
  expect_true(env, plain >= 4, "only %u samples without a refresh in reach", plain);
  expect_true(env, refab_held == 0, "%u REFAB while a bank was held for a fill", refab_held);
  expect_true(env, unforced == 0, "%u REFPB of a held bank before its postponement ran out",
              unforced);
  expect_true(env, highest_debt <= int(POSTPONE) + 1, "a held bank reached a debt of %d, above "
              "P + 1 = %u", highest_debt, POSTPONE + 1);
  settle(env);
  probe.remove();
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& feature_tests() {
  static const std::vector<TestEntry> list = {
      {"rand_features", rand_features},
      {"pf_throttle_recover", pf_throttle_recover},
      {"pf_hazard_drop_not_wasted", pf_hazard_drop_not_wasted},
      {"refresh_row_hit_stream", refresh_row_hit_stream},
      {"dr09_tag_ce_streaming", dr09_tag_ce_streaming},
      {"dr13_plru_order", dr13_plru_order},
      {"age_cap_bank_conflict", age_cap_bank_conflict},
      {"energy_idle_counters", energy_idle_counters},
      {"wb_behind_prefetch_full", wb_behind_prefetch_full},
      {"err_log_same_source", err_log_same_source},
      {"err_inj_tag_arm_hold", err_inj_tag_arm_hold},
      {"dr20_evict_read_after_write", dr20_evict_read_after_write},
      {"dr21_replay_cancel_order", dr21_replay_cancel_order},
      {"dr22_tag_ue_stale_word", dr22_tag_ue_stale_word},
      {"dr23_tag_ce_stuck_bit", dr23_tag_ce_stuck_bit},
      {"model_p8_s1_tag_forward", model_p8_s1_tag_forward},
      {"model_p10_plru_forward", model_p10_plru_forward},
      {"model_p11_drain_merge", model_p11_drain_merge},
      {"dr28_fill_gate_per_channel", dr28_fill_gate_per_channel},
      {"dr30_fill_forced_refresh", dr30_fill_forced_refresh},
  };
  return list;
}

}  // namespace bdz
