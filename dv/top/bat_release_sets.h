// =============================================================================
// bat_release_sets.h: tag bank sets released per pixel group
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "bat_frame_model.h"

#ifndef BAT_CACHE_LINES
#define BAT_CACHE_LINES 8192
#endif

namespace bat {

constexpr uint32_t TAG_BANKS     = 4;
constexpr uint32_t WAYS_PER_SET  = 8;
constexpr uint32_t MOST_SETS     = 3 * 2 * 4;   // channels, pixels, texels

// Groups of group_pixels pixels of one line, counted by the most distinct
// sets that their references reach in any one bank
struct ReleaseSets {
  std::vector<uint64_t> groups;   // [most sets in one bank]
  uint64_t group_count = 0;
  uint64_t busiest_sets = 0;      // sum over groups of the sets of their busiest bank
  double share_at_least(uint32_t sets) const;
};

ReleaseSets count_release_sets(const EyeResult& result, uint32_t buffer_width,
                               uint32_t buffer_height, uint32_t cache_lines,
                               uint32_t group_pixels);

}  // namespace bat
