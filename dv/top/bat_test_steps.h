// =============================================================================
// bat_test_steps.h: steps shared by the top-level test files
// =============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "bat_bench.h"
#include "bat_frame_model.h"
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

// Tiles that each band of a frame reads, by the bilinear footprint of every
// valid sample
inline std::vector<std::set<uint64_t>> band_tiles(const FrameConfig& config,
                                                  const EyeResult& result, int eye) {
  constexpr uint32_t lines_per_band = 4;
  std::vector<std::set<uint64_t>> tiles((result.height + lines_per_band - 1) / lines_per_band);
  for (uint32_t y = 0; y < result.height; ++y) {
    for (uint32_t x = 0; x < result.width; ++x) {
      for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
        const ChannelSample& sample =
            result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
        if (!sample.valid) continue;
        const int64_t x0 = int64_t(std::floor(sample.u / 256.0));
        const int64_t y0 = int64_t(std::floor(sample.v / 256.0));
        const uint32_t fx = uint32_t(sample.u) & 255;
        const uint32_t fy = uint32_t(sample.v) & 255;
        for (uint32_t dy = 0; dy < 2; ++dy) {
          for (uint32_t dx = 0; dx < 2; ++dx) {
            const uint32_t weight = (dx ? fx : 256 - fx) * (dy ? fy : 256 - fy);
            const int64_t tx = x0 + dx, ty = y0 + dy;
            if (weight == 0 || tx < 0 || ty < 0 || tx >= int64_t(config.buffer.width) ||
                ty >= int64_t(config.buffer.height)) {
              continue;
            }
            tiles[y / lines_per_band].insert(
                FrameModel::tile_address(config.buffer, eye, uint32_t(tx), uint32_t(ty)));
          }
        }
      }
    }
  }
  return tiles;
}

// Tiles of a band that no earlier band of the frame reads
inline std::vector<uint64_t> band_first_tiles(const FrameConfig& config,
                                              const EyeResult& result, int eye, uint32_t band) {
  const std::vector<std::set<uint64_t>> tiles = band_tiles(config, result, eye);
  std::vector<uint64_t> first;
  for (uint64_t tile : tiles[band]) {
    bool earlier = false;
    for (uint32_t b = 0; b < band; ++b) earlier = earlier || tiles[b].count(tile) != 0;
    if (!earlier) first.push_back(tile);
  }
  return first;
}

}  // namespace bat
