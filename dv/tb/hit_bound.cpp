// =============================================================================
// hit_bound.cpp : read hits on a quiet slice held to T_HIT
// =============================================================================

#include "tb/hit_bound.h"

#include <algorithm>
#include <limits>

#include "models/placement.h"
#include "tb/env.h"

namespace bdz {

namespace {

unsigned slice_of(uint64_t sb) { return parity64(sb & ((1ull << SB_BITS) - 1)); }

}  // namespace

// A read is a candidate when every sector is present in a resident
// superblock at its AR handshake. It must be opened before the model sees the
// request, which marks its sectors busy.
void HitBound::opened(const AxiTxn& txn, const std::set<uint64_t>& sectors) {
  unsigned slices = 0;
  for (uint64_t sector : sectors) slices |= 1u << slice_of(superblock_of(sector));

  if (txn.write) {
    write_slices_[key(txn.port, txn.serial)] = slices;
    for (unsigned slice = 0; slice < SLICES; ++slice)
      if ((slices >> slice) & 1) {
        ++slice_writes_[slice];
        slice_written_[slice] = cycle_;
      }
    ++port_writes_[txn.port];
    port_written_[txn.port] = cycle_;
    return;
  }

  Read read{txn.port, txn.serial, txn.addr_cycle};
  read.slices = slices;
  read.at_ar  = terms ? terms() : HitTerms();
  read.earlier.assign(open_reads_[txn.port].begin(), open_reads_[txn.port].end());
  std::map<uint64_t, int64_t> superblocks;
  for (uint64_t sector : sectors) {
    const uint64_t         sb    = superblock_of(sector);
    const unsigned         index = sector_index_of(sector);
    const uint32_t         bit   = 1u << index;
    const SuperblockState* state = ref_.superblock(sb);
    bool present = state && state->resident && state->since < txn.addr_cycle &&
                   !(state->far_open & bit);
    if (present)
      present = (state->present & state->installed & bit) &&
                state->present_since[index] < txn.addr_cycle;
    read.present = read.present && present;
    if (present) superblocks[sb] = state->since;
  }
  read.superblocks.assign(superblocks.begin(), superblocks.end());
  present_reads_ += read.present;
  open_reads_[txn.port].insert(txn.serial);
  open_[key(txn.port, txn.serial)] = read;
}

void HitBound::closed(const AxiTxn& txn, int64_t stalls) {
  const uint64_t name = key(txn.port, txn.serial);
  if (txn.write) {
    auto found = write_slices_.find(name);
    if (found == write_slices_.end()) return;
    for (unsigned slice = 0; slice < SLICES; ++slice)
      if ((found->second >> slice) & 1) {
        --slice_writes_[slice];
        slice_written_[slice] = cycle_;
      }
    --port_writes_[txn.port];
    port_written_[txn.port] = cycle_;
    write_slices_.erase(found);
    return;
  }
  auto found = open_.find(name);
  if (found == open_.end()) return;
  Read read    = found->second;
  read.done    = txn.done_cycle;
  read.stalls  = stalls;
  read.sectors = txn.bound_sectors;
  for (uint8_t resp : txn.rresp) read.okay = read.okay && resp == RESP_OKAY;
  read.writes = port_written_[read.port] >= read.ar;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    if ((read.slices >> slice) & 1) read.writes = read.writes || slice_written_[slice] >= read.ar;
  open_.erase(found);
  open_reads_[txn.port].erase(txn.serial);
  pending_.push_back(read);
}

// Far traffic and maintenance commands mark their slice busy, and open host
// writes their slices and port. A command counts as running until a status
// read shows it idle.
void HitBound::sample(const std::array<bool, SLICES>& far_busy, const ApbDrive& drive,
                      const ApbSense& sense) {
  if (drive.psel && drive.penable && sense.pready) {
    if (drive.pwrite && drive.paddr == reg::MAINT_CMD) maint_busy_ = true;
    if (drive.pwrite && drive.paddr == reg::WAY_PWR_CMD) power_busy_ = true;
    if (!drive.pwrite && drive.paddr == reg::MAINT_STATUS && !(sense.prdata & reg::MAINT_BUSY))
      maint_busy_ = false;
    if (!drive.pwrite && drive.paddr == reg::WAY_PWR_STATUS &&
        !(sense.prdata & reg::WAY_PWR_BUSY))
      power_busy_ = false;
  }
  for (unsigned slice = 0; slice < SLICES; ++slice) {
    if (far_busy[slice] || maint_busy_ || power_busy_) slice_busy_[slice] = cycle_;
    if (slice_writes_[slice]) slice_written_[slice] = cycle_;
  }
  for (unsigned port = 0; port < PORTS; ++port)
    if (port_writes_[port]) port_written_[port] = cycle_;
}

void HitBound::settle(bool all) {
  while (!pending_.empty() && (all || pending_.front().done + SETTLE <= cycle_)) {
    decide(pending_.front());
    pending_.pop_front();
  }
}

// A present read is checked when its slices had no far traffic from T_CH and
// a margin before its AR handshake until now, no host write was open on its
// slices or port while it was, its superblocks stayed, and every earlier read
// of its port that finished first was checked too
void HitBound::decide(const Read& read) {
  const HitTerms now   = terms ? terms() : HitTerms();
  const int64_t  t_hit = std::max(read.at_ar.t_hit, now.t_hit);
  const int64_t  quiet = read.ar - std::max(read.at_ar.t_ch, now.t_ch) - QUIET_MARGIN;

  bool traffic = false, departed = false, behind = false;
  for (unsigned slice = 0; slice < SLICES; ++slice)
    if ((read.slices >> slice) & 1) traffic = traffic || slice_busy_[slice] >= quiet;
  for (const auto& [sb, since] : read.superblocks) {
    const SuperblockState* state = ref_.superblock(sb);
    departed = departed || !state || !state->resident || state->since != since;
  }
  for (uint64_t serial : read.earlier) {
    if (open_reads_[read.port].count(serial)) continue;
    auto found = results_.find(key(read.port, serial));
    behind = behind || found == results_.end() ||
             (!found->second.checked && found->second.done <= read.done);
  }

  const bool candidate = read.present && read.done >= 0;
  const bool checked   = candidate && read.okay && !traffic && !read.writes && !departed && !behind;
  results_[key(read.port, read.serial)] = Result{read.done, checked};
  if (candidate && !checked) {
    failed_ += !read.okay;
    far_traffic_ += read.okay && traffic;
    written_ += read.okay && !traffic && read.writes;
    departed_ += read.okay && !traffic && !read.writes && departed;
    behind_ += read.okay && !traffic && !read.writes && !departed;
  }
  if (!checked) return;

  const int64_t windows = (int64_t(read.sectors) + RETURN_BUFFER - 1) / RETURN_BUFFER;
  const int64_t bound   = std::max<int64_t>(1, windows) * (t_hit + 2 * RETURN_BUFFER);
  const int64_t latency = read.done - read.ar;
  ++checked_;
  checker_.check(latency <= bound + read.stalls,
                 "host %u: read hit on a quiet slice (AR at %lld) took %lld cycles, over its "
                 "bound of %lld with %u sectors open on its port and %lld cycles of a ready "
                 "held low (section 10.5)",
                 read.port, static_cast<long long>(read.ar), static_cast<long long>(latency),
                 static_cast<long long>(bound), read.sectors,
                 static_cast<long long>(read.stalls));
  const double fraction = double(latency) / double(bound);
  if (fraction > worst_fraction_ || worst_latency_ < 0) {
    worst_fraction_ = fraction;
    worst_latency_  = latency;
    worst_bound_    = bound;
    worst_at_       = read.ar;
  }
}

// A reset ends every open burst and leaves nothing waiting for far memory
void HitBound::forget() {
  open_.clear();
  write_slices_.clear();
  for (auto& reads : open_reads_) reads.clear();
  pending_.clear();
  results_.clear();
  slice_writes_ = {};
  port_writes_  = {};
  slice_busy_.fill(std::numeric_limits<int64_t>::min() / 2);
  slice_written_.fill(cycle_);
  port_written_.fill(cycle_);
  maint_busy_ = false;
  power_busy_ = false;
}

void HitBound::report() {
  settle(true);
  checker_.note("T_HIT: %llu read hits on a quiet slice checked of %llu reads present at their "
                "AR, largest %lld cycles = %.3f of its bound %lld (AR at %lld, section 10.5). "
                "Left out: %llu far traffic, %llu host writes, %llu departures, %llu behind an "
                "unchecked read, %llu errors",
                static_cast<unsigned long long>(checked_),
                static_cast<unsigned long long>(present_reads_),
                static_cast<long long>(worst_latency_), worst_fraction_,
                static_cast<long long>(worst_bound_), static_cast<long long>(worst_at_),
                static_cast<unsigned long long>(far_traffic_),
                static_cast<unsigned long long>(written_),
                static_cast<unsigned long long>(departed_),
                static_cast<unsigned long long>(behind_),
                static_cast<unsigned long long>(failed_));
}

}  // namespace bdz
