// =============================================================================
// bat_geom_ref.cpp: double-precision reprojection for accuracy checks
// =============================================================================

#include "bat_geom_ref.h"

#include <algorithm>
#include <cmath>
#include <vector>

namespace bat {

namespace {

struct Quat {
  double w, x, y, z;
};

Quat to_quat(const int32_t q[4]) {
  Quat r{std::ldexp(double(q[0]), -30), std::ldexp(double(q[1]), -30),
         std::ldexp(double(q[2]), -30), std::ldexp(double(q[3]), -30)};
  double norm = std::sqrt(r.w * r.w + r.x * r.x + r.y * r.y + r.z * r.z);
  r.w /= norm;
  r.x /= norm;
  r.y /= norm;
  r.z /= norm;
  return r;
}

void matrix(const Quat& q, double a[9]) {
  a[0] = 1 - 2 * (q.y * q.y + q.z * q.z);
  a[1] = 2 * (q.x * q.y - q.w * q.z);
  a[2] = 2 * (q.x * q.z + q.w * q.y);
  a[3] = 2 * (q.x * q.y + q.w * q.z);
  a[4] = 1 - 2 * (q.x * q.x + q.z * q.z);
  a[5] = 2 * (q.y * q.z - q.w * q.x);
  a[6] = 2 * (q.x * q.z - q.w * q.y);
  a[7] = 2 * (q.y * q.z + q.w * q.x);
  a[8] = 1 - 2 * (q.x * q.x + q.y * q.y);
}

// Exact homography from mesh units to source texels
void exact_homography(const FrameConfig& config, int eye, uint32_t band, double h[9]) {
  const EyeBuffer& buffer = config.buffer;
  uint32_t slice = band * 4 / config.slice_lines;
  const std::vector<bat_eye_geom_t>& slice_geom = config.slice_geom[eye];
  const bat_eye_geom_t& g = slice_geom.empty()
                                ? config.eye[eye].geom
                                : slice_geom[std::min<size_t>(slice, slice_geom.size() - 1)];
  const bat_pose_t& pose =
      config.slice_pose.empty()
          ? buffer.render_pose
          : config.slice_pose[slice < config.slice_pose.size() ? slice
                                                               : config.slice_pose.size() - 1];

  // Relative rotation conj(r) x d
  Quat r = to_quat(buffer.render_pose.q);
  Quat d = to_quat(pose.q);
  Quat q{r.w * d.w + r.x * d.x + r.y * d.y + r.z * d.z,
         r.w * d.x - r.x * d.w - r.y * d.z + r.z * d.y,
         r.w * d.y + r.x * d.z - r.y * d.w - r.z * d.x,
         r.w * d.z - r.x * d.y + r.y * d.x - r.z * d.w};
  double rel[9], rend[9];
  matrix(q, rel);
  matrix(r, rend);

  // Translation
  double dp[3], e[3], t[3], m[3];
  for (int i = 0; i < 3; ++i) {
    dp[i] = std::ldexp(double(buffer.render_pose.t[i]) - double(pose.t[i]), -24);
    e[i] = std::ldexp(double(g.eye_ofs[i]), -24);
  }
  for (int i = 0; i < 3; ++i) {
    double u = rend[0 * 3 + i] * dp[0] + rend[1 * 3 + i] * dp[1] + rend[2 * 3 + i] * dp[2];
    double re = rel[i * 3 + 0] * e[0] + rel[i * 3 + 1] * e[1] + rel[i * 3 + 2] * e[2];
    t[i] = u + e[i] - re;
    m[i] = std::ldexp(double(g.plane_n[i]), -30) * std::ldexp(double(g.plane_inv_dist), -24);
  }

  // H = Ksrc (R - t m^T) Kmesh
  double mm[9], km[9], n[9];
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) mm[i * 3 + j] = rel[i * 3 + j] - t[i] * m[j];
  }
  for (int i = 0; i < 3; ++i) {
    km[i * 3 + 0] = std::ldexp(double(g.kmesh[i * 3 + 0]), -40);
    km[i * 3 + 1] = std::ldexp(double(g.kmesh[i * 3 + 1]), -40);
    km[i * 3 + 2] = std::ldexp(double(g.kmesh[i * 3 + 2]), -28);
  }
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) {
      n[i * 3 + j] = mm[i * 3 + 0] * km[0 * 3 + j] + mm[i * 3 + 1] * km[1 * 3 + j] +
                     mm[i * 3 + 2] * km[2 * 3 + j];
    }
  }
  double fx = std::ldexp(double(g.src_fx), -16), fy = std::ldexp(double(g.src_fy), -16);
  double cx = std::ldexp(double(g.src_cx), -16), cy = std::ldexp(double(g.src_cy), -16);
  for (int j = 0; j < 3; ++j) {
    h[0 * 3 + j] = fx * n[0 * 3 + j] + cx * n[2 * 3 + j];
    h[1 * 3 + j] = fy * n[1 * 3 + j] + cy * n[2 * 3 + j];
    h[2 * 3 + j] = n[2 * 3 + j];
  }
}

}  // namespace

// ===========================================================================
// Exact position
// ===========================================================================
bool exact_position(const FrameConfig& config, int eye, uint32_t x, uint32_t y, int channel,
                    const ByteReader& reader, double& u, double& v) {
  const EyeConfig& ec = config.eye[eye];
  uint32_t cell = 1u << ec.mesh_cell_log2;
  uint32_t column = x / cell, row = y / cell;
  double ax = double(x % cell) / cell, ay = double(y % cell) / cell;

  // Mesh direction at the pixel
  double dir[2] = {0.0, 0.0};
  double weight[4] = {(1 - ax) * (1 - ay), ax * (1 - ay), (1 - ax) * ay, ax * ay};
  for (int n = 0; n < 4; ++n) {
    if (weight[n] == 0.0) continue;
    uint64_t addr = ec.mesh_base + uint64_t(row + (n >> 1)) * ec.mesh_stride +
                    16ull * (column + (n & 1)) + 4 * channel;
    for (int axis = 0; axis < 2; ++axis) {
      int16_t value = int16_t(uint16_t(reader(addr + 2 * axis) | reader(addr + 2 * axis + 1) << 8));
      dir[axis] += weight[n] * value;
    }
  }

  double h[9];
  exact_homography(config, eye, y / 4, h);
  double px = h[0] * dir[0] + h[1] * dir[1] + h[2];
  double py = h[3] * dir[0] + h[4] * dir[1] + h[5];
  double pw = h[6] * dir[0] + h[7] * dir[1] + h[8];
  if (!(pw > 0.0)) return false;
  u = px / pw;
  v = py / pw;
  return true;
}

// ===========================================================================
// Footprint against the buffer
// ===========================================================================
bool reads_buffer(int32_t u, int32_t v, uint32_t width, uint32_t height) {
  // A zero fraction gives the second texel of the axis no weight
  int64_t x_first = int64_t(u) >> 8, y_first = int64_t(v) >> 8;
  int64_t x_last = x_first + ((u & 255) != 0 ? 1 : 0);
  int64_t y_last = y_first + ((v & 255) != 0 ? 1 : 0);
  bool column_inside = x_last >= 0 && x_first <= int64_t(width) - 1;
  bool row_inside = y_last >= 0 && y_first <= int64_t(height) - 1;
  return column_inside && row_inside;
}

// ===========================================================================
// Whole-eye comparison
// ===========================================================================
AccuracyStats check_accuracy(const FrameConfig& config, int eye, const EyeResult& result,
                             const ByteReader& reader, double limit) {
  AccuracyStats stats;
  const EyeConfig& ec = config.eye[eye];
  uint32_t cell = 1u << ec.mesh_cell_log2;
  uint32_t columns = (result.width + cell - 1) / cell + 1;
  uint32_t rows = (result.height + cell - 1) / cell + 1;

  // Mesh directions, [row][column][channel][axis]
  std::vector<double> mesh(size_t(rows) * columns * NUM_CHANNELS * 2);
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t column = 0; column < columns; ++column) {
      uint64_t addr = ec.mesh_base + uint64_t(row) * ec.mesh_stride + 16ull * column;
      for (int field = 0; field < NUM_CHANNELS * 2; ++field) {
        int16_t value =
            int16_t(uint16_t(reader(addr + 2 * field) | reader(addr + 2 * field + 1) << 8));
        mesh[(size_t(row) * columns + column) * NUM_CHANNELS * 2 + field] = value;
      }
    }
  }

  double sum = 0.0;
  double h[9];
  for (uint32_t y = 0; y < result.height; ++y) {
    if (y % 4 == 0) exact_homography(config, eye, y / 4, h);
    uint32_t row = y / cell;
    double ay = double(y % cell) / cell;
    for (uint32_t x = 0; x < result.width; ++x) {
      uint32_t column = x / cell;
      double ax = double(x % cell) / cell;
      double weight[4] = {(1 - ax) * (1 - ay), ax * (1 - ay), (1 - ax) * ay, ax * ay};
      for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
        const ChannelSample& sample =
            result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
        if (!sample.valid) continue;
        double dir[2] = {0.0, 0.0};
        for (int n = 0; n < 4; ++n) {
          if (weight[n] == 0.0) continue;
          size_t index = ((size_t(row + (n >> 1)) * columns + column + (n & 1)) * NUM_CHANNELS +
                          channel) * 2;
          dir[0] += weight[n] * mesh[index];
          dir[1] += weight[n] * mesh[index + 1];
        }
        bool reads = reads_buffer(sample.u, sample.v, config.buffer.width, config.buffer.height);
        double pw = h[6] * dir[0] + h[7] * dir[1] + h[8];
        if (!(pw > 0.0)) {
          // No exact position to compare with, so a sample that reads counts as a miss
          if (reads) {
            ++stats.reading_samples;
            ++stats.reading_over_limit;
          }
          continue;
        }
        double u = (h[0] * dir[0] + h[1] * dir[1] + h[2]) / pw;
        double v = (h[3] * dir[0] + h[4] * dir[1] + h[5]) / pw;
        double error = std::hypot(sample.u / 256.0 - u, sample.v / 256.0 - v);
        ++stats.samples;
        sum += error;
        if (error > limit) ++stats.over_limit;
        if (u >= 0.0 && v >= 0.0 && u <= config.buffer.width - 1.0 &&
            v <= config.buffer.height - 1.0) {
          ++stats.inside_samples;
          if (error > limit) ++stats.inside_over_limit;
          stats.inside_worst = std::max(stats.inside_worst, error);
        }
        if (reads) {
          ++stats.reading_samples;
          if (error > limit) ++stats.reading_over_limit;
          if (error > stats.reading_worst) {
            stats.reading_worst = error;
            stats.reading_worst_x = x;
            stats.reading_worst_y = y;
          }
        }
        if (error > stats.worst) {
          stats.worst = error;
          stats.worst_x = x;
          stats.worst_y = y;
          stats.worst_channel = channel;
        }
      }
    }
  }
  stats.mean = stats.samples != 0 ? sum / double(stats.samples) : 0.0;
  return stats;
}

}  // namespace bat
