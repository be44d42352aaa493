// =============================================================================
// traffic.cpp : directed and random AXI4 transactions
// =============================================================================

#include "tb/env.h"

namespace bdz {

namespace {

uint64_t next_serial = 1;

void fill_write(AxiTxn& txn, std::mt19937_64& random, bool sparse) {
  txn.wdata.resize(txn.beats());
  txn.wstrb.resize(txn.beats());
  for (unsigned beat = 0; beat < txn.beats(); ++beat) {
    for (uint8_t& byte : txn.wdata[beat]) byte = random();
    const uint32_t lanes = beat_lanes(txn, beat);
    txn.wstrb[beat] = sparse ? lanes & static_cast<uint32_t>(random()) : lanes;
  }
}

}  // namespace

TxnPtr make_write(uint64_t addr, unsigned len, unsigned size, uint8_t burst, uint8_t id,
                  uint8_t cache, std::mt19937_64& random) {
  auto txn    = std::make_shared<AxiTxn>();
  txn->write  = true;
  txn->id     = id;
  txn->addr   = addr;
  txn->len    = len;
  txn->size   = size;
  txn->burst  = burst;
  txn->cache  = cache;
  txn->serial = next_serial++;
  fill_write(*txn, random, false);
  return txn;
}

TxnPtr make_read(uint64_t addr, unsigned len, unsigned size, uint8_t burst, uint8_t id,
                 uint8_t cache) {
  auto txn    = std::make_shared<AxiTxn>();
  txn->id     = id;
  txn->addr   = addr;
  txn->len    = len;
  txn->size   = size;
  txn->burst  = burst;
  txn->cache  = cache;
  txn->serial = next_serial++;
  return txn;
}

// One legal AXI4 burst into the profile's superblocks
TxnPtr make_txn(std::mt19937_64& random, const TrafficProfile& profile, bool write) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  auto txn    = std::make_shared<AxiTxn>();
  txn->write  = write;
  txn->serial = next_serial++;

  const uint64_t sb = profile.superblocks[random() % profile.superblocks.size()];
  uint64_t addr     = sb * SUPERBLOCK_BYTES + random() % SUPERBLOCK_BYTES;

  const double kind = chance(random);
  txn->burst = kind < profile.incr_share                        ? BURST_INCR
               : kind < profile.incr_share + profile.wrap_share ? BURST_WRAP
                                                                : BURST_FIXED;
  txn->size = chance(random) < profile.narrow_share ? random() % 5 : 5;
  txn->lock = chance(random) < profile.lock_share;

  if (txn->lock) {
    // exclusive: INCR, 1 to 4 beats, at most 128 bytes, aligned to its size
    txn->burst      = BURST_INCR;
    txn->size       = random() % 6;
    unsigned beats  = 1u << (random() % 3);
    while ((beats << txn->size) > 128) beats /= 2;
    addr &= ~uint64_t((beats << txn->size) - 1);
    txn->len = beats - 1;
  } else if (txn->burst == BURST_INCR) {
    const uint64_t bytes = 1ull << txn->size;
    if (chance(random) >= profile.unaligned) addr &= ~(bytes - 1);
    const uint64_t room = (4096 - ((addr & ~(bytes - 1)) % 4096)) / bytes;
    unsigned len        = random() % (profile.max_len + 1);
    txn->len            = std::min<uint64_t>(len, room - 1);
  } else if (txn->burst == BURST_WRAP) {
    static const uint8_t lengths[] = {1, 3, 7, 15};
    txn->len = lengths[random() % 4];
    addr &= ~((1ull << txn->size) - 1);
  } else {
    txn->len = random() % 16;
  }
  txn->addr = addr & ADDR_MASK;

  txn->id = random() % std::max(1u, std::min(profile.ids, 256u));
  txn->cache = random() & 0xF;
  const uint8_t hint = write ? 0x8 : 0x4;
  txn->cache = chance(random) < profile.alloc_hint ? (txn->cache | hint) : (txn->cache & ~hint);
  txn->user  = random() & 0xF;

  if (write) fill_write(*txn, random, chance(random) < profile.sparse_strobe);
  return txn;
}

}  // namespace bdz
