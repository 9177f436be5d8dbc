// =============================================================================
// bat_spec_tests.h: top-level runs of specification rules
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named rule case and returns false when the name is not one
bool run_spec_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv);

}  // namespace bat
