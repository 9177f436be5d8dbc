// =============================================================================
// bat_wait_tests.h: top-level runs of waiting line starts
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named waiting-line case and returns false when the name is not one
bool run_wait_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv);

}  // namespace bat
