// =============================================================================
// bat_latch_stall_tests.h: seeded latch measurement under output stalls
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named latch stall case and returns false when the name is not one
bool run_latch_stall_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                          int argc, char** argv);

}  // namespace bat
