// =============================================================================
// bat_directed_tests.h: directed top-level runs
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named directed test and returns false when the name is not one
bool run_directed_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                       int argc, char** argv);

}  // namespace bat
