// =============================================================================
// dram_model.cpp : stacked-DRAM channel model with protocol checks
// =============================================================================

#include "dram_model.h"

#include <algorithm>
#include <iterator>
#include <sstream>
#include <utility>

namespace bdz {

namespace {

uint64_t mix64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

const char* command_name(uint8_t cmd) {
  static const char* const names[] = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                      "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
  return cmd < 12 ? names[cmd] : "reserved";
}

constexpr uint32_t ALL_BANKS = (1u << DRAM_BANKS) - 1;

// A RD to a precharged bank returns the pattern of this row, which no real
// row can alias.
constexpr uint32_t CLOSED_ROW = DRAM_ROWS_MAX;

}  // namespace

DramViolationError::DramViolationError(const DramViolation& reported)
    : std::runtime_error("DRAM violation at cycle " + std::to_string(reported.cycle) + ": " +
                         reported.rule + ": " + reported.detail),
      violation(reported) {}

// =============================================================================
// Construction and configuration
// =============================================================================

DramChannel::DramChannel(const DramTiming& timing) {
  set_timing(timing);
  act_window_.fill(NEVER);
}

void DramChannel::set_timing(const DramTiming& timing) {
  if (timing.t_rl < 1) throw std::invalid_argument("t_rl must be at least 1");
  if (timing.t_refi < 1) throw std::invalid_argument("t_refi must be at least 1");
  const int64_t first_tick = rise_ + timing_.t_init + timing_.t_refi;

  timing_ = timing;
  check_timing();

  // A change before the first tick moves that tick with the new tINIT
  if (!in_reset_ && next_tick_ == first_tick && cycle_ < first_tick)
    next_tick_ = std::max(cycle_, rise_ + timing_.t_init + timing_.t_refi);
}

// Values below the register minimums are reported rather than refused, so a
// bench that sets them fails like any other violation
void DramChannel::check_timing() {
  const DramTiming& t = timing_;
  const std::pair<const char*, uint32_t> fields[] = {
      {"t_rcd", t.t_rcd}, {"t_rp", t.t_rp},       {"t_ras", t.t_ras},     {"t_rc", t.t_rc},
      {"t_rrd", t.t_rrd}, {"t_faw", t.t_faw},     {"t_wr", t.t_wr},       {"t_rtp", t.t_rtp},
      {"t_wtr", t.t_wtr}, {"t_rfcab", t.t_rfcab}, {"t_rfcpb", t.t_rfcpb}, {"t_xp", t.t_xp},
      {"t_xs", t.t_xs},   {"t_cke", t.t_cke},     {"t_init", t.t_init}};
  for (const auto& field : fields)
    if (field.second < 1) record("timing_config", std::string(field.first) + " is 0, minimum 1");

  if (t.t_ccd < DRAM_BEATS)
    record("timing_config", "t_ccd is " + std::to_string(t.t_ccd) + ", minimum 2");
  if (t.t_wl < DRAM_BEATS)
    record("timing_config", "t_wl is " + std::to_string(t.t_wl) + ", minimum 2");

  // A WR t_rtw after a RD must put its first beat after the last read beat
  if (t.t_rtw + t.t_wl < t.t_rl + DRAM_BEATS) {
    std::ostringstream detail;
    detail << "t_rtw is " << t.t_rtw << ", minimum t_rl + 2 - t_wl = "
           << int64_t(t.t_rl) + DRAM_BEATS - int64_t(t.t_wl);
    record("timing_config", detail.str());
  }
}

void DramChannel::set_rows(unsigned rows) {
  if (rows < 1 || rows > DRAM_ROWS_MAX || (rows & (rows - 1)) != 0)
    throw std::invalid_argument("rows per bank must be a power of two up to " +
                                std::to_string(DRAM_ROWS_MAX));
  rows_ = rows;
}

void DramChannel::clear_violations() {
  violations_.clear();
  violation_total_ = 0;
}

void DramChannel::clear_stats() { stats_ = DramStats(); }

void DramChannel::set_check_encoder(std::function<uint8_t(uint64_t)> encoder) {
  encoder_ = std::move(encoder);
}

// =============================================================================
// Storage
// =============================================================================

// Rows up to CLOSED_ROW fit the key with bank and column
uint32_t DramChannel::key_of(unsigned bank, unsigned row, unsigned col) {
  return (row << 9) | (bank << 5) | col;
}

// Unwritten words hold an address hash, and their check bits are made invalid
// on purpose so that a design reading them trips its own ECC.
void DramChannel::fill_pattern(uint32_t key, Column& column) const {
  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      const uint64_t seed      = (static_cast<uint64_t>(key) << 3) | (beat << 2) | word;
      const uint64_t data      = mix64(seed);
      column.data[beat][word]  = data;
      column.check[beat][word] = encoder_ ? static_cast<uint8_t>(encoder_(data) ^ 0x03)
                                          : static_cast<uint8_t>(mix64(~seed));
    }
  }
  column.written = 0;
}

DramChannel::Column& DramChannel::column_at(uint32_t key) {
  auto found = columns_.find(key);
  if (found != columns_.end()) return found->second;
  Column& column = columns_[key];
  fill_pattern(key, column);
  return column;
}

void DramChannel::flip_bit(unsigned bank, unsigned row, unsigned col, unsigned beat, unsigned bit) {
  if (bank >= DRAM_BANKS || row >= rows_ || col >= DRAM_COLUMNS || beat >= DRAM_BEATS ||
      bit >= 288)
    throw std::out_of_range("flip_bit address out of range");
  Column& column = column_at(key_of(bank, row, col));
  if (bit < 256) {
    column.data[beat][bit / 64] ^= 1ull << (bit % 64);
  } else {
    const unsigned check_bit = bit - 256;
    column.check[beat][check_bit / 8] ^= static_cast<uint8_t>(1u << (check_bit % 8));
  }
}

void DramChannel::peek(unsigned bank, unsigned row, unsigned col, unsigned beat,
                       uint64_t data[DRAM_WORDS], uint8_t check[DRAM_WORDS]) const {
  if (bank >= DRAM_BANKS || row >= rows_ || col >= DRAM_COLUMNS || beat >= DRAM_BEATS)
    throw std::out_of_range("peek address out of range");
  const uint32_t key = key_of(bank, row, col);
  Column         pattern;
  const Column*  column = &pattern;
  auto           found  = columns_.find(key);
  if (found != columns_.end()) {
    column = &found->second;
  } else {
    fill_pattern(key, pattern);
  }
  for (unsigned word = 0; word < DRAM_WORDS; ++word) {
    data[word]  = column->data[beat][word];
    check[word] = column->check[beat][word];
  }
}

uint8_t DramChannel::written_words(unsigned bank, unsigned row, unsigned col) const {
  auto found = columns_.find(key_of(bank, row, col));
  return found == columns_.end() ? 0 : found->second.written;
}

bool DramChannel::written(unsigned bank, unsigned row, unsigned col) const {
  return written_words(bank, row, col) != 0;
}

// =============================================================================
// Violation recording
// =============================================================================

void DramChannel::record(const char* rule, const std::string& detail) {
  DramViolation violation{static_cast<uint64_t>(cycle_), rule, detail};
  ++violation_total_;
  if (violations_.size() < MAX_LISTED) violations_.push_back(violation);
  if (throw_on_violation_) throw DramViolationError(violation);
}

void DramChannel::check_min(const char* rule, int64_t earliest, const char* what) {
  if (cycle_ >= earliest) return;
  std::ostringstream detail;
  detail << what << " at cycle " << cycle_ << ", earliest " << earliest;
  record(rule, detail.str());
}

// =============================================================================
// Reset
// =============================================================================

// Contents are dropped with the rest of the state, so a design that reads a
// location it did not rewrite after reset is seen as an uninitialized read.
void DramChannel::enter_reset() {
  in_reset_  = true;
  power_     = DramPower::UP;
  rise_      = NEVER;
  next_tick_ = NEVER;

  last_refab_      = NEVER;
  last_refpb_      = NEVER;
  last_pde_        = NEVER;
  last_pdx_        = NEVER;
  last_sre_        = NEVER;
  last_srx_        = NEVER;
  last_column_     = NEVER;
  last_rd_         = NEVER;
  last_read_beat_  = NEVER;
  last_write_beat_ = NEVER;

  banks_.fill(Bank());
  act_window_.fill(NEVER);
  act_window_next_ = 0;
  read_beats_.clear();
  write_beats_.clear();
  bus_.clear();
  columns_.clear();
}

// =============================================================================
// Clock edge
// =============================================================================

DramRead DramChannel::edge(const DramPins& pins) {
  DramRead out;

  // Reset held
  if (!pins.rst_n) {
    if (!in_reset_) enter_reset();
    if (pins.cmd != DRAM_NOP)
      record("cmd_in_reset", std::string(command_name(pins.cmd)) + " while reset is asserted");
    if (pins.wvalid) record("wvalid_unexpected", "write beat while reset is asserted");
    ++cycle_;
    return out;
  }

  // Reset release
  if (in_reset_) {
    in_reset_  = false;
    rise_      = cycle_;
    next_tick_ = rise_ + timing_.t_init + timing_.t_refi;
  }

  // Read beat sampled at this edge
  bool read_beat = false;
  while (!read_beats_.empty() && read_beats_.front().edge <= cycle_) {
    read_beat = read_beats_.front().edge == cycle_ || read_beat;
    read_beats_.pop_front();
  }

  // Command
  const DramPower power_before = power_;

  debt_changed_ = 0;
  execute(pins);

  // Write data
  const bool write_beat = accept_write_beat(pins);

  // Refresh tick
  if (cycle_ == next_tick_) {
    if (power_before != DramPower::SELF_REFRESH) {
      for (Bank& bank : banks_) ++bank.debt;
      debt_changed_ = ALL_BANKS;
    }
    next_tick_ += timing_.t_refi;
  }
  if (debt_changed_) check_debt();

  // Statistics
  if (power_before == DramPower::POWER_DOWN) ++stats_.power_down_cycles;
  if (power_before == DramPower::SELF_REFRESH) ++stats_.self_refresh_cycles;
  if (power_before == DramPower::UP && pins.cmd == DRAM_NOP && !read_beat && !write_beat &&
      !pins.wvalid)
    ++stats_.idle_cycles;
  stats_.bus_busy_beats += (read_beat ? 1 : 0) + (write_beat ? 1 : 0);

  // Read beat for the next edge, the latest RD winning a collision
  for (const ReadBeat& beat : read_beats_) {
    if (beat.edge > cycle_ + 1) break;
    out.rvalid = true;
    std::copy(beat.data, beat.data + DRAM_WORDS, out.rdata);
    std::copy(beat.check, beat.check + DRAM_WORDS, out.rcheck);
  }

  ++cycle_;
  return out;
}

// =============================================================================
// Command decode
// =============================================================================

void DramChannel::execute(const DramPins& pins) {
  const uint8_t cmd = pins.cmd;
  if (cmd == DRAM_NOP) return;

  if (cmd > DRAM_SRX) {
    record("reserved_cmd", "command code " + std::to_string(cmd));
    return;
  }

  // Power-down and self-refresh accept only their exit
  if (power_ == DramPower::POWER_DOWN) {
    if (cmd != DRAM_PDX) {
      record("cmd_in_powerdown", std::string(command_name(cmd)) + " in power-down");
      return;
    }
    check_min("tCKE", last_pde_ + timing_.t_cke, "PDX");
    power_    = DramPower::UP;
    last_pdx_ = cycle_;
    return;
  }
  if (power_ == DramPower::SELF_REFRESH) {
    if (cmd != DRAM_SRX) {
      record("cmd_in_selfrefresh", std::string(command_name(cmd)) + " in self-refresh");
      return;
    }
    check_min("tCKE", last_sre_ + timing_.t_cke, "SRX");
    power_    = DramPower::UP;
    last_srx_ = cycle_;
    for (Bank& bank : banks_) bank.debt = 0;
    debt_changed_ = ALL_BANKS;
    return;
  }

  if (cmd == DRAM_PDX) {
    record("pdx_not_powered_down", "PDX outside power-down");
    return;
  }
  if (cmd == DRAM_SRX) {
    record("srx_not_in_selfrefresh", "SRX outside self-refresh");
    return;
  }

  // Windows in which only NOP may be sampled
  const char* name = command_name(cmd);
  check_min("tINIT", rise_ + timing_.t_init, name);
  check_min("tRFCab", last_refab_ + timing_.t_rfcab, name);
  check_min("tXP", last_pdx_ + timing_.t_xp, name);
  check_min("tXS", last_srx_ + timing_.t_xs, name);

  if (!address_ok(pins)) return;

  switch (cmd) {
    case DRAM_ACT:
      do_act(pins.bank, pins.row);
      break;
    case DRAM_RD:
      do_read(pins.bank, pins.col);
      break;
    case DRAM_WR:
      do_write(pins.bank, pins.col);
      break;
    case DRAM_PRE:
      do_pre(pins.bank, "PRE");
      banks_[pins.bank].open = false;
      banks_[pins.bank].pre  = cycle_;
      break;
    case DRAM_PREA:
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) do_pre(bank, "PREA");
      for (Bank& bank : banks_) {
        bank.open = false;
        bank.pre  = cycle_;
      }
      break;
    case DRAM_REFAB:
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        if (banks_[bank].open) {
          record("refab_bank_open", "REFAB with bank " + std::to_string(bank) + " open");
          break;
        }
      }
      last_refab_ = cycle_;
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) refresh(bank);
      ++stats_.refreshes_all_bank;
      break;
    case DRAM_REFPB:
      if (banks_[pins.bank].open)
        record("refpb_bank_open", "REFPB to open bank " + std::to_string(pins.bank));
      banks_[pins.bank].refpb = cycle_;
      last_refpb_             = cycle_;
      refresh(pins.bank);
      ++stats_.refreshes_per_bank;
      break;
    case DRAM_PDE:
      do_power_down_entry();
      break;
    case DRAM_SRE:
      for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
        if (banks_[bank].open) {
          record("sre_bank_open", "SRE with bank " + std::to_string(bank) + " open");
          break;
        }
      }
      power_    = DramPower::SELF_REFRESH;
      last_sre_ = cycle_;
      break;
    default:
      break;
  }
}

bool DramChannel::address_ok(const DramPins& pins) {
  const uint8_t cmd = pins.cmd;
  const bool    uses_bank =
      cmd == DRAM_ACT || cmd == DRAM_RD || cmd == DRAM_WR || cmd == DRAM_PRE || cmd == DRAM_REFPB;
  const bool uses_row = cmd == DRAM_ACT;
  const bool uses_col = cmd == DRAM_RD || cmd == DRAM_WR;
  if ((uses_bank && pins.bank >= DRAM_BANKS) || (uses_row && pins.row >= rows_) ||
      (uses_col && pins.col >= DRAM_COLUMNS)) {
    std::ostringstream detail;
    detail << command_name(cmd) << " bank " << unsigned(pins.bank) << " row " << pins.row << " col "
           << unsigned(pins.col);
    record("address_range", detail.str());
    return false;
  }
  return true;
}

// =============================================================================
// Row commands
// =============================================================================

void DramChannel::do_act(unsigned bank, unsigned row) {
  Bank& target = banks_[bank];
  if (target.open) record("act_bank_open", "ACT to open bank " + std::to_string(bank));

  check_min("tRC", target.act + timing_.t_rc, "ACT");
  check_min("tRP", target.pre + timing_.t_rp, "ACT");
  check_min("tRFCpb", target.refpb + timing_.t_rfcpb, "ACT");

  int64_t other_act = NEVER;
  for (unsigned other = 0; other < DRAM_BANKS; ++other)
    if (other != bank) other_act = std::max(other_act, banks_[other].act);
  check_min("tRRD", other_act + timing_.t_rrd, "ACT after ACT");
  check_min("tRRD", last_refpb_ + timing_.t_rrd, "ACT after REFPB");

  // Oldest of the last four ACTs
  check_min("tFAW", act_window_[act_window_next_] + timing_.t_faw, "fifth ACT");
  act_window_[act_window_next_] = cycle_;
  act_window_next_              = (act_window_next_ + 1) % act_window_.size();

  target.open = true;
  target.row  = static_cast<uint16_t>(row);
  target.act  = cycle_;
  ++stats_.activates;
}

// PRE to a precharged bank is a no-op but keeps its timing checks
void DramChannel::do_pre(unsigned bank, const char* what) {
  const Bank& target = banks_[bank];
  check_min("tRAS", target.act + timing_.t_ras, what);
  check_min("tRTP", target.rd + timing_.t_rtp, what);
  check_min("tWR", target.write_beat + 1 + timing_.t_wr, what);
}

// =============================================================================
// Column commands
// =============================================================================

void DramChannel::do_read(unsigned bank, unsigned col) {
  Bank& target = banks_[bank];
  if (on_column) on_column(false, bank, target.row, col);
  check_min("tRCD", target.act + timing_.t_rcd, "RD");
  check_min("tCCD", last_column_ + timing_.t_ccd, "RD");
  check_min("tWTR", last_write_beat_ + 1 + timing_.t_wtr, "RD");

  const int64_t first_edge = cycle_ + timing_.t_rl;
  Column        garbage;
  const Column* column = &garbage;
  if (!target.open) {
    record("column_bank_closed", "RD to precharged bank " + std::to_string(bank));
    fill_pattern(key_of(bank, CLOSED_ROW, col), garbage);
  } else {
    const uint32_t key   = key_of(bank, target.row, col);
    auto           found = columns_.find(key);
    if (found != columns_.end()) {
      column = &found->second;
    } else {
      fill_pattern(key, garbage);
    }
    if (column->written != 0xff) ++stats_.uninitialized_reads;
    target.rd = cycle_;
    ++stats_.reads;
  }
  last_column_    = cycle_;
  last_rd_        = cycle_;
  last_read_beat_ = std::max(last_read_beat_, first_edge + DRAM_BEATS - 1);
  claim_bus(false, bank, col, first_edge);

  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    ReadBeat entry;
    entry.edge = first_edge + beat;
    std::copy(column->data[beat], column->data[beat] + DRAM_WORDS, entry.data);
    std::copy(column->check[beat], column->check[beat] + DRAM_WORDS, entry.check);
    auto position = read_beats_.end();
    while (position != read_beats_.begin() && std::prev(position)->edge > entry.edge) --position;
    read_beats_.insert(position, entry);
  }
}

// A WR to a precharged bank still expects its two beats, which are then dropped
void DramChannel::do_write(unsigned bank, unsigned col) {
  Bank& target = banks_[bank];
  if (on_column) on_column(true, bank, target.row, col);
  check_min("tRCD", target.act + timing_.t_rcd, "WR");
  check_min("tCCD", last_column_ + timing_.t_ccd, "WR");
  check_min("tRTW", last_rd_ + timing_.t_rtw, "WR");

  const bool discard = !target.open;
  if (discard) {
    record("column_bank_closed", "WR to precharged bank " + std::to_string(bank));
  } else {
    ++stats_.writes;
  }
  const int64_t first_edge = cycle_ + timing_.t_wl;
  const int64_t last_edge  = first_edge + DRAM_BEATS - 1;
  if (!discard) target.write_beat = std::max(target.write_beat, last_edge);
  last_write_beat_ = std::max(last_write_beat_, last_edge);
  last_column_     = cycle_;
  claim_bus(true, bank, col, first_edge);

  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    WriteBeat entry{first_edge + beat, discard, key_of(bank, target.row, col),
                    static_cast<uint8_t>(beat)};
    auto      position = write_beats_.end();
    while (position != write_beats_.begin() && std::prev(position)->edge > entry.edge) --position;
    write_beats_.insert(position, entry);
  }
}

// The channel moves one 256-bit beat per cycle in either direction. Each beat
// edge belongs to the first RD or WR that claimed it, and a later claim is
// reported whatever the timings were when the two commands were sampled.
void DramChannel::claim_bus(bool write, unsigned bank, unsigned col, int64_t first_edge) {
  bus_.erase(bus_.begin(), bus_.lower_bound(cycle_));

  for (unsigned beat = 0; beat < DRAM_BEATS; ++beat) {
    const int64_t  edge = first_edge + beat;
    const BusClaim claim{cycle_, write, static_cast<uint8_t>(bank), static_cast<uint8_t>(col),
                         static_cast<uint8_t>(beat)};
    const auto     slot = bus_.emplace(edge, claim);
    if (slot.second) continue;

    const BusClaim& first = slot.first->second;
    const char*     rule  = first.write && write     ? "data_bus_wr_wr"
                            : !first.write && !write ? "data_bus_rd_rd"
                                                     : "data_bus_rd_wr";
    std::ostringstream detail;
    detail << (write ? "WR" : "RD") << " bank " << bank << " col " << col << " beat " << beat
           << " due at cycle " << edge << ", already taken by beat " << unsigned(first.beat)
           << " of the " << (first.write ? "WR" : "RD") << " at cycle " << first.command
           << " (bank " << unsigned(first.bank) << " col " << unsigned(first.col) << ")";
    record(rule, detail.str());
  }
}

bool DramChannel::accept_write_beat(const DramPins& pins) {
  bool expected = false;
  while (!write_beats_.empty() && write_beats_.front().edge <= cycle_) {
    const WriteBeat entry = write_beats_.front();
    write_beats_.pop_front();
    if (entry.edge != cycle_) continue;
    expected = true;
    if (!pins.wvalid || entry.discard) continue;
    Column& column = column_at(entry.key);
    for (unsigned word = 0; word < DRAM_WORDS; ++word) {
      if (pins.wmask & (1u << word)) continue;
      column.data[entry.beat][word]  = pins.wdata[word];
      column.check[entry.beat][word] = pins.wcheck[word];
      column.written |= static_cast<uint8_t>(1u << (entry.beat * DRAM_WORDS + word));
    }
  }

  if (expected && !pins.wvalid) record("wdata_missing", "write beat due but wvalid low");
  if (!expected && pins.wvalid) record("wvalid_unexpected", "wvalid with no write beat due");
  return expected && pins.wvalid;
}

// =============================================================================
// Refresh and power
// =============================================================================

void DramChannel::refresh(unsigned bank) {
  --banks_[bank].debt;
  debt_changed_ |= 1u << bank;
}

void DramChannel::check_debt() {
  for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
    if (!(debt_changed_ & (1u << bank))) continue;
    const int debt                = banks_[bank].debt;
    stats_.max_refresh_debt[bank] = std::max(stats_.max_refresh_debt[bank], debt);
    if (debt > DRAM_DEBT_MAX)
      record("refresh_overdue", "bank " + std::to_string(bank) + " owes " + std::to_string(debt));
    if (debt < DRAM_DEBT_MIN)
      record("refresh_pulled_in", "bank " + std::to_string(bank) + " owes " + std::to_string(debt));
  }
}

// The last data beat of every RD and WR must be sampled before the PDE edge
void DramChannel::do_power_down_entry() {
  const int64_t last_beat = std::max(last_read_beat_, last_write_beat_);
  if (last_beat >= cycle_)
    record("pde_data_pending", "PDE with a data beat due at cycle " + std::to_string(last_beat));
  check_min("tRFCpb", last_refpb_ + timing_.t_rfcpb, "PDE");
  power_    = DramPower::POWER_DOWN;
  last_pde_ = cycle_;
}

}  // namespace bdz
