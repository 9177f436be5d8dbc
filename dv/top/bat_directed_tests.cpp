// =============================================================================
// bat_directed_tests.cpp: directed top-level runs
// =============================================================================

#include "bat_directed_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "bat_regs.h"

namespace bat {

namespace {

// ===========================================================================
// Back-to-back latches at the frame start
// ===========================================================================
// Slices 0 to 2 latch at t_vsync + 9, + 114 and + 219, each as soon as the
// homography of the one before has ended. Their poses are pushed before the
// vsync, due a few cycles ahead of those latches, so a latch that fires early
// takes the pose before and one that fires a latch late takes the pose after.
// The later slices latch when the homography lets them, at cycles that depend
// on the band progress of both eyes, so each of their poses is pushed once
// LATCHES shows the latch before it, stamped with the time of that read.
// With cold_period the display starts one line before the first vsync, so
// LINE_PERIOD is still zero at that frame start and every slice of frame 0 is
// due in cycle 9.
constexpr uint32_t CHAINED_SLICES     = 3;
constexpr uint64_t HOMOGRAPHY_SPACING = 105;
constexpr uint64_t DUE_MARGIN         = 8;
constexpr uint64_t QUIET_BEFORE       = 6;
constexpr uint64_t LATCH_READ_DELAY   = 100;
constexpr uint32_t LEAD0_PAST_LINE    = 1600;
constexpr uint32_t LEAD_PAST_CHAIN    = 400;
constexpr uint32_t FRAMES             = 3;

class BackToBack {
 public:
  BackToBack(Bench& bench, const Scenario& scenario, bool cold_period);
  void run();
  void check();

 private:
  struct Timed {
    uint64_t pulse = 0;        // line-start pulse of the slice's first line
    uint64_t beat_cycle = 0;   // first beat of that line taken on the left eye
    bool seen = false;
    bool exact = false;
    bool read = false;
    uint32_t latch_last = 0;
  };

  uint64_t vsync(uint32_t frame) const { return first_vsync_ + frame * bench_.frame_cycles(); }
  uint64_t latch_cycle(uint32_t frame, uint32_t slice) const {
    return vsync(frame) + FIRST_LATCH_CYCLE + slice * HOMOGRAPHY_SPACING;
  }
  uint64_t time_of(uint64_t cycle) const { return cycle - time_offset_; }
  Timed& timed(uint32_t frame, uint32_t slice) { return timed_[frame * CHAINED_SLICES + slice]; }
  const bat_pose_t& pose_of(uint32_t latch) const {
    return poses_[latch / slices_][latch % slices_];
  }

  bool quiet() const;
  void note_beats(uint64_t before, uint64_t after, uint64_t cycle, bool exact);
  void stage_motion(const bat_pose_t& pose);
  void push_stamped(uint64_t timestamp);
  void service();

  Bench& bench_;
  Scenario sc_;
  uint32_t slices_ = 0;
  uint32_t beats_per_line_ = 0;
  uint64_t first_vsync_ = 0;
  uint64_t time_offset_ = 0;
  std::vector<std::vector<bat_pose_t>> poses_;
  std::vector<Timed> timed_;
  uint32_t pushed_ = 0;          // poses pushed, in latch order
  bool motion_staged_ = false;   // quaternion and position of pose pushed_ are staged
  bool stopped_ = false;
  bool cold_period_ = false;
  uint64_t seen_vsync_ = 0;      // cycle of the first vsync pulse
  uint32_t late_pushes_ = 0;
};

BackToBack::BackToBack(Bench& bench, const Scenario& scenario, bool cold_period)
    : bench_(bench), sc_(scenario), cold_period_(cold_period) {
  const PanelTiming& timing = sc_.timing;
  slices_ = (timing.active_height + sc_.slice_lines - 1) / sc_.slice_lines;
  beats_per_line_ = timing.active_width / BAT_PIX_PER_CLK;

  // Leads past the first line of each chained slice
  sc_.latch_lead0 = timing.first_active_line * timing.line_cycles + LEAD0_PAST_LINE;
  sc_.latch_lead = (timing.first_active_line + (CHAINED_SLICES - 1) * sc_.slice_lines) *
                       timing.line_cycles -
                   uint32_t(FIRST_LATCH_CYCLE + (CHAINED_SLICES - 1) * HOMOGRAPHY_SPACING) +
                   LEAD_PAST_CHAIN;
  sc_.frames = FRAMES;
}

void BackToBack::run() {
  const PanelTiming& timing = sc_.timing;
  bench_.build(sc_);
  bench_.release_reset();
  bench_.steps(4);
  bench_.program();
  bench_.start_display();
  bench_.set_watchdog((FRAMES + 3) * bench_.frame_cycles() + 20000);
  first_vsync_ = bench_.first_vsync_cycle();
  if (cold_period_) {
    // One line start before the vsync measures no period
    bench_.display().set_start_line(timing.frame_lines - 1);
    first_vsync_ = bench_.cycle() + timing.line_cycles;
  }
  time_offset_ = bench_.cycle() - bench_.time_base();

  // Every chained slice must be due no later than its back-to-back cycle
  for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
    uint64_t due = latch_delay(timing.first_active_line, slice, sc_.slice_lines,
                               timing.line_cycles, slice == 0 ? sc_.latch_lead0 : sc_.latch_lead);
    uint64_t chained = FIRST_LATCH_CYCLE + slice * HOMOGRAPHY_SPACING;
    std::printf("slice %u: due %llu cycles after the vsync, back to back at %llu\n", slice,
                (unsigned long long)due, (unsigned long long)chained);
    if (due > chained) bench_.fail("slice leads do not chain the first latches");
  }
  std::printf("LATCH_LEAD0 %u, LATCH_LEAD %u, %u slices of %u lines, line period %u\n",
              sc_.latch_lead0, sc_.latch_lead, slices_, sc_.slice_lines, timing.line_cycles);

  // A new pose for every slice
  const auto& set = bench_.pose_set();
  uint32_t next = sc_.pose_first;
  poses_.assign(FRAMES, std::vector<bat_pose_t>(slices_));
  for (auto& frame : poses_) {
    for (auto& pose : frame) {
      if (next >= set.size()) next = 1;
      pose = set[next++];
    }
  }
  bench_.set_frame_poses(poses_);

  timed_.assign(FRAMES * CHAINED_SLICES, Timed());
  for (uint32_t frame = 0; frame < FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
      timed(frame, slice).pulse =
          vsync(frame) +
          uint64_t(timing.first_active_line + slice * sc_.slice_lines) * timing.line_cycles;
    }
  }

  // Beats taken inside an APB transfer cannot be placed to the cycle
  while (bench_.display().frames(0).size() < FRAMES ||
         bench_.display().frames(1).size() < FRAMES ||
         bench_.display().vsync_count() < FRAMES + 1) {
    uint64_t beats = bench_.display().beats(0);
    uint64_t cycle = bench_.cycle();
    if (!quiet()) service();
    note_beats(beats, bench_.display().beats(0), cycle, false);
    beats = bench_.display().beats(0);
    cycle = bench_.cycle();
    uint64_t vsyncs = bench_.display().vsync_count();
    bench_.step();
    note_beats(beats, bench_.display().beats(0), cycle, true);
    if (vsyncs == 0 && bench_.display().vsync_count() == 1) seen_vsync_ = cycle;
  }
  bench_.steps(64);
}

bool BackToBack::quiet() const {
  uint64_t now = bench_.cycle();
  if (seen_vsync_ == 0 && now + QUIET_BEFORE >= first_vsync_ && now <= first_vsync_ + 1) {
    return true;
  }
  for (const Timed& entry : timed_) {
    if (entry.seen) continue;
    if (now + QUIET_BEFORE >= entry.pulse && now <= entry.pulse + sc_.timing.line_cycles) {
      return true;
    }
  }
  return false;
}

void BackToBack::note_beats(uint64_t before, uint64_t after, uint64_t cycle, bool exact) {
  uint64_t frame_beats = uint64_t(sc_.timing.active_height) * beats_per_line_;
  for (uint32_t frame = 0; frame < FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
      uint64_t beat = frame * frame_beats + uint64_t(slice) * sc_.slice_lines * beats_per_line_;
      Timed& entry = timed(frame, slice);
      if (entry.seen || beat < before || beat >= after) continue;
      entry.seen = true;
      entry.exact = exact;
      entry.beat_cycle = cycle;
    }
  }
}

void BackToBack::stage_motion(const bat_pose_t& pose) {
  bench_.stage_motion(pose);
}

void BackToBack::push_stamped(uint64_t timestamp) {
  bench_.write_reg(BAT_POSE_TIME_LO_OFFSET, uint32_t(timestamp));
  bench_.write_reg(BAT_POSE_TIME_HI_OFFSET, uint32_t(timestamp >> 32));
  bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  ++pushed_;
  motion_staged_ = false;
}

void BackToBack::service() {
  uint64_t vsyncs = bench_.display().vsync_count();
  if (!stopped_ && vsyncs >= FRAMES) {
    bench_.stop_engine();
    stopped_ = true;
  }

  // LATCH_LAST once a chained slice has started
  for (Timed& entry : timed_) {
    if (entry.seen && !entry.read && bench_.cycle() >= entry.beat_cycle + LATCH_READ_DELAY) {
      entry.latch_last = bench_.read_reg(BAT_LATCH_LAST_OFFSET);
      entry.read = true;
    }
  }

  // Poses, in latch order
  uint32_t total = FRAMES * slices_;
  if (pushed_ >= total) return;
  uint32_t latches = bench_.read_reg(BAT_LATCHES_OFFSET);
  uint32_t frame = pushed_ / slices_;
  uint32_t slice = pushed_ % slices_;
  if (slice == 0) {
    // The chained poses of a frame go in after the last latch of the frame before
    if (latches < pushed_) return;
    for (uint32_t chained = 0; chained < CHAINED_SLICES && slice + chained < slices_; ++chained) {
      stage_motion(pose_of(pushed_));
      push_stamped(time_of(latch_cycle(frame, chained)) - DUE_MARGIN);
    }
    if (bench_.cycle() + DUE_MARGIN >= vsync(frame)) {
      bench_.check(false, "chained poses of frame " + std::to_string(frame) +
                              " pushed after its vsync");
    }
  } else {
    if (latches > pushed_) {
      // Latch pushed_ fired before its pose went in
      ++late_pushes_;
      bench_.check(false, "pose of frame " + std::to_string(frame) + " slice " +
                              std::to_string(slice) + " pushed after its latch");
      ++pushed_;
      motion_staged_ = false;
      return;
    }
    if (!motion_staged_) {
      stage_motion(pose_of(pushed_));
      motion_staged_ = true;
      return;
    }
    if (latches == pushed_) push_stamped(bench_.time_base());
  }
}

void BackToBack::check() {
  const PanelTiming& timing = sc_.timing;
  bench_.compare_frames(0, FRAMES, false);
  bench_.check_protocol();

  // Black lines, for the report
  for (uint32_t frame = 0; frame < FRAMES; ++frame) {
    FrameResult model = bench_.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const Frame& seen = bench_.display().frames(eye)[frame];
      std::string lines;
      uint32_t black = 0;
      for (uint32_t y = 0; y < timing.active_height; ++y) {
        bool dark = true, model_dark = true;
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          dark = dark && seen.at(x, y) == 0;
          model_dark = model_dark && model.eye[eye].at(x, y) == 0;
        }
        if (dark && !model_dark) {
          ++black;
          lines += " " + std::to_string(y);
        }
      }
      std::printf("frame %u eye %d: %u black lines%s%s\n", frame, eye, black,
                  black != 0 ? ":" : "", lines.c_str());
    }
  }

  // The first vsync must come where the latch cycles assume it
  bench_.check(seen_vsync_ == first_vsync_,
               "first vsync seen in cycle " + std::to_string(seen_vsync_) + ", expected " +
                   std::to_string(first_vsync_));

  // Chained latch cycles through LATCH_LAST
  uint32_t chained_max = 0;
  for (uint32_t frame = 0; frame < FRAMES; ++frame) {
    for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
      const Timed& entry = timed(frame, slice);
      std::string name = "frame " + std::to_string(frame) + " slice " + std::to_string(slice);
      if (!entry.seen || !entry.exact || !entry.read) {
        bench_.check(false, name + ": first beat not timed to the cycle or LATCH_LAST not read");
        continue;
      }
      uint64_t want = entry.beat_cycle - latch_cycle(frame, slice) + 1;
      std::printf("%s: latch expected in cycle %llu, first beat %llu cycles after its pulse, "
                  "LATCH_LAST %u, expected %llu\n",
                  name.c_str(), (unsigned long long)latch_cycle(frame, slice),
                  (unsigned long long)(entry.beat_cycle - entry.pulse), entry.latch_last,
                  (unsigned long long)want);
      bench_.check(entry.latch_last == want, name + ": LATCH_LAST is " +
                                                 std::to_string(entry.latch_last) +
                                                 ", expected " + std::to_string(want));
      chained_max = std::max(chained_max, entry.latch_last);
    }
  }

  // Counters
  auto expect = [&](uint32_t addr, uint64_t want, const std::string& name) {
    uint32_t got = bench_.read_reg(addr);
    std::printf("%s %u\n", name.c_str(), got);
    bench_.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                                  std::to_string(want));
  };
  expect(BAT_FRAMES_OFFSET, bench_.display().vsync_count(), "FRAMES");
  expect(BAT_LATCHES_OFFSET, uint64_t(FRAMES) * slices_, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect(BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect(BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  uint32_t latch_max = bench_.read_reg(BAT_LATCH_MAX_OFFSET);
  std::printf("LATCH_MAX %u, largest chained LATCH_LAST %u\n", latch_max, chained_max);
  bench_.check(latch_max >= chained_max, "LATCH_MAX below a LATCH_LAST read during the run");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint64_t stalls = 0;
    for (uint32_t frame = 0; frame < FRAMES; ++frame) {
      stalls += bench_.model_frame(frame).eye[eye].step_stalls;
    }
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0, prefix + "UNDERFLOW_LINES");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0, prefix + "ABANDONED_BANDS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET), stalls, prefix + "STEP_STALLS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
           uint64_t(FRAMES) * timing.active_height, prefix + "LINES_SENT");
  }
  bench_.check(late_pushes_ == 0, std::to_string(late_pushes_) + " poses pushed too late");
}

// ===========================================================================
// Last slice shorter than the others
// ===========================================================================
// Twelve-line slices on 64 active lines leave a last slice of 4 lines, so
// slice 5 holds band 15 alone and the frame has six latches
constexpr uint32_t SHORT_SLICE_LINES = 12;
constexpr uint32_t SHORT_FRAMES      = 2;

void test_short_last_slice(Bench& bench, Scenario sc) {
  sc.slice_lines = SHORT_SLICE_LINES;
  sc.frames = SHORT_FRAMES;
  uint32_t slices = (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
  if (sc.timing.active_height % sc.slice_lines == 0) bench.fail("the last slice is not short");
  std::printf("%u slices of %u lines on %u active lines\n", slices, sc.slice_lines,
              sc.timing.active_height);

  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();

  // The short slice must have a pose of its own
  const FrameConfig config = bench.frame_config(0);
  bool differs = false;
  for (int i = 0; i < 4; ++i) {
    differs = differs || config.slice_pose[slices - 1].q[i] != config.slice_pose[slices - 2].q[i];
  }
  bench.check(differs, "the short slice shares its pose with the slice before");
}

// ===========================================================================
// Mesh cell code 3
// ===========================================================================
// MESH_CELL 3 must act as 2, so 64-pixel meshes are programmed with code 3
// and the model keeps its 64-pixel cells
constexpr uint32_t CELL_CODE_THREE = 3;
constexpr uint32_t CELL_FRAMES     = 2;

void test_mesh_cell_three(Bench& bench, Scenario sc) {
  sc.eye[0].mesh = "barrel64_ca";
  sc.eye[1].mesh = "barrel64_ca";
  sc.frames = CELL_FRAMES;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET), CELL_CODE_THREE);
    bench.write_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);
    uint32_t code = bench.read_reg(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET));
    bench.check(code == CELL_CODE_THREE, "eye " + std::to_string(eye) + " MESH_CELL reads " +
                                             std::to_string(code));
  }
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
}

}  // namespace

// ===========================================================================
// Dispatch
// ===========================================================================
bool run_directed_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                       int argc, char** argv) {
  (void)seed;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+latency=", 9) == 0) {
      scenario.memory.latency_min = uint32_t(std::atoi(argv[i] + 9));
      scenario.memory.latency_max = scenario.memory.latency_min;
    }
  }
  if (test == "latch_back_to_back" || test == "latch_cold_period") {
    BackToBack run(bench, scenario, test == "latch_cold_period");
    run.run();
    run.check();
    return true;
  }
  if (test == "short_last_slice") {
    test_short_last_slice(bench, scenario);
    return true;
  }
  if (test == "mesh_cell_three") {
    test_mesh_cell_three(bench, scenario);
    return true;
  }
  return false;
}

}  // namespace bat
