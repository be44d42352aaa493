// =============================================================================
// tests.h : registry of the top-level tests
// =============================================================================

#pragma once

#include <vector>

#include "tb/env.h"

namespace bdz {

struct TestEntry {
  const char* name;
  int (*run)(Env& env);
};

const std::vector<TestEntry>& test_list();
const std::vector<TestEntry>& directed_tests();
const std::vector<TestEntry>& perf_tests();
const std::vector<TestEntry>& mutant_tests();
const std::vector<TestEntry>& model_tests();
const std::vector<TestEntry>& tag_pipe_tests();
const std::vector<TestEntry>& dr27_tests();
const std::vector<TestEntry>& dr32_tests();
const std::vector<TestEntry>& clean_share_tests();
const std::vector<TestEntry>& dt_review_tests();
const std::vector<TestEntry>& dt_line_tests();
const std::vector<TestEntry>& dt_perf_tests();
const std::vector<TestEntry>& chan_wake_tests();
const std::vector<TestEntry>& dt_order_tests();
const std::vector<TestEntry>& dram_bus_tests();
const std::vector<TestEntry>& slot_tests();
const std::vector<TestEntry>& review_tests();
const std::vector<TestEntry>& ref_lower_tests();
const std::vector<TestEntry>& row_wake_tests();
const std::vector<TestEntry>& pd_refresh_tests();
const std::vector<TestEntry>& pd_probe_tests();

}  // namespace bdz
