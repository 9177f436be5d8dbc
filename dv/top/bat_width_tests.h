// =============================================================================
// bat_width_tests.h: top-level runs of lines across a width change
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named width case and returns false when the name is not one
bool run_width_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                    int argc, char** argv);

}  // namespace bat
