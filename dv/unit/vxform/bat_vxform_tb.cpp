// =============================================================================
// bat_vxform_tb.cpp: corner projection unit test against the model
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_hom_stimulus.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

// =============================================================================
// Port layout
// =============================================================================
constexpr int kLatency = 30;
constexpr int kNumEyes = 2;
constexpr int kHbufW = 299;
constexpr int kHbufValid = 298;
constexpr int kHbufSlice = 288;
constexpr int kReqW = 44;
constexpr int kReqHsel = 43;
constexpr int kReqChannel = 41;
constexpr int kReqDirValid = 40;
constexpr int kReqDirX = 20;
constexpr int kReqDirY = 0;
constexpr int kCornerW = 57;
constexpr int kCornerValid = 56;
constexpr int kCornerU = 28;
constexpr int kCornerV = 0;
uint64_t watchdog_cycles = 2000000;

// =============================================================================
// Run state
// =============================================================================
std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vtb> top;
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 20) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }
}

struct Matrix {
  int32_t h[9];
};

struct Request {
  bool hsel;
  int channel;
  bool dir_valid;
  int32_t dir_x;
  int32_t dir_y;
};

struct Expected {
  uint64_t due;
  int valid_point;
  int32_t u;
  int32_t v;
};

struct Stats {
  uint64_t requests = 0;
  uint64_t valid_points = 0;
  uint64_t invalid_points = 0;
  uint64_t saturated = 0;
  uint64_t contended = 0;
  uint64_t resets = 0;
  uint64_t invalid_buffer_takes = 0;
};

// =============================================================================
// Test bench state
// =============================================================================
struct Bench {
  stim::Random random;
  Matrix hmat[kNumEyes][2];
  bool hbuf_valid[kNumEyes][2] = {{false, false}, {false, false}};
  uint64_t last_take[kNumEyes][2];
  bool offering[kNumEyes] = {false, false};
  Request offer[kNumEyes];
  std::deque<Expected> expected[kNumEyes];
  std::deque<Request> directed[kNumEyes];
  Stats stats;
  int last_grant = -1;
  double rate[kNumEyes] = {1.0, 1.0};
  bool directed_only = false;
  bool sweeping = false;
  int64_t sweep_next[kNumEyes][2] = {{0, 0}, {0, 0}};
  bool sweep_hsel[kNumEyes] = {false, false};

  explicit Bench(uint64_t seed) : random(seed) {
    for (auto& eye : last_take) {
      for (auto& value : eye) value = 0;
    }
  }

  void drive_hbuf(int eye, int buffer, const Matrix& matrix) {
    hmat[eye][buffer] = matrix;
    set_valid(eye, buffer, true);
    int base = (eye * 2 + buffer) * kHbufW;
    stim::put_bits(top->homography_vxform_hbuf, base + kHbufSlice, 10,
                   static_cast<uint64_t>(eye * 2 + buffer));
    for (int index = 0; index < 9; ++index) {
      stim::put_bits(top->homography_vxform_hbuf, base + index * 32, 32,
                     static_cast<uint32_t>(matrix.h[index]));
    }
  }

  void set_valid(int eye, int buffer, bool valid) {
    hbuf_valid[eye][buffer] = valid;
    int base = (eye * 2 + buffer) * kHbufW;
    stim::put_bits(top->homography_vxform_hbuf, base + kHbufValid, 1, valid ? 1 : 0);
  }

  // A buffer is rewritten only when no request for it was taken in the last
  // two cycles, which stands in for the walker's slice rule.
  bool can_rewrite(int eye, int buffer) const {
    return cycle >= last_take[eye][buffer] + 3 || last_take[eye][buffer] == 0;
  }

  // Every x direction in turn on each buffer, with y feeding only the low
  // bits of w that the normalisation drops
  bool sweep_request(int eye, Request& request) {
    bool hsel = sweep_hsel[eye];
    if (sweep_next[eye][hsel] >= (1 << 20)) hsel = !hsel;
    if (sweep_next[eye][hsel] >= (1 << 20)) return false;
    sweep_hsel[eye] = !hsel;
    request.hsel = hsel;
    request.channel = 0;
    request.dir_valid = true;
    request.dir_x = static_cast<int32_t>(sweep_next[eye][hsel] - (1 << 19));
    request.dir_y = static_cast<int32_t>(random.below(1 << 19));
    ++sweep_next[eye][hsel];
    return true;
  }

  Request random_request(int eye) {
    if (!directed[eye].empty()) {
      Request request = directed[eye].front();
      directed[eye].pop_front();
      return request;
    }
    Request request;
    request.hsel = random.chance(0.5);
    request.channel = static_cast<int>(random.below(3));
    request.dir_valid = random.chance(0.93);
    switch (random.below(4)) {
      case 0:
        request.dir_x = static_cast<int32_t>(random.range(-(1 << 19), (1 << 19) - 1));
        request.dir_y = static_cast<int32_t>(random.range(-(1 << 19), (1 << 19) - 1));
        break;
      case 1:
        request.dir_x = static_cast<int32_t>(random.range(-(1 << 15), 1 << 15));
        request.dir_y = static_cast<int32_t>(random.range(-(1 << 15), 1 << 15));
        break;
      case 2:
        request.dir_x = random.chance(0.5) ? -(1 << 19) : (1 << 19) - 1;
        request.dir_y = random.chance(0.5) ? -(1 << 19) : (1 << 19) - 1;
        break;
      default:
        request.dir_x = static_cast<int32_t>(random.range(-300000, 300000));
        request.dir_y = static_cast<int32_t>(random.range(-300000, 300000));
        break;
    }
    return request;
  }

  void drive_requests(bool quiet) {
    for (int eye = 0; eye < kNumEyes; ++eye) {
      bool idle = quiet || (directed_only && directed[eye].empty());
      if (sweeping && !offering[eye] && !quiet) {
        offering[eye] = sweep_request(eye, offer[eye]);
      } else if (!offering[eye] && !idle && random.chance(rate[eye])) {
        offer[eye] = random_request(eye);
        offering[eye] = true;
      }
      int base = eye * kReqW;
      stim::put_bits(top->walk_vxform_corner_req_valid, eye, 1, offering[eye] ? 1 : 0);
      const Request& request = offer[eye];
      stim::put_bits(top->walk_vxform_corner_req, base + kReqHsel, 1, request.hsel);
      stim::put_bits(top->walk_vxform_corner_req, base + kReqChannel, 2,
                     static_cast<uint64_t>(request.channel));
      stim::put_bits(top->walk_vxform_corner_req, base + kReqDirValid, 1, request.dir_valid);
      stim::put_bits(top->walk_vxform_corner_req, base + kReqDirX, 20,
                     static_cast<uint32_t>(request.dir_x));
      stim::put_bits(top->walk_vxform_corner_req, base + kReqDirY, 20,
                     static_cast<uint32_t>(request.dir_y));
    }
  }

  // Ready is combinational, so it is sampled before the clock edge
  void sample_handshake() {
    bool valid[kNumEyes];
    bool ready[kNumEyes];
    for (int eye = 0; eye < kNumEyes; ++eye) {
      valid[eye] = offering[eye];
      ready[eye] = stim::get_bits(top->vxform_walk_corner_req_ready, eye, 1) != 0;
      if (ready[eye] && !valid[eye]) fail("ready without valid on eye " + std::to_string(eye));
    }
    if (ready[0] && ready[1]) fail("both eyes granted");
    if ((valid[0] || valid[1]) && !ready[0] && !ready[1]) fail("no grant while a request waits");
    if (valid[0] && valid[1]) {
      ++stats.contended;
      int expected_grant = (last_grant == 0) ? 1 : 0;
      if (!ready[expected_grant]) fail("round robin skipped eye " + std::to_string(expected_grant));
    }
    for (int eye = 0; eye < kNumEyes; ++eye) {
      if (!(valid[eye] && ready[eye])) continue;
      const Request& request = offer[eye];
      Expected entry;
      entry.due = cycle + kLatency;
      entry.valid_point =
          bat_corner_project(hmat[eye][request.hsel].h, request.dir_x, request.dir_y,
                             request.dir_valid ? 1 : 0, &entry.u, &entry.v);
      expected[eye].push_back(entry);
      last_take[eye][request.hsel] = cycle;
      if (!hbuf_valid[eye][request.hsel]) ++stats.invalid_buffer_takes;
      offering[eye] = false;
      last_grant = eye;
      ++stats.requests;
      if (entry.valid_point) {
        ++stats.valid_points;
        const int32_t limit = (1 << 27) - 1;
        if (entry.u == limit || entry.u == -limit - 1 || entry.v == limit || entry.v == -limit - 1) {
          ++stats.saturated;
        }
      } else {
        ++stats.invalid_points;
      }
    }
  }

  void check_results() {
    for (int eye = 0; eye < kNumEyes; ++eye) {
      bool pushed = stim::get_bits(top->vxform_walk_corner_valid, eye, 1) != 0;
      bool due = !expected[eye].empty() && expected[eye].front().due == cycle;
      if (!expected[eye].empty() && expected[eye].front().due < cycle) {
        fail("eye " + std::to_string(eye) + " result overdue");
        expected[eye].pop_front();
      }
      if (pushed && !due) {
        fail("eye " + std::to_string(eye) + " unexpected result");
        continue;
      }
      if (!pushed && due) {
        fail("eye " + std::to_string(eye) + " result missing at its latency");
        expected[eye].pop_front();
        continue;
      }
      if (!pushed) continue;
      Expected entry = expected[eye].front();
      expected[eye].pop_front();
      int base = eye * kCornerW;
      int valid_point = static_cast<int>(
          stim::get_bits(top->vxform_walk_corner, base + kCornerValid, 1));
      int32_t u = static_cast<int32_t>(
          stim::sign_extend(stim::get_bits(top->vxform_walk_corner, base + kCornerU, 28), 28));
      int32_t v = static_cast<int32_t>(
          stim::sign_extend(stim::get_bits(top->vxform_walk_corner, base + kCornerV, 28), 28));
      if (valid_point != entry.valid_point || u != entry.u || v != entry.v) {
        char text[200];
        std::snprintf(text, sizeof text, "eye %d got (%d, %d, %d) expected (%d, %d, %d)", eye,
                      valid_point, u, v, entry.valid_point, entry.u, entry.v);
        fail(text);
      }
    }
  }

  void tick() {
    top->clk = 1;
    top->eval();
    ++cycle;
    top->clk = 0;
    top->eval();
    if (cycle > watchdog_cycles) {
      fail("cycle watchdog expired");
      std::printf("FAIL vxform watchdog\n");
      std::exit(1);
    }
  }

  void step(bool quiet = false) {
    drive_requests(quiet);
    top->eval();
    check_results();
    sample_handshake();
    tick();
  }

  void reset(int cycles) {
    top->rst_n = 0;
    for (int eye = 0; eye < kNumEyes; ++eye) {
      offering[eye] = false;
      expected[eye].clear();
    }
    for (int index = 0; index < cycles; ++index) {
      drive_requests(true);
      top->eval();
      tick();
    }
    top->rst_n = 1;
    top->eval();
    last_grant = -1;
    ++stats.resets;
  }

  void drain() {
    for (int index = 0; index < kLatency + 4; ++index) step(true);
  }
};

// =============================================================================
// Matrices
// =============================================================================
Matrix pose_matrix(stim::Random& random, const stim::Quat& delta, double move, int eye,
                   double plane_distance, bool random_geometry) {
  bat_pose_t render;
  bat_pose_t latched;
  stim::Quat base = stim::random_rotation(random, 60.0);
  stim::set_pose(render, base, random.real(-1.0, 1.0), random.real(-1.0, 1.0),
                 random.real(-1.0, 1.0));
  stim::Quat moved = stim::multiply(base, delta);
  double tx = render.t[0] / 16777216.0 + random.real(-move, move);
  double ty = render.t[1] / 16777216.0 + random.real(-move, move);
  double tz = render.t[2] / 16777216.0 + random.real(-move, move);
  stim::set_pose(latched, moved, tx, ty, tz);
  bat_eye_geom_t geom;
  if (random_geometry) {
    stim::random_geometry(random, geom, eye);
  } else {
    stim::default_geometry(geom, eye, plane_distance);
  }
  Matrix matrix;
  bat_homography(&render, &latched, &geom, matrix.h, nullptr);
  return matrix;
}

Matrix w_matrix(int32_t h20, int32_t h21, int32_t h22, stim::Random& random) {
  Matrix matrix;
  for (int index = 0; index < 6; ++index) {
    matrix.h[index] = static_cast<int32_t>(random.range(-(1 << 30), 1 << 30));
  }
  matrix.h[6] = h20;
  matrix.h[7] = h21;
  matrix.h[8] = h22;
  return matrix;
}

Matrix raw_matrix(stim::Random& random) {
  Matrix matrix;
  for (auto& value : matrix.h) value = static_cast<int32_t>(random.engine());
  if (random.chance(0.7)) {
    matrix.h[6] = static_cast<int32_t>(random.range(-4096, 4096));
    matrix.h[7] = static_cast<int32_t>(random.range(-4096, 4096));
    matrix.h[8] = static_cast<int32_t>(random.range(1 << 24, (1u << 31) - 1));
  }
  return matrix;
}

}  // namespace

// =============================================================================
// Scenarios
// =============================================================================
int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vtb>(context.get());

  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg[0] != '\0') seed = std::strtoull(seed_arg + 6, nullptr, 10);
  Bench bench(seed);
  stim::Random& random = bench.random;

  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  bench.reset(5);

  // Matrix sets: identity, single axes, random poses, near plane
  std::vector<std::pair<std::string, Matrix>> sets;
  stim::Quat identity{1.0, 0.0, 0.0, 0.0};
  sets.push_back({"identity", pose_matrix(random, identity, 0.0, 0, 1.0, false)});
  sets.push_back({"yaw", pose_matrix(random, stim::axis_angle(0, 1, 0, 12.0), 0.0, 0, 1.0, false)});
  sets.push_back(
      {"pitch", pose_matrix(random, stim::axis_angle(1, 0, 0, -14.0), 0.0, 1, 1.0, false)});
  sets.push_back({"roll", pose_matrix(random, stim::axis_angle(0, 0, 1, 15.0), 0.0, 1, 1.0, false)});
  for (int index = 0; index < 24; ++index) {
    sets.push_back({"pose" + std::to_string(index),
                    pose_matrix(random, stim::random_rotation(random, 15.0), 0.02, index & 1,
                                1.0, true)});
  }
  for (int index = 0; index < 4; ++index) {
    sets.push_back({"near" + std::to_string(index),
                    pose_matrix(random, stim::random_rotation(random, 5.0), 0.1, index & 1, 0.25,
                                false)});
  }
  for (int index = 0; index < 6; ++index) {
    sets.push_back({"raw" + std::to_string(index), raw_matrix(random)});
  }

  // Directed w limits: 2^40 + k and 2^48 + k for k = -1, 0, 1
  Matrix low_w = w_matrix(1, 0, 1 << 24, random);
  Matrix high_w = w_matrix((1 << 29) + (1 << 10), 1, 0, random);
  bench.drive_hbuf(0, 0, low_w);
  bench.drive_hbuf(0, 1, high_w);
  bench.drive_hbuf(1, 0, high_w);
  bench.drive_hbuf(1, 1, low_w);
  for (int k = -1; k <= 1; ++k) {
    bench.directed[0].push_back({false, 0, true, k, 0});
    bench.directed[0].push_back({true, 1, true, (1 << 19) - 1, (1 << 10) + k});
    bench.directed[1].push_back({true, 2, true, -k, 17});
    bench.directed[1].push_back({false, 0, true, (1 << 19) - 1, (1 << 10) + k});
    bench.directed[1].push_back({false, 0, false, (1 << 19) - 1, (1 << 10) + k});
  }
  bench.directed_only = true;
  for (int index = 0; index < 64; ++index) bench.step();
  bench.directed_only = false;
  bench.drain();
  uint64_t limit_valid = bench.stats.valid_points;

  // Random scenarios with contention, bubbles, rewrites and resets
  uint64_t scenario_count = 0;
  for (int round = 0; round < 3; ++round) {
    for (size_t index = 0; index < sets.size(); ++index) {
      for (int eye = 0; eye < kNumEyes; ++eye) {
        for (int buffer = 0; buffer < 2; ++buffer) {
          const Matrix& matrix = sets[(index + random.below(4) * (eye + buffer)) % sets.size()].second;
          bench.drive_hbuf(eye, buffer, buffer == 0 ? sets[index].second : matrix);
        }
      }
      static const double rates[] = {1.0, 0.9, 0.5, 0.1};
      bench.rate[0] = rates[random.below(4)];
      bench.rate[1] = rates[random.below(4)];
      int length = static_cast<int>(200 + random.below(400));
      bool reset_here = random.chance(0.15);
      int reset_at = static_cast<int>(random.below(static_cast<uint64_t>(length)));
      for (int step = 0; step < length; ++step) {
        if (reset_here && step == reset_at) bench.reset(static_cast<int>(2 + random.below(5)));
        if (random.chance(0.02)) {
          int eye = static_cast<int>(random.below(2));
          int buffer = static_cast<int>(random.below(2));
          if (bench.can_rewrite(eye, buffer)) {
            bench.drive_hbuf(eye, buffer, sets[random.below(sets.size())].second);
          }
        }
        bench.step();
      }
      bench.drain();
      ++scenario_count;
    }
  }

  // A frame start clears every buffer's valid flag and leaves its matrix,
  // while the walkers still send the requests they have queued. Those
  // results must keep their latency and order, or the walkers' credits
  // would drift, so they are checked against the matrices held.
  for (int eye = 0; eye < kNumEyes; ++eye) {
    for (int buffer = 0; buffer < 2; ++buffer) {
      bench.drive_hbuf(eye, buffer, sets[random.below(sets.size())].second);
    }
  }
  bench.rate[0] = 1.0;
  bench.rate[1] = 1.0;
  for (int step = 0; step < 40; ++step) bench.step();
  for (int eye = 0; eye < kNumEyes; ++eye) {
    for (int buffer = 0; buffer < 2; ++buffer) bench.set_valid(eye, buffer, false);
  }
  for (int step = 0; step < 40; ++step) bench.step();
  bench.drain();
  for (int eye = 0; eye < kNumEyes; ++eye) {
    for (int buffer = 0; buffer < 2; ++buffer) bench.set_valid(eye, buffer, true);
  }

  // Reciprocal sweep: with H20 = 2^23 and H22 = base * 2^7, Wm = base + Dx
  // for s = 1, so eight bases cover every Wm from 2^23 to 2^24 - 1.
  bool sweep = context->commandArgsPlusMatch("sweep")[0] != '\0';
  uint64_t sweep_requests = 0;
  if (sweep) {
    watchdog_cycles += 10000000;
    uint64_t valid_before = bench.stats.valid_points;
    for (int phase = 0; phase < 2; ++phase) {
      for (int eye = 0; eye < kNumEyes; ++eye) {
        for (int buffer = 0; buffer < 2; ++buffer) {
          int64_t base = (1 << 23) + (1 << 19) + int64_t(phase * 4 + eye * 2 + buffer) * (1 << 20);
          Matrix matrix = w_matrix(1 << 23, 1, static_cast<int32_t>(base << 7), random);
          bench.drive_hbuf(eye, buffer, matrix);
          bench.sweep_next[eye][buffer] = 0;
        }
      }
      uint64_t before = bench.stats.requests;
      bench.sweeping = true;
      while (bench.offering[0] || bench.offering[1] || bench.sweep_next[0][0] < (1 << 20) ||
             bench.sweep_next[0][1] < (1 << 20) || bench.sweep_next[1][0] < (1 << 20) ||
             bench.sweep_next[1][1] < (1 << 20)) {
        bench.step();
      }
      bench.sweeping = false;
      bench.drain();
      sweep_requests += bench.stats.requests - before;
    }
    std::printf("vxform: reciprocal sweep of %llu corners\n", (unsigned long long)sweep_requests);
    if (sweep_requests != (uint64_t(1) << 23) ||
        bench.stats.valid_points - valid_before != sweep_requests) {
      fail("sweep did not cover every Wm with a valid corner");
    }
  }

  // Coverage floors, so that a run that exercises nothing cannot pass
  const Stats& stats = bench.stats;
  std::printf("vxform: %llu requests, %llu valid, %llu invalid, %llu saturated, %llu contended, "
              "%llu resets, %llu scenarios, %llu limit corners valid, "
              "%llu taken on an invalid buffer\n",
              (unsigned long long)stats.requests, (unsigned long long)stats.valid_points,
              (unsigned long long)stats.invalid_points, (unsigned long long)stats.saturated,
              (unsigned long long)stats.contended, (unsigned long long)stats.resets,
              (unsigned long long)scenario_count, (unsigned long long)limit_valid,
              (unsigned long long)stats.invalid_buffer_takes);
  if (limit_valid != 4) fail("directed w limit cases gave " + std::to_string(limit_valid) +
                             " valid corners, expected 4");
  if (stats.valid_points < 10000 || stats.invalid_points < 500 || stats.contended < 1000 ||
      stats.saturated == 0 || stats.resets < 2 || stats.invalid_buffer_takes < 40) {
    fail("coverage floor not reached");
  }

  top->final();
  if (errors != 0) {
    std::printf("FAIL vxform seed %llu: %d errors\n", (unsigned long long)seed, errors);
    return 1;
  }
  std::printf("PASS vxform seed %llu\n", (unsigned long long)seed);
  return 0;
}
