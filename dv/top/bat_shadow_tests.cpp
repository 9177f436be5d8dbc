// =============================================================================
// bat_shadow_tests.cpp: shadowed registers, late latch and counter clear
// =============================================================================

#include "bat_shadow_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_shadow_model.h"

namespace bat {

namespace {

uint32_t q16(double value) { return uint32_t(int32_t(std::llround(value * 65536.0))); }
uint32_t q24(double value) { return uint32_t(int32_t(std::llround(value * 16777216.0))); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ===========================================================================
// Cycle-exact schedule
// ===========================================================================
// An exact action starts its first APB transfer one cycle ahead, so that the
// access phase falls in the named cycle. Loose actions and the bench's pose
// pushes run only when no exact action is near.
class Schedule {
 public:
  static constexpr uint64_t ROOM = 80;

  explicit Schedule(Bench& bench) : bench_(bench) {}

  void at(uint64_t access, const std::string& name, std::function<void()> action) {
    exact_.push_back(Action{access, name, std::move(action)});
    std::stable_sort(exact_.begin() + long(next_exact_), exact_.end(),
                     [](const Action& a, const Action& b) { return a.cycle < b.cycle; });
  }
  void write_at(uint64_t access, uint32_t addr, uint32_t value) {
    at(access, "write of " + hex(addr), [this, addr, value]() { bench_.write_reg(addr, value); });
  }
  void loose(uint64_t cycle, const std::string& name, std::function<void()> action) {
    loose_.push_back(Action{cycle, name, std::move(action)});
    std::stable_sort(loose_.begin() + long(next_loose_), loose_.end(),
                     [](const Action& a, const Action& b) { return a.cycle < b.cycle; });
  }
  void set_bench_poses(bool on) { bench_poses_ = on; }

  void run_until(const std::function<bool()>& done) {
    while (!done()) {
      uint64_t now = bench_.cycle();
      bool pending = next_exact_ < exact_.size();
      if (pending && now + 1 == exact_[next_exact_].cycle) {
        Action action = exact_[next_exact_++];
        action.run();
        continue;
      }
      if (pending && now + 1 > exact_[next_exact_].cycle) {
        bench_.fail("schedule overran: " + exact_[next_exact_].name + " due in cycle " +
                    std::to_string(exact_[next_exact_].cycle) + ", now " + std::to_string(now));
      }
      if (!pending || exact_[next_exact_].cycle > now + ROOM) {
        if (next_loose_ < loose_.size() && loose_[next_loose_].cycle <= now) {
          Action action = loose_[next_loose_++];
          action.run();
          continue;
        }
        if (bench_poses_) {
          bench_.service_poses();
          if (bench_.cycle() != now) continue;
        }
      }
      bench_.step();
    }
  }

 private:
  struct Action {
    uint64_t cycle;
    std::string name;
    std::function<void()> run;
  };

  Bench& bench_;
  std::vector<Action> exact_;
  std::vector<Action> loose_;
  size_t next_exact_ = 0;
  size_t next_loose_ = 0;
  bool bench_poses_ = true;
};

// ===========================================================================
// Shared pieces
// ===========================================================================
uint32_t slice_count(const Scenario& sc) {
  return (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
}

void start_engine(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  if (bench.display().cycle() != bench.cycle()) bench.fail("display and bench count cycles apart");
}

// Runs until every frame is received and the disabling frame has started
void run_out(Bench& bench, Schedule& schedule, uint32_t frames) {
  schedule.run_until([&]() {
    return bench.display().frames(0).size() >= frames &&
           bench.display().frames(1).size() >= frames &&
           bench.display().vsync_count() >= frames + 1;
  });
  bench.steps(64);
}

// First beat of an active line on one stream, 0 when not seen
uint64_t first_beat(Bench& bench, int eye, uint32_t frame, uint32_t line) {
  for (const LineBeat& beat : bench.display().first_beats(eye)) {
    if (beat.frame == frame && beat.line == line) return beat.cycle;
  }
  return 0;
}

void expect_reg(Bench& bench, uint32_t addr, uint64_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  std::printf("  %-26s %10u  expected %llu\n", name.c_str(), got, (unsigned long long)want);
  bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                               std::to_string(want));
}

uint64_t read_pair(Bench& bench, uint32_t low, uint32_t high) {
  uint64_t value = bench.read_reg(low);
  return uint64_t(bench.read_reg(high)) << 32 | value;
}

// Pixels that differ between two renders of the same frames
uint64_t differing_pixels(const std::vector<FrameResult>& a, const std::vector<FrameResult>& b) {
  uint64_t count = 0;
  for (size_t frame = 0; frame < a.size(); ++frame) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const auto& x = a[frame].eye[eye].pixels;
      const auto& y = b[frame].eye[eye].pixels;
      for (size_t i = 0; i < x.size(); ++i) count += x[i] != y[i];
    }
  }
  return count;
}

// ===========================================================================
// Frame- and slice-shadowed registers written within a frame
// ===========================================================================
// Each write sits one cycle before or after the copy that decides it, or in
// the middle of a slice or frame. The shadow model places every write by the
// rule of the specification, and the frame model renders each slice with the
// values so placed. Every write must also change the pixels when it is moved
// across its copy, so that a copy one slice or one frame off is seen.
constexpr uint32_t SHADOW_FRAMES      = 3;
constexpr uint32_t SHADOW_NEW_LEAD    = 3200;
constexpr uint64_t LATCH_LAST_READ    = 250;
constexpr uint64_t MESH_D_BASE        = 0x3000400000ull;
constexpr uint64_t MESH_B_BASE        = 0x3000500000ull;
constexpr uint64_t MESH_C_BASE        = 0x3000600000ull;

struct PlannedWrite {
  std::string name;
  ShadowModel::Write write;
  std::vector<ShadowModel::Write> moved;   // the same write across its copy
};

struct Resolved {
  std::shared_ptr<ShadowModel> model;
  std::vector<std::vector<uint64_t>> latches;   // per frame and slice
};

class ShadowRun {
 public:
  ShadowRun(Bench& bench, Scenario sc) : bench_(bench), sc_(sc), schedule_(bench) {
    sc_.frames = SHADOW_FRAMES;
    sc_.eye[0].shift_x = 12.0;   // border visible on both eyes
    sc_.eye[1].shift_x = 30.0;
  }

  void run();

 private:
  uint64_t vsync(uint32_t frame) const { return first_vsync_ + frame * bench_.frame_cycles(); }
  uint64_t planned_latch(uint32_t frame, uint32_t slice, uint32_t lead) const {
    return vsync(frame) + latch_delay(sc_.timing.first_active_line, slice, sc_.slice_lines,
                                      sc_.timing.line_cycles,
                                      slice == 0 ? sc_.latch_lead0 : lead);
  }
  uint64_t pulse(uint32_t frame, uint32_t slice) const {
    uint64_t line = sc_.timing.first_active_line + slice * sc_.slice_lines;
    return vsync(frame) + line * sc_.timing.line_cycles;
  }
  void plan(const std::string& name, uint64_t cycle, uint32_t addr, uint32_t value,
            uint64_t moved_cycle);
  Resolved resolve(const std::vector<ShadowModel::Write>& writes) const;
  std::vector<FrameResult> render(const ShadowModel& model) const;
  void write_mesh_at(uint64_t base, const std::string& name);

  Bench& bench_;
  Scenario sc_;
  Schedule schedule_;
  uint64_t first_vsync_ = 0;
  FrameConfig programmed_;
  std::vector<PlannedWrite> planned_;
  std::map<std::string, uint32_t> strides_;
};

void ShadowRun::plan(const std::string& name, uint64_t cycle, uint32_t addr, uint32_t value,
                     uint64_t moved_cycle) {
  PlannedWrite planned;
  planned.name = name;
  planned.write = ShadowModel::Write{cycle, addr, value};
  if (moved_cycle != 0) planned.moved.push_back(ShadowModel::Write{moved_cycle, addr, value});
  planned_.push_back(planned);
  schedule_.write_at(cycle, addr, value);
}

Resolved ShadowRun::resolve(const std::vector<ShadowModel::Write>& writes) const {
  ShadowModel::FrameTiming timing;
  timing.first_active = sc_.timing.first_active_line;
  timing.slice_lines = sc_.slice_lines;
  timing.latch_lead = sc_.latch_lead;
  timing.latch_lead0 = sc_.latch_lead0;
  Resolved resolved;
  resolved.model = std::make_shared<ShadowModel>(programmed_, timing);
  for (const auto& w : writes) resolved.model->write(w.cycle, w.addr, w.value);
  for (uint32_t frame = 0; frame < SHADOW_FRAMES; ++frame) {
    ShadowModel::FrameTiming ft = resolved.model->frame_start(vsync(frame) + 1);
    uint32_t slices = (sc_.timing.active_height + ft.slice_lines - 1) / ft.slice_lines;
    resolved.latches.emplace_back();
    for (uint32_t slice = 0; slice < slices; ++slice) {
      uint64_t cycle = vsync(frame) + latch_delay(ft.first_active, slice, ft.slice_lines,
                                                  sc_.timing.line_cycles,
                                                  slice == 0 ? ft.latch_lead0 : ft.latch_lead);
      resolved.latches.back().push_back(cycle);
      resolved.model->latch(cycle);
    }
  }
  return resolved;
}

std::vector<FrameResult> ShadowRun::render(const ShadowModel& model) const {
  std::vector<FrameResult> frames;
  for (uint32_t frame = 0; frame < SHADOW_FRAMES; ++frame) {
    FrameConfig config = bench_.frame_config(frame);
    model.apply(frame, config);
    frames.push_back(bench_.model().render(config));
  }
  return frames;
}

void ShadowRun::write_mesh_at(uint64_t base, const std::string& name) {
  const MeshParams& params = bench_.mesh_set().at(name);
  const PanelTiming& timing = sc_.timing;
  uint32_t stride = mesh_stride(timing.active_width, params.cell_log2);
  strides_[name] = stride;
  write_mesh(bench_.mem(), base, stride, timing.active_width, timing.active_height, params,
             timing.active_width / 2.0, timing.active_width / 2.0, timing.active_height / 2.0);
}

void ShadowRun::run() {
  start_engine(bench_, sc_);
  bench_.schedule_poses(SHADOW_FRAMES);
  first_vsync_ = bench_.first_vsync_cycle();
  programmed_ = bench_.frame_config(0);
  uint32_t slices = slice_count(sc_);
  const uint32_t lead = sc_.latch_lead;
  auto eye_reg = [](int eye, uint32_t offset) { return BAT_EYE_REG(eye, offset); };
  const bat_eye_geom_t& g0 = programmed_.eye[0].geom;
  const bat_eye_geom_t& g1 = programmed_.eye[1].geom;

  // Meshes that later writes point at
  write_mesh_at(MESH_D_BASE, "identity");
  write_mesh_at(MESH_B_BASE, "barrel32_ca");
  write_mesh_at(MESH_C_BASE, "barrel16");

  // Frame 0
  plan("SRC_CX eye 0 before the latch of slice 2", planned_latch(0, 2, lead) - 1,
       eye_reg(0, BAT_EYE_SRC_CX_OFFSET), uint32_t(g0.src_cx) + q16(3.5),
       planned_latch(0, 2, lead) + 1);
  plan("PLANE_INV_DIST after the latch of slice 3", planned_latch(0, 3, lead) + 1,
       BAT_PLANE_INV_DIST_OFFSET, q24(2.0), planned_latch(0, 3, lead) - 1);
  plan("BORDER_COLOR eye 1 in the middle of frame 0", planned_latch(0, 4, lead) + 300,
       eye_reg(1, BAT_EYE_BORDER_COLOR_OFFSET), (900u << 20) | (30u << 10) | 600u,
       vsync(0));
  {
    // Mesh registers without a swap request never take effect
    PlannedWrite planned;
    planned.name = "MESH_BASE_LO eye 0 without a swap";
    planned.write = ShadowModel::Write{planned_latch(0, 4, lead) + 500,
                                       eye_reg(0, BAT_EYE_MESH_BASE_LO_OFFSET),
                                       uint32_t(MESH_D_BASE)};
    planned.moved = {planned.write,
                     ShadowModel::Write{planned.write.cycle + 2,
                                        eye_reg(0, BAT_EYE_MESH_SWAP_OFFSET),
                                        BAT_MESH_SWAP_REQUEST_MASK}};
    planned_.push_back(planned);
    schedule_.write_at(planned.write.cycle, planned.write.addr, planned.write.value);
  }
  plan("EYE_OFS_X eye 1 in the middle of slice 5", planned_latch(0, 5, lead) + 1600,
       eye_reg(1, BAT_EYE_EYE_OFS_X_OFFSET), q24(0.30), planned_latch(0, 5, lead) - 1);
  plan("BORDER_COLOR eye 0 before the frame start", vsync(1),
       eye_reg(0, BAT_EYE_BORDER_COLOR_OFFSET), (10u << 20) | (1000u << 10) | 300u, vsync(1) + 2);

  // Frame 1
  plan("FADE_GAIN eye 0 after the frame start", vsync(1) + 2,
       eye_reg(0, BAT_EYE_FADE_GAIN_OFFSET), 65536u / 6, vsync(1));
  plan("KMESH_00 eye 1 after the frame start", vsync(1) + 10,
       eye_reg(1, BAT_EYE_KMESH_00_OFFSET), uint32_t(std::llround(g1.kmesh[0] * 1.04)),
       planned_latch(1, 0, lead) + 1);
  // The latch lead changes no pose choice, LATCH_LAST shows where it applies
  plan("LATCH_LEAD after the latch of slice 1", planned_latch(1, 1, lead) + 200,
       BAT_LATCH_LEAD_OFFSET, SHADOW_NEW_LEAD, 0);
  plan("SRC_CX eye 0 before the latch of slice 4", planned_latch(1, 4, lead) - 1,
       eye_reg(0, BAT_EYE_SRC_CX_OFFSET), uint32_t(g0.src_cx) - q16(2.0),
       planned_latch(1, 4, lead) + 1);
  {
    // Mesh B with a swap, then the base moved to mesh C while the swap waits
    uint64_t cycle = planned_latch(1, 5, lead) + 500;
    const MeshParams& b = bench_.mesh_set().at("barrel32_ca");
    const MeshParams& c = bench_.mesh_set().at("barrel16");
    struct Step {
      uint64_t cycle;
      uint32_t offset;
      uint32_t value;
    };
    std::vector<Step> steps = {
        {cycle, BAT_EYE_MESH_BASE_LO_OFFSET, uint32_t(MESH_B_BASE)},
        {cycle + 4, BAT_EYE_MESH_BASE_HI_OFFSET, uint32_t(MESH_B_BASE >> 32)},
        {cycle + 8, BAT_EYE_MESH_STRIDE_OFFSET, strides_["barrel32_ca"]},
        {cycle + 12, BAT_EYE_MESH_CELL_OFFSET, b.cell_log2 - 4},
        {cycle + 16, BAT_EYE_MESH_SWAP_OFFSET, BAT_MESH_SWAP_REQUEST_MASK},
        {vsync(2) - 5, BAT_EYE_MESH_CELL_OFFSET, c.cell_log2 - 4},
        {vsync(2) - 3, BAT_EYE_MESH_STRIDE_OFFSET, strides_["barrel16"]},
        {vsync(2) - 1, BAT_EYE_MESH_BASE_LO_OFFSET, uint32_t(MESH_C_BASE)}};
    for (size_t i = 0; i < steps.size(); ++i) {
      PlannedWrite planned;
      planned.name = "mesh write " + std::to_string(i) + " of eye 1";
      planned.write = ShadowModel::Write{steps[i].cycle, eye_reg(1, steps[i].offset),
                                         steps[i].value};
      // The last three are moved past the frame start, the swap before it is moved there
      uint64_t moved = i == 4 ? vsync(2) + 1 : i >= 5 ? vsync(2) + 2 + i : steps[i].cycle;
      planned.moved = {ShadowModel::Write{moved, planned.write.addr, planned.write.value}};
      if (i < 4) planned.moved.clear();
      planned_.push_back(planned);
      schedule_.write_at(steps[i].cycle, planned.write.addr, planned.write.value);
    }
  }

  // Frame 2
  plan("MESH_SWAP eye 0 in the frame-start cycle", vsync(2) + 1,
       eye_reg(0, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK, vsync(2));
  uint32_t new_lead = SHADOW_NEW_LEAD;
  plan("PLANE_INV_DIST before the latch of slice 6", planned_latch(2, 6, new_lead) - 1,
       BAT_PLANE_INV_DIST_OFFSET, q24(1.0), planned_latch(2, 6, new_lead) + 1);
  plan("SRC_CY eye 1 after the last latch", planned_latch(2, slices - 1, new_lead) + 1,
       eye_reg(1, BAT_EYE_SRC_CY_OFFSET), uint32_t(g1.src_cy) + q16(2.0),
       planned_latch(2, slices - 1, new_lead) - 1);
  schedule_.write_at(planned_latch(2, 0, new_lead) + 100, BAT_CTRL_OFFSET, 0);

  // Rule placement of every write
  std::vector<ShadowModel::Write> writes;
  for (const auto& p : planned_) writes.push_back(p.write);
  Resolved expected = resolve(writes);
  for (const auto& text : expected.model->conflicts()) bench_.check(false, text);
  for (uint32_t frame = 0; frame < SHADOW_FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < expected.latches[frame].size(); ++slice) {
      uint32_t planned_lead = frame == 2 ? new_lead : lead;
      if (expected.latches[frame][slice] != planned_latch(frame, slice, planned_lead)) {
        bench_.fail("the shadow model places latch " + std::to_string(slice) + " of frame " +
                    std::to_string(frame) + " away from the planned cycle");
      }
    }
  }
  std::shared_ptr<ShadowModel> model = expected.model;
  bench_.set_frame_adjust(
      [model](uint32_t frame, FrameConfig& config) { model->apply(frame, config); });

  // Every write must show when moved across its copy
  std::vector<FrameResult> rendered = render(*model);
  for (size_t i = 0; i < planned_.size(); ++i) {
    if (planned_[i].moved.empty()) continue;
    std::vector<ShadowModel::Write> other;
    for (size_t j = 0; j < planned_.size(); ++j) {
      if (j != i) {
        other.push_back(planned_[j].write);
      } else {
        other.insert(other.end(), planned_[j].moved.begin(), planned_[j].moved.end());
      }
    }
    Resolved moved = resolve(other);
    uint64_t differing = differing_pixels(rendered, render(*moved.model));
    std::printf("write %zu (%s) in cycle %llu: %llu pixels change when it crosses its copy\n", i,
                planned_[i].name.c_str(), (unsigned long long)planned_[i].write.cycle,
                (unsigned long long)differing);
    bench_.check(differing != 0, planned_[i].name + " cannot be seen in the pixels");
  }

  // LATCH_LAST after the first line of every later slice of frames 1 and 2
  std::vector<std::pair<uint32_t, uint32_t>> measured;
  std::vector<uint32_t> latch_last;
  for (uint32_t frame = 1; frame < SHADOW_FRAMES; ++frame) {
    for (uint32_t slice = 1; slice < slices; ++slice) {
      size_t index = measured.size();
      measured.push_back({frame, slice});
      latch_last.push_back(0);
      schedule_.loose(pulse(frame, slice) + LATCH_LAST_READ, "LATCH_LAST read",
                      [this, index, &latch_last]() {
                        latch_last[index] = bench_.read_reg(BAT_LATCH_LAST_OFFSET);
                      });
    }
  }

  run_out(bench_, schedule_, SHADOW_FRAMES);
  bench_.compare_frames(0, SHADOW_FRAMES, false);
  bench_.check_counters(SHADOW_FRAMES);
  bench_.check_protocol();

  // The latch lead in effect for frames 1 and 2
  for (size_t i = 0; i < measured.size(); ++i) {
    uint32_t frame = measured[i].first, slice = measured[i].second;
    uint64_t beat = first_beat(bench_, 0, frame, slice * sc_.slice_lines);
    uint64_t latch = expected.latches[frame][slice];
    uint64_t want = beat - latch + 1;
    std::printf("frame %u slice %u: latch %llu, first beat %llu, LATCH_LAST %u, expected %llu\n",
                frame, slice, (unsigned long long)latch, (unsigned long long)beat, latch_last[i],
                (unsigned long long)want);
    bench_.check(beat != 0 && beat + LATCH_LAST_READ > pulse(frame, slice) &&
                     latch_last[i] == want,
                 "frame " + std::to_string(frame) + " slice " + std::to_string(slice) +
                     ": LATCH_LAST " + std::to_string(latch_last[i]) + ", expected " +
                     std::to_string(want));
  }
}

// ===========================================================================
// Late latch
// ===========================================================================
// With FIRST_ACTIVE 0 the first active line starts with the vsync, and the
// latch of slice 0 cannot fire before cycle 9, so it fires late in every
// frame. Three poses stamped one cycle apart around that latch tell its
// cycle from the one before and after. Line 0 is sent black on both eyes,
// because band 0 renders only after the latch. The long lines leave band 0
// time to complete before line 1. In frame 1 both streams hold tready low
// until after the latch, so the latch is measured, and in frames 0 and 2 the
// first beat may come before it, when the latch is not measured.
constexpr uint32_t LATE_FRAMES       = 3;
constexpr uint32_t LATE_LINE_CYCLES  = 1600;
constexpr uint32_t LATE_HELD_FRAME   = 1;
constexpr uint64_t LATE_HOLD_END     = 40;
constexpr uint64_t LATE_POSE_BEFORE  = 1000;
constexpr uint64_t LATE_READ_AFTER   = 400;
constexpr uint32_t LATE_POSE_FIRST   = 30;

void test_late_latch(Bench& bench, Scenario sc) {
  sc.frames = LATE_FRAMES;
  sc.timing.first_active_line = 0;
  sc.timing.line_cycles = LATE_LINE_CYCLES;
  sc.timing.frame_lines = sc.timing.active_height + 20;
  sc.timing.stall_percent = 0;
  sc.frame_lead = 0;
  const PanelTiming& timing = sc.timing;
  uint32_t slices = slice_count(sc);

  // The time base starts in the first cycle after the synchronized reset
  bench.build(sc);
  uint64_t rise = bench.cycle();
  bench.release_reset();
  uint64_t time_zero = rise + 3;
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  std::printf("time base zero in cycle %llu, from TIME_LO %llu\n", (unsigned long long)time_zero,
              (unsigned long long)(bench.cycle() - bench.time_base()));
  uint64_t first_vsync = bench.first_vsync_cycle();
  auto vsync = [&](uint32_t frame) { return first_vsync + frame * bench.frame_cycles(); };
  auto latch = [&](uint32_t frame, uint32_t slice) {
    return vsync(frame) + latch_delay(timing.first_active_line, slice, sc.slice_lines,
                                      timing.line_cycles,
                                      slice == 0 ? sc.latch_lead0 : sc.latch_lead);
  };
  auto pulse = [&](uint32_t frame, uint32_t slice) {
    return vsync(frame) + uint64_t(slice) * sc.slice_lines * timing.line_cycles;
  };
  if (latch(0, 0) != vsync(0) + FIRST_LATCH_CYCLE) bench.fail("slice 0 is not due at cycle 9");

  // Three poses around each slice 0 latch, pushed after the last latch of the
  // frame before, and one pose for every other slice, due half a slice early
  Schedule schedule(bench);
  schedule.set_bench_poses(false);
  const auto& set = bench.pose_set();
  std::vector<std::vector<bat_pose_t>> frame_poses(LATE_FRAMES, std::vector<bat_pose_t>(slices));
  uint32_t next_pose = 1;
  uint64_t half_slice = uint64_t(sc.slice_lines) * timing.line_cycles / 2;
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    frame_poses[frame][0] = set[LATE_POSE_FIRST + 3 * frame + 1];
    for (uint32_t slice = 1; slice < slices; ++slice) {
      const bat_pose_t pose = set[next_pose++];
      frame_poses[frame][slice] = pose;
      uint64_t stamp = latch(frame, slice) - half_slice - time_zero;
      schedule.loose(latch(frame, slice) - half_slice - 400, "pose push", [&bench, pose, stamp]() {
        bench.stage_pose(pose, stamp);
        bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
      });
    }
  }
  bench.set_frame_poses(frame_poses);
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    uint64_t due = latch(frame, 0) - time_zero;
    uint32_t first = LATE_POSE_FIRST + 3 * frame;
    if (frame > 0 && vsync(frame) - LATE_POSE_BEFORE <= latch(frame - 1, slices - 1)) {
      bench.fail("slice 0 poses would go in before the last latch of the frame before");
    }
    for (uint32_t i = 0; i < 3; ++i) {
      const bat_pose_t pose = set[first + i];
      uint64_t stamp = due - 1 + i;
      schedule.at(vsync(frame) - LATE_POSE_BEFORE + 40 * i, "slice 0 pose",
                  [&bench, pose, stamp]() {
                    bench.stage_pose(pose, stamp);
                    bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
                  });
    }
  }

  // Held streams in frame 1, and the counters around each late latch
  schedule.loose(vsync(LATE_HELD_FRAME) - 100, "hold",
                 [&bench]() { bench.display().set_hold(true); });
  schedule.at(vsync(LATE_HELD_FRAME) + LATE_HOLD_END, "release",
              [&bench]() { bench.display().set_hold(false); });
  std::vector<uint32_t> latches_after(LATE_FRAMES, 0);
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    schedule.loose(vsync(frame) + 20, "LATCHES read", [&bench, &latches_after, frame]() {
      latches_after[frame] = bench.read_reg(BAT_LATCHES_OFFSET);
    });
  }
  std::vector<uint32_t> latch_last(LATE_FRAMES * slices, 0);
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < slices; ++slice) {
      uint32_t index = frame * slices + slice;
      schedule.loose(pulse(frame, slice) + LATE_READ_AFTER, "LATCH_LAST read",
                     [&bench, &latch_last, index]() {
                       latch_last[index] = bench.read_reg(BAT_LATCH_LAST_OFFSET);
                     });
    }
  }
  schedule.loose(latch(LATE_FRAMES - 1, 1), "stop", [&bench]() { bench.stop_engine(); });

  run_out(bench, schedule, LATE_FRAMES);
  bench.check_protocol();

  // Line 0 black, every other line as the model gives
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    FrameResult model = bench.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const Frame& seen = bench.display().frames(eye)[frame];
      uint32_t black_wrong = 0, mismatches = 0;
      for (uint32_t y = 0; y < timing.active_height; ++y) {
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          uint32_t got = seen.at(x, y);
          if (y == 0) {
            black_wrong += got != 0;
          } else if (got != model.eye[eye].at(x, y)) {
            if (mismatches < 4) {
              std::printf("mismatch frame %u eye %d pixel (%u, %u): expected 0x%08x seen 0x%08x\n",
                          frame, eye, x, y, model.eye[eye].at(x, y), got);
            }
            ++mismatches;
          }
        }
      }
      std::string where = "frame " + std::to_string(frame) + " eye " + std::to_string(eye);
      bench.check(black_wrong == 0, where + ": line 0 not black in " +
                                        std::to_string(black_wrong) + " pixels");
      bench.check(mismatches == 0, where + ": " + std::to_string(mismatches) +
                                       " pixel mismatches in lines 1 and later");
    }
  }

  // LATCH_LAST of every slice, and LATCH_MAX
  uint32_t want_last = 0, want_max = 0;
  for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
    bench.check(latches_after[frame] == frame * slices + 1,
                "frame " + std::to_string(frame) + ": LATCHES " +
                    std::to_string(latches_after[frame]) + " 20 cycles after the vsync, expected " +
                    std::to_string(frame * slices + 1));
    for (uint32_t slice = 0; slice < slices; ++slice) {
      uint64_t beat = first_beat(bench, 0, frame, slice * sc.slice_lines);
      uint64_t fired = latch(frame, slice);
      std::string name = "frame " + std::to_string(frame) + " slice " + std::to_string(slice);
      if (beat == 0 || beat >= pulse(frame, slice) + LATE_READ_AFTER) {
        bench.check(false, name + ": first beat not taken before LATCH_LAST was read");
        continue;
      }
      if (beat == fired) {
        bench.check(false, name + ": first beat in the latch cycle, which the run must avoid");
        continue;
      }
      bool measured = beat > fired;
      if (measured) {
        want_last = uint32_t(beat - fired + 1);
        want_max = std::max(want_max, want_last);
      }
      uint32_t got = latch_last[frame * slices + slice];
      std::printf("%s: latch %llu (%lld after its pulse), first beat %llu, %s, LATCH_LAST %u, "
                  "expected %u\n",
                  name.c_str(), (unsigned long long)fired,
                  (long long)fired - (long long)pulse(frame, slice), (unsigned long long)beat,
                  measured ? "measured" : "not measured", got, want_last);
      bench.check(got == want_last, name + ": LATCH_LAST " + std::to_string(got) +
                                        ", expected " + std::to_string(want_last));
    }
  }
  bench.check(first_beat(bench, 0, LATE_HELD_FRAME, 0) > latch(LATE_HELD_FRAME, 0),
              "the held frame took its first beat before the late latch");

  std::printf("counters:\n");
  expect_reg(bench, BAT_LATCH_MAX_OFFSET, want_max, "LATCH_MAX");
  expect_reg(bench, BAT_FRAMES_OFFSET, bench.display().vsync_count(), "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, LATE_FRAMES * slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint64_t stalls = 0;
    for (uint32_t frame = 0; frame < LATE_FRAMES; ++frame) {
      stalls += bench.model_frame(frame).eye[eye].step_stalls;
    }
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), LATE_FRAMES,
               prefix + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               prefix + "ABANDONED_BANDS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               LATE_FRAMES * timing.active_height, prefix + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET), stalls,
               prefix + "STEP_STALLS");
  }

  // Status: both underflow bits and nothing else enabled
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  uint32_t enabled = BAT_IRQ_ALL & ~BAT_IRQ_FRAME_START & ~BAT_IRQ_SUB_RETIRE;
  std::printf("IRQ_STATUS 0x%03x\n", status);
  bench.check((status & enabled) == (BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1),
              "IRQ_STATUS enabled bits " + hex(status & enabled) + ", expected UNDERFLOW0 and "
              "UNDERFLOW1 only");
  bench.check(bench.irq(), "irq low with UNDERFLOW0 and UNDERFLOW1 set");
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  bench.steps(2);
  bench.check(!bench.irq(), "irq still high after W1C of every bit");
}

// ===========================================================================
// Counter clear
// ===========================================================================
// Frame 0 makes every counter that the bench can drive count: a short frame
// lead, a failing fill, two stale latches, pose and submission drops. The
// clears then fall in the blanking of frame 0, in the frame-start cycle of
// frame 1 (FRAMES and the byte snapshots count there), one cycle before the
// frame start of frame 2, and in the cycle of the latch of slice 3 of frame 2,
// which is also stale. Expected counts come from the stimulus, the frame
// model and the first beats seen on the left stream.
constexpr uint32_t CLEAR_FRAMES        = 3;
constexpr uint64_t CLEAR_BLANK_BEFORE  = 1000;
constexpr uint64_t CLEAR_READ_AFTER    = 8;
constexpr uint32_t CLEAR_BURST_POSES   = 9;
constexpr uint32_t CLEAR_SUBMISSIONS   = 5;
constexpr uint32_t CLEAR_FIRST_ID      = 0x100;
constexpr uint32_t CLEAR_RENDER_ID     = 0x1234;
constexpr uint32_t CLEAR_LATCH_SLICE   = 3;
constexpr uint64_t CLEAR_FAR_STAMP     = 1ull << 40;

struct CounterSet {
  // Global
  uint32_t frames, pose_drops, sub_drops, stale, timing, restarts, latch_last, latch_max;
  uint64_t mesh_bytes, first_err;
  uint32_t mesh_errors, latches, retire_lost;
  // Per eye
  uint32_t underflow[NUM_EYES], abandoned[NUM_EYES], step[NUM_EYES], tag[NUM_EYES],
      walk[NUM_EYES], fill_errors[NUM_EYES], lines[NUM_EYES];
  uint64_t frame_bytes[NUM_EYES];
};

CounterSet read_counters(Bench& bench) {
  CounterSet c{};
  c.frames = bench.read_reg(BAT_FRAMES_OFFSET);
  c.pose_drops = bench.read_reg(BAT_POSE_DROPS_OFFSET);
  c.sub_drops = bench.read_reg(BAT_SUB_DROPS_OFFSET);
  c.stale = bench.read_reg(BAT_STALE_LATCHES_OFFSET);
  c.timing = bench.read_reg(BAT_TIMING_ERRORS_OFFSET);
  c.restarts = bench.read_reg(BAT_FRAME_RESTARTS_OFFSET);
  c.latch_last = bench.read_reg(BAT_LATCH_LAST_OFFSET);
  c.latch_max = bench.read_reg(BAT_LATCH_MAX_OFFSET);
  c.mesh_bytes = read_pair(bench, BAT_MESH_BYTES_LO_OFFSET, BAT_MESH_BYTES_HI_OFFSET);
  c.first_err = read_pair(bench, BAT_FIRST_ERR_ADDR_LO_OFFSET, BAT_FIRST_ERR_ADDR_HI_OFFSET);
  c.mesh_errors = bench.read_reg(BAT_MESH_ERRORS_OFFSET);
  c.latches = bench.read_reg(BAT_LATCHES_OFFSET);
  c.retire_lost = bench.read_reg(BAT_RETIRE_LOST_OFFSET);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    c.underflow[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    c.abandoned[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET));
    c.step[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET));
    c.tag[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_TAG_STALLS_OFFSET));
    c.walk[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
    c.frame_bytes[eye] = read_pair(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET),
                                   BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
    c.fill_errors[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET));
    c.lines[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET));
  }
  return c;
}

// Expected value of one counter, or no expectation
struct Want {
  bool known = false;
  uint64_t value = 0;
  uint64_t high = 0;   // inclusive upper bound when above value
};
Want exactly(uint64_t value) { return Want{true, value, value}; }
Want between(uint64_t low, uint64_t high) { return Want{true, low, high}; }

class CounterClear {
 public:
  CounterClear(Bench& bench, Scenario sc) : bench_(bench), sc_(sc), schedule_(bench) {
    sc_.frames = CLEAR_FRAMES;
    // Frame 0's first active line comes one cycle short of the frame lead
    sc_.frame_lead = sc_.timing.first_active_line * sc_.timing.line_cycles + 1;
  }
  void run();

 private:
  uint64_t vsync(uint32_t frame) const { return first_vsync_ + frame * bench_.frame_cycles(); }
  uint64_t latch(uint32_t frame, uint32_t slice) const {
    return vsync(frame) + latch_delay(sc_.timing.first_active_line, slice, sc_.slice_lines,
                                      sc_.timing.line_cycles,
                                      slice == 0 ? sc_.latch_lead0 : sc_.latch_lead);
  }
  uint64_t pulse(uint32_t frame, uint32_t line) const {
    return vsync(frame) + uint64_t(sc_.timing.first_active_line + line) * sc_.timing.line_cycles;
  }
  // LATCH_LAST of one slice from the first beat seen, 0 when the beat came first
  uint64_t latch_last_of(uint32_t frame, uint32_t slice) const {
    uint64_t beat = first_beat(bench_, 0, frame, slice * sc_.slice_lines);
    uint64_t fired = latch(frame, slice);
    return beat > fired ? beat - fired + 1 : 0;
  }
  void compare(const std::string& when,
               const std::vector<std::pair<std::string, std::pair<uint64_t, Want>>>& rows);

  Bench& bench_;
  Scenario sc_;
  Schedule schedule_;
  uint64_t first_vsync_ = 0;
};

void CounterClear::compare(
    const std::string& when,
    const std::vector<std::pair<std::string, std::pair<uint64_t, Want>>>& rows) {
  std::printf("%s:\n", when.c_str());
  for (const auto& row : rows) {
    uint64_t value = row.second.first;
    const Want& want = row.second.second;
    if (!want.known) {
      std::printf("  %-24s %12llu  not checked\n", row.first.c_str(), (unsigned long long)value);
      continue;
    }
    bool ok = value >= want.value && value <= want.high;
    if (want.high == want.value) {
      std::printf("  %-24s %12llu  expected %llu%s\n", row.first.c_str(),
                  (unsigned long long)value, (unsigned long long)want.value, ok ? "" : "  WRONG");
    } else {
      std::printf("  %-24s %12llu  expected %llu to %llu%s\n", row.first.c_str(),
                  (unsigned long long)value, (unsigned long long)want.value,
                  (unsigned long long)want.high, ok ? "" : "  WRONG");
    }
    bench_.check(ok, when + ": " + row.first + " is " + std::to_string(value));
  }
}

void CounterClear::run() {
  const PanelTiming& timing = sc_.timing;
  uint32_t slices = slice_count(sc_);
  start_engine(bench_, sc_);
  first_vsync_ = bench_.first_vsync_cycle();
  const FrameConfig base = bench_.frame_config(0);

  // Poses: one per slice, none for slices 5 and 6 of frame 0 and slices 3 and 5 of frame 2
  const auto& set = bench_.pose_set();
  std::set<std::pair<uint32_t, uint32_t>> stale = {{0, 5}, {0, 6}, {2, CLEAR_LATCH_SLICE}, {2, 5}};
  std::vector<std::vector<bat_pose_t>> poses(CLEAR_FRAMES, std::vector<bat_pose_t>(slices));
  uint32_t next_pose = 1;
  bat_pose_t latched = base.buffer.render_pose;   // identity before the first latch is not used
  uint64_t slice_cycles = uint64_t(sc_.slice_lines) * timing.line_cycles;
  uint64_t time_offset = bench_.cycle() - bench_.time_base();
  for (uint32_t frame = 0; frame < CLEAR_FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < slices; ++slice) {
      if (stale.count({frame, slice}) == 0) {
        latched = set[next_pose++];
        bat_pose_t pose = latched;
        uint64_t stamp = latch(frame, slice) - slice_cycles / 2 - time_offset;
        schedule_.loose(latch(frame, slice) - slice_cycles / 2 - 400, "pose push",
                        [this, pose, stamp]() {
                          bench_.stage_pose(pose, stamp);
                          bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
                        });
      }
      poses[frame][slice] = latched;
    }
  }
  schedule_.set_bench_poses(false);
  bench_.set_frame_poses(poses);

  // Frame 0 events
  FrameResult model0 = bench_.model_frame(0);
  const std::set<uint64_t>& tiles = model0.eye[0].tiles;
  uint64_t error_tile = *std::next(tiles.begin(), long(tiles.size() / 2));
  bench_.mem().add_error(AxiErrorRange{error_tile, 64, 2u, -1, 1});
  bench_.model().set_error_tiles({error_tile});
  schedule_.loose(latch(0, 1) + 200, "frame lead back", [this]() {
    bench_.write_reg(BAT_FRAME_LEAD_OFFSET, 2000);
  });
  schedule_.loose(latch(0, 2) + 100, "pose burst", [this, &set]() {
    for (uint32_t i = 0; i < CLEAR_BURST_POSES; ++i) {
      bench_.stage_pose(set[30 + i], 0);
      bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
    }
  });
  schedule_.loose(latch(0, 4) + 100, "submissions", [this]() {
    for (uint32_t i = 0; i < CLEAR_SUBMISSIONS; ++i) {
      bench_.write_reg(BAT_SUB_ID_OFFSET, CLEAR_FIRST_ID + i);
      bench_.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
    }
  });
  // A pose that never falls due, to show that the queue keeps it through a clear
  schedule_.loose(latch(0, slices - 1) + 100, "far pose", [this, &set]() {
    bench_.stage_pose(set[40], CLEAR_FAR_STAMP);
    bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  });

  // Clear 1, in the blanking after frame 0
  uint64_t clear1 = vsync(1) - CLEAR_BLANK_BEFORE;
  CounterSet before1{}, after1{};
  uint32_t status_before = 0, status_after = 0, irq_status_before = 0, irq_status_after = 0;
  uint32_t period_after = 0, current_before = 0, current_after = 0;
  uint64_t time_before = 0, time_after = 0, cycle_before = 0, cycle_after = 0;
  schedule_.at(clear1 - 200, "counters before clear 1", [&]() {
    before1 = read_counters(bench_);
    status_before = bench_.read_reg(BAT_STATUS_OFFSET);
    irq_status_before = bench_.read_reg(BAT_IRQ_STATUS_OFFSET);
    current_before = bench_.read_reg(BAT_CURRENT_ID_OFFSET);
    cycle_before = bench_.cycle();
    time_before = bench_.read_reg(BAT_TIME_LO_OFFSET);
  });
  schedule_.at(clear1, "clear 1", [&]() {
    bench_.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
    after1 = read_counters(bench_);
    status_after = bench_.read_reg(BAT_STATUS_OFFSET);
    irq_status_after = bench_.read_reg(BAT_IRQ_STATUS_OFFSET);
    current_after = bench_.read_reg(BAT_CURRENT_ID_OFFSET);
    period_after = bench_.read_reg(BAT_LINE_PERIOD_OFFSET);
    cycle_after = bench_.cycle();
    time_after = bench_.read_reg(BAT_TIME_LO_OFFSET);
  });
  bool irq_after1 = false;
  schedule_.loose(clear1 + 300, "irq after clear 1", [&]() { irq_after1 = bench_.irq(); });

  // Clear 2, in the frame-start cycle of frame 1
  CounterSet after2{}, before3{}, after3{}, final_set{};
  schedule_.at(vsync(1) + 1, "clear 2", [&]() {
    bench_.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
  });
  schedule_.at(vsync(1) + 1 + CLEAR_READ_AFTER, "counters after clear 2",
               [&]() { after2 = read_counters(bench_); });

  // Clear 3, one cycle before the frame start of frame 2
  schedule_.at(vsync(2) - CLEAR_BLANK_BEFORE, "counters before clear 3",
               [&]() { before3 = read_counters(bench_); });
  schedule_.at(vsync(2), "clear 3", [&]() {
    bench_.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
  });
  schedule_.at(vsync(2) + 1 + CLEAR_READ_AFTER, "counters after clear 3",
               [&]() { after3 = read_counters(bench_); });

  // Clear 4, in the cycle of a stale latch of frame 2
  schedule_.at(latch(2, CLEAR_LATCH_SLICE), "clear 4", [&]() {
    bench_.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
  });
  schedule_.loose(latch(2, 1), "stop", [this]() { bench_.stop_engine(); });

  run_out(bench_, schedule_, CLEAR_FRAMES);
  final_set = read_counters(bench_);
  bench_.compare_frames(0, 1, true);
  bench_.model().set_error_tiles({});
  bench_.compare_frames(1, CLEAR_FRAMES - 1, false);
  bench_.check_protocol();

  // Independent counts
  FrameResult frame_model[CLEAR_FRAMES];
  for (uint32_t frame = 0; frame < CLEAR_FRAMES; ++frame) {
    frame_model[frame] = bench_.model_frame(frame);
  }
  auto max_latch_last = [&](uint32_t frame, uint32_t first, uint32_t last) {
    uint64_t most = 0;
    for (uint32_t slice = first; slice <= last; ++slice) {
      most = std::max(most, latch_last_of(frame, slice));
    }
    return most;
  };
  auto stalls = [&](uint32_t frame, int eye, uint32_t first_band) {
    const EyeResult& result = frame_model[frame].eye[eye];
    // Pairs of the bands from first_band on, from the split rule of the model
    uint64_t count = 0;
    uint32_t width = result.width;
    const EyeBuffer buffer = bench_.frame_config(frame).buffer;
    for (uint32_t y = first_band * 4; y < result.height; ++y) {
      for (uint32_t x = 0; x + 1 < width; x += 2) {
        bool split = false;
        for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
          const ChannelSample& a = result.samples[(size_t(y) * width + x) * NUM_CHANNELS + channel];
          const ChannelSample& b =
              result.samples[(size_t(y) * width + x + 1) * NUM_CHANNELS + channel];
          if (!a.valid) continue;
          bat_footprint_t fa, fb;
          bat_footprint(a.u, a.v, buffer.width, buffer.height, a.valid, &fa);
          bat_footprint(b.u, b.v, buffer.width, buffer.height, b.valid, &fb);
          split |= bat_pair_split(&fa, &fb) != 0;
        }
        count += split;
      }
    }
    return BAT_PIX_PER_CLK > 1 ? count : 0;
  };

  auto rows = [&](const CounterSet& c, const Want (&global)[13], const Want (&eyes)[NUM_EYES][8]) {
    std::vector<std::pair<std::string, std::pair<uint64_t, Want>>> list = {
        {"FRAMES", {c.frames, global[0]}},
        {"POSE_DROPS", {c.pose_drops, global[1]}},
        {"SUB_DROPS", {c.sub_drops, global[2]}},
        {"STALE_LATCHES", {c.stale, global[3]}},
        {"TIMING_ERRORS", {c.timing, global[4]}},
        {"FRAME_RESTARTS", {c.restarts, global[5]}},
        {"LATCH_LAST", {c.latch_last, global[6]}},
        {"LATCH_MAX", {c.latch_max, global[7]}},
        {"MESH_BYTES", {c.mesh_bytes, global[8]}},
        {"FIRST_ERR_ADDR", {c.first_err, global[9]}},
        {"MESH_ERRORS", {c.mesh_errors, global[10]}},
        {"LATCHES", {c.latches, global[11]}},
        {"RETIRE_LOST", {c.retire_lost, global[12]}}};
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      std::string p = "eye " + std::to_string(eye) + " ";
      list.push_back({p + "UNDERFLOW_LINES", {c.underflow[eye], eyes[eye][0]}});
      list.push_back({p + "ABANDONED_BANDS", {c.abandoned[eye], eyes[eye][1]}});
      list.push_back({p + "STEP_STALLS", {c.step[eye], eyes[eye][2]}});
      list.push_back({p + "TAG_STALLS", {c.tag[eye], eyes[eye][3]}});
      list.push_back({p + "WALK_IDLE", {c.walk[eye], eyes[eye][4]}});
      list.push_back({p + "FRAME_BYTES", {c.frame_bytes[eye], eyes[eye][5]}});
      list.push_back({p + "FILL_ERRORS", {c.fill_errors[eye], eyes[eye][6]}});
      list.push_back({p + "LINES_SENT", {c.lines[eye], eyes[eye][7]}});
    }
    return list;
  };
  const Want any{};
  const Want zero = exactly(0);
  uint64_t error_first = (uint64_t(BAT_FIRST_ERR_ADDR_HI_VALID_MASK) << 32) | error_tile;

  // Frame 0 before clear 1
  {
    Want global[13] = {exactly(1), exactly(2), exactly(1), exactly(2), exactly(1), zero,
                       exactly(latch_last_of(0, slices - 1)),
                       exactly(max_latch_last(0, 0, slices - 1)),
                       zero, exactly(error_first), zero, exactly(slices), zero};
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      Want row[8] = {zero, zero, exactly(frame_model[0].eye[eye].step_stalls), any, any, zero,
                     exactly(eye == 0 ? 1 : 0), exactly(timing.active_height)};
      std::copy(row, row + 8, eyes[eye]);
    }
    compare("frame 0, before clear 1", rows(before1, global, eyes));
  }

  // Right after clear 1, with nothing counting in the blanking
  {
    Want global[13];
    for (Want& w : global) w = zero;
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      for (Want& w : eyes[eye]) w = zero;
    }
    compare("right after clear 1", rows(after1, global, eyes));
  }

  // What clear 1 leaves alone
  std::printf("not cleared: STATUS 0x%08x then 0x%08x, IRQ_STATUS 0x%03x then 0x%03x, "
              "LINE_PERIOD %u, CURRENT_ID 0x%08x then 0x%08x, TIME_LO %llu then %llu over %llu "
              "cycles\n",
              status_before, status_after, irq_status_before, irq_status_after, period_after,
              current_before, current_after, (unsigned long long)time_before,
              (unsigned long long)time_after, (unsigned long long)(cycle_after - cycle_before));
  uint32_t pose_entries =
      (status_after & BAT_STATUS_POSE_ENTRIES_MASK) >> BAT_STATUS_POSE_ENTRIES_SHIFT;
  uint32_t pending = (status_after & BAT_STATUS_SUB_PENDING_MASK) >> BAT_STATUS_SUB_PENDING_SHIFT;
  uint32_t waiting =
      (status_after & BAT_STATUS_RETIRE_WAITING_MASK) >> BAT_STATUS_RETIRE_WAITING_SHIFT;
  bench_.check(status_after == status_before, "STATUS changed across clear 1");
  bench_.check(pose_entries == 1, "pose queue holds " + std::to_string(pose_entries) +
                                      " entries after clear 1, expected 1");
  bench_.check(pending == 4, "pending submissions " + std::to_string(pending) + ", expected 4");
  bench_.check(waiting == 1, "retired IDs waiting " + std::to_string(waiting) + ", expected 1");
  uint32_t events = BAT_IRQ_TIMING_ERROR | BAT_IRQ_FILL_ERROR | BAT_IRQ_POSE_DROP |
                    BAT_IRQ_STALE_LATCH | BAT_IRQ_SUB_DROP | BAT_IRQ_SUB_RETIRE |
                    BAT_IRQ_FRAME_START;
  bench_.check(irq_status_before == events,
               "IRQ_STATUS before clear 1 is " + hex(irq_status_before) + ", expected " +
                   hex(events));
  bench_.check(irq_status_after == irq_status_before, "IRQ_STATUS changed across clear 1");
  bench_.check(irq_after1, "irq low after clear 1 with enabled status bits set");
  bench_.check(period_after == timing.line_cycles, "LINE_PERIOD changed by clear 1");
  bench_.check(current_after == current_before && current_after == (0x80000000u | CLEAR_RENDER_ID),
               "CURRENT_ID " + hex(current_after) + " after clear 1");
  bench_.check(time_after - time_before == cycle_after - cycle_before,
               "the time base did not run on across clear 1");

  // Clear 2 in the frame-start cycle leaves FRAMES and the byte snapshots at zero
  {
    Want global[13];
    for (Want& w : global) w = zero;
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      Want row[8] = {zero, zero, zero, zero, any, zero, zero, zero};
      std::copy(row, row + 8, eyes[eye]);
    }
    compare("after clear 2, in the frame-start cycle of frame 1", rows(after2, global, eyes));
  }

  // Frame 1 before clear 3
  {
    Want global[13] = {zero, zero, zero, zero, zero, zero,
                       exactly(latch_last_of(1, slices - 1)),
                       exactly(max_latch_last(1, 0, slices - 1)),
                       zero, zero, zero, exactly(slices), zero};
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      Want row[8] = {zero, zero, exactly(frame_model[1].eye[eye].step_stalls), any, any, zero, zero,
                     exactly(timing.active_height)};
      std::copy(row, row + 8, eyes[eye]);
    }
    compare("frame 1, before clear 3", rows(before3, global, eyes));
  }

  // Clear 3 one cycle before the frame start: FRAMES 1, and byte snapshots of
  // zero, because the clear also empties the counts of the frame in progress
  // and no beat can reach its counter between the clear and the frame start
  {
    Want global[13] = {exactly(1), zero, zero, zero, zero, zero, zero, zero,
                       zero,       zero, zero, zero, zero};
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      Want row[8] = {zero, zero, zero, zero, any, zero, zero, zero};
      std::copy(row, row + 8, eyes[eye]);
    }
    compare("after clear 3, one cycle before the frame start of frame 2",
            rows(after3, global, eyes));
  }

  // Clear 4 in the cycle of latch 3 of frame 2, which is stale. Latches 4 to 7
  // and the stale latch 5 count, and LATCH_LAST measures latch 3 onwards. Lines
  // from 18 on start after the clear. The bands of slices 3 and later render
  // after it, and bands 0 to 4 long before, so STEP_STALLS holds bands 6 on
  // and at most band 5 besides.
  {
    uint32_t first_line = uint32_t((latch(2, CLEAR_LATCH_SLICE) - pulse(2, 0)) /
                                   timing.line_cycles);
    if (pulse(2, first_line) < latch(2, CLEAR_LATCH_SLICE)) ++first_line;
    Want global[13] = {exactly(1), zero, zero, exactly(1), zero, zero,
                       exactly(latch_last_of(2, slices - 1)),
                       exactly(max_latch_last(2, CLEAR_LATCH_SLICE, slices - 1)), any,
                       zero, zero, exactly(slices - CLEAR_LATCH_SLICE - 1), zero};
    Want eyes[NUM_EYES][8];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      uint32_t slice_band = CLEAR_LATCH_SLICE * sc_.slice_lines / 4;
      Want step = between(stalls(2, eye, slice_band), stalls(2, eye, slice_band - 1));
      Want row[8] = {zero, zero, step, any, any, any, zero,
                     exactly(timing.active_height - first_line)};
      std::copy(row, row + 8, eyes[eye]);
    }
    compare("end of run, after clear 4 in the latch cycle of slice 3 of frame 2",
            rows(final_set, global, eyes));
  }

  // The retire FIFO is no counter: the dropped ID, the three older pending
  // entries and the buffer in use until frame 1, oldest first
  std::vector<uint32_t> retired = {CLEAR_FIRST_ID,     CLEAR_FIRST_ID + 1, CLEAR_FIRST_ID + 2,
                                   CLEAR_FIRST_ID + 3, CLEAR_RENDER_ID};
  for (uint32_t id : retired) {
    uint32_t got = bench_.read_reg(BAT_RETIRE_ID_OFFSET);
    uint32_t want = 0x80000000u | id;
    bench_.check(got == want, "RETIRE_ID " + hex(got) + ", expected " + hex(want));
  }
  uint32_t empty = bench_.read_reg(BAT_RETIRE_ID_OFFSET);
  bench_.check(empty == 0, "RETIRE_ID " + hex(empty) + " after five entries");
  uint32_t current = bench_.read_reg(BAT_CURRENT_ID_OFFSET);
  bench_.check(current == (0x80000000u | (CLEAR_FIRST_ID + CLEAR_SUBMISSIONS - 1)),
               "CURRENT_ID " + hex(current) + " at the end");
}

}  // namespace

// ===========================================================================
// Dispatch
// ===========================================================================
bool run_shadow_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                     int argc, char** argv) {
  (void)seed;
  if (test == "shadow_registers") {
    ShadowRun run(bench, scenario);
    run.run();
    return true;
  }
  if (test == "late_latch") {
    test_late_latch(bench, scenario);
    return true;
  }
  if (test == "counter_clear") {
    CounterClear run(bench, scenario);
    run.run();
    return true;
  }
  return false;
}

}  // namespace bat
