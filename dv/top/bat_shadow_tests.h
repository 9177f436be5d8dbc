// =============================================================================
// bat_shadow_tests.h: shadowed registers, late latch and counter clear
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named test and returns false when the name is not one
bool run_shadow_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                     int argc, char** argv);

}  // namespace bat
