// =============================================================================
// bat_timing_tests.h: frame-start and pair-split timing runs
// =============================================================================

#pragma once

#include <cstdint>
#include <string>

#include "bat_bench.h"

namespace bat {

// Pixel pairs of lines [first, last) that the split rule splits, and those
// that STEP_STALLS counts at the build's PIX_PER_CLK
uint64_t rule_split_pairs(const EyeResult& result, uint32_t first, uint32_t last);
uint64_t split_pairs(const EyeResult& result, uint32_t first, uint32_t last);

// Random configurations that always draw pair-splitting scales
void test_random_split(Bench& bench, uint64_t seed);

// Runs the named timing test and returns false when the name is not one
bool run_timing_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                     int argc, char** argv);

}  // namespace bat
