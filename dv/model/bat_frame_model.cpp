// =============================================================================
// bat_frame_model.cpp: transaction-level frame reference model
// =============================================================================

#include "bat_frame_model.h"

#include <algorithm>
#include <cstring>

namespace bat {

namespace {

struct Corner {
  int32_t u[NUM_CHANNELS];
  int32_t v[NUM_CHANNELS];
  bool valid[NUM_CHANNELS];
};

uint32_t border_component(uint32_t border_color, int channel) {
  return (border_color >> (20 - 10 * channel)) & 1023;
}

}  // namespace

// ===========================================================================
// Memory layout
// ===========================================================================
uint64_t FrameModel::tile_address(const EyeBuffer& buffer, int eye, uint32_t x, uint32_t y) {
  uint64_t tile_bytes = buffer.format == BAT_FMT_RGBA16F ? 128 : 64;
  return buffer.base[eye] + uint64_t(y >> 2) * buffer.pitch + uint64_t(x >> 2) * tile_bytes;
}

void FrameModel::texel(const EyeBuffer& buffer, int eye, uint32_t x, uint32_t y,
                       uint32_t rgb[3]) const {
  uint32_t texel_bytes = buffer.format == BAT_FMT_RGBA16F ? 8 : 4;
  uint64_t addr = tile_address(buffer, eye, x, y) + ((y & 3) * 4 + (x & 3)) * texel_bytes;
  uint8_t bytes[8];
  for (uint32_t i = 0; i < texel_bytes; ++i) bytes[i] = read_(addr + i);
  bat_unpack_texel(buffer.format, bytes, rgb);
}

// ===========================================================================
// Frame
// ===========================================================================
FrameResult FrameModel::render(const FrameConfig& config) const {
  FrameResult result;
  for (int eye = 0; eye < NUM_EYES; ++eye) render_eye(config, eye, result.eye[eye]);
  return result;
}

void FrameModel::render_eye(const FrameConfig& config, int eye, EyeResult& out) const {
  const uint32_t width = config.active_width;
  const uint32_t height = config.active_height;
  const EyeConfig& ec = config.eye[eye];
  const EyeBuffer& buffer = config.buffer;
  out.width = width;
  out.height = height;
  out.pixels.assign(size_t(width) * height, 0);
  out.samples.assign(size_t(width) * height * NUM_CHANNELS, ChannelSample());
  out.tile_bytes = buffer.format == BAT_FMT_RGBA16F ? 128 : 64;
  bool with_alt = !error_tiles_.empty();
  if (with_alt) out.pixels_alt.assign(size_t(width) * height, 0);

  // Black frame without a buffer or a mesh
  if (!buffer.valid || !ec.mesh_valid) return;

  const uint32_t k = ec.mesh_cell_log2;
  const uint32_t cell = 1u << k;
  const uint32_t blocks = width / 16;

  // Mesh component read, with vertex validity
  auto vertex = [&](uint32_t column, uint32_t row, int channel, int32_t& dx, int32_t& dy) {
    uint64_t addr = ec.mesh_base + uint64_t(row) * ec.mesh_stride + 16ull * column + 4 * channel;
    dx = int16_t(uint16_t(read_(addr) | read_(addr + 1) << 8));
    dy = int16_t(uint16_t(read_(addr + 2) | read_(addr + 3) << 8));
    return invalid_vertices_.count(vertex_key(eye, row, column)) == 0;
  };

  // Corner direction and projection
  auto corner = [&](uint32_t x, uint32_t y, const int32_t h[9], Corner& result) {
    uint32_t cx = x >> k, fx = x & (cell - 1);
    uint32_t cy = y >> k, fy = y & (cell - 1);
    for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
      int32_t vx[4] = {}, vy[4] = {};
      bool valid = true;
      uint32_t weight[4] = {(cell - fx) * (cell - fy), fx * (cell - fy), (cell - fx) * fy,
                            fx * fy};
      for (int n = 0; n < 4; ++n) {
        if (weight[n] == 0) continue;
        valid &= vertex(cx + (n & 1), cy + (n >> 1), channel, vx[n], vy[n]);
      }
      int32_t dx = bat_corner_direction(vx[0], vx[1], vx[2], vx[3], fx, fy, k);
      int32_t dy = bat_corner_direction(vy[0], vy[1], vy[2], vy[3], fx, fy, k);
      result.valid[channel] =
          bat_corner_project(h, dx, dy, valid, &result.u[channel], &result.v[channel]) != 0;
    }
  };

  std::vector<Corner> top(blocks + 1), bottom(blocks + 1);
  std::vector<bat_footprint_t> line_fp(size_t(width) * NUM_CHANNELS);
  std::vector<uint8_t> line_valid(size_t(width) * NUM_CHANNELS);
  uint32_t border16[NUM_CHANNELS];
  for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
    border16[channel] = bat_border16(border_component(ec.border_color, channel));
  }

  for (uint32_t band = 0; band < height / 4; ++band) {
    // Slice homography
    uint32_t slice = (band * 4) / config.slice_lines;
    const bat_pose_t& pose =
        config.slice_pose.empty()
            ? buffer.render_pose
            : config.slice_pose[slice < config.slice_pose.size() ? slice
                                                                 : config.slice_pose.size() - 1];
    const std::vector<bat_eye_geom_t>& slice_geom = config.slice_geom[eye];
    const bat_eye_geom_t& geom =
        slice_geom.empty() ? ec.geom : slice_geom[std::min<size_t>(slice, slice_geom.size() - 1)];
    int32_t h[9];
    bat_homography(&buffer.render_pose, &pose, &geom, h, nullptr);

    // Band corners
    for (uint32_t i = 0; i <= blocks; ++i) {
      corner(16 * i, 4 * band, h, top[i]);
      corner(16 * i, 4 * band + 4, h, bottom[i]);
    }

    for (uint32_t j = 0; j < 4; ++j) {
      uint32_t y = 4 * band + j;
      for (uint32_t x = 0; x < width; ++x) {
        uint32_t block = x / 16, a = x % 16;
        const Corner& c00 = top[block];
        const Corner& c10 = top[block + 1];
        const Corner& c01 = bottom[block];
        const Corner& c11 = bottom[block + 1];
        uint32_t comp[NUM_CHANNELS], comp_alt[NUM_CHANNELS];
        size_t pixel = size_t(y) * width + x;
        for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
          bool valid = c00.valid[channel] && c10.valid[channel] && c01.valid[channel] &&
                       c11.valid[channel];
          int32_t u = 0, v = 0;
          if (valid) {
            u = bat_pixel_coord(c00.u[channel], c10.u[channel], c01.u[channel], c11.u[channel],
                                a, j);
            v = bat_pixel_coord(c00.v[channel], c10.v[channel], c01.v[channel], c11.v[channel],
                                a, j);
          }
          ChannelSample& sample = out.samples[pixel * NUM_CHANNELS + channel];
          sample.u = u;
          sample.v = v;
          sample.valid = valid;
          if (samples_only_) continue;

          bat_footprint_t& fp = line_fp[size_t(x) * NUM_CHANNELS + channel];
          bat_footprint(u, v, buffer.width, buffer.height, valid, &fp);
          line_valid[size_t(x) * NUM_CHANNELS + channel] = valid;
          uint32_t fade = bat_edge_fade(u, v, buffer.width, buffer.height, ec.fade_gain);

          // Gather
          uint32_t texels[4] = {}, texels_alt[4] = {};
          for (int n = 0; n < 4; ++n) {
            if (fp.outside & (1u << n)) {
              texels[n] = texels_alt[n] = border16[channel];
            } else if (fp.fetch & (1u << n)) {
              uint32_t tx = uint32_t(fp.x0 + (n & 1));
              uint32_t ty = uint32_t(fp.y0 + (n >> 1));
              uint32_t rgb[3];
              texel(buffer, eye, tx, ty, rgb);
              texels[n] = texels_alt[n] = rgb[channel];
              uint64_t tile = tile_address(buffer, eye, tx, ty);
              out.tiles.insert(tile);
              if (with_alt && error_tiles_.count(tile)) texels_alt[n] = border16[channel];
            }
          }
          uint32_t border10 = border_component(ec.border_color, channel);
          comp[channel] = bat_bilinear(texels, fp.fx, fp.fy, fade, valid, border10);
          comp_alt[channel] = bat_bilinear(texels_alt, fp.fx, fp.fy, fade, valid, border10);
        }
        if (samples_only_) continue;
        out.pixels[pixel] = bat_pack_pixel(comp[0], comp[1], comp[2]);
        if (with_alt) out.pixels_alt[pixel] = bat_pack_pixel(comp_alt[0], comp_alt[1], comp_alt[2]);
      }

      // Step stalls of the horizontal pairs. Two and four pixels per clock
      // count every split pair, and one pixel per clock never splits.
      for (uint32_t x = 0; x + 1 < width && !samples_only_; x += 2) {
        bool split = false;
        for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
          if (!line_valid[size_t(x) * NUM_CHANNELS + channel]) continue;
          split |= bat_pair_split(&line_fp[size_t(x) * NUM_CHANNELS + channel],
                                  &line_fp[size_t(x + 1) * NUM_CHANNELS + channel]) != 0;
        }
        if (split) ++out.split_pairs;
        if (config.pix_per_clk > 1 && split) ++out.step_stalls;
      }
    }
  }
}

}  // namespace bat
