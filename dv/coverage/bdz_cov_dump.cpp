// =============================================================================
// bdz_cov_dump.cpp : saves one coverage file per finished model
// =============================================================================

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void bdz_cov_write() {
  static int written = 0;

  const char* folder = std::getenv("BDZ_COV_DIR");
  if (folder == nullptr || folder[0] == '\0') folder = ".";

  // One file per model, because a bench may build several models in turn
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  const std::string name = std::string(folder) + "/cov_" + std::to_string(getpid()) + "_" +
                           std::to_string(written++) + ".dat";
  scope->contextp()->coveragep()->write(name.c_str());
}
