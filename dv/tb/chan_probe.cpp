// =============================================================================
// chan_probe.cpp : channel requests held to T_CH, queue to column
// =============================================================================

#include "tb/chan_probe.h"

#include <algorithm>
#include <cstdlib>

#include "models/dram_model.h"

namespace bdz {

ChannelProbe* ChannelProbe::active = nullptr;

// The channel is the index of the generate block in the instance path
int ChannelProbe::attach(const std::string& path) {
  const char*  name  = "g_chan[";
  const size_t found = path.find(name);
  if (found == std::string::npos) return -1;
  const int channel = std::atoi(path.c_str() + found + std::string(name).size());
  if (channel < 0 || channel >= int(CHANNELS)) return -1;
  channel_of_.push_back(channel);
  return static_cast<int>(channel_of_.size() - 1);
}

void ChannelProbe::event(int handle, int kind, unsigned code, unsigned bank, unsigned row,
                         unsigned col) {
  if (handle < 0 || handle >= int(channel_of_.size())) return;
  const unsigned index   = unsigned(channel_of_[handle]);
  Channel&       channel = channels_[index];
  switch (kind) {
    case EVENT_COMMAND:
      if (code == DRAM_ACT) channel.open_row[bank & (BANKS - 1)] = row;
      if (code == DRAM_RD || code == DRAM_WR) column(index, code == DRAM_WR, bank, col);
      if (code == DRAM_RD) channel.owed += DRAM_BEATS;
      break;

    // A request taken before the DRAM initialization ended may wait t_init
    // more, and read beats already owed to the slice may hold it up
    case EVENT_REQUEST: {
      const int64_t init = DramTiming().t_init + 2;
      Request request{cycle_, bound ? bound() : 0, channel.refused, channel.owed};
      if (cycle_ < release_ + init) request.allowance += init;
      channel.queued[key(code & 1, bank, row, col)].push_back(request);
      if (on_request) on_request(index, code & 1, bank, row, col);
      break;
    }
    case EVENT_REFUSED:
      ++channel.refused;
      break;
    case EVENT_BEAT:
      channel.owed = std::max<int64_t>(0, channel.owed - 1);
      break;
    default:
      checker_.check(false, "channel probe: unknown event %d", kind);
  }
}

// Requests that share direction, bank, row and column are served in the order
// in which they entered, so the oldest one owns the command
void ChannelProbe::column(unsigned index, bool write, unsigned bank, unsigned col) {
  Channel&       channel = channels_[index];
  const unsigned row     = channel.open_row[bank & (BANKS - 1)];
  auto found = channel.queued.find(key(write, bank, row, col));
  if (found == channel.queued.end() || found->second.empty()) {
    ++unmatched_;
    checker_.check(false, "channel %u: %s bank %u row 0x%03x col %u with no request queued for it",
                   index, write ? "WR" : "RD", bank, row, col);
    return;
  }
  const Request request = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) channel.queued.erase(found);

  const int64_t wait  = cycle_ - request.accepted;
  const int64_t t_ch  = std::max(request.bound, bound ? bound() : 0);
  const int64_t limit = t_ch + int64_t(channel.refused - request.refused_base) + request.allowance;
  ++checked_;
  most_allowed_ = std::max(most_allowed_, limit - t_ch);
  if (!request.reported)
    checker_.check(wait <= limit,
                   "channel %u: %s bank %u row 0x%03x col %u came %lld cycles after its request "
                   "(taken at %lld), over T_CH of %lld and %lld cycles of read beats held back",
                   index, write ? "WR" : "RD", bank, row, col, static_cast<long long>(wait),
                   static_cast<long long>(request.accepted), static_cast<long long>(t_ch),
                   static_cast<long long>(limit - t_ch));
  const double fraction = t_ch > 0 ? double(wait) / double(t_ch) : 0;
  if (fraction > worst_fraction_ || worst_wait_ < 0) {
    worst_fraction_ = fraction;
    worst_wait_     = wait;
    worst_bound_    = t_ch;
    worst_channel_  = index;
    worst_at_       = cycle_;
  }
}

int64_t ChannelProbe::limit(const Channel& channel, const Request& request) {
  const int64_t t_ch = std::max(request.bound, bound ? bound() : 0);
  return t_ch + int64_t(channel.refused - request.refused_base) + request.allowance;
}

// Requests still queued past their limit fail once, while they wait
void ChannelProbe::sweep() {
  for (unsigned index = 0; index < CHANNELS; ++index) {
    Channel& channel = channels_[index];
    for (auto& [code, queue] : channel.queued) {
      for (Request& request : queue) {
        if (request.reported || cycle_ - request.accepted <= limit(channel, request)) continue;
        request.reported = true;
        checker_.check(false,
                       "channel %u: %s bank %u row 0x%03x col %u queued for %lld cycles with no "
                       "column command (taken at %lld), over its limit of %lld",
                       index, (code >> 40) ? "write" : "read", unsigned(code >> 32) & 15,
                       unsigned(code >> 8) & 0xFFFFFF, unsigned(code & 0xFF),
                       static_cast<long long>(cycle_ - request.accepted),
                       static_cast<long long>(request.accepted),
                       static_cast<long long>(limit(channel, request)));
      }
    }
  }
}

// A reset drops every queued request
void ChannelProbe::forget(int64_t release) {
  for (Channel& channel : channels_) channel = Channel();
  release_ = release;
}

void ChannelProbe::report(bool netlist) {
  if (netlist) {
    std::printf("[%8lld] T_CH check skipped: the netlist has no channel scheduler to probe\n",
                static_cast<long long>(cycle_));
    return;
  }
  sweep();
  std::vector<bool> seen(CHANNELS, false);
  for (int channel : channel_of_) seen[channel] = true;
  const unsigned bound_to = unsigned(std::count(seen.begin(), seen.end(), true));
  checker_.check(bound_to == CHANNELS, "channel probe bound to %u of %u schedulers", bound_to,
                 CHANNELS);
  size_t still = 0;
  for (const Channel& channel : channels_)
    for (const auto& entry : channel.queued) still += entry.second.size();
  checker_.note("T_CH: %llu channel requests checked, largest wait %lld cycles = %.3f of T_CH "
                "%lld (channel %u, command at %lld), %zu still queued, %llu commands unmatched, "
                "at most %lld cycles allowed for read beats and initialization (section 10.5)",
                static_cast<unsigned long long>(checked_), static_cast<long long>(worst_wait_),
                worst_fraction_, static_cast<long long>(worst_bound_), worst_channel_,
                static_cast<long long>(worst_at_), still,
                static_cast<unsigned long long>(unmatched_),
                static_cast<long long>(most_allowed_));
}

}  // namespace bdz

// =============================================================================
// DPI
// =============================================================================

extern "C" int bdz_chan_probe_attach(const char* path) {
  return bdz::ChannelProbe::active ? bdz::ChannelProbe::active->attach(path) : -1;
}

extern "C" void bdz_chan_probe_event(int handle, int kind, int code, int bank, int row, int col) {
  if (!bdz::ChannelProbe::active) return;
  bdz::ChannelProbe::active->event(handle, kind, unsigned(code), unsigned(bank), unsigned(row),
                                   unsigned(col));
}
