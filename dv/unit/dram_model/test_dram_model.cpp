// =============================================================================
// test_dram_model.cpp : self-test of the stacked-DRAM channel model
// =============================================================================

#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "dram_model.h"

using namespace bdz;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& why = "") {
  if (condition) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s%s%s\n", name.c_str(), why.empty() ? "" : ": ", why.c_str());
}

std::string listing(const DramChannel& dram) {
  std::ostringstream text;
  text << dram.violation_count() << " violations";
  size_t shown = 0;
  for (const DramViolation& violation : dram.violations()) {
    if (shown++ == 4) break;
    text << " [" << violation.cycle << " " << violation.rule << ": " << violation.detail << "]";
  }
  return text.str();
}

bool only(const DramChannel& dram, const std::string& rule, uint64_t count) {
  if (dram.violation_count() != count) return false;
  for (const DramViolation& violation : dram.violations())
    if (violation.rule != rule) return false;
  return true;
}

uint64_t count_of(const DramChannel& dram, const std::string& rule) {
  uint64_t count = 0;
  for (const DramViolation& violation : dram.violations()) count += violation.rule == rule;
  return count;
}

// Test encoder, a fixed linear map so that poisoned check bits can be predicted
uint8_t test_encoder(uint64_t data) {
  uint8_t check = 0;
  for (unsigned bit = 0; bit < 8; ++bit) {
    const uint64_t lane = 0x0101010101010101ull << bit;
    check |= static_cast<uint8_t>((__builtin_popcountll(data & lane) & 1) << bit);
  }
  return check;
}

struct Sector {
  uint64_t data[DRAM_BEATS][DRAM_WORDS];
  uint8_t  check[DRAM_BEATS][DRAM_WORDS];
};

Sector make_sector(std::mt19937_64& rng) {
  Sector sector;
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      sector.data[beat][word]  = rng();
      sector.check[beat][word] = static_cast<uint8_t>(rng());
    }
  }
  return sector;
}

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  struct Beat {
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
    uint8_t  mask;
  };

  struct Received {
    int64_t  edge;
    DramRead read;
  };

  explicit Bench(const DramTiming& initial) : timing(initial), dram(initial) {}

  DramTiming                   timing;
  DramChannel                  dram;
  std::multimap<int64_t, Beat> planned_writes;
  std::vector<Received>        received;

  int64_t now() const { return static_cast<int64_t>(dram.cycle()); }

  void set_timing(const DramTiming& next) {
    timing = next;
    dram.set_timing(next);
  }

  void step(uint8_t cmd = DRAM_NOP, unsigned bank = 0, unsigned row = 0, unsigned col = 0,
            bool rst_n = true) {
    DramPins pins;
    pins.rst_n   = rst_n;
    pins.cmd     = cmd;
    pins.bank    = static_cast<uint8_t>(bank);
    pins.row     = static_cast<uint16_t>(row);
    pins.col     = static_cast<uint8_t>(col);
    auto planned = planned_writes.find(now());
    if (planned != planned_writes.end()) {
      pins.wvalid = true;
      pins.wmask  = planned->second.mask;
      for (unsigned word = 0; word < DRAM_WORDS; ++word) {
        pins.wdata[word]  = planned->second.data[word];
        pins.wcheck[word] = planned->second.check[word];
      }
    }
    planned_writes.erase(now());
    const DramRead read = dram.edge(pins);
    if (read.rvalid) received.push_back({now(), read});
  }

  void until(int64_t edge) {
    if (edge < now()) throw std::logic_error("sequence needs a command in the past");
    while (now() < edge) step();
  }

  void at(int64_t edge, uint8_t cmd, unsigned bank = 0, unsigned row = 0, unsigned col = 0) {
    until(edge);
    step(cmd, bank, row, col);
  }

  void nop(unsigned count) { until(now() + count); }

  void plan_write(int64_t issue, const Sector& sector, uint8_t mask0 = 0, uint8_t mask1 = 0) {
    for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
      Beat entry;
      entry.mask = beat ? mask1 : mask0;
      for (unsigned word = 0; word < DRAM_WORDS; ++word) {
        entry.data[word]  = sector.data[beat][word];
        entry.check[word] = sector.check[beat][word];
      }
      planned_writes.insert({issue + timing.t_wl + beat, entry});
    }
  }

  void write_at(int64_t edge, unsigned bank, unsigned col, const Sector& sector, uint8_t mask0 = 0,
                uint8_t mask1 = 0) {
    until(edge);
    plan_write(edge, sector, mask0, mask1);
    step(DRAM_WR, bank, 0, col);
  }

  void write_at(int64_t edge, unsigned bank, unsigned col) {
    Sector sector{};
    write_at(edge, bank, col, sector);
  }

  void reset(unsigned cycles) {
    planned_writes.clear();
    for (unsigned cycle = 0; cycle < cycles; ++cycle) step(DRAM_NOP, 0, 0, 0, false);
  }

  void reset_and_init() {
    reset(4);
    nop(timing.t_init);
  }

  void drain() { nop(timing.t_rl + timing.t_wl + 8); }
};

// =============================================================================
// Random timings
// =============================================================================

DramTiming random_timing(std::mt19937_64& rng) {
  auto pick = [&rng](uint32_t low, uint32_t high) {
    return static_cast<uint32_t>(low + rng() % (high - low + 1));
  };
  DramTiming timing;
  timing.t_rcd   = pick(2, 12);
  timing.t_rp    = pick(2, 12);
  timing.t_ras   = pick(timing.t_rcd, 24);
  timing.t_rc    = pick(timing.t_ras + timing.t_rp, timing.t_ras + timing.t_rp + 6);
  timing.t_rl    = pick(1, 14);
  timing.t_wl    = pick(2, 8);
  timing.t_ccd   = pick(2, 4);
  timing.t_rrd   = pick(2, 4);
  timing.t_faw   = pick(4 * timing.t_rrd + 1, 4 * timing.t_rrd + 12);
  timing.t_wr    = pick(2, 12);
  timing.t_rtp   = pick(2, 6);
  timing.t_wtr   = pick(1, 8);
  timing.t_rtw   = pick(std::max<int>(timing.t_ccd + 1, int(timing.t_rl) + 2 - int(timing.t_wl)), 14);
  timing.t_refi  = pick(600, 2000);
  timing.t_rfcab = pick(20, 200);
  timing.t_rfcpb = pick(2 * timing.t_rrd + 1, 90);
  timing.t_xp    = pick(2, 8);
  timing.t_xs    = pick(timing.t_rfcab, timing.t_rfcab + 30);
  timing.t_cke   = pick(2, 6);
  timing.t_init  = pick(1, 80);
  return timing;
}

// =============================================================================
// One-cycle rule cases
// =============================================================================

// With offset -1 the sequence breaks the rule once, with offset 0 it is legal.
// A command one cycle early can also put its beats on an edge that is taken,
// which the second rule counts.
struct RuleCase {
  const char*                                  name;
  const char*                                  rule;
  uint64_t                                     count;
  std::function<void(DramTiming&)>             adjust;
  std::function<void(Bench&, int)>             sequence;
  const char*                                  also_rule  = nullptr;
  std::function<uint64_t(const DramTiming&)>   also_count = nullptr;
};

// Beats of two bursts t_ccd - 1 apart share an edge only when t_ccd is 2
uint64_t early_burst_overlap(const DramTiming& timing) { return timing.t_ccd == 2 ? 1 : 0; }

std::vector<RuleCase> rule_cases() {
  std::vector<RuleCase> cases;

  // Reset and initialization
  cases.push_back({"first command after tINIT", "tINIT", 1, nullptr, [](Bench& bench, int offset) {
                     bench.reset(3);
                     const int64_t rise = bench.now();
                     bench.at(rise + bench.timing.t_init + offset, DRAM_ACT, 0, 1);
                   }});
  cases.push_back({"command in reset", "cmd_in_reset", 1, nullptr, [](Bench& bench, int offset) {
                     bench.step(DRAM_NOP, 0, 0, 0, false);
                     bench.step(offset < 0 ? DRAM_ACT : DRAM_NOP, 0, 0, 0, false);
                     bench.nop(bench.timing.t_init);
                   }});

  // Row timings
  cases.push_back({"ACT to RD", "tRCD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 2, 9);
                     bench.at(start + bench.timing.t_rcd + offset, DRAM_RD, 2, 0, 4);
                   }});
  cases.push_back({"ACT to WR", "tRCD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 2, 9);
                     bench.write_at(start + bench.timing.t_rcd + offset, 2, 4);
                   }});
  cases.push_back({"ACT to PRE", "tRAS", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 6, 100);
                     bench.at(start + bench.timing.t_ras + offset, DRAM_PRE, 6);
                   }});
  cases.push_back({"ACT to PREA", "tRAS", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 5, 100);
                     bench.at(start + bench.timing.t_ras + offset, DRAM_PREA);
                   }});
  cases.push_back({"ACT to ACT same bank", "tRC", 1,
                   [](DramTiming& timing) { timing.t_rc = timing.t_ras + timing.t_rp + 3; },
                   [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 1, 7);
                     bench.at(start + bench.timing.t_ras, DRAM_PRE, 1);
                     bench.at(start + bench.timing.t_rc + offset, DRAM_ACT, 1, 8);
                   }});
  cases.push_back({"PRE to ACT", "tRP", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 1, 7);
                     bench.at(start + bench.timing.t_rc, DRAM_PRE, 1);
                     bench.at(start + bench.timing.t_rc + bench.timing.t_rp + offset, DRAM_ACT, 1,
                              8);
                   }});
  cases.push_back({"PREA to ACT other bank", "tRP", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 1, 7);
                     bench.at(start + bench.timing.t_rc, DRAM_PREA);
                     bench.at(start + bench.timing.t_rc + bench.timing.t_rp + offset, DRAM_ACT, 7,
                              8);
                   }});
  cases.push_back(
      {"PRE of precharged bank to ACT", "tRP", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_PRE, 3);
         bench.at(start + bench.timing.t_rp + offset, DRAM_ACT, 3, 8);
       }});
  cases.push_back({"ACT to ACT other bank", "tRRD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 0, 1);
                     bench.at(start + bench.timing.t_rrd + offset, DRAM_ACT, 1, 1);
                   }});
  cases.push_back({"REFPB to ACT other bank", "tRRD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_REFPB, 0);
                     bench.at(start + bench.timing.t_rrd + offset, DRAM_ACT, 1, 1);
                   }});
  cases.push_back({"REFPB to ACT same bank", "tRFCpb", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_REFPB, 0);
                     bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
                     bench.at(start + bench.timing.t_rfcpb + offset, DRAM_ACT, 0, 1);
                   }});
  cases.push_back({"fifth ACT in window", "tFAW", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     for (unsigned bank = 0; bank < 4; ++bank)
                       bench.at(start + bank * bench.timing.t_rrd, DRAM_ACT, bank, 3);
                     bench.at(start + bench.timing.t_faw + offset, DRAM_ACT, 4, 3);
                   }});
  cases.push_back({"sixth ACT in sliding window", "tFAW", 1,
                   [](DramTiming& timing) { timing.t_faw = 4 * timing.t_rrd + 6; },
                   [](Bench& bench, int offset) {
                     const int64_t start  = bench.now();
                     const int64_t second = start + bench.timing.t_rrd + 2;
                     bench.at(start, DRAM_ACT, 0, 3);
                     for (unsigned bank = 1; bank < 4; ++bank)
                       bench.at(second + (bank - 1) * bench.timing.t_rrd, DRAM_ACT, bank, 3);
                     bench.at(start + bench.timing.t_faw, DRAM_ACT, 4, 3);
                     bench.at(second + bench.timing.t_faw + offset, DRAM_ACT, 5, 3);
                   }});

  // Column timings
  cases.push_back({"RD to RD", "tCCD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 0, 1);
                     bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
                     const int64_t first = start + bench.timing.t_rrd + bench.timing.t_rcd;
                     bench.at(first, DRAM_RD, 0, 0, 1);
                     bench.at(first + bench.timing.t_ccd + offset, DRAM_RD, 1, 0, 2);
                   },
                   "data_bus_rd_rd", early_burst_overlap});
  cases.push_back({"WR to WR", "tCCD", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 0, 1);
                     bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
                     const int64_t first = start + bench.timing.t_rrd + bench.timing.t_rcd;
                     bench.write_at(first, 0, 1);
                     bench.write_at(first + bench.timing.t_ccd + offset, 1, 2);
                   },
                   "data_bus_wr_wr", early_burst_overlap});
  cases.push_back({"RD to PRE", "tRTP", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 9, 1);
                     const int64_t read = start + bench.timing.t_ras;
                     bench.at(read, DRAM_RD, 9, 0, 3);
                     bench.at(read + bench.timing.t_rtp + offset, DRAM_PRE, 9);
                   }});
  cases.push_back({"last write beat to PRE", "tWR", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 9, 1);
                     const int64_t write = start + bench.timing.t_ras;
                     bench.write_at(write, 9, 3);
                     bench.at(write + bench.timing.t_wl + 2 + bench.timing.t_wr + offset, DRAM_PRE,
                              9);
                   }});
  cases.push_back({"last write beat to PREA", "tWR", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 9, 1);
                     const int64_t write = start + bench.timing.t_ras;
                     bench.write_at(write, 9, 3);
                     bench.at(write + bench.timing.t_wl + 2 + bench.timing.t_wr + offset,
                              DRAM_PREA);
                   }});
  cases.push_back(
      {"last write beat to RD other bank", "tWTR", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
         const int64_t write = start + bench.timing.t_rrd + bench.timing.t_rcd;
         bench.write_at(write, 0, 5);
         bench.at(write + bench.timing.t_wl + 2 + bench.timing.t_wtr + offset, DRAM_RD, 1, 0, 5);
       }});
  cases.push_back({"RD to WR other bank", "tRTW", 1,
                   [](DramTiming& timing) {
                     if (timing.t_rl + 3 > timing.t_wl)
                       timing.t_rtw = std::max(timing.t_rtw, timing.t_rl + 3 - timing.t_wl);
                   },
                   [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 0, 1);
                     bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
                     const int64_t read = start + bench.timing.t_rrd + bench.timing.t_rcd;
                     bench.at(read, DRAM_RD, 0, 0, 5);
                     bench.write_at(read + bench.timing.t_rtw + offset, 1, 5);
                   }});
  // At its minimum t_rtw puts the WR's first beat on the edge after the last
  // read beat. One below, the register is refused and the WR still meets tRTW
  // but lands on read beat 1.
  cases.push_back({"WR t_rtw after RD, t_rtw at its minimum", "data_bus_rd_wr", 1,
                   [](DramTiming& timing) {
                     timing.t_rl  = std::max(timing.t_rl, timing.t_ccd + timing.t_wl - 1);
                     timing.t_rtw = timing.t_rl + 2 - timing.t_wl;
                   },
                   [](Bench& bench, int offset) {
                     if (offset < 0) {
                       DramTiming shorter = bench.timing;
                       --shorter.t_rtw;
                       bench.set_timing(shorter);
                     }
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 0, 1);
                     bench.at(start + bench.timing.t_rrd, DRAM_ACT, 1, 1);
                     const int64_t read = start + bench.timing.t_rrd + bench.timing.t_rcd;
                     bench.at(read, DRAM_RD, 0, 0, 5);
                     bench.write_at(read + bench.timing.t_rtw, 1, 5);
                   },
                   "timing_config", [](const DramTiming&) { return uint64_t{1}; }});

  // Refresh timings
  cases.push_back({"REFAB to ACT", "tRFCab", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_REFAB);
                     bench.at(start + bench.timing.t_rfcab + offset, DRAM_ACT, 0, 1);
                   }});
  cases.push_back({"REFAB to PDE", "tRFCab", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_REFAB);
                     bench.at(start + bench.timing.t_rfcab + offset, DRAM_PDE);
                   }});
  cases.push_back({"REFPB to PDE", "tRFCpb", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_REFPB, 4);
                     bench.at(start + bench.timing.t_rfcpb + offset, DRAM_PDE);
                   }});

  // Power timings
  cases.push_back({"PDE to PDX", "tCKE", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_PDE);
                     bench.at(start + bench.timing.t_cke + offset, DRAM_PDX);
                   }});
  cases.push_back({"PDX to ACT", "tXP", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_PDE);
                     bench.at(start + bench.timing.t_cke, DRAM_PDX);
                     bench.at(start + bench.timing.t_cke + bench.timing.t_xp + offset, DRAM_ACT, 0,
                              1);
                   }});
  cases.push_back({"SRE to SRX", "tCKE", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_SRE);
                     bench.at(start + bench.timing.t_cke + offset, DRAM_SRX);
                   }});
  cases.push_back({"SRX to ACT", "tXS", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_SRE);
                     bench.at(start + bench.timing.t_cke, DRAM_SRX);
                     bench.at(start + bench.timing.t_cke + bench.timing.t_xs + offset, DRAM_ACT, 0,
                              1);
                   }});
  cases.push_back(
      {"PDE after read beats", "pde_data_pending", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         const int64_t read = start + bench.timing.t_rcd;
         bench.at(read, DRAM_RD, 0, 0, 0);
         bench.at(read + bench.timing.t_rl + 2 + offset, DRAM_PDE);
       }});
  cases.push_back(
      {"PDE after write beats", "pde_data_pending", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         const int64_t write = start + bench.timing.t_rcd;
         bench.write_at(write, 0, 0);
         bench.at(write + bench.timing.t_wl + 2 + offset, DRAM_PDE);
       }});

  // Bank and power state rules
  cases.push_back({"ACT to open bank", "act_bank_open", 1, nullptr, [](Bench& bench, int offset) {
                     const int64_t start = bench.now();
                     bench.at(start, DRAM_ACT, 3, 1);
                     if (offset == 0) bench.at(start + bench.timing.t_ras, DRAM_PRE, 3);
                     bench.at(start + bench.timing.t_rc + bench.timing.t_rp, DRAM_ACT, 3, 2);
                   }});
  cases.push_back(
      {"RD to precharged bank", "column_bank_closed", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         if (offset == 0) bench.at(start, DRAM_ACT, 3, 1);
         bench.at(start + bench.timing.t_rcd, DRAM_RD, 3, 0, 1);
       }});
  cases.push_back(
      {"WR to precharged bank", "column_bank_closed", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         if (offset == 0) bench.at(start, DRAM_ACT, 3, 1);
         bench.write_at(start + bench.timing.t_rcd, 3, 1);
       }});
  cases.push_back(
      {"REFAB with a bank open", "refab_bank_open", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 2, 1);
         if (offset == 0) bench.at(start + bench.timing.t_ras, DRAM_PRE, 2);
         bench.at(start + bench.timing.t_ras + bench.timing.t_rp, DRAM_REFAB);
       }});
  cases.push_back(
      {"REFPB to open bank", "refpb_bank_open", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 2, 1);
         bench.at(start + bench.timing.t_rcd, DRAM_REFPB, offset < 0 ? 2 : 3);
       }});
  cases.push_back(
      {"SRE with a bank open", "sre_bank_open", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 2, 1);
         if (offset == 0) bench.at(start + bench.timing.t_ras, DRAM_PREA);
         bench.at(start + bench.timing.t_ras + bench.timing.t_rp, DRAM_SRE);
       }});
  cases.push_back(
      {"ACT in power-down", "cmd_in_powerdown", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_PDE);
         if (offset < 0) bench.at(start + 1, DRAM_ACT, 0, 1);
         bench.at(start + bench.timing.t_cke + 1, DRAM_PDX);
       }});
  cases.push_back(
      {"SRX in power-down", "cmd_in_powerdown", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_PDE);
         bench.at(start + bench.timing.t_cke + 1, offset < 0 ? DRAM_SRX : DRAM_PDX);
       }});
  cases.push_back(
      {"REFAB in self-refresh", "cmd_in_selfrefresh", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_SRE);
         if (offset < 0) bench.at(start + 1, DRAM_REFAB);
         bench.at(start + bench.timing.t_cke + 1, DRAM_SRX);
       }});
  cases.push_back({"PDX outside power-down", "pdx_not_powered_down", 1, nullptr,
                   [](Bench& bench, int offset) { bench.step(offset < 0 ? DRAM_PDX : DRAM_NOP); }});
  cases.push_back({"SRX outside self-refresh", "srx_not_in_selfrefresh", 1, nullptr,
                   [](Bench& bench, int offset) { bench.step(offset < 0 ? DRAM_SRX : DRAM_NOP); }});
  for (uint8_t code = 12; code < 16; ++code) {
    cases.push_back(
        {"reserved command code", "reserved_cmd", 1, nullptr,
         [code](Bench& bench, int offset) { bench.step(offset < 0 ? code : uint8_t{DRAM_NOP}); }});
  }
  cases.push_back(
      {"bank field out of range", "address_range", 1, nullptr,
       [](Bench& bench, int offset) { bench.step(DRAM_ACT, offset < 0 ? 16 : 15, 1); }});

  // Write data beats
  cases.push_back(
      {"wvalid with no WR", "wvalid_unexpected", 1, nullptr, [](Bench& bench, int offset) {
         if (offset < 0) bench.planned_writes.insert({bench.now() + 2, Bench::Beat{}});
         bench.nop(4);
       }});
  cases.push_back(
      {"wvalid one beat late", "wvalid_unexpected", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         const int64_t write = start + bench.timing.t_rcd;
         bench.write_at(write, 0, 1);
         if (offset < 0)
           bench.planned_writes.insert({write + bench.timing.t_wl + 2, Bench::Beat{}});
       }});
  cases.push_back(
      {"second write beat missing", "wdata_missing", 1, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         const int64_t write = start + bench.timing.t_rcd;
         bench.write_at(write, 0, 1);
         if (offset < 0) bench.planned_writes.erase(write + bench.timing.t_wl + 1);
       }});
  cases.push_back(
      {"wvalid in reset", "wvalid_unexpected", 2, nullptr, [](Bench& bench, int offset) {
         const int64_t start = bench.now();
         bench.at(start, DRAM_ACT, 0, 1);
         bench.write_at(start + bench.timing.t_rcd, 0, 1);
         if (offset == 0) bench.planned_writes.clear();
         for (unsigned cycle = 0; cycle < bench.timing.t_wl + 4; ++cycle)
           bench.step(DRAM_NOP, 0, 0, 0, false);
       }});
  return cases;
}

void run_rule_cases(const DramTiming& base, const std::string& label) {
  for (const RuleCase& rule_case : rule_cases()) {
    DramTiming timing = base;
    if (rule_case.adjust) rule_case.adjust(timing);
    for (int offset : {-1, 0}) {
      const std::string name =
          label + " " + rule_case.name + (offset < 0 ? " (broken)" : " (legal)");
      Bench bench(timing);
      try {
        bench.reset_and_init();
        rule_case.sequence(bench, offset);
        bench.drain();
      } catch (const std::exception& error) {
        check(false, name, error.what());
        continue;
      }
      if (offset < 0 && rule_case.also_rule) {
        const uint64_t also = rule_case.also_count(timing);
        check(bench.dram.violation_count() == rule_case.count + also &&
                  count_of(bench.dram, rule_case.rule) == rule_case.count &&
                  count_of(bench.dram, rule_case.also_rule) == also,
              name, listing(bench.dram));
      } else if (offset < 0) {
        check(only(bench.dram, rule_case.rule, rule_case.count), name, listing(bench.dram));
      } else
        check(bench.dram.violation_count() == 0, name, listing(bench.dram));
    }
  }
}

// =============================================================================
// Data path
// =============================================================================

void test_write_read_masks() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(11);
  bench.reset_and_init();

  const Sector  first  = make_sector(rng);
  const Sector  second = make_sector(rng);
  const uint8_t mask0  = 0x5;
  const uint8_t mask1  = 0xe;

  const int64_t start = bench.now();
  bench.at(start, DRAM_ACT, 7, 1234);
  bench.write_at(start + timing.t_rcd, 7, 17, first);
  bench.write_at(start + timing.t_rcd + timing.t_ccd, 7, 17, second, mask0, mask1);
  const int64_t read = bench.now() + timing.t_wl + 2 + timing.t_wtr;
  bench.at(read, DRAM_RD, 7, 0, 17);
  bench.drain();

  check(bench.dram.violation_count() == 0, "write and masked rewrite legal", listing(bench.dram));
  check(bench.received.size() == 2, "read returns two beats");
  if (bench.received.size() != 2) return;
  check(bench.received[0].edge == read + timing.t_rl, "beat 0 at tRL");
  check(bench.received[1].edge == read + timing.t_rl + 1, "beat 1 at tRL + 1");

  bool match = true;
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    const uint8_t mask = beat ? mask1 : mask0;
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      const Sector& source = (mask >> word) & 1 ? first : second;
      match &= bench.received[beat].read.rdata[word] == source.data[beat][word];
      match &= bench.received[beat].read.rcheck[word] == source.check[beat][word];
    }
  }
  check(match, "masked words keep old data and check bits");
  check(bench.dram.written_words(7, 1234, 17) == 0xff, "all words marked written");
  check(bench.dram.stats().uninitialized_reads == 0, "no uninitialized read");
  check(bench.dram.stats().writes == 2 && bench.dram.stats().reads == 1, "column counts");
}

void test_back_to_back_reads() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(12);
  bench.reset_and_init();

  std::vector<Sector> sectors;
  const int64_t       start = bench.now();
  bench.at(start, DRAM_ACT, 0, 5);
  int64_t edge = start + timing.t_rcd;
  for (unsigned col = 0; col < 4; ++col) {
    sectors.push_back(make_sector(rng));
    bench.write_at(edge, 0, col, sectors.back());
    edge += timing.t_ccd;
  }
  const int64_t first_read = edge - timing.t_ccd + timing.t_wl + 2 + timing.t_wtr;
  for (unsigned col = 0; col < 4; ++col)
    bench.at(first_read + col * timing.t_ccd, DRAM_RD, 0, 0, col);
  bench.drain();

  check(bench.dram.violation_count() == 0, "back-to-back bursts legal", listing(bench.dram));
  check(bench.received.size() == 8, "eight read beats");
  if (bench.received.size() != 8) return;
  bool match = true;
  for (unsigned index = 0; index < 8; ++index) {
    match &= bench.received[index].edge == first_read + timing.t_rl + index;
    for (unsigned word = 0; word < DRAM_WORDS; ++word)
      match &= bench.received[index].read.rdata[word] == sectors[index / 2].data[index % 2][word];
  }
  check(match, "back-to-back read beats contiguous and in order");
  check(bench.dram.stats().bus_busy_beats == 16, "bus busy beats count reads and writes");
}

void test_write_latency_minimum() {
  DramTiming timing;
  timing.t_wl = 2;
  Bench           bench(timing);
  std::mt19937_64 rng(13);
  bench.reset_and_init();
  const Sector  sector = make_sector(rng);
  const int64_t start  = bench.now();
  bench.at(start, DRAM_ACT, 1, 2);
  bench.write_at(start + timing.t_rcd, 1, 3, sector);
  bench.at(start + timing.t_rcd + timing.t_wl + 2 + timing.t_wtr, DRAM_RD, 1, 0, 3);
  bench.drain();
  check(bench.dram.violation_count() == 0, "tWL 2 legal", listing(bench.dram));
  check(bench.received.size() == 2 && bench.received[1].read.rdata[3] == sector.data[1][3],
        "tWL 2 data written");
}

void test_rows_open_across_power_down() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(14);
  bench.reset_and_init();
  const Sector  sector = make_sector(rng);
  const int64_t start  = bench.now();
  bench.at(start, DRAM_ACT, 4, 77);
  const int64_t write = start + timing.t_rcd;
  bench.write_at(write, 4, 9, sector);
  const int64_t entry = write + timing.t_wl + 2;
  bench.at(entry, DRAM_PDE);
  bench.at(entry + 40, DRAM_PDX);
  const int64_t read = entry + 40 + timing.t_xp;
  bench.at(read, DRAM_RD, 4, 0, 9);
  bench.drain();
  check(bench.dram.violation_count() == 0, "power-down with a row open legal", listing(bench.dram));
  check(bench.dram.bank_open(4) && bench.dram.open_row(4) == 77, "row still open after power-down");
  check(bench.received.size() == 2 && bench.received[0].read.rdata[0] == sector.data[0][0],
        "read after power-down returns the data");
  check(bench.dram.stats().power_down_cycles == 40, "power-down cycles");
}

void test_uninitialized_reads() {
  DramTiming timing;
  Bench      bench(timing);
  bench.dram.set_check_encoder(test_encoder);
  bench.reset_and_init();
  const int64_t start = bench.now();
  bench.at(start, DRAM_ACT, 11, 500);
  bench.at(start + timing.t_rcd, DRAM_RD, 11, 0, 30);
  bench.at(start + timing.t_rcd + timing.t_ccd, DRAM_RD, 11, 0, 30);
  bench.drain();

  check(bench.dram.violation_count() == 0, "uninitialized read is not a violation",
        listing(bench.dram));
  check(bench.dram.stats().uninitialized_reads == 2, "uninitialized reads counted");
  check(bench.received.size() == 4, "uninitialized read returns beats");
  if (bench.received.size() != 4) return;

  bool     repeat       = true;
  bool     poisoned     = true;
  bool     matches_peek = true;
  uint64_t data[DRAM_WORDS];
  uint8_t  check_bits[DRAM_WORDS];
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    bench.dram.peek(11, 500, 30, beat, data, check_bits);
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      const DramRead& read = bench.received[beat].read;
      repeat &= read.rdata[word] == bench.received[beat + 2].read.rdata[word];
      poisoned &= read.rcheck[word] == static_cast<uint8_t>(test_encoder(read.rdata[word]) ^ 0x03);
      matches_peek &= read.rdata[word] == data[word] && read.rcheck[word] == check_bits[word];
    }
  }
  check(repeat, "uninitialized pattern is fixed");
  check(poisoned, "uninitialized check bits are invalid");
  check(matches_peek, "peek shows the uninitialized pattern");
  check(!bench.dram.written(11, 500, 30), "unwritten column not marked written");

  DramChannel other;
  uint64_t    other_data[DRAM_WORDS];
  uint8_t     other_check[DRAM_WORDS];
  other.peek(11, 500, 30, 0, other_data, other_check);
  bench.dram.peek(11, 500, 30, 0, data, check_bits);
  check(other_data[2] == data[2], "pattern depends only on the address");
  other.peek(11, 500, 31, 0, other_data, other_check);
  check(other_data[2] != data[2], "pattern differs between columns");
}

void test_partial_write_of_unwritten_column() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(15);
  bench.reset_and_init();
  const Sector  sector = make_sector(rng);
  const int64_t start  = bench.now();
  bench.at(start, DRAM_ACT, 2, 3);
  bench.write_at(start + timing.t_rcd, 2, 4, sector, 0xe, 0xf);
  bench.at(start + timing.t_rcd + timing.t_wl + 2 + timing.t_wtr, DRAM_RD, 2, 0, 4);
  bench.drain();
  check(bench.dram.violation_count() == 0, "partial write legal", listing(bench.dram));
  check(bench.dram.written_words(2, 3, 4) == 0x01, "only the written word is marked");
  check(bench.dram.written(2, 3, 4), "partly written column reports written");
  check(bench.dram.stats().uninitialized_reads == 1, "read of partly written column counted");
  check(bench.received.size() == 2 && bench.received[0].read.rdata[0] == sector.data[0][0],
        "written word reads back");
}

void test_flip_bit() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(16);
  bench.reset_and_init();
  const Sector  sector = make_sector(rng);
  const int64_t start  = bench.now();
  bench.at(start, DRAM_ACT, 8, 64);
  bench.write_at(start + timing.t_rcd, 8, 2, sector);
  bench.drain();

  bench.dram.flip_bit(8, 64, 2, 1, 70);
  bench.dram.flip_bit(8, 64, 2, 0, 256 + 8 * 3 + 5);
  bench.at(bench.now(), DRAM_RD, 8, 0, 2);
  bench.drain();
  check(bench.dram.violation_count() == 0, "flip then read legal", listing(bench.dram));
  check(bench.received.size() == 2, "flipped column reads back");
  if (bench.received.size() != 2) return;
  check(bench.received[1].read.rdata[1] == (sector.data[1][1] ^ (1ull << 6)), "data bit flipped");
  check(bench.received[1].read.rdata[0] == sector.data[1][0], "other words untouched");
  check(bench.received[0].read.rcheck[3] == (sector.check[0][3] ^ 0x20), "check bit flipped");
  check(bench.received[0].read.rdata[3] == sector.data[0][3], "data under flipped check untouched");

  bool threw = false;
  try {
    bench.dram.flip_bit(8, 64, 2, 0, 288);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  check(threw, "flip_bit rejects bit 288");
}

void test_reset_drops_contents() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(17);
  bench.reset_and_init();
  const int64_t start = bench.now();
  bench.at(start, DRAM_ACT, 1, 1);
  bench.write_at(start + timing.t_rcd, 1, 1, make_sector(rng));
  bench.drain();
  check(bench.dram.written(1, 1, 1), "column written before reset");
  bench.reset(2);
  check(bench.dram.in_reset() && !bench.dram.bank_open(1), "reset closes banks");
  check(!bench.dram.written(1, 1, 1), "reset drops contents");
  bench.nop(timing.t_init);
  bench.at(bench.now(), DRAM_ACT, 1, 1);
  bench.at(bench.now() + timing.t_rcd - 1, DRAM_RD, 1, 0, 1);
  bench.drain();
  check(bench.dram.violation_count() == 0, "traffic after reset legal", listing(bench.dram));
  check(bench.dram.stats().uninitialized_reads == 1, "read after reset is uninitialized");
}

void test_reset_mid_burst() {
  DramTiming timing;
  Bench      bench(timing);
  bench.reset_and_init();
  const int64_t start = bench.now();
  bench.at(start, DRAM_ACT, 1, 1);
  bench.at(start + timing.t_rcd, DRAM_RD, 1, 0, 1);
  bench.reset(1);
  bench.nop(timing.t_init + timing.t_rl + 4);
  check(bench.dram.violation_count() == 0, "reset in mid-burst legal", listing(bench.dram));
  check(bench.received.empty(), "reset cancels read beats");

  // First command exactly tINIT after the rise
  bench.reset(3);
  const int64_t rise = bench.now();
  bench.at(rise + timing.t_init, DRAM_ACT, 0, 1);
  check(bench.dram.violation_count() == 0, "access in the first legal cycle", listing(bench.dram));
}

// =============================================================================
// Data bus
// =============================================================================

// Four WRs, four RDs and four more WRs at the closest legal spacing. The
// beats of each stream are contiguous, and the second write stream starts on
// the edge after the last read beat.
void test_bus_back_to_back() {
  DramTiming timing;
  timing.t_rtw = timing.t_rl + 2 - timing.t_wl;
  Bench           bench(timing);
  std::mt19937_64 rng(21);
  bench.reset_and_init();

  std::vector<Sector> sectors;
  const int64_t       start = bench.now();
  bench.at(start, DRAM_ACT, 3, 40);
  const int64_t first_write = start + timing.t_rcd;
  for (unsigned col = 0; col < 4; ++col) {
    sectors.push_back(make_sector(rng));
    bench.write_at(first_write + col * timing.t_ccd, 3, col, sectors.back());
  }
  const int64_t first_read = first_write + 3 * timing.t_ccd + timing.t_wl + 2 + timing.t_wtr;
  for (unsigned col = 0; col < 4; ++col)
    bench.at(first_read + col * timing.t_ccd, DRAM_RD, 3, 0, col);
  const int64_t last_read_beat = first_read + 3 * timing.t_ccd + timing.t_rl + 1;
  const int64_t next_write     = last_read_beat + 1 - timing.t_wl;
  for (unsigned col = 4; col < 8; ++col) {
    sectors.push_back(make_sector(rng));
    bench.write_at(next_write + (col - 4) * timing.t_ccd, 3, col, sectors.back());
  }
  bench.drain();

  check(bench.dram.violation_count() == 0, "bus back-to-back stream legal", listing(bench.dram));
  check(bench.dram.stats().bus_busy_beats == 24, "bus back-to-back stream beats",
        std::to_string(bench.dram.stats().bus_busy_beats) + " beats");
  bool match = true;
  for (unsigned col = 0; col < 8; ++col) {
    for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
      uint64_t data[DRAM_WORDS];
      uint8_t  check_bits[DRAM_WORDS];
      bench.dram.peek(3, 40, col, beat, data, check_bits);
      for (unsigned word = 0; word < DRAM_WORDS; ++word)
        match &= data[word] == sectors[col].data[beat][word];
    }
  }
  check(match, "bus back-to-back stream writes every column");
}

// T_WL 3 to 2 between two WRs t_ccd apart puts beat 0 of the second WR on the
// edge of beat 1 of the first. Three cycles apart the beats are adjacent.
void test_bus_write_latency_change() {
  for (int offset : {0, 1}) {
    DramTiming timing;
    Bench      bench(timing);
    bench.reset_and_init();
    const int64_t start = bench.now();
    bench.at(start, DRAM_ACT, 0, 1);
    bench.at(start + timing.t_rrd, DRAM_ACT, 1, 1);
    const int64_t first = start + timing.t_rrd + timing.t_rcd;
    bench.write_at(first, 0, 6);
    DramTiming shorter = timing;
    shorter.t_wl       = 2;
    bench.set_timing(shorter);
    bench.write_at(first + timing.t_ccd + offset, 1, 6);
    bench.drain();

    const std::string name = offset ? "WR beats adjacent after tWL change (legal)"
                                    : "WR beats overlap after tWL change (broken)";
    if (offset)
      check(bench.dram.violation_count() == 0, name, listing(bench.dram));
    else
      check(only(bench.dram, "data_bus_wr_wr", 1) &&
                bench.dram.violations()[0].cycle == static_cast<uint64_t>(first + timing.t_ccd),
            name, listing(bench.dram));
  }
}

// T_RL 8 to 6 between two RDs t_ccd apart puts both beats of the second RD on
// the edges of the first
void test_bus_read_latency_change() {
  for (int offset : {0, 2}) {
    DramTiming      timing;
    Bench           bench(timing);
    std::mt19937_64 rng(22);
    bench.reset_and_init();
    const Sector  first_sector  = make_sector(rng);
    const Sector  second_sector = make_sector(rng);
    const int64_t start         = bench.now();
    bench.at(start, DRAM_ACT, 2, 9);
    bench.write_at(start + timing.t_rcd, 2, 0, first_sector);
    bench.write_at(start + timing.t_rcd + timing.t_ccd, 2, 1, second_sector);
    const int64_t first = start + timing.t_rcd + timing.t_ccd + timing.t_wl + 2 + timing.t_wtr;
    bench.at(first, DRAM_RD, 2, 0, 0);
    DramTiming shorter = timing;
    shorter.t_rl       = 6;
    bench.set_timing(shorter);
    const int64_t second = first + timing.t_ccd + offset;
    bench.at(second, DRAM_RD, 2, 0, 1);
    bench.drain();

    if (offset) {
      check(bench.dram.violation_count() == 0, "RD beats adjacent after tRL change (legal)",
            listing(bench.dram));
      bool match = bench.received.size() == 4;
      for (unsigned index = 0; match && index < 4; ++index) {
        const Sector& sector = index < 2 ? first_sector : second_sector;
        const int64_t edge   = index < 2 ? first + timing.t_rl : second + shorter.t_rl;
        match &= bench.received[index].edge == edge + index % 2;
        match &= bench.received[index].read.rdata[1] == sector.data[index % 2][1];
      }
      check(match, "RD beats keep the tRL of their own command");
    } else {
      check(only(bench.dram, "data_bus_rd_rd", 2), "RD beats overlap after tRL change (broken)",
            listing(bench.dram));
    }
  }
}

// A WR sampled before a change keeps its beats at the old tWL, while a RD
// sampled after it is timed from the new tWTR
void test_timing_change_at_next_command() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(23);
  bench.reset_and_init();
  const Sector  sector = make_sector(rng);
  const int64_t start  = bench.now();
  bench.at(start, DRAM_ACT, 5, 3);
  const int64_t write = start + timing.t_rcd;
  bench.write_at(write, 5, 2, sector);
  DramTiming changed = timing;
  changed.t_wl       = 7;
  changed.t_wtr      = 9;
  bench.set_timing(changed);
  const int64_t read = write + timing.t_wl + 2 + changed.t_wtr;
  bench.at(read - 1, DRAM_RD, 5, 0, 2);
  bench.drain();
  check(only(bench.dram, "tWTR", 1), "RD after a tWTR change uses the new value",
        listing(bench.dram));
  check(bench.dram.written_words(5, 3, 2) == 0xff, "WR before a tWL change takes its old beats");
  check(bench.received.size() == 2 && bench.received[0].read.rdata[0] == sector.data[0][0],
        "WR before a tWL change reads back");
}

// =============================================================================
// Refresh retention
// =============================================================================

void test_refresh_overdue() {
  DramTiming timing;
  timing.t_refi = 100;
  timing.t_init = 10;
  Bench bench(timing);
  bench.reset(2);
  const int64_t rise = bench.now();
  bench.nop(timing.t_init);

  const int64_t first_tick = rise + timing.t_init + timing.t_refi;
  bench.until(first_tick);
  check(bench.dram.refresh_debt(0) == 0, "no debt before the first tick");
  bench.step();
  check(bench.dram.refresh_debt(0) == 1 && bench.dram.refresh_debt(15) == 1,
        "first tick at tINIT + tREFI");

  bench.until(first_tick + 8 * timing.t_refi + 1);
  check(bench.dram.violation_count() == 0 && bench.dram.refresh_debt(5) == 9, "nine owed is legal",
        listing(bench.dram));
  bench.until(first_tick + 9 * timing.t_refi + 1);
  check(only(bench.dram, "refresh_overdue", DRAM_BANKS), "tenth owed is overdue in every bank",
        listing(bench.dram));
  check(
      !bench.dram.violations().empty() &&
          bench.dram.violations()[0].cycle == static_cast<uint64_t>(first_tick + 9 * timing.t_refi),
      "overdue flagged at the tick");
  check(bench.dram.stats().max_refresh_debt[3] == 10, "maximum debt recorded");

  // Only the bank whose debt changes is reported again
  bench.step(DRAM_REFPB, 0);
  check(bench.dram.violation_count() == DRAM_BANKS, "refresh of another bank adds no report",
        listing(bench.dram));
  bench.nop(timing.t_rfcpb);
  bench.step(DRAM_REFPB, 5);
  check(bench.dram.violation_count() == DRAM_BANKS && bench.dram.refresh_debt(5) == 9,
        "refresh back within the limit", listing(bench.dram));
}

void test_refresh_postponed_and_recovered() {
  DramTiming timing;
  timing.t_refi = 100;
  timing.t_init = 10;
  Bench bench(timing);
  bench.reset_and_init();
  const int64_t first_tick = bench.now() + timing.t_refi;

  // Bank 0 by per-bank refresh, the rest by all-bank refresh
  bench.until(first_tick + 8 * timing.t_refi + 1);
  bench.step(DRAM_REFPB, 0);
  bench.nop(timing.t_rfcpb);
  bench.step(DRAM_REFAB);
  bench.until(first_tick + 9 * timing.t_refi + 1);
  check(bench.dram.violation_count() == 0, "refresh at the postponement limit",
        listing(bench.dram));
  check(bench.dram.refresh_debt(0) == 8 && bench.dram.refresh_debt(1) == 9, "debt after refresh");
  check(bench.dram.stats().max_refresh_debt[0] == 9, "maximum debt is nine");
  check(bench.dram.stats().refreshes_per_bank == 1 && bench.dram.stats().refreshes_all_bank == 1,
        "refresh counts");
}

void test_refresh_pulled_in() {
  DramTiming timing;
  for (bool broken : {false, true}) {
    Bench bench(timing);
    bench.reset_and_init();
    const unsigned count = broken ? 9 : 8;
    for (unsigned index = 0; index < count; ++index) {
      bench.step(DRAM_REFPB, 6);
      bench.nop(timing.t_rfcpb);
    }
    if (broken)
      check(only(bench.dram, "refresh_pulled_in", 1), "ninth per-bank refresh pulled in",
            listing(bench.dram));
    else
      check(bench.dram.violation_count() == 0 && bench.dram.refresh_debt(6) == -8,
            "eight per-bank refreshes pulled in", listing(bench.dram));
  }
  for (bool broken : {false, true}) {
    Bench bench(timing);
    bench.reset_and_init();
    const unsigned count = broken ? 9 : 8;
    for (unsigned index = 0; index < count; ++index) {
      bench.step(DRAM_REFAB);
      bench.nop(timing.t_rfcab);
    }
    if (broken)
      check(only(bench.dram, "refresh_pulled_in", DRAM_BANKS), "ninth all-bank refresh pulled in",
            listing(bench.dram));
    else
      check(bench.dram.violation_count() == 0, "eight all-bank refreshes pulled in",
            listing(bench.dram));
  }
}

void test_self_refresh_debt() {
  DramTiming timing;
  timing.t_refi = 100;
  timing.t_init = 10;
  Bench bench(timing);
  bench.reset_and_init();
  const int64_t first_tick = bench.now() + timing.t_refi;

  bench.until(first_tick + 5 * timing.t_refi + 1);
  check(bench.dram.refresh_debt(2) == 6, "debt grows before self-refresh");
  const int64_t entry = bench.now();
  bench.step(DRAM_SRE);
  bench.nop(20 * timing.t_refi);
  const int64_t exit = bench.now();
  check(bench.dram.refresh_debt(2) == 6, "debt frozen in self-refresh");
  bench.step(DRAM_SRX);
  check(bench.dram.refresh_debt(2) == 0, "debt cleared at SRX");
  check(bench.dram.stats().self_refresh_cycles == static_cast<uint64_t>(exit - entry),
        "self-refresh cycles");

  // Ticks keep their phase after exit
  const int64_t next_tick = first_tick + ((exit - first_tick) / timing.t_refi + 1) * timing.t_refi;
  bench.until(next_tick);
  check(bench.dram.refresh_debt(2) == 0, "no tick before its phase");
  bench.step();
  check(bench.dram.refresh_debt(2) == 1, "tick resumes after self-refresh");
  bench.nop(timing.t_xs);
  bench.step(DRAM_ACT, 0, 1);
  check(bench.dram.violation_count() == 0, "self-refresh sequence legal", listing(bench.dram));
}

// =============================================================================
// Statistics
// =============================================================================

void test_idle_and_power_counts() {
  DramTiming timing;
  Bench      bench(timing);
  bench.reset_and_init();
  bench.dram.clear_stats();

  const int64_t start = bench.now();
  bench.nop(10);
  bench.step(DRAM_ACT, 0, 1);
  bench.at(start + 10 + timing.t_rcd, DRAM_RD, 0, 0, 0);
  const int64_t quiet = start + 10 + timing.t_rcd + timing.t_rl + 2 + 5;
  bench.until(quiet);
  check(bench.dram.stats().idle_cycles == static_cast<uint64_t>(quiet - start - 4),
        "idle excludes commands and data beats");
  check(bench.dram.stats().bus_busy_beats == 2, "read beats counted on the bus");

  bench.step(DRAM_PDE);
  check(bench.dram.stats().power_down_cycles == 0, "PDE edge not a power-down cycle");
  bench.nop(6);
  bench.step(DRAM_PDX);
  bench.nop(timing.t_xp);
  bench.step(DRAM_PRE, 0);
  bench.nop(timing.t_rp);
  bench.step(DRAM_SRE);
  check(bench.dram.stats().self_refresh_cycles == 0, "SRE edge not a self-refresh cycle");
  bench.nop(9);
  bench.step(DRAM_SRX);
  bench.nop(3);
  const uint64_t idle_after = quiet - start - 4 + timing.t_xp + timing.t_rp + 3;
  check(bench.dram.stats().power_down_cycles == 7, "power-down cycles from PDE to PDX");
  check(bench.dram.stats().self_refresh_cycles == 10, "self-refresh cycles from SRE to SRX");
  check(bench.dram.stats().idle_cycles == idle_after, "idle stops in power-down and self-refresh");
  check(bench.dram.stats().activates == 1 && bench.dram.stats().reads == 1, "command counts");
  check(bench.dram.violation_count() == 0, "statistics sequence legal", listing(bench.dram));
}

// =============================================================================
// Configuration and reporting
// =============================================================================

void test_runtime_timing() {
  for (int offset : {-1, 0}) {
    DramTiming timing;
    Bench      bench(timing);
    bench.reset_and_init();
    DramTiming slower = timing;
    slower.t_rcd      = 11;
    bench.set_timing(slower);
    const int64_t start = bench.now();
    bench.at(start, DRAM_ACT, 0, 1);
    bench.at(start + 11 + offset, DRAM_RD, 0, 0, 0);
    bench.drain();
    if (offset < 0)
      check(only(bench.dram, "tRCD", 1), "runtime tRCD applies (broken)", listing(bench.dram));
    else
      check(bench.dram.violation_count() == 0, "runtime tRCD applies (legal)", listing(bench.dram));
  }

  // New tINIT and tREFI during initialization move the first tick
  {
    DramTiming timing;
    Bench      bench(timing);
    bench.reset(2);
    const int64_t rise = bench.now();
    bench.nop(5);
    DramTiming changed = timing;
    changed.t_init     = 20;
    changed.t_refi     = 100;
    bench.set_timing(changed);
    bench.until(rise + 20 + 100);
    check(bench.dram.refresh_debt(0) == 0, "no tick before the moved first tick");
    bench.step();
    check(bench.dram.refresh_debt(0) == 1, "first tick follows the new tINIT and tREFI");
  }

  // Register minimums, when the channel is built and when the timing changes
  struct Minimum {
    const char*                      name;
    std::function<void(DramTiming&)> change;
    bool                             legal;
  };
  const Minimum minimums[] = {
      {"tCCD 2", [](DramTiming& t) { t.t_ccd = 2; }, true},
      {"tCCD 1", [](DramTiming& t) { t.t_ccd = 1; }, false},
      {"tWL 2", [](DramTiming& t) { t.t_wl = 2; }, true},
      {"tWL 1", [](DramTiming& t) {
         t.t_wl  = 1;
         t.t_rtw = t.t_rl + 1;
       }, false},
      {"tRTW tRL + 2 - tWL", [](DramTiming& t) { t.t_rtw = t.t_rl + 2 - t.t_wl; }, true},
      {"tRTW tRL + 1 - tWL", [](DramTiming& t) { t.t_rtw = t.t_rl + 1 - t.t_wl; }, false},
      {"tRL raised to tRTW + tWL - 2", [](DramTiming& t) { t.t_rl = t.t_rtw + t.t_wl - 2; }, true},
      {"tRL raised to tRTW + tWL - 1", [](DramTiming& t) { t.t_rl = t.t_rtw + t.t_wl - 1; }, false},
      {"tWL 13 with tRTW 1", [](DramTiming& t) {
         t.t_wl  = 13;
         t.t_rtw = 1;
       }, true},
      {"tFAW 0", [](DramTiming& t) { t.t_faw = 0; }, false},
      {"tINIT 0", [](DramTiming& t) { t.t_init = 0; }, false},
  };
  for (const Minimum& minimum : minimums) {
    DramTiming changed;
    minimum.change(changed);
    DramChannel built(changed);
    DramChannel running;
    running.set_timing(changed);
    const std::string name = std::string(minimum.name) + (minimum.legal ? " accepted" : " reported");
    const uint64_t    count = minimum.legal ? 0 : 1;
    check(only(built, "timing_config", count), name + " when built", listing(built));
    check(only(running, "timing_config", count), name + " when changed", listing(running));
  }

  bool rejected = false;
  try {
    DramTiming bad;
    bad.t_rl = 0;
    DramChannel dram(bad);
  } catch (const std::invalid_argument&) {
    rejected = true;
  }
  check(rejected, "tRL 0 rejected");
}

void test_throw_and_cap() {
  DramTiming timing;
  Bench      bench(timing);
  bench.reset_and_init();
  bench.dram.set_throw_on_violation(true);
  std::string rule;
  try {
    bench.step(13);
  } catch (const DramViolationError& error) {
    rule = error.violation.rule;
  }
  check(rule == "reserved_cmd", "throw on first violation");

  bench.dram.set_throw_on_violation(false);
  bench.dram.clear_violations();
  for (unsigned index = 0; index < 150; ++index) bench.step(14);
  check(bench.dram.violation_count() == 150 &&
            bench.dram.violations().size() == DramChannel::MAX_LISTED,
        "violation list capped, total counted");
}

// =============================================================================
// Stack sizes
// =============================================================================

// A 4 GiB stack has 15-bit rows, 32K per bank
void test_wide_rows() {
  DramTiming      timing;
  Bench           bench(timing);
  std::mt19937_64 rng(19);
  bench.dram.set_rows(DRAM_ROWS_MAX);
  bench.reset_and_init();

  const unsigned top    = DRAM_ROWS_MAX - 1;
  const unsigned alias  = top & ~(1u << (DRAM_ROW_W - 1));
  const Sector   first  = make_sector(rng);
  const Sector   second = make_sector(rng);
  int64_t        start  = bench.now();
  bench.at(start, DRAM_ACT, 5, top);
  bench.write_at(start + timing.t_rcd, 5, 31, first);
  bench.at(start + timing.t_ras + timing.t_wr + timing.t_wl + 4, DRAM_PRE, 5);
  start = bench.now() + timing.t_rp;
  bench.at(start, DRAM_ACT, 5, alias);
  bench.write_at(start + timing.t_rcd, 5, 31, second);
  bench.at(start + timing.t_ras + timing.t_wr + timing.t_wl + 4, DRAM_PRE, 5);
  start = bench.now() + timing.t_rp;
  bench.at(start, DRAM_ACT, 5, top);
  bench.at(start + timing.t_rcd, DRAM_RD, 5, 0, 31);
  bench.drain();

  check(bench.dram.violation_count() == 0, "15-bit rows legal", listing(bench.dram));
  check(bench.dram.written_words(5, top, 31) == 0xff && bench.dram.written(5, alias, 31),
        "rows differing in bit 14 held apart");
  check(bench.received.size() == 2 && bench.received[0].read.rdata[2] == first.data[0][2] &&
            bench.received[1].read.rdata[3] == first.data[1][3],
        "row 32767 reads back its own data");
  check(bench.dram.open_row(5) == top, "open row keeps all 15 bits");

  uint64_t data[DRAM_WORDS], other[DRAM_WORDS];
  uint8_t  check_bits[DRAM_WORDS];
  bench.dram.peek(9, 0x4000, 3, 0, data, check_bits);
  bench.dram.peek(9, 0, 3, 0, other, check_bits);
  check(data[0] != other[0], "unwritten pattern depends on row bit 14");

  // Sectors are held only once written
  const size_t held = bench.dram.sectors_held();
  bench.at(bench.now(), DRAM_ACT, 9, 0x6ABC);
  bench.at(bench.now() + timing.t_rcd, DRAM_RD, 9, 0, 7);
  bench.drain();
  bench.dram.peek(9, 0x1234, 4, 1, data, check_bits);
  check(bench.dram.sectors_held() == held && held == 2,
        "reads and peeks of unwritten sectors hold nothing",
        std::to_string(bench.dram.sectors_held()) + " sectors held");
  check(bench.dram.stats().uninitialized_reads == 1, "read of an unwritten wide row counted");

  bench.dram.flip_bit(5, top, 31, 0, 0);
  uint64_t flipped[DRAM_WORDS];
  bench.dram.peek(5, top, 31, 0, flipped, check_bits);
  check(flipped[0] == (first.data[0][0] ^ 1), "flip_bit reaches row 32767");

  bool threw = false;
  try {
    bench.dram.peek(5, DRAM_ROWS_MAX, 31, 0, data, check_bits);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  check(threw, "peek rejects row 32768");
}

// The row must be below the rows per bank of the build, for any row bit above
void test_row_range() {
  struct Case {
    unsigned rows;
    unsigned row;
    bool     legal;
  };
  const Case cases[] = {
      {DRAM_ROWS_MAX, DRAM_ROWS_MAX - 1, true}, {DRAM_ROWS_MAX, DRAM_ROWS_MAX, false},
      {DRAM_ROWS, DRAM_ROWS - 1, true},         {DRAM_ROWS, DRAM_ROWS, false},
      {DRAM_ROWS, 0x4000 | 5, false},           {512, 511, true},
      {512, 512, false},                        {512, 0x400 | 7, false},
      {4, 3, true},                             {4, 4, false},
  };
  for (const Case& entry : cases) {
    DramTiming timing;
    Bench      bench(timing);
    bench.dram.set_rows(entry.rows);
    bench.reset_and_init();
    const int64_t start = bench.now();
    bench.at(start, DRAM_ACT, 2, entry.row);
    if (entry.legal) bench.at(start + timing.t_ras, DRAM_PRE, 2);
    bench.drain();
    const std::string name = "row " + std::to_string(entry.row) + " with " +
                             std::to_string(entry.rows) + " rows per bank";
    if (entry.legal)
      check(bench.dram.violation_count() == 0 && bench.dram.stats().activates == 1,
            name + " legal", listing(bench.dram));
    else
      check(only(bench.dram, "address_range", 1) && !bench.dram.bank_open(2), name + " refused",
            listing(bench.dram));
  }

  bool threw = false;
  try {
    DramChannel dram;
    dram.set_rows(3 * 1024);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  check(threw, "rows per bank must be a power of two");
  threw = false;
  try {
    DramChannel dram;
    dram.set_rows(2 * DRAM_ROWS_MAX);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  check(threw, "rows per bank at most 32768");
}

// =============================================================================
// Random legal traffic
// =============================================================================

// Issues only legal commands from its own bookkeeping and checks every read
class Soak {
 public:
  Soak(const DramTiming& timing, uint64_t seed, unsigned rows = DRAM_ROWS)
      : bench_(timing), timing_(timing), rng_(seed), postpone_(1 + static_cast<int>(seed % 7)),
        rows_(rows) {
    bench_.dram.set_rows(rows);
  }

  void run(unsigned operations, const std::string& label);

 private:
  struct Expected {
    int64_t  edge;
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
  };

  struct Image {
    Sector  sector;
    uint8_t written = 0;
  };

  uint64_t pick(uint64_t range) { return rng_() % range; }
  void     issue(int64_t edge, uint8_t cmd, unsigned bank = 0, unsigned row = 0, unsigned col = 0);
  void     write(int64_t edge, unsigned bank, unsigned row, unsigned col);
  int64_t  act_ready(unsigned bank) const;
  int64_t  up_ready() const;
  void     row_operation();
  void     refresh_operation();
  void     self_refresh_operation();

  Bench           bench_;
  DramTiming      timing_;
  std::mt19937_64 rng_;
  int             postpone_;
  unsigned        rows_;

  std::map<uint32_t, Image> image_;
  std::vector<Expected>     expected_;

  int64_t                     next_tick_       = 0;
  bool                        in_self_refresh_ = false;
  std::array<int, DRAM_BANKS> debt_{};
  std::array<int, DRAM_BANKS> max_debt_{};

  std::array<int64_t, DRAM_BANKS> act_{};
  std::array<int64_t, DRAM_BANKS> pre_{};
  std::array<int64_t, DRAM_BANKS> refpb_{};
  std::array<int64_t, 4>          act_window_{};
  unsigned                        act_window_next_ = 0;
  int64_t                         last_act_        = 0;
  int64_t                         last_refpb_      = 0;
  int64_t                         last_refab_      = 0;
  int64_t                         last_pdx_        = 0;
  int64_t                         last_srx_        = 0;
  int64_t                         last_column_     = 0;
  int64_t                         last_rd_         = 0;
  int64_t                         last_write_beat_ = 0;
  int64_t                         last_read_beat_  = 0;

  uint64_t activates_    = 0;
  uint64_t reads_        = 0;
  uint64_t writes_       = 0;
  uint64_t refab_        = 0;
  uint64_t refpb_count_  = 0;
  uint64_t power_down_   = 0;
  uint64_t self_refresh_ = 0;
};

void Soak::issue(int64_t edge, uint8_t cmd, unsigned bank, unsigned row, unsigned col) {
  while (bench_.now() <= edge) {
    const int64_t now    = bench_.now();
    const bool    frozen = in_self_refresh_;
    if (now == edge) {
      bench_.step(cmd, bank, row, col);
      if (cmd == DRAM_SRE) in_self_refresh_ = true;
      if (cmd == DRAM_SRX) {
        in_self_refresh_ = false;
        debt_.fill(0);
      }
      if (cmd == DRAM_REFAB)
        for (int& debt : debt_) --debt;
      if (cmd == DRAM_REFPB) --debt_[bank];
    } else {
      bench_.step();
    }
    if (now == next_tick_) {
      if (!frozen)
        for (int& debt : debt_) ++debt;
      next_tick_ += timing_.t_refi;
    }
    for (unsigned index = 0; index < DRAM_BANKS; ++index)
      max_debt_[index] = std::max(max_debt_[index], debt_[index]);
  }
}

void Soak::write(int64_t edge, unsigned bank, unsigned row, unsigned col) {
  Image&        image  = image_[(bank << 20) | (row << 5) | col];
  const Sector  sector = make_sector(rng_);
  const uint8_t mask0  = image.written == 0xff ? static_cast<uint8_t>(pick(16)) : 0;
  const uint8_t mask1  = image.written == 0xff ? static_cast<uint8_t>(pick(16)) : 0;
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    const uint8_t mask = beat ? mask1 : mask0;
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      if ((mask >> word) & 1) continue;
      image.sector.data[beat][word]  = sector.data[beat][word];
      image.sector.check[beat][word] = sector.check[beat][word];
    }
  }
  image.written = 0xff;
  bench_.plan_write(edge, sector, mask0, mask1);
  issue(edge, DRAM_WR, bank, 0, col);
}

int64_t Soak::act_ready(unsigned bank) const {
  int64_t ready = up_ready();
  ready         = std::max(ready, act_[bank] + timing_.t_rc);
  ready         = std::max(ready, pre_[bank] + timing_.t_rp);
  ready         = std::max(ready, refpb_[bank] + timing_.t_rfcpb);
  ready         = std::max(ready, last_act_ + timing_.t_rrd);
  ready         = std::max(ready, last_refpb_ + timing_.t_rrd);
  ready         = std::max(ready, act_window_[act_window_next_] + timing_.t_faw);
  return ready;
}

int64_t Soak::up_ready() const {
  int64_t ready = bench_.now();
  ready         = std::max(ready, last_refab_ + timing_.t_rfcab);
  ready         = std::max(ready, last_pdx_ + timing_.t_xp);
  ready         = std::max(ready, last_srx_ + timing_.t_xs);
  return ready;
}

void Soak::row_operation() {
  // A wide stack spreads rows over every row bit, from a few rows per quarter
  const unsigned bank = pick(DRAM_BANKS);
  const unsigned row =
      rows_ == DRAM_ROWS ? pick(4) * 500 : pick(4) * (rows_ / 4) + (rows_ / 4 - 1) * pick(2);
  const int64_t  act  = act_ready(bank) + pick(3);
  issue(act, DRAM_ACT, bank, row);
  act_[bank]                    = act;
  last_act_                     = act;
  act_window_[act_window_next_] = act;
  act_window_next_              = (act_window_next_ + 1) % 4;
  ++activates_;

  int64_t        bank_rd         = 0;
  int64_t        bank_write_beat = 0;
  const unsigned columns         = 1 + pick(6);
  for (unsigned index = 0; index < columns; ++index) {
    const unsigned col  = pick(8);
    const uint32_t key  = (bank << 20) | (row << 5) | col;
    const bool     read = image_.count(key) && pick(2);
    int64_t        edge = std::max(up_ready(), act + timing_.t_rcd);
    edge                = std::max(edge, last_column_ + timing_.t_ccd);
    edge = std::max(edge, read ? last_write_beat_ + 1 + timing_.t_wtr : last_rd_ + timing_.t_rtw);
    if (!read) edge = std::max(edge, last_read_beat_ + 1 - static_cast<int64_t>(timing_.t_wl));
    edge += pick(4) == 0 ? pick(3) : 0;
    if (read) {
      const Image& image = image_[key];
      for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
        Expected entry;
        entry.edge = edge + timing_.t_rl + beat;
        for (unsigned word = 0; word < DRAM_WORDS; ++word) {
          entry.data[word]  = image.sector.data[beat][word];
          entry.check[word] = image.sector.check[beat][word];
        }
        expected_.push_back(entry);
      }
      issue(edge, DRAM_RD, bank, 0, col);
      last_rd_        = edge;
      bank_rd         = edge;
      last_read_beat_ = edge + timing_.t_rl + 1;
      ++reads_;
    } else {
      write(edge, bank, row, col);
      last_write_beat_ = edge + timing_.t_wl + 1;
      bank_write_beat  = last_write_beat_;
      ++writes_;
    }
    last_column_ = edge;
  }

  // Power-down with the row left open
  if (pick(8) == 0) {
    int64_t entry      = std::max(up_ready(), std::max(last_read_beat_, last_write_beat_) + 1);
    entry              = std::max(entry, last_refpb_ + timing_.t_rfcpb);
    const int64_t exit = entry + timing_.t_cke + pick(20);
    issue(entry, DRAM_PDE);
    issue(exit, DRAM_PDX);
    last_pdx_ = exit;
    power_down_ += exit - entry;
  }

  int64_t close = std::max(up_ready(), act + timing_.t_ras);
  close         = std::max(close, bank_rd + timing_.t_rtp);
  close         = std::max(close, bank_write_beat + 1 + timing_.t_wr);
  close += pick(3);
  if (pick(5) == 0) {
    issue(close, DRAM_PREA);
    pre_.fill(close);
  } else {
    issue(close, DRAM_PRE, bank);
    pre_[bank] = close;
  }
}

void Soak::refresh_operation() {
  int lowest = debt_[0];
  for (int debt : debt_) lowest = std::min(lowest, debt);
  int64_t ready = up_ready();
  for (int64_t pre : pre_) ready = std::max(ready, pre + timing_.t_rp);

  if (lowest > DRAM_DEBT_MIN && pick(2)) {
    issue(ready, DRAM_REFAB);
    last_refab_ = ready;
    ++refab_;
    return;
  }
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    if (debt_[bank] < 1) continue;
    issue(ready, DRAM_REFPB, bank);
    refpb_[bank] = ready;
    last_refpb_  = ready;
    ++refpb_count_;
    ready += 1;
  }
}

void Soak::self_refresh_operation() {
  int64_t entry = up_ready();
  for (int64_t pre : pre_) entry = std::max(entry, pre + timing_.t_rp);
  entry              = std::max(entry, last_refpb_ + timing_.t_rfcpb);
  entry              = std::max(entry, std::max(last_read_beat_, last_write_beat_) + 1);
  const int64_t exit = entry + timing_.t_cke + pick(3 * timing_.t_refi);
  issue(entry, DRAM_SRE);
  issue(exit, DRAM_SRX);
  last_srx_ = exit;
  self_refresh_ += exit - entry;
}

void Soak::run(unsigned operations, const std::string& label) {
  const int64_t never = -1000000;
  act_.fill(never);
  pre_.fill(never);
  refpb_.fill(never);
  act_window_.fill(never);
  last_act_ = last_refpb_ = last_refab_ = last_pdx_ = last_srx_ = never;
  last_column_ = last_rd_ = last_write_beat_ = last_read_beat_ = never;

  bench_.reset(4);
  next_tick_ = bench_.now() + timing_.t_init + timing_.t_refi;
  bench_.nop(timing_.t_init);
  bench_.dram.clear_stats();

  for (unsigned index = 0; index < operations; ++index) {
    int highest = debt_[0];
    for (int debt : debt_) highest = std::max(highest, debt);
    const unsigned choice = pick(40);
    if (highest >= postpone_ || choice == 0) {
      refresh_operation();
    } else if (choice == 1) {
      self_refresh_operation();
    } else {
      row_operation();
    }
  }
  bench_.drain();

  const DramStats& stats = bench_.dram.stats();
  check(bench_.dram.violation_count() == 0, label + " legal traffic", listing(bench_.dram));
  check(bench_.received.size() == expected_.size(), label + " read beat count",
        std::to_string(bench_.received.size()) + " of " + std::to_string(expected_.size()));
  bool match = bench_.received.size() == expected_.size();
  for (size_t index = 0; match && index < expected_.size(); ++index) {
    const Expected&        want = expected_[index];
    const Bench::Received& got  = bench_.received[index];
    match &= got.edge == want.edge;
    for (unsigned word = 0; word < DRAM_WORDS; ++word)
      match &= got.read.rdata[word] == want.data[word] && got.read.rcheck[word] == want.check[word];
  }
  check(match, label + " read data");
  bool debt_match = true;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    debt_match &= bench_.dram.refresh_debt(bank) == debt_[bank];
  check(debt_match, label + " refresh debt");
  check(stats.max_refresh_debt == max_debt_, label + " maximum refresh debt");
  check(stats.activates == activates_ && stats.reads == reads_ && stats.writes == writes_,
        label + " command counts");
  check(stats.refreshes_all_bank == refab_ && stats.refreshes_per_bank == refpb_count_,
        label + " refresh counts");
  check(stats.power_down_cycles == power_down_ && stats.self_refresh_cycles == self_refresh_,
        label + " power counts");
  check(stats.uninitialized_reads == 0, label + " no uninitialized read");
  check(stats.bus_busy_beats == 2 * (reads_ + writes_), label + " bus beats");
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main() {
  std::mt19937_64                                 rng(2026);
  std::vector<std::pair<std::string, DramTiming>> timings;
  timings.push_back({"default", DramTiming()});
  for (unsigned index = 0; index < 8; ++index)
    timings.push_back({"random" + std::to_string(index), random_timing(rng)});

  for (const auto& entry : timings) run_rule_cases(entry.second, entry.first);

  test_write_read_masks();
  test_back_to_back_reads();
  test_write_latency_minimum();
  test_rows_open_across_power_down();
  test_uninitialized_reads();
  test_partial_write_of_unwritten_column();
  test_flip_bit();
  test_reset_drops_contents();
  test_reset_mid_burst();
  test_bus_back_to_back();
  test_bus_write_latency_change();
  test_bus_read_latency_change();
  test_timing_change_at_next_command();
  test_refresh_overdue();
  test_refresh_postponed_and_recovered();
  test_refresh_pulled_in();
  test_self_refresh_debt();
  test_idle_and_power_counts();
  test_runtime_timing();
  test_throw_and_cap();
  test_wide_rows();
  test_row_range();

  for (size_t index = 0; index < timings.size(); ++index) {
    Soak soak(timings[index].second, 100 + index);
    soak.run(3000, "soak " + timings[index].first);
  }
  for (size_t index = 0; index < 3; ++index) {
    Soak soak(timings[index].second, 200 + index, DRAM_ROWS_MAX);
    soak.run(3000, "soak 15-bit rows " + timings[index].first);
  }

  std::printf("dram_model: %d passed, %d failed\n", passed, failed);
  return failed > 0 ? 1 : 0;
}
