// =============================================================================
// axi.h : AXI4 transactions and burst address arithmetic
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <utility>
#include <vector>

namespace bdz {

constexpr unsigned BEAT_BYTES = 32;

constexpr uint8_t BURST_FIXED = 0;
constexpr uint8_t BURST_INCR  = 1;
constexpr uint8_t BURST_WRAP  = 2;

constexpr uint8_t RESP_OKAY   = 0;
constexpr uint8_t RESP_EXOKAY = 1;
constexpr uint8_t RESP_SLVERR = 2;

using Beat = std::array<uint8_t, BEAT_BYTES>;

// =============================================================================
// Transaction
// =============================================================================

struct AxiTxn {
  bool     write = false;
  uint8_t  id    = 0;
  uint64_t addr  = 0;
  uint8_t  len   = 0;
  uint8_t  size  = 5;
  uint8_t  burst = BURST_INCR;
  bool     lock  = false;
  uint8_t  cache = 0;
  uint8_t  user  = 0;

  // write payload, one entry per beat
  std::vector<Beat>     wdata;
  std::vector<uint32_t> wstrb;

  // results
  std::vector<Beat>    rdata;
  std::vector<uint8_t> rresp;
  uint8_t              bresp = 0;

  // life
  uint64_t serial       = 0;
  unsigned port         = 0;
  int64_t  addr_cycle   = -1;
  int64_t  first_cycle  = -1;
  int64_t  last_w_cycle = -1;
  int64_t  done_cycle   = -1;
  unsigned beats_sent   = 0;
  unsigned bound_sectors = 0;
  int64_t  stall_base   = 0;
  bool     done         = false;
  bool     may_fail     = false;  // an error response is checked by the test itself
  std::vector<std::pair<uint64_t, uint64_t>> versions;

  std::function<void(AxiTxn&)> on_done;

  unsigned beats() const { return unsigned(len) + 1; }
};

using TxnPtr = std::shared_ptr<AxiTxn>;

// =============================================================================
// Burst arithmetic
// =============================================================================

// Address of beat i (AXI4 rules for FIXED, INCR and WRAP)
inline uint64_t beat_address(const AxiTxn& txn, unsigned beat) {
  const uint64_t bytes   = 1ull << txn.size;
  const uint64_t aligned = txn.addr & ~(bytes - 1);
  if (txn.burst == BURST_FIXED || beat == 0) return txn.addr;
  if (txn.burst == BURST_INCR) return aligned + beat * bytes;
  const uint64_t span  = bytes * txn.beats();
  const uint64_t lower = txn.addr & ~(span - 1);
  return lower + ((txn.addr - lower + beat * bytes) % span);
}

// Byte lanes that beat i carries, as a 32-bit mask
inline uint32_t beat_lanes(const AxiTxn& txn, unsigned beat) {
  const uint64_t address = beat_address(txn, beat);
  const uint64_t bytes   = 1ull << txn.size;
  const unsigned low     = address % BEAT_BYTES;
  const unsigned high    = ((address & ~(bytes - 1)) % BEAT_BYTES) + bytes - 1;
  uint32_t lanes = 0;
  for (unsigned lane = low; lane <= high; ++lane) lanes |= 1u << lane;
  return lanes;
}

// Visit every byte a beat moves: visit(byte address, lane)
template <typename Visit>
inline void for_each_byte(const AxiTxn& txn, unsigned beat, uint32_t lanes, Visit visit) {
  const uint64_t base = beat_address(txn, beat) & ~uint64_t(BEAT_BYTES - 1);
  for (unsigned lane = 0; lane < BEAT_BYTES; ++lane)
    if ((lanes >> lane) & 1) visit(base + lane, lane);
}

}  // namespace bdz
