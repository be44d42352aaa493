// =============================================================================
// tb_main.cpp : entry point of the top-level testbench
// =============================================================================

#include <cstdio>
#include <cstring>
#include <memory>

#include "tb/env.h"
#include "tb/tests.h"
#include "verilated.h"

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  const bdz::Options options = bdz::parse_options(argc, argv);

  // random initial state unless the command line chooses otherwise
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(options.seed));
  context->commandArgs(argc, argv);

  for (const bdz::TestEntry& entry : bdz::test_list()) {
    if (options.test != entry.name) continue;
    std::printf("%s: seed %llu\n", entry.name, static_cast<unsigned long long>(options.seed));
    bdz::Env env(options, context.get());
    return entry.run(env);
  }

  std::printf("unknown test '%s'; tests are:", options.test.c_str());
  for (const bdz::TestEntry& entry : bdz::test_list()) std::printf(" %s", entry.name);
  std::printf("\n");
  return 2;
}
