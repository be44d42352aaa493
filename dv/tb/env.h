// =============================================================================
// env.h : top-level testbench environment around bdz_top
// =============================================================================

#pragma once

#include <array>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>

#include "Vbdz_top.h"
#include "models/dram_model.h"
#include "models/placement.h"
#include "models/ref_model.h"
#include "tb/apb_driver.h"
#include "tb/chan_probe.h"
#include "tb/checker.h"
#include "tb/far_memory.h"
#include "tb/hit_bound.h"
#include "tb/host_port.h"
#include "tb/line_probe.h"
#include "tb/tag_probe.h"
#include "verilated.h"

namespace bdz {

constexpr unsigned HOST_PORTS      = 4;
constexpr unsigned FAR_PORTS       = 2;
constexpr unsigned CHANNELS        = 4;

// cycles for way settings to reach allocation, for the ports to settle
// before a tag compare, and for a claimed sector to be fetched
constexpr int64_t VICTIM_SETTLE   = 64;
constexpr int64_t IDLE_SETTLE     = 256;
constexpr int64_t CLAIM_LIMIT     = 8192;

// Longest wait of a tag write in the update buffer (architecture 2.3.4)
constexpr int64_t DRAIN_LIMIT     = 72;

// Cycles from the B handshake of a cleaned superblock's last write-back to
// the first arbitration stage that sees its way allowed (specification
// section 5.3)
constexpr int64_t RELEASE_DELAY   = 3;

// C_ACT, T_REF, T_CH and T_SLOT of specification section 10.2, T_HIT of 10.5
int64_t c_act_cycles(const DramTiming& t);
int64_t t_ref_cycles(const DramTiming& t);
int64_t t_ch_cycles(const DramTiming& t, int64_t age_cap, int64_t ref_postpone);
int64_t t_slot_cycles();
int64_t t_hit_cycles(const DramTiming& t, int64_t t_ch);

// E_TI and T_TI of section 9.2, set_w = log2(NUM_SETS)
int64_t e_ti_cycles(const DramTiming& t, unsigned set_w);
int64_t t_ti_cycles(const DramTiming& t, unsigned set_w);

// A near word that reads back uncorrectable under the code of section 7.1
bool near_word_uncorrectable(uint64_t word, uint8_t check);

// =============================================================================
// Register offsets
// =============================================================================

namespace reg {
constexpr uint16_t ID              = 0x000;
constexpr uint16_t CONFIG          = 0x004;
constexpr uint16_t CACHE_CTRL      = 0x010;
constexpr uint16_t WAY_MASK0       = 0x018;
constexpr uint16_t WAY_MASK1       = 0x01C;
constexpr uint16_t PD_CTRL         = 0x02C;
constexpr uint16_t SR_CTRL         = 0x030;
constexpr uint16_t MAINT_CMD       = 0x040;
constexpr uint16_t MAINT_STATUS    = 0x044;
constexpr uint16_t MAINT_START_LO  = 0x048;
constexpr uint16_t MAINT_START_HI  = 0x04C;
constexpr uint16_t MAINT_END_LO    = 0x050;
constexpr uint16_t MAINT_END_HI    = 0x054;
constexpr uint16_t WAY_PWR_CMD     = 0x060;
constexpr uint16_t WAY_PWR_STATUS  = 0x064;
constexpr uint16_t IRQ_STATUS      = 0x080;
constexpr uint16_t IRQ_ENABLE      = 0x084;
constexpr uint16_t ERR_INJ_TAG     = 0x0A0;
constexpr uint16_t ERR_INJ_NEAR    = 0x0A4;
constexpr uint16_t ERR_LOG_INFO    = 0x0C0;
constexpr uint16_t ERR_LOG_SET     = 0x0C4;
constexpr uint16_t ERR_LOG_ADDR_LO = 0x0C8;
constexpr uint16_t ERR_LOG_ADDR_HI = 0x0CC;
constexpr uint16_t ERR_CNT_TAG_CE  = 0x0E0;
constexpr uint16_t ERR_CNT_TAG_UE  = 0x0E4;
constexpr uint16_t ERR_CNT_NEAR_CE = 0x0E8;
constexpr uint16_t ERR_CNT_NEAR_UE = 0x0EC;
constexpr uint16_t ERR_CNT_FAR_RD  = 0x0F0;
constexpr uint16_t ERR_CNT_FAR_WR  = 0x0F4;
constexpr uint16_t SCHED_CTRL      = 0x020;
constexpr uint16_t REF_CTRL        = 0x028;
constexpr uint16_t T_RCD           = 0x100;
constexpr uint16_t T_INIT          = 0x14C;
constexpr uint16_t CHANNEL_BASE    = 0x200;
constexpr uint16_t SLICE_BASE      = 0x300;
constexpr uint16_t CH_ACT          = 0x00;
constexpr uint16_t CH_RD           = 0x04;
constexpr uint16_t CH_WR           = 0x08;
constexpr uint16_t CH_REFAB        = 0x0C;
constexpr uint16_t CH_REFPB        = 0x10;
constexpr uint16_t SL_LOOKUP       = 0x00;
constexpr uint16_t SL_HIT          = 0x04;
constexpr uint16_t SL_ROW_HIT      = 0x08;
constexpr uint16_t SL_MISS         = 0x0C;
constexpr uint16_t SL_ALLOC        = 0x10;
constexpr uint16_t SL_EVICT        = 0x14;
constexpr uint16_t SL_FAR_DMD      = 0x18;
constexpr uint16_t SL_FAR_PF       = 0x1C;
constexpr uint16_t SL_FAR_WR       = 0x20;
constexpr uint16_t SL_PF_DROP      = 0x24;
constexpr uint16_t SL_LINE_HIT     = 0x28;
constexpr uint16_t SL_LINE_MISS    = 0x2C;
constexpr uint16_t SL_LINE_WB      = 0x30;
constexpr uint16_t SL_LINE_NEXT    = 0x34;

constexpr uint32_t ID_VALUE        = 0x42445A10;
constexpr uint32_t MAINT_BUSY      = 1u << 0;
constexpr uint32_t MAINT_DONE      = 1u << 1;
constexpr uint32_t MAINT_INIT      = 1u << 2;
constexpr uint32_t IRQ_MAINT_DONE  = 1u << 0;
constexpr uint32_t IRQ_PWR_DONE    = 1u << 1;
constexpr uint32_t IRQ_TAG_UE      = 1u << 2;
constexpr uint32_t IRQ_NEAR_UE     = 1u << 3;
constexpr uint32_t IRQ_FAR_RD_ERR  = 1u << 4;
constexpr uint32_t IRQ_FAR_WR_ERR  = 1u << 5;
constexpr uint32_t IRQ_CE          = 1u << 6;
constexpr uint32_t IRQ_LINE_LOST   = 1u << 7;
constexpr uint32_t WAY_PWR_BUSY    = 1u << 8;

// error log kinds
constexpr unsigned ERR_TAG         = 1;
constexpr unsigned ERR_NEAR        = 2;
constexpr unsigned ERR_FAR_READ    = 3;
constexpr unsigned ERR_FAR_WRITE   = 4;
constexpr unsigned ERR_LINE_LOST   = 6;

// CONFIG fields
constexpr unsigned CONFIG_SET_W     = 0;
constexpr unsigned CONFIG_LINE_W    = 8;
constexpr unsigned CONFIG_DRAM_TAGS = 16;
}  // namespace reg

// =============================================================================
// Options
// =============================================================================

struct Options {
  std::string test;
  uint64_t    seed         = 1;
  unsigned    txns         = 0;       // per port, 0 takes the test's own count
  int64_t     watchdog     = 100000;  // cycles with requests open and no host response
  int64_t     limit        = 4000000; // cycles of the whole run
  bool        verbose      = false;
  bool        trace_dram   = false;
  bool        netlist      = false;   // tag probes may find nothing to bind to
  bool        stop_on_fail = false;
};

Options parse_options(int argc, char** argv);

// =============================================================================
// Environment
// =============================================================================

class Env {
 public:
  Env(const Options& options, VerilatedContext* context);
  ~Env();

  // Clock and reset
  void step(unsigned cycles = 1);
  void reset(unsigned cycles = 8);
  bool run_until(const std::function<bool()>& done, int64_t limit, const char* what);
  bool wait_ready();

  // Registers
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  void apb_start(bool write, uint16_t addr, uint32_t data) { apb_.start(write, addr, data); }
  bool apb_busy() const { return apb_.busy(); }
  bool apb_slverr() const { return apb_.slverr(); }
  uint32_t apb_result() const { return apb_.rdata(); }
  uint32_t channel_counter(unsigned channel, uint16_t offset) {
    return apb_read(reg::CHANNEL_BASE + 0x40 * channel + offset);
  }
  uint32_t slice_counter(unsigned slice, uint16_t offset) {
    return apb_read(reg::SLICE_BASE + 0x40 * slice + offset);
  }

  // Traffic
  bool submit(unsigned port, const TxnPtr& txn);
  bool drain(int64_t limit = 200000);
  void prime_hosts();

  // Maintenance: returns the cycle of the accepting write, or -1
  void maint_range(uint64_t first_sb, uint64_t last_sb);
  int64_t maint_start(bool invalidate, bool range);
  bool maint_wait(int64_t limit);
  bool clean_covers(int64_t command_cycle, const std::function<bool(uint64_t)>& in_scope);
  bool irq() const { return dut_->o_irq; }

  // Tag backdoor
  bool compare_tags(const char* when, bool cleaned);

  // Tags of a set as a lookup finds them: the tag RAMs at the set's line,
  // and with tags in DRAM the home block when the line holds another set
  enum class TagSource { RAM, LINE, HOME };
  struct SetTags {
    TagEntry    entries[4];
    TagSource   source  = TagSource::RAM;
    bool        home_ok = true;
    std::string home_problem;
    unsigned    plru    = 0;  // home block only
  };
  SetTags   set_tags(unsigned slice, uint32_t set, unsigned ways = 4) const;
  bool      home_block(unsigned slice, uint32_t set, TagBlock* block,
                       std::string* why = nullptr) const;
  LineState line_state(unsigned slice, uint32_t line) const;
  bool      line_holds(unsigned slice, uint32_t set, unsigned ways = 4) const;
  static const char* tag_source_name(TagSource source);
  bool wait_idle(int64_t limit);
  uint64_t superblock_at(unsigned slice, uint32_t set, uint32_t tag) const;

  // End of test
  bool clean_and_compare();
  int finish();

  Checker& checker() { return checker_; }
  RefModel& ref() { return ref_; }
  FarImage& image() { return image_; }
  HostPort& host(unsigned port) { return *hosts_[port]; }
  FarMemory& far(unsigned port) { return *fars_[port]; }
  DramChannel& dram(unsigned channel) { return drams_[channel]; }
  const DramPins& dram_pins(unsigned channel) const { return dram_pins_[channel]; }
  const Options& options() const { return options_; }
  std::mt19937_64& random() { return random_; }
  int64_t cycle() const { return cycle_; }
  unsigned set_w() const { return set_w_; }
  unsigned num_sets() const { return 1u << set_w_; }

  // Tag cache of the build, from CONFIG: line_w equals set_w with tags in SRAM
  bool     dram_tags() const { return dram_tags_; }
  unsigned line_w() const { return line_w_; }
  unsigned num_lines() const { return 1u << line_w_; }
  uint32_t line_of_set(uint32_t set) const { return line_of(set, line_w_); }
  bool     reserved(uint32_t set) const { return reserved_set(set, set_w_, line_w_); }
  TagHome  home(unsigned slice, uint32_t set) const { return home_of(slice, set, set_w_); }
  uint32_t next_line_set(uint64_t sb) const {
    return place(next_superblock_in_slice(sb), set_w_).set;
  }
  bool expect_errors = false;

  // Hooks called every cycle after the edge
  std::function<void()> on_cycle;
  // Far port pins of each port, seen before the far model's edge
  std::function<void(unsigned port, const FarSense& sense, const FarDrive& drive)> on_far_pins;

  // Beats seen on the host R channels, for bandwidth figures
  uint64_t read_beats(unsigned port) const { return read_beats_[port]; }
  int64_t last_reset_release() const { return release_cycle_; }
  int64_t first_host_ready() const { return first_ready_cycle_; }
  int64_t last_refresh(unsigned channel) const { return last_refresh_[channel]; }

 private:
  void drive_inputs();
  void sense_outputs();
  void check_reset_outputs();
  void check_drams();
  void check_write_code(unsigned channel, const DramPins& pins);
  void take_dram_command(unsigned channel, const DramPins& pins);
  bool poison_allowed(unsigned channel, unsigned bank, unsigned row, unsigned col, unsigned beat,
                      unsigned word);
  void check_watchdog();
  void check_running_outputs();
  unsigned take_injection(TagWrite& write, bool init);
  void take_drain(TagWrite& write, std::array<unsigned, 2>& counted);
  void take_effect(const TagWrite& write);
  void compute_bounds(int64_t l_far);
  void refresh_bounds();
  void follow_lowering();
  unsigned writes_ahead(const AxiTxn& txn) const;
  void note_bound_start(const AxiTxn& txn);
  int64_t txn_bound(const AxiTxn& txn) const;
  void check_bound(const AxiTxn& txn);
  void address_done(AxiTxn& txn);
  void txn_done(AxiTxn& txn);
  void far_written(unsigned port, uint64_t sector, const Sector& data, uint64_t mask,
                   uint8_t poison);
  void release_locks(const AxiTxn& txn);
  void track_requests(const AxiTxn& txn, bool done);
  void take_tag_writes();
  void check_victim(const TagWrite& write, uint64_t sb);
  bool still_owned(const TagWrite& write, uint64_t left_sb, const SuperblockState& left);
  static int64_t last_writeback(const SuperblockState& state);
  void check_claims(int64_t before);
  void check_exemptions();
  void check_effects_probe();
  bool compare_tag_rams(const char* when, bool cleaned);
  bool check_line_probe();
  void widen_set(TagWrite& write, bool effect);
  void note_skipped_checks();
  void snoop_register(uint16_t addr, uint32_t data, uint8_t strb);

  Options            options_;
  VerilatedContext*  context_;
  Vbdz_top*          dut_;
  int64_t            cycle_ = 0;
  Checker            checker_;
  std::mt19937_64    random_;
  FarImage           image_;
  RefModel           ref_;
  ApbDriver          apb_;
  std::array<std::unique_ptr<HostPort>, HOST_PORTS>  hosts_;
  std::array<std::unique_ptr<FarMemory>, FAR_PORTS>  fars_;
  std::array<DramChannel, CHANNELS>                  drams_;
  std::array<DramRead, CHANNELS>                     dram_reads_{};
  std::array<uint64_t, CHANNELS>                     dram_violations_seen_{};
  std::array<HostSense, HOST_PORTS>                  host_sense_{};
  std::array<FarSense, FAR_PORTS>                    far_sense_{};
  std::array<DramPins, CHANNELS>                     dram_pins_{};
  ApbSense                                           apb_sense_{};
  std::array<uint64_t, HOST_PORTS>                   read_beats_{};

  // write ownership of sectors, so that writers never race on one sector
  struct Lock {
    unsigned owner;
    unsigned count;
  };
  std::map<uint64_t, Lock> locks_;
  std::set<uint64_t>       reported_;

  // tag entries as the effects stage last wrote them since reset, by slice,
  // way and set, with the state of the RAM word behind them
  struct TagSlot {
    bool     known              = false;
    bool     valid              = false;
    bool     init               = false;
    uint64_t sb                 = 0;
    TagEntry entry;
    uint64_t left               = ~0ull;  // superblock that emptied it
    bool     left_dropped       = false;  // emptied by an uncorrectable error
    int64_t  undrained          = CYCLE_NEVER;
    unsigned corrupt            = 0;
    int64_t  uncorrectable_from = CYCLE_NEVER;
  };
  TagProbe                     probe_;
  LineProbe                    line_probe_;
  std::map<uint64_t, uint32_t> ram_sets_;  // set last written at each slice, way and line
  std::map<uint64_t, TagSlot>  slots_;
  int64_t                      longest_drain_ = 0;
  std::array<unsigned, 2>      inject_pending_{};
  int64_t                      inject_from_    = 0;
  bool                         inject_double_  = false;
  uint64_t                     injections_taken_ = 0;

  // checks that need residency, counted instead on a netlist that has no
  // update buffer for the effects monitor
  struct SkippedChecks {
    uint64_t drains      = 0;
    uint64_t far_reads   = 0;
    uint64_t completions = 0;
    uint64_t far_writes  = 0;
    uint64_t compares    = 0;
  };
  bool          residency_skipped_ = false;
  bool          skip_printed_      = false;
  SkippedChecks skipped_;

  // ERR_INJ_NEAR: one setting for all channels, and the WR commands whose
  // beats are still due, each with the injection it must or may take
  struct NearInjection {
    unsigned flip  = 0;
    bool     taken = false;
  };
  struct NearSetting {
    unsigned                       channel = 0;
    std::shared_ptr<NearInjection> pending;
  };
  struct DramWrite {
    unsigned                       bank;
    unsigned                       row;
    unsigned                       col;
    unsigned                       beat = 0;
    bool                           resolved = false;
    std::shared_ptr<NearInjection> must;
    std::shared_ptr<NearInjection> may[2];
  };
  std::array<std::deque<DramWrite>, CHANNELS> dram_writes_;
  NearSetting                  near_now_;
  NearSetting                  near_before_;
  int64_t                      near_changed_   = -1;
  bool                         near_double_    = false;
  uint64_t                     near_taken_     = 0;
  uint64_t                     poison_words_   = 0;
  uint64_t                     poison_unplaced_ = 0;
  std::array<uint32_t, 2>      way_masks_{0xFFFFFFFFu, 0xFFFFFFFFu};
  unsigned                     alloc_ways_     = 4;
  int64_t                      ways_changed_   = 0;
  uint64_t                     tag_writes_     = 0;
  uint64_t                     allocations_    = 0;

  bool     in_reset_          = true;
  bool     powered_           = false;
  unsigned reset_cycles_      = 0;
  int64_t  release_cycle_     = -1;
  int64_t  first_ready_cycle_ = -1;
  unsigned set_w_             = 5;
  bool     set_w_known_       = false;
  unsigned line_w_            = 5;
  bool     dram_tags_         = false;
  int64_t  last_progress_     = 0;
  int64_t  far_stall_cycles_  = 0;
  int64_t  max_age_           = 0;

  // completion bound terms of section 10.4 and the settings they use
  struct BoundTerms {
    int64_t t_0   = 0;
    int64_t t_h   = 0;
    int64_t write = 0;
    int64_t t_ch  = 0;
    int64_t t_hit = 0;
  };
  BoundTerms  bound_;
  bool        bounds_stale_ = true;
  int64_t     bound_l_far_  = -1;
  DramTiming  timing_regs_;
  int64_t     age_cap_      = 256;
  int64_t     ref_postpone_ = 8;

  // A lowering of ref_postpone keeps the highest P since before it for T_CH
  // until a DRAM tick leaves every debt within the new P + 1
  bool                      lowering_open_     = false;
  int64_t                   lowering_postpone_ = 8;
  int64_t                   lowering_start_    = 0;
  std::array<int, CHANNELS> debt_sums_{};

  std::map<uint64_t, std::map<uint64_t, std::pair<unsigned, uint64_t>>> bound_state_;
  std::map<uint64_t, uint64_t> aw_count_;
  std::array<int64_t, HOST_PORTS> stall_cycles_{};
  std::array<int64_t, CHANNELS>   last_refresh_{-1000000, -1000000, -1000000, -1000000};

  // channel requests against T_CH, and read hits on a quiet slice
  ChannelProbe chan_probe_;
  HitBound     hit_bound_;
};

// =============================================================================
// Transactions
// =============================================================================

struct TrafficProfile {
  double   read_share    = 0.5;
  double   incr_share    = 0.6;
  double   wrap_share    = 0.2;   // FIXED takes the rest
  unsigned max_len       = 15;
  double   narrow_share  = 0.3;
  double   unaligned     = 0.3;
  double   sparse_strobe = 0.2;
  double   alloc_hint    = 0.5;
  double   lock_share    = 0.05;
  unsigned ids           = 8;
  std::vector<uint64_t> superblocks;
};

TxnPtr make_txn(std::mt19937_64& random, const TrafficProfile& profile, bool write);
TxnPtr make_write(uint64_t addr, unsigned len, unsigned size, uint8_t burst, uint8_t id,
                  uint8_t cache, std::mt19937_64& random);
TxnPtr make_read(uint64_t addr, unsigned len, unsigned size, uint8_t burst, uint8_t id,
                 uint8_t cache);

}  // namespace bdz
