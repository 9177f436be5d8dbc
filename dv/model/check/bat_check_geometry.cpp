// =============================================================================
// bat_check_geometry.cpp: homography, corners, reciprocal and pixel coordinates
// =============================================================================

#include <cmath>
#include <cstring>

#include "bat_model.h"
#include "bat_model_check.h"
#include "bat_spec_calc.h"

namespace check {

namespace {

constexpr double Q30 = 1073741824.0;
constexpr double Q24 = 16777216.0;
constexpr double PI = 3.14159265358979323846;

int32_t to_fixed(double value, double scale) { return int32_t(std::llround(value * scale)); }

// Unit quaternion of a rotation by angle degrees about an axis
void axis_angle(double x, double y, double z, double degrees, int32_t q[4]) {
  double length = std::sqrt(x * x + y * y + z * z);
  double half = degrees * PI / 360.0;
  q[0] = to_fixed(std::cos(half), Q30);
  q[1] = to_fixed(std::sin(half) * x / length, Q30);
  q[2] = to_fixed(std::sin(half) * y / length, Q30);
  q[3] = to_fixed(std::sin(half) * z / length, Q30);
}

void random_unit_quaternion(Random& random, int32_t q[4]) {
  std::normal_distribution<double> normal;
  double c[4], length = 0;
  for (auto& value : c) {
    value = normal(random);
    length += value * value;
  }
  length = std::sqrt(length);
  for (int i = 0; i < 4; i++) q[i] = to_fixed(c[i] / length, Q30);
}

// Register values of a pinhole eye with a mesh unit of 2^-12 tangent
spec::Geom pinhole_geom(double focal, double centre_x, double centre_y) {
  spec::Geom geom{};
  geom.fx = geom.fy = to_fixed(focal, 65536.0);
  geom.cx = to_fixed(centre_x, 65536.0);
  geom.cy = to_fixed(centre_y, 65536.0);
  geom.k[0] = geom.k[4] = geom.k[8] = 1 << 28;
  geom.n[2] = 1 << 30;
  return geom;
}

// Product a x b of two quaternions, the head motion b applied in the frame of a
void compose(const int32_t a[4], const int32_t b[4], int32_t out[4]) {
  double aw = a[0] / Q30, ax = a[1] / Q30, ay = a[2] / Q30, az = a[3] / Q30;
  double bw = b[0] / Q30, bx = b[1] / Q30, by = b[2] / Q30, bz = b[3] / Q30;
  out[0] = to_fixed(aw * bw - ax * bx - ay * by - az * bz, Q30);
  out[1] = to_fixed(aw * bx + ax * bw + ay * bz - az * by, Q30);
  out[2] = to_fixed(aw * by - ax * bz + ay * bw + az * bx, Q30);
  out[3] = to_fixed(aw * bz + ax * by - ay * bx + az * bw, Q30);
}

void to_model(const spec::Pose& pose, bat_pose_t& out) {
  std::memcpy(out.q, pose.q, sizeof out.q);
  std::memcpy(out.t, pose.t, sizeof out.t);
}

void to_model(const spec::Geom& geom, bat_eye_geom_t& out) {
  out.src_fx = geom.fx;
  out.src_fy = geom.fy;
  out.src_cx = geom.cx;
  out.src_cy = geom.cy;
  std::memcpy(out.eye_ofs, geom.eye, sizeof out.eye_ofs);
  std::memcpy(out.kmesh, geom.k, sizeof out.kmesh);
  std::memcpy(out.plane_n, geom.n, sizeof out.plane_n);
  out.plane_inv_dist = geom.g;
}

std::string list(const int32_t* values, int count) {
  std::string text;
  for (int i = 0; i < count; i++) text += format("%s%d", i ? " " : "", values[i]);
  return text;
}

// Every traced step of one homography, field by field
void compare_homography(Group& group, const char* label, const spec::Pose& render,
                        const spec::Pose& latched, const spec::Geom& geom) {
  spec::Trace expected;
  spec::homography(render, latched, geom, expected);
  bat_pose_t model_render, model_latched;
  bat_eye_geom_t model_geom;
  to_model(render, model_render);
  to_model(latched, model_latched);
  to_model(geom, model_geom);
  int32_t h[9];
  bat_homography_trace_t trace;
  std::memset(&trace, 0, sizeof trace);
  bat_homography(&model_render, &model_latched, &model_geom, h, &trace);

  struct Field {
    const char* name;
    const int32_t* spec_value;
    const int32_t* model_value;
    int count;
  };
  const Field fields[] = {
      {"q_rel", expected.q_rel, trace.q_rel, 4}, {"r_rel", expected.r_rel, trace.r_rel, 9},
      {"r_render", expected.r_render, trace.r_render, 9}, {"dp", expected.dp, trace.dp, 3},
      {"u", expected.u, trace.u, 3}, {"re", expected.re, trace.re, 3},
      {"t", expected.t, trace.t, 3}, {"m", expected.m, trace.m, 3},
      {"mmat", expected.mmat, trace.mmat, 9}, {"nmat", expected.nmat, trace.nmat, 9},
      {"h (trace)", expected.h, trace.h, 9}, {"h", expected.h, h, 9}};
  for (const Field& field : fields)
    for (int i = 0; i < field.count; i++)
      group.expect(field.spec_value[i] == field.model_value[i],
                   format("%s %s[%d]: spec %d model %d (spec %s, model %s)", label, field.name, i,
                          field.spec_value[i], field.model_value[i],
                          list(field.spec_value, field.count).c_str(),
                          list(field.model_value, field.count).c_str()));
}

}  // namespace

// =============================================================================
// Homography
// =============================================================================
void check_geometry(Random& random, std::vector<Group>& groups) {
  Group hand("homography, hand-chosen poses"), reading("homography against double"),
      random_poses("homography, random poses"), saturated("homography, full-range registers"),
      rotation("rotation steps");

  // Identity, pure yaw, pure roll, and a translation seen on a focal plane
  spec::Pose identity{{1 << 30, 0, 0, 0}, {0, 0, 0}};
  spec::Pose yaw = identity, roll = identity, moved = identity, turned_render = identity;
  axis_angle(0, 1, 0, 10.0, yaw.q);
  axis_angle(0, 0, 1, 30.0, roll.q);
  moved.t[0] = to_fixed(0.05, Q24);
  moved.t[1] = to_fixed(-0.02, Q24);
  moved.t[2] = to_fixed(0.01, Q24);
  axis_angle(1, 2, 3, 20.0, turned_render.q);
  turned_render.t[2] = to_fixed(1.5, Q24);

  spec::Geom plain = pinhole_geom(500.0, 640.0, 480.0);
  spec::Geom plane = plain;
  plane.eye[0] = to_fixed(-0.032, Q24);
  plane.n[0] = to_fixed(0.6, Q30);
  plane.n[1] = 0;
  plane.n[2] = to_fixed(0.8, Q30);
  plane.g = to_fixed(1.0 / 1.25, Q24);

  struct HandCase {
    const char* label;
    spec::Pose render, latched;
    spec::Geom geom;
  } cases[] = {
      {"identity", identity, identity, plain},
      {"yaw 10", identity, yaw, plain},
      {"roll 30", identity, roll, plain},
      {"translation on plane", identity, moved, plane},
      {"turned render, roll 30, plane", turned_render, roll, plane},
  };
  for (const HandCase& item : cases) {
    compare_homography(hand, item.label, item.render, item.latched, item.geom);

    // The fixed-point steps stay within a few LSBs of the double-precision
    // matrix, a check of this reading rather than of the model
    spec::Trace expected;
    spec::homography(item.render, item.latched, item.geom, expected);
    double exact[9];
    spec::homography_exact(item.render, item.latched, item.geom, exact);
    const double lsb[9] = {std::ldexp(1.0, -28), std::ldexp(1.0, -28), std::ldexp(1.0, -16),
                           std::ldexp(1.0, -28), std::ldexp(1.0, -28), std::ldexp(1.0, -16),
                           std::ldexp(1.0, -40), std::ldexp(1.0, -40), std::ldexp(1.0, -28)};
    for (int i = 0; i < 9; i++) {
      double error = std::fabs(expected.h[i] * lsb[i] - exact[i]) / lsb[i];
      reading.expect(error < 16.0, format("%s h[%d]: fixed %d, double %.3f LSB, %.1f LSB apart",
                                          item.label, i, expected.h[i], exact[i] / lsb[i], error));
    }
  }

  // A yaw about y and a roll about z give the textbook matrices
  {
    const double c10 = std::cos(10.0 * PI / 180), s10 = std::sin(10.0 * PI / 180);
    const double c30 = std::cos(30.0 * PI / 180), s30 = std::sin(30.0 * PI / 180);
    const double yaw_matrix[9] = {c10, 0, s10, 0, 1, 0, -s10, 0, c10};
    const double roll_matrix[9] = {c30, -s30, 0, s30, c30, 0, 0, 0, 1};
    spec::Trace yaw_trace, roll_trace;
    spec::homography(identity, yaw, plain, yaw_trace);
    spec::homography(identity, roll, plain, roll_trace);
    for (int i = 0; i < 9; i++) {
      double yaw_error = std::fabs(yaw_trace.r_rel[i] - yaw_matrix[i] * Q30);
      double roll_error = std::fabs(roll_trace.r_rel[i] - roll_matrix[i] * Q30);
      reading.expect(yaw_error <= 4, format("yaw 10 r_rel[%d] = %d, %.1f LSB off", i,
                                            yaw_trace.r_rel[i], yaw_error));
      reading.expect(roll_error <= 4, format("roll 30 r_rel[%d] = %d, %.1f LSB off", i,
                                             roll_trace.r_rel[i], roll_error));
    }
  }

  // Identity pose on a plain eye gives R = I and H = K_src K_mesh exactly
  {
    spec::Trace expected;
    spec::homography(identity, identity, plain, expected);
    const int32_t one = 1 << 30;
    const int32_t identity_matrix[9] = {one, 0, 0, 0, one, 0, 0, 0, one};
    for (int i = 0; i < 9; i++)
      reading.expect(expected.r_rel[i] == identity_matrix[i],
                     format("identity r_rel[%d] = %d", i, expected.r_rel[i]));
    reading.expect(expected.h[0] == plain.fx && expected.h[2] == plain.cx &&
                       expected.h[8] == (1 << 28),
                   format("identity h %d %d %d", expected.h[0], expected.h[2], expected.h[8]));
  }

  // Random head motion around random render poses
  for (int trial = 0; trial < 20000; trial++) {
    spec::Pose render{}, latched{};
    random_unit_quaternion(random, render.q);
    int32_t delta[4];
    axis_angle(double(pick(random, -100, 100)), double(pick(random, -100, 100)),
               double(pick(random, 1, 100)), double(pick(random, -300, 300)) / 10.0, delta);
    compose(render.q, delta, latched.q);
    for (int i = 0; i < 3; i++) {
      render.t[i] = int32_t(pick(random, -(2 << 24), 2 << 24));
      latched.t[i] = render.t[i] + int32_t(pick(random, -(1 << 20), 1 << 20));
    }
    spec::Geom geom = pinhole_geom(double(pick(random, 200, 2000)), double(pick(random, 100, 4000)),
                                   double(pick(random, 100, 4000)));
    geom.fy = geom.fx + int32_t(pick(random, -65536, 65536));
    geom.eye[0] = int32_t(pick(random, -(1 << 21), 1 << 21));
    geom.eye[1] = int32_t(pick(random, -(1 << 18), 1 << 18));
    geom.eye[2] = int32_t(pick(random, -(1 << 18), 1 << 18));
    for (auto& value : geom.k) value += int32_t(pick(random, -(1 << 24), 1 << 24));
    random_unit_quaternion(random, geom.n);
    geom.g = int32_t(pick(random, 0, 1 << 25));
    compare_homography(random_poses, "random", render, latched, geom);
  }

  // Every register drawn from its full range, so that each step saturates
  for (int trial = 0; trial < 20000; trial++) {
    auto any = [&random]() {
      switch (pick(random, 0, 4)) {
        case 0: return int32_t(INT32_MIN);
        case 1: return int32_t(INT32_MAX);
        default: return int32_t(pick(random, INT32_MIN, INT32_MAX));
      }
    };
    spec::Pose render{}, latched{};
    spec::Geom geom{};
    for (auto& value : render.q) value = any();
    for (auto& value : render.t) value = any();
    for (auto& value : latched.q) value = any();
    for (auto& value : latched.t) value = any();
    geom.fx = any(), geom.fy = any(), geom.cx = any(), geom.cy = any(), geom.g = any();
    for (auto& value : geom.eye) value = any();
    for (auto& value : geom.k) value = any();
    for (auto& value : geom.n) value = any();
    compare_homography(saturated, "full range", render, latched, geom);
  }

  // The two rotation functions on their own
  for (int trial = 0; trial < 50000; trial++) {
    int32_t r[4], d[4];
    for (int i = 0; i < 4; i++) {
      r[i] = int32_t(pick(random, INT32_MIN, INT32_MAX));
      d[i] = int32_t(pick(random, INT32_MIN, INT32_MAX));
    }
    if (trial % 2) {
      random_unit_quaternion(random, r);
      random_unit_quaternion(random, d);
    }
    int32_t expected_q[4], model_q[4], expected_a[9], model_a[9];
    spec::relative_rotation(r, d, expected_q);
    bat_relative_rotation(r, d, model_q);
    for (int i = 0; i < 4; i++)
      rotation.expect(expected_q[i] == model_q[i],
                      format("relative rotation of (%s) and (%s) [%d]: spec %d model %d",
                             list(r, 4).c_str(), list(d, 4).c_str(), i, expected_q[i], model_q[i]));
    spec::rotation(r, expected_a);
    bat_rotation_matrix(r, model_a);
    for (int i = 0; i < 9; i++)
      rotation.expect(expected_a[i] == model_a[i],
                      format("matrix of (%s) [%d]: spec %d model %d", list(r, 4).c_str(), i,
                             expected_a[i], model_a[i]));
  }

  for (auto* group : {&hand, &reading, &random_poses, &saturated, &rotation})
    groups.push_back(*group);

  // ===========================================================================
  // Corner directions
  // ===========================================================================
  Group direction("corner direction");
  for (int trial = 0; trial < 300000; trial++) {
    int cell_log2 = int(pick(random, 4, 6));
    int64_t cell = int64_t(1) << cell_log2;
    auto vertex = [&random]() {
      switch (pick(random, 0, 5)) {
        case 0: return int32_t(-32768);
        case 1: return int32_t(32767);
        default: return int32_t(pick(random, -32768, 32767));
      }
    };
    int32_t v[4] = {vertex(), vertex(), vertex(), vertex()};

    // Block corners lie on multiples of 16 in x and 4 in y
    int64_t fx = trial % 4 == 3 ? pick(random, 0, cell - 1) : 16 * pick(random, 0, cell / 16 - 1);
    int64_t fy = trial % 4 == 3 ? pick(random, 0, cell - 1) : 4 * pick(random, 0, cell / 4 - 1);
    int32_t expected = spec::corner_direction(v[0], v[1], v[2], v[3], fx, fy, cell_log2);
    int32_t model = bat_corner_direction(v[0], v[1], v[2], v[3], uint32_t(fx), uint32_t(fy),
                                         uint32_t(cell_log2));
    direction.expect(model == expected,
                     format("v %d %d %d %d at (%lld, %lld) cell %lld: spec %d model %d", v[0], v[1],
                            v[2], v[3], (long long)fx, (long long)fy, (long long)cell, expected,
                            model));
  }
  groups.push_back(direction);

  // ===========================================================================
  // Reciprocal
  // ===========================================================================
  Group seed("reciprocal seed"), newton("reciprocal steps"), exact("reciprocal error");
  for (uint32_t index = 0; index < 256; index++) {
    uint32_t expected = spec::recip_seed(index);
    double rounded = std::floor(std::ldexp(1.0, 25) / (513.0 + 2.0 * index) + 0.5);
    seed.expect(bat_recip_seed(index) == expected,
                format("seed %u: spec %u model %u", index, expected, bat_recip_seed(index)));
    seed.expect(double(expected) == rounded && expected < 65536,
                format("seed %u: %u is not 2^25 / (513 + 2i) rounded, %.0f", index, expected,
                       rounded));
  }

  // Every Wm, with the largest distance from 2^53 / Wm
  double worst_below = 0, worst_above = 0;
  uint32_t worst_input = 0;
  for (uint64_t wm = uint64_t(1) << 23; wm < (uint64_t(1) << 24); wm++) {
    uint64_t expected = 0;
    bool positive = spec::recip(wm, expected);
    uint64_t model = bat_recip(uint32_t(wm));
    newton.expect(model == expected, format("Wm %llu: spec %llu model %llu",
                                            (unsigned long long)wm, (unsigned long long)expected,
                                            (unsigned long long)model));
    exact.expect(positive, format("Wm %llu: a Newton difference is not positive",
                                  (unsigned long long)wm));
    double error = double(expected) - std::ldexp(1.0, 53) / double(wm);
    if (error < worst_below) worst_below = error, worst_input = uint32_t(wm);
    if (error > worst_above) worst_above = error;
  }

  // The steps floor every product, so the result lies below the exact
  // reciprocal. Four LSBs of y2 is about 2^-27 of the value, far inside the
  // 0.25-texel accuracy of the Geometric Accuracy section.
  exact.expect(worst_above <= 0.0 && worst_below > -4.0,
               format("y2 from %.3f to %.3f LSB of 2^53 / Wm, worst at Wm %u", worst_below,
                      worst_above, worst_input));
  std::printf("reciprocal: y2 lies %.3f to %.3f LSB from 2^53 / Wm, worst at Wm %u\n", worst_below,
              worst_above, worst_input);
  for (auto* group : {&seed, &newton, &exact}) groups.push_back(*group);

  // ===========================================================================
  // Corner projection
  // ===========================================================================
  Group project("corner projection"), project_edge("corner projection, w limits");
  for (int trial = 0; trial < 400000; trial++) {
    int32_t h[9];
    if (trial % 2) {
      spec::Pose render{{1 << 30, 0, 0, 0}, {0, 0, 0}}, latched = render;
      axis_angle(double(pick(random, -100, 100)), double(pick(random, -100, 100)),
                 double(pick(random, 1, 100)), double(pick(random, -450, 450)) / 10.0, latched.q);
      spec::Geom geom = pinhole_geom(double(pick(random, 100, 3000)),
                                     double(pick(random, 0, 8000)), double(pick(random, 0, 8000)));
      spec::Trace trace;
      spec::homography(render, latched, geom, trace);
      std::memcpy(h, trace.h, sizeof h);
    } else {
      for (auto& value : h) value = int32_t(pick(random, INT32_MIN, INT32_MAX));
      h[6] >>= int(pick(random, 0, 20));
      h[7] >>= int(pick(random, 0, 20));
      h[8] = int32_t(pick(random, 1 << 22, INT32_MAX));
    }
    int32_t dx = int32_t(pick(random, -(1 << 19), (1 << 19) - 1));
    int32_t dy = int32_t(pick(random, -(1 << 19), (1 << 19) - 1));
    bool dir_valid = pick(random, 0, 9) != 0;
    int32_t expected_u, expected_v, model_u = -1, model_v = -1;
    bool expected_valid = spec::corner_project(h, dx, dy, dir_valid, expected_u, expected_v);
    bool model_valid = bat_corner_project(h, dx, dy, dir_valid, &model_u, &model_v) != 0;
    project.expect(model_valid == expected_valid && model_u == expected_u && model_v == expected_v,
                   format("h (%s) D (%d, %d) valid %d: spec %d (%d, %d) model %d (%d, %d)",
                          list(h, 9).c_str(), dx, dy, dir_valid, expected_valid, expected_u,
                          expected_v, model_valid, model_u, model_v));
  }

  // W at and around 2^40 and 2^48, the ends of the valid range
  const int64_t edges[] = {(int64_t(1) << 40) - 1, int64_t(1) << 40, (int64_t(1) << 40) + 1,
                           (int64_t(1) << 41) - 1, int64_t(1) << 41, (int64_t(1) << 47) - 1,
                           int64_t(1) << 47, (int64_t(1) << 48) - 1, int64_t(1) << 48,
                           (int64_t(1) << 48) + 1};
  for (int64_t w : edges)
    for (int trial = 0; trial < 200; trial++) {
      // W = H20 Dx + H22 2^16 with Dx = 1 and H22 = floor(w / 2^16)
      int32_t h[9];
      for (int i = 0; i < 6; i++) h[i] = int32_t(pick(random, -(1 << 30), 1 << 30));
      h[8] = int32_t(w >> 16);
      h[6] = int32_t(w & 0xffff);
      h[7] = int32_t(pick(random, -1000, 1000));
      int32_t dx = 1, dy = 0;
      int32_t expected_u, expected_v, model_u = -1, model_v = -1;
      bool expected_valid = spec::corner_project(h, dx, dy, true, expected_u, expected_v);
      bool model_valid = bat_corner_project(h, dx, dy, 1, &model_u, &model_v) != 0;
      project_edge.expect(
          model_valid == expected_valid && model_u == expected_u && model_v == expected_v,
          format("W %lld h (%s): spec %d (%d, %d) model %d (%d, %d)", (long long)w,
                 list(h, 9).c_str(), expected_valid, expected_u, expected_v, model_valid, model_u,
                 model_v));
    }
  for (auto* group : {&project, &project_edge}) groups.push_back(*group);

  // ===========================================================================
  // Pixel coordinates
  // ===========================================================================
  Group coordinate("pixel coordinate");
  for (int trial = 0; trial < 400000; trial++) {
    auto corner = [&random, trial]() {
      if (trial % 5 == 0) return int32_t(pick(random, -(1 << 27), (1 << 27) - 1));
      return int32_t(pick(random, -(64 << 12), 4096 << 12));
    };
    int32_t c[4] = {corner(), corner(), corner(), corner()};
    if (trial % 3 == 0) c[1] = c[0] + int32_t(pick(random, -(40 << 12), 40 << 12));
    uint32_t a = uint32_t(pick(random, 0, 15)), j = uint32_t(pick(random, 0, 3));
    int32_t expected = spec::pixel_coord(c[0], c[1], c[2], c[3], a, j);
    int32_t model = bat_pixel_coord(c[0], c[1], c[2], c[3], a, j);
    coordinate.expect(model == expected,
                      format("corners %d %d %d %d at a %u j %u: spec %d model %d", c[0], c[1], c[2],
                             c[3], a, j, expected, model));
  }
  groups.push_back(coordinate);
}

}  // namespace check
