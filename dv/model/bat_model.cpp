// =============================================================================
// bat_model.cpp: fixed-point reference functions
// =============================================================================

#include "bat_model.h"

#include <cmath>
#include <cstdlib>

namespace {

typedef __int128 wide_t;

wide_t rs_wide(wide_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (wide_t(1) << (shift - 1))) >> shift;
}

wide_t fl_wide(wide_t value, int shift) {
  if (shift <= 0) return value;
  return value >> shift;
}

int64_t sat_wide(wide_t value, int bits) {
  wide_t high = (wide_t(1) << (bits - 1)) - 1;
  wide_t low = -(wide_t(1) << (bits - 1));
  if (value > high) return int64_t(high);
  if (value < low) return int64_t(low);
  return int64_t(value);
}

int32_t rs_sat32(wide_t value, int shift) { return int32_t(sat_wide(rs_wide(value, shift), 32)); }

}  // namespace

extern "C" {

int64_t bat_rs(int64_t value, int shift) { return int64_t(rs_wide(value, shift)); }
int64_t bat_fl(int64_t value, int shift) { return int64_t(fl_wide(value, shift)); }
int64_t bat_sat(int64_t value, int bits) { return sat_wide(value, bits); }

// ===========================================================================
// Relative rotation
// ===========================================================================
void bat_relative_rotation(const int32_t render_q[4], const int32_t latched_q[4],
                           int32_t q_rel[4]) {
  wide_t rw = render_q[0], rx = render_q[1], ry = render_q[2], rz = render_q[3];
  wide_t dw = latched_q[0], dx = latched_q[1], dy = latched_q[2], dz = latched_q[3];
  q_rel[0] = rs_sat32(rw * dw + rx * dx + ry * dy + rz * dz, 30);
  q_rel[1] = rs_sat32(rw * dx - rx * dw - ry * dz + rz * dy, 30);
  q_rel[2] = rs_sat32(rw * dy + rx * dz - ry * dw - rz * dx, 30);
  q_rel[3] = rs_sat32(rw * dz - rx * dy + ry * dx - rz * dw, 30);
}

// ===========================================================================
// Rotation matrix
// ===========================================================================
void bat_rotation_matrix(const int32_t q[4], int32_t a[9]) {
  wide_t w = q[0], x = q[1], y = q[2], z = q[3];
  wide_t one = wide_t(1) << 60;
  wide_t pxx = x * x, pyy = y * y, pzz = z * z;
  wide_t pxy = x * y, pxz = x * z, pyz = y * z;
  wide_t pwx = w * x, pwy = w * y, pwz = w * z;
  a[0] = rs_sat32(one - 2 * (pyy + pzz), 30);
  a[1] = rs_sat32(2 * (pxy - pwz), 30);
  a[2] = rs_sat32(2 * (pxz + pwy), 30);
  a[3] = rs_sat32(2 * (pxy + pwz), 30);
  a[4] = rs_sat32(one - 2 * (pxx + pzz), 30);
  a[5] = rs_sat32(2 * (pyz - pwx), 30);
  a[6] = rs_sat32(2 * (pxz - pwy), 30);
  a[7] = rs_sat32(2 * (pyz + pwx), 30);
  a[8] = rs_sat32(one - 2 * (pxx + pyy), 30);
}

// ===========================================================================
// Homography
// ===========================================================================
void bat_homography(const bat_pose_t* render, const bat_pose_t* latched,
                    const bat_eye_geom_t* geom, int32_t h[9], bat_homography_trace_t* trace) {
  bat_homography_trace_t local;
  bat_homography_trace_t& tr = trace != nullptr ? *trace : local;

  // Rotations
  bat_relative_rotation(render->q, latched->q, tr.q_rel);
  bat_rotation_matrix(tr.q_rel, tr.r_rel);
  bat_rotation_matrix(render->q, tr.r_render);
  const int32_t* R = tr.r_rel;
  const int32_t* Rr = tr.r_render;

  // Translation in the render eye frame
  for (int i = 0; i < 3; ++i) {
    tr.dp[i] = int32_t(sat_wide(wide_t(render->t[i]) - wide_t(latched->t[i]), 32));
  }
  for (int i = 0; i < 3; ++i) {
    wide_t sum_u = wide_t(Rr[0 * 3 + i]) * tr.dp[0] + wide_t(Rr[1 * 3 + i]) * tr.dp[1] +
                   wide_t(Rr[2 * 3 + i]) * tr.dp[2];
    tr.u[i] = rs_sat32(sum_u, 30);
    wide_t sum_re = wide_t(R[i * 3 + 0]) * geom->eye_ofs[0] +
                    wide_t(R[i * 3 + 1]) * geom->eye_ofs[1] +
                    wide_t(R[i * 3 + 2]) * geom->eye_ofs[2];
    tr.re[i] = rs_sat32(sum_re, 30);
  }
  for (int i = 0; i < 3; ++i) {
    tr.t[i] = int32_t(sat_wide(wide_t(tr.u[i]) + geom->eye_ofs[i] - tr.re[i], 32));
  }

  // Plane term
  for (int j = 0; j < 3; ++j) {
    tr.m[j] = rs_sat32(wide_t(geom->plane_n[j]) * geom->plane_inv_dist, 30);
  }
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) {
      wide_t term = rs_wide(wide_t(tr.t[i]) * tr.m[j], 18);
      tr.mmat[i * 3 + j] = int32_t(sat_wide(wide_t(R[i * 3 + j]) - term, 32));
    }
  }

  // Mesh mapping
  const int32_t* K = geom->kmesh;
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) {
      wide_t sum = wide_t(tr.mmat[i * 3 + 0]) * K[0 * 3 + j] +
                   wide_t(tr.mmat[i * 3 + 1]) * K[1 * 3 + j] +
                   wide_t(tr.mmat[i * 3 + 2]) * K[2 * 3 + j];
      tr.nmat[i * 3 + j] = rs_sat32(sum, 30);
    }
  }

  // Source projection
  for (int j = 0; j < 3; ++j) {
    tr.h[0 * 3 + j] = rs_sat32(
        wide_t(geom->src_fx) * tr.nmat[0 * 3 + j] + wide_t(geom->src_cx) * tr.nmat[2 * 3 + j], 28);
    tr.h[1 * 3 + j] = rs_sat32(
        wide_t(geom->src_fy) * tr.nmat[1 * 3 + j] + wide_t(geom->src_cy) * tr.nmat[2 * 3 + j], 28);
    tr.h[2 * 3 + j] = tr.nmat[2 * 3 + j];
  }
  for (int i = 0; i < 9; ++i) h[i] = tr.h[i];
}

// ===========================================================================
// Corner direction
// ===========================================================================
int32_t bat_corner_direction(int32_t v00, int32_t v10, int32_t v01, int32_t v11, uint32_t fx,
                             uint32_t fy, uint32_t cell_log2) {
  int64_t cell = int64_t(1) << cell_log2;
  int64_t sum = int64_t(v00) * (cell - fx) * (cell - fy) + int64_t(v10) * fx * (cell - fy) +
                int64_t(v01) * (cell - fx) * fy + int64_t(v11) * fx * fy;
  return int32_t(rs_wide(sum, int(2 * cell_log2 - 4)));
}

// ===========================================================================
// Reciprocal
// ===========================================================================
uint32_t bat_recip_seed(uint32_t index) {
  uint64_t numerator = (uint64_t(1) << 26) + 513 + 2 * uint64_t(index);
  return uint32_t(numerator / (1026 + 4 * uint64_t(index)));
}

uint64_t bat_recip(uint32_t wm) {
  int64_t w = wm;
  int64_t y0 = bat_recip_seed((wm >> 15) & 255);
  int64_t e1 = ((int64_t(1) << 40) - w * y0) >> 20;
  int64_t y1 = (y0 * e1) >> 11;
  int64_t e2 = ((int64_t(1) << 48) - w * y1) >> 18;
  int64_t y2 = (y1 * e2) >> 23;
  return uint64_t(y2);
}

// ===========================================================================
// Corner projection
// ===========================================================================
int bat_corner_project(const int32_t h[9], int32_t dx, int32_t dy, int dir_valid, int32_t* u,
                       int32_t* v) {
  wide_t x_sum = wide_t(h[0]) * dx + wide_t(h[1]) * dy + wide_t(h[2]) * 65536;
  wide_t y_sum = wide_t(h[3]) * dx + wide_t(h[4]) * dy + wide_t(h[5]) * 65536;
  wide_t w_sum = wide_t(h[6]) * dx + wide_t(h[7]) * dy + wide_t(h[8]) * 65536;
  *u = 0;
  *v = 0;
  if (!dir_valid) return 0;
  if (!(w_sum > (wide_t(1) << 40) && w_sum < (wide_t(1) << 48))) return 0;

  int msb = 47;
  while (((w_sum >> msb) & 1) == 0) --msb;
  int shift = 47 - msb;
  wide_t wn = w_sum << shift;
  uint32_t wm = uint32_t(wn >> 24);
  wide_t y2 = wide_t(bat_recip(wm));
  wide_t xr = sat_wide(rs_wide(x_sum, 16), 32);
  wide_t yr = sat_wide(rs_wide(y_sum, 16), 32);
  *u = int32_t(sat_wide(rs_wide(xr * y2, 37 - shift), 28));
  *v = int32_t(sat_wide(rs_wide(yr * y2, 37 - shift), 28));
  return 1;
}

// ===========================================================================
// Pixel coordinate
// ===========================================================================
int32_t bat_pixel_coord(int32_t c00, int32_t c10, int32_t c01, int32_t c11, uint32_t a,
                        uint32_t j) {
  int64_t ia = a, ij = j;
  int64_t sum = (16 - ia) * (4 - ij) * c00 + ia * (4 - ij) * c10 + (16 - ia) * ij * c01 +
                ia * ij * c11;
  return int32_t(sat_wide(rs_wide(sum, 10), 24));
}

// ===========================================================================
// Edge fade
// ===========================================================================
uint32_t bat_edge_fade(int32_t u, int32_t v, uint32_t buf_width, uint32_t buf_height,
                       uint32_t gain) {
  if (gain == 0) return 256;
  int64_t dist = u;
  if (v < dist) dist = v;
  int64_t right = (int64_t(buf_width) - 1) * 256 - u;
  int64_t bottom = (int64_t(buf_height) - 1) * 256 - v;
  if (right < dist) dist = right;
  if (bottom < dist) dist = bottom;
  int64_t fade = int64_t(fl_wide(wide_t(dist) * gain, 16));
  if (fade < 0) fade = 0;
  if (fade > 256) fade = 256;
  return uint32_t(fade);
}

// ===========================================================================
// Footprint
// ===========================================================================
void bat_footprint(int32_t u, int32_t v, uint32_t buf_width, uint32_t buf_height,
                   int channel_valid, bat_footprint_t* fp) {
  fp->x0 = int32_t(fl_wide(u, 8));
  fp->y0 = int32_t(fl_wide(v, 8));
  fp->fx = uint32_t(u) & 255;
  fp->fy = uint32_t(v) & 255;
  fp->weight[0] = (256 - fp->fx) * (256 - fp->fy);
  fp->weight[1] = fp->fx * (256 - fp->fy);
  fp->weight[2] = (256 - fp->fx) * fp->fy;
  fp->weight[3] = fp->fx * fp->fy;
  fp->outside = 0;
  fp->fetch = 0;
  for (int texel = 0; texel < 4; ++texel) {
    int64_t x = int64_t(fp->x0) + (texel & 1);
    int64_t y = int64_t(fp->y0) + (texel >> 1);
    bool outside = x < 0 || x >= int64_t(buf_width) || y < 0 || y >= int64_t(buf_height);
    if (outside) fp->outside |= 1u << texel;
    if (!outside && fp->weight[texel] != 0 && channel_valid) fp->fetch |= 1u << texel;
  }
}

// ===========================================================================
// Bilinear filter and output rounding
// ===========================================================================
uint32_t bat_border16(uint32_t border10) { return ((border10 & 1023) << 6) + ((border10 & 1023) >> 4); }

uint32_t bat_bilinear_linear(const uint32_t t[4], uint32_t fx, uint32_t fy) {
  int64_t top = int64_t(t[0]) * (256 - fx) + int64_t(t[1]) * fx;
  int64_t bot = int64_t(t[2]) * (256 - fx) + int64_t(t[3]) * fx;
  return uint32_t(rs_wide(top * (256 - fy) + bot * fy, 16));
}

uint32_t bat_bilinear(const uint32_t t[4], uint32_t fx, uint32_t fy, uint32_t fade,
                      int channel_valid, uint32_t border10) {
  int64_t g;
  if (channel_valid) {
    int64_t f = bat_bilinear_linear(t, fx, fy);
    g = int64_t(rs_wide(f * fade, 8));
  } else {
    g = bat_border16(border10);
  }
  return uint32_t((g - (g >> 10) + 32) >> 6);
}

// ===========================================================================
// Pair split
// ===========================================================================
static void nonzero_span(const bat_footprint_t* fp, int64_t& x_lo, int64_t& x_hi, int64_t& y_lo,
                         int64_t& y_hi) {
  for (int texel = 0; texel < 4; ++texel) {
    if (fp->weight[texel] == 0) continue;
    int64_t x = int64_t(fp->x0) + (texel & 1);
    int64_t y = int64_t(fp->y0) + (texel >> 1);
    if (x < x_lo) x_lo = x;
    if (x > x_hi) x_hi = x;
    if (y < y_lo) y_lo = y;
    if (y > y_hi) y_hi = y;
  }
}

int bat_pair_split(const bat_footprint_t* left, const bat_footprint_t* right) {
  int64_t x_lo = INT64_MAX, x_hi = INT64_MIN, y_lo = INT64_MAX, y_hi = INT64_MIN;
  nonzero_span(left, x_lo, x_hi, y_lo, y_hi);
  nonzero_span(right, x_lo, x_hi, y_lo, y_hi);
  return (x_hi - x_lo + 1 > 4) || (y_hi - y_lo + 1 > 4);
}

// ===========================================================================
// Texel formats
// ===========================================================================
uint32_t bat_srgb_to_linear(uint32_t value8) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i < 256; ++i) {
      double c = i / 255.0;
      double linear = c <= 0.04045 ? c / 12.92 : std::pow((c + 0.055) / 1.055, 2.4);
      table[i] = uint32_t(std::floor(65535.0 * linear + 0.5));
    }
    ready = true;
  }
  return table[value8 & 255];
}

uint32_t bat_half_to_linear(uint32_t half) {
  uint32_t sign = (half >> 15) & 1;
  uint32_t exponent = (half >> 10) & 31;
  uint32_t mantissa = half & 1023;
  if (sign) return 0;
  if (exponent == 31) return mantissa == 0 ? 65535 : 0;
  if (exponent == 0) return uint32_t(rs_wide(mantissa, 8));
  if (exponent <= 8) return uint32_t(rs_wide(1024 + mantissa, int(9 - exponent)));
  uint64_t value = uint64_t(1024 + mantissa) << (exponent - 9);
  return value > 65535 ? 65535 : uint32_t(value);
}

uint32_t bat_unorm10_to_linear(uint32_t value10) {
  value10 &= 1023;
  return value10 * 64 + (value10 >> 4);
}

void bat_unpack_texel(uint32_t format, const uint8_t* bytes, uint32_t rgb[3]) {
  switch (format & 3) {
    case BAT_FMT_RGBA8_UNORM:
      for (int c = 0; c < 3; ++c) rgb[c] = uint32_t(bytes[c]) * 257;
      break;
    case BAT_FMT_RGBA8_SRGB:
      for (int c = 0; c < 3; ++c) rgb[c] = bat_srgb_to_linear(bytes[c]);
      break;
    case BAT_FMT_RGB10A2: {
      uint32_t word = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
                      uint32_t(bytes[3]) << 24;
      for (int c = 0; c < 3; ++c) rgb[c] = bat_unorm10_to_linear(word >> (10 * c));
      break;
    }
    default:
      for (int c = 0; c < 3; ++c) {
        rgb[c] = bat_half_to_linear(uint32_t(bytes[2 * c]) | uint32_t(bytes[2 * c + 1]) << 8);
      }
      break;
  }
}

void bat_unpack_tile(uint32_t format, const uint8_t* bytes, uint32_t rgb[16][3]) {
  uint32_t texel_bytes = (format & 3) == BAT_FMT_RGBA16F ? 8 : 4;
  for (int texel = 0; texel < 16; ++texel) {
    bat_unpack_texel(format, bytes + texel * texel_bytes, rgb[texel]);
  }
}

uint32_t bat_pack_pixel(uint32_t red, uint32_t green, uint32_t blue) {
  return (red & 1023) << 20 | (green & 1023) << 10 | (blue & 1023);
}

}  // extern "C"
