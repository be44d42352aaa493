// =============================================================================
// apb_driver.h : APB4 requester for the register interface
// =============================================================================

#pragma once

#include <cstdint>

#include "tb/checker.h"

namespace bdz {

struct ApbDrive {
  bool     psel    = false;
  bool     penable = false;
  bool     pwrite  = false;
  uint16_t paddr   = 0;
  uint32_t pwdata  = 0;
  uint8_t  pstrb   = 0;
};

struct ApbSense {
  bool     pready  = false;
  uint32_t prdata  = 0;
  bool     pslverr = false;
};

class ApbDriver {
 public:
  explicit ApbDriver(Checker& checker) : checker_(checker) {}

  void start(bool write, uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    drive_.psel    = true;
    drive_.penable = false;
    drive_.pwrite  = write;
    drive_.paddr   = addr;
    drive_.pwdata  = data;
    drive_.pstrb   = write ? strb : 0;
    access_cycles_ = 0;
    busy_          = true;
  }

  // Every transfer has exactly one wait state
  void edge(const ApbSense& sense) {
    if (!busy_) return;
    if (!drive_.penable) {
      drive_.penable = true;
      return;
    }
    ++access_cycles_;
    if (access_cycles_ == 1) {
      checker_.check(!sense.pready, "apb: PREADY in the first access cycle at 0x%03x",
                     drive_.paddr);
    }
    if (sense.pready || access_cycles_ > 16) {
      checker_.check(sense.pready && access_cycles_ == 2,
                     "apb: access to 0x%03x took %u cycles, one wait state expected",
                     drive_.paddr, access_cycles_);
      rdata_  = sense.prdata;
      slverr_ = sense.pslverr;
      busy_   = false;
      drive_  = ApbDrive();
    }
  }

  void reset() {
    drive_ = ApbDrive();
    busy_  = false;
  }

  bool busy() const { return busy_; }
  uint32_t rdata() const { return rdata_; }
  bool slverr() const { return slverr_; }
  const ApbDrive& drive() const { return drive_; }

 private:
  Checker& checker_;
  ApbDrive drive_;
  bool     busy_          = false;
  unsigned access_cycles_ = 0;
  uint32_t rdata_         = 0;
  bool     slverr_        = false;
};

}  // namespace bdz
