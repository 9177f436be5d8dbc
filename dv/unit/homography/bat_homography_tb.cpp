// =============================================================================
// bat_homography_tb.cpp: homography unit test against the model
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb.h"
#include "Vtb___024root.h"
#include "bat_hom_regs.h"
#include "bat_hom_stimulus.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

// =============================================================================
// Port layout
// =============================================================================
constexpr int kNumEyes = 2;
constexpr int kHbufW = 299;
constexpr int kHbufValid = 298;
constexpr int kHbufSlice = 288;
constexpr int kPoseQw = 192;  // qw, qx, qy, qz, tx, ty, tz from the top down
constexpr int kPlaneNormal = 1056;
constexpr int kPlaneInvDist = 1024;
constexpr int kEyeGeomW = 512;
constexpr int kGeomFx = 480;
constexpr int kGeomFy = 448;
constexpr int kGeomCx = 416;
constexpr int kGeomCy = 384;
constexpr int kGeomOffset = 288;
constexpr int kGeomKmesh = 0;
constexpr int kSliceW = 10;
constexpr int kFrameEnable = 246;  // bat_frame_cfg_t, 247 bits
constexpr int kFrameHeight = 220;
constexpr int kLineW = 13;
constexpr int kEyeBufW = 99;  // bat_eye_buf_t, valid on top
constexpr int kEyeBufValid = 98;
constexpr uint64_t kLatchToMatrix = 104;  // latch to both matrices, specification section 8.3
constexpr uint64_t kHoldRelease = 200;    // start to a held walker's move, past the matrix cycle
constexpr uint64_t kWatchdogCycles = 1000000;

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

struct Inputs {
  bat_pose_t render;
  bat_pose_t latched;
  bat_eye_geom_t geom[kNumEyes];
};

struct Buffer {
  bool valid = false;
  uint32_t slice = 0;
  int32_t h[9] = {};
};

// Frame levels from the register bank
struct Levels {
  bool enable = true;
  uint32_t active_height = 64;
  bool mesh_valid[kNumEyes] = {true, true};
  bool buffer_valid = true;

  bool renders(int eye) const {
    return enable && mesh_valid[eye] && buffer_valid && active_height >= 4;
  }
};

struct Stats {
  uint64_t computations = 0;
  uint64_t saturated_values = 0;
  uint64_t held_by_walker = 0;
  uint64_t aborted = 0;
  uint64_t resets = 0;
  uint64_t longest = 0;
  uint64_t registers_checked = 0;
};

// =============================================================================
// Test bench
// =============================================================================
struct Bench {
  stim::Random random;
  Buffer expected[kNumEyes][2];
  Stats stats;
  uint32_t walk_slice[kNumEyes] = {0, 0};
  bool walk_valid[kNumEyes] = {false, false};
  Levels levels;
  bat_homography_trace_t trace[kNumEyes];

  explicit Bench(uint64_t seed) : random(seed) {}

  static void put_pose(VlWide<7>& port, const bat_pose_t& pose) {
    for (int index = 0; index < 4; ++index) {
      stim::put_bits(port, kPoseQw - 32 * index, 32, static_cast<uint32_t>(pose.q[index]));
    }
    for (int index = 0; index < 3; ++index) {
      stim::put_bits(port, kPoseQw - 32 * (4 + index), 32, static_cast<uint32_t>(pose.t[index]));
    }
  }

  void drive_inputs(const Inputs& inputs) {
    put_pose(top->regs_homography_render_pose, inputs.render);
    put_pose(top->regs_homography_latched_pose, inputs.latched);
    auto& cfg = top->regs_homography_slice_cfg;
    for (int index = 0; index < 3; ++index) {
      stim::put_bits(cfg, kPlaneNormal + 32 * index, 32,
                     static_cast<uint32_t>(inputs.geom[0].plane_n[index]));
    }
    stim::put_bits(cfg, kPlaneInvDist, 32, static_cast<uint32_t>(inputs.geom[0].plane_inv_dist));
    for (int eye = 0; eye < kNumEyes; ++eye) {
      const bat_eye_geom_t& geom = inputs.geom[eye];
      int base = eye * kEyeGeomW;
      stim::put_bits(cfg, base + kGeomFx, 32, static_cast<uint32_t>(geom.src_fx));
      stim::put_bits(cfg, base + kGeomFy, 32, static_cast<uint32_t>(geom.src_fy));
      stim::put_bits(cfg, base + kGeomCx, 32, static_cast<uint32_t>(geom.src_cx));
      stim::put_bits(cfg, base + kGeomCy, 32, static_cast<uint32_t>(geom.src_cy));
      for (int index = 0; index < 3; ++index) {
        stim::put_bits(cfg, base + kGeomOffset + 32 * index, 32,
                       static_cast<uint32_t>(geom.eye_ofs[index]));
      }
      for (int index = 0; index < 9; ++index) {
        stim::put_bits(cfg, base + kGeomKmesh + 32 * index, 32,
                       static_cast<uint32_t>(geom.kmesh[index]));
      }
    }
  }

  template <std::size_t N>
  void scramble(VlWide<N>& port) {
    for (std::size_t index = 0; index < N; ++index) {
      port[index] = static_cast<uint32_t>(random.engine());
    }
  }

  // Register values outside the reading window are scrambled
  void drive_noise() {
    scramble(top->regs_homography_render_pose);
    scramble(top->regs_homography_latched_pose);
    scramble(top->regs_homography_slice_cfg);
  }

  void drive_walkers() {
    for (int eye = 0; eye < kNumEyes; ++eye) {
      stim::put_bits(top->walk_homography_slice, eye * kSliceW, kSliceW, walk_slice[eye]);
      stim::put_bits(top->walk_homography_slice_valid, eye, 1, walk_valid[eye] ? 1 : 0);
    }
  }

  // Fields the unit does not read carry noise
  void drive_levels() {
    scramble(top->regs_homography_frame_cfg);
    scramble(top->regs_homography_eye_buf);
    stim::put_bits(top->regs_homography_frame_cfg, kFrameEnable, 1, levels.enable ? 1 : 0);
    stim::put_bits(top->regs_homography_frame_cfg, kFrameHeight, kLineW, levels.active_height);
    top->regs_homography_mesh_valid = 0;
    for (int eye = 0; eye < kNumEyes; ++eye) {
      stim::put_bits(top->regs_homography_mesh_valid, eye, 1, levels.mesh_valid[eye] ? 1 : 0);
      stim::put_bits(top->regs_homography_eye_buf, eye * kEyeBufW + kEyeBufValid, 1,
                     levels.buffer_valid ? 1 : 0);
    }
  }

  void tick() {
    drive_walkers();
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
    top->clk = 0;
    top->seq_homography_start = 0;
    top->seq_homography_frame_start = 0;
    top->eval();
    if (cycle > kWatchdogCycles) {
      std::printf("ERROR cycle %llu: cycle watchdog expired\nFAIL homography watchdog\n",
                  static_cast<unsigned long long>(cycle));
      std::exit(1);
    }
  }

  void check_buffers(const char* where) {
    for (int eye = 0; eye < kNumEyes; ++eye) {
      for (int buffer = 0; buffer < 2; ++buffer) {
        int base = (eye * 2 + buffer) * kHbufW;
        const Buffer& want = expected[eye][buffer];
        bool valid = stim::get_bits(top->homography_units_hbuf, base + kHbufValid, 1) != 0;
        std::string tag = std::string(where) + " eye " + std::to_string(eye) + " buffer " +
                          std::to_string(buffer);
        if (valid != want.valid) {
          fail(tag + " valid " + std::to_string(valid) + " expected " + std::to_string(want.valid));
          continue;
        }
        if (!valid) continue;
        uint32_t slice = static_cast<uint32_t>(stim::get_bits(top->homography_units_hbuf, base + kHbufSlice, kSliceW));
        if (slice != want.slice) {
          fail(tag + " slice " + std::to_string(slice) + " expected " + std::to_string(want.slice));
        }
        for (int index = 0; index < 9; ++index) {
          int32_t value = static_cast<int32_t>(stim::get_bits(top->homography_units_hbuf, base + 32 * index, 32));
          if (value != want.h[index]) {
            char text[160];
            std::snprintf(text, sizeof text, "%s H[%d] %d expected %d", tag.c_str(), index, value,
                          want.h[index]);
            fail(text);
          }
        }
      }
    }
  }

  void expect(const Inputs& inputs, uint32_t slice, Buffer result[kNumEyes]) {
    for (int eye = 0; eye < kNumEyes; ++eye) {
      bat_homography(&inputs.render, &inputs.latched, &inputs.geom[eye], result[eye].h,
                     &trace[eye]);
      result[eye].valid = true;
      result[eye].slice = slice;
      const bat_homography_trace_t& steps = trace[eye];
      const int32_t* groups[] = {steps.q_rel, steps.r_rel, steps.dp, steps.u, steps.re,
                                 steps.t, steps.m, steps.mmat, steps.nmat, steps.h};
      const int sizes[] = {4, 9, 3, 3, 3, 3, 3, 9, 9, 9};
      for (int group = 0; group < 10; ++group) {
        for (int index = 0; index < sizes[group]; ++index) {
          int32_t value = groups[group][index];
          if (value == INT32_MAX || value == INT32_MIN) ++stats.saturated_values;
        }
      }
    }
  }

  // Every intermediate value of the sequence against the model's trace
  void check_registers() {
    const auto& reg = top->rootp->bat_homography__DOT__reg_q;
    for (int index = 0; index < kHomNumRegs; ++index) {
      std::string name = kHomRegNames[index];
      int eye = 0;
      if (name.size() > 3 && name[0] == 'E' && name[2] == '_') {
        eye = name[1] - '0';
        name = name.substr(3);
      }
      const bat_homography_trace_t& steps = trace[eye];
      size_t split = name.find_first_of("0123456789");
      std::string group = name.substr(0, split);
      int item = std::stoi(name.substr(split));
      int32_t want = 0;
      if (group == "DP") {
        want = steps.dp[item];
      } else if (group == "Q") {
        want = steps.q_rel[item];
      } else if (group == "RR") {
        want = steps.r_render[item];
      } else if (group == "R") {
        want = steps.r_rel[item];
      } else if (group == "U") {
        want = steps.u[item];
      } else if (group == "MV") {
        want = steps.m[item];
      } else if (group == "RE") {
        want = steps.re[item];
      } else if (group == "T") {
        want = steps.t[item];
      } else if (group == "M") {
        want = steps.mmat[item];
      } else if (group == "N") {
        want = steps.nmat[item];
      } else if (group == "H") {
        want = steps.h[item];
      } else {
        fail("register " + std::string(kHomRegNames[index]) + " has no model value");
        continue;
      }
      int32_t got = static_cast<int32_t>(reg[index]);
      ++stats.registers_checked;
      if (got != want) {
        char text[160];
        std::snprintf(text, sizeof text, "register %s %d expected %d", kHomRegNames[index], got,
                      want);
        fail(text);
      }
    }
  }

  // Start with the register levels following one cycle later, as the
  // register bank updates them in the cycle after the latch.
  void start(const Inputs& inputs, uint32_t slice) {
    if (top->homography_seq_busy) fail("start while busy");
    top->seq_homography_start = 1;
    stim::put_bits(top->seq_homography_slice, 0, kSliceW, slice);
    drive_noise();
    tick();
    drive_inputs(inputs);
  }

  // Runs one slice and checks its buffers; hold_eye keeps that eye's walker
  // on the slice of the target buffer for hold cycles. The latch is the
  // cycle before the start, and each matrix must appear in exactly the
  // cycle that the specification gives, or in the cycle after its walker
  // moves on.
  void compute(const Inputs& inputs, uint32_t slice, int hold_eye = -1, int hold = 0) {
    Buffer result[kNumEyes];
    expect(inputs, slice, result);
    int target = static_cast<int>(slice & 1);
    if (hold_eye >= 0 && !expected[hold_eye][target].valid) hold_eye = -1;
    if (hold_eye >= 0) {
      walk_valid[hold_eye] = true;
      walk_slice[hold_eye] = expected[hold_eye][target].slice;
    }
    uint64_t started = cycle;
    uint64_t latch = started - 1;
    uint64_t release = started + kHoldRelease + static_cast<uint64_t>(hold);
    uint64_t due[kNumEyes];
    uint64_t end = 0;
    for (int eye = 0; eye < kNumEyes; ++eye) {
      due[eye] = latch + kLatchToMatrix;
      if (eye == hold_eye) due[eye] = release + 1;
      if (due[eye] > end) end = due[eye];
    }

    start(inputs, slice);
    bool stored[kNumEyes] = {false, false};
    while (top->homography_seq_busy) {
      if (hold_eye >= 0 && cycle == release) {
        walk_slice[hold_eye] = (walk_slice[hold_eye] + 1) & 1023;
      }
      tick();
      for (int eye = 0; eye < kNumEyes; ++eye) {
        int base = (eye * 2 + target) * kHbufW;
        bool valid = stim::get_bits(top->homography_units_hbuf, base + kHbufValid, 1) != 0;
        uint32_t got = static_cast<uint32_t>(stim::get_bits(top->homography_units_hbuf, base + kHbufSlice, kSliceW));
        if (!stored[eye] && valid && got == slice &&
            !(expected[eye][target].valid && expected[eye][target].slice == slice)) {
          stored[eye] = true;
          if (cycle != due[eye]) {
            fail("eye " + std::to_string(eye) + " matrix in cycle " + std::to_string(cycle) +
                 ", expected " + std::to_string(due[eye]) + " (latch " + std::to_string(latch) +
                 (eye == hold_eye ? ", walker moved on " + std::to_string(release) : "") + ")");
          }
        }
      }
      if (top->homography_seq_busy && cycle >= end) {
        fail("busy in cycle " + std::to_string(cycle) + ", expected low from " +
             std::to_string(end));
      }
      if (cycle - started > 100000) {
        fail("busy never fell");
        break;
      }
    }
    if (cycle < end) {
      fail("busy fell in cycle " + std::to_string(cycle) + ", expected " + std::to_string(end));
    }
    for (int eye = 0; eye < kNumEyes; ++eye) {
      if (!stored[eye]) fail("eye " + std::to_string(eye) + " matrix never stored");
    }
    uint64_t took = cycle - latch;
    if (took > stats.longest && hold_eye < 0) stats.longest = took;
    if (hold_eye >= 0) {
      ++stats.held_by_walker;
      walk_valid[hold_eye] = false;
    }
    for (int eye = 0; eye < kNumEyes; ++eye) expected[eye][target] = result[eye];
    ++stats.computations;
    check_registers();
    drive_noise();
    check_buffers("after store");
  }

  // ===========================================================================
  // Frame-start hold
  // ===========================================================================
  // The bench acts as the sequencer and both walkers of one frame. Latch k
  // fires at t_vsync + due[k], or in the cycle after the previous
  // homography ends when that is later. The slice each eye holds follows
  // the specification (Interface Specification, section 8.3) from the
  // bench's own walker stimulus, and each matrix is expected in the cycle
  // after the first cycle from t_L + 103 on in which its eye does not hold
  // the slice of the target buffer. Listed cycles are worked out by hand
  // from the same rule and checked on top.
  struct WalkEvent {
    uint64_t at;  // cycles after t_vsync
    int eye;
    bool valid;
    uint32_t slice;
  };

  struct Expected {
    uint32_t slice;
    int eye;
    uint64_t at;  // cycles after t_vsync
  };

  bool hold_armed[kNumEyes] = {false, false};

  bool holds(int eye, int buffer) const {
    const Buffer& held = expected[eye][buffer];
    if (!held.valid) return false;
    if (walk_valid[eye]) return walk_slice[eye] == held.slice;
    return hold_armed[eye] && levels.renders(eye) && held.slice == 0;
  }

  // The register bank updates the levels in the cycle after the frame start
  void frame_start_walkers() {
    top->seq_homography_frame_start = 1;
    tick();
    drive_levels();
    for (int eye = 0; eye < kNumEyes; ++eye) {
      walk_valid[eye] = false;
      hold_armed[eye] = true;
      for (auto& buffer : expected[eye]) buffer.valid = false;
    }
  }

  // Runs the latches of one frame until stop cycles after t_vsync, with a
  // frame start (interrupt 1) or a reset (interrupt 2) at cut if given.
  // Returns the cycle of t_vsync of the frame.
  uint64_t hold_frame(const std::vector<Inputs>& poses, const std::vector<uint64_t>& due,
                      std::vector<WalkEvent> events, const std::vector<Expected>& listed,
                      uint64_t stop, int interrupt = 0, uint64_t cut = 0, bool frame = true) {
    if (frame) frame_start_walkers();
    uint64_t vsync = cycle - 2;  // the frame start acts in the cycle after the vsync
    size_t next = 0;
    bool running = false;
    uint64_t latch = 0;
    uint32_t slice = 0;
    uint64_t seen[kNumEyes] = {0, 0};
    uint64_t due_store[kNumEyes] = {0, 0};
    uint64_t previous_end = 0;
    Buffer result[kNumEyes];
    std::map<uint32_t, std::array<uint64_t, kNumEyes>> stored;

    auto check_listed = [&]() {
      for (const Expected& want : listed) {
        auto entry = stored.find(want.slice);
        std::string name =
            "listed: slice " + std::to_string(want.slice) + " eye " + std::to_string(want.eye);
        if (entry == stored.end() || entry->second[want.eye] == 0) {
          fail(name + " never stored, worked out t_vsync + " + std::to_string(want.at));
          continue;
        }
        uint64_t got = entry->second[want.eye] - vsync;
        if (got != want.at) {
          fail(name + " at t_vsync + " + std::to_string(got) + ", worked out " +
               std::to_string(want.at));
        }
      }
    };

    bool start_pending = false;
    bool inputs_pending = false;
    while (cycle < vsync + stop) {
      uint64_t now = cycle - vsync;
      for (const WalkEvent& event : events) {
        if (event.at == now) {
          walk_valid[event.eye] = event.valid;
          walk_slice[event.eye] = event.slice;
          if (event.valid) hold_armed[event.eye] = false;
        }
      }
      if (interrupt != 0 && now == cut) {
        if (interrupt == 1) {
          frame_start_walkers();
          if (top->homography_seq_busy) fail("busy after a frame start in a hold");
        } else {
          reset(static_cast<int>(1 + random.below(3)));
          for (int eye = 0; eye < kNumEyes; ++eye) {
            walk_valid[eye] = false;
            hold_armed[eye] = false;
          }
        }
        check_buffers("after the cut");
        check_listed();
        return vsync;
      }

      // Sequencer: latch, then start in the next cycle
      if (start_pending) {
        if (top->homography_seq_busy) fail("start while busy");
        top->seq_homography_start = 1;
        stim::put_bits(top->seq_homography_slice, 0, kSliceW, slice);
        drive_noise();
        start_pending = false;
        inputs_pending = true;
        running = true;
      } else if (!running && next < due.size() && now >= due[next] && cycle > previous_end) {
        latch = cycle;
        slice = static_cast<uint32_t>(next);
        expect(poses[next % poses.size()], slice, result);
        start_pending = true;
        for (int eye = 0; eye < kNumEyes; ++eye) {
          seen[eye] = 0;
          due_store[eye] = 0;
        }
        ++next;
      }

      // Reference store cycle of each eye
      int target = static_cast<int>(slice & 1);
      if (running) {
        for (int eye = 0; eye < kNumEyes; ++eye) {
          if (due_store[eye] == 0 && cycle >= latch + kLatchToMatrix - 1 && !holds(eye, target)) {
            due_store[eye] = cycle + 1;
          }
        }
      }

      tick();
      if (inputs_pending) {
        drive_inputs(poses[slice % poses.size()]);
        inputs_pending = false;
      }

      if (running) {
        for (int eye = 0; eye < kNumEyes; ++eye) {
          int base = (eye * 2 + target) * kHbufW;
          bool valid = stim::get_bits(top->homography_units_hbuf, base + kHbufValid, 1) != 0;
          uint32_t got = static_cast<uint32_t>(
              stim::get_bits(top->homography_units_hbuf, base + kHbufSlice, kSliceW));
          if (seen[eye] == 0 && valid && got == slice) {
            seen[eye] = cycle;
            if (cycle != due_store[eye]) {
              fail("slice " + std::to_string(slice) + " eye " + std::to_string(eye) +
                   " matrix at t_vsync + " + std::to_string(cycle - vsync) + ", expected " +
                   (due_store[eye] == 0 ? std::string("later")
                                        : "t_vsync + " + std::to_string(due_store[eye] - vsync)));
            }
            expected[eye][target] = result[eye];
            stored[slice][eye] = cycle;
          }
        }
        bool done = seen[0] != 0 && seen[1] != 0;
        uint64_t end = done ? std::max(seen[0], seen[1]) : 0;
        if ((top->homography_seq_busy != 0) == done) {
          fail("busy " + std::to_string(top->homography_seq_busy) + " at t_vsync + " +
               std::to_string(cycle - vsync) + " for slice " + std::to_string(slice));
        }
        if (done) {
          running = false;
          previous_end = end;
          ++stats.computations;
          if (end > latch + kLatchToMatrix) {
            ++stats.held_by_walker;
          } else if (end - latch > stats.longest) {
            stats.longest = end - latch;
          }
          check_registers();
          check_buffers("after a hold store");
        }
      }
    }
    if (running) fail("slice " + std::to_string(slice) + " still busy at the end of the frame");
    check_listed();
    return vsync;
  }

  void frame_start() {
    top->seq_homography_frame_start = 1;
    tick();
    for (auto& eye : expected) {
      for (auto& buffer : eye) buffer.valid = false;
    }
    if (top->homography_seq_busy) fail("busy after frame start");
    check_buffers("after frame start");
  }

  void reset(int cycles) {
    top->rst_n = 0;
    for (int index = 0; index < cycles; ++index) tick();
    top->rst_n = 1;
    tick();
    for (auto& eye : expected) {
      for (auto& buffer : eye) buffer.valid = false;
    }
    ++stats.resets;
    if (top->homography_seq_busy) fail("busy after reset");
    check_buffers("after reset");
  }
};

// =============================================================================
// Stimulus
// =============================================================================
Inputs pose_inputs(stim::Random& random, const stim::Quat& delta, double move, double plane,
                   bool random_geometry) {
  Inputs inputs;
  stim::Quat base = stim::random_rotation(random, 60.0);
  double rx = random.real(-2.0, 2.0);
  double ry = random.real(-2.0, 2.0);
  double rz = random.real(-2.0, 2.0);
  stim::set_pose(inputs.render, base, rx, ry, rz);
  stim::set_pose(inputs.latched, stim::multiply(base, delta), rx + random.real(-move, move),
                 ry + random.real(-move, move), rz + random.real(-move, move));
  for (int eye = 0; eye < kNumEyes; ++eye) {
    if (random_geometry) {
      stim::random_geometry(random, inputs.geom[eye], eye);
    } else {
      stim::default_geometry(inputs.geom[eye], eye, plane);
    }
  }
  // The focal plane is shared by both eyes
  for (int index = 0; index < 3; ++index) inputs.geom[1].plane_n[index] = inputs.geom[0].plane_n[index];
  inputs.geom[1].plane_inv_dist = inputs.geom[0].plane_inv_dist;
  return inputs;
}

Inputs raw_inputs(stim::Random& random) {
  Inputs inputs;
  auto word = [&]() { return static_cast<int32_t>(random.engine()); };
  for (auto& value : inputs.render.q) value = word();
  for (auto& value : inputs.render.t) value = word();
  for (auto& value : inputs.latched.q) value = word();
  for (auto& value : inputs.latched.t) value = word();
  for (int eye = 0; eye < kNumEyes; ++eye) {
    bat_eye_geom_t& geom = inputs.geom[eye];
    geom.src_fx = word();
    geom.src_fy = word();
    geom.src_cx = word();
    geom.src_cy = word();
    for (auto& value : geom.eye_ofs) value = word();
    for (auto& value : geom.kmesh) value = word();
    for (auto& value : geom.plane_n) value = word();
    geom.plane_inv_dist = word();
  }
  for (int index = 0; index < 3; ++index) inputs.geom[1].plane_n[index] = inputs.geom[0].plane_n[index];
  inputs.geom[1].plane_inv_dist = inputs.geom[0].plane_inv_dist;
  return inputs;
}

// =============================================================================
// Frame-start hold runs
// =============================================================================
// Latch times and walker moves are in cycles after t_vsync. Slices 0, 1 and 2
// latch back to back at 9, 114 and 219 unless a run says otherwise.
using WalkEvent = Bench::WalkEvent;
using Expected = Bench::Expected;

void hold_runs(Bench& bench, const std::vector<Inputs>& poses) {
  stim::Random& random = bench.random;
  const std::vector<uint64_t> back_to_back = {9, 114, 219, 324};

  // Neither eye has taken up a band when slice 2 is ready
  std::printf("hold: back to back, no band begun by slice 2\n");
  bench.levels = Levels();
  bench.hold_frame(poses, back_to_back,
                   {{330, 1, true, 0}, {420, 1, true, 1}, {600, 1, true, 2}, {500, 0, true, 0},
                    {700, 0, true, 1}, {900, 0, true, 2}},
                   {{0, 0, 113}, {0, 1, 113}, {1, 0, 218}, {1, 1, 218}, {2, 1, 421}, {2, 0, 701},
                    {3, 1, 806}, {3, 0, 901}},
                   1000);

  // Both eyes on slice 1 in time, so nothing waits for slice 2
  std::printf("hold: back to back, both eyes on slice 1 in time\n");
  bench.hold_frame(poses, back_to_back,
                   {{20, 0, true, 0}, {250, 0, true, 1}, {400, 0, true, 2}, {40, 1, true, 0},
                    {300, 1, true, 1}, {410, 1, true, 2}},
                   {{2, 0, 323}, {2, 1, 323}, {3, 0, 428}, {3, 1, 428}}, 500);

  // An early vsync in the hold, and the new frame holds slice 0 again
  std::printf("hold: early vsync in the hold\n");
  bench.hold_frame(poses, {9, 114, 219}, {{30, 1, true, 0}, {250, 1, true, 1}},
                   {{0, 0, 113}, {1, 1, 218}, {2, 1, 323}}, 1000, 1, 400);
  bench.hold_frame(poses, {9, 114, 219},
                   {{40, 1, true, 0}, {300, 1, true, 1}, {600, 0, true, 0}, {650, 0, true, 1}},
                   {{2, 1, 323}, {2, 0, 651}}, 700, 0, 0, false);

  // First bands in slices 1 and 2, after bands were abandoned
  std::printf("hold: first band below slice 0\n");
  bench.hold_frame(poses, back_to_back, {{500, 0, true, 1}, {800, 0, true, 2}, {450, 1, true, 2}},
                   {{2, 1, 451}, {2, 0, 501}, {3, 1, 606}, {3, 0, 801}}, 900);

  // Eye 1 without a mesh renders nothing and never reports
  std::printf("hold: eye 1 disabled\n");
  bench.levels.mesh_valid[1] = false;
  bench.hold_frame(poses, {9, 114, 219, 324, 429},
                   {{20, 0, true, 0}, {500, 0, true, 1}, {700, 0, true, 2}, {750, 0, true, 3}},
                   {{2, 1, 323}, {2, 0, 501}, {3, 1, 606}, {3, 0, 701}, {4, 0, 806}, {4, 1, 806}},
                   900);

  // No buffer in use, so neither eye renders
  std::printf("hold: no buffer in use\n");
  bench.levels = Levels();
  bench.levels.buffer_valid = false;
  bench.hold_frame(poses, back_to_back, {},
                   {{0, 0, 113}, {1, 1, 218}, {2, 0, 323}, {2, 1, 323}, {3, 0, 428}, {3, 1, 428}},
                   500);

  // The enable and the height are decoded as well, although the sequencer
  // fires no latch with either at its off value
  std::printf("hold: enable clear, height 0\n");
  bench.levels = Levels();
  bench.levels.enable = false;
  bench.hold_frame(poses, {9, 114, 219}, {}, {{2, 0, 323}, {2, 1, 323}}, 400);
  bench.levels = Levels();
  bench.levels.active_height = 0;
  bench.hold_frame(poses, {9, 114, 219}, {}, {{2, 0, 323}, {2, 1, 323}}, 400);

  // Reset in a hold, then no hold until the next frame start
  std::printf("hold: reset in the hold\n");
  bench.levels = Levels();
  bench.hold_frame(poses, {9, 114, 219}, {{30, 1, true, 0}, {250, 1, true, 1}},
                   {{2, 1, 323}}, 1000, 2, 400);
  bench.hold_frame(poses, back_to_back, {},
                   {{2, 0, 323}, {2, 1, 323}, {3, 0, 428}, {3, 1, 428}}, 500, 0, 0, false);
  bench.hold_frame(poses, {9, 114, 219},
                   {{20, 1, true, 0}, {200, 1, true, 1}, {600, 0, true, 0}, {640, 0, true, 1}},
                   {{2, 1, 323}, {2, 0, 641}}, 700);

  // Random frames against the reference rule alone
  std::printf("hold: random frames\n");
  for (int frame = 0; frame < 40; ++frame) {
    bench.levels = Levels();
    for (int eye = 0; eye < kNumEyes; ++eye) bench.levels.mesh_valid[eye] = random.below(5) != 0;
    bench.levels.buffer_valid = random.below(10) != 0;
    std::vector<uint64_t> due;
    uint64_t at = 9 + random.below(2) * random.below(400);
    for (int slice = 0; slice < 6; ++slice) {
      due.push_back(at);
      at += 105 * (1 + random.below(2)) + random.below(2) * random.below(300);
    }
    std::vector<WalkEvent> events;
    for (int eye = 0; eye < kNumEyes; ++eye) {
      if (!bench.levels.renders(eye)) continue;
      uint64_t when = 10 + random.below(900);
      uint32_t slice = random.below(4) == 0 ? static_cast<uint32_t>(random.below(3)) : 0;
      for (; slice < 7; ++slice) {
        events.push_back({when, eye, true, slice});
        when += 1 + random.below(400);
      }
    }
    int interrupt = random.below(6) == 0 ? static_cast<int>(1 + random.below(2)) : 0;
    bench.hold_frame(poses, due, events, {}, 6000, interrupt, 100 + random.below(900));
  }
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vtb>(context.get());

  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg[0] != '\0') seed = std::strtoull(seed_arg + 6, nullptr, 10);
  std::string test = "all";
  const char* test_arg = context->commandArgsPlusMatch("test=");
  if (test_arg[0] != '\0') test = test_arg + 6;
  Bench bench(seed);
  stim::Random& random = bench.random;

  top->clk = 0;
  top->rst_n = 1;
  top->seq_homography_start = 0;
  top->seq_homography_frame_start = 0;
  top->eval();
  bench.drive_levels();
  bench.reset(4);

  // Directed poses
  stim::Quat identity{1.0, 0.0, 0.0, 0.0};
  std::vector<Inputs> cases;
  cases.push_back(pose_inputs(random, identity, 0.0, 1.0, false));
  cases.push_back(pose_inputs(random, stim::axis_angle(0, 1, 0, 15.0), 0.0, 1.0, false));
  cases.push_back(pose_inputs(random, stim::axis_angle(1, 0, 0, -15.0), 0.0, 1.0, false));
  cases.push_back(pose_inputs(random, stim::axis_angle(0, 0, 1, 15.0), 0.0, 1.0, false));
  cases.push_back(pose_inputs(random, identity, 0.08, 0.25, false));
  cases.push_back(pose_inputs(random, stim::random_rotation(random, 5.0), 0.1, 0.2, false));
  for (int index = 0; index < 24; ++index) {
    cases.push_back(pose_inputs(random, stim::random_rotation(random, 15.0), 0.05,
                                random.real(0.2, 5.0), true));
  }
  for (int index = 0; index < 12; ++index) cases.push_back(raw_inputs(random));

  // Exact ties in R - rs(t m, 18): m = 2^17 makes every odd t a tie
  for (int index = 0; index < 4; ++index) {
    Inputs inputs = pose_inputs(random, stim::random_rotation(random, 10.0), 0.5, 1.0, true);
    for (int eye = 0; eye < kNumEyes; ++eye) {
      inputs.geom[eye].plane_n[0] = index == 3 ? (1 << 29) : 0;
      inputs.geom[eye].plane_n[1] = 0;
      inputs.geom[eye].plane_n[2] = 1 << 30;
      inputs.geom[eye].plane_inv_dist = 1 << 17;
    }
    cases.push_back(inputs);
  }

  // Exact ties at the other rounding points: m, N, H and the rotation matrix
  for (int index = 0; index < 4; ++index) {
    Inputs inputs = pose_inputs(random, stim::random_rotation(random, 10.0), 0.2, 1.0, true);
    for (int eye = 0; eye < kNumEyes; ++eye) {
      bat_eye_geom_t& geom = inputs.geom[eye];
      if (index == 0) {
        geom.plane_n[0] = 1 << 29;
        geom.plane_inv_dist = (1 << 17) + 1;
      } else if (index == 1) {
        geom.kmesh[0] = 1 << 29;
        geom.kmesh[4] = 1 << 29;
        geom.kmesh[8] = 1 << 29;
      } else if (index == 2) {
        geom.src_fx = 1 << 27;
        geom.src_fy = 1 << 27;
        geom.src_cx = 1 << 27;
        geom.src_cy = 3 << 26;
      }
    }
    if (index == 3) {
      inputs.render.q[0] = 1 << 30;
      inputs.render.q[1] = 0;
      inputs.render.q[2] = 1 << 14;
      inputs.render.q[3] = 0;
    }
    cases.push_back(inputs);
  }

  if (test == "hold") {
    hold_runs(bench, cases);
  } else if (test != "all") {
    fail("unknown test " + test);
  }

  if (test == "all") {
    uint32_t slice = 0;
    for (const Inputs& inputs : cases) {
      bench.compute(inputs, slice);
      slice = (slice + 1) & 1023;
      for (int idle = static_cast<int>(random.below(4)); idle > 0; --idle) bench.tick();
    }

    // Walker holds each eye in turn, then both frame start cases and a reset
    for (int round = 0; round < 6; ++round) {
      const Inputs& inputs = cases[random.below(cases.size())];
      bench.compute(inputs, slice, round & 1, static_cast<int>(random.below(300)));
      slice = (slice + 1) & 1023;
    }

    for (int round = 0; round < 8; ++round) {
      const Inputs& inputs = cases[random.below(cases.size())];
      Buffer unused[kNumEyes];
      bench.expect(inputs, slice, unused);
      bench.start(inputs, slice);
      int run = static_cast<int>(random.below(140));
      for (int index = 0; index < run; ++index) bench.tick();
      if (round & 1) {
        bench.reset(static_cast<int>(1 + random.below(4)));
      } else {
        bench.frame_start();
        ++bench.stats.aborted;
      }
      bench.compute(cases[random.below(cases.size())], slice);
      slice = (slice + 1) & 1023;
      bench.compute(cases[random.below(cases.size())], slice);
      slice = (slice + 1) & 1023;
    }
    bench.frame_start();
    for (int index = 0; index < 10; ++index) bench.tick();
    bench.check_buffers("idle after frame start");
  }

  const Stats& stats = bench.stats;
  std::printf("homography: %llu computations, longest %llu cycles from the latch, "
              "%llu saturated values, %llu walker holds, %llu aborts, %llu resets\n",
              (unsigned long long)stats.computations, (unsigned long long)stats.longest,
              (unsigned long long)stats.saturated_values, (unsigned long long)stats.held_by_walker,
              (unsigned long long)stats.aborted, (unsigned long long)stats.resets);
  if (stats.registers_checked != stats.computations * kHomNumRegs) {
    fail("not every register was compared");
  }
  if (test == "all" &&
      (stats.computations < 60 || stats.saturated_values == 0 || stats.held_by_walker < 6)) {
    fail("coverage floor not reached");
  }
  if (test == "hold" && (stats.computations < 150 || stats.held_by_walker < 40)) {
    fail("coverage floor not reached");
  }

  top->final();
  if (errors != 0) {
    std::printf("FAIL homography seed %llu test %s: %d errors\n", (unsigned long long)seed,
                test.c_str(), errors);
    return 1;
  }
  std::printf("PASS homography seed %llu test %s\n", (unsigned long long)seed, test.c_str());
  return 0;
}
