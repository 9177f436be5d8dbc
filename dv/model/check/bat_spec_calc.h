// =============================================================================
// bat_spec_calc.h: arithmetic recomputed from the interface specification
// =============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>

namespace spec {

using wide = __int128;

// =============================================================================
// Rounding primitives
// =============================================================================
inline wide floor_shift(wide value, int shift) {
  wide divisor = wide(1) << shift;
  wide quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

inline wide rs(wide value, int shift) {
  return floor_shift(value + (wide(1) << (shift - 1)), shift);
}
inline wide fl(wide value, int shift) { return floor_shift(value, shift); }

inline int64_t sat(wide value, int bits) {
  wide high = (wide(1) << (bits - 1)) - 1;
  wide low = -(wide(1) << (bits - 1));
  if (value > high) return int64_t(high);
  if (value < low) return int64_t(low);
  return int64_t(value);
}

inline int32_t sat32(wide value) { return int32_t(sat(value, 32)); }

// =============================================================================
// Texel conversion
// =============================================================================
inline uint32_t unorm8(uint32_t value) { return value * 257; }

inline uint32_t unorm10(uint32_t value) { return value * 64 + (value >> 4); }

inline uint32_t srgb(uint32_t value) {
  double c = double(value) / 255.0;
  double linear = c <= 0.04045 ? c / 12.92 : std::pow((c + 0.055) / 1.055, 2.4);
  return uint32_t(std::floor(65535.0 * linear + 0.5));
}

inline uint32_t half(uint32_t bits) {
  uint32_t sign = (bits >> 15) & 1;
  uint32_t exponent = (bits >> 10) & 31;
  uint32_t mantissa = bits & 1023;
  if (sign) return 0;
  if (exponent == 31) return mantissa == 0 ? 65535 : 0;
  if (exponent == 0) return uint32_t(rs(mantissa, 8));
  if (exponent <= 8) return uint32_t(rs(1024 + mantissa, 9 - exponent));
  uint64_t value = uint64_t(1024 + mantissa) << (exponent - 9);
  return value > 65535 ? 65535 : uint32_t(value);
}

// One texel, 16-bit linear red, green and blue, from its little-endian bytes
inline void texel(uint32_t format, const uint8_t* bytes, uint32_t rgb[3]) {
  uint32_t word = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
                  uint32_t(bytes[3]) << 24;
  for (int channel = 0; channel < 3; channel++) {
    switch (format) {
      case 0: rgb[channel] = unorm8(bytes[channel]); break;
      case 1: rgb[channel] = srgb(bytes[channel]); break;
      case 2: rgb[channel] = unorm10((word >> (10 * channel)) & 1023); break;
      default:
        rgb[channel] = half(uint32_t(bytes[2 * channel]) | uint32_t(bytes[2 * channel + 1]) << 8);
    }
  }
}

// =============================================================================
// Homography
// =============================================================================
struct Pose {
  int32_t q[4];
  int32_t t[3];
};

struct Geom {
  int32_t fx, fy, cx, cy;
  int32_t eye[3];
  int32_t k[9];
  int32_t n[3];
  int32_t g;
};

struct Trace {
  int32_t q_rel[4];
  int32_t r_rel[9];
  int32_t r_render[9];
  int32_t dp[3];
  int32_t u[3];
  int32_t re[3];
  int32_t t[3];
  int32_t m[3];
  int32_t mmat[9];
  int32_t nmat[9];
  int32_t h[9];
};

inline void relative_rotation(const int32_t r[4], const int32_t d[4], int32_t q[4]) {
  wide rw = r[0], rx = r[1], ry = r[2], rz = r[3];
  wide dw = d[0], dx = d[1], dy = d[2], dz = d[3];
  q[0] = sat32(rs(rw * dw + rx * dx + ry * dy + rz * dz, 30));
  q[1] = sat32(rs(rw * dx - rx * dw - ry * dz + rz * dy, 30));
  q[2] = sat32(rs(rw * dy + rx * dz - ry * dw - rz * dx, 30));
  q[3] = sat32(rs(rw * dz - rx * dy + ry * dx - rz * dw, 30));
}

inline void rotation(const int32_t q[4], int32_t a[9]) {
  wide w = q[0], x = q[1], y = q[2], z = q[3];
  wide one = wide(1) << 60;
  a[0] = sat32(rs(one - 2 * (y * y + z * z), 30));
  a[1] = sat32(rs(2 * (x * y - w * z), 30));
  a[2] = sat32(rs(2 * (x * z + w * y), 30));
  a[3] = sat32(rs(2 * (x * y + w * z), 30));
  a[4] = sat32(rs(one - 2 * (x * x + z * z), 30));
  a[5] = sat32(rs(2 * (y * z - w * x), 30));
  a[6] = sat32(rs(2 * (x * z - w * y), 30));
  a[7] = sat32(rs(2 * (y * z + w * x), 30));
  a[8] = sat32(rs(one - 2 * (x * x + y * y), 30));
}

inline void homography(const Pose& render, const Pose& latched, const Geom& geom, Trace& out) {
  relative_rotation(render.q, latched.q, out.q_rel);
  rotation(out.q_rel, out.r_rel);
  rotation(render.q, out.r_render);
  const int32_t* rot = out.r_rel;
  const int32_t* rot_render = out.r_render;

  // Translation
  for (int i = 0; i < 3; i++) out.dp[i] = sat32(wide(render.t[i]) - wide(latched.t[i]));
  for (int i = 0; i < 3; i++) {
    wide moved = wide(rot_render[0 * 3 + i]) * out.dp[0] + wide(rot_render[1 * 3 + i]) * out.dp[1] +
                 wide(rot_render[2 * 3 + i]) * out.dp[2];
    out.u[i] = sat32(rs(moved, 30));
    wide eye = wide(rot[i * 3 + 0]) * geom.eye[0] + wide(rot[i * 3 + 1]) * geom.eye[1] +
               wide(rot[i * 3 + 2]) * geom.eye[2];
    out.re[i] = sat32(rs(eye, 30));
    out.t[i] = sat32(wide(out.u[i]) + geom.eye[i] - out.re[i]);
  }

  // Plane term
  for (int j = 0; j < 3; j++) out.m[j] = sat32(rs(wide(geom.n[j]) * geom.g, 30));
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      out.mmat[i * 3 + j] = sat32(wide(rot[i * 3 + j]) - rs(wide(out.t[i]) * out.m[j], 18));

  // Mesh and source matrices
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      wide sum = 0;
      for (int k = 0; k < 3; k++) sum += wide(out.mmat[i * 3 + k]) * geom.k[k * 3 + j];
      out.nmat[i * 3 + j] = sat32(rs(sum, 30));
    }
  for (int j = 0; j < 3; j++) {
    out.h[0 * 3 + j] =
        sat32(rs(wide(geom.fx) * out.nmat[0 * 3 + j] + wide(geom.cx) * out.nmat[2 * 3 + j], 28));
    out.h[1 * 3 + j] =
        sat32(rs(wide(geom.fy) * out.nmat[1 * 3 + j] + wide(geom.cy) * out.nmat[2 * 3 + j], 28));
    out.h[2 * 3 + j] = out.nmat[2 * 3 + j];
  }
}

// Homography of the same registers in double precision, quaternions normalized
inline void homography_exact(const Pose& render, const Pose& latched, const Geom& geom,
                             double h[9]) {
  const double q30 = std::ldexp(1.0, 30), q24 = std::ldexp(1.0, 24);
  auto rotation = [](const int32_t q[4], double a[9]) {
    double w = q[0], x = q[1], y = q[2], z = q[3];
    double length = std::sqrt(w * w + x * x + y * y + z * z);
    w /= length, x /= length, y /= length, z /= length;
    double m[9] = {1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y),
                   2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x),
                   2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)};
    std::memcpy(a, m, sizeof m);
  };
  double rr[9], rd[9];
  rotation(render.q, rr);
  rotation(latched.q, rd);

  // R = Rr^T Rd, t = Rr^T (pr - pd) + e - R e
  double r[9] = {}, t[3] = {}, m[9], n[9];
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      for (int k = 0; k < 3; k++) r[i * 3 + j] += rr[k * 3 + i] * rd[k * 3 + j];
  for (int i = 0; i < 3; i++) {
    double eye = geom.eye[i] / q24, rotated_eye = 0, moved = 0;
    for (int k = 0; k < 3; k++) {
      moved += rr[k * 3 + i] * (render.t[k] - latched.t[k]) / q24;
      rotated_eye += r[i * 3 + k] * geom.eye[k] / q24;
    }
    t[i] = moved + eye - rotated_eye;
  }
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) m[i * 3 + j] = r[i * 3 + j] - t[i] * geom.n[j] / q30 * geom.g / q24;
  const double k_scale[3] = {std::ldexp(1.0, -40), std::ldexp(1.0, -40), std::ldexp(1.0, -28)};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      n[i * 3 + j] = 0;
      for (int k = 0; k < 3; k++) n[i * 3 + j] += m[i * 3 + k] * geom.k[k * 3 + j] * k_scale[j];
    }
  for (int j = 0; j < 3; j++) {
    h[0 * 3 + j] = geom.fx / 65536.0 * n[0 * 3 + j] + geom.cx / 65536.0 * n[2 * 3 + j];
    h[1 * 3 + j] = geom.fy / 65536.0 * n[1 * 3 + j] + geom.cy / 65536.0 * n[2 * 3 + j];
    h[2 * 3 + j] = n[2 * 3 + j];
  }
}

// =============================================================================
// Corner path
// =============================================================================
inline int32_t corner_direction(int32_t v00, int32_t v10, int32_t v01, int32_t v11, int64_t fx,
                                int64_t fy, int cell_log2) {
  int64_t cell = int64_t(1) << cell_log2;
  wide sum = wide(v00) * (cell - fx) * (cell - fy) + wide(v10) * fx * (cell - fy) +
             wide(v01) * (cell - fx) * fy + wide(v11) * fx * fy;
  return int32_t(rs(sum, 2 * cell_log2 - 4));
}

inline uint32_t recip_seed(uint32_t index) {
  return uint32_t(((uint64_t(1) << 26) + 513 + 2 * index) / (1026 + 4 * uint64_t(index)));
}

// Returns false when a difference of the Newton steps is not positive
inline bool recip(uint64_t wm, uint64_t& result) {
  uint64_t y0 = recip_seed((wm >> 15) & 255);
  wide d1 = (wide(1) << 40) - wide(wm) * y0;
  uint64_t e1 = uint64_t(d1 >> 20);
  uint64_t y1 = uint64_t((wide(y0) * e1) >> 11);
  wide d2 = (wide(1) << 48) - wide(wm) * y1;
  uint64_t e2 = uint64_t(d2 >> 18);
  result = uint64_t((wide(y1) * e2) >> 23);
  return d1 > 0 && d2 > 0;
}

// h in the register order of the homography; false for an invalid corner
inline bool corner_project(const int32_t h[9], int32_t dx, int32_t dy, bool dir_valid, int32_t& u,
                           int32_t& v) {
  u = v = 0;
  wide x = wide(h[0]) * dx + wide(h[1]) * dy + wide(h[2]) * 65536;
  wide y = wide(h[3]) * dx + wide(h[4]) * dy + wide(h[5]) * 65536;
  wide w = wide(h[6]) * dx + wide(h[7]) * dy + wide(h[8]) * 65536;
  if (!dir_valid || !(w > (wide(1) << 40) && w < (wide(1) << 48))) return false;
  int msb = 0;
  while ((w >> (msb + 1)) != 0) msb++;
  int s = 47 - msb;
  wide normalized = w << s;
  uint64_t wm = uint64_t(normalized >> 24);
  uint64_t y2 = 0;
  recip(wm, y2);
  wide xr = sat32(rs(x, 16));
  wide yr = sat32(rs(y, 16));
  u = int32_t(sat(rs(xr * y2, 37 - s), 28));
  v = int32_t(sat(rs(yr * y2, 37 - s), 28));
  return true;
}

// =============================================================================
// Pixel path
// =============================================================================
inline int32_t pixel_coord(int32_t c00, int32_t c10, int32_t c01, int32_t c11, int64_t a,
                           int64_t j) {
  wide p = wide(16 - a) * (4 - j) * c00 + wide(a) * (4 - j) * c10 + wide(16 - a) * j * c01 +
           wide(a) * j * c11;
  return int32_t(sat(rs(p, 10), 24));
}

inline uint32_t edge_fade(int32_t u, int32_t v, int64_t width, int64_t height, int64_t gain) {
  if (gain == 0) return 256;
  int64_t dist = u;
  if (v < dist) dist = v;
  if ((width - 1) * 256 - u < dist) dist = (width - 1) * 256 - u;
  if ((height - 1) * 256 - v < dist) dist = (height - 1) * 256 - v;
  int64_t fade = int64_t(fl(wide(dist) * gain, 16));
  if (fade < 0) fade = 0;
  if (fade > 256) fade = 256;
  return uint32_t(fade);
}

struct Footprint {
  int64_t x0, y0;
  uint32_t fx, fy;
  uint32_t weight[4];
  uint32_t outside;
  uint32_t fetch;
};

inline Footprint footprint(int32_t u, int32_t v, int64_t width, int64_t height, bool valid) {
  Footprint f{};
  f.x0 = int64_t(fl(u, 8));
  f.y0 = int64_t(fl(v, 8));
  f.fx = uint32_t(u) & 255;
  f.fy = uint32_t(v) & 255;
  f.weight[0] = (256 - f.fx) * (256 - f.fy);
  f.weight[1] = f.fx * (256 - f.fy);
  f.weight[2] = (256 - f.fx) * f.fy;
  f.weight[3] = f.fx * f.fy;
  for (int texel = 0; texel < 4; texel++) {
    int64_t x = f.x0 + (texel & 1);
    int64_t y = f.y0 + (texel >> 1);
    bool outside = x < 0 || x >= width || y < 0 || y >= height;
    if (outside) f.outside |= 1u << texel;
    if (f.weight[texel] != 0 && !outside && valid) f.fetch |= 1u << texel;
  }
  return f;
}

// Texel columns and rows spanned by the nonzero-weight texels of both pixels
inline bool pair_split(const Footprint& left, const Footprint& right) {
  int64_t low_x = INT64_MAX, high_x = INT64_MIN, low_y = INT64_MAX, high_y = INT64_MIN;
  for (const Footprint* f : {&left, &right})
    for (int texel = 0; texel < 4; texel++) {
      if (f->weight[texel] == 0) continue;
      int64_t x = f->x0 + (texel & 1);
      int64_t y = f->y0 + (texel >> 1);
      if (x < low_x) low_x = x;
      if (x > high_x) high_x = x;
      if (y < low_y) low_y = y;
      if (y > high_y) high_y = y;
    }
  return high_x - low_x + 1 > 4 || high_y - low_y + 1 > 4;
}

inline uint32_t border16(uint32_t component) { return (component << 6) + (component >> 4); }

inline uint32_t filter_linear(const uint32_t t[4], uint32_t fx, uint32_t fy) {
  wide top = wide(t[0]) * (256 - fx) + wide(t[1]) * fx;
  wide bottom = wide(t[2]) * (256 - fx) + wide(t[3]) * fx;
  return uint32_t(rs(top * (256 - fy) + bottom * fy, 16));
}

inline uint32_t output10(uint32_t g) { return (g - (g >> 10) + 32) >> 6; }

inline uint32_t filter(const uint32_t t[4], uint32_t fx, uint32_t fy, uint32_t fade, bool valid,
                       uint32_t border10) {
  uint32_t g = valid ? uint32_t(rs(wide(filter_linear(t, fx, fy)) * fade, 8)) : border16(border10);
  return output10(g);
}

}  // namespace spec
