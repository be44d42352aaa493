// =============================================================================
// chan_bench.cpp : channel scheduler bench and scoreboard
// =============================================================================

#include "chan_bench.h"

#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <sstream>

namespace bdz {

int64_t chan_trace_first = -1;
int64_t chan_trace_last  = -1;

// =============================================================================
// Settings
// =============================================================================

uint64_t ChanSettings::activate_cycle() const {
  const DramTiming& t        = timing;
  const uint64_t    rcd      = std::max<uint64_t>(t.t_rcd, 3);
  const uint64_t    recovery = std::max<uint64_t>(t.t_wl + 2 + t.t_wr, t.t_rtp);
  return std::max<uint64_t>({t.t_rc, t.t_ras + t.t_rp, rcd + recovery + t.t_rp});
}

uint64_t ChanSettings::refresh_term() const {
  const DramTiming& t        = timing;
  const uint64_t    rcd      = std::max<uint64_t>(t.t_rcd, 3);
  const uint64_t    per_bank = 2 * DRAM_BANKS + activate_cycle() + rcd + t.t_rfcpb + t.t_rrd;
  return std::max<uint64_t>(t.t_rfcab, per_bank);
}

// Channel part of the completion bound (T_CH), from a request entering the
// channel queue to its column command
uint64_t ChanSettings::channel_bound(unsigned postpone) const {
  const DramTiming& t     = timing;
  const uint64_t    c_cmd = activate_cycle() + std::max<uint64_t>(t.t_rtw, t.t_wl + 2 + t.t_wtr);
  const uint64_t    t_ref = refresh_term();
  const uint64_t    work  = age_cap + CHAN_QUEUE * c_cmd + t.t_cke + t.t_xs;
  // No bound where refresh can take a whole interval, so every request fails
  if (t.t_refi <= t_ref) return 0;
  const uint64_t usable = t.t_refi - t_ref;
  return (work * t.t_refi + usable - 1) / usable + (postpone + 1) * t_ref;
}

// Ticks within which a lowering must be repaid where t_refi is below
// 4 x t_rfcpb + 256, for which the specification gives no limit. It is four
// times the time that ten refreshes per bank take at one per t_rfcpb + t_rp
// + 16 cycles while the ticks go on, plus 12 ticks.
uint64_t ChanSettings::repay_ticks() const {
  const DramTiming& t        = timing;
  const uint64_t    per_bank = t.t_rfcpb + t.t_rp + 16;
  if (t.t_refi <= per_bank) return 1000;
  const uint64_t spare = t.t_refi - per_bank;
  return 12 + (40 * per_bank + spare - 1) / spare;
}

std::string ChanSettings::describe() const {
  const DramTiming&  t = timing;
  std::ostringstream text;
  text << "rcd " << t.t_rcd << " rp " << t.t_rp << " ras " << t.t_ras << " rc " << t.t_rc << " rl "
       << t.t_rl << " wl " << t.t_wl << " ccd " << t.t_ccd << " rrd " << t.t_rrd << " faw "
       << t.t_faw << " wr " << t.t_wr << " rtp " << t.t_rtp << " wtr " << t.t_wtr << " rtw "
       << t.t_rtw << " refi " << t.t_refi << " rfcab " << t.t_rfcab << " rfcpb " << t.t_rfcpb
       << " xp " << t.t_xp << " xs " << t.t_xs << " cke " << t.t_cke << " | age_cap " << age_cap
       << " row_idle " << row_idle << " wr_hi " << wr_hi << " wr_lo " << wr_lo << " postpone "
       << ref_postpone << " pd " << pd_enable << "/" << pd_idle << " sr " << sr_enable << "/"
       << sr_idle;
  return text.str();
}

// =============================================================================
// Construction
// =============================================================================

namespace {

std::unique_ptr<VerilatedContext> make_context(uint64_t seed) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed & 0x7fffffff));

  // Assertions of the design are counted and reported at the end of the
  // bench instead of stopping the run
  context->errorLimit(1 << 30);
  context->fatalOnError(false);
  return context;
}

}  // namespace

// Each bench has its own context, so that the random initial state of the
// design follows the bench seed
ChanBench::ChanBench(Checker& checker, int64_t* clock, uint64_t seed, const ChanSettings& settings)
    : context_(make_context(seed)),
      dut_(new Vtb_chan_sched(context_.get())),
      check_(checker),
      clock_(clock),
      failed_at_start_(checker.failed()),
      rng_(seed),
      settings_(settings),
      dram_(settings.timing),
      channel_bound_(settings.channel_bound()) {
  open_row_.fill(-1);
  row_changed_.fill(-1);
  dut_->i_clk   = 0;
  dut_->i_rst_n = 0;
  apply_settings();
  dut_->eval();
}

ChanBench::~ChanBench() { dut_->final(); }

void ChanBench::apply_settings() {
  const DramTiming& t  = settings_.timing;
  dut_->i_t_rcd        = t.t_rcd;
  dut_->i_t_rp         = t.t_rp;
  dut_->i_t_ras        = t.t_ras;
  dut_->i_t_rc         = t.t_rc;
  dut_->i_t_rl         = t.t_rl;
  dut_->i_t_wl         = t.t_wl;
  dut_->i_t_ccd        = t.t_ccd;
  dut_->i_t_rrd        = t.t_rrd;
  dut_->i_t_faw        = t.t_faw;
  dut_->i_t_wr         = t.t_wr;
  dut_->i_t_rtp        = t.t_rtp;
  dut_->i_t_wtr        = t.t_wtr;
  dut_->i_t_rtw        = t.t_rtw;
  dut_->i_t_refi       = t.t_refi;
  dut_->i_t_rfcab      = t.t_rfcab;
  dut_->i_t_rfcpb      = t.t_rfcpb;
  dut_->i_t_xp         = t.t_xp;
  dut_->i_t_xs         = t.t_xs;
  dut_->i_t_cke        = t.t_cke;
  dut_->i_t_init       = t.t_init;
  dut_->i_age_cap      = settings_.age_cap;
  dut_->i_row_idle     = settings_.row_idle;
  dut_->i_wr_hi        = settings_.wr_hi;
  dut_->i_wr_lo        = settings_.wr_lo;
  dut_->i_ref_postpone = settings_.ref_postpone;
  dut_->i_pd_enable    = settings_.pd_enable;
  dut_->i_pd_idle      = settings_.pd_idle;
  dut_->i_sr_enable    = settings_.sr_enable;
  dut_->i_sr_idle      = settings_.sr_idle;
}

// =============================================================================
// Stimulus
// =============================================================================

void ChanBench::reset(unsigned cycles) {
  rst_n_ = false;
  for (unsigned i = 0; i < cycles; ++i) step();
  rst_n_ = true;
}

// The announcement (i_wake) is driven in the next cycle, lead cycles ahead of
// the request, unless announce is clear
void ChanBench::push(const ChanRequest& request, unsigned lead, bool announce) {
  staged_.push_back({request, cycle_ + static_cast<int64_t>(lead)});
  if (announce) wake_ = true;
}

int ChanBench::take_wslot() {
  std::vector<unsigned> free;
  for (unsigned slot = 0; slot < CHAN_WSLOTS; ++slot)
    if (!wslot_busy_[slot] && !dead_wslots_.count(slot)) free.push_back(slot);
  if (free.empty()) return -1;
  const unsigned slot = free[rng_() % free.size()];
  wslot_busy_[slot]   = true;
  return static_cast<int>(slot);
}

void ChanBench::set_backpressure(Backpressure mode, unsigned percent) {
  bp_mode_    = mode;
  bp_percent_ = percent;
  bp_low_     = false;
  bp_until_   = cycle_;
}

// The new value reaches the scheduler at the next edge, which opens the
// window of a lowering
void ChanBench::set_postpone(unsigned value) {
  const unsigned before  = settings_.postpone();
  settings_.ref_postpone = value;
  dut_->i_ref_postpone   = value;
  const unsigned after   = settings_.postpone();
  if (after >= before && !lowering_.open) return;

  lowering_.old_postpone = lowering_.open ? std::max(lowering_.old_postpone, before) : before;
  lowering_.open         = true;
  if (after >= before) return;
  lowering_.quick    = settings_.quick_repay();
  lowering_.start    = cycle_;
  lowering_.deadline =
      cycle_ + static_cast<int64_t>(settings_.repay_ticks() * settings_.timing.t_refi);
  lowering_.ticks    = 0;
  lowering_.last_within.fill(cycle_);
  lowering_.most_owed.fill(INT_MIN);
  ++lowering_.windows;
}

void ChanBench::inject_next_write(bool double_bit) {
  inject_state_  = 1;
  inject_double_ = double_bit;
}

void ChanBench::fill_random(ChanRequest& request) {
  for (unsigned word = 0; word < SECTOR_WORDS; ++word) {
    request.data[word]  = rng_();
    request.check[word] = static_cast<uint8_t>(rng_());
  }
}

// =============================================================================
// Clock
// =============================================================================

void ChanBench::step() {
  drive_inputs();
  dut_->i_clk = 0;
  dut_->eval();

  sample_edge();

  dut_->i_clk = 1;
  dut_->eval();
  apply_read();
  context_->timeInc(1);
  ++cycle_;
  *clock_ = cycle_;
}

void ChanBench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

bool ChanBench::drain(uint64_t limit) {
  const int64_t end = cycle_ + static_cast<int64_t>(limit);
  while (cycle_ < end && (!open_.empty() || !staged_.empty() || presenting_)) step();
  return open_.empty() && staged_.empty() && !presenting_;
}

void ChanBench::drive_inputs() {
  dut_->i_rst_n = rst_n_;

  // Request, held until taken; the payload is noise while invalid
  if (rst_n_ && !presenting_ && !staged_.empty() && staged_.front().ready <= cycle_) {
    present_      = staged_.front().request;
    present_rtag_ = next_rtag_;
    next_rtag_    = (next_rtag_ + 1) & 0xffffff;
    staged_.pop_front();
    presenting_    = true;
    present_since_ = cycle_;
  }
  const bool  valid = rst_n_ && presenting_;
  ChanRequest noise;
  if (!valid) {
    noise.write    = rng_() & 1;
    noise.bank     = rng_() % DRAM_BANKS;
    noise.row      = rng_() % DRAM_ROWS;
    noise.col      = rng_() % DRAM_COLUMNS;
    noise.wmask    = static_cast<uint8_t>(rng_());
    noise.hz_valid = rng_() & 1;
    noise.wslot    = rng_() % CHAN_WSLOTS;
    fill_random(noise);
    noise.lookup_hit = noise.wmask & 1;
  }
  const ChanRequest& shown = valid ? present_ : noise;
  dut_->i_req_valid        = valid;
  dut_->i_req_write        = shown.write;
  dut_->i_req_bank         = shown.bank;
  dut_->i_req_row          = shown.row;
  dut_->i_req_col          = shown.col;
  dut_->i_req_wmask        = shown.wmask;
  dut_->i_req_hz_valid     = shown.hz_valid;
  dut_->i_req_wslot        = shown.wslot;
  dut_->i_req_lookup_hit   = shown.lookup_hit;
  dut_->i_req_rtag         = valid ? present_rtag_ : static_cast<uint32_t>(rng_() & 0xffffff);
  uint64_t check_bits      = 0;
  for (unsigned word = 0; word < SECTOR_WORDS; ++word) {
    dut_->i_req_data[2 * word]     = static_cast<uint32_t>(shown.data[word]);
    dut_->i_req_data[2 * word + 1] = static_cast<uint32_t>(shown.data[word] >> 32);
    check_bits |= static_cast<uint64_t>(shown.check[word]) << (8 * word);
  }
  dut_->i_req_check = check_bits;

  // Read return back-pressure
  switch (bp_mode_) {
    case Backpressure::NONE:
      rsp_ready_ = true;
      break;
    case Backpressure::RANDOM:
      rsp_ready_ = (rng_() % 100) < bp_percent_;
      break;
    case Backpressure::LONG:
      if (cycle_ >= bp_until_) {
        bp_low_   = !bp_low_;
        bp_until_ = cycle_ + (bp_low_ ? 100 + rng_() % 1400 : 50 + rng_() % 350);
      }
      rsp_ready_ = !bp_low_;
      break;
  }
  dut_->i_rsp_ready = rsp_ready_;

  // Hints and injection
  dut_->i_row_hold = row_hold_;
  hold_before_     = hold_picked_;
  hold_picked_     = hold_now_;
  hold_now_        = rst_n_ ? row_hold_ : 0;
  held_earlier_    = last_held_;
  if (hold_now_) last_held_ = cycle_;
  dut_->i_wake     = rst_n_ && wake_;
  wake_earlier_    = last_wake_;
  if (rst_n_ && wake_) last_wake_ = cycle_;
  wake_              = false;
  dut_->i_inj_valid  = rst_n_ && inject_state_ == 1;
  dut_->i_inj_double = inject_double_;
  if (rst_n_ && inject_state_ == 1) inject_state_ = 2;
}

DramPins ChanBench::pins_now() const {
  DramPins pins;
  pins.rst_n  = dut_->o_dram_rst_n;
  pins.cmd    = dut_->o_dram_cmd;
  pins.bank   = dut_->o_dram_bank;
  pins.row    = dut_->o_dram_row;
  pins.col    = dut_->o_dram_col;
  pins.wvalid = dut_->o_dram_wvalid;
  pins.wmask  = dut_->o_dram_wmask;
  for (unsigned word = 0; word < DRAM_WORDS; ++word) {
    pins.wdata[word] = static_cast<uint64_t>(dut_->o_dram_wdata[2 * word]) |
                       (static_cast<uint64_t>(dut_->o_dram_wdata[2 * word + 1]) << 32);
    pins.wcheck[word] = static_cast<uint8_t>(dut_->o_dram_wcheck >> (8 * word));
  }
  return pins;
}

// =============================================================================
// One edge
// =============================================================================

void ChanBench::sample_edge() {
  const DramPins  pins         = pins_now();
  const bool      req_fire     = dut_->i_req_valid && dut_->o_req_ready;
  const bool      rsp_fire     = dut_->o_rsp_valid && dut_->i_rsp_ready;
  const bool      release      = dut_->o_wr_rel_valid;
  const unsigned  rel_slot     = dut_->o_wr_rel_wslot;
  const DramPower power_before = dram_.power();

  // DRAM model, clocked from the first reset edge on
  DramRead read;
  if (dram_started_) read = dram_.edge(pins);

  // Reset: outputs after the first low edge are defined, and every open
  // request is abandoned
  if (!rst_n_) {
    const bool first_low = last_low_ != cycle_ - 1;
    if (!first_low) {
      check_.check(!pins.rst_n, "o_dram_rst_n high while i_rst_n is low");
    }
    abandon_all();
    last_low_     = cycle_;
    dram_started_ = true;
    seen_reset_   = true;
    events_.fill(0);
    commands_.fill(0);
    row_hit_expected_  = 0;
    postpone_low_      = 0;
    postpone_high_     = 0;
    tick_edges_.clear();
    pd_cycles_         = 0;
    sr_cycles_         = 0;
    dram_rise_         = -1;
    last_activity_     = cycle_;
    last_refresh_      = cycle_;
    last_exit_         = cycle_;
    debt_before_.fill(0);
    lowering_.open     = false;
    pd_idle_since_     = cycle_;
    pd_explained_      = cycle_;
    pd_exempt_         = cycle_;
    pd_reported_       = false;
  } else if (seen_reset_) {
    if (cycle_ == last_low_ + 1) {
      check_.check(!pins.rst_n, "o_dram_rst_n high in cycle 0 after reset");
    } else if (cycle_ == last_low_ + 2) {
      check_.check(pins.rst_n, "o_dram_rst_n low in cycle 1 after reset");
    } else if (!pins.rst_n && !rst_low_reported_) {
      rst_low_reported_ = true;
      check_.check(false, "o_dram_rst_n low with i_rst_n high");
    }
    if (pins.rst_n && dram_rise_ < 0) {
      dram_rise_ = cycle_;
      if (cycle_ >= chan_trace_first && cycle_ <= chan_trace_last)
        std::printf("[%8" PRId64 "] o_dram_rst_n sampled high, first tick at %" PRId64 "\n", cycle_,
                    cycle_ + settings_.timing.t_init + settings_.timing.t_refi);
    }
    if (cycle_ == last_low_ + 64) dead_wslots_.clear();

    // Power state statistics of the counters
    if (power_before == DramPower::POWER_DOWN) ++pd_cycles_;
    if (power_before == DramPower::SELF_REFRESH) ++sr_cycles_;

    // Events and scoreboard
    events_[0] += dut_->o_ev_act;
    events_[1] += dut_->o_ev_rd;
    events_[2] += dut_->o_ev_wr;
    events_[3] += dut_->o_ev_refab;
    events_[4] += dut_->o_ev_refpb;
    events_[5] += dut_->o_ev_postpone;
    events_[6] += dut_->o_ev_idle_up;
    events_[7] += dut_->o_ev_pd;
    events_[8] += dut_->o_ev_sr;
    events_[9] += dut_->o_ev_row_hit;

    count_tick(power_before, pins);
    if (pins.rst_n) {
      on_command(pins);
      follow_power_down(pins, power_before);
    }
    check_row_hit();
    on_write_beat(pins);
    if (read_beat_due_) last_activity_ = cycle_;

    // Response payload held while refused
    if (rsp_held_) {
      bool same = dut_->o_rsp_valid && dut_->o_rsp_rtag == held_rtag_ &&
                  dut_->o_rsp_beat == held_beat_ && dut_->o_rsp_check == held_check_;
      for (unsigned word = 0; word < 4 && same; ++word) {
        const uint64_t data = static_cast<uint64_t>(dut_->o_rsp_data[2 * word]) |
                              (static_cast<uint64_t>(dut_->o_rsp_data[2 * word + 1]) << 32);
        same = data == held_data_[word];
      }
      check_.check(same, "read beat rtag %06x dropped or changed while i_rsp_ready was low",
                   held_rtag_);
    }
    if (rsp_fire) on_response();
    rsp_held_ = dut_->o_rsp_valid && !dut_->i_rsp_ready;
    if (rsp_held_) {
      ++stall_total_;
      held_rtag_  = dut_->o_rsp_rtag;
      held_beat_  = dut_->o_rsp_beat;
      held_check_ = dut_->o_rsp_check;
      for (unsigned word = 0; word < 4; ++word)
        held_data_[word] = static_cast<uint64_t>(dut_->o_rsp_data[2 * word]) |
                           (static_cast<uint64_t>(dut_->o_rsp_data[2 * word + 1]) << 32);
    }

    if (release) on_release(rel_slot);
    sweep_releases();
    if (req_fire) on_accept();

    check_refresh();
    check_power();
    if (observer_) observer_->edge_done(cycle_);
  }

  next_read_     = read;
  read_beat_due_ = read.rvalid;
}

// Read data reaches the channel after the edge at which the model drove it
void ChanBench::apply_read() {
  dut_->i_dram_rvalid = next_read_.rvalid;
  uint32_t check_bits = 0;
  for (unsigned word = 0; word < DRAM_WORDS; ++word) {
    dut_->i_dram_rdata[2 * word]     = static_cast<uint32_t>(next_read_.rdata[word]);
    dut_->i_dram_rdata[2 * word + 1] = static_cast<uint32_t>(next_read_.rdata[word] >> 32);
    check_bits |= static_cast<uint32_t>(next_read_.rcheck[word]) << (8 * word);
  }
  dut_->i_dram_rcheck = check_bits;
}

// =============================================================================
// Commands
// =============================================================================

void ChanBench::on_command(const DramPins& pins) {
  const unsigned bank = pins.bank % DRAM_BANKS;
  if (pins.cmd != DRAM_NOP && cycle_ >= chan_trace_first && cycle_ <= chan_trace_last) {
    static const char* const names[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                        "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
    std::printf("[%8" PRId64 "] %-5s bank %2u row %4u col %2u  queued %zu  debt", cycle_,
                pins.cmd < 12 ? names[pins.cmd] : "?", bank, unsigned(pins.row), unsigned(pins.col),
                unissued_);
    for (unsigned other = 0; other < DRAM_BANKS; ++other)
      std::printf(" %d", dram_.refresh_debt(other));
    std::printf("\n");
  }
  const bool column = pins.cmd == DRAM_RD || pins.cmd == DRAM_WR;
  if (observer_ && pins.cmd != DRAM_NOP && !column) observer_->command(pins, 0, cycle_);
  if (pins.cmd != DRAM_NOP) check_after_prea(pins);

  // Debts above the new P + 1 are repaid ahead of requests to their bank. A
  // command is judged once its bank has been above for DEBT_LAG edges.
  if (lowering_.open && (column || pins.cmd == DRAM_ACT) &&
      lowering_.last_within[bank] + static_cast<int64_t>(DEBT_LAG) < cycle_) {
    if (unpaid_ == 0) unpaid_first_ = cycle_;
    ++unpaid_;
    unpaid_banks_ |= 1u << bank;
  }

  switch (pins.cmd) {
    case DRAM_NOP:
      return;
    case DRAM_ACT:
      open_row_[bank]    = pins.row;
      row_changed_[bank] = cycle_;
      ++commands_[0];
      ++stats_.acts[bank];
      last_activity_ = cycle_;
      return;
    case DRAM_PRE:
      check_close(pins);
      open_row_[bank]    = -1;
      row_changed_[bank] = cycle_;
      return;
    case DRAM_PREA:
      check_.check((hold_picked_ | hold_before_) == 0, "PREA with banks %04x held",
                   hold_picked_ | hold_before_);
      open_row_.fill(-1);
      row_changed_.fill(cycle_);
      last_refresh_ = cycle_;
      prea_pending_ = cycle_;
      return;
    case DRAM_REFAB:
      ++commands_[3];
      last_refresh_ = cycle_;
      check_refresh_rule(pins);
      return;
    case DRAM_REFPB:
      ++commands_[4];
      check_refresh_rule(pins);
      check_held_refresh(bank);
      ++stats_.refpb[bank];
      last_refresh_ = cycle_;
      return;
    case DRAM_PDE:
    case DRAM_SRE: {
      const bool     self  = pins.cmd == DRAM_SRE;
      const unsigned need  = self ? settings_.sr_idle : settings_.pd_idle;
      const int64_t  quiet = cycle_ - last_activity_;
      const char*    name  = self ? "SRE" : "PDE";
      check_.check(self ? settings_.sr_enable : settings_.pd_enable, "%s with its enable clear",
                   name);
      check_.check(quiet + 2 >= static_cast<int64_t>(need),
                   "%s after %" PRId64 " idle cycles, threshold %u", name, quiet, need);
      if (self)
        check_.check((hold_picked_ | hold_before_) == 0, "SRE with banks %04x held",
                     hold_picked_ | hold_before_);
      // Chosen in cycle_ - 1 and registered at its edge, so a request driven from cycle_ is unseen
      const bool waiting = presenting_ && present_since_ < cycle_;
      check_.check(unissued_ == 0 && !waiting, "%s with %zu requests queued%s", name, unissued_,
                   waiting ? " and one waiting at the input" : "");
      if (self) {
        ++stats_.sre;
      } else {
        ++stats_.pde;
        check_pde_refresh();
      }
      power_entry_   = cycle_;
      exit_reported_ = false;
      return;
    }
    case DRAM_PDX:
    case DRAM_SRX:
      if (pins.cmd == DRAM_PDX) {
        ++stats_.pdx;
      } else {
        ++stats_.srx;
      }
      last_exit_ = cycle_;
      return;
    case DRAM_RD:
    case DRAM_WR:
      break;
    default:
      return;
  }
  const uint64_t served = serve_column(pins);
  expect_row_hit(pins, served);
  if (observer_) observer_->command(pins, served, cycle_);
}

// A row-hit event marks the column command of a lookup hit whose row was
// open when the request was taken. The scheduler reads the bank state of
// the cycle of the handshake, which lags a row command sent from the
// empty-queue path by a cycle, so a row that changed in that cycle, or
// between the handshake and the column command, is left unchecked except
// for the mark.
void ChanBench::expect_row_hit(const DramPins& pins, uint64_t served) {
  last_column_         = ColumnSeen();
  last_column_.waiting = true;
  last_column_.cycle   = cycle_;
  if (served == 0) return;
  const Open&    open = open_.at(served);
  const unsigned bank = pins.bank % DRAM_BANKS;
  const bool     kept = open.row_found && row_changed_[bank] < open.accepted;
  if (!open.request.lookup_hit || !open.row_found) {
    last_column_.rule = RowHit::NEVER;
  } else if (kept) {
    last_column_.rule = RowHit::MUST;
    ++row_hit_expected_;
  }
}

// The event of a queued column command comes with it, and that of a read
// sent from the empty-queue path a cycle after it. Column commands are at
// least two cycles apart, so each event has one candidate.
void ChanBench::check_row_hit() {
  bool right = true;
  if (dut_->o_ev_row_hit) {
    right = last_column_.waiting && !last_column_.matched && cycle_ - last_column_.cycle <= 1;
    if (right) last_column_.matched = true;
  }
  if (last_column_.waiting && cycle_ - last_column_.cycle >= 1) {
    last_column_.waiting = false;
    if (last_column_.rule == RowHit::NEVER && last_column_.matched) right = false;
    if (last_column_.rule == RowHit::MUST && !last_column_.matched) right = false;
  }
  if (right) return;
  if (row_hit_wrong_ == 0) row_hit_wrong_first_ = cycle_;
  ++row_hit_wrong_;
}

// Column command: oldest request queued to this column, which must be of
// the same kind
uint64_t ChanBench::serve_column(const DramPins& pins) {
  const unsigned bank  = pins.bank % DRAM_BANKS;
  const bool     write = pins.cmd == DRAM_WR;
  ++commands_[write ? 2 : 1];
  last_activity_ = cycle_;
  if (open_row_[bank] < 0) {
    check_.check(false, "%s to bank %u with no row open", write ? "WR" : "RD", bank);
    return 0;
  }
  const unsigned row   = static_cast<unsigned>(open_row_[bank]);
  const uint32_t key   = key_of(bank, row, pins.col);
  auto           found = by_key_.find(key);
  if (found == by_key_.end() || found->second.empty()) {
    check_.check(false, "%s to bank %u row %u col %u with no such request queued",
                 write ? "WR" : "RD", bank, row, unsigned(pins.col));
    return 0;
  }
  std::deque<uint64_t>& queue    = found->second;
  auto                  position = queue.begin();
  if (open_.at(*position).request.write != write) {
    const Open& oldest = open_.at(*position);
    check_.check(false,
                 "%s to bank %u row %u col %u overtakes the %s accepted at cycle %" PRId64
                 " to the same column",
                 write ? "WR" : "RD", bank, row, unsigned(pins.col),
                 oldest.request.write ? "write" : "read", oldest.accepted);
    while (position != queue.end() && open_.at(*position).request.write != write) ++position;
    if (position == queue.end()) return 0;
  }
  Open&          open   = open_.at(*position);
  const uint64_t served = open.id;
  queue.erase(position);
  if (queue.empty()) by_key_.erase(found);

  open.issued = cycle_;
  --unissued_;
  last_wanted_[(bank << 16) | row] = cycle_ - 1;
  const uint64_t waited = static_cast<uint64_t>(cycle_ - open.accepted);
  stats_.max_issue      = std::max(stats_.max_issue, waited);
  check_.check(waited <= bound_for(open),
               "%s bank %u row %u col %u issued %" PRIu64
               " cycles after acceptance, bound %" PRIu64,
               write ? "WR" : "RD", bank, row, unsigned(pins.col), waited, bound_for(open));

  if (!write) {
    owed_beats_ += 2;
    return served;
  }
  const int64_t first = cycle_ + settings_.timing.t_wl;
  write_beats_.push_back({first, open.id, 0});
  write_beats_.push_back({first + 1, open.id, 1});
  if (open.request.hz_valid) {
    auto early = early_releases_.find(open.request.wslot);
    if (early != early_releases_.end()) {
      early_releases_.erase(early);
      open.released = true;
      free_wslot(open.request.wslot);
    } else {
      releases_[open.request.wslot] = {open.id, cycle_};
    }
  } else {
    open.released = true;
  }
  return served;
}

void ChanBench::on_write_beat(const DramPins& pins) {
  while (!write_beats_.empty() && write_beats_.front().edge <= cycle_) {
    const WriteBeat beat = write_beats_.front();
    write_beats_.pop_front();
    auto found = open_.find(beat.id);
    if (found == open_.end() || beat.edge != cycle_) continue;
    Open& open     = found->second;
    last_activity_ = cycle_;

    if (!pins.wvalid) {
      check_.check(false, "write beat %u of bank %u col %u missing", beat.beat, open.request.bank,
                   open.request.col);
    } else {
      const uint8_t mask = (open.request.wmask >> (4 * beat.beat)) & 0xf;
      check_.check(pins.wmask == mask, "write beat %u of bank %u col %u mask %x, expected %x",
                   beat.beat, open.request.bank, open.request.col, unsigned(pins.wmask),
                   unsigned(mask));
      for (unsigned word = 0; word < DRAM_WORDS; ++word) {
        if (mask & (1u << word)) continue;
        const unsigned index = 4 * beat.beat + word;
        check_.check(
            pins.wdata[word] == open.expect[index] && pins.wcheck[word] == open.expect_check[index],
            "write beat %u word %u of bank %u col %u: %016" PRIx64 "/%02x, expected %016" PRIx64
            "/%02x",
            beat.beat, word, open.request.bank, open.request.col, pins.wdata[word],
            unsigned(pins.wcheck[word]), open.expect[index], unsigned(open.expect_check[index]));
      }
    }
    open.beats |= static_cast<uint8_t>(1u << beat.beat);
    if (open.beats == 3 && open.released) complete(open);
  }
}

// =============================================================================
// Responses and releases
// =============================================================================

void ChanBench::on_response() {
  const uint32_t rtag = dut_->o_rsp_rtag;
  const unsigned beat = dut_->o_rsp_beat;
  if (dead_rtags_.count(rtag)) {
    check_.check(false, "read beat for rtag %06x, abandoned by reset", rtag);
    return;
  }
  auto found = by_rtag_.find(rtag);
  if (found == by_rtag_.end()) {
    check_.check(false, "read beat with rtag %06x, which no open read has", rtag);
    return;
  }
  Open& open = open_.at(found->second);
  if (!check_.check(open.issued >= 0, "read beat for rtag %06x before its RD", rtag)) return;
  check_.check(cycle_ >= open.issued + static_cast<int64_t>(settings_.timing.t_rl),
               "read beat for rtag %06x %" PRId64 " cycles after its RD", rtag,
               cycle_ - open.issued);
  if (!check_.check(!(open.beats & (1u << beat)), "read beat %u of rtag %06x returned twice", beat,
                    rtag))
    return;
  open.beats |= static_cast<uint8_t>(1u << beat);
  if (owed_beats_ > 0) --owed_beats_;

  for (unsigned word = 0; word < 4; ++word) {
    const unsigned index = 4 * beat + word;
    const uint64_t data  = static_cast<uint64_t>(dut_->o_rsp_data[2 * word]) |
                          (static_cast<uint64_t>(dut_->o_rsp_data[2 * word + 1]) << 32);
    const uint8_t check = static_cast<uint8_t>(dut_->o_rsp_check >> (8 * word));
    check_.check(data == open.expect[index] && check == open.expect_check[index],
                 "read bank %u row %u col %u beat %u word %u: %016" PRIx64
                 "/%02x, expected %016" PRIx64 "/%02x",
                 open.request.bank, open.request.row, open.request.col, beat, word, data,
                 unsigned(check), open.expect[index], unsigned(open.expect_check[index]));
  }
  if (open.beats == 3) complete(open);
}

void ChanBench::on_release(unsigned wslot) {
  if (dead_wslots_.count(wslot)) {
    check_.check(false, "hazard release of slot %u, abandoned by reset", wslot);
    return;
  }
  auto found = releases_.find(wslot);
  if (found != releases_.end()) {
    Open& open = open_.at(found->second.id);
    releases_.erase(found);
    open.released = true;
    free_wslot(wslot);
    if (open.beats == 3) complete(open);
    return;
  }
  auto owner = by_wslot_.find(wslot);
  if (owner == by_wslot_.end()) {
    check_.check(false, "hazard release of slot %u, which no write holds", wslot);
    return;
  }
  const Open& open = open_.at(owner->second);
  if (open.released || open.issued >= 0) {
    check_.check(false, "second hazard release of slot %u", wslot);
    return;
  }
  early_releases_[wslot] = cycle_;
}

// A release may lead its WR by one cycle and trail it by REL_LATE cycles
void ChanBench::sweep_releases() {
  for (auto it = releases_.begin(); it != releases_.end();) {
    if (cycle_ <= it->second.issued + static_cast<int64_t>(REL_LATE)) {
      ++it;
      continue;
    }
    Open& open = open_.at(it->second.id);
    check_.check(false, "no hazard release of slot %u within %u cycles of its WR", it->first,
                 REL_LATE);
    open.released       = true;
    const unsigned slot = it->first;
    it                  = releases_.erase(it);
    free_wslot(slot);
    if (open.beats == 3) complete(open);
  }
  for (auto it = early_releases_.begin(); it != early_releases_.end();) {
    if (cycle_ <= it->second + 1) {
      ++it;
      continue;
    }
    check_.check(false, "hazard release of slot %u before its WR was issued", it->first);
    auto owner = by_wslot_.find(it->first);
    if (owner != by_wslot_.end()) open_.at(owner->second).released = true;
    it = early_releases_.erase(it);
  }
}

void ChanBench::free_wslot(unsigned wslot) {
  wslot_busy_[wslot] = false;
  by_wslot_.erase(wslot);
}

// =============================================================================
// Acceptance and completion
// =============================================================================

void ChanBench::on_accept() {
  presenting_          = false;
  last_activity_       = cycle_;
  last_accept_         = cycle_;
  const ChanRequest& r = present_;
  Open               open;
  open.id              = next_id_++;
  open.request         = r;
  open.rtag            = present_rtag_;
  open.accepted        = cycle_;
  open.bound           = bound_now();
  open.stall_at_accept = stall_total_;
  open.owed_at_accept  = owed_beats_;
  open.row_found       = open_row_[r.bank] == static_cast<int>(r.row);
  ++unissued_;
  ++stats_.accepted;
  stats_.max_queued = std::max<uint64_t>(stats_.max_queued, unissued_);
  if (unissued_ == CHAN_QUEUE + 1)
    check_.check(false, "more than %u requests queued in the channel", CHAN_QUEUE);

  const uint32_t key     = key_of(r.bank, r.row, r.col);
  Sector&        memory  = expected_at(key);
  auto           history = last_was_write_.find(key);
  if (r.write) {
    if (history != last_was_write_.end()) ++(history->second ? stats_.waw_pairs : stats_.war_pairs);
    for (unsigned word = 0; word < SECTOR_WORDS; ++word) {
      open.expect[word]       = r.data[word];
      open.expect_check[word] = r.check[word];
    }
    if (inject_state_ == 2) {
      open.expect[0] ^= inject_double_ ? 3u : 1u;
      inject_state_ = 0;
      ++stats_.injected;
    }
    for (unsigned word = 0; word < SECTOR_WORDS; ++word) {
      if (r.wmask & (1u << word)) continue;
      memory.data[word]  = open.expect[word];
      memory.check[word] = open.expect_check[word];
    }
    if (r.hz_valid) {
      wslot_busy_[r.wslot] = true;
      by_wslot_[r.wslot]   = open.id;
    }
    last_was_write_[key] = true;
  } else {
    if (history != last_was_write_.end() && history->second) ++stats_.raw_pairs;
    std::copy(memory.data, memory.data + SECTOR_WORDS, open.expect);
    std::copy(memory.check, memory.check + SECTOR_WORDS, open.expect_check);
    by_rtag_[open.rtag]  = open.id;
    last_was_write_[key] = false;
  }
  by_key_[key].push_back(open.id);
  open_.emplace(open.id, open);
  if (observer_) observer_->accepted(open.id, r, cycle_);
}

void ChanBench::complete(Open& open) {
  const uint64_t taken = static_cast<uint64_t>(cycle_ - open.accepted);
  const uint64_t tail  = open.request.write ? settings_.timing.t_wl + 2 + REL_LATE
                                            : settings_.timing.t_rl + 2 + RSP_PIPE;
  stats_.max_complete  = std::max(stats_.max_complete, taken);
  check_.check(taken <= bound_for(open) + tail,
               "%s bank %u row %u col %u completed %" PRIu64
               " cycles after acceptance, bound %" PRIu64,
               open.request.write ? "write" : "read", open.request.bank, open.request.row,
               open.request.col, taken, bound_for(open) + tail);
  if (open.request.write) {
    ++stats_.writes_done;
  } else {
    ++stats_.reads_done;
    by_rtag_.erase(open.rtag);
  }
  open_.erase(open.id);
}

// T_CH of the request's arrival or of the registers now, whichever is
// larger, plus one cycle for each refused read beat and for each read beat
// already owed to the slice at acceptance, plus t_init before the DRAM is up
uint64_t ChanBench::bound_for(const Open& open) const {
  uint64_t bound = std::max(open.bound, bound_now()) + (stall_total_ - open.stall_at_accept) +
                   open.owed_at_accept;
  if (dram_rise_ < 0 || open.accepted < dram_rise_ + static_cast<int64_t>(settings_.timing.t_init))
    bound += settings_.timing.t_init + 2;
  return bound;
}

// A request that arrives inside the window of a lowering keeps the P from
// before it (specification 10.2)
uint64_t ChanBench::bound_now() const {
  const unsigned postpone = settings_.postpone();
  if (!lowering_.open) return settings_.channel_bound(postpone);
  return settings_.channel_bound(std::max(postpone, lowering_.old_postpone));
}

ChanBench::Sector& ChanBench::expected_at(uint32_t key) {
  auto found = memory_.find(key);
  if (found != memory_.end()) return found->second;
  Sector&        sector = memory_[key];
  const unsigned col    = key & 31;
  const unsigned bank   = (key >> 5) & 15;
  const unsigned row    = key >> 9;
  for (unsigned beat = 0; beat < 2; ++beat)
    dram_.peek(bank, row, col, beat, &sector.data[4 * beat], &sector.check[4 * beat]);
  return sector;
}

void ChanBench::abandon_all() {
  for (const auto& entry : open_) {
    const Open& open = entry.second;
    if (!open.request.write) dead_rtags_.insert(open.rtag);
    if (open.request.write && open.request.hz_valid && !open.released)
      dead_wslots_.insert(open.request.wslot);
  }
  if (observer_) observer_->abandoned();
  open_.clear();
  by_rtag_.clear();
  by_key_.clear();
  by_wslot_.clear();
  memory_.clear();
  last_was_write_.clear();
  write_beats_.clear();
  releases_.clear();
  early_releases_.clear();
  staged_.clear();
  presenting_   = false;
  unissued_     = 0;
  owed_beats_   = 0;
  rsp_held_     = false;
  inject_state_ = 0;
  open_row_.fill(-1);
  last_wanted_.clear();
  prea_pending_ = -1;
  last_column_ = ColumnSeen();
  wslot_busy_.fill(false);
}

// =============================================================================
// Refresh and power
// =============================================================================

bool ChanBench::dram_tick(int64_t edge) const {
  return dram_rise_ >= 0 && next_tick(edge) == edge;
}

// First DRAM refresh tick at or after an edge
int64_t ChanBench::next_tick(int64_t edge) const {
  const DramTiming& t     = settings_.timing;
  const int64_t     first = dram_rise_ + t.t_init + t.t_refi;
  if (edge <= first) return first;
  return first + (edge - first + t.t_refi - 1) / t.t_refi * t.t_refi;
}

// The channel may take its tick up to TICK_LEAD edges before the DRAM, so
// each tick adds the lowest and highest postpone count that an edge of that
// window could give. The edges of SRE and SRX may count either way.
void ChanBench::count_tick(DramPower power_before, const DramPins& pins) {
  if (dram_rise_ < 0 || !pins.rst_n) return;
  const DramTiming& t = settings_.timing;

  bool owing = false;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) owing = owing || debt_before_[bank] >= 1;
  const bool power_change = pins.cmd == DRAM_SRE || pins.cmd == DRAM_SRX;
  tick_edges_.push_back({cycle_, owing, power_before == DramPower::SELF_REFRESH, power_change});
  while (tick_edges_.front().edge + static_cast<int64_t>(TICK_LEAD) < cycle_)
    tick_edges_.pop_front();

  const int64_t first = dram_rise_ + t.t_init + t.t_refi;
  if (cycle_ < first || (cycle_ - first) % t.t_refi != 0) return;

  bool low  = true;
  bool high = false;
  for (const TickEdge& edge : tick_edges_) {
    const bool counts = edge.owing && !edge.self_refresh;
    low               = low && counts && !edge.power_change;
    high              = high || counts || (edge.owing && edge.power_change);
  }

  // A refresh on the tick edge may be taken ahead of the tick
  if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB) {
    bool left = false;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      left = left || dram_.refresh_debt(bank) - 1 >= 1;
    low = low && left;
  }
  postpone_low_ += low ? 1 : 0;
  postpone_high_ += high ? 1 : 0;
}

// Refresh preconditions in the channel's own count, which may already hold
// the next tick within TICK_LEAD edges of it
void ChanBench::check_refresh_rule(const DramPins& pins) {
  const int lead = next_tick(cycle_) - cycle_ <= static_cast<int64_t>(TICK_LEAD) ? 1 : 0;
  uint32_t  banks = 0;
  if (pins.cmd == DRAM_REFPB) {
    const unsigned bank = pins.bank % DRAM_BANKS;
    if (debt_before_[bank] + lead < 1) banks = 1u << bank;
  } else {
    int most = debt_before_[0];
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
      most = std::max(most, debt_before_[bank]);
      if (debt_before_[bank] + lead < 0) banks |= 1u << bank;
    }
    if (most + lead < 1) banks = 0xffff;
  }
  if (!banks) return;
  if (early_refresh_ == 0) early_refresh_first_ = cycle_;
  ++early_refresh_;
  early_refresh_banks_ |= banks;
}

// A bank held for a fill is refreshed only when its refresh is forced, that
// is when the channel's count, which may already hold the next tick, is above
// P. i_row_hold is read in the cycle of the pick.
void ChanBench::check_held_refresh(unsigned bank) {
  if (!(hold_picked_ >> bank & 1)) return;
  const int lead = next_tick(cycle_) - cycle_ <= static_cast<int64_t>(TICK_LEAD) ? 1 : 0;
  if (debt_before_[bank] + lead > static_cast<int>(settings_.postpone())) return;
  if (held_refresh_ == 0) held_refresh_first_ = cycle_;
  ++held_refresh_;
  held_refresh_banks_ |= 1u << bank;
}

// Debts at or after a tick, which the DRAM applies together with a refresh
// of the same edge. Inside the window of a lowering the ceiling is the old
// P + 1, and the window's own rules are checked at each tick.
void ChanBench::check_refresh() {
  if (!dram_started_ || dram_.in_reset()) return;
  const unsigned ceiling = lowering_.open ? lowering_.old_postpone : settings_.postpone();
  const int      limit   = static_cast<int>(ceiling) + 1;
  if (lowering_.open) follow_lowering();
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    if (dram_.refresh_debt(bank) <= static_cast<int>(settings_.postpone()) + 1)
      lowering_.last_within[bank] = cycle_;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    const int debt     = dram_.refresh_debt(bank);
    debt_before_[bank] = debt;
    debt_lowest_       = std::min(debt_lowest_, debt);
    if (debt > limit && debt_high_seen_[bank] != debt) {
      if (overdue_ == 0) overdue_first_ = cycle_;
      ++overdue_;
      overdue_banks_ |= 1u << bank;
    }
    debt_high_seen_[bank] = debt > limit ? debt : 0;
  }
}

// From the second tick of the window on, a debt that a tick leaves above the
// new P + 1 is no higher than after the tick before. The window ends at the
// first tick that leaves none above, by the fourth tick where t_refi is at
// least 4 x t_rfcpb + 256 and within the repay limit otherwise.
void ChanBench::follow_lowering() {
  LoweredPostpone& window = lowering_;
  const int        limit  = static_cast<int>(settings_.postpone()) + 1;
  if (!window.quick && cycle_ > window.deadline) {
    check_.check(false,
                 "debts above the new P + 1 = %d for %" PRId64
                 " cycles after ref_postpone was lowered at cycle %" PRId64
                 ", over the limit of %" PRIu64 " ticks",
                 limit, cycle_ - window.start, window.start, settings_.repay_ticks());
    window.open = false;
    return;
  }
  if (cycle_ < window.start || !dram_tick(cycle_)) return;

  const unsigned tick  = ++window.ticks;
  int            most  = INT_MIN;
  uint32_t       above = 0;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    const int debt = dram_.refresh_debt(bank);
    most           = std::max(most, debt);
    if (debt <= limit) continue;
    above |= 1u << bank;
    if (tick >= 2 && debt > window.after_tick[bank]) {
      if (rising_ == 0) rising_first_ = cycle_;
      ++rising_;
      rising_banks_ |= 1u << bank;
    }
  }
  if (tick <= window.most_owed.size()) window.most_owed[tick - 1] = most;
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
    window.after_tick[bank] = dram_.refresh_debt(bank);

  if (above == 0) {
    window.open         = false;
    window.closed_at    = cycle_;
    window.closed_ticks = tick;
    return;
  }
  if (window.quick && tick >= 4) {
    check_.check(false,
                 "tick %u after ref_postpone was lowered at cycle %" PRId64
                 " leaves banks %04x above the new P + 1 = %d (t_refi %u, t_rfcpb %u)",
                 tick, window.start, above, limit, settings_.timing.t_refi,
                 settings_.timing.t_rfcpb);
    window.open = false;
  }
}

// Ends the run clear of any lead window and of a late postpone event
void ChanBench::settle_ticks() {
  if (dram_rise_ < 0 || !rst_n_) return;
  const int64_t period = settings_.timing.t_refi;
  for (int64_t i = 0; i < 2 * period; ++i) {
    const int64_t ahead  = next_tick(cycle_) - cycle_;
    const int64_t behind = period - ahead;
    if (ahead > static_cast<int64_t>(TICK_LEAD) + 1 && (cycle_ < next_tick(0) || behind > 8))
      return;
    step();
  }
}

void ChanBench::check_power() {
  if (!dram_started_ || dram_.in_reset()) return;
  const DramTiming& t     = settings_.timing;
  const DramPower   power = dram_.power();

  // Exit soon after a wake
  if (power != DramPower::UP && last_wake_ + 2 >= power_entry_ && !exit_reported_) {
    const int64_t latest = std::max<int64_t>(last_wake_ + WAKE_EXIT, power_entry_ + t.t_cke + 2);
    if (cycle_ > latest) {
      exit_reported_ = true;
      check_.check(false, "%s not left %" PRId64 " cycles after i_wake",
                   power == DramPower::POWER_DOWN ? "power-down" : "self-refresh",
                   cycle_ - last_wake_);
    }
  }

  // Entry after the idle thresholds
  const bool busy = !open_.empty() || !staged_.empty() || presenting_;
  if (busy || last_activity_ > idle_mark_) {
    idle_mark_     = busy ? cycle_ : last_activity_;
    idle_reported_ = false;
  }
  if (idle_reported_) return;
  const int64_t quiet_since = std::max({last_activity_, last_refresh_ + int64_t(t.t_rfcab),
                                        last_exit_ + int64_t(std::max(t.t_xs, t.t_xp))});
  const int64_t slack =
      settings_.row_idle + 2 * t.t_rp + t.t_rfcpb + t.t_xp + t.t_cke + t.t_ras + t.t_wr + 64;
  const int64_t quiet = cycle_ - quiet_since;
  if (settings_.pd_enable && power == DramPower::UP && !busy &&
      quiet > static_cast<int64_t>(settings_.pd_idle) + slack) {
    idle_reported_ = true;
    check_.check(false, "no power-down after %" PRId64 " idle cycles, pd_idle %u", quiet,
                 settings_.pd_idle);
  }
  // A held bank keeps the channel out of self-refresh
  const int64_t quiet_unheld = std::min(quiet, cycle_ - last_held_);
  if (settings_.sr_enable && power != DramPower::SELF_REFRESH && !busy &&
      quiet_unheld > static_cast<int64_t>(settings_.sr_idle) + slack) {
    idle_reported_ = true;
    check_.check(false, "no self-refresh after %" PRId64 " idle cycles, sr_idle %u", quiet,
                 settings_.sr_idle);
  }
}

// =============================================================================
// End of test
// =============================================================================

void ChanBench::finish() {
  // Let the last events and refreshes settle
  unsigned quiet = 0;
  for (unsigned i = 0; i < 400 && quiet < 4; ++i) {
    quiet = dut_->o_dram_cmd == DRAM_NOP ? quiet + 1 : 0;
    step();
  }
  for (unsigned i = 0; i < 4; ++i) step();
  for (unsigned i = 0; i < settings_.timing.t_rp + 64 && prea_pending_ >= 0; ++i) step();
  settle_ticks();

  // Requests never finished
  size_t listed = 0;
  for (const auto& entry : open_) {
    const Open& open = entry.second;
    if (listed++ < 10)
      check_.check(false,
                   "%s bank %u row %u col %u accepted at %" PRId64
                   " never completed (issued %" PRId64 ", beats %x, released %d)",
                   open.request.write ? "write" : "read", open.request.bank, open.request.row,
                   open.request.col, open.accepted, open.issued, open.beats, open.released);
  }
  check_.check(open_.empty(), "%zu requests open at the end", open_.size());
  check_.check(staged_.empty() && !presenting_, "%zu requests never accepted",
               staged_.size() + (presenting_ ? 1 : 0));

  // Assertions of the design and of the wrapper
  check_.check(context_->errorCount() == 0, "%d assertion failures in the design",
               context_->errorCount());

  // DRAM rules
  for (const DramViolation& violation : dram_.violations())
    check_.check(false, "DRAM rule %s at cycle %" PRIu64 ": %s", violation.rule.c_str(),
                 violation.cycle, violation.detail.c_str());
  check_.check(dram_.violation_count() == 0, "%" PRIu64 " DRAM rule violations",
               dram_.violation_count());

  // Counter events against the commands seen
  static const char* const names[] = {"act", "rd", "wr", "refab", "refpb"};
  for (unsigned i = 0; i < 5; ++i)
    check_.check(events_[i] == commands_[i], "event %s counted %" PRIu64 ", commands %" PRIu64,
                 names[i], events_[i], commands_[i]);
  check_.check(events_[7] + 1 >= pd_cycles_ && events_[7] <= pd_cycles_ + 1,
               "event pd counted %" PRIu64 ", power-down cycles %" PRIu64, events_[7], pd_cycles_);
  check_.check(events_[8] + 1 >= sr_cycles_ && events_[8] <= sr_cycles_ + 1,
               "event sr counted %" PRIu64 ", self-refresh cycles %" PRIu64, events_[8],
               sr_cycles_);
  check_.check(early_refresh_ == 0,
               "refresh with no debt owed in the channel's count %" PRIu64
               " times, first at cycle %" PRId64 ", banks %04x",
               early_refresh_, early_refresh_first_, early_refresh_banks_);
  check_.check(held_refresh_ == 0,
               "REFPB of a held bank that was not forced %" PRIu64 " times, first at cycle %" PRId64
               ", banks %04x",
               held_refresh_, held_refresh_first_, held_refresh_banks_);
  check_.check(row_hit_wrong_ == 0,
               "row-hit event against the lookup-hit mark and the row found %" PRIu64
               " times, first at cycle %" PRId64,
               row_hit_wrong_, row_hit_wrong_first_);
  check_.check(prea_pending_ < 0, "PREA at cycle %" PRId64 " with no command after it",
               prea_pending_);
  check_.check(close_wrong_ == 0,
               "row closed with none of the reasons of the specification %" PRIu64
               " times, first at cycle %" PRId64,
               close_wrong_, close_wrong_first_);
  check_.check(overdue_ == 0,
               "refresh debt above P + 1 (the old P + 1 after a lowering) %" PRIu64
               " times, first at cycle %" PRId64 ", banks %04x",
               overdue_, overdue_first_, overdue_banks_);
  check_.check(unpaid_ == 0,
               "ACT, RD or WR to a bank above the new P + 1, in the window of a lowering, %" PRIu64
               " times, first at cycle %" PRId64 ", banks %04x",
               unpaid_, unpaid_first_, unpaid_banks_);
  check_.check(rising_ == 0,
               "debt above the new P + 1 risen since the tick before, in the window of a "
               "lowering, %" PRIu64 " times, first at cycle %" PRId64 ", banks %04x",
               rising_, rising_first_, rising_banks_);
  finish_power_down();
  check_.check(events_[5] >= postpone_low_ && events_[5] <= postpone_high_,
               "event postpone counted %" PRIu64 ", ticks with a bank owing %" PRIu64
               " to %" PRIu64,
               events_[5], postpone_low_, postpone_high_);
}

void ChanBench::print_summary(const char* label) const {
  const DramStats& dram = dram_.stats();
  std::printf("%s: %" PRIu64 " requests (%" PRIu64 " reads, %" PRIu64
              " writes), same column %" PRIu64 " RAW %" PRIu64 " WAR %" PRIu64 " WAW\n",
              label, stats_.accepted, stats_.reads_done, stats_.writes_done, stats_.raw_pairs,
              stats_.war_pairs, stats_.waw_pairs);
  std::printf("%s: issue latency max %" PRIu64 ", completion max %" PRIu64 ", bound T_CH %" PRIu64
              ", refused read beats %" PRIu64 ", queue depth max %" PRIu64 "\n",
              label, stats_.max_issue, stats_.max_complete, channel_bound_, stall_total_,
              stats_.max_queued);
  std::printf("%s: ACT %" PRIu64 " RD %" PRIu64 " WR %" PRIu64 " REFAB %" PRIu64 " REFPB %" PRIu64
              " PDE %" PRIu64 " SRE %" PRIu64 ", idle-up events %" PRIu64
              ", row-hit events %" PRIu64 " (%" PRIu64 " required)\n",
              label, dram.activates, dram.reads, dram.writes, dram.refreshes_all_bank,
              dram.refreshes_per_bank, stats_.pde, stats_.sre, events_[6], events_[9],
              row_hit_expected_);
  std::printf("%s: postpone events %" PRIu64 " for %" PRIu64 " to %" PRIu64
              " owing ticks, lowest debt %d\n",
              label, events_[5], postpone_low_, postpone_high_, debt_lowest_);
  std::printf("%s: row closes %" PRIu64 " idle, %" PRIu64 " conflict, %" PRIu64
              " forced refresh, %" PRIu64 " PREA; without a reason %" PRIu64 " (%" PRIu64
              " arriving, %" PRIu64 " wanted, %" PRIu64 " early, %" PRIu64 " held, %" PRIu64
              " after i_wake, %" PRIu64 " no row, %" PRIu64 " PREA)\n",
              label, closes_[CLOSE_IDLE], closes_[CLOSE_CONFLICT], closes_[CLOSE_FORCED],
              closes_[CLOSE_PREA], close_wrong_, close_faults_[FAULT_ARRIVING],
              close_faults_[FAULT_WANTED], close_faults_[FAULT_EARLY], close_faults_[FAULT_HELD],
              close_faults_[FAULT_WAKE], close_faults_[FAULT_NO_ROW], close_faults_[FAULT_PREA]);
  if (lowering_.windows > 0)
    std::printf("%s: ref_postpone lowered %" PRIu64 " times, last window %s at tick %u (cycle "
                "%" PRId64 ")\n",
                label, lowering_.windows, lowering_.open ? "still open" : "closed",
                lowering_.closed_ticks, lowering_.closed_at);
  print_power_down(label);
  std::printf("%s: failed checks in this bench: %" PRIu64 "\n", label,
              check_.failed() - failed_at_start_);
}

}  // namespace bdz
