// =============================================================================
// bat_release_sets.cpp: tag bank sets released per pixel group
// =============================================================================

#include "bat_release_sets.h"

#include <algorithm>
#include <set>

namespace bat {

namespace {

uint32_t reversed(uint32_t value, uint32_t bits) {
  uint32_t result = 0;
  for (uint32_t bit = 0; bit < bits; ++bit) result |= ((value >> bit) & 1u) << (bits - 1 - bit);
  return result;
}

}  // namespace

double ReleaseSets::share_at_least(uint32_t sets) const {
  uint64_t count = 0;
  for (uint32_t index = sets; index < groups.size(); ++index) count += groups[index];
  return group_count != 0 ? double(count) / double(group_count) : 0.0;
}

// Footprints, tile banks and sets follow the Interface Specification,
// sections 9.11 and 10.1, from the model's sample positions alone
ReleaseSets count_release_sets(const EyeResult& result, uint32_t buffer_width,
                               uint32_t buffer_height, uint32_t cache_lines,
                               uint32_t group_pixels) {
  uint32_t sets_per_bank = cache_lines / (TAG_BANKS * WAYS_PER_SET);
  uint32_t set_bits = 0;
  while ((1u << set_bits) < sets_per_bank) ++set_bits;

  ReleaseSets counts;
  counts.groups.assign(MOST_SETS + 1, 0);
  for (uint32_t y = 0; y < result.height; ++y) {
    for (uint32_t x0 = 0; x0 + group_pixels <= result.width; x0 += group_pixels) {
      std::set<uint32_t> bank_sets[TAG_BANKS];
      for (uint32_t x = x0; x < x0 + group_pixels; ++x) {
        for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
          const ChannelSample& sample =
              result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
          if (!sample.valid) continue;
          int32_t texel_x = sample.u >> 8, texel_y = sample.v >> 8;
          uint32_t fx = uint32_t(sample.u) & 255u, fy = uint32_t(sample.v) & 255u;
          for (int n = 0; n < 4; ++n) {
            uint32_t weight_x = (n & 1) ? fx : 256 - fx;
            uint32_t weight_y = (n >> 1) ? fy : 256 - fy;
            int32_t tx = texel_x + (n & 1), ty = texel_y + (n >> 1);
            bool inside = tx >= 0 && ty >= 0 && tx < int32_t(buffer_width) &&
                          ty < int32_t(buffer_height);
            if (weight_x * weight_y == 0 || !inside) continue;
            uint32_t tile_x = uint32_t(tx) >> 2, tile_y = uint32_t(ty) >> 2;
            uint32_t bank = (tile_x + 2 * tile_y) % TAG_BANKS;
            uint32_t set = ((tile_x >> 2) & (sets_per_bank - 1)) ^
                           reversed(tile_y & (sets_per_bank - 1), set_bits);
            bank_sets[bank].insert(set);
          }
        }
      }
      size_t busiest = 0;
      for (const auto& sets : bank_sets) busiest = std::max(busiest, sets.size());
      ++counts.groups[std::min<size_t>(busiest, MOST_SETS)];
      ++counts.group_count;
      counts.busiest_sets += busiest;
    }
  }
  return counts;
}

}  // namespace bat
