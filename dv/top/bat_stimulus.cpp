// =============================================================================
// bat_stimulus.cpp: eye buffers, meshes and pose sets
// =============================================================================

#include "bat_stimulus.h"

#include <cmath>
#include <cstring>
#include <fstream>
#include <sstream>

namespace bat {

// ===========================================================================
// Case files
// ===========================================================================
bool load_poses(const std::string& path, std::vector<bat_pose_t>& poses) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    bat_pose_t pose;
    long long value[7];
    for (auto& field : value) {
      if (!(fields >> field)) return false;
    }
    for (int i = 0; i < 4; ++i) pose.q[i] = int32_t(value[i]);
    for (int i = 0; i < 3; ++i) pose.t[i] = int32_t(value[4 + i]);
    poses.push_back(pose);
  }
  return poses.size() >= 2;
}

bool load_meshes(const std::string& path, std::map<std::string, MeshParams>& meshes) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    MeshParams params;
    if (!(fields >> params.name >> params.cell_log2 >> params.k1 >> params.k2 >>
          params.red_scale >> params.blue_scale)) {
      return false;
    }
    meshes[params.name] = params;
  }
  return !meshes.empty();
}

// ===========================================================================
// Mesh
// ===========================================================================
uint32_t mesh_stride(uint32_t width, uint32_t cell_log2) {
  uint32_t cell = 1u << cell_log2;
  uint32_t columns = (width + cell - 1) / cell + 1;
  return (columns * 16 + 63) / 64 * 64;
}

void write_mesh(AxiMem& mem, uint64_t base, uint32_t stride, uint32_t width, uint32_t height,
                const MeshParams& params, double focal, double centre_x, double centre_y) {
  uint32_t cell = 1u << params.cell_log2;
  uint32_t columns = (width + cell - 1) / cell + 1;
  uint32_t rows = (height + cell - 1) / cell + 1;
  const double unit = 16384.0;
  const double channel_scale[3] = {params.red_scale, 1.0, params.blue_scale};
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t column = 0; column < columns; ++column) {
      double tx = (double(column * cell) - centre_x) / focal;
      double ty = (double(row * cell) - centre_y) / focal;
      double r2 = tx * tx + ty * ty;
      double radial = 1.0 + params.k1 * r2 + params.k2 * r2 * r2;
      uint8_t record[16] = {};
      for (int channel = 0; channel < 3; ++channel) {
        double scale = radial * channel_scale[channel];
        double component[2] = {tx * scale * unit, ty * scale * unit};
        for (int axis = 0; axis < 2; ++axis) {
          double rounded = std::floor(component[axis] + 0.5);
          if (rounded > 32767.0) rounded = 32767.0;
          if (rounded < -32768.0) rounded = -32768.0;
          uint16_t bits = uint16_t(int16_t(rounded));
          record[4 * channel + 2 * axis] = uint8_t(bits);
          record[4 * channel + 2 * axis + 1] = uint8_t(bits >> 8);
        }
      }
      record[12] = uint8_t(row);
      record[13] = uint8_t(column);
      mem.write(base + uint64_t(row) * stride + 16ull * column, record, 16);
    }
  }
}

// ===========================================================================
// Half float
// ===========================================================================
uint16_t to_half(double value) {
  if (std::isnan(value)) return 0x7E00;
  uint16_t sign = std::signbit(value) ? 0x8000 : 0;
  double magnitude = std::fabs(value);
  if (magnitude >= 65520.0) return sign | 0x7C00;
  if (magnitude < std::ldexp(1.0, -25)) return sign;
  int exponent;
  std::frexp(magnitude, &exponent);  // magnitude = m * 2^exponent, m in [0.5, 1)
  int biased = exponent - 1 + 15;
  if (biased <= 0) {
    double mantissa = std::nearbyint(magnitude * std::ldexp(1.0, 24));
    return sign | uint16_t(mantissa);
  }
  double scaled = std::nearbyint(std::ldexp(magnitude, 11 - exponent));  // 1024 .. 2048
  if (scaled >= 2048.0) {
    scaled /= 2.0;
    ++biased;
  }
  if (biased >= 31) return sign | 0x7C00;
  return sign | uint16_t(biased << 10) | uint16_t(int(scaled) - 1024);
}

// ===========================================================================
// Eye buffer
// ===========================================================================
uint32_t buffer_pitch(uint32_t width, uint32_t format, uint32_t pad_tiles) {
  uint32_t tile_bytes = format == BAT_FMT_RGBA16F ? 128 : 64;
  return ((width + 3) / 4 + pad_tiles) * tile_bytes;
}

void write_buffer(AxiMem& mem, uint64_t base, uint32_t pitch, uint32_t format, uint32_t width,
                  uint32_t height, Pattern pattern, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  uint32_t tiles_x = (width + 3) / 4;
  uint32_t tiles_y = (height + 3) / 4;
  std::vector<double> tile_color(size_t(tiles_x) * tiles_y * 3);
  for (auto& color : tile_color) color = 0.8 * unit(rng);
  uint32_t texel_bytes = format == BAT_FMT_RGBA16F ? 8 : 4;
  uint32_t tile_bytes = 16 * texel_bytes;

  // Whole tiles, so texels past the edge are defined too
  for (uint32_t y = 0; y < tiles_y * 4; ++y) {
    for (uint32_t x = 0; x < tiles_x * 4; ++x) {
      double component[3];
      for (int channel = 0; channel < 3; ++channel) {
        switch (pattern) {
          case Pattern::TILE_EDGES:
            component[channel] = tile_color[(size_t(y / 4) * tiles_x + x / 4) * 3 + channel] +
                                 0.03 * (x & 3) + 0.02 * (y & 3) + 0.01 * channel;
            break;
          case Pattern::RANDOM:
            component[channel] = unit(rng);
            break;
          default:
            component[channel] = (double(x) / width + double(y) / height) * 0.5 +
                                 ((x / 4 + y / 4) & 1 ? 0.25 : 0.0) - 0.1 * channel;
            break;
        }
        component[channel] = std::min(1.0, std::max(0.0, component[channel]));
      }
      uint8_t bytes[8] = {};
      switch (format) {
        case BAT_FMT_RGBA8_UNORM:
        case BAT_FMT_RGBA8_SRGB:
          for (int channel = 0; channel < 3; ++channel) {
            bytes[channel] = uint8_t(std::floor(component[channel] * 255.0 + 0.5));
          }
          bytes[3] = uint8_t(rng());
          break;
        case BAT_FMT_RGB10A2: {
          uint32_t word = uint32_t(rng() & 3) << 30;
          for (int channel = 0; channel < 3; ++channel) {
            word |= uint32_t(std::floor(component[channel] * 1023.0 + 0.5)) << (10 * channel);
          }
          std::memcpy(bytes, &word, 4);
          break;
        }
        default: {
          // A few texels carry values outside 0 to 1, infinities and NaN
          for (int channel = 0; channel < 3; ++channel) {
            double value = component[channel];
            uint32_t special = uint32_t(rng() % 64);
            uint16_t half = to_half(value);
            if (special == 0) half = to_half(-value - 0.1);
            if (special == 1) half = to_half(1.0 + 3.0 * value);
            if (special == 2) half = 0x7C00;
            if (special == 3) half = 0x7E01;
            if (special == 4) half = uint16_t(rng() & 0x3FF);
            bytes[2 * channel] = uint8_t(half);
            bytes[2 * channel + 1] = uint8_t(half >> 8);
          }
          uint16_t alpha = to_half(1.0);
          bytes[6] = uint8_t(alpha);
          bytes[7] = uint8_t(alpha >> 8);
          break;
        }
      }
      uint64_t addr = base + uint64_t(y / 4) * pitch + uint64_t(x / 4) * tile_bytes +
                      ((y & 3) * 4 + (x & 3)) * texel_bytes;
      mem.write(addr, bytes, texel_bytes);
    }
  }
}

}  // namespace bat
