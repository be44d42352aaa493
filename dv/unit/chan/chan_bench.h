// =============================================================================
// chan_bench.h : channel scheduler bench and scoreboard
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_chan_sched.h"
#include "models/dram_model.h"
#include "tb/checker.h"
#include "verilated.h"

namespace bdz {

// =============================================================================
// Settings and requests
// =============================================================================

constexpr unsigned CHAN_WSLOTS  = 64;
constexpr unsigned CHAN_QUEUE   = 64;  // Q_CH, the largest channel queue
constexpr unsigned RSP_PIPE     = 4;   // read beat capture to o_rsp_valid
constexpr unsigned REL_LATE     = 4;   // hazard release after its WR
constexpr unsigned WAKE_EXIT    = 6;   // i_wake to PDX or SRX
constexpr unsigned TICK_LEAD    = 4;   // channel refresh tick ahead of the DRAM's
constexpr unsigned WAKE_KEEP    = 8;   // cycles after i_wake with no idle close
constexpr unsigned DEBT_LAG     = 4;   // debt change to a command chosen with it
constexpr unsigned PD_LATE      = 4;   // PDE or refresh past the time its spacings explain
constexpr unsigned WAKE_REFRESH = 64;  // announcement to a refresh that may be postponed
constexpr unsigned SECTOR_WORDS = 8;

struct ChanSettings {
  DramTiming timing;
  unsigned   age_cap      = 256;
  unsigned   row_idle     = 32;
  unsigned   wr_hi        = 24;
  unsigned   wr_lo        = 8;
  unsigned   ref_postpone = 8;
  bool       pd_enable    = true;
  unsigned   pd_idle      = 64;
  bool       sr_enable    = true;
  unsigned   sr_idle      = 4096;

  unsigned    postpone() const { return ref_postpone > 8 ? 8 : ref_postpone; }
  uint64_t    activate_cycle() const;  // C_ACT
  uint64_t    refresh_term() const;    // T_REF
  uint64_t    channel_bound() const { return channel_bound(postpone()); }
  uint64_t    channel_bound(unsigned postpone) const;
  bool        quick_repay() const { return timing.t_refi >= 4 * timing.t_rfcpb + 256; }
  uint64_t    repay_ticks() const;
  std::string describe() const;
};

struct ChanRequest {
  bool     write               = false;
  unsigned bank                = 0;
  unsigned row                 = 0;
  unsigned col                 = 0;
  uint8_t  wmask               = 0;
  bool     hz_valid            = false;
  unsigned wslot               = 0;
  bool     lookup_hit          = false;
  uint64_t data[SECTOR_WORDS]  = {};
  uint8_t  check[SECTOR_WORDS] = {};
};

enum class Backpressure { NONE, RANDOM, LONG };

// Window that follows a lowering of ref_postpone, from the edge of the
// lowering to the first DRAM tick that leaves every debt within the new
// P + 1. A second lowering inside it starts it again, with the old P kept.
struct LoweredPostpone {
  bool                        open         = false;
  bool                        quick        = false;  // t_refi >= 4 x t_rfcpb + 256
  unsigned                    old_postpone = 0;      // highest P since before the first lowering
  int64_t                     start        = 0;
  int64_t                     deadline     = 0;
  unsigned                    ticks        = 0;
  std::array<int, DRAM_BANKS>     after_tick{};
  std::array<int64_t, DRAM_BANKS> last_within{};     // last edge within the new P + 1
  std::array<int, 8>              most_owed{};       // by tick, while open
  uint64_t                    windows      = 0;
  int64_t                     closed_at    = -1;
  unsigned                    closed_ticks = 0;
};

// Sees every acceptance and command of a bench, for checks of the
// scheduling policy. A column command carries the id of the request it
// serves, or 0 when it matches none.
class ChanObserver {
 public:
  virtual ~ChanObserver()                                                   = default;
  virtual void accepted(uint64_t id, const ChanRequest& request, int64_t cycle) = 0;
  virtual void command(const DramPins& pins, uint64_t id, int64_t cycle)        = 0;
  virtual void edge_done(int64_t cycle)                                         = 0;
  virtual void abandoned()                                                      = 0;
};

// Command trace window, from +trace=FIRST:LAST
extern int64_t chan_trace_first;
extern int64_t chan_trace_last;

// =============================================================================
// Bench
// =============================================================================

class ChanBench {
 public:
  ChanBench(Checker& checker, int64_t* clock, uint64_t seed, const ChanSettings& settings);
  ~ChanBench();

  // Stimulus
  void reset(unsigned cycles);
  void push(const ChanRequest& request, unsigned lead = 3, bool announce = true);
  int  take_wslot();
  void set_backpressure(Backpressure mode, unsigned percent = 90);
  void set_row_hold(uint16_t banks) { row_hold_ = banks; }
  void set_observer(ChanObserver* observer) { observer_ = observer; }
  void set_postpone(unsigned value);
  void inject_next_write(bool double_bit);
  void fill_random(ChanRequest& request);

  // Time
  void step();
  void run(uint64_t cycles);
  bool drain(uint64_t limit);
  void finish();

  // State
  uint64_t            cycle() const { return static_cast<uint64_t>(cycle_); }
  size_t              staged() const { return staged_.size(); }
  size_t              open_requests() const { return open_.size(); }
  size_t              unissued() const { return unissued_; }
  DramChannel&        dram() { return dram_; }
  const ChanSettings& settings() const { return settings_; }
  std::mt19937_64&    rng() { return rng_; }
  bool                dram_started() const { return dram_started_; }
  int64_t             next_refresh_tick() const { return next_tick(cycle_); }
  uint64_t            refused_beats() const { return stall_total_; }
  uint64_t            row_hit_events() const { return events_[9]; }
  const LoweredPostpone& lowering() const { return lowering_; }
  int64_t             last_wake() const { return last_wake_; }
  bool                dram_tick(int64_t edge) const;

  // Results
  struct Stats {
    uint64_t                         accepted     = 0;
    uint64_t                         reads_done   = 0;
    uint64_t                         writes_done  = 0;
    uint64_t                         raw_pairs    = 0;
    uint64_t                         war_pairs    = 0;
    uint64_t                         waw_pairs    = 0;
    uint64_t                         max_issue    = 0;
    uint64_t                         max_complete = 0;
    uint64_t                         max_queued   = 0;
    uint64_t                         pde          = 0;
    uint64_t                         sre          = 0;
    uint64_t                         pdx          = 0;
    uint64_t                         srx          = 0;
    uint64_t                         injected     = 0;
    std::array<uint64_t, DRAM_BANKS> refpb{};
    std::array<uint64_t, DRAM_BANKS> acts{};
  };
  const Stats& stats() const { return stats_; }
  void         print_summary(const char* label) const;

 private:
  struct Open {
    uint64_t    id;
    ChanRequest request;
    uint32_t    rtag;
    int64_t     accepted;
    uint64_t    bound;
    uint64_t    stall_at_accept;
    uint64_t    owed_at_accept;
    int64_t     issued                     = -1;
    uint8_t     beats                      = 0;
    bool        released                   = false;
    bool        row_found                  = false;
    uint64_t    expect[SECTOR_WORDS]       = {};
    uint8_t     expect_check[SECTOR_WORDS] = {};
  };

  struct Staged {
    ChanRequest request;
    int64_t     ready;
  };

  struct WriteBeat {
    int64_t  edge;
    uint64_t id;
    unsigned beat;
  };

  struct Release {
    uint64_t id;
    int64_t  issued;
  };

  struct Sector {
    uint64_t data[SECTOR_WORDS];
    uint8_t  check[SECTOR_WORDS];
  };

  // Reasons of a row close, and the faults of a close without one
  enum CloseReason { CLOSE_IDLE, CLOSE_CONFLICT, CLOSE_FORCED, CLOSE_PREA, CLOSE_REASONS };
  enum CloseFault {
    FAULT_ARRIVING,
    FAULT_WANTED,
    FAULT_EARLY,
    FAULT_HELD,
    FAULT_WAKE,
    FAULT_NO_ROW,
    FAULT_PREA,
    CLOSE_FAULTS
  };

  static uint32_t key_of(unsigned bank, unsigned row, unsigned col) {
    return (row << 9) | (bank << 5) | col;
  }

  void     drive_inputs();
  void     sample_edge();
  void     apply_read();
  void     on_command(const DramPins& pins);
  void     expect_row_hit(const DramPins& pins, uint64_t served);
  void     check_row_hit();
  uint64_t serve_column(const DramPins& pins);
  void     on_write_beat(const DramPins& pins);
  void     on_response();
  void     on_release(unsigned wslot);
  void     on_accept();
  void     sweep_releases();
  void     free_wslot(unsigned wslot);
  void     count_tick(DramPower power_before, const DramPins& pins);
  void     check_refresh();
  void     check_refresh_rule(const DramPins& pins);
  void     check_held_refresh(unsigned bank);
  int64_t  next_tick(int64_t edge) const;
  void     settle_ticks();
  void     check_power();
  void     complete(Open& open);
  uint64_t bound_for(const Open& open) const;
  uint64_t bound_now() const;
  void     follow_lowering();
  Sector&  expected_at(uint32_t key);
  void     abandon_all();
  void     apply_settings();
  void     check_close(const DramPins& pins);
  void     follow_power_down(const DramPins& pins, DramPower power_before);
  void     check_pde_refresh();
  int64_t  explained_wait(uint8_t cmd) const;
  void     finish_power_down();
  void     print_power_down(const char* label) const;
  void     check_after_prea(const DramPins& pins);
  void     close_failed(CloseFault fault, const std::string& text);
  DramPins pins_now() const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_chan_sched>   dut_;
  Checker&                          check_;
  int64_t*                          clock_;
  uint64_t                          failed_at_start_;
  std::mt19937_64                   rng_;
  ChanSettings                      settings_;
  DramChannel                       dram_;
  uint64_t                          channel_bound_;

  int64_t  cycle_            = 0;
  bool     rst_n_            = false;
  bool     dram_started_     = false;
  int64_t  last_low_         = -10;
  bool     seen_reset_       = false;
  int64_t  dram_rise_        = -1;
  bool     rst_low_reported_ = false;
  bool     read_beat_due_    = false;
  DramRead next_read_;

  // stimulus
  std::deque<Staged>            staged_;
  bool                          presenting_ = false;
  int64_t                       present_since_ = -1;  // first cycle of i_req_valid
  ChanRequest                   present_;
  uint32_t                      present_rtag_  = 0;
  uint32_t                      next_rtag_     = 1;
  uint64_t                      next_id_       = 1;
  Backpressure                  bp_mode_       = Backpressure::NONE;
  unsigned                      bp_percent_    = 90;
  bool                          bp_low_        = false;
  int64_t                       bp_until_      = 0;
  bool                          rsp_ready_     = true;
  uint16_t                      row_hold_      = 0;
  uint16_t                      hold_now_      = 0;  // driven this cycle
  uint16_t                      hold_picked_   = 0;  // driven when the pins' command was picked
  uint16_t                      hold_before_   = 0;  // driven in the cycle before that
  int64_t                       last_held_     = -1;
  bool                          wake_          = false;
  int                           inject_state_  = 0;  // 0 none, 1 pulse pending, 2 awaiting write
  bool                          inject_double_ = false;
  std::array<bool, CHAN_WSLOTS> wslot_busy_{};

  // scoreboard
  std::unordered_map<uint64_t, Open>                 open_;
  std::unordered_map<uint32_t, uint64_t>             by_rtag_;
  std::map<unsigned, uint64_t>                       by_wslot_;
  std::unordered_map<uint32_t, std::deque<uint64_t>> by_key_;
  std::unordered_map<uint32_t, Sector>               memory_;
  std::unordered_map<uint32_t, bool>                 last_was_write_;
  std::deque<WriteBeat>                              write_beats_;
  std::map<unsigned, Release>                        releases_;
  std::map<unsigned, int64_t>                        early_releases_;
  std::set<uint32_t>                                 dead_rtags_;
  std::set<unsigned>                                 dead_wslots_;
  size_t                                             unissued_    = 0;
  uint64_t                                           owed_beats_  = 0;
  uint64_t                                           stall_total_ = 0;
  std::array<int, DRAM_BANKS>                        open_row_{};
  std::array<int64_t, DRAM_BANKS>                    row_changed_{};

  // response stability
  bool     rsp_held_     = false;
  uint32_t held_rtag_    = 0;
  bool     held_beat_    = false;
  uint32_t held_check_   = 0;
  uint64_t held_data_[4] = {};

  // power and refresh
  int64_t                     last_activity_ = 0;
  int64_t                     last_refresh_  = 0;
  int64_t                     last_exit_     = 0;
  int64_t                     last_wake_     = -1;
  int64_t                     power_entry_   = 0;
  bool                        idle_reported_ = false;
  int64_t                     idle_mark_     = 0;
  bool                        exit_reported_ = false;
  std::array<int, DRAM_BANKS> debt_high_seen_{};
  std::array<int, DRAM_BANKS> debt_before_{};
  uint64_t                    early_refresh_       = 0;
  int64_t                     early_refresh_first_ = 0;
  uint32_t                    early_refresh_banks_ = 0;
  uint64_t                    held_refresh_        = 0;
  int64_t                     held_refresh_first_  = 0;
  uint32_t                    held_refresh_banks_  = 0;
  uint64_t                    overdue_             = 0;
  int64_t                     overdue_first_       = 0;
  uint32_t                    overdue_banks_       = 0;
  int                         debt_lowest_         = 0;
  LoweredPostpone             lowering_;
  uint64_t                    rising_              = 0;
  int64_t                     rising_first_        = 0;
  uint32_t                    rising_banks_        = 0;
  uint64_t                    unpaid_              = 0;
  int64_t                     unpaid_first_        = 0;
  uint32_t                    unpaid_banks_        = 0;

  // Edges around a tick at which the channel may have counted it
  struct TickEdge {
    int64_t edge;
    bool    owing;
    bool    self_refresh;
    bool    power_change;
  };
  std::deque<TickEdge> tick_edges_;

  // events against pins
  std::array<uint64_t, 10> events_{};
  std::array<uint64_t, 5>  commands_{};
  uint64_t                 postpone_low_      = 0;
  uint64_t                 postpone_high_     = 0;
  uint64_t                 pd_cycles_         = 0;
  uint64_t                 sr_cycles_         = 0;
  uint64_t                 row_hit_expected_  = 0;
  uint64_t                 row_hit_wrong_     = 0;
  int64_t                  row_hit_wrong_first_ = 0;

  // Last column command, waiting for its row-hit event
  enum class RowHit { NEVER, EITHER, MUST };
  struct ColumnSeen {
    bool    waiting = false;
    bool    matched = false;
    RowHit  rule    = RowHit::EITHER;
    int64_t cycle   = 0;
  };
  ColumnSeen last_column_;

  // Row closes
  std::unordered_map<uint32_t, int64_t> last_wanted_;  // by bank and row
  std::array<uint64_t, CLOSE_REASONS>   closes_{};
  std::array<uint64_t, CLOSE_FAULTS>    close_faults_{};
  int64_t                               wake_earlier_      = -1;
  int64_t                               held_earlier_      = -1;
  int64_t                               last_accept_       = -1;
  int64_t                               prea_pending_      = -1;
  uint64_t                              close_wrong_       = 0;
  int64_t                               close_wrong_first_ = 0;

  // Power-down entry of an idle channel
  int64_t  pd_idle_since_       = 0;   // first cycle of the idle stretch
  int64_t  pd_explained_        = 0;   // edge up to which the last commands explain a wait
  int64_t  pd_exempt_           = 0;   // last edge with a reason to stay powered up
  bool     pd_reported_         = false;
  uint64_t pd_late_             = 0;
  int64_t  pd_late_first_       = 0;
  uint64_t pd_waits_            = 0;   // PDE that ended a judged idle wait
  int64_t  pd_worst_            = INT64_MIN;
  uint64_t pde_judged_          = 0;   // PDE with every open row held
  uint64_t pde_announced_       = 0;   // of those, within WAKE_REFRESH of i_wake with debts owed
  uint64_t pde_owing_           = 0;
  int64_t  pde_owing_first_     = 0;
  uint32_t pde_owing_banks_     = 0;

  Stats         stats_;
  ChanObserver* observer_ = nullptr;
};

}  // namespace bdz
