// =============================================================================
// dram_model.h : stacked-DRAM channel model with protocol checks
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

namespace bdz {

// =============================================================================
// Channel geometry and command codes
// =============================================================================

constexpr unsigned DRAM_BANKS    = 16;
constexpr unsigned DRAM_ROW_W    = 15;
constexpr unsigned DRAM_ROWS_MAX = 1u << DRAM_ROW_W;
constexpr unsigned DRAM_ROWS     = 2048;  // rows per bank of the default build
constexpr unsigned DRAM_COLUMNS  = 32;
constexpr unsigned DRAM_BEATS    = 2;
constexpr unsigned DRAM_WORDS    = 4;

constexpr int DRAM_DEBT_MAX = 9;
constexpr int DRAM_DEBT_MIN = -8;

enum DramCommand : uint8_t {
  DRAM_NOP   = 0,
  DRAM_ACT   = 1,
  DRAM_RD    = 2,
  DRAM_WR    = 3,
  DRAM_PRE   = 4,
  DRAM_PREA  = 5,
  DRAM_REFAB = 6,
  DRAM_REFPB = 7,
  DRAM_PDE   = 8,
  DRAM_PDX   = 9,
  DRAM_SRE   = 10,
  DRAM_SRX   = 11
};

// =============================================================================
// Timings in cycles
// =============================================================================

struct DramTiming {
  uint32_t t_rcd   = 7;
  uint32_t t_rp    = 7;
  uint32_t t_ras   = 15;
  uint32_t t_rc    = 22;
  uint32_t t_rl    = 8;
  uint32_t t_wl    = 3;
  uint32_t t_ccd   = 2;
  uint32_t t_rrd   = 2;
  uint32_t t_faw   = 12;
  uint32_t t_wr    = 7;
  uint32_t t_rtp   = 3;
  uint32_t t_wtr   = 4;
  uint32_t t_rtw   = 8;
  uint32_t t_refi  = 1755;
  uint32_t t_rfcab = 160;
  uint32_t t_rfcpb = 72;
  uint32_t t_xp    = 4;
  uint32_t t_xs    = 170;
  uint32_t t_cke   = 3;
  uint32_t t_init  = 64;
};

// =============================================================================
// Pins
// =============================================================================

// Driven by the channel and sampled at the edge passed to edge()
struct DramPins {
  bool     rst_n              = true;
  uint8_t  cmd                = DRAM_NOP;
  uint8_t  bank               = 0;
  uint16_t row                = 0;
  uint8_t  col                = 0;
  bool     wvalid             = false;
  uint64_t wdata[DRAM_WORDS]  = {};
  uint8_t  wcheck[DRAM_WORDS] = {};
  uint8_t  wmask              = 0;
};

// Driven by the model and sampled by the channel at the following edge
struct DramRead {
  bool     rvalid             = false;
  uint64_t rdata[DRAM_WORDS]  = {};
  uint8_t  rcheck[DRAM_WORDS] = {};
};

// =============================================================================
// Results
// =============================================================================

struct DramViolation {
  uint64_t    cycle;
  std::string rule;
  std::string detail;
};

class DramViolationError : public std::runtime_error {
 public:
  explicit DramViolationError(const DramViolation& reported);
  DramViolation violation;
};

enum class DramPower { UP, POWER_DOWN, SELF_REFRESH };

struct DramStats {
  uint64_t                    activates           = 0;
  uint64_t                    reads               = 0;
  uint64_t                    writes              = 0;
  uint64_t                    refreshes_all_bank  = 0;
  uint64_t                    refreshes_per_bank  = 0;
  uint64_t                    power_down_cycles   = 0;
  uint64_t                    self_refresh_cycles = 0;
  uint64_t                    idle_cycles         = 0;
  uint64_t                    bus_busy_beats      = 0;
  uint64_t                    uninitialized_reads = 0;
  std::array<int, DRAM_BANKS> max_refresh_debt{};
};

// =============================================================================
// Channel model
// =============================================================================

class DramChannel {
 public:
  static constexpr size_t MAX_LISTED = 100;

  explicit DramChannel(const DramTiming& timing = DramTiming());

  DramRead edge(const DramPins& pins);

  void              set_timing(const DramTiming& timing);
  const DramTiming& timing() const { return timing_; }

  // Rows per bank of the build (NUM_SETS / 8), a power of two
  void     set_rows(unsigned rows);
  unsigned rows() const { return rows_; }
  size_t   sectors_held() const { return columns_.size(); }
  uint64_t          cycle() const { return static_cast<uint64_t>(cycle_); }

  // Violations
  const std::vector<DramViolation>& violations() const { return violations_; }
  uint64_t                          violation_count() const { return violation_total_; }
  void                              clear_violations();
  void set_throw_on_violation(bool enable) { throw_on_violation_ = enable; }

  // Error injection and backdoor
  void    set_check_encoder(std::function<uint8_t(uint64_t)> encoder);
  void    flip_bit(unsigned bank, unsigned row, unsigned col, unsigned beat, unsigned bit);
  void    peek(unsigned bank, unsigned row, unsigned col, unsigned beat, uint64_t data[DRAM_WORDS],
               uint8_t check[DRAM_WORDS]) const;
  bool    written(unsigned bank, unsigned row, unsigned col) const;
  uint8_t written_words(unsigned bank, unsigned row, unsigned col) const;

  // State
  bool      in_reset() const { return in_reset_; }
  DramPower power() const { return power_; }
  bool      bank_open(unsigned bank) const { return banks_.at(bank).open; }
  unsigned  open_row(unsigned bank) const { return banks_.at(bank).row; }
  int       refresh_debt(unsigned bank) const { return banks_.at(bank).debt; }

  // Column commands as issued, with the row open in their bank
  std::function<void(bool write, unsigned bank, unsigned row, unsigned col)> on_column;

  // Statistics
  const DramStats& stats() const { return stats_; }
  void             clear_stats();

 private:
  static constexpr int64_t NEVER = INT64_MIN / 4;

  struct Bank {
    bool     open       = false;
    uint16_t row        = 0;
    int64_t  act        = NEVER;
    int64_t  pre        = NEVER;
    int64_t  rd         = NEVER;
    int64_t  write_beat = NEVER;
    int64_t  refpb      = NEVER;
    int      debt       = 0;
  };

  struct Column {
    uint64_t data[DRAM_BEATS][DRAM_WORDS];
    uint8_t  check[DRAM_BEATS][DRAM_WORDS];
    uint8_t  written;
  };

  struct ReadBeat {
    int64_t  edge;
    uint64_t data[DRAM_WORDS];
    uint8_t  check[DRAM_WORDS];
  };

  struct WriteBeat {
    int64_t  edge;
    bool     discard;
    uint32_t key;
    uint8_t  beat;
  };

  struct BusClaim {
    int64_t command;
    bool    write;
    uint8_t bank;
    uint8_t col;
    uint8_t beat;
  };

  static uint32_t key_of(unsigned bank, unsigned row, unsigned col);
  void            fill_pattern(uint32_t key, Column& column) const;
  Column&         column_at(uint32_t key);

  void record(const char* rule, const std::string& detail);
  void check_timing();
  void check_min(const char* rule, int64_t earliest, const char* what);
  void enter_reset();

  void execute(const DramPins& pins);
  bool address_ok(const DramPins& pins);
  void do_act(unsigned bank, unsigned row);
  void do_read(unsigned bank, unsigned col);
  void do_write(unsigned bank, unsigned col);
  void do_pre(unsigned bank, const char* what);
  void do_power_down_entry();
  void refresh(unsigned bank);
  bool accept_write_beat(const DramPins& pins);
  void claim_bus(bool write, unsigned bank, unsigned col, int64_t first_edge);
  void check_debt();

  DramTiming timing_;
  unsigned   rows_               = DRAM_ROWS;
  int64_t    cycle_              = 0;
  bool       throw_on_violation_ = false;

  std::vector<DramViolation> violations_;
  uint64_t                   violation_total_ = 0;

  bool      in_reset_  = true;
  DramPower power_     = DramPower::UP;
  int64_t   rise_      = NEVER;
  int64_t   next_tick_ = NEVER;

  int64_t  last_refab_      = NEVER;
  int64_t  last_refpb_      = NEVER;
  int64_t  last_pde_        = NEVER;
  int64_t  last_pdx_        = NEVER;
  int64_t  last_sre_        = NEVER;
  int64_t  last_srx_        = NEVER;
  int64_t  last_column_     = NEVER;
  int64_t  last_rd_         = NEVER;
  int64_t  last_read_beat_  = NEVER;
  int64_t  last_write_beat_ = NEVER;
  uint32_t debt_changed_    = 0;

  std::array<Bank, DRAM_BANKS> banks_;
  std::array<int64_t, 4>       act_window_;
  unsigned                     act_window_next_ = 0;

  std::deque<ReadBeat>  read_beats_;
  std::deque<WriteBeat> write_beats_;

  std::map<int64_t, BusClaim> bus_;

  std::unordered_map<uint32_t, Column> columns_;
  std::function<uint8_t(uint64_t)>     encoder_;

  DramStats stats_;
};

}  // namespace bdz
