// =============================================================================
// bat_hom_stimulus.h: pose, geometry and port packing helpers
// =============================================================================

#ifndef BAT_HOM_STIMULUS_H
#define BAT_HOM_STIMULUS_H

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <type_traits>

#include "bat_model.h"
#include "verilated.h"

namespace stim {

// =============================================================================
// Port packing
// =============================================================================
template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put_bits(T& port, int lsb, int width,
                                                                   uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    T mask = static_cast<T>(T(1) << (lsb + bit));
    if ((value >> bit) & 1) {
      port = static_cast<T>(port | mask);
    } else {
      port = static_cast<T>(port & ~mask);
    }
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      port[position / 32] |= mask;
    } else {
      port[position / 32] &= ~mask;
    }
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T& port, int lsb,
                                                                             int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    value |= static_cast<uint64_t>((port >> (lsb + bit)) & 1) << bit;
  }
  return value;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    value |= static_cast<uint64_t>((port[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// =============================================================================
// Random numbers
// =============================================================================
struct Random {
  std::mt19937_64 engine;

  explicit Random(uint64_t seed) : engine(seed) {}

  uint64_t below(uint64_t limit) {
    return std::uniform_int_distribution<uint64_t>(0, limit - 1)(engine);
  }
  int64_t range(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(engine);
  }
  double real(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(engine);
  }
  bool chance(double probability) { return real(0.0, 1.0) < probability; }
};

// =============================================================================
// Fixed-point conversion
// =============================================================================
inline int32_t to_fixed(double value, int fraction_bits) {
  double scaled = std::llround(value * std::ldexp(1.0, fraction_bits));
  if (scaled > 2147483647.0) scaled = 2147483647.0;
  if (scaled < -2147483648.0) scaled = -2147483648.0;
  return static_cast<int32_t>(scaled);
}

struct Quat {
  double w, x, y, z;
};

inline Quat multiply(const Quat& a, const Quat& b) {
  return {a.w * b.w - a.x * b.x - a.y * b.y - a.z * b.z,
          a.w * b.x + a.x * b.w + a.y * b.z - a.z * b.y,
          a.w * b.y - a.x * b.z + a.y * b.w + a.z * b.x,
          a.w * b.z + a.x * b.y - a.y * b.x + a.z * b.w};
}

inline Quat axis_angle(double ax, double ay, double az, double degrees) {
  double norm = std::sqrt(ax * ax + ay * ay + az * az);
  if (norm == 0.0) return {1.0, 0.0, 0.0, 0.0};
  double half = degrees * M_PI / 360.0;
  double s = std::sin(half) / norm;
  return {std::cos(half), ax * s, ay * s, az * s};
}

inline Quat random_rotation(Random& random, double max_degrees) {
  double ax = random.real(-1.0, 1.0);
  double ay = random.real(-1.0, 1.0);
  double az = random.real(-1.0, 1.0);
  return axis_angle(ax, ay, az, random.real(-max_degrees, max_degrees));
}

inline void set_pose(bat_pose_t& pose, const Quat& q, double tx, double ty, double tz) {
  pose.q[0] = to_fixed(q.w, 30);
  pose.q[1] = to_fixed(q.x, 30);
  pose.q[2] = to_fixed(q.y, 30);
  pose.q[3] = to_fixed(q.z, 30);
  pose.t[0] = to_fixed(tx, 24);
  pose.t[1] = to_fixed(ty, 24);
  pose.t[2] = to_fixed(tz, 24);
}

// =============================================================================
// Eye geometry
// =============================================================================
// Mesh units of 2^-15 tangent, a source of about 2000 texels square
inline void default_geometry(bat_eye_geom_t& geom, int eye, double plane_distance) {
  geom.src_fx = to_fixed(1000.0, 16);
  geom.src_fy = to_fixed(1000.0, 16);
  geom.src_cx = to_fixed(eye ? 1010.5 : 990.25, 16);
  geom.src_cy = to_fixed(1000.75, 16);
  geom.eye_ofs[0] = to_fixed(eye ? 0.032 : -0.032, 24);
  geom.eye_ofs[1] = 0;
  geom.eye_ofs[2] = 0;
  for (int index = 0; index < 9; ++index) geom.kmesh[index] = 0;
  geom.kmesh[0] = 1 << 25;
  geom.kmesh[4] = 1 << 25;
  geom.kmesh[2] = to_fixed(eye ? -0.01 : 0.01, 28);
  geom.kmesh[8] = 1 << 28;
  geom.plane_n[0] = 0;
  geom.plane_n[1] = 0;
  geom.plane_n[2] = 1 << 30;
  geom.plane_inv_dist = to_fixed(1.0 / plane_distance, 24);
}

inline void random_geometry(Random& random, bat_eye_geom_t& geom, int eye) {
  default_geometry(geom, eye, random.real(0.25, 5.0));
  geom.src_fx = to_fixed(random.real(400.0, 2500.0), 16);
  geom.src_fy = to_fixed(random.real(400.0, 2500.0), 16);
  geom.src_cx = to_fixed(random.real(300.0, 2500.0), 16);
  geom.src_cy = to_fixed(random.real(300.0, 2500.0), 16);
  geom.eye_ofs[0] = to_fixed(random.real(-0.04, 0.04), 24);
  geom.eye_ofs[1] = to_fixed(random.real(-0.01, 0.01), 24);
  geom.eye_ofs[2] = to_fixed(random.real(-0.02, 0.02), 24);
  double scale = random.real(0.7, 1.3);
  geom.kmesh[0] = to_fixed(scale * std::ldexp(1.0, -15), 40);
  geom.kmesh[1] = to_fixed(random.real(-0.02, 0.02) * std::ldexp(1.0, -15), 40);
  geom.kmesh[3] = to_fixed(random.real(-0.02, 0.02) * std::ldexp(1.0, -15), 40);
  geom.kmesh[4] = to_fixed(scale * random.real(0.9, 1.1) * std::ldexp(1.0, -15), 40);
  geom.kmesh[2] = to_fixed(random.real(-0.05, 0.05), 28);
  geom.kmesh[5] = to_fixed(random.real(-0.05, 0.05), 28);
  geom.kmesh[6] = 0;
  geom.kmesh[7] = 0;
  geom.kmesh[8] = 1 << 28;
  Quat normal = random_rotation(random, 20.0);
  double nx = 2.0 * (normal.x * normal.z + normal.w * normal.y);
  double ny = 2.0 * (normal.y * normal.z - normal.w * normal.x);
  double nz = 1.0 - 2.0 * (normal.x * normal.x + normal.y * normal.y);
  geom.plane_n[0] = to_fixed(nx, 30);
  geom.plane_n[1] = to_fixed(ny, 30);
  geom.plane_n[2] = to_fixed(nz, 30);
}

}  // namespace stim

#endif
