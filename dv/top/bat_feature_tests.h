// =============================================================================
// bat_feature_tests.h: top-level runs of single features
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named feature case and returns false when the name is not one
bool run_feature_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                      int argc, char** argv);

}  // namespace bat
