/* =============================================================================
 * bat_model.h: fixed-point reference functions, C interface
 * =============================================================================
 */

#ifndef BAT_MODEL_H
#define BAT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ===========================================================================
 * Number formats
 * ===========================================================================
 * Quaternions and plane normals are Q2.30, positions Q8.24, focal lengths and
 * principal points Q16.16. Homography entries follow the interface
 * specification, Arithmetic, Plane Term and Homography.
 */

enum {
  BAT_FMT_RGBA8_UNORM = 0,
  BAT_FMT_RGBA8_SRGB  = 1,
  BAT_FMT_RGB10A2     = 2,
  BAT_FMT_RGBA16F     = 3
};

/* Rounding primitives */
int64_t bat_rs(int64_t value, int shift);
int64_t bat_fl(int64_t value, int shift);
int64_t bat_sat(int64_t value, int bits);

/* ===========================================================================
 * Pose and homography
 * ===========================================================================
 */
typedef struct {
  int32_t q[4]; /* w, x, y, z */
  int32_t t[3]; /* head position x, y, z */
} bat_pose_t;

typedef struct {
  int32_t src_fx;
  int32_t src_fy;
  int32_t src_cx;
  int32_t src_cy;
  int32_t eye_ofs[3];
  int32_t kmesh[9]; /* row-major */
  int32_t plane_n[3];
  int32_t plane_inv_dist;
} bat_eye_geom_t;

/* Intermediate values, for unit tests of the pipeline stages */
typedef struct {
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
} bat_homography_trace_t;

void bat_relative_rotation(const int32_t render_q[4], const int32_t latched_q[4],
                           int32_t q_rel[4]);
void bat_rotation_matrix(const int32_t q[4], int32_t matrix[9]);
void bat_homography(const bat_pose_t* render, const bat_pose_t* latched,
                    const bat_eye_geom_t* geom, int32_t h[9],
                    bat_homography_trace_t* trace /* may be NULL */);

/* ===========================================================================
 * Corner path
 * ===========================================================================
 */

/* One component at block corner offset (fx, fy) inside a cell of 2^k pixels.
 * v00 = v(cx, cy), v10 = v(cx+1, cy), v01 = v(cx, cy+1), v11 = v(cx+1, cy+1).
 * Returns D, signed with 4 fraction bits. */
int32_t bat_corner_direction(int32_t v00, int32_t v10, int32_t v01, int32_t v11,
                             uint32_t fx, uint32_t fy, uint32_t cell_log2);

uint32_t bat_recip_seed(uint32_t index);
/* wm in [2^23, 2^24); returns about 2^53 / wm */
uint64_t bat_recip(uint32_t wm);

/* Returns 1 when the corner is valid; u and v are Q16.12, zero when invalid */
int bat_corner_project(const int32_t h[9], int32_t dx, int32_t dy, int dir_valid,
                       int32_t* u, int32_t* v);

/* ===========================================================================
 * Pixel path
 * ===========================================================================
 */

/* Corner coordinates Q16.12; pixel offset a = 0..15, line j = 0..3; Q16.8 */
int32_t bat_pixel_coord(int32_t c00, int32_t c10, int32_t c01, int32_t c11, uint32_t a,
                        uint32_t j);

/* Fade factor, 0..256 */
uint32_t bat_edge_fade(int32_t u, int32_t v, uint32_t buf_width, uint32_t buf_height,
                       uint32_t gain);

typedef struct {
  int32_t x0;
  int32_t y0;
  uint32_t fx;
  uint32_t fy;
  uint32_t weight[4];   /* texel 00, 10, 01, 11 */
  uint32_t outside;     /* bit per texel, same order */
  uint32_t fetch;       /* bit per texel read from memory */
} bat_footprint_t;

void bat_footprint(int32_t u, int32_t v, uint32_t buf_width, uint32_t buf_height,
                   int channel_valid, bat_footprint_t* footprint);

/* Texels t[4] in footprint order, 16-bit linear. Outside texels must already
 * be replaced by the border value. Returns the 10-bit output component. */
uint32_t bat_bilinear(const uint32_t texel[4], uint32_t fx, uint32_t fy, uint32_t fade,
                      int channel_valid, uint32_t border10);
/* The 16-bit value f before fade and output rounding */
uint32_t bat_bilinear_linear(const uint32_t texel[4], uint32_t fx, uint32_t fy);
/* 10-bit border component to 16 bits */
uint32_t bat_border16(uint32_t border10);

/* 1 when the two pixels' nonzero-weight texels span more than 4 on an axis */
int bat_pair_split(const bat_footprint_t* left, const bat_footprint_t* right);

/* ===========================================================================
 * Texel formats
 * ===========================================================================
 */
uint32_t bat_srgb_to_linear(uint32_t value8);
uint32_t bat_half_to_linear(uint32_t half);
uint32_t bat_unorm10_to_linear(uint32_t value10);

/* One texel from its bytes (4 or 8 per the format), as 16-bit R, G, B */
void bat_unpack_texel(uint32_t format, const uint8_t* bytes, uint32_t rgb[3]);
/* A whole tile from 64 (or 128 for RGBA16F) bytes; rgb[texel][channel] */
void bat_unpack_tile(uint32_t format, const uint8_t* bytes, uint32_t rgb[16][3]);

/* 30-bit output pixel from three 10-bit components */
uint32_t bat_pack_pixel(uint32_t red, uint32_t green, uint32_t blue);

#ifdef __cplusplus
}
#endif

#endif
