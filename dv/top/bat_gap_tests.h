// =============================================================================
// bat_gap_tests.h: top-level corner cases of the register and frame rules
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named corner case and returns false when the name is not one
bool run_gap_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                  int argc, char** argv);

}  // namespace bat
