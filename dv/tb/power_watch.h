// =============================================================================
// power_watch.h : idle channels kept powered up against power-down
// =============================================================================

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "tb/env.h"

namespace bdz {

// =============================================================================
// Cases
// =============================================================================

// DRAM commands, and the events at other ports that a case lists with them
enum PowerEvent : unsigned {
  POWER_AW   = 16,  // host AW handshake of a burst with a sector on the channel
  POWER_AR   = 17,  // host AR handshake of such a burst
  POWER_FAR  = 18,  // far read of a sector on the channel
  POWER_FILL = 19,  // that far read no longer open
  POWER_REG  = 20   // APB write
};

struct PowerCommand {
  int64_t  cycle;
  unsigned cmd;
  unsigned detail;  // bank, sector, port or register offset
};

// A run of NOP cycles on a powered-up idle channel that outlasts pd_idle and
// the spacings of specification section 11.4, with no refresh forced and
// self-refresh not due (section 11.6)
struct PowerCase {
  unsigned channel   = 0;
  int64_t  run_from  = 0;   // first NOP cycle of the run
  int64_t  idle_from = 0;   // first cycle of the idle count
  int64_t  spaced    = 0;   // end of the spacings of the commands before the run
  int64_t  due       = 0;   // last cycle the rule allows, slack included
  int64_t  flagged   = 0;   // first NOP cycle past it
  int64_t  ended     = -1;  // command that ended the run, -1 while it lasts
  unsigned ended_by  = DRAM_NOP;
  unsigned pd_idle   = 0;
  int      postpone  = 0;
  unsigned before    = DRAM_NOP;  // command ahead of the run
  int64_t  before_at = 0;
  uint16_t open      = 0;  // banks with a row open when flagged
  std::array<int, DRAM_BANKS> debts{};
  std::vector<PowerCommand>   commands;
};

// =============================================================================
// Watch
// =============================================================================

// Follows the four channels at their DRAM pins, their refresh debts in the
// DRAM models, the requests entering each channel queue (section 10.5), the
// host address handshakes and the far reads. A channel is idle while its
// queue is empty, no host burst with a sector on it waits for admission and
// the data beats of its last RD and WR are over. A burst waits from its
// address handshake until the channel takes a request or a far read for each
// of its sectors on the channel, or until it completes. The idle count starts
// again at the end of each of these waits, at a PDX or SRX and at a write of
// PD_CTRL, SR_CTRL or REF_CTRL.
class PowerWatch {
 public:
  // Cycles allowed past the rule, for the lag of the pins and of the idle
  // count behind the queue and the admission
  static constexpr int64_t SLACK = 8;

  struct Settings {
    bool     pd_enable = true;
    unsigned pd_idle   = 64;
    bool     sr_enable = true;
    unsigned sr_idle   = 4096;
    unsigned postpone  = 8;
  };

  struct Tally {
    uint64_t up_cycles     = 0;  // powered up after initialization
    uint64_t idle_up       = 0;  // of those, idle
    uint64_t pd_off        = 0;  // idle with pd_enable clear
    uint64_t forced        = 0;  // idle with a bank owing more than P
    uint64_t sr_due        = 0;  // idle with self-refresh due
    uint64_t judged        = 0;  // idle and under the rule
    uint64_t excess        = 0;  // NOP cycles past the rule
    uint64_t admitted      = 0;  // past the rule if an admission did not restart the count
    uint64_t power_downs   = 0;
    uint64_t pde_judged    = 0;  // PDE that ended a run under the rule
    uint64_t pde_owed      = 0;  // of those, a refresh owed
    uint64_t pde_open_owed = 0;  // of those, a row open too
    int64_t  pde_latest    = INT64_MIN;  // PDE against the rule without slack
    int64_t  pde_earliest  = INT64_MAX;
  };

  explicit PowerWatch(Env& env) : env_(env) { reset(); }
  PowerWatch(const PowerWatch&) = delete;
  PowerWatch& operator=(const PowerWatch&) = delete;
  ~PowerWatch() { remove(); }

  // Chains env.on_cycle, the channel probe's request hook and the far read
  // hooks, and unchains them on remove
  void install() {
    saved_cycle_  = env_.on_cycle;
    env_.on_cycle = [this] {
      if (saved_cycle_) saved_cycle_();
      sample();
    };
    if (ChannelProbe::active) {
      saved_request_ = ChannelProbe::active->on_request;
      ChannelProbe::active->on_request = [this](unsigned channel, bool write, unsigned bank,
                                                unsigned row, unsigned col) {
        if (saved_request_) saved_request_(channel, write, bank, row, col);
        request(channel);
      };
    }
    for (unsigned port = 0; port < FAR_PORTS; ++port) {
      saved_far_[port] = env_.far(port).on_read;
      env_.far(port).on_read = [this, port](uint64_t sector) {
        if (saved_far_[port]) saved_far_[port](sector);
        far_read(sector);
      };
    }
    installed_  = true;
    judge_from_ = env_.cycle();
  }
  void remove() {
    if (!installed_) return;
    env_.on_cycle = saved_cycle_;
    if (ChannelProbe::active) ChannelProbe::active->on_request = saved_request_;
    for (unsigned port = 0; port < FAR_PORTS; ++port) env_.far(port).on_read = saved_far_[port];
    installed_ = false;
  }

  // A request entering the queue of a channel at this edge
  void request(unsigned channel) {
    Channel& watched = channels_[channel];
    ++watched.queued;
    watched.busy = env_.cycle();
    admitted(channel, env_.cycle());
  }

  // A far read as the far port takes it
  void far_read(uint64_t sector) {
    const unsigned channel = place(sector / SUPERBLOCK_BYTES, env_.set_w()).channel;
    far_open_[channel].push_back(sector);
    event(channel, POWER_FAR, unsigned(sector / SECTOR_BYTES % 32), env_.cycle());
    admitted(channel, env_.cycle());
  }

  // A register write as the test made it
  void note_register(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    bool changed = false;
    if (addr == reg::PD_CTRL && (strb & 0xD) == 0xD) {
      settings_.pd_enable = data & 1;
      settings_.pd_idle   = (data >> 16) & 0x3FF;
      changed             = true;
    }
    if (addr == reg::SR_CTRL && (strb & 0xD) == 0xD) {
      settings_.sr_enable = data & 1;
      settings_.sr_idle   = data >> 16;
      changed             = true;
    }
    if (addr == reg::REF_CTRL && (strb & 1)) {
      settings_.postpone = data & 0xF;
      changed            = true;
    }
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      if (changed) channels_[channel].settled = env_.cycle();
      event(channel, POWER_REG, addr, env_.cycle());
    }
  }

  bool write(uint16_t addr, uint32_t data) {
    const bool done = env_.apb_write(addr, data);
    if (done) note_register(addr, data);
    return done;
  }

  // A reset of the block: settings at their reset values and queues empty
  void reset() {
    settings_ = Settings();
    for (unsigned index = 0; index < CHANNELS; ++index) {
      close(index, DRAM_NOP, -1);
      const Tally kept   = channels_[index].tally;
      channels_[index]   = Channel();
      channels_[index].tally = kept;
      far_open_[index].clear();
    }
    judge_from_ = env_.cycle();
  }

  // No run is judged before this cycle
  void judge_from(int64_t cycle) { judge_from_ = std::max(judge_from_, cycle); }

  const Settings& settings() const { return settings_; }
  const Tally& tally(unsigned channel) const { return channels_[channel].tally; }
  Tally total() const {
    Tally sum;
    for (const Channel& channel : channels_) {
      const Tally& part = channel.tally;
      sum.up_cycles += part.up_cycles;
      sum.idle_up += part.idle_up;
      sum.pd_off += part.pd_off;
      sum.forced += part.forced;
      sum.sr_due += part.sr_due;
      sum.judged += part.judged;
      sum.excess += part.excess;
      sum.admitted += part.admitted;
      sum.power_downs += part.power_downs;
      sum.pde_judged += part.pde_judged;
      sum.pde_owed += part.pde_owed;
      sum.pde_open_owed += part.pde_open_owed;
      sum.pde_latest   = std::max(sum.pde_latest, part.pde_latest);
      sum.pde_earliest = std::min(sum.pde_earliest, part.pde_earliest);
    }
    return sum;
  }
  const std::vector<PowerCase>& cases() const { return cases_; }

  // Far reads of the channel's sectors still open
  bool fill_open(unsigned channel) const { return !far_open_[channel].empty(); }

  // Called when a run is flagged, and again when it ends
  std::function<void(const PowerCase&)> on_flag;
  std::function<void(const PowerCase&)> on_close;

  // Called at every PDE, with whether a refresh was owed and a row open
  std::function<void(unsigned channel, bool owed, bool open)> on_power_down;

  // Runs still open are closed as they stand
  void finish() {
    for (unsigned index = 0; index < CHANNELS; ++index) close(index, DRAM_NOP, -1);
  }

  static const char* command_name(unsigned cmd) {
    static const char* const NAMES[]  = {"NOP",   "ACT",   "RD",  "WR",  "PRE", "PREA",
                                         "REFAB", "REFPB", "PDE", "PDX", "SRE", "SRX"};
    static const char* const EVENTS[] = {"aw", "ar", "far", "fill", "apb"};
    if (cmd >= POWER_AW && cmd <= POWER_REG) return EVENTS[cmd - POWER_AW];
    return cmd < 12 ? NAMES[cmd] : "?";
  }

  static std::string describe(const PowerCase& found) {
    char text[512];
    std::snprintf(text, sizeof text,
                  "channel %u: NOP from %lld, idle from %lld, spacings to %lld, powered up past "
                  "%lld (pd_idle %u, slack %lld, after %s at %lld), ",
                  found.channel, static_cast<long long>(found.run_from),
                  static_cast<long long>(found.idle_from), static_cast<long long>(found.spaced),
                  static_cast<long long>(found.due), found.pd_idle, static_cast<long long>(SLACK),
                  command_name(found.before), static_cast<long long>(found.before_at));
    std::string out = text;
    if (found.ended >= 0)
      std::snprintf(text, sizeof text, "ended by %s at %lld, %lld cycles past the rule",
                    command_name(found.ended_by), static_cast<long long>(found.ended),
                    static_cast<long long>(found.ended - found.due - 1));
    else
      std::snprintf(text, sizeof text, "still open");
    out += text;
    out += "\n    open rows:";
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank)
      if ((found.open >> bank) & 1) out += " " + std::to_string(bank);
    std::snprintf(text, sizeof text, "; debts (P = %d):", found.postpone);
    out += text;
    for (int debt : found.debts) out += " " + std::to_string(debt);
    out += "\n    commands and events:";
    for (const PowerCommand& command : found.commands) {
      out += " ";
      out += command_name(command.cmd);
      if (command.cmd <= DRAM_PRE || command.cmd == DRAM_REFPB || command.cmd == POWER_FAR ||
          command.cmd == POWER_FILL)
        out += "(" + std::to_string(command.detail) + ")";
      if (command.cmd == POWER_REG) {
        std::snprintf(text, sizeof text, "(0x%03x)", command.detail);
        out += text;
      }
      std::snprintf(text, sizeof text, "@%+lld",
                    static_cast<long long>(command.cycle - found.idle_from));
      out += text;
    }
    out += " (cycles from the start of the idle count)";
    return out;
  }

  // The pins were sampled at the edge before the cycle count moved on
  void sample() {
    const int64_t edge = env_.cycle() - 1;
    take_bursts(edge);
    for (unsigned channel = 0; channel < CHANNELS; ++channel) {
      auto& open = far_open_[channel];
      for (auto it = open.begin(); it != open.end();) {
        if (env_.far(0).read_open(*it) || env_.far(1).read_open(*it)) {
          ++it;
          continue;
        }
        event(channel, POWER_FILL, unsigned(*it / SECTOR_BYTES % 32), edge);
        it = open.erase(it);
      }
    }
    for (unsigned index = 0; index < CHANNELS; ++index) sample_channel(index, edge);
  }

 private:
  static constexpr int64_t NEVER = INT64_MIN / 4;
  static constexpr size_t  KEEP  = 160;

  // A host burst waiting for admission, with its sectors on one channel
  struct Waiting {
    uint64_t serial;
    unsigned sectors;
  };

  struct Channel {
    int      queued     = 0;
    int64_t  busy       = NEVER;  // last edge with a request queued
    int64_t  awaited    = NEVER;  // last edge with a burst waiting for admission
    int64_t  beats_end  = NEVER;  // first edge after the data of the last RD or WR
    int64_t  woken      = NEVER;  // last PDX or SRX
    int64_t  settled    = NEVER;  // last write of a power or refresh setting
    int64_t  admitted   = NEVER;  // last end of a wait for admission
    int64_t  powered    = NEVER;  // first edge with o_dram_rst_n high
    unsigned last       = DRAM_NOP;
    int64_t  last_at    = NEVER;
    int64_t  spaced     = NEVER;  // latest end of the spacing of any command
    bool     was_judged = false;
    int64_t  was_due    = 0;
    int      open_case  = -1;
    std::deque<Waiting>      waiting;
    std::deque<PowerCommand> recent;
    Tally    tally;
  };

  int postpone() const { return std::min<int>(int(settings_.postpone), 8); }

  // Earliest PDE or refresh of an idle channel after each command (section
  // 11.4). A REFAB also waits out the t_rfcpb of every REFPB before it.
  static int64_t spacing(unsigned cmd, const DramTiming& timing) {
    switch (cmd) {
      case DRAM_ACT:   return std::max(timing.t_ras, timing.t_rcd);
      case DRAM_RD:    return timing.t_rl + 2;
      case DRAM_WR:    return timing.t_wl + 2;
      case DRAM_PRE:
      case DRAM_PREA:  return timing.t_rp;
      case DRAM_REFAB: return timing.t_rfcab;
      case DRAM_REFPB: return timing.t_rfcpb;
      case DRAM_PDX:   return timing.t_xp;
      case DRAM_SRX:   return timing.t_xs;
      default:         return 0;
    }
  }

  void event(unsigned channel, unsigned kind, unsigned detail, int64_t cycle) {
    Channel& watched = channels_[channel];
    watched.recent.push_back({cycle, kind, detail});
    if (watched.recent.size() > KEEP) watched.recent.pop_front();
    if (watched.open_case >= 0)
      cases_[size_t(watched.open_case)].commands.push_back({cycle, kind, detail});
  }

  // One sector of the oldest waiting burst is admitted
  void admitted(unsigned channel, int64_t cycle) {
    Channel& watched = channels_[channel];
    if (watched.waiting.empty()) return;
    watched.admitted = cycle;
    if (--watched.waiting.front().sectors == 0) watched.waiting.pop_front();
  }

  // New address handshakes, and bursts that completed while waiting
  void take_bursts(int64_t edge) {
    open_serials_.clear();
    for (unsigned port = 0; port < HOST_PORTS; ++port)
      env_.host(port).for_each_open([&](const AxiTxn& txn) {
        open_serials_.push_back(txn.serial);
        if (txn.addr_cycle != edge) return;
        std::array<std::vector<uint64_t>, CHANNELS> sectors;
        for (unsigned beat = 0; beat < txn.beats(); ++beat) {
          const uint64_t sector = beat_address(txn, beat) / SECTOR_BYTES;
          auto& list = sectors[place(sector * SECTOR_BYTES / SUPERBLOCK_BYTES, env_.set_w()).channel];
          if (std::find(list.begin(), list.end(), sector) == list.end()) list.push_back(sector);
        }
        for (unsigned channel = 0; channel < CHANNELS; ++channel) {
          if (sectors[channel].empty()) continue;
          channels_[channel].waiting.push_back({txn.serial, unsigned(sectors[channel].size())});
          event(channel, txn.write ? POWER_AW : POWER_AR, port, edge);
        }
      });
    for (Channel& channel : channels_) {
      auto& waiting = channel.waiting;
      for (auto it = waiting.begin(); it != waiting.end();) {
        if (std::find(open_serials_.begin(), open_serials_.end(), it->serial) !=
            open_serials_.end()) {
          ++it;
          continue;
        }
        channel.admitted = edge;
        it = waiting.erase(it);
      }
      if (!waiting.empty()) channel.awaited = edge;
    }
  }

  void close(unsigned index, unsigned cmd, int64_t edge, unsigned bank = 0) {
    Channel& channel = channels_[index];
    if (channel.open_case < 0) return;
    PowerCase& found = cases_[size_t(channel.open_case)];
    found.ended    = edge;
    found.ended_by = cmd;
    if (edge >= 0 && cmd != DRAM_NOP) found.commands.push_back({edge, cmd, bank});
    channel.open_case = -1;
    if (on_close) on_close(found);
  }

  void sample_channel(unsigned index, int64_t edge) {
    Channel& channel         = channels_[index];
    const DramPins& pins     = env_.dram_pins(index);
    const DramChannel& dram  = env_.dram(index);
    const DramTiming& timing = dram.timing();

    if (!pins.rst_n || dram.in_reset()) {
      close(index, DRAM_NOP, edge);
      const Tally kept = channel.tally;
      channel          = Channel();
      channel.tally    = kept;
      return;
    }
    if (channel.powered == NEVER) channel.powered = edge;

    // queue, data beats and wake-ups
    if (pins.cmd == DRAM_RD || pins.cmd == DRAM_WR) {
      channel.queued    = std::max(0, channel.queued - 1);
      channel.beats_end = edge + spacing(pins.cmd, timing);
    }
    if (channel.queued > 0) channel.busy = edge;
    if (pins.cmd == DRAM_PDX || pins.cmd == DRAM_SRX) channel.woken = edge;

    // The letter of section 11.6 counts from the queue and the data beats
    // alone, and the count through power-down ignores the wake-ups
    const int64_t start     = std::max(judge_from_, channel.powered + int64_t(timing.t_init) + 2);
    const int64_t through   = std::max({channel.busy + 1, channel.beats_end, channel.settled + 1,
                                        start});
    const int64_t idle_from =
        std::max({through, channel.woken + 1, channel.admitted + 1, channel.awaited + 1});

    int most = DRAM_DEBT_MIN;
    bool owed = false;
    uint16_t open = 0;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) {
      most = std::max(most, dram.refresh_debt(bank));
      owed = owed || dram.refresh_debt(bank) >= 1;
      if (dram.bank_open(bank)) open |= uint16_t(1u << bank);
    }

    // the command of this edge ends any run
    if (pins.cmd != DRAM_NOP) {
      if (pins.cmd == DRAM_PDE) {
        ++channel.tally.power_downs;
        if (channel.was_judged) {
          const int64_t against = edge - (channel.was_due - SLACK);
          ++channel.tally.pde_judged;
          channel.tally.pde_owed += owed;
          channel.tally.pde_open_owed += owed && open;
          channel.tally.pde_latest   = std::max(channel.tally.pde_latest, against);
          channel.tally.pde_earliest = std::min(channel.tally.pde_earliest, against);
        }
        if (on_power_down) on_power_down(index, owed, open != 0);
      }
      close(index, pins.cmd, edge, pins.bank);
      channel.recent.push_back({edge, pins.cmd, pins.bank});
      if (channel.recent.size() > KEEP) channel.recent.pop_front();
      channel.last       = pins.cmd;
      channel.last_at    = edge;
      channel.spaced     = std::max(channel.spaced, edge + spacing(pins.cmd, timing));
      channel.was_judged = false;
      return;
    }
    channel.was_judged = false;
    if (dram.power() != DramPower::UP || edge < start) return;
    ++channel.tally.up_cycles;
    if (channel.queued > 0 || edge < through) return;

    // forced refresh, self-refresh due, power-down off
    const bool forced = most > postpone();
    const bool sr_due = settings_.sr_enable && edge + SLACK >= through + int64_t(settings_.sr_idle);
    const bool exempt = !settings_.pd_enable || forced || sr_due;
    if (!exempt && edge > std::max(through + int64_t(settings_.pd_idle), channel.spaced) + SLACK &&
        (edge < idle_from || edge <= std::max(idle_from + int64_t(settings_.pd_idle),
                                              channel.spaced) + SLACK))
      ++channel.tally.admitted;
    if (edge < idle_from) return;
    ++channel.tally.idle_up;
    if (exempt) {
      channel.tally.pd_off += !settings_.pd_enable;
      channel.tally.forced += settings_.pd_enable && forced;
      channel.tally.sr_due += settings_.pd_enable && !forced && sr_due;
      return;
    }
    ++channel.tally.judged;

    const int64_t due = std::max(idle_from + int64_t(settings_.pd_idle), channel.spaced) + SLACK;
    channel.was_judged = true;
    channel.was_due    = due;
    if (edge <= due) return;
    ++channel.tally.excess;
    if (channel.open_case >= 0) return;

    PowerCase found;
    found.channel   = index;
    found.run_from  = channel.last_at + 1;
    found.idle_from = idle_from;
    found.spaced    = channel.spaced;
    found.due       = due;
    found.flagged   = edge;
    found.pd_idle   = settings_.pd_idle;
    found.postpone  = postpone();
    found.before    = channel.last;
    found.before_at = channel.last_at;
    found.open      = open;
    for (unsigned bank = 0; bank < DRAM_BANKS; ++bank) found.debts[bank] = dram.refresh_debt(bank);
    for (const PowerCommand& command : channel.recent)
      if (command.cycle >= idle_from - 64) found.commands.push_back(command);
    channel.open_case = int(cases_.size());
    cases_.push_back(found);
    if (on_flag) on_flag(cases_.back());
  }

  Env&                          env_;
  Settings                      settings_;
  std::array<Channel, CHANNELS> channels_;
  std::vector<PowerCase>        cases_;
  std::vector<uint64_t>         open_serials_;
  int64_t                       judge_from_ = 0;
  bool                          installed_  = false;
  std::function<void()>         saved_cycle_;
  std::function<void(uint64_t)> saved_far_[FAR_PORTS];
  std::function<void(unsigned, bool, unsigned, unsigned, unsigned)> saved_request_;
  std::array<std::vector<uint64_t>, CHANNELS> far_open_;
};

}  // namespace bdz
