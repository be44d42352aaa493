// =============================================================================
// tests_cov.cpp : directed tests of cover points and registers
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <vector>

#include "tb/directed.h"
#include "tb/tests.h"

namespace bdz {

namespace {

using namespace directed;

// =============================================================================
// Helpers
// =============================================================================

uint32_t lane_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (unsigned lane = 0; lane < 4; ++lane)
    if ((strb >> lane) & 1) mask |= 0xFFu << (8 * lane);
  return mask;
}

std::vector<uint64_t> in_channel(Env& env, unsigned channel, unsigned count, uint64_t from) {
  std::vector<uint64_t> list;
  for (uint64_t sb = from; list.size() < count; ++sb)
    if (place(sb, env.set_w()).channel == channel) list.push_back(sb);
  return list;
}

// Random bursts on every port from the cycle hook, so that register accesses
// run in between
void start_traffic(Env& env, const TrafficProfile& profile) {
  auto shared = std::make_shared<TrafficProfile>(profile);
  env.on_cycle = [&env, shared] {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    for (unsigned port = 0; port < HOST_PORTS; ++port) {
      if (env.host(port).queued() >= 2) continue;
      const bool write = chance(env.random()) >= shared->read_share;
      env.submit(port, make_txn(env.random(), *shared, write));
    }
  };
}

unsigned bursts_open(Env& env) {
  unsigned open = 0;
  for (unsigned port = 0; port < HOST_PORTS; ++port)
    open += env.host(port).open_reads() + env.host(port).open_writes();
  return open;
}

bool wait_status(Env& env, uint16_t addr, uint32_t mask, uint32_t value, int64_t limit,
                 const char* what) {
  const int64_t start = env.cycle();
  while ((env.apb_read(addr) & mask) != value) {
    if (env.cycle() - start > limit)
      return env.checker().check(false, "%s not seen after %lld cycles", what,
                                 static_cast<long long>(limit));
  }
  return true;
}

// =============================================================================
// Refresh after self-refresh exit
// =============================================================================

// With power-down off, each channel in turn idles into self-refresh and is
// woken by a read that misses and is not allocated, so no DRAM command
// follows the wake. At the next refresh tick the channel is idle, every bank
// is precharged and owes one refresh, so the refresh must be REFAB (section
// 11.5).
int cov_srx_refab(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, false, false, false);
  env.checker().check(env.apb_write(reg::PD_CTRL, 0x00400000), "PD_CTRL write refused");

  struct Watch {
    int64_t srx      = -1;
    bool    pending  = false;
    unsigned refab   = 0;
    unsigned other   = 0;
  };
  std::array<Watch, CHANNELS> watch{};
  env.on_cycle = [&] {
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      const uint8_t cmd = env.dram_pins(channel).cmd;
      Watch& seen       = watch[channel];
      if (cmd == DRAM_NOP) continue;
      if (cmd == DRAM_SRX) {
        seen.srx     = env.cycle();
        seen.pending = true;
        continue;
      }
      if (!seen.pending) continue;
      seen.pending = false;
      if (cmd == DRAM_REFAB) {
        ++seen.refab;
      } else {
        ++seen.other;
        env.checker().check(cmd != DRAM_REFPB,
                            "channel %u: REFPB as the first command after SRX at %lld with no "
                            "request for the channel",
                            channel, static_cast<long long>(seen.srx));
      }
    }
  };

  const int64_t t_refi = 1755, t_xs = 170, sr_idle = 4096;
  for (unsigned round = 0; round < CHANNELS; ++round) {
    const unsigned channel = round % CHANNELS;
    env.run_until([&] { return env.dram(channel).power() == DramPower::SELF_REFRESH; },
                  sr_idle + 2 * t_refi + 1000, "the channel to enter self-refresh");
    const uint64_t sb = in_channel(env, channel, 1, 0x5000 + 0x400 * round)[0];
    const int64_t asked = env.cycle();
    perform(env, round % HOST_PORTS, sector_read(sector_addr(sb, round), NO_ALLOC, 0, 2));
    env.run_until([&] { return watch[channel].srx >= asked; }, 2000,
                  "SRX after a read of the channel");
    env.step(t_refi + t_xs + 200);
  }
  env.on_cycle = nullptr;

  unsigned refab = 0;
  for (unsigned channel = 0; channel < CHANNELS; ++channel) {
    env.checker().note("channel %u: SRX followed by REFAB %u times, by another command %u times",
                       channel, watch[channel].refab, watch[channel].other);
    refab += watch[channel].refab;
  }
  env.checker().check(refab >= CHANNELS, "only %u SRX were followed by REFAB", refab);
  env.checker().check(env.apb_write(reg::PD_CTRL, 0x00400001), "PD_CTRL write refused");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Whole-cache clean-invalidate under traffic
// =============================================================================

// Dirty superblocks of both slices are left untouched while four ports run
// random bursts over other superblocks. A whole-cache clean-invalidate is
// written with bursts open. At completion far memory must hold every write
// acknowledged before the command, and the untouched superblocks must be gone
// from the cache (sections 8.1 and 8.3).
int cov_clean_inv_whole_traffic(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);

  std::vector<uint64_t> quiet = in_slice(env, 0, 12, 0x70000);
  for (uint64_t sb : in_slice(env, 1, 12, 0x70000)) quiet.push_back(sb);
  for (unsigned index = 0; index < quiet.size(); ++index)
    env.submit(index % HOST_PORTS, full_write(env, sector_addr(quiet[index], index % 32),
                                              WRITE_ALLOC, 0, index % 8));
  settle(env);

  TrafficProfile profile;
  profile.lock_share = 0.0;
  for (uint64_t sb = 0x90000; profile.superblocks.size() < 48; sb += 3)
    profile.superblocks.push_back(sb);
  start_traffic(env, profile);
  env.step(3000);

  const int64_t command = env.cycle();
  const unsigned open   = bursts_open(env);
  env.checker().check(env.apb_write(reg::MAINT_CMD, 0x3), "MAINT_CMD clean-invalidate refused");
  env.checker().check(open > 0 && bursts_open(env) > 0,
                      "no host burst open around the command (%u before it)", open);
  const uint32_t running = env.apb_read(reg::MAINT_STATUS);
  env.checker().check((running & 0x3) == reg::MAINT_BUSY, "MAINT_STATUS 0x%x after the command",
                      running);
  env.maint_wait(400000);
  env.clean_covers(command, [](uint64_t) { return true; });
  const uint32_t irq = env.apb_read(reg::IRQ_STATUS);
  env.checker().check(irq & reg::IRQ_MAINT_DONE, "IRQ_STATUS.maint_done not set (0x%02x)", irq);
  env.apb_write(reg::IRQ_STATUS, reg::IRQ_MAINT_DONE);
  env.step(2000);
  env.on_cycle = nullptr;
  settle(env);

  // every untouched superblock was invalidated
  const uint32_t hits   = env.slice_counter(0, reg::SL_HIT) + env.slice_counter(1, reg::SL_HIT);
  const uint32_t misses = env.slice_counter(0, reg::SL_MISS) + env.slice_counter(1, reg::SL_MISS);
  for (unsigned index = 0; index < quiet.size(); ++index)
    perform(env, index % HOST_PORTS,
            sector_read(sector_addr(quiet[index], index % 32), NO_ALLOC, 0, 3));
  const uint32_t new_hits =
      env.slice_counter(0, reg::SL_HIT) + env.slice_counter(1, reg::SL_HIT) - hits;
  const uint32_t new_misses =
      env.slice_counter(0, reg::SL_MISS) + env.slice_counter(1, reg::SL_MISS) - misses;
  env.checker().check(new_hits == 0 && new_misses == quiet.size(),
                      "reads of %zu invalidated superblocks gave %u hits and %u misses",
                      quiet.size(), new_hits, new_misses);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Replay that needs an owner
// =============================================================================

// Two allocating reads of different absent sectors of one superblock from two
// ports, the second a few cycles after the first, so that it waits on the
// first one's fill and replays when it is done. Prefetch is off, so the
// replay finds its own sector absent and needs an owner again.
int cov_replay_rearm(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);
  const std::vector<uint64_t> sbs = in_slice(env, 0, 24, 0xA0000);
  for (unsigned trial = 0; trial < sbs.size(); ++trial) {
    const unsigned first = (7 * trial) % 32, second = (first + 5) % 32;
    const uint32_t far_reads = env.slice_counter(0, reg::SL_FAR_DMD);
    TxnPtr owner  = sector_read(sector_addr(sbs[trial], first), READ_ALLOC, 0, 2);
    TxnPtr waiter = sector_read(sector_addr(sbs[trial], second), READ_ALLOC, 0, 3);
    env.submit(trial % 2, owner);
    env.step(trial % 8);
    env.submit(2 + trial % 2, waiter);
    if (!wait_all(env, {owner, waiter}, 20000, "the two reads of one superblock")) break;
    settle(env, 50);
    env.checker().check(env.slice_counter(0, reg::SL_FAR_DMD) == far_reads + 2,
                        "trial %u: %u demand sectors read, 2 expected", trial,
                        env.slice_counter(0, reg::SL_FAR_DMD) - far_reads);
    const uint32_t hits = env.slice_counter(0, reg::SL_HIT);
    perform(env, 1, sector_read(sector_addr(sbs[trial], first), NO_ALLOC, 0, 4));
    perform(env, 1, sector_read(sector_addr(sbs[trial], second), NO_ALLOC, 0, 5));
    env.checker().check(env.slice_counter(0, reg::SL_HIT) == hits + 2,
                        "trial %u: both filled sectors should hit", trial);
  }
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Registers
// =============================================================================

struct Field {
  uint16_t    addr;
  const char* name;
  uint32_t    reset;
  uint32_t    writable;
};

// read-write registers of sections 13.3 to 13.6, 11.3 and 14
const std::vector<Field>& rw_registers() {
  static const std::vector<Field> list = {
      {0x010, "CACHE_CTRL", 0x00000413, 0x00000F13},
      {0x018, "WAY_MASK0", 0xFFFFFFFF, 0xFFFFFFFF},
      {0x01C, "WAY_MASK1", 0xFFFFFFFF, 0xFFFFFFFF},
      {0x020, "SCHED_CTRL", 0x00200100, 0x00FF03FF},
      {0x024, "WR_WATERMARK", 0x00001808, 0x00003F3F},
      {0x028, "REF_CTRL", 0x00000008, 0x0000000F},
      {0x02C, "PD_CTRL", 0x00400001, 0x03FF0001},
      {0x030, "SR_CTRL", 0x10000001, 0xFFFF0001},
      {0x048, "MAINT_START_LO", 0x00000000, 0xFFFFFFFF},
      {0x04C, "MAINT_START_HI", 0x00000000, 0x00000001},
      {0x050, "MAINT_END_LO", 0x00000000, 0xFFFFFFFF},
      {0x054, "MAINT_END_HI", 0x00000000, 0x00000001},
      {0x084, "IRQ_ENABLE", 0x0000003F, 0x0000007F},
  };
  return list;
}

const std::vector<Field>& timing_registers() {
  static const std::vector<Field> list = {
      {0x100, "T_RCD", 7, 0x3F},     {0x104, "T_RP", 7, 0x3F},       {0x108, "T_RAS", 15, 0x3F},
      {0x10C, "T_RC", 22, 0x7F},     {0x110, "T_RL", 8, 0x1F},       {0x114, "T_WL", 3, 0x1F},
      {0x118, "T_CCD", 2, 0xF},      {0x11C, "T_RRD", 2, 0xF},       {0x120, "T_FAW", 12, 0x3F},
      {0x124, "T_WR", 7, 0x3F},      {0x128, "T_RTP", 3, 0x1F},      {0x12C, "T_WTR", 4, 0x1F},
      {0x130, "T_RTW", 8, 0x1F},     {0x134, "T_REFI", 1755, 0xFFF}, {0x138, "T_RFCAB", 160, 0x1FF},
      {0x13C, "T_RFCPB", 72, 0xFF},  {0x140, "T_XP", 4, 0x1F},       {0x144, "T_XS", 170, 0x1FF},
      {0x148, "T_CKE", 3, 0xF},      {0x14C, "T_INIT", 64, 0x3FF},
  };
  return list;
}

// CONFIG of a harness build, whose tag cache keeps its default of 16384 lines;
// line_w reads zero in a build with tags in SRAM
uint32_t config_value(unsigned set_w) {
  constexpr unsigned TAG_CACHE_LINE_W = 14;
  const unsigned dram_tags = set_w > TAG_CACHE_LINE_W ? 1 : 0;
  const unsigned line_w    = dram_tags ? TAG_CACHE_LINE_W : 0;
  return (dram_tags << 16) | (line_w << 8) | set_w;
}

bool expect_read(Env& env, uint16_t addr, uint32_t expected, const char* what) {
  bool slverr     = true;
  const uint32_t value = env.apb_read(addr, &slverr);
  return env.checker().check(!slverr && value == expected,
                             "%s at 0x%03x reads 0x%08x%s, expected 0x%08x", what, addr, value,
                             slverr ? " with PSLVERR" : "", expected);
}

bool expect_write(Env& env, uint16_t addr, uint32_t data, uint8_t strb, bool error,
                  const char* what) {
  const bool accepted = env.apb_write(addr, data, strb);
  return env.checker().check(accepted != error, "%s: write of 0x%08x with strobes 0x%x to 0x%03x %s",
                             what, data, strb, addr,
                             error ? "answered without PSLVERR" : "answered with PSLVERR");
}

// Reset values, reserved bits, byte strobes and the two low address bits of
// every read-write register, with the cache idle
int regs_fields(Env& env) {
  if (!begin(env)) return env.finish();

  // reset values of the whole map
  expect_read(env, reg::ID, reg::ID_VALUE, "ID");
  expect_read(env, reg::CONFIG, config_value(env.set_w()), "CONFIG");
  expect_read(env, reg::MAINT_CMD, 0, "MAINT_CMD");
  expect_read(env, reg::MAINT_STATUS, 0, "MAINT_STATUS");
  expect_read(env, reg::WAY_PWR_CMD, 4, "WAY_PWR_CMD");
  expect_read(env, reg::WAY_PWR_STATUS, 4, "WAY_PWR_STATUS");
  expect_read(env, reg::IRQ_STATUS, 0, "IRQ_STATUS");
  expect_read(env, reg::ERR_INJ_TAG, 0, "ERR_INJ_TAG");
  expect_read(env, reg::ERR_INJ_NEAR, 0, "ERR_INJ_NEAR");
  for (uint16_t addr = reg::ERR_LOG_INFO; addr <= reg::ERR_LOG_ADDR_HI; addr += 4)
    expect_read(env, addr, 0, "error log");
  for (uint16_t addr = reg::ERR_CNT_TAG_CE; addr <= reg::ERR_CNT_FAR_WR; addr += 4)
    expect_read(env, addr, 0, "error counter");
  for (const Field& field : rw_registers()) expect_read(env, field.addr, field.reset, field.name);
  for (const Field& field : timing_registers())
    expect_read(env, field.addr, field.reset, field.name);

  // every bit written to one and to zero, reserved bits read zero
  for (const Field& field : rw_registers()) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      expect_write(env, field.addr, pattern, 0xF, false, field.name);
      expect_read(env, field.addr, pattern & field.writable, field.name);
    }
    expect_write(env, field.addr, field.reset, 0xF, false, field.name);
  }

  // byte strobes: only the lanes whose strobe is set change
  for (const Field& field : rw_registers()) {
    uint32_t value = 0x3C3C3C3Cu & field.writable;
    expect_write(env, field.addr, value, 0xF, false, field.name);
    for (uint8_t strb = 0; strb < 16; ++strb) {
      const uint32_t data = (strb & 1) ? 0xC3C3C3C3u : 0x69696969u;
      expect_write(env, field.addr, data, strb, false, field.name);
      value = ((value & ~lane_mask(strb)) | (data & lane_mask(strb))) & field.writable;
      expect_read(env, field.addr, value, field.name);
    }
    expect_write(env, field.addr, field.reset, 0xF, false, field.name);
    expect_read(env, field.addr, field.reset, field.name);
  }

  // timings: the largest values are slower than the defaults, so every
  // timing is raised and restored one at a time
  for (const Field& field : timing_registers()) {
    expect_write(env, field.addr, 0xFFFFFFFF, 0xF, false, field.name);
    expect_read(env, field.addr, field.writable, field.name);
    expect_write(env, field.addr, 0xFFFFFF00u | field.reset, 0x1, false, field.name);
    expect_read(env, field.addr, (field.writable & ~0xFFu) | (field.reset & 0xFF), field.name);
    expect_write(env, field.addr, field.reset, 0x2, false, field.name);
    expect_read(env, field.addr, field.reset, field.name);
  }

  // bits 1:0 of the address are ignored
  for (uint16_t low = 1; low < 4; ++low) {
    expect_read(env, reg::ID + low, reg::ID_VALUE, "ID at an unaligned address");
    expect_write(env, reg::CACHE_CTRL + low, 0x00000201, 0xF, false, "CACHE_CTRL");
    expect_read(env, reg::CACHE_CTRL, 0x00000201, "CACHE_CTRL after an unaligned write");
  }
  expect_write(env, reg::CACHE_CTRL, 0x00000413, 0xF, false, "CACHE_CTRL");

  // fields of the mixed registers
  expect_write(env, reg::MAINT_CMD, 0xFFFFFFFE, 0xF, false, "MAINT_CMD without start");
  expect_read(env, reg::MAINT_CMD, 0x6, "MAINT_CMD");
  env.step(20);
  expect_read(env, reg::MAINT_STATUS, 0, "MAINT_STATUS after a write without start");
  expect_write(env, reg::MAINT_CMD, 0x1, 0x2, false, "MAINT_CMD start without strobe 0");
  env.step(20);
  expect_read(env, reg::MAINT_STATUS, 0, "MAINT_STATUS after a start without strobe 0");
  expect_write(env, reg::MAINT_CMD, 0, 0xF, false, "MAINT_CMD");
  expect_read(env, reg::MAINT_CMD, 0, "MAINT_CMD");
  expect_write(env, reg::ERR_INJ_TAG, 0xFFFFFFFE, 0xF, false, "ERR_INJ_TAG without arm");
  expect_read(env, reg::ERR_INJ_TAG, 0x110, "ERR_INJ_TAG");
  expect_write(env, reg::ERR_INJ_TAG, 0, 0xF, false, "ERR_INJ_TAG");
  expect_read(env, reg::ERR_INJ_TAG, 0, "ERR_INJ_TAG");
  for (uint32_t channel = 0; channel < CHANNELS; ++channel) {
    expect_write(env, reg::ERR_INJ_NEAR, 0xFFFFFFCEu | (channel << 4), 0xF, false,
                 "ERR_INJ_NEAR without arm");
    expect_read(env, reg::ERR_INJ_NEAR, 0x100 | (channel << 4), "ERR_INJ_NEAR");
  }
  expect_write(env, reg::ERR_INJ_NEAR, 0, 0xF, false, "ERR_INJ_NEAR");
  expect_read(env, reg::ERR_INJ_NEAR, 0, "ERR_INJ_NEAR");
  expect_write(env, reg::WAY_PWR_CMD, 0xFFFFFFFC, 0xF, false, "WAY_PWR_CMD of four ways");
  expect_read(env, reg::WAY_PWR_CMD, 4, "WAY_PWR_CMD");
  wait_status(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, reg::IRQ_PWR_DONE, 200,
              "IRQ_STATUS.pwr_done after a command of the current ways");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0x1, false, "IRQ_STATUS");

  // read-only registers ignore writes and answer without error
  const uint16_t read_only[] = {reg::ID,           reg::CONFIG,          reg::MAINT_STATUS,
                                reg::WAY_PWR_STATUS, reg::ERR_LOG_SET,     reg::ERR_LOG_ADDR_LO,
                                reg::ERR_LOG_ADDR_HI};
  for (uint16_t addr : read_only) expect_write(env, addr, 0xFFFFFFFF, 0xF, false, "read-only");
  expect_read(env, reg::ID, reg::ID_VALUE, "ID after a write");
  expect_read(env, reg::CONFIG, config_value(env.set_w()), "CONFIG after a write");
  env.step(20);
  expect_read(env, reg::WAY_PWR_STATUS, 4, "WAY_PWR_STATUS after a write");
  expect_read(env, reg::ERR_LOG_SET, 0, "ERR_LOG_SET after a write");
  expect_read(env, reg::ERR_LOG_ADDR_LO, 0, "ERR_LOG_ADDR_LO after a write");
  expect_read(env, reg::ERR_LOG_ADDR_HI, 0, "ERR_LOG_ADDR_HI after a write");
  expect_write(env, reg::ERR_LOG_INFO, 0xFFFFFFFF, 0xF, false, "ERR_LOG_INFO");
  expect_read(env, reg::ERR_LOG_INFO, 0, "ERR_LOG_INFO after a write with no error held");
  expect_write(env, reg::IRQ_STATUS, 0xFFFFFFFF, 0xF, false, "IRQ_STATUS");
  expect_read(env, reg::IRQ_STATUS, 0, "IRQ_STATUS after a write with no bit set");
  expect_read(env, reg::MAINT_STATUS, 0, "MAINT_STATUS after a write");

  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Offsets that the map does not list answer with PSLVERR, read zero and
// ignore writes
int regs_unmapped(Env& env) {
  if (!begin(env)) return env.finish();
  std::vector<uint16_t> holes = {0x008, 0x00C, 0x014, 0x034, 0x038, 0x03C, 0x058, 0x05C, 0x068,
                                 0x06C, 0x07C, 0x088, 0x09C, 0x0A8, 0x0BC, 0x0D0, 0x0DC, 0x0F8,
                                 0x0FC, 0x150, 0x154, 0x1FC, 0x400, 0x7FC, 0x800, 0xFFC};
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    for (uint16_t offset = 0x24; offset < 0x40; offset += 4)
      holes.push_back(reg::CHANNEL_BASE + 0x40 * channel + offset);
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint16_t offset = 0x38; offset < 0x40; offset += 4)
      holes.push_back(reg::SLICE_BASE + 0x40 * slice + offset);
  for (uint16_t offset = 0x80; offset < 0x100; offset += 0x14) holes.push_back(reg::SLICE_BASE + offset);

  for (uint16_t addr : holes) {
    bool slverr = false;
    const uint32_t value = env.apb_read(addr, &slverr);
    env.checker().check(slverr && value == 0, "read of unmapped 0x%03x gave 0x%08x, PSLVERR %d",
                        addr, value, slverr);
    expect_write(env, addr, 0xFFFFFFFF, 0xF, true, "unmapped offset");
  }

  // the writes changed no mapped register
  for (const Field& field : rw_registers()) expect_read(env, field.addr, field.reset, field.name);
  for (const Field& field : timing_registers())
    expect_read(env, field.addr, field.reset, field.name);
  expect_read(env, reg::MAINT_STATUS, 0, "MAINT_STATUS");
  expect_read(env, reg::IRQ_STATUS, 0, "IRQ_STATUS");
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Maintenance and way power commands, their rejection while another command
// runs, and the interrupt bits they set
int regs_commands(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);

  // dirty data whose write-backs are held, so that commands stay busy
  const std::vector<uint64_t> sbs = in_slice(env, 0, 16, 0xB0000);
  for (unsigned index = 0; index < sbs.size(); ++index)
    env.submit(index % HOST_PORTS, full_write(env, sector_addr(sbs[index], index), WRITE_ALLOC));
  settle(env);

  // illegal way counts are rejected and leave the register as it was
  for (uint32_t ways : {0u, 3u, 5u, 6u, 7u})
    expect_write(env, reg::WAY_PWR_CMD, ways, 0x1, true, "illegal WAY_PWR_CMD");
  expect_read(env, reg::WAY_PWR_CMD, 4, "WAY_PWR_CMD after rejected commands");
  expect_write(env, reg::WAY_PWR_CMD, 3, 0xE, false, "WAY_PWR_CMD without strobe 0");
  expect_read(env, reg::WAY_PWR_CMD, 4, "WAY_PWR_CMD after a write without strobe 0");

  // a command for the current ways completes at once
  expect_write(env, reg::WAY_PWR_CMD, 4, 0x1, false, "WAY_PWR_CMD of the current ways");
  wait_status(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, reg::IRQ_PWR_DONE, 200,
              "IRQ_STATUS.pwr_done after a command of the current ways");
  expect_read(env, reg::WAY_PWR_STATUS, 4, "WAY_PWR_STATUS");
  env.checker().check(env.irq(), "o_irq low with pwr_done set and enabled");
  expect_write(env, reg::IRQ_ENABLE, 0x3D, 0xF, false, "IRQ_ENABLE");
  env.step(2);
  env.checker().check(!env.irq(), "o_irq high with pwr_done disabled");
  expect_write(env, reg::IRQ_STATUS, 0x7D, 0xF, false, "IRQ_STATUS write of 0 to pwr_done");
  expect_read(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, "IRQ_STATUS");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0xE, false, "IRQ_STATUS lane 0 masked");
  expect_read(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, "IRQ_STATUS");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0x1, false, "IRQ_STATUS");
  expect_read(env, reg::IRQ_STATUS, 0, "IRQ_STATUS after writing 1");
  expect_write(env, reg::IRQ_ENABLE, 0x3F, 0xF, false, "IRQ_ENABLE");

  // a whole-cache clean held by far memory rejects every other command
  env.far(0).settings().awready_rate = 0.0;
  env.far(1).settings().awready_rate = 0.0;
  expect_write(env, reg::MAINT_CMD, 0x1, 0xF, false, "MAINT_CMD clean");
  env.step(1);
  expect_read(env, reg::MAINT_STATUS, reg::MAINT_BUSY, "MAINT_STATUS while the clean runs");
  env.step(200);
  expect_write(env, reg::MAINT_CMD, 0x7, 0xF, true, "MAINT_CMD while busy");
  expect_read(env, reg::MAINT_CMD, 0, "MAINT_CMD after a rejected command");
  expect_write(env, reg::WAY_PWR_CMD, 2, 0x1, true, "WAY_PWR_CMD while the clean runs");
  expect_read(env, reg::WAY_PWR_CMD, 4, "WAY_PWR_CMD after a rejected command");
  expect_read(env, reg::MAINT_STATUS, reg::MAINT_BUSY, "MAINT_STATUS while the clean is held");
  expect_write(env, reg::MAINT_START_LO, 0x1234, 0xF, false, "MAINT_START_LO while busy");
  expect_read(env, reg::MAINT_START_LO, 0x1234, "MAINT_START_LO");
  env.far(0).settings().awready_rate = 1.0;
  env.far(1).settings().awready_rate = 1.0;
  wait_status(env, reg::MAINT_STATUS, 0x3, reg::MAINT_DONE, 100000, "the end of the clean");
  expect_read(env, reg::IRQ_STATUS, reg::IRQ_MAINT_DONE, "IRQ_STATUS after the clean");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_MAINT_DONE, 0xF, false, "IRQ_STATUS");
  expect_write(env, reg::MAINT_START_LO, 0, 0xF, false, "MAINT_START_LO");

  // a range whose start is above its end covers nothing and completes
  env.maint_range(0x200, 0x100);
  expect_write(env, reg::MAINT_CMD, 0x7, 0xF, false, "MAINT_CMD empty range");
  wait_status(env, reg::MAINT_STATUS, 0x3, reg::MAINT_DONE, 20000, "the end of an empty range");
  expect_read(env, reg::MAINT_CMD, 0x6, "MAINT_CMD keeps op and range");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_MAINT_DONE, 0xF, false, "IRQ_STATUS");
  expect_write(env, reg::MAINT_CMD, 0, 0xF, false, "MAINT_CMD");
  env.maint_range(0, 0);

  // dirty data in ways 2 and 3, then a shrink held by far memory
  const std::vector<uint64_t> set_sbs = same_set(env, 1, 6, 4, 0xC0000);
  for (unsigned way = 0; way < 4; ++way)
    perform(env, way, full_write(env, sector_addr(set_sbs[way], way), WRITE_ALLOC));
  settle(env);
  env.far(0).settings().awready_rate = 0.0;
  env.far(1).settings().awready_rate = 0.0;
  expect_write(env, reg::WAY_PWR_CMD, 2, 0x1, false, "WAY_PWR_CMD of two ways");
  env.step(1);
  expect_read(env, reg::WAY_PWR_STATUS, reg::WAY_PWR_BUSY | 4, "WAY_PWR_STATUS while shrinking");
  env.step(300);
  const bool held = (env.apb_read(reg::WAY_PWR_STATUS) & reg::WAY_PWR_BUSY) != 0;
  env.checker().check(held, "way power command done with its write-backs held");
  if (held) {
    expect_write(env, reg::MAINT_CMD, 0x1, 0x1, true, "MAINT_CMD while ways shrink");
    expect_write(env, reg::WAY_PWR_CMD, 1, 0x1, true, "WAY_PWR_CMD while ways shrink");
    expect_read(env, reg::WAY_PWR_CMD, 2, "WAY_PWR_CMD after a rejected command");
    expect_read(env, reg::MAINT_STATUS, reg::MAINT_DONE, "MAINT_STATUS while ways shrink");
  }
  env.far(0).settings().awready_rate = 1.0;
  env.far(1).settings().awready_rate = 1.0;
  wait_status(env, reg::WAY_PWR_STATUS, 0x107, 2, 200000, "two ways");
  expect_read(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, "IRQ_STATUS after the shrink");
  expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0xF, false, "IRQ_STATUS");
  for (uint32_t ways : {1u, 4u}) {
    expect_write(env, reg::WAY_PWR_CMD, ways, 0x1, false, "WAY_PWR_CMD");
    wait_status(env, reg::WAY_PWR_STATUS, 0x107, ways, 200000, "the way count");
    expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0xF, false, "IRQ_STATUS");
  }
  for (unsigned way = 0; way < 4; ++way)
    perform(env, way, sector_read(sector_addr(set_sbs[way], way), READ_ALLOC, 0, 3));
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// Every counter clears on a write with any strobe set and keeps counting on
// a write with none, and the error log clears only on a 1 in lane 0
int regs_counters(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, true);

  // traffic on every channel and both slices, one far read error
  TrafficProfile profile;
  profile.lock_share = 0.0;
  for (uint64_t sb = 0xD0000; profile.superblocks.size() < 64; sb += 5)
    profile.superblocks.push_back(sb);
  start_traffic(env, profile);
  env.step(4000);
  env.on_cycle = nullptr;
  settle(env);
  const uint64_t failing = sector_addr(in_slice(env, 1, 1, 0xE0000)[0], 4);
  env.far(1).fail_read(failing, false);
  TxnPtr failed = sector_read(failing, NO_ALLOC, 0, 6);
  failed->may_fail = true;
  perform(env, 2, failed);
  settle(env);

  // error log: kept on a write of 0 or a 1 outside lane 0
  const uint32_t info = env.apb_read(reg::ERR_LOG_INFO);
  env.checker().check((info & 0x71) == ((reg::ERR_FAR_READ << 4) | 1),
                      "ERR_LOG_INFO 0x%08x after a far read error", info);
  expect_write(env, reg::ERR_LOG_INFO, 0xFFFFFFFE, 0xF, false, "ERR_LOG_INFO write of 0");
  expect_read(env, reg::ERR_LOG_INFO, info, "ERR_LOG_INFO after a write of 0");
  expect_write(env, reg::ERR_LOG_INFO, 0x00000101, 0x2, false, "ERR_LOG_INFO lane 0 masked");
  expect_read(env, reg::ERR_LOG_INFO, info, "ERR_LOG_INFO with lane 0 masked");
  expect_write(env, reg::ERR_LOG_INFO, 0x1, 0x1, false, "ERR_LOG_INFO clear");
  for (uint16_t addr = reg::ERR_LOG_INFO; addr <= reg::ERR_LOG_ADDR_HI; addr += 4)
    expect_read(env, addr, 0, "error log after its clear");
  const uint32_t irq = env.apb_read(reg::IRQ_STATUS);
  env.checker().check(irq & reg::IRQ_FAR_RD_ERR, "IRQ_STATUS.far_rd_err not set (0x%02x)", irq);
  expect_write(env, reg::IRQ_STATUS, irq, 0xF, false, "IRQ_STATUS");

  // counters that count only on traffic read zero after their clear
  std::vector<std::pair<uint16_t, bool>> counters;
  for (uint16_t addr = reg::ERR_CNT_TAG_CE; addr <= reg::ERR_CNT_FAR_WR; addr += 4)
    counters.push_back({addr, false});
  for (unsigned channel = 0; channel < CHANNELS; ++channel)
    for (uint16_t offset = 0; offset <= 0x20; offset += 4)
      counters.push_back({uint16_t(reg::CHANNEL_BASE + 0x40 * channel + offset),
                          offset >= reg::CH_REFAB});
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint16_t offset = 0; offset <= reg::SL_LINE_NEXT; offset += 4)
      counters.push_back({uint16_t(reg::SLICE_BASE + 0x40 * slice + offset), false});

  unsigned nonzero = 0;
  for (unsigned index = 0; index < counters.size(); ++index) {
    const uint16_t addr   = counters[index].first;
    const bool     idling = counters[index].second;
    const uint32_t before = env.apb_read(addr);
    nonzero += before != 0;
    expect_write(env, addr, 0x5A5A5A5A, 0x0, false, "counter write without strobes");
    const uint32_t kept = env.apb_read(addr);
    env.checker().check(kept >= before, "counter 0x%03x fell from %u to %u on a write without "
                        "strobes", addr, before, kept);
    const int64_t cleared = env.cycle();
    expect_write(env, addr, index, uint8_t(1u << (index % 4)), false, "counter clear");
    const uint32_t after = env.apb_read(addr);
    if (idling)
      env.checker().check(after <= uint32_t(env.cycle() - cleared),
                          "counter 0x%03x reads %u %lld cycles after its clear", addr, after,
                          static_cast<long long>(env.cycle() - cleared));
    else
      env.checker().check(after == 0, "counter 0x%03x reads %u after its clear (%u before)", addr,
                          after, before);
  }
  env.checker().check(nonzero >= 30, "only %u counters counted before their clear", nonzero);
  settle(env);
  env.clean_and_compare();
  return env.finish();
}

// =============================================================================
// Way grow with no host traffic
// =============================================================================

// Every way of every set of both slices holds a dirty superblock. The cache
// shrinks to two ways, every superblock is written again without allocation,
// and the cache grows back to four ways with no host request, so the grow
// takes every lookup slot. Each added way must be initialized (section 8.5):
// no read may find a superblock that left at the shrink, every read returns
// the newest data, and no tag error is counted.
int dr25_grow_ubuf(Env& env) {
  if (!begin(env)) return env.finish();
  cache_ctrl(env, true, false, false);

  std::vector<uint64_t> all;
  for (unsigned slice = 0; slice < 2; ++slice)
    for (uint32_t set = 0; set < env.num_sets(); ++set)
      for (uint64_t sb : same_set(env, slice, set, 4, 0x100000)) all.push_back(sb);
  for (unsigned index = 0; index < all.size(); ++index)
    env.submit(index % HOST_PORTS,
               full_write(env, sector_addr(all[index], index % 32), WRITE_ALLOC, 0, index % 16));
  settle(env);

  for (uint32_t ways : {2u, 4u}) {
    if (ways == 4) {
      for (unsigned index = 0; index < all.size(); ++index)
        env.submit(index % HOST_PORTS,
                   full_write(env, sector_addr(all[index], index % 32), NO_ALLOC, 0, index % 16));
      settle(env);
    }
    expect_write(env, reg::WAY_PWR_CMD, ways, 0x1, false, "WAY_PWR_CMD");
    wait_status(env, reg::WAY_PWR_STATUS, 0x107, ways, 200000, "the way count");
    expect_read(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, "IRQ_STATUS after the way command");
    expect_write(env, reg::IRQ_STATUS, reg::IRQ_PWR_DONE, 0x1, false, "IRQ_STATUS");
  }

  for (unsigned index = 0; index < all.size(); ++index)
    env.submit(index % HOST_PORTS,
               sector_read(sector_addr(all[index], index % 32), NO_ALLOC, 0, index % 16));
  settle(env);
  expect_read(env, reg::ERR_CNT_TAG_CE, 0, "ERR_CNT_TAG_CE");
  expect_read(env, reg::ERR_CNT_TAG_UE, 0, "ERR_CNT_TAG_UE");
  expect_read(env, reg::IRQ_STATUS, 0, "IRQ_STATUS");
  env.clean_and_compare();
  return env.finish();
}

}  // namespace

// =============================================================================
// Registry
// =============================================================================

const std::vector<TestEntry>& cov_tests() {
  static const std::vector<TestEntry> list = {
      {"cov_srx_refab", cov_srx_refab},
      {"cov_clean_inv_whole_traffic", cov_clean_inv_whole_traffic},
      {"cov_replay_rearm", cov_replay_rearm},
      {"regs_fields", regs_fields},
      {"regs_unmapped", regs_unmapped},
      {"regs_commands", regs_commands},
      {"regs_counters", regs_counters},
      {"dr25_grow_ubuf", dr25_grow_ubuf},
  };
  return list;
}

}  // namespace bdz
