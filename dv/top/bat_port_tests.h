// =============================================================================
// bat_port_tests.h: top-level runs of the read port and counters
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Runs the named port case and returns false when the name is not one
bool run_port_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv);

}  // namespace bat
