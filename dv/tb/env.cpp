// =============================================================================
// env.cpp : top-level testbench environment around bdz_top
// =============================================================================

#include "tb/env.h"

#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <set>

#include "tb/bits.h"

namespace bdz {

Options parse_options(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const char* text = argv[index];
    auto value = [&](const char* name) -> const char* {
      const size_t length = std::strlen(name);
      return std::strncmp(text, name, length) == 0 ? text + length : nullptr;
    };
    if (const char* v = value("+test=")) options.test = v;
    if (const char* v = value("+seed=")) options.seed = std::strtoull(v, nullptr, 0);
    if (const char* v = value("+txns=")) options.txns = std::strtoul(v, nullptr, 0);
    if (const char* v = value("+watchdog=")) options.watchdog = std::strtoll(v, nullptr, 0);
    if (const char* v = value("+limit=")) options.limit = std::strtoll(v, nullptr, 0);
    if (std::strcmp(text, "+verbose") == 0) options.verbose = true;
    if (std::strcmp(text, "+trace_dram") == 0) options.trace_dram = true;
    if (std::strcmp(text, "+netlist") == 0) options.netlist = true;
    if (std::strcmp(text, "+stop_on_fail") == 0) options.stop_on_fail = true;
  }
  return options;
}

// =============================================================================
// Construction
// =============================================================================

Env::Env(const Options& options, VerilatedContext* context)
    : options_(options),
      context_(context),
      dut_(new Vbdz_top(context)),
      checker_(&cycle_),
      random_(options.seed * 0x9E3779B97F4A7C15ull + 1),
      ref_([this](uint64_t sector) { return image_.read(sector); }),
      apb_(checker_),
      chan_probe_(checker_, cycle_),
      hit_bound_(checker_, cycle_, ref_) {
  for (unsigned port = 0; port < HOST_PORTS; ++port) {
    hosts_[port] = std::make_unique<HostPort>(port, checker_, cycle_, random_());
    hosts_[port]->on_address  = [this](AxiTxn& txn) { address_done(txn); };
    hosts_[port]->on_complete = [this](AxiTxn& txn) { txn_done(txn); };
  }
  for (unsigned port = 0; port < FAR_PORTS; ++port) {
    fars_[port] = std::make_unique<FarMemory>(port, image_, checker_, cycle_, random_());
    fars_[port]->on_write = [this, port](uint64_t sector, const Sector& data, uint64_t mask,
                                         uint8_t poison) {
      far_written(port, sector, data, mask, poison);
    };
    fars_[port]->on_read_accept = [this, port](uint64_t sector) {
      std::string why;
      const bool good = ref_.far_read_issued(sector, cycle_, &why);
      if (residency_skipped_)
        ++skipped_.far_reads;
      else
        checker_.check(good, "far %u: %s", port, why.c_str());
    };
    fars_[port]->on_read_done = [this](uint64_t sector, int64_t ar_cycle, bool okay) {
      ref_.far_read_done(sector, okay, ar_cycle, cycle_);
    };
  }
  TagProbe::active = &probe_;
  LineProbe::active = &line_probe_;
  ChannelProbe::active = &chan_probe_;
  chan_probe_.bound = [this] {
    refresh_bounds();
    return bound_.t_ch;
  };
  hit_bound_.terms = [this] {
    refresh_bounds();
    return HitTerms{bound_.t_hit, bound_.t_ch};
  };
  dut_->i_clk   = 0;
  dut_->i_rst_n = 0;
}

Env::~Env() {
  if (TagProbe::active == &probe_) TagProbe::active = nullptr;
  if (LineProbe::active == &line_probe_) LineProbe::active = nullptr;
  if (ChannelProbe::active == &chan_probe_) ChannelProbe::active = nullptr;
  dut_->final();
  delete dut_;
}

// =============================================================================
// Pins
// =============================================================================

void Env::drive_inputs() {
  dut_->i_rst_n = !in_reset_;

  for (unsigned p = 0; p < HOST_PORTS; ++p) {
    const HostDrive& d = hosts_[p]->drive();
    set_bits(dut_->i_host_awvalid, p, 1, d.awvalid);
    set_bits(dut_->i_host_awid, 8 * p, 8, d.awid);
    set_bits(dut_->i_host_awaddr, 44 * p, 44, d.awaddr);
    set_bits(dut_->i_host_awlen, 8 * p, 8, d.awlen);
    set_bits(dut_->i_host_awsize, 3 * p, 3, d.awsize);
    set_bits(dut_->i_host_awburst, 2 * p, 2, d.awburst);
    set_bits(dut_->i_host_awlock, p, 1, d.awlock);
    set_bits(dut_->i_host_awcache, 4 * p, 4, d.awcache);
    set_bits(dut_->i_host_awuser, 4 * p, 4, d.awuser);
    set_bits(dut_->i_host_wvalid, p, 1, d.wvalid);
    set_beat(dut_->i_host_wdata, 256 * p, d.wdata.data());
    set_bits(dut_->i_host_wstrb, 32 * p, 32, d.wstrb);
    set_bits(dut_->i_host_wlast, p, 1, d.wlast);
    set_bits(dut_->i_host_bready, p, 1, d.bready);
    set_bits(dut_->i_host_arvalid, p, 1, d.arvalid);
    set_bits(dut_->i_host_arid, 8 * p, 8, d.arid);
    set_bits(dut_->i_host_araddr, 44 * p, 44, d.araddr);
    set_bits(dut_->i_host_arlen, 8 * p, 8, d.arlen);
    set_bits(dut_->i_host_arsize, 3 * p, 3, d.arsize);
    set_bits(dut_->i_host_arburst, 2 * p, 2, d.arburst);
    set_bits(dut_->i_host_arlock, p, 1, d.arlock);
    set_bits(dut_->i_host_arcache, 4 * p, 4, d.arcache);
    set_bits(dut_->i_host_aruser, 4 * p, 4, d.aruser);
    set_bits(dut_->i_host_rready, p, 1, d.rready);
  }

  for (unsigned m = 0; m < FAR_PORTS; ++m) {
    const FarDrive& d = fars_[m]->drive();
    set_bits(dut_->i_far_awready, m, 1, d.awready);
    set_bits(dut_->i_far_wready, m, 1, d.wready);
    set_bits(dut_->i_far_bvalid, m, 1, d.bvalid);
    set_bits(dut_->i_far_bid, 6 * m, 6, d.bid);
    set_bits(dut_->i_far_bresp, 2 * m, 2, d.bresp);
    set_bits(dut_->i_far_arready, m, 1, d.arready);
    set_bits(dut_->i_far_rvalid, m, 1, d.rvalid);
    set_bits(dut_->i_far_rid, 6 * m, 6, d.rid);
    set_beat(dut_->i_far_rdata, 256 * m, d.rdata.data());
    set_bits(dut_->i_far_rresp, 2 * m, 2, d.rresp);
    set_bits(dut_->i_far_rlast, m, 1, d.rlast);
    set_bits(dut_->i_far_ruser, m, 1, d.ruser);
  }

  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramRead& d = dram_reads_[c];
    set_bits(dut_->i_dram_rvalid, c, 1, d.rvalid);
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      set_bits(dut_->i_dram_rdata, 256 * c + 64 * word, 64, d.rdata[word]);
      set_bits(dut_->i_dram_rcheck, 32 * c + 8 * word, 8, d.rcheck[word]);
    }
  }

  const ApbDrive& a  = apb_.drive();
  dut_->i_apb_psel    = a.psel;
  dut_->i_apb_penable = a.penable;
  dut_->i_apb_pwrite  = a.pwrite;
  dut_->i_apb_paddr   = a.paddr;
  dut_->i_apb_pwdata  = a.pwdata;
  dut_->i_apb_pstrb   = a.pstrb;
}

void Env::sense_outputs() {
  for (unsigned p = 0; p < HOST_PORTS; ++p) {
    HostSense& s = host_sense_[p];
    s.awready = get_bits(dut_->o_host_awready, p, 1);
    s.wready  = get_bits(dut_->o_host_wready, p, 1);
    s.bvalid  = get_bits(dut_->o_host_bvalid, p, 1);
    s.bid     = get_bits(dut_->o_host_bid, 8 * p, 8);
    s.bresp   = get_bits(dut_->o_host_bresp, 2 * p, 2);
    s.arready = get_bits(dut_->o_host_arready, p, 1);
    s.rvalid  = get_bits(dut_->o_host_rvalid, p, 1);
    s.rid     = get_bits(dut_->o_host_rid, 8 * p, 8);
    get_beat(dut_->o_host_rdata, 256 * p, s.rdata.data());
    s.rresp = get_bits(dut_->o_host_rresp, 2 * p, 2);
    s.rlast = get_bits(dut_->o_host_rlast, p, 1);
  }

  for (unsigned m = 0; m < FAR_PORTS; ++m) {
    FarSense& s = far_sense_[m];
    s.awvalid = get_bits(dut_->o_far_awvalid, m, 1);
    s.awid    = get_bits(dut_->o_far_awid, 6 * m, 6);
    s.awaddr  = get_bits(dut_->o_far_awaddr, 44 * m, 44);
    s.awlen   = get_bits(dut_->o_far_awlen, 8 * m, 8);
    s.awsize  = get_bits(dut_->o_far_awsize, 3 * m, 3);
    s.awburst = get_bits(dut_->o_far_awburst, 2 * m, 2);
    s.wvalid  = get_bits(dut_->o_far_wvalid, m, 1);
    get_beat(dut_->o_far_wdata, 256 * m, s.wdata.data());
    s.wstrb   = get_bits(dut_->o_far_wstrb, 32 * m, 32);
    s.wlast   = get_bits(dut_->o_far_wlast, m, 1);
    s.wuser   = get_bits(dut_->o_far_wuser, m, 1);
    s.bready  = get_bits(dut_->o_far_bready, m, 1);
    s.arvalid = get_bits(dut_->o_far_arvalid, m, 1);
    s.arid    = get_bits(dut_->o_far_arid, 6 * m, 6);
    s.araddr  = get_bits(dut_->o_far_araddr, 44 * m, 44);
    s.arlen   = get_bits(dut_->o_far_arlen, 8 * m, 8);
    s.arsize  = get_bits(dut_->o_far_arsize, 3 * m, 3);
    s.arburst = get_bits(dut_->o_far_arburst, 2 * m, 2);
    s.rready  = get_bits(dut_->o_far_rready, m, 1);
  }

  const unsigned row_field = probe_.row_port_bits() / CHANNELS;
  for (unsigned c = 0; c < CHANNELS; ++c) {
    DramPins& s = dram_pins_[c];
    s.rst_n  = get_bits(dut_->o_dram_rst_n, c, 1);
    s.cmd    = get_bits(dut_->o_dram_cmd, 4 * c, 4);
    s.bank   = get_bits(dut_->o_dram_bank, 4 * c, 4);
    s.row    = get_bits(dut_->o_dram_row, row_field * c, row_field);
    s.col    = get_bits(dut_->o_dram_col, 5 * c, 5);
    s.wvalid = get_bits(dut_->o_dram_wvalid, c, 1);
    s.wmask  = get_bits(dut_->o_dram_wmask, 4 * c, 4);
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      s.wdata[word]  = get_bits(dut_->o_dram_wdata, 256 * c + 64 * word, 64);
      s.wcheck[word] = get_bits(dut_->o_dram_wcheck, 32 * c + 8 * word, 8);
    }
  }

  apb_sense_.pready  = dut_->o_apb_pready;
  apb_sense_.prdata  = dut_->o_apb_prdata;
  apb_sense_.pslverr = dut_->o_apb_pslverr;
}

// =============================================================================
// Clock and reset
// =============================================================================

void Env::step(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) {
    drive_inputs();
    dut_->i_clk = 0;
    dut_->eval();
    sense_outputs();

    if (in_reset_) {
      if (reset_cycles_ >= 1) check_reset_outputs();
      if (powered_)
        for (unsigned c = 0; c < CHANNELS; ++c) dram_reads_[c] = drams_[c].edge(dram_pins_[c]);
      ++reset_cycles_;
      powered_ = true;
    } else {
      for (unsigned p = 0; p < HOST_PORTS; ++p) {
        const HostSense& s = host_sense_[p];
        if (first_ready_cycle_ < 0 && (s.awready || s.wready || s.arready))
          first_ready_cycle_ = cycle_;
        const HostDrive& d = hosts_[p]->drive();
        if (s.rvalid && d.rready) ++read_beats_[p];
        if ((s.rvalid && d.rready) || (s.bvalid && d.bready)) last_progress_ = cycle_;
        if (!d.rready) ++stall_cycles_[p];
        if (!d.bready) ++stall_cycles_[p];
      }
      for (unsigned m = 0; m < FAR_PORTS; ++m) {
        const FarDrive& d = fars_[m]->drive();
        if (!d.arready || !d.awready || !d.wready) ++far_stall_cycles_;
      }
      check_running_outputs();
      for (unsigned p = 0; p < HOST_PORTS; ++p) hosts_[p]->edge(host_sense_[p]);
      if (on_far_pins)
        for (unsigned m = 0; m < FAR_PORTS; ++m) on_far_pins(m, far_sense_[m], fars_[m]->drive());
      for (unsigned m = 0; m < FAR_PORTS; ++m) fars_[m]->edge(far_sense_[m]);
      for (unsigned c = 0; c < CHANNELS; ++c) {
        const DramPins& pins = dram_pins_[c];
        if (pins.cmd == DRAM_REFAB || pins.cmd == DRAM_REFPB || pins.cmd == DRAM_SRX)
          last_refresh_[c] = cycle_;
        if (options_.trace_dram && pins.cmd != DRAM_NOP)
          std::printf("[%8lld] channel %u cmd %u bank %u row 0x%03x col %u\n",
                      static_cast<long long>(cycle_), c, pins.cmd, pins.bank, pins.row, pins.col);
        check_write_code(c, pins);
        dram_reads_[c] = drams_[c].edge(pins);
      }
      std::array<bool, FAR_PORTS> far_busy{};
      for (unsigned m = 0; m < FAR_PORTS; ++m)
        far_busy[m] = far_sense_[m].arvalid || far_sense_[m].awvalid || far_sense_[m].wvalid ||
                      !fars_[m]->idle();
      hit_bound_.sample(far_busy, apb_.drive(), apb_sense_);
      apb_.edge(apb_sense_);
    }

    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
    context_->time(cycle_);
    if (in_reset_) {
      probe_.take();
      probe_.take_effects();
    } else {
      take_tag_writes();
    }

    follow_lowering();
    check_drams();
    if (!in_reset_ && cycle_ % 256 == 0) check_watchdog();
    if (on_cycle) on_cycle();
    if (cycle_ > options_.limit) {
      checker_.check(false, "run limit of %lld cycles reached",
                     static_cast<long long>(options_.limit));
      std::printf("%s: %llu passed, %llu failed\n", options_.test.c_str(),
                  static_cast<unsigned long long>(checker_.passed()),
                  static_cast<unsigned long long>(checker_.failed()));
      std::exit(1);
    }

    // Mutant runs need only the first failure, so they may end the run there
    if (options_.stop_on_fail && checker_.failed() > 0) {
      std::printf("%s: stopped at the first failed check, %llu passed, %llu failed\n",
                  options_.test.c_str(), static_cast<unsigned long long>(checker_.passed()),
                  static_cast<unsigned long long>(checker_.failed()));
      std::exit(1);
    }
  }
}

namespace {

// Check bits of a 64-bit near word, with the SECDED code of section 7.1
uint8_t near_check_bits(uint64_t word) {
  static const std::vector<uint8_t> columns = [] {
    std::vector<uint8_t> list;
    for (unsigned weight = 3; weight <= 8; weight += 2)
      for (unsigned value = 0; value < 256; ++value)
        if (unsigned(__builtin_popcount(value)) == weight) list.push_back(uint8_t(value));
    return list;
  }();
  uint8_t check = 0;
  for (unsigned bit = 0; bit < 64; ++bit)
    if ((word >> bit) & 1) check ^= columns[bit];
  return check;
}

// Data flip of an injection and poison of a written word, from its syndrome.
// Bit 0 has the column 0x07 and bits 0 and 1 together 0x0C (section 7.1).
bool split_syndrome(uint8_t syndrome, unsigned* flip, bool* poisoned) {
  static const struct {
    uint8_t  syndrome;
    unsigned flip;
    bool     poisoned;
  } CASES[] = {{0x00, 0, false}, {0x07, 1, false}, {0x0C, 3, false},
               {0x03, 0, true},  {0x04, 1, true},  {0x0F, 3, true}};
  for (const auto& entry : CASES) {
    if (entry.syndrome != syndrome) continue;
    *flip     = entry.flip;
    *poisoned = entry.poisoned;
    return true;
  }
  return false;
}

}  // namespace

// A stored word that reads back uncorrectable: its syndrome is neither zero
// nor the column of one data or check bit
bool near_word_uncorrectable(uint64_t word, uint8_t check) {
  const uint8_t syndrome = check ^ near_check_bits(word);
  if (syndrome == 0 || __builtin_popcount(syndrome) == 1) return false;
  for (unsigned bit = 0; bit < 64; ++bit)
    if (syndrome == near_check_bits(1ull << bit)) return false;
  return true;
}

// WR commands of a channel in issue order, each with the near injection that
// it must take, or may take in the cycle after PREADY. Section 13.8 gives no
// such cycle for ERR_INJ_NEAR, so the tag injection's rule is used.
void Env::take_dram_command(unsigned channel, const DramPins& pins) {
  if (pins.cmd != DRAM_WR) return;
  DramWrite write;
  write.bank = pins.bank;
  write.row  = drams_[channel].open_row(pins.bank);
  write.col  = pins.col;
  auto mine = [channel](const NearSetting& setting) {
    return setting.pending && setting.channel == channel && !setting.pending->taken
               ? setting.pending
               : nullptr;
  };
  if (cycle_ == near_changed_) {
    write.may[0] = mine(near_now_);
    write.may[1] = mine(near_before_);
  } else {
    write.must = mine(near_now_);
    if (write.must) near_now_.pending = nullptr;
  }
  dram_writes_[channel].push_back(write);
}

// Every written word carries the code of section 7.1 over its data. The
// poison pattern is allowed only where E5 makes it: the word read back
// uncorrectable and the model holds it poisoned. The data flip of a near
// injection is allowed only on the first word of the WR that the armed
// injection falls on, and there it is required. Only failures are counted.
void Env::check_write_code(unsigned channel, const DramPins& pins) {
  take_dram_command(channel, pins);
  if (!pins.wvalid) return;
  std::deque<DramWrite>& queue = dram_writes_[channel];
  DramWrite* write = queue.empty() ? nullptr : &queue.front();
  if (!write)
    checker_.check(false, "channel %u: write data beat with no WR command before it", channel);

  // first word written by the WR
  int first = -1;
  if (write && !write->resolved && (pins.wmask & 0xF) != 0xF) {
    first           = __builtin_ctz(~unsigned(pins.wmask) & 0xF);
    write->resolved = true;
  }

  for (unsigned word = 0; word < DRAM_WORDS; ++word) {
    if ((pins.wmask >> word) & 1) continue;
    const uint8_t stored   = uint8_t(pins.wcheck[word]);
    const uint8_t syndrome = stored ^ near_check_bits(pins.wdata[word]);
    unsigned flip = 0;
    bool poisoned = false;
    if (!split_syndrome(syndrome, &flip, &poisoned)) {
      checker_.check(false, "channel %u: word %u written with check bits 0x%02x, not the code "
                     "0x%02x of its data (section 7.1)", channel, word, stored,
                     near_check_bits(pins.wdata[word]));
      continue;
    }

    // poison
    if (poisoned) {
      ++poison_words_;
      const bool allowed = write && poison_allowed(channel, write->bank, write->row, write->col,
                                                   write->beat, word);
      if (!allowed)
        checker_.check(false, "channel %u bank %u row 0x%03x col %u beat %u: word %u written "
                       "poisoned, and it neither read back uncorrectable nor is poisoned in the "
                       "model (E5)", channel, write ? write->bank : 0, write ? write->row : 0,
                       write ? write->col : 0, write ? write->beat : 0, word);
    }

    // near injection
    unsigned expected = 0;
    bool     good     = flip == 0;
    if (int(word) == first && write->must && !write->must->taken) {
      expected            = write->must->flip;
      write->must->taken  = true;
      good                = flip == expected;
    } else if (int(word) == first && flip) {
      for (const auto& candidate : write->may) {
        if (!candidate || candidate->taken || candidate->flip != flip) continue;
        candidate->taken = true;
        good             = true;
        break;
      }
    }
    near_taken_ += good && flip;
    if (!good)
      checker_.check(false, "channel %u bank %u row 0x%03x col %u beat %u: word %u written with "
                     "data flip 0x%x, expected 0x%x, as the armed near injection gives it "
                     "(section 13.8)", channel, write ? write->bank : 0, write ? write->row : 0,
                     write ? write->col : 0, write ? write->beat : 0, word, flip, expected);
  }

  if (write && ++write->beat == DRAM_BEATS) queue.pop_front();
}

// While i_rst_n is low every READY and VALID output, PREADY and the DRAM
// reset are low, and every channel drives NOP.
void Env::check_reset_outputs() {
  bool quiet = !apb_sense_.pready && !dut_->o_irq;
  for (const HostSense& s : host_sense_)
    quiet = quiet && !s.awready && !s.wready && !s.arready && !s.bvalid && !s.rvalid;
  for (const FarSense& s : far_sense_)
    quiet = quiet && !s.awvalid && !s.wvalid && !s.arvalid && !s.bready && !s.rready;
  checker_.check(quiet, "an AXI READY or VALID output, PREADY or o_irq is high during reset");
  bool dram_held = true;
  for (const DramPins& s : dram_pins_)
    dram_held = dram_held && !s.rst_n && s.cmd == DRAM_NOP && !s.wvalid;
  checker_.check(dram_held, "a channel drives o_dram_rst_n high or a command during reset");
}

// From cycle 1 after reset both far managers take every response at once, and
// the DRAM reset is high. Cycle 0 still shows the reset values of section 9.1.
// Only failures are counted here.
void Env::check_running_outputs() {
  if (cycle_ == release_cycle_) return;
  for (unsigned m = 0; m < FAR_PORTS; ++m)
    if (!far_sense_[m].rready || !far_sense_[m].bready)
      checker_.check(false, "far %u: RREADY or BREADY low outside reset", m);
  if (cycle_ == release_cycle_ + 1) {
    bool raised = true;
    for (const DramPins& s : dram_pins_) raised = raised && s.rst_n;
    checker_.check(raised, "o_dram_rst_n not high in the first cycle after reset");
  }
}

void Env::reset(unsigned cycles) {
  in_reset_     = true;
  reset_cycles_ = 0;
  for (auto& host : hosts_) host->reset();
  for (auto& far : fars_) far->reset();
  apb_.reset();
  ref_.reset();
  locks_.clear();
  dram_reads_ = {};
  step(cycles);
  check_effects_probe();
  probe_.forget();
  line_probe_.forget();
  ram_sets_.clear();
  chan_probe_.forget(cycle_);
  hit_bound_.forget();
  slots_.clear();
  inject_pending_ = {};
  inject_from_    = 0;
  inject_double_  = false;
  for (auto& queue : dram_writes_) queue.clear();
  near_now_       = NearSetting();
  near_before_    = NearSetting();
  near_changed_   = -1;
  near_double_    = false;
  way_masks_      = {0xFFFFFFFFu, 0xFFFFFFFFu};
  alloc_ways_     = 4;
  ways_changed_   = cycle_;
  timing_regs_    = DramTiming();
  age_cap_        = 256;
  ref_postpone_   = 8;
  lowering_open_  = false;
  bounds_stale_   = true;
  bound_state_.clear();
  aw_count_.clear();
  in_reset_          = false;
  release_cycle_     = cycle_;
  first_ready_cycle_ = -1;
  last_progress_     = cycle_;
}

bool Env::run_until(const std::function<bool()>& done, int64_t limit, const char* what) {
  const int64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      checker_.check(false, "timed out after %lld cycles waiting for %s",
                     static_cast<long long>(limit), what);
      return false;
    }
    step();
  }
  return true;
}

// Identity, build size and the end of the cache initialization
bool Env::wait_ready() {
  const uint32_t id = apb_read(reg::ID);
  checker_.check(id == reg::ID_VALUE, "ID reads 0x%08x, expected 0x%08x", id, reg::ID_VALUE);
  const uint32_t config = apb_read(reg::CONFIG);
  set_w_       = config & 31;
  set_w_known_ = set_w_ >= 5 && set_w_ <= 18;
  checker_.check(set_w_known_, "CONFIG.set_w reads %u", set_w_);
  if (!set_w_known_) set_w_ = 5;

  // A build with tags in SRAM reads zero in both tag cache fields
  const unsigned line_field = (config >> reg::CONFIG_LINE_W) & 31;
  dram_tags_                = (config >> reg::CONFIG_DRAM_TAGS) & 1;
  line_w_                   = dram_tags_ ? line_field : set_w_;
  if (dram_tags_) {
    const bool legal = set_w_ >= 12 && line_w_ >= 8 && line_w_ <= 14 && line_w_ < set_w_;
    checker_.check(legal, "CONFIG reads set_w %u, line_w %u with tags in DRAM", set_w_, line_w_);
    if (!legal) line_w_ = set_w_;
  } else {
    checker_.check(line_field == 0, "CONFIG.line_w reads %u with tags in SRAM, expected 0",
                   line_field);
  }

  // DRAM rows in use, on the low S - 3 bits of each channel's row field
  const unsigned row_port = probe_.row_port_bits();
  checker_.check(row_port % CHANNELS == 0 && row_port / CHANNELS >= set_w_ - 3 &&
                     row_port / CHANNELS <= DRAM_ROW_W,
                 "o_dram_row reported %u bits wide, expected %u channels of %u to %u bits",
                 row_port, CHANNELS, set_w_ - 3, DRAM_ROW_W);
  for (DramChannel& dram : drams_) dram.set_rows(num_sets() / 8);

  // initialization is done by cycle NUM_SETS + 16 after reset, or by T_TI
  // with tags in DRAM, at the reset values of the timings
  int64_t init_seen = cycle_;
  const int64_t init_bound =
      dram_tags_ ? t_ti_cycles(DramTiming{}, set_w_) : int64_t(num_sets()) + 16;
  const int64_t deadline = release_cycle_ + init_bound;
  while (true) {
    const int64_t asked = cycle_;
    const uint32_t status = apb_read(reg::MAINT_STATUS);
    if (!(status & reg::MAINT_INIT)) break;
    init_seen = asked;
    if (asked > deadline) {
      checker_.check(false, "MAINT_STATUS.init still set %lld cycles after reset",
                     static_cast<long long>(asked - release_cycle_));
      if (asked > deadline + 100000) return false;
    }
  }
  const int64_t init_cycles = init_seen - release_cycle_;
  checker_.note("initialization: init bit last seen %lld cycles after reset (bound %lld, %s), "
                "first host READY after %lld",
                static_cast<long long>(init_cycles), static_cast<long long>(init_bound),
                dram_tags_ ? "T_TI of section 9.2" : "section 9.2",
                static_cast<long long>(first_ready_cycle_ < 0 ? -1
                                                              : first_ready_cycle_ - release_cycle_));
  checker_.check(first_ready_cycle_ < 0 || first_ready_cycle_ > init_seen,
                 "a host READY rose %lld cycles after reset, before initialization ended",
                 static_cast<long long>(first_ready_cycle_ - release_cycle_));
  return true;
}

// =============================================================================
// Registers
// =============================================================================

uint32_t Env::apb_read(uint16_t addr, bool* slverr) {
  apb_.start(false, addr, 0);
  run_until([this] { return !apb_.busy(); }, 64, "an APB read");
  if (slverr) *slverr = apb_.slverr();
  return apb_.rdata();
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strb) {
  apb_.start(true, addr, data, strb);
  run_until([this] { return !apb_.busy(); }, 64, "an APB write");
  if (apb_.slverr()) return false;
  snoop_register(addr, data, strb);
  return true;
}

// Settings that the tag checks depend on
void Env::snoop_register(uint16_t addr, uint32_t data, uint8_t strb) {
  uint32_t bytes = 0;
  for (unsigned lane = 0; lane < 4; ++lane)
    if ((strb >> lane) & 1) bytes |= 0xFFu << (8 * lane);
  if (addr == reg::WAY_MASK0 || addr == reg::WAY_MASK1) {
    uint32_t& mask = way_masks_[addr == reg::WAY_MASK1];
    mask = (mask & ~bytes) | (data & bytes);
  }
  if (addr == reg::WAY_PWR_CMD && (strb & 1)) {
    alloc_ways_   = data & 7;
    ways_changed_ = cycle_;
  }
  if (addr == reg::SCHED_CTRL && (strb & 3)) {
    age_cap_      = data & 0x3FF;
    bounds_stale_ = true;
  }
  if (addr == reg::REF_CTRL && (strb & 1)) {
    const int64_t before = std::min<int64_t>(ref_postpone_, 8);
    ref_postpone_        = data & 0xF;
    bounds_stale_        = true;
    if (std::min<int64_t>(ref_postpone_, 8) < before) {
      lowering_postpone_ = lowering_open_ ? std::max(lowering_postpone_, before) : before;
      lowering_open_     = true;
      lowering_start_    = cycle_;
      for (unsigned c = 0; c < CHANNELS; ++c) {
        debt_sums_[c] = 0;
        for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
          debt_sums_[c] += drams_[c].refresh_debt(bank);
      }
    }
  }
  if (addr >= reg::T_RCD && addr <= reg::T_INIT && addr % 4 == 0 && (strb & 3)) {
    bounds_stale_ = true;
    static constexpr uint32_t DramTiming::*FIELDS[] = {
        &DramTiming::t_rcd, &DramTiming::t_rp,    &DramTiming::t_ras,   &DramTiming::t_rc,
        &DramTiming::t_rl,  &DramTiming::t_wl,    &DramTiming::t_ccd,   &DramTiming::t_rrd,
        &DramTiming::t_faw, &DramTiming::t_wr,    &DramTiming::t_rtp,   &DramTiming::t_wtr,
        &DramTiming::t_rtw, &DramTiming::t_refi,  &DramTiming::t_rfcab, &DramTiming::t_rfcpb,
        &DramTiming::t_xp,  &DramTiming::t_xs,    &DramTiming::t_cke,   &DramTiming::t_init};
    timing_regs_.*FIELDS[(addr - reg::T_RCD) / 4] = data & 0xFFF;
  }
  // Every ERR_INJ_TAG write replaces the setting of both slices. Entries of
  // the PREADY cycle have been taken already, none is corrupted in the next
  // cycle, and the new setting applies from the one after.
  if (addr == reg::ERR_INJ_TAG && (strb & 1)) {
    if (strb & 2) inject_double_ = data & 0x100;
    inject_pending_ = {};
    if (data & 1) inject_pending_[(data >> 4) & 1] = inject_double_ ? 3 : 1;
    inject_from_ = cycle_ + 2;
  }
  // ERR_INJ_NEAR holds one setting for the four channels
  if (addr == reg::ERR_INJ_NEAR && (strb & 1)) {
    if (strb & 2) near_double_ = data & 0x100;
    near_before_         = near_now_;
    near_now_.channel    = (data >> 4) & 3;
    near_now_.pending    = nullptr;
    if (data & 1)
      near_now_.pending = std::make_shared<NearInjection>(NearInjection{near_double_ ? 3u : 1u});
    near_changed_ = cycle_;
  }
}

// =============================================================================
// Traffic
// =============================================================================

namespace {

std::set<uint64_t> sectors_of(const AxiTxn& txn) {
  std::set<uint64_t> sectors;
  for (unsigned beat = 0; beat < txn.beats(); ++beat)
    for_each_byte(txn, beat, beat_lanes(txn, beat),
                  [&](uint64_t address, unsigned) { sectors.insert(sector_base(address)); });
  return sectors;
}

// A burst is split into sector requests: consecutive beats in one sector form
// one request, so a WRAP burst can meet its first sector twice.
struct SectorPiece {
  uint64_t sector;
  Sector   data{};
  uint64_t mask  = 0;
  bool     error = false;
};

std::vector<SectorPiece> sector_pieces(const AxiTxn& txn) {
  std::vector<SectorPiece> pieces;
  for (unsigned beat = 0; beat < txn.beats(); ++beat) {
    const uint64_t sector = sector_base(beat_address(txn, beat));
    if (pieces.empty() || pieces.back().sector != sector) pieces.push_back(SectorPiece{sector});
    SectorPiece& piece = pieces.back();
    if (txn.write) {
      for_each_byte(txn, beat, beat_lanes(txn, beat) & txn.wstrb[beat],
                    [&](uint64_t address, unsigned lane) {
                      piece.data[address & 63] = txn.wdata[beat][lane];
                      piece.mask |= 1ull << (address & 63);
                    });
    } else {
      piece.error = piece.error || txn.rresp[beat] != RESP_OKAY;
      for_each_byte(txn, beat, 0xFFFFFFFFu, [&](uint64_t address, unsigned lane) {
        piece.data[address & 63] = txn.rdata[beat][lane];
        piece.mask |= 1ull << (address & 63);
      });
    }
  }
  return pieces;
}

}  // namespace

// A write is queued only if no other port has an open write to any of its
// sectors. Writes of one port to a sector take effect in AW order, so the
// order of the writes to every sector is known.
bool Env::submit(unsigned port, const TxnPtr& txn) {
  if (txn->write) {
    const unsigned owner = port;
    const std::set<uint64_t> sectors = sectors_of(*txn);
    for (uint64_t sector : sectors) {
      auto found = locks_.find(sector);
      if (found != locks_.end() && found->second.owner != owner) return false;
    }
    for (uint64_t sector : sectors) {
      Lock& lock = locks_.emplace(sector, Lock{owner, 0}).first->second;
      ++lock.count;
    }
  }
  hosts_[port]->queue(txn);
  return true;
}

void Env::release_locks(const AxiTxn& txn) {
  for (uint64_t sector : sectors_of(txn)) {
    auto found = locks_.find(sector);
    if (found != locks_.end() && --found->second.count == 0) locks_.erase(found);
  }
}

bool Env::drain(int64_t limit) {
  return run_until(
      [this] {
        for (auto& host : hosts_)
          if (!host->idle()) return false;
        return true;
      },
      limit, "the host ports to drain");
}

void Env::prime_hosts() {
  for (auto& host : hosts_) host->prepare();
}

// Sectors of a burst by superblock, for the residency model. A write sector
// with no strobe set completes without a lookup.
void Env::track_requests(const AxiTxn& txn, bool done) {
  std::map<uint64_t, uint32_t> touched, partial;
  if (txn.write) {
    for (const SectorPiece& piece : sector_pieces(txn)) {
      const uint32_t bit = 1u << sector_index_of(piece.sector);
      if (piece.mask) touched[superblock_of(piece.sector)] |= bit;
      if (piece.mask && piece.mask != ~0ull) partial[superblock_of(piece.sector)] |= bit;
    }
  } else {
    for (uint64_t sector : sectors_of(txn))
      touched[superblock_of(sector)] |= 1u << sector_index_of(sector);
  }
  const uint64_t key = (uint64_t(txn.port) << 56) | txn.serial;
  const bool okay = txn.write && txn.bresp == RESP_OKAY;
  std::map<uint64_t, std::array<uint64_t, SECTORS_PER_SB>> versions;
  for (const auto& [sector, version] : txn.versions) {
    uint64_t& newest = versions[superblock_of(sector)][sector_index_of(sector)];
    newest = std::max(newest, version);
  }
  for (const auto& [sb, sectors] : touched) {
    if (done) {
      std::string why;
      const bool good = ref_.request_done(key, sb, sectors, txn.write, okay, txn.addr_cycle,
                                          cycle_, versions[sb].data(), &why);
      if (residency_skipped_)
        ++skipped_.completions;
      else
        checker_.check(good, "host %u: %s", txn.port, why.c_str());
    } else {
      ref_.request_open(key, sb, sectors, txn.write, cycle_, partial[sb]);
    }
  }
}

// The write's sectors become new versions at its AW handshake
void Env::address_done(AxiTxn& txn) {
  txn.stall_base = stall_cycles_[txn.port] + far_stall_cycles_;
  hit_bound_.opened(txn, sectors_of(txn));
  track_requests(txn, false);
  note_bound_start(txn);
  if (!txn.write) {
    unsigned earlier = 0;
    hosts_[txn.port]->for_each_open([&](const AxiTxn& other) {
      if (!other.write && other.serial != txn.serial) earlier += sectors_of(other).size();
    });
    txn.bound_sectors = earlier + sectors_of(txn).size();
    return;
  }
  for (const SectorPiece& piece : sector_pieces(txn)) {
    if (piece.mask == 0) continue;
    txn.versions.emplace_back(piece.sector,
                              ref_.host_write(piece.sector, piece.data, piece.mask, txn.addr_cycle));
  }
}

// A completed burst is held to the same bound as an open one
void Env::check_bound(const AxiTxn& txn) {
  refresh_bounds();
  const int64_t since = txn.write ? txn.last_w_cycle : txn.addr_cycle;
  const int64_t stalls = stall_cycles_[txn.port] + far_stall_cycles_ - txn.stall_base;
  const int64_t limit = txn_bound(txn) + stalls;
  const uint64_t key = (uint64_t(txn.port) << 60) | txn.serial;
  if (since >= 0 && !reported_.count(key))
    checker_.check(txn.done_cycle - since <= limit,
                   "host %u: %s ID 0x%02x at 0x%llx took %lld cycles, over its bound of %lld cycles "
                   "with %u writes ahead (address handshake at %lld)",
                   txn.port, txn.write ? "write" : "read", txn.id,
                   static_cast<unsigned long long>(txn.addr),
                   static_cast<long long>(txn.done_cycle - txn.addr_cycle),
                   static_cast<long long>(limit), writes_ahead(txn),
                   static_cast<long long>(txn.addr_cycle));
  max_age_ = std::max(max_age_, txn.done_cycle - txn.addr_cycle);
  bound_state_.erase((uint64_t(txn.port) << 56) | txn.serial);
}

void Env::txn_done(AxiTxn& txn) {
  if (options_.verbose)
    checker_.note("host %u %s id 0x%02x addr 0x%011llx len %u size %u burst %u done after %lld",
                  txn.port, txn.write ? "write" : "read", txn.id,
                  static_cast<unsigned long long>(txn.addr), txn.len, txn.size, txn.burst,
                  static_cast<long long>(txn.done_cycle - txn.addr_cycle));
  track_requests(txn, true);
  check_bound(txn);
  hit_bound_.closed(txn, stall_cycles_[txn.port] + far_stall_cycles_ - txn.stall_base);

  if (txn.write) {
    if (!expect_errors && !txn.may_fail)
      checker_.check(txn.bresp == RESP_OKAY,
                     "host %u: BRESP %u for write ID 0x%02x at 0x%llx", txn.port, txn.bresp,
                     txn.id, static_cast<unsigned long long>(txn.addr));
    for (const auto& [sector, version] : txn.versions)
      ref_.host_write_done(sector, version, txn.done_cycle);
    release_locks(txn);
    if (txn.on_done) txn.on_done(txn);
    return;
  }

  bool okay = true;
  for (uint8_t resp : txn.rresp) okay = okay && resp == RESP_OKAY;
  if (!expect_errors && !txn.may_fail)
    checker_.check(okay, "host %u: RRESP not OKAY for read ID 0x%02x at 0x%llx", txn.port, txn.id,
                   static_cast<unsigned long long>(txn.addr));

  // every R beat carries its whole 32-byte word, and every sector request of
  // the read returns one version of its sector
  for (const SectorPiece& piece : sector_pieces(txn)) {
    if (piece.error) continue;
    std::string why;
    const bool good = ref_.check_read(piece.sector, piece.data, piece.mask, txn.addr_cycle,
                                      txn.done_cycle, &why);
    checker_.check(good, "host %u: read ID 0x%02x at 0x%llx (AR at %lld) returned data of no "
                   "allowed version: %s",
                   txn.port, txn.id, static_cast<unsigned long long>(txn.addr),
                   static_cast<long long>(txn.addr_cycle), why.c_str());
  }

  // a FIXED burst reads its sector once and repeats the data on every beat
  if (txn.burst == BURST_FIXED) {
    bool same = true;
    for (unsigned beat = 1; beat < txn.beats(); ++beat)
      same = same && txn.rdata[beat] == txn.rdata[0] && txn.rresp[beat] == txn.rresp[0];
    checker_.check(same, "host %u: FIXED read ID 0x%02x at 0x%llx returned differing beats",
                   txn.port, txn.id, static_cast<unsigned long long>(txn.addr));
  }
  if (txn.on_done) txn.on_done(txn);
}

// A far write must carry a newer version, with WUSER exactly on the beats
// that hold a poisoned word of that version
void Env::far_written(unsigned port, uint64_t sector, const Sector& data, uint64_t mask,
                      uint8_t poison) {
  if (mask == 0) return;
  std::string why;
  const bool good = ref_.far_write(sector, data, mask, poison, &why);
  checker_.check(good, "far %u: write not justified by a host write: %s", port, why.c_str());
  std::string where;
  const bool counted = ref_.far_write_sector(sector, cycle_, &where);
  if (residency_skipped_)
    ++skipped_.far_writes;
  else
    checker_.check(counted, "far %u: %s", port, where.c_str());
}

// =============================================================================
// Continuous checks
// =============================================================================

void Env::check_drams() {
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramChannel& dram = drams_[c];
    if (dram.violation_count() == dram_violations_seen_[c]) continue;
    const auto& list = dram.violations();
    for (size_t index = dram_violations_seen_[c]; index < dram.violation_count(); ++index) {
      if (index < list.size()) {
        checker_.check(false, "channel %u: DRAM rule %s at DRAM cycle %llu: %s", c,
                       list[index].rule.c_str(),
                       static_cast<unsigned long long>(list[index].cycle),
                       list[index].detail.c_str());
      } else {
        checker_.check(false, "channel %u: DRAM rule violation (not listed)", c);
      }
    }
    dram_violations_seen_[c] = dram.violation_count();
  }
}

// The window of a lowering ends at the first DRAM tick that leaves every
// debt of every channel within the new P + 1. A tick is the debt sum of a
// channel rising by 16 once a refresh of the same edge is counted back. It
// runs after the clock edge, so a request taken at the tick's own edge still
// keeps the old P.
void Env::follow_lowering() {
  if (!lowering_open_ || in_reset_) return;
  const int limit  = int(std::min<int64_t>(ref_postpone_, 8)) + 1;
  bool      ticked = false;
  bool      within = true;
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramPins& pins = dram_pins_[c];
    int sum = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
      sum += drams_[c].refresh_debt(bank);
      within = within && drams_[c].refresh_debt(bank) <= limit;
    }
    const int taken = pins.cmd == DRAM_REFAB ? int(DRAM_BANKS) : pins.cmd == DRAM_REFPB ? 1 : 0;
    if (pins.cmd != DRAM_SRX && sum - debt_sums_[c] + taken == int(DRAM_BANKS)) ticked = true;
    debt_sums_[c] = sum;
  }
  if (!ticked || !within) return;
  lowering_open_ = false;
  bounds_stale_  = true;
  checker_.note("ref_postpone lowered at cycle %lld: the DRAM tick at cycle %lld leaves every debt "
                "within P + 1 = %d, and T_CH returns from P %lld to P %d",
                static_cast<long long>(lowering_start_), static_cast<long long>(cycle_ - 1), limit,
                static_cast<long long>(lowering_postpone_), limit - 1);
}

// The bound terms change only with the registers below and the far model's
// latency settings, which tests change directly, so both are watched here
void Env::refresh_bounds() {
  int64_t l_far = 0;
  for (auto& far : fars_) {
    const FarSettings& settings = far->settings();
    l_far = std::max<int64_t>(l_far, settings.latency_max + 2 * 64);
    l_far = std::max<int64_t>(l_far, settings.write_latency + 2 * 64);
  }
  if (!bounds_stale_ && l_far == bound_l_far_) return;
  compute_bounds(l_far);
  bounds_stale_ = false;
  bound_l_far_  = l_far;
}

int64_t e_ti_cycles(const DramTiming& t, unsigned set_w) {
  const int64_t rows   = int64_t(1) << (set_w - 6);
  const int64_t data   = 32 * int64_t(t.t_ccd) * rows * t.t_refi;
  const int64_t usable = int64_t(t.t_refi) - t.t_rfcpb - t.t_rcd;
  return 1 + t.t_init + t.t_rcd + t.t_wl + 2 + t.t_wr + t.t_rp + (data + usable - 1) / usable;
}

int64_t t_ti_cycles(const DramTiming& t, unsigned set_w) {
  return (e_ti_cycles(t, set_w) * 115 + 99) / 100;
}

int64_t c_act_cycles(const DramTiming& t) {
  const int64_t rcd = std::max<int64_t>(t.t_rcd, 3);
  return std::max<int64_t>(
      {t.t_rc, t.t_ras + t.t_rp, rcd + std::max<int64_t>(t.t_wl + 2 + t.t_wr, t.t_rtp) + t.t_rp});
}

int64_t t_ref_cycles(const DramTiming& t) {
  const int64_t rcd = std::max<int64_t>(t.t_rcd, 3);
  return std::max<int64_t>(t.t_rfcab, 2 * 16 + c_act_cycles(t) + rcd + t.t_rfcpb + t.t_rrd);
}

// The specification gives no T_CH where t_refi is not above T_REF, and the
// refresh share of such timings is taken as one cycle
int64_t t_ch_cycles(const DramTiming& t, int64_t age_cap, int64_t ref_postpone) {
  const int64_t q_ch     = 64;
  const int64_t postpone = std::min<int64_t>(ref_postpone, 8);
  const int64_t c_cmd    = c_act_cycles(t) + std::max<int64_t>(t.t_rtw, t.t_wl + 2 + t.t_wtr);
  const int64_t t_ref    = t_ref_cycles(t);
  const int64_t usable   = std::max<int64_t>(1, int64_t(t.t_refi) - t_ref);
  return ((age_cap + q_ch * c_cmd + t.t_cke + t.t_xs) * t.t_refi + usable - 1) / usable +
         (postpone + 1) * t_ref;
}

int64_t t_slot_cycles() {
  const int64_t w_s = 128, r_q = 64, m = 64;
  return (8 * (2 * (w_s + r_q + 4) + 3 * r_q + m + 19) + 6) / 7;
}

int64_t t_hit_cycles(const DramTiming& t, int64_t t_ch) {
  const int64_t q_pq = 4;
  return q_pq * t_slot_cycles() + 3 * t_ch + t.t_rl + 20;
}

// Completion bound of section 10.4 for the registers written so far, with
// L_far the far model's longest latency plus 128 cycles of R queueing
void Env::compute_bounds(int64_t l_far) {
  const DramTiming& t = timing_regs_;
  const int64_t q_pq = 4, m = 64, q_f = 64, f_r = 64, f_w = 32, e = 32;
  auto ceil_div = [](int64_t a, int64_t b) { return (a + b - 1) / b; };

  const int64_t postpone =
      lowering_open_ ? std::max(lowering_postpone_, std::min<int64_t>(ref_postpone_, 8))
                     : ref_postpone_;
  const int64_t t_ch   = t_ch_cycles(t, age_cap_, postpone);
  const int64_t d_w    = ceil_div(32 * m + q_f + e, f_w) * (l_far + 8);
  const int64_t d_r    = ceil_div(q_f + 1, f_r) * (l_far + 2);
  const int64_t t_own  = t_ch + d_w + 12;
  const int64_t t_fr   = d_w + t_ch + d_r;
  const int64_t t_slot = t_slot_cycles();
  const int64_t t_rel  = 4 + 2 * t_own + t_fr + t_ch;
  const int64_t t_adm  = q_pq * t_slot + t_rel;
  bound_.t_0   = t_adm + 4 + 2 * t_own + t_fr + 2 * t_ch + t.t_rl + 12;
  bound_.t_h   = t_adm + t_rel;
  bound_.write = t_adm + 4 + 2 * t_own + 32;
  bound_.t_ch  = t_ch;
  bound_.t_hit = t_hit_cycles(t, t_ch);
}

// Writes to the burst's sectors that may be admitted ahead of it: those open
// at its address handshake and those whose AW came later, at most 16
unsigned Env::writes_ahead(const AxiTxn& txn) const {
  auto found = bound_state_.find((uint64_t(txn.port) << 56) | txn.serial);
  if (found == bound_state_.end()) return 16;
  unsigned ahead = 0;
  for (const auto& [sector, state] : found->second) {
    auto count = aw_count_.find(sector);
    const uint64_t later = count == aw_count_.end() ? 0 : count->second - state.second;
    ahead = std::max<unsigned>(ahead, state.first + unsigned(later));
  }
  return std::min(ahead, 16u);
}

void Env::note_bound_start(const AxiTxn& txn) {
  std::map<uint64_t, std::pair<unsigned, uint64_t>> sectors;
  for (uint64_t sector : sectors_of(txn)) {
    if (txn.write) ++aw_count_[sector];
    sectors[sector] = {0, aw_count_[sector]};
  }
  for (auto& host : hosts_)
    host->for_each_open([&](const AxiTxn& other) {
      if (!other.write || other.addr_cycle < 0 || other.done ||
          (other.port == txn.port && other.serial == txn.serial))
        return;
      for (uint64_t sector : sectors_of(other)) {
        auto found = sectors.find(sector);
        if (found != sectors.end()) ++found->second.first;
      }
    });
  bound_state_[(uint64_t(txn.port) << 56) | txn.serial] = sectors;
}

// A read burst waits for the K earlier sectors of its port as well
int64_t Env::txn_bound(const AxiTxn& txn) const {
  const int64_t ahead = writes_ahead(txn);
  if (txn.write) return ahead * bound_.t_h + bound_.write;
  const int64_t sector = bound_.t_0 + ahead * bound_.t_h;
  return (int64_t(txn.bound_sectors) + 127) / 128 * (sector + 256);
}

// Every request must complete within the bound of section 10.4, plus the
// cycles in which the testbench held a ready low. A run with no host response
// at all for the watchdog's cycles is stopped as a hang.
void Env::check_watchdog() {
  refresh_bounds();
  chan_probe_.sweep();
  hit_bound_.settle(false);
  int64_t oldest_read = cycle_;
  bool open = false;
  for (unsigned port = 0; port < HOST_PORTS; ++port) {
    hosts_[port]->for_each_open([&](const AxiTxn& txn) {
      open = true;
      if (!txn.write) oldest_read = std::min(oldest_read, txn.addr_cycle);
      if (txn.addr_cycle < 0) return;
      const int64_t stalls = stall_cycles_[port] + far_stall_cycles_ - txn.stall_base;
      int64_t since;
      if (txn.write) {
        if (txn.last_w_cycle < 0) return;
        since = txn.last_w_cycle;
      } else {
        since = txn.addr_cycle;
      }
      const int64_t limit = txn_bound(txn) + stalls;
      if (cycle_ - since <= limit) return;
      const uint64_t key = (uint64_t(txn.port) << 60) | txn.serial;
      if (reported_.count(key)) return;
      reported_.insert(key);
      checker_.check(false,
                     "host %u: %s ID 0x%02x at 0x%llx open for %lld cycles, over its bound of %lld "
                     "cycles with %u writes ahead (address handshake at %lld)",
                     txn.port, txn.write ? "write" : "read", txn.id,
                     static_cast<unsigned long long>(txn.addr),
                     static_cast<long long>(cycle_ - txn.addr_cycle), static_cast<long long>(limit),
                     writes_ahead(txn), static_cast<long long>(txn.addr_cycle));
    });
  }
  ref_.set_oldest_open_read(oldest_read);

  if (!open) last_progress_ = cycle_;
  if (cycle_ - last_progress_ > options_.watchdog) {
    checker_.check(false, "no host response for %lld cycles with requests open, stopping",
                   static_cast<long long>(cycle_ - last_progress_));
    std::printf("%s: %llu passed, %llu failed\n", options_.test.c_str(),
                static_cast<unsigned long long>(checker_.passed()),
                static_cast<unsigned long long>(checker_.failed()));
    std::exit(1);
  }
}

// =============================================================================
// End of test
// =============================================================================

void Env::maint_range(uint64_t first_sb, uint64_t last_sb) {
  apb_write(reg::MAINT_START_LO, uint32_t(first_sb));
  apb_write(reg::MAINT_START_HI, uint32_t(first_sb >> 32) & 1);
  apb_write(reg::MAINT_END_LO, uint32_t(last_sb));
  apb_write(reg::MAINT_END_HI, uint32_t(last_sb >> 32) & 1);
}

int64_t Env::maint_start(bool invalidate, bool range) {
  const int64_t issued = cycle_;
  const uint32_t command = 1u | (invalidate ? 2u : 0u) | (range ? 4u : 0u);
  if (!checker_.check(apb_write(reg::MAINT_CMD, command), "MAINT_CMD 0x%x refused", command))
    return -1;
  return issued;
}

bool Env::maint_wait(int64_t limit) {
  const int64_t start = cycle_;
  while (true) {
    const uint32_t status = apb_read(reg::MAINT_STATUS);
    if (!(status & reg::MAINT_BUSY) && (status & reg::MAINT_DONE)) return true;
    if (cycle_ - start > limit)
      return checker_.check(false, "maintenance command not done after %lld cycles",
                            static_cast<long long>(limit));
  }
}

// Every write whose B came before the command must be in far memory
bool Env::clean_covers(int64_t command_cycle, const std::function<bool(uint64_t)>& in_scope) {
  std::vector<uint64_t> sectors;
  ref_.for_each_sector([&](uint64_t sector, const Sector&, uint64_t) {
    if (in_scope(sector)) sectors.push_back(sector);
  });
  bool good = true;
  for (uint64_t sector : sectors) {
    const uint8_t poison = uint8_t(image_.poisoned(sector, 0) | (image_.poisoned(sector, 1) << 1));
    std::string why;
    good = checker_.check(ref_.far_covers(sector, image_.read(sector), poison, command_cycle, &why),
                          "clean completed without a write acknowledged before it: %s",
                          why.c_str()) &&
           good;
  }
  return good;
}

bool Env::clean_and_compare() {
  if (!drain()) return false;
  wait_idle(200000);
  compare_tags("before the final clean", false);

  checker_.check(apb_write(reg::MAINT_CMD, 0x1), "MAINT_CMD clean refused");
  const int64_t start = cycle_;
  uint32_t status = 0;
  const int64_t limit = 64 * int64_t(num_sets()) * 8 + 200000;
  do {
    status = apb_read(reg::MAINT_STATUS);
    if (cycle_ - start > limit) {
      checker_.check(false, "whole-cache clean not done after %lld cycles",
                     static_cast<long long>(limit));
      return false;
    }
  } while ((status & reg::MAINT_BUSY) || !(status & reg::MAINT_DONE));
  checker_.note("whole-cache clean took %lld cycles", static_cast<long long>(cycle_ - start));

  // completion interrupt
  const uint32_t irq = apb_read(reg::IRQ_STATUS);
  checker_.check(irq & reg::IRQ_MAINT_DONE, "IRQ_STATUS.maint_done not set after the clean");
  checker_.check(dut_->o_irq, "o_irq low with IRQ_STATUS.maint_done set and enabled");
  apb_write(reg::IRQ_STATUS, irq);
  step(2);
  checker_.check(apb_read(reg::IRQ_STATUS) == 0, "IRQ_STATUS not cleared by writing 1");
  wait_idle(200000);
  compare_tags("after the final clean", true);

  // every write acknowledged before the command is in far memory now
  uint64_t compared = 0, wrong = 0;
  // poisoned words are compared by their poison bit only
  ref_.for_each_sector([&](uint64_t sector, const Sector& expected, uint64_t unknown) {
    ++compared;
    const Sector seen = image_.read(sector);
    bool same = true;
    for (unsigned index = 0; index < 64; ++index)
      same = same && (((unknown >> index) & 1) || seen[index] == expected[index]);
    for (unsigned beat = 0; beat < 2; ++beat)
      if ((beats_of(unknown) >> beat) & 1) same = same && image_.poisoned(sector, beat);
    if (same) return;
    ++wrong;
    checker_.check(false, "far image of sector 0x%llx differs after the clean\n    far      %s\n"
                   "    model    %s",
                   static_cast<unsigned long long>(sector), hex_bytes(seen, ~0ull).c_str(),
                   hex_bytes(expected, ~unknown).c_str());
  });
  checker_.check(wrong == 0, "%llu of %llu sectors differ in far memory",
                 static_cast<unsigned long long>(wrong),
                 static_cast<unsigned long long>(compared));
  checker_.note("far image compared: %llu sectors, %llu host sector writes, %llu far sector writes",
                static_cast<unsigned long long>(compared),
                static_cast<unsigned long long>(ref_.host_writes()),
                static_cast<unsigned long long>(ref_.far_writes()));
  return wrong == 0;
}

int Env::finish() {
  check_drams();
  for (unsigned c = 0; c < CHANNELS; ++c) {
    const DramStats& stats = drams_[c].stats();
    checker_.check(stats.uninitialized_reads == 0,
                   "channel %u: %llu reads of DRAM locations never written", c,
                   static_cast<unsigned long long>(stats.uninitialized_reads));
    checker_.note("channel %u: ACT %llu RD %llu WR %llu REFAB %llu REFPB %llu PD %llu SR %llu", c,
                  static_cast<unsigned long long>(stats.activates),
                  static_cast<unsigned long long>(stats.reads),
                  static_cast<unsigned long long>(stats.writes),
                  static_cast<unsigned long long>(stats.refreshes_all_bank),
                  static_cast<unsigned long long>(stats.refreshes_per_bank),
                  static_cast<unsigned long long>(stats.power_down_cycles),
                  static_cast<unsigned long long>(stats.self_refresh_cycles));
  }
  for (unsigned m = 0; m < FAR_PORTS; ++m) {
    const FarStats& stats = fars_[m]->stats();
    checker_.note("far %u: %llu reads, %llu write bursts, %llu sectors written, peak %u reads "
                  "and %u writes open",
                  m, static_cast<unsigned long long>(stats.reads),
                  static_cast<unsigned long long>(stats.write_bursts),
                  static_cast<unsigned long long>(stats.write_sectors), stats.peak_reads,
                  stats.peak_writes);
  }
  checker_.note("injections taken: %llu tag, %llu near. Poisoned DRAM words written: %llu, of "
                "which %llu in a way that no tag entry named",
                static_cast<unsigned long long>(injections_taken_),
                static_cast<unsigned long long>(near_taken_),
                static_cast<unsigned long long>(poison_words_),
                static_cast<unsigned long long>(poison_unplaced_));
  check_exemptions();
  note_skipped_checks();
  refresh_bounds();
  checker_.note("completion: longest burst %lld cycles from its address handshake, bound of a "
                "one-sector read with no write ahead %lld (section 10.4)",
                static_cast<long long>(max_age_), static_cast<long long>(bound_.t_0 + 256));
  chan_probe_.report(options_.netlist);
  hit_bound_.report();
  checker_.check(checker_.passed() > 0, "the test made no checks");
  std::printf("%s: %llu passed, %llu failed\n", options_.test.c_str(),
              static_cast<unsigned long long>(checker_.passed()),
              static_cast<unsigned long long>(checker_.failed()));
  return checker_.failed() == 0 ? 0 : 1;
}

}  // namespace bdz
