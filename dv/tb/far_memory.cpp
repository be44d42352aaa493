// =============================================================================
// far_memory.cpp : AXI4 subordinate model of DDR5 far memory
// =============================================================================

#include "tb/far_memory.h"

namespace bdz {

// =============================================================================
// Image
// =============================================================================

Sector FarImage::pattern(uint64_t sector_addr) {
  Sector data;
  for (unsigned word = 0; word < 8; ++word) {
    uint64_t value = (sector_addr + 8 * word) * 0x9E3779B97F4A7C15ull;
    value ^= value >> 29;
    value *= 0xBF58476D1CE4E5B9ull;
    value ^= value >> 32;
    for (unsigned lane = 0; lane < 8; ++lane) data[8 * word + lane] = value >> (8 * lane);
  }
  return data;
}

Sector FarImage::read(uint64_t sector_addr) const {
  auto found = sectors_.find(sector_addr);
  return found == sectors_.end() ? pattern(sector_addr) : found->second;
}

void FarImage::write(uint64_t sector_addr, const Sector& data, uint64_t mask) {
  auto found = sectors_.find(sector_addr);
  if (found == sectors_.end()) found = sectors_.emplace(sector_addr, pattern(sector_addr)).first;
  for (unsigned index = 0; index < 64; ++index)
    if ((mask >> index) & 1) found->second[index] = data[index];
}

bool FarImage::poisoned(uint64_t sector_addr, unsigned beat) const {
  auto found = poison_.find(sector_addr);
  return found != poison_.end() && ((found->second >> beat) & 1);
}

void FarImage::set_poison(uint64_t sector_addr, unsigned beat, bool poison) {
  uint8_t& bits = poison_[sector_addr];
  bits = poison ? (bits | (1u << beat)) : (bits & ~(1u << beat));
}

// =============================================================================
// Model
// =============================================================================

FarMemory::FarMemory(unsigned index, FarImage& image, Checker& checker, const int64_t& cycle,
                     uint64_t seed)
    : index_(index), image_(image), checker_(checker), cycle_(cycle), random_(seed) {}

void FarMemory::reset() {
  reads_.clear();
  writes_.clear();
  write_ids_.clear();
  w_beats_.clear();
  r_current_  = -1;
  b_current_  = -1;
  aw_waiting_ = false;
  w_waiting_  = false;
  ar_waiting_ = false;
  drive_      = FarDrive();
}

unsigned FarMemory::latency() {
  std::uniform_int_distribution<unsigned> pick(settings_.latency_min, settings_.latency_max);
  return pick(random_);
}

void FarMemory::edge(const FarSense& sense) {
  check_hold(sense);

  if (sense.arvalid && drive_.arready) accept_read(sense);
  if (sense.awvalid && drive_.awready) accept_write(sense);
  if (sense.wvalid && drive_.wready) {
    w_beats_.push_back(WBeat{sense.wdata, sense.wstrb, sense.wlast, sense.wuser});
    ++stats_.write_beats;
    if (sense.wuser) ++stats_.poisoned_beats;
  }
  attach_beats();
  if (!w_beats_.empty()) {
    checker_.check(false, "far %u: W beat accepted ahead of its AW", index_);
    w_beats_.clear();
  }

  // read data
  if (drive_.rvalid && sense.rready) {
    Read& read = reads_.at(static_cast<uint8_t>(r_current_));
    read.failed = read.failed || drive_.rresp != RESP_OKAY || drive_.ruser;
    if (++read.beat == 2) {
      if (on_read_done) on_read_done(read.addr, read.accepted, !read.failed);
      reads_.erase(static_cast<uint8_t>(r_current_));
      r_current_ = -1;
    }
    drive_.rvalid = false;
  }

  // write response
  if (drive_.bvalid && sense.bready) {
    for (auto it = writes_.begin(); it != writes_.end(); ++it) {
      if (it->id != b_current_) continue;
      write_ids_.erase(it->id);
      writes_.erase(it);
      break;
    }
    b_current_    = -1;
    drive_.bvalid = false;
  }

  aw_waiting_ = sense.awvalid && !drive_.awready;
  w_waiting_  = sense.wvalid && !drive_.wready;
  ar_waiting_ = sense.arvalid && !drive_.arready;
  last_       = sense;
  advance();
}

// VALID and payload of AW, W and AR must hold until READY
void FarMemory::check_hold(const FarSense& sense) {
  if (aw_waiting_) {
    const bool held = sense.awvalid && sense.awid == last_.awid && sense.awaddr == last_.awaddr &&
                      sense.awlen == last_.awlen && sense.awsize == last_.awsize &&
                      sense.awburst == last_.awburst;
    checker_.check(held, "far %u: AW changed or dropped before AWREADY", index_);
  }
  if (w_waiting_) {
    const bool held = sense.wvalid && sense.wdata == last_.wdata && sense.wstrb == last_.wstrb &&
                      sense.wlast == last_.wlast && sense.wuser == last_.wuser;
    checker_.check(held, "far %u: W changed or dropped before WREADY", index_);
  }
  if (ar_waiting_) {
    const bool held = sense.arvalid && sense.arid == last_.arid && sense.araddr == last_.araddr &&
                      sense.arlen == last_.arlen && sense.arsize == last_.arsize &&
                      sense.arburst == last_.arburst;
    checker_.check(held, "far %u: AR changed or dropped before ARREADY", index_);
  }
}

void FarMemory::accept_read(const FarSense& sense) {
  checker_.check(sense.arlen == 1 && sense.arsize == 5 && sense.arburst == BURST_INCR,
                 "far %u: read ID %u is not one sector (len %u size %u burst %u)", index_,
                 sense.arid, sense.arlen, sense.arsize, sense.arburst);
  checker_.check(sense.araddr % 64 == 0, "far %u: read address 0x%llx not sector aligned", index_,
                 static_cast<unsigned long long>(sense.araddr));
  checker_.check(!reads_.count(sense.arid), "far %u: read ID %u reused while outstanding", index_,
                 sense.arid);
  checker_.check(reads_.size() < settings_.max_reads, "far %u: more than %u reads outstanding",
                 index_, settings_.max_reads);

  // a read must not meet a write of its sector that is still open
  const uint64_t sector = sense.araddr & ~uint64_t(63);
  for (const Write& write : writes_) {
    const bool overlap = sector >= write.addr && sector < write.addr + 32ull * write.beats;
    checker_.check(!overlap, "far %u: read of 0x%llx while write ID %u to it is open", index_,
                   static_cast<unsigned long long>(sector), write.id);
  }

  const unsigned fixed = read_latency ? read_latency(sector) : 0;
  Read read{sense.arid, sector, cycle_ + (fixed ? fixed : latency())};
  read.accepted = cycle_;
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  read.error  = chance(random_) < settings_.read_slverr;
  read.poison = chance(random_) < settings_.read_poison;
  auto failing = failing_reads_.find(sector);
  if (failing != failing_reads_.end()) {
    (failing->second ? read.poison : read.error) = true;
    failing_reads_.erase(failing);
  }
  reads_[sense.arid] = read;
  ++stats_.reads;
  stats_.peak_reads = std::max<unsigned>(stats_.peak_reads, reads_.size());
  if (on_read_accept) on_read_accept(sector);
  if (on_read) on_read(sector);
}

void FarMemory::accept_write(const FarSense& sense) {
  const unsigned beats = unsigned(sense.awlen) + 1;
  checker_.check(sense.awsize == 5 && sense.awburst == BURST_INCR && beats % 2 == 0 &&
                     beats >= 2 && beats <= 8,
                 "far %u: write ID %u is not 1 to 4 sectors (len %u size %u burst %u)", index_,
                 sense.awid, sense.awlen, sense.awsize, sense.awburst);
  checker_.check(sense.awaddr % 64 == 0 && (sense.awaddr & 2047) + 32 * beats <= 2048,
                 "far %u: write at 0x%llx unaligned or leaving its superblock", index_,
                 static_cast<unsigned long long>(sense.awaddr));
  checker_.check(!write_ids_.count(sense.awid), "far %u: write ID %u reused while outstanding",
                 index_, sense.awid);
  checker_.check(writes_.size() < settings_.max_writes, "far %u: more than %u writes outstanding",
                 index_, settings_.max_writes);

  // the manager holds a write while a read of the same sector is open
  for (const auto& [id, read] : reads_) {
    const bool overlap = read.addr >= sense.awaddr && read.addr < sense.awaddr + 32ull * beats;
    checker_.check(!overlap, "far %u: write to 0x%llx while read ID %u of it is open", index_,
                   static_cast<unsigned long long>(read.addr), id);
  }

  Write write{sense.awid, sense.awaddr, beats};
  writes_.push_back(write);
  write_ids_.insert(sense.awid);
  ++stats_.write_bursts;
  stats_.peak_writes = std::max<unsigned>(stats_.peak_writes, writes_.size());
}

// W beats follow AW order; beats may arrive before their AW
void FarMemory::attach_beats() {
  for (Write& write : writes_) {
    while (write.data.size() < write.beats && !w_beats_.empty()) {
      const WBeat& beat = w_beats_.front();
      const bool last = write.data.size() + 1 == write.beats;
      checker_.check(beat.last == last, "far %u: WLAST %d on beat %zu of write ID %u", index_,
                     beat.last, write.data.size(), write.id);
      write.data.push_back(beat.data);
      write.strb.push_back(beat.strb);
      write.poison.push_back(beat.poison);
      w_beats_.pop_front();
      if (write.data.size() == write.beats)
        write.ready = cycle_ + (settings_.write_latency ? settings_.write_latency : latency() / 2);
    }
    if (w_beats_.empty()) break;
  }
}

bool FarMemory::read_open(uint64_t sector_addr) const {
  for (const auto& [id, read] : reads_)
    if (read.addr == sector_addr) return true;
  return false;
}

// Returns true when the burst meets a sector set to fail
bool FarMemory::finish_write(Write& write) {
  bool failed = false;
  for (unsigned sector = 0; sector < write.beats / 2; ++sector) {
    Sector data{};
    uint64_t mask = 0;
    uint8_t poison = 0;
    for (unsigned half = 0; half < 2; ++half) {
      const unsigned beat = 2 * sector + half;
      for (unsigned lane = 0; lane < BEAT_BYTES; ++lane) {
        data[32 * half + lane] = write.data[beat][lane];
        if ((write.strb[beat] >> lane) & 1) mask |= 1ull << (32 * half + lane);
      }
      if (write.poison[beat]) poison |= 1u << half;
    }
    const uint64_t address = write.addr + 64ull * sector;
    if (failing_writes_.erase(address)) failed = true;
    if (on_write) on_write(address, data, mask, poison);
    image_.write(address, data, mask);
    for (unsigned half = 0; half < 2; ++half)
      if (write.strb[2 * sector + half] != 0)
        image_.set_poison(address, half, write.poison[2 * sector + half]);
    ++stats_.write_sectors;
  }
  return failed;
}

// =============================================================================
// Next cycle's drive
// =============================================================================

void FarMemory::advance() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);

  drive_.arready = reads_.size() < 255 && chance(random_) < settings_.arready_rate;
  drive_.awready = chance(random_) < settings_.awready_rate;
  drive_.wready  = chance(random_) < settings_.wready_rate;

  // read data: any ready read, in no particular order across IDs, and with
  // interleaving a new beat may come from another read
  if (!drive_.rvalid && (r_current_ < 0 || settings_.interleave)) {
    std::vector<uint8_t> ready;
    for (const auto& [id, read] : reads_)
      if (read.ready <= cycle_) ready.push_back(id);
    if (!ready.empty()) {
      std::uniform_int_distribution<size_t> pick(0, ready.size() - 1);
      r_current_ = ready[pick(random_)];
    }
  }
  if (!drive_.rvalid && r_current_ >= 0 && chance(random_) < settings_.rvalid_rate) {
    Read& read = reads_.at(static_cast<uint8_t>(r_current_));
    if (!read.sampled) {
      read.data    = image_.read(read.addr);
      read.sampled = true;
    }
    drive_.rvalid = true;
    drive_.rid    = read.id;
    std::copy(read.data.begin() + 32 * read.beat, read.data.begin() + 32 * read.beat + 32,
              drive_.rdata.begin());
    drive_.rresp = read.error ? RESP_SLVERR : RESP_OKAY;
    drive_.ruser = read.poison || image_.poisoned(read.addr, read.beat);
    drive_.rlast = read.beat == 1;
  }

  // write response: any write whose data is complete and whose time has come
  if (!drive_.bvalid && b_current_ < 0) {
    std::vector<size_t> ready;
    for (size_t slot = 0; slot < writes_.size(); ++slot)
      if (writes_[slot].ready >= 0 && writes_[slot].ready <= cycle_) ready.push_back(slot);
    if (!ready.empty() && chance(random_) < settings_.bvalid_rate) {
      std::uniform_int_distribution<size_t> pick(0, ready.size() - 1);
      Write& write = writes_[ready[pick(random_)]];
      const bool failed = finish_write(write);
      b_current_    = write.id;
      drive_.bvalid = true;
      drive_.bid    = write.id;
      drive_.bresp  = failed || chance(random_) < settings_.write_slverr ? RESP_SLVERR : RESP_OKAY;
      if (on_response) on_response(write.addr, write.beats, drive_.bresp);
    }
  }
}

}  // namespace bdz
