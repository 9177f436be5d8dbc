// =============================================================================
// bat_test_steps.h: steps shared by the top-level test files
// =============================================================================

#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "bat_bench.h"
#include "bat_regs.h"

namespace bat {

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

inline std::string eye_name(int eye) { return "eye " + std::to_string(eye) + " "; }

inline uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) {
  return (value & mask) >> shift;
}

inline void expect_reg(Bench& bench, uint32_t addr, uint32_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  bench.check(got == want, name + " is " + hex(got) + ", expected " + hex(want));
}

inline uint32_t status_field(Bench& bench, uint32_t mask, uint32_t shift) {
  return field(bench.read_reg(BAT_STATUS_OFFSET), mask, shift);
}

inline uint32_t slices_of(const Scenario& sc) {
  return (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
}

inline uint64_t vsync_cycle(Bench& bench, uint32_t frame) {
  return bench.first_vsync_cycle() + uint64_t(frame) * bench.frame_cycles();
}

}  // namespace bat
