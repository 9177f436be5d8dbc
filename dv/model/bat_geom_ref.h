// =============================================================================
// bat_geom_ref.h: double-precision reprojection for accuracy checks
// =============================================================================

#pragma once

#include <cstdint>

#include "bat_frame_model.h"

namespace bat {

struct AccuracyStats {
  uint64_t samples = 0;
  double worst = 0.0;       // texels, Euclidean
  double mean = 0.0;
  uint32_t worst_x = 0;
  uint32_t worst_y = 0;
  int worst_channel = 0;
  uint64_t over_limit = 0;  // samples above the limit given to the check
  // The same over samples whose exact position lies inside the buffer
  uint64_t inside_samples = 0;
  double inside_worst = 0.0;
  uint64_t inside_over_limit = 0;
  // The same over samples whose footprint holds an inside texel of nonzero weight
  uint64_t reading_samples = 0;
  double reading_worst = 0.0;
  uint32_t reading_worst_x = 0;
  uint32_t reading_worst_y = 0;
  uint64_t reading_over_limit = 0;
};

// True when a sample at (u, v), Q16.8, reads at least one texel of a buffer of
// width by height texels
bool reads_buffer(int32_t u, int32_t v, uint32_t width, uint32_t height);

// Compares every valid pixel channel of one eye with the exact reprojection
AccuracyStats check_accuracy(const FrameConfig& config, int eye, const EyeResult& result,
                             const ByteReader& reader, double limit);

// Exact source position of one pixel channel; false when w is not positive
bool exact_position(const FrameConfig& config, int eye, uint32_t x, uint32_t y, int channel,
                    const ByteReader& reader, double& u, double& v);

}  // namespace bat
