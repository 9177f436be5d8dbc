// =============================================================================
// bat_late_read_tests.h: top-level runs of late texel reads
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named late-read case and returns false when the name is not one
bool run_late_read_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                        int argc, char** argv);

}  // namespace bat
