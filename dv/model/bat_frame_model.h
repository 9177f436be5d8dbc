// =============================================================================
// bat_frame_model.h: transaction-level frame reference model
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <set>
#include <vector>

#include "bat_model.h"

namespace bat {

constexpr int NUM_EYES = 2;
constexpr int NUM_CHANNELS = 3;

// ===========================================================================
// Configuration seen by one frame
// ===========================================================================
struct EyeConfig {
  bat_eye_geom_t geom = {};       // slice-shadowed values, plane included
  uint32_t border_color = 0;      // 30-bit RGB
  uint32_t fade_gain = 0;
  uint64_t mesh_base = 0;
  uint32_t mesh_stride = 0;
  uint32_t mesh_cell_log2 = 4;    // 4, 5 or 6
  bool mesh_valid = true;
};

struct EyeBuffer {
  bool valid = false;
  uint32_t format = BAT_FMT_RGBA8_UNORM;
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t pitch = 0;
  uint64_t base[NUM_EYES] = {};
  bat_pose_t render_pose = {};
};

struct FrameConfig {
  bool enable = true;
  uint32_t active_width = 0;
  uint32_t active_height = 0;
  uint32_t slice_lines = 8;
  uint32_t pix_per_clk = 2;             // build parameter, decides the step stalls
  EyeConfig eye[NUM_EYES];
  EyeBuffer buffer;
  std::vector<bat_pose_t> slice_pose;   // latched pose of each slice
  // Slice-shadowed values of each slice, when they change within the frame
  std::vector<bat_eye_geom_t> slice_geom[NUM_EYES];
};

// Memory read callback: one byte at a byte address
using ByteReader = std::function<uint8_t(uint64_t)>;

// ===========================================================================
// Results of one eye
// ===========================================================================
struct ChannelSample {
  int32_t u = 0;    // Q16.8
  int32_t v = 0;
  bool valid = false;
};

struct EyeResult {
  uint32_t width = 0;
  uint32_t height = 0;
  std::vector<uint32_t> pixels;                     // 30-bit RGB, row-major
  std::vector<ChannelSample> samples;               // [pixel * 3 + channel]
  std::vector<uint32_t> pixels_alt;                 // error tiles read as border
  uint64_t step_stalls = 0;                          // for the frame's pix_per_clk
  uint64_t split_pairs = 0;                          // pairs the split rule splits
  std::set<uint64_t> tiles;                          // tile addresses read
  uint32_t tile_bytes = 64;
  uint32_t at(uint32_t x, uint32_t y) const { return pixels[size_t(y) * width + x]; }
};

struct FrameResult {
  EyeResult eye[NUM_EYES];
};

// ===========================================================================
// Model
// ===========================================================================
class FrameModel {
 public:
  explicit FrameModel(ByteReader reader) : read_(std::move(reader)) {}

  // Vertices marked invalid by mesh errors: key eye, row, column
  void set_invalid_vertices(const std::set<uint64_t>& keys) { invalid_vertices_ = keys; }
  static uint64_t vertex_key(int eye, uint32_t row, uint32_t column) {
    return uint64_t(eye) << 40 | uint64_t(row) << 20 | column;
  }

  // Tile addresses whose fill failed; pixels_alt reads them as border
  void set_error_tiles(const std::set<uint64_t>& tiles) { error_tiles_ = tiles; }

  // Sample positions only, no texel reads, for large accuracy runs
  void set_samples_only(bool samples_only) { samples_only_ = samples_only; }

  FrameResult render(const FrameConfig& config) const;

  // Tile address of texel (x, y)
  static uint64_t tile_address(const EyeBuffer& buffer, int eye, uint32_t x, uint32_t y);

 private:
  void render_eye(const FrameConfig& config, int eye, EyeResult& result) const;
  void texel(const EyeBuffer& buffer, int eye, uint32_t x, uint32_t y, uint32_t rgb[3]) const;

  ByteReader read_;
  std::set<uint64_t> invalid_vertices_;
  std::set<uint64_t> error_tiles_;
  bool samples_only_ = false;
};

}  // namespace bat
