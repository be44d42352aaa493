// =============================================================================
// tests_dt_perf.cpp : targets of the 4 GiB build with tags in DRAM
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <utility>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Build and counters
// =============================================================================

struct TagBuild {
  unsigned set_w  = 0;
  unsigned line_w = 0;

  uint32_t line_of(uint32_t set) const { return bdz::line_of(set, line_w); }
  unsigned line_tags() const { return 1u << (set_w - line_w); }

  // Superblocks this far apart (in bytes) fall in the same line with the next line tag
  uint64_t line_tag_stride() const { return uint64_t(SUPERBLOCK_BYTES) << (line_w + 1); }
};

// Reset and initialization. A build with tags in SRAM fails here.
bool start_dram_tags(Env& env, TagBuild* build) {
  if (!begin(env)) return false;
  build->set_w  = env.set_w();
  build->line_w = env.line_w();
  return env.checker().check(env.dram_tags(),
                             "CONFIG reads 0x%08x with dram_tags 0: this test needs a build with "
                             "tags in DRAM (harness top_dt4g)",
                             env.apb_read(reg::CONFIG));
}

struct LineCounts {
  uint32_t hit        = 0;
  uint32_t miss       = 0;
  uint32_t write_back = 0;
  uint32_t next       = 0;

  LineCounts operator-(const LineCounts& before) const {
    return {hit - before.hit, miss - before.miss, write_back - before.write_back,
            next - before.next};
  }
  uint32_t fills() const { return miss + next; }
};

LineCounts line_counts(Env& env, unsigned slice) {
  return {env.slice_counter(slice, reg::SL_LINE_HIT), env.slice_counter(slice, reg::SL_LINE_MISS),
          env.slice_counter(slice, reg::SL_LINE_WB), env.slice_counter(slice, reg::SL_LINE_NEXT)};
}

LineCounts line_counts(Env& env) {
  const LineCounts first = line_counts(env, 0), second = line_counts(env, 1);
  return {first.hit + second.hit, first.miss + second.miss,
          first.write_back + second.write_back, first.next + second.next};
}

uint32_t slice_sum(Env& env, uint16_t offset) {
  return env.slice_counter(0, offset) + env.slice_counter(1, offset);
}

void fixed_far_latency(Env& env, unsigned low, unsigned high) {
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    FarSettings& far = env.far(port).settings();
    far.latency_min  = low;
    far.latency_max  = high;
  }
}

// =============================================================================
// Tag rows
// =============================================================================

// A row holds tag blocks when some set has its home there
bool tag_row(unsigned channel, unsigned bank, unsigned row, unsigned set_w) {
  unsigned slice = 0;
  uint32_t set   = 0;
  return set_of_home(channel, bank, row, 0, set_w, &slice, &set);
}

// =============================================================================
// DRAM command monitor
// =============================================================================

struct CommandCounts {
  uint64_t activates     = 0;
  uint64_t tag_activates = 0;
  uint64_t columns       = 0;  // RD and WR on data rows
  uint64_t tag_reads     = 0;
  uint64_t tag_writes    = 0;
  uint64_t refreshes     = 0;
};

struct CommandRecord {
  int64_t  cycle;
  unsigned cmd;
  unsigned bank;
  unsigned row;
  unsigned col;
};

// Sorts the commands of every channel into data and tag rows by the row that
// the last ACT of their bank opened. It takes over env.on_cycle.
class CommandMonitor {
 public:
  CommandMonitor(Env& env, unsigned set_w, bool keep_log)
      : env_(env), set_w_(set_w), keep_log_(keep_log) {
    for (unsigned channel = 0; channel < CHANNELS; ++channel)
      stats_before_[channel] = env.dram(channel).stats();
    env_.on_cycle = [this] { sample(); };
  }
  CommandMonitor(const CommandMonitor&) = delete;
  CommandMonitor& operator=(const CommandMonitor&) = delete;
  ~CommandMonitor() { env_.on_cycle = nullptr; }

  CommandCounts counts() const { return counts_; }
  const std::vector<CommandRecord>& log(unsigned channel) const { return log_[channel]; }

  // Every ACT, RD, WR and refresh of the DRAM models since the monitor started
  bool agrees() {
    uint64_t activates = 0, columns = 0, refreshes = 0;
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramStats& now    = env_.dram(channel).stats();
      const DramStats& before = stats_before_[channel];
      activates += now.activates - before.activates;
      columns += now.reads + now.writes - before.reads - before.writes;
      refreshes += now.refreshes_all_bank + now.refreshes_per_bank -
                   before.refreshes_all_bank - before.refreshes_per_bank;
    }
    const uint64_t seen_columns = counts_.columns + counts_.tag_reads + counts_.tag_writes;
    return env_.checker().check(
        activates == counts_.activates && columns == seen_columns && refreshes == counts_.refreshes,
        "command monitor saw %llu ACT, %llu column and %llu refresh commands, the DRAM models "
        "%llu, %llu and %llu",
        static_cast<unsigned long long>(counts_.activates),
        static_cast<unsigned long long>(seen_columns),
        static_cast<unsigned long long>(counts_.refreshes),
        static_cast<unsigned long long>(activates), static_cast<unsigned long long>(columns),
        static_cast<unsigned long long>(refreshes));
  }

 private:
  void sample() {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const DramPins& pins = env_.dram_pins(channel);
      if (pins.cmd == DRAM_NOP) continue;
      const unsigned bank = pins.bank & 15;
      if (pins.cmd == DRAM_ACT) {
        open_row_[channel][bank] = pins.row;
        ++counts_.activates;
        if (tag_row(channel, bank, pins.row, set_w_)) ++counts_.tag_activates;
      } else if (pins.cmd == DRAM_RD || pins.cmd == DRAM_WR) {
        if (!tag_row(channel, bank, open_row_[channel][bank], set_w_))
          ++counts_.columns;
        else if (pins.cmd == DRAM_RD)
          ++counts_.tag_reads;
        else
          ++counts_.tag_writes;
      } else if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) {
        ++counts_.refreshes;
      }
      if (keep_log_)
        log_[channel].push_back({env_.cycle(), pins.cmd, bank, pins.row, pins.col});
    }
  }

  Env&                                            env_;
  unsigned                                        set_w_;
  bool                                            keep_log_;
  CommandCounts                                   counts_;
  std::array<std::array<unsigned, 16>, CHANNELS>  open_row_{};
  std::array<DramStats, CHANNELS>                 stats_before_;
  std::array<std::vector<CommandRecord>, CHANNELS> log_;
};

// =============================================================================
// Read hit whose tag block is fetched
// =============================================================================

// Superblock X is made resident, then a range clean of Y, which has the same
// line and another line tag, puts Y's block in the line. After 48 idle cycles
// every row is closed, and a read of X must fetch X's block from its home
// with an ACT and then hit. The second mode waits until the channels of X
// and of its home are both in power-down. Self-refresh is off, as in
// lat_closed_bank_hit.
int dt4g_fetched_block_hit(Env& env) {
  TagBuild build;
  if (!start_dram_tags(env, &build)) return env.finish();
  const DramTiming& timing = env.dram(0).timing();
  const int64_t bound      = 60;
  env.checker().check(env.apb_write(reg::SR_CTRL, SR_OFF), "SR_CTRL write refused");

  // samples 257 superblocks apart, so no next-line fetch reaches another's line
  const unsigned per_mode = 12;
  const uint64_t first    = superblock_of(0x91A000000ull);
  std::vector<uint64_t> resident, partner;
  for (unsigned index = 0; index < 2 * per_mode; ++index) {
    const uint64_t sb    = first + 257 * index;
    const uint64_t other = sb ^ (uint64_t(1) << (build.line_w + 1)) ^ 1;
    const Placement own = place(sb, build.set_w), theirs = place(other, build.set_w);
    env.checker().check(own.slice == theirs.slice &&
                            build.line_of(own.set) == build.line_of(theirs.set) &&
                            own.set != theirs.set && !env.reserved(own.set),
                        "superblocks 0x%llx and 0x%llx do not share a line",
                        static_cast<unsigned long long>(sb), static_cast<unsigned long long>(other));
    resident.push_back(sb);
    partner.push_back(other);
    env.submit(index % HOST_PORTS,
               make_write(sb * SUPERBLOCK_BYTES, 7, 5, BURST_INCR, 0x1, 0xF, env.random()));
  }
  settle(env, 500);
  if (env.checker().failed() > 0) return env.finish();

  for (int mode = 0; mode < 2; ++mode) {
    const char* name = mode == 0 ? "closed banks" : "closed banks in power-down";
    int64_t best = INT64_MAX, worst = 0;
    unsigned kept = 0;
    for (unsigned index = mode * per_mode; index < (mode + 1) * per_mode; ++index) {
      const uint64_t sb     = resident[index];
      const Placement where = place(sb, build.set_w);
      const TagHome home    = env.home(where.slice, where.set);

      CommandMonitor monitor(env, build.set_w, true);
      env.maint_range(partner[index], partner[index]);
      if (env.maint_start(false, true) < 0 || !env.maint_wait(100000)) break;
      env.step(mode == 0 ? 48 : 400);

      // Refreshes take a channel out of power-down, so the read waits for both
      const auto asleep = [&](unsigned channel) {
        return env.dram(channel).power() == DramPower::POWER_DOWN;
      };
      if (mode == 1)
        env.run_until([&] { return asleep(where.channel) && asleep(home.channel); }, 4000,
                      "power-down of the set's and the home's channels");
      const bool power_down = asleep(where.channel) && asleep(home.channel);

      const LineCounts lines_before = line_counts(env, where.slice);
      const uint32_t hits_before    = env.slice_counter(where.slice, reg::SL_HIT);
      const uint32_t misses_before  = env.slice_counter(where.slice, reg::SL_MISS);
      const int64_t issued          = env.cycle();
      TxnPtr read = sector_read(sb * SUPERBLOCK_BYTES + SECTOR_BYTES * (1 + mode), READ_ALLOC, 0,
                                0x3);
      if (!perform(env, 0, read, 20000)) break;
      const int64_t cycles = read->first_cycle - read->addr_cycle;
      env.step(200);
      const LineCounts lines = line_counts(env, where.slice) - lines_before;
      const uint32_t hits    = env.slice_counter(where.slice, reg::SL_HIT) - hits_before;
      const uint32_t misses  = env.slice_counter(where.slice, reg::SL_MISS) - misses_before;

      // an ACT of the home row and a RD of the home column before the first beat
      bool opened = false, fetched = false;
      for (const CommandRecord& command : monitor.log(home.channel)) {
        if (command.cycle < issued || command.cycle > read->first_cycle) continue;
        if (command.bank != home.bank) continue;
        if (command.cmd == DRAM_ACT && command.row == home.row) opened = true;
        if (command.cmd == DRAM_RD && opened && command.col == home.column) fetched = true;
      }

      // A refresh on the set's channel or the home's loads the sample by the
      // rules of lat_closed_bank_hit, with the bank of way 0 or of the home
      bool loaded = false;
      for (const std::pair<unsigned, unsigned>& target :
           {std::make_pair(where.channel, where.bank(0)), std::make_pair(home.channel, home.bank)}) {
        for (const CommandRecord& command : monitor.log(target.first)) {
          if (command.cycle > read->first_cycle) continue;
          const int64_t age = issued - command.cycle;
          if (command.cmd == DRAM_REFAB && age <= int64_t(timing.t_rfcab)) loaded = true;
          if (command.cmd == DRAM_SRX && age <= int64_t(timing.t_xs)) loaded = true;
          if (command.cmd == DRAM_REFPB && command.bank == target.second &&
              age <= int64_t(timing.t_rfcpb))
            loaded = true;
          if (command.cmd == DRAM_REFPB && age <= int64_t(timing.t_rrd)) loaded = true;
        }
      }

      env.checker().check(lines.miss == 1,
                          "superblock 0x%llx: SL_LINE_MISS rose by %u, expected 1",
                          static_cast<unsigned long long>(sb), lines.miss);
      env.checker().check(hits == 1 && misses == 0,
                          "superblock 0x%llx: SL_HIT rose by %u and SL_MISS by %u, expected 1 "
                          "and 0",
                          static_cast<unsigned long long>(sb), hits, misses);
      env.checker().check(opened && fetched,
                          "superblock 0x%llx: no ACT of row 0x%x and RD of column %u in bank %u "
                          "of channel %u (the home) before the first beat",
                          static_cast<unsigned long long>(sb), home.row, home.column, home.bank,
                          home.channel);
      if (loaded) {
        env.checker().note("superblock 0x%llx: refresh during the read, sample left out",
                           static_cast<unsigned long long>(sb));
        continue;
      }
      if (mode == 1)
        env.checker().check(power_down,
                            "superblock 0x%llx: channels %u and %u not both in power-down",
                            static_cast<unsigned long long>(sb), where.channel, home.channel);
      ++kept;
      best  = std::min(best, cycles);
      worst = std::max(worst, cycles);
      env.checker().check(cycles <= bound,
                          "superblock 0x%llx: read hit with its tag block fetched from %s took "
                          "%lld cycles, target %lld",
                          static_cast<unsigned long long>(sb), name,
                          static_cast<long long>(cycles), static_cast<long long>(bound));
    }
    env.checker().check(kept >= 4, "%s: only %u samples free of refresh", name, kept);
    std::printf("read hit with its tag block fetched from %s: %lld to %lld cycles over %u "
                "samples, target %lld, measured by make test\n",
                name, static_cast<long long>(best), static_cast<long long>(worst), kept,
                static_cast<long long>(bound));
  }
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Streaming reads over the whole stack
// =============================================================================

// Region k starts k line-tag strides above the base, so superblock i of every
// region falls in the same line of the same slice with line tag k, and the
// regions together reach every sixteenth of the sets. The base keeps set bit
// S-5 clear, so no set is reserved. Port p walks the superblocks placed in
// channel p, region after region, and every visit finds its line holding the
// set of the region before. One lap warms up, after which every line is clean.
int dt4g_stream_whole_stack(Env& env) {
  TagBuild build;
  if (!start_dram_tags(env, &build)) return env.finish();
  const uint64_t base         = 0x100000000ull;
  const uint64_t region_bytes = 64 * 1024;
  const unsigned regions      = std::min(16u, build.line_tags());
  const unsigned burst        = 512;

  // prefill by allocating full-sector writes
  std::vector<uint64_t> addresses;
  for (unsigned region = 0; region < regions; ++region)
    for (uint64_t offset = 0; offset < region_bytes; offset += SUPERBLOCK_BYTES)
      addresses.push_back(base + region * build.line_tag_stride() + offset);
  unsigned turn = 0;
  for (uint64_t addr : addresses) {
    for (uint64_t offset = 0; offset < SUPERBLOCK_BYTES; offset += burst) {
      const unsigned port = turn++ % HOST_PORTS;
      env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a prefill slot");
      env.submit(port, make_write(addr + offset, 15, 5, BURST_INCR, port, 0xF, env.random()));
    }
  }
  settle(env, 2000);
  const uint32_t evictions = slice_sum(env, reg::SL_EVICT);
  env.checker().check(evictions == 0, "%u evictions while the regions were written", evictions);

  // every line holds one superblock of each region
  std::map<std::pair<unsigned, uint32_t>, unsigned> sharers;
  std::array<std::vector<uint64_t>, CHANNELS> lanes;
  for (uint64_t addr : addresses) {
    const Placement where = place(superblock_of(addr), build.set_w);
    ++sharers[{where.slice, build.line_of(where.set)}];
    lanes[where.channel].push_back(addr);
  }
  for (const auto& line : sharers)
    env.checker().check(line.second == regions, "line %u of slice %u holds %u of the sets",
                        line.first.second, line.first.first, line.second);
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    env.checker().check(!lanes[channel].empty(), "no superblock in channel %u", channel);
  if (env.checker().failed() > 0) return env.finish();

  std::array<uint64_t, HOST_PORTS> next{};
  auto feed = [&] {
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      const std::vector<uint64_t>& lane = lanes[port];
      while (env.host(port).queued() < 4) {
        const uint64_t superblock = next[port] / SUPERBLOCK_BYTES % lane.size();
        env.submit(port, make_read(lane[superblock] + next[port] % SUPERBLOCK_BYTES, 15, 5,
                                   BURST_INCR, next[port] / burst % 4, READ_ALLOC));
        next[port] += burst;
      }
    }
  };

  const int64_t warmup_limit = 400000;
  const int64_t warmup_start = env.cycle();
  while (env.cycle() - warmup_start < warmup_limit) {
    bool lapped = true;
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      lapped = lapped && next[port] >= (lanes[port].size() + 8) * SUPERBLOCK_BYTES;
    if (lapped) break;
    feed();
    env.step();
  }
  env.checker().check(env.cycle() - warmup_start < warmup_limit,
                      "the ports did not finish one lap in %lld cycles",
                      static_cast<long long>(warmup_limit));

  const int64_t window = 30000;
  uint64_t beats_before = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) beats_before += env.read_beats(port);
  std::array<DramStats, CHANNELS> before;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) before[channel] = env.dram(channel).stats();
  const LineCounts lines_before = line_counts(env);
  const uint32_t misses_before  = slice_sum(env, reg::SL_MISS);
  for (int64_t count = 0; count < window; ++count) {
    feed();
    env.step();
  }
  uint64_t beats = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port) beats += env.read_beats(port);
  beats -= beats_before;
  const LineCounts lines = line_counts(env) - lines_before;
  const uint32_t misses  = slice_sum(env, reg::SL_MISS) - misses_before;

  uint64_t refreshes = 0, reads = 0, activates = 0;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    const DramStats& after = env.dram(channel).stats();
    refreshes += after.refreshes_all_bank - before[channel].refreshes_all_bank +
                 after.refreshes_per_bank - before[channel].refreshes_per_bank;
    reads += after.reads - before[channel].reads;
    activates += after.activates - before[channel].activates;
  }
  const double share        = double(beats) / double(CHANNELS * window);
  const uint64_t superblocks = beats / (SUPERBLOCK_BYTES / 32);
  std::printf("streaming reads over the whole stack, one line fill per superblock: %.1f%% of the "
              "four channels' peak (%llu beats in %lld cycles over %u regions of %llu KiB, "
              "%llu superblocks read, %u line misses, %u next-line fills, %u line hits, %llu RD, "
              "%llu ACT, %llu refreshes), target 85%%, measured by make test\n",
              100.0 * share, static_cast<unsigned long long>(beats),
              static_cast<long long>(window), regions,
              static_cast<unsigned long long>(region_bytes / 1024),
              static_cast<unsigned long long>(superblocks), lines.miss, lines.next, lines.hit,
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(activates),
              static_cast<unsigned long long>(refreshes));

  env.checker().check(refreshes > 0, "no refresh ran during the measurement");
  env.checker().check(misses == 0, "%u lookups missed over resident data", misses);
  env.checker().check(10 * uint64_t(lines.fills()) >= 9 * superblocks,
                      "%u line fills for %llu superblocks read, so the lines stayed resident",
                      lines.fills(), static_cast<unsigned long long>(superblocks));
  env.checker().check(share >= 0.85, "streaming bandwidth %.1f%% below the 85%% target",
                      100.0 * share);
  env.drain(400000);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Activates of unit-stride miss streams
// =============================================================================

struct StreamFigures {
  CommandCounts commands;
  LineCounts    lines;
  int64_t       cycles = 0;
};

// Single-sector allocating reads at unit stride, at most `open` at once,
// with the far reads of the released miss stream test
StreamFigures unit_stride_reads(Env& env, const TagBuild& build, uint64_t base, unsigned sectors,
                                unsigned open) {
  StreamFigures figures;
  const LineCounts lines_before = line_counts(env);
  const int64_t begin           = env.cycle();
  {
    CommandMonitor monitor(env, build.set_w, false);
    HostPort& host  = env.host(0);
    unsigned issued = 0;
    while (issued < sectors && env.cycle() - begin < 4000000) {
      if (host.queued() + host.open_reads() < open) {
        env.submit(0, make_read(base + uint64_t(SECTOR_BYTES) * issued, 1, 5, BURST_INCR,
                                issued % 16, READ_ALLOC));
        ++issued;
      }
      env.step();
    }
    settle(env, 500);
    monitor.agrees();
    figures.commands = monitor.counts();
  }
  figures.lines  = line_counts(env) - lines_before;
  figures.cycles = env.cycle() - begin;
  return figures;
}

void print_stream(const char* name, unsigned sectors, const StreamFigures& figures) {
  const CommandCounts& commands = figures.commands;
  std::printf("unit-stride miss stream, %s: %llu activates (%llu of tag rows) for %llu sector "
              "transfers (one per %.1f) and %llu RD and %llu WR of tag blocks, over %u sectors in "
              "%lld cycles with %llu refreshes, line misses %u, next-line fills %u, line "
              "write-backs %u, target at most one activate per 8 sector transfers, measured by "
              "make test\n",
              name, static_cast<unsigned long long>(commands.activates),
              static_cast<unsigned long long>(commands.tag_activates),
              static_cast<unsigned long long>(commands.columns),
              commands.activates ? double(commands.columns) / double(commands.activates) : 0.0,
              static_cast<unsigned long long>(commands.tag_reads),
              static_cast<unsigned long long>(commands.tag_writes), sectors,
              static_cast<long long>(figures.cycles),
              static_cast<unsigned long long>(commands.refreshes), figures.lines.miss,
              figures.lines.next, figures.lines.write_back);
}

// Tag block transfers are left out of the sector transfers, so they can only
// raise the figure
void check_stream(Env& env, const char* name, unsigned sectors, const StreamFigures& figures) {
  const CommandCounts& commands = figures.commands;
  env.checker().check(commands.columns >= sectors, "%s: %llu sector transfers for %u sectors read",
                      name, static_cast<unsigned long long>(commands.columns), sectors);
  env.checker().check(commands.activates * 8 <= commands.columns,
                      "%s: %llu activates for %llu sector transfers, above one per 8", name,
                      static_cast<unsigned long long>(commands.activates),
                      static_cast<unsigned long long>(commands.columns));
}

struct StreamCase {
  const char* name;
  uint64_t    base;
  unsigned    sectors;
  unsigned    open;
};

// The two streams of miss_stream_activates, each after a range clean of its
// superblocks, whose lookups put every block of the stream in its line
int dt4g_miss_stream_activates(Env& env) {
  TagBuild build;
  if (!start_dram_tags(env, &build)) return env.finish();
  fixed_far_latency(env, 100, 140);

  const StreamCase cases[] = {
      {"one read outstanding, blocks in the tag cache", 0x200000000ull, 1024, 1},
      {"16 reads outstanding, blocks in the tag cache", 0x300000000ull, 2048, 16},
  };
  for (const StreamCase& item : cases) {
    const uint64_t last = item.base + uint64_t(SECTOR_BYTES) * item.sectors - 1;
    const LineCounts warm_before = line_counts(env);
    env.maint_range(superblock_of(item.base), superblock_of(last));
    if (env.maint_start(false, true) < 0 || !env.maint_wait(200000)) break;
    const LineCounts warm = line_counts(env) - warm_before;
    env.checker().check(warm.miss > 0, "%s: the range clean filled no line", item.name);

    const StreamFigures figures = unit_stride_reads(env, build, item.base, item.sectors, item.open);
    print_stream(item.name, item.sectors, figures);
    check_stream(env, item.name, item.sectors, figures);
    env.checker().check(figures.lines.fills() == 0,
                        "%s: %u line misses and %u next-line fills, so a block was not in the "
                        "tag cache",
                        item.name, figures.lines.miss, figures.lines.next);
  }
  env.clean_and_compare();
  return env.finish();
}

// Streams over superblocks whose lines hold dirty sets of another line tag,
// as in a stream over the whole stack, which replaces every line it meets.
// One full-sector write to each superblock at line tag 0 makes the lines
// dirty. The 16-read streams then go through line tags 3, 7 and 11 at the
// same offsets, each replacing the lines that the one before left dirty, and
// the single-read stream follows at line tag 14. A stream covers whole
// groups of 64 sets of each slice, which share their tag rows.
int dt4g_miss_stream_whole_stack(Env& env) {
  TagBuild build;
  if (!start_dram_tags(env, &build)) return env.finish();
  if (!env.checker().check(build.line_tags() >= 16, "%u line tags, the streams need 16",
                           build.line_tags()))
    return env.finish();
  fixed_far_latency(env, 100, 140);
  const uint64_t base   = 0x200000000ull;
  const uint64_t stride = build.line_tag_stride();

  const StreamCase cases[] = {
      {"16 reads outstanding, dirty lines of line tag 0", base + 3 * stride, 4096, 16},
      {"16 reads outstanding, dirty lines of line tag 3", base + 7 * stride, 4096, 16},
      {"16 reads outstanding, dirty lines of line tag 7", base + 11 * stride, 4096, 16},
      {"one read outstanding, dirty lines of line tag 11", base + 14 * stride, 2048, 1},
  };

  // one dirty sector in each superblock at line tag 0
  const unsigned superblocks = 4096 * SECTOR_BYTES / SUPERBLOCK_BYTES;
  for (unsigned index = 0; index < superblocks; ++index) {
    const unsigned port = index % HOST_PORTS;
    env.run_until([&] { return env.host(port).queued() < 8; }, 100000, "a write slot");
    env.submit(port, full_write(env, base + uint64_t(SUPERBLOCK_BYTES) * index, 0xF));
  }
  settle(env, 500);

  for (const StreamCase& item : cases) {
    const StreamFigures figures = unit_stride_reads(env, build, item.base, item.sectors, item.open);
    print_stream(item.name, item.sectors, figures);
    check_stream(env, item.name, item.sectors, figures);

    // one block read per line fill and one block write per write-back
    const unsigned streamed = item.sectors * SECTOR_BYTES / SUPERBLOCK_BYTES;
    env.checker().check(10 * uint64_t(figures.lines.write_back) >= 9 * streamed,
                        "%s: %u line write-backs for %u superblocks over dirty lines", item.name,
                        figures.lines.write_back, streamed);
    env.checker().check(figures.commands.tag_reads == figures.lines.fills(),
                        "%s: %llu RD of tag blocks for %u line fills", item.name,
                        static_cast<unsigned long long>(figures.commands.tag_reads),
                        figures.lines.fills());
    env.checker().check(figures.commands.tag_writes == figures.lines.write_back,
                        "%s: %llu WR of tag blocks for %u line write-backs", item.name,
                        static_cast<unsigned long long>(figures.commands.tag_writes),
                        figures.lines.write_back);
  }
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& dt_perf_tests() {
  static const std::vector<TestEntry> list = {
      {"dt4g_fetched_block_hit", dt4g_fetched_block_hit},
      {"dt4g_stream_whole_stack", dt4g_stream_whole_stack},
      {"dt4g_miss_stream_activates", dt4g_miss_stream_activates},
      {"dt4g_miss_stream_whole_stack", dt4g_miss_stream_whole_stack},
  };
  return list;
}

}  // namespace bdz
