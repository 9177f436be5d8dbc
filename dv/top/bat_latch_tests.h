// =============================================================================
// bat_latch_tests.h: top-level runs of the latch measurement
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named latch case and returns false when the name is not one
bool run_latch_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                    int argc, char** argv);

}  // namespace bat
