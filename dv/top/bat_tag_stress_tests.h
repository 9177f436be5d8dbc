// =============================================================================
// bat_tag_stress_tests.h: top-level stress of the cache tag pipeline
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named stress case and returns false when the name is not one
bool run_tag_stress_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                         int argc, char** argv);

}  // namespace bat
