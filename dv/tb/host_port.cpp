// =============================================================================
// host_port.cpp : AXI4 manager model of one host port
// =============================================================================

#include "tb/host_port.h"

namespace bdz {

HostPort::HostPort(unsigned index, Checker& checker, const int64_t& cycle, uint64_t seed)
    : index_(index), checker_(checker), cycle_(cycle), random_(seed) {}

void HostPort::queue(const TxnPtr& txn) {
  txn->port = index_;
  (txn->write ? aw_queue_ : ar_queue_).push_back(txn);
}

bool HostPort::idle() const {
  return aw_queue_.empty() && ar_queue_.empty() && w_queue_.empty() && !aw_current_ &&
         !ar_current_ && open_reads_ == 0 && open_writes_ == 0;
}

void HostPort::for_each_open(const std::function<void(const AxiTxn&)>& visit) const {
  for (const auto& [id, list] : reads_)
    for (const TxnPtr& txn : list) visit(*txn);
  for (const auto& [id, list] : writes_)
    for (const TxnPtr& txn : list) visit(*txn);
}

void HostPort::reset() {
  aw_queue_.clear();
  ar_queue_.clear();
  w_queue_.clear();
  aw_current_.reset();
  ar_current_.reset();
  w_presenting_ = false;
  reads_.clear();
  writes_.clear();
  open_reads_  = 0;
  open_writes_ = 0;
  r_waiting_   = false;
  b_waiting_   = false;
  drive_       = HostDrive();
}

// =============================================================================
// Clock edge
// =============================================================================

void HostPort::edge(const HostSense& sense) {
  check_hold(sense);

  // address handshakes
  if (drive_.awvalid && sense.awready) {
    aw_current_->addr_cycle = cycle_;
    writes_[aw_current_->id].push_back(aw_current_);
    if (on_address) on_address(*aw_current_);
    aw_current_.reset();
  }
  if (drive_.arvalid && sense.arready) {
    ar_current_->addr_cycle = cycle_;
    reads_[ar_current_->id].push_back(ar_current_);
    if (on_address) on_address(*ar_current_);
    ar_current_.reset();
  }

  // write data
  if (drive_.wvalid && sense.wready) {
    TxnPtr txn = w_queue_.front();
    if (++txn->beats_sent == txn->beats()) {
      txn->last_w_cycle = cycle_;
      w_queue_.pop_front();
    }
    w_presenting_ = false;
  }

  // responses
  if (sense.rvalid && drive_.rready) take_read_beat(sense);
  if (sense.bvalid && !b_waiting_) {
    auto found = writes_.find(sense.bid);
    const bool known = found != writes_.end() && !found->second.empty();
    checker_.check(known, "host %u: BVALID with ID 0x%02x and no write open", index_, sense.bid);
    if (known) {
      const AxiTxn& txn = *found->second.front();
      checker_.check(txn.last_w_cycle >= 0 && txn.last_w_cycle < cycle_,
                     "host %u: B for ID 0x%02x before the last W beat was accepted", index_,
                     sense.bid);
    }
  }
  if (sense.bvalid && drive_.bready) take_response(sense);

  r_waiting_ = sense.rvalid && !drive_.rready;
  b_waiting_ = sense.bvalid && !drive_.bready;
  last_      = sense;
  advance();
}

// VALID and payload of R and B must hold until READY
void HostPort::check_hold(const HostSense& sense) {
  if (r_waiting_) {
    const bool held = sense.rvalid && sense.rid == last_.rid && sense.rdata == last_.rdata &&
                      sense.rresp == last_.rresp && sense.rlast == last_.rlast;
    checker_.check(held, "host %u: R changed or dropped before RREADY (ID 0x%02x)", index_,
                   last_.rid);
  }
  if (b_waiting_) {
    const bool held = sense.bvalid && sense.bid == last_.bid && sense.bresp == last_.bresp;
    checker_.check(held, "host %u: B changed or dropped before BREADY (ID 0x%02x)", index_,
                   last_.bid);
  }
}

void HostPort::take_read_beat(const HostSense& sense) {
  auto found = reads_.find(sense.rid);
  if (!checker_.check(found != reads_.end() && !found->second.empty(),
                      "host %u: R beat with ID 0x%02x and no read open", index_, sense.rid))
    return;
  TxnPtr txn = found->second.front();
  const unsigned beat = txn->rdata.size();
  if (beat == 0) txn->first_cycle = cycle_;
  txn->rdata.push_back(sense.rdata);
  txn->rresp.push_back(sense.rresp);
  const bool last = beat + 1 == txn->beats();
  checker_.check(sense.rlast == last, "host %u: RLAST %d on beat %u of %u (ID 0x%02x addr 0x%llx)",
                 index_, sense.rlast, beat, txn->beats(), sense.rid,
                 static_cast<unsigned long long>(txn->addr));
  if (!last) return;
  found->second.pop_front();
  --open_reads_;
  txn->done       = true;
  txn->done_cycle = cycle_;
  if (on_complete) on_complete(*txn);
}

void HostPort::take_response(const HostSense& sense) {
  auto found = writes_.find(sense.bid);
  if (found == writes_.end() || found->second.empty()) return;
  TxnPtr txn = found->second.front();
  found->second.pop_front();
  --open_writes_;
  txn->bresp      = sense.bresp;
  txn->done       = true;
  txn->done_cycle = cycle_;
  if (on_complete) on_complete(*txn);
}

// =============================================================================
// Next cycle's drive
// =============================================================================

void HostPort::advance() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);

  if (!aw_current_ && !aw_queue_.empty() && open_writes_ < timing_.max_writes &&
      chance(random_) < timing_.addr_rate) {
    aw_current_ = aw_queue_.front();
    aw_queue_.pop_front();
    ++open_writes_;
    w_queue_.push_back(aw_current_);
  }
  drive_.awvalid = static_cast<bool>(aw_current_);
  if (aw_current_) {
    drive_.awid    = aw_current_->id;
    drive_.awaddr  = aw_current_->addr;
    drive_.awlen   = aw_current_->len;
    drive_.awsize  = aw_current_->size;
    drive_.awburst = aw_current_->burst;
    drive_.awlock  = aw_current_->lock;
    drive_.awcache = aw_current_->cache;
    drive_.awuser  = aw_current_->user;
  }

  if (!ar_current_ && !ar_queue_.empty() && open_reads_ < timing_.max_reads &&
      chance(random_) < timing_.addr_rate) {
    ar_current_ = ar_queue_.front();
    ar_queue_.pop_front();
    ++open_reads_;
  }
  drive_.arvalid = static_cast<bool>(ar_current_);
  if (ar_current_) {
    drive_.arid    = ar_current_->id;
    drive_.araddr  = ar_current_->addr;
    drive_.arlen   = ar_current_->len;
    drive_.arsize  = ar_current_->size;
    drive_.arburst = ar_current_->burst;
    drive_.arlock  = ar_current_->lock;
    drive_.arcache = ar_current_->cache;
    drive_.aruser  = ar_current_->user;
  }

  if (!w_presenting_ && !w_queue_.empty() && chance(random_) < timing_.data_rate) {
    const AxiTxn& txn = *w_queue_.front();
    drive_.wdata  = txn.wdata[txn.beats_sent];
    drive_.wstrb  = txn.wstrb[txn.beats_sent];
    drive_.wlast  = txn.beats_sent + 1 == txn.beats();
    w_presenting_ = true;
  }
  drive_.wvalid = w_presenting_;

  drive_.rready = chance(random_) < timing_.rready_rate;
  drive_.bready = chance(random_) < timing_.bready_rate;
}

}  // namespace bdz
