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

// Buffer submission
inline void stage_buffer(Bench& bench, const EyeBuffer& buffer, uint32_t id) {
  bench.write_reg(BAT_SUB_ID_OFFSET, id);
  bench.write_reg(BAT_SUB_FORMAT_OFFSET, buffer.format);
  bench.write_reg(BAT_SUB_WIDTH_OFFSET, buffer.width);
  bench.write_reg(BAT_SUB_HEIGHT_OFFSET, buffer.height);
  bench.write_reg(BAT_SUB_PITCH_OFFSET, buffer.pitch);
  bench.write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(buffer.base[0]));
  bench.write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(buffer.base[0] >> 32));
  bench.write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(buffer.base[1]));
  bench.write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(buffer.base[1] >> 32));
  const uint32_t pose_regs[7] = {BAT_SUB_QW_OFFSET, BAT_SUB_QX_OFFSET, BAT_SUB_QY_OFFSET,
                                 BAT_SUB_QZ_OFFSET, BAT_SUB_TX_OFFSET, BAT_SUB_TY_OFFSET,
                                 BAT_SUB_TZ_OFFSET};
  for (int i = 0; i < 4; ++i) bench.write_reg(pose_regs[i], uint32_t(buffer.render_pose.q[i]));
  for (int i = 0; i < 3; ++i) bench.write_reg(pose_regs[4 + i], uint32_t(buffer.render_pose.t[i]));
}

inline void submit_buffer(Bench& bench, const EyeBuffer& buffer, uint32_t id) {
  stage_buffer(bench, buffer, id);
  bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
}

}  // namespace bat
