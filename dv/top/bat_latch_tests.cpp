// =============================================================================
// bat_latch_tests.cpp: top-level runs of the latch measurement
// =============================================================================

#include "bat_latch_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

constexpr uint32_t LINE_CYCLES    = 152;
constexpr uint32_t FIRST_ACTIVE   = 5;
constexpr uint32_t ACTIVE_LINES   = 8;
constexpr uint32_t FRAME_LINES    = 14;
constexpr uint32_t ACTIVE_WIDTH   = 32;
constexpr uint32_t FRAMES         = 3;
constexpr uint32_t HELD_FRAME     = 1;
constexpr uint32_t HELD_LINE      = 6;
constexpr uint64_t HOLD_AFTER     = 9;
constexpr uint64_t READ_AFTER     = 8;
constexpr uint64_t STATUS_BEFORE  = 16;
constexpr uint64_t NOT_SEEN       = 0;

// ===========================================================================
// Panel
// ===========================================================================
// One slice a frame and one blanking line after the active lines. The display
// takes a beat in every cycle unless it holds tready low. LATCH_LEAD0 puts
// slice 0 due before the vsync, so it latches in cycle 9 of every frame.
Scenario old_line_panel(Scenario sc) {
  sc.timing.active_width = ACTIVE_WIDTH;
  sc.timing.active_height = ACTIVE_LINES;
  sc.timing.first_active_line = FIRST_ACTIVE;
  sc.timing.frame_lines = FRAME_LINES;
  sc.timing.line_cycles = LINE_CYCLES;
  sc.timing.rate_num = 100;
  sc.timing.rate_den = 100;
  sc.timing.stall_percent = 0;
  sc.slice_lines = ACTIVE_LINES;
  sc.frame_lead = 0;
  sc.latch_lead0 = (FIRST_ACTIVE + 2) * LINE_CYCLES;
  sc.memory.latency_min = 100;
  sc.memory.latency_max = 100;
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = FRAMES;
  return sc;
}

void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) bench.step();
}

// Cycle of the first beat of an active line, NOT_SEEN until it is taken
uint64_t first_beat(Bench& bench, int eye, uint32_t frame, uint32_t line) {
  for (const LineBeat& beat : bench.display().first_beats(eye)) {
    if (beat.frame == frame && beat.line == line) return beat.cycle;
  }
  return NOT_SEEN;
}

void expect_count(Bench& bench, uint32_t addr, uint64_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  std::printf("  %-26s %8u  expected %llu\n", name.c_str(), got, (unsigned long long)want);
  bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                               std::to_string(want));
}

// ===========================================================================
// Old line sent after slice 0 has latched
// ===========================================================================
// Line 6 of frame 1 is held from 9 cycles after its pulse, so line 7 waits.
// The counters are cleared one line before the vsync of frame 2, which is not
// early, and the hold ends the given cycles after that vsync, so the old line
// 7 is sent after slice 0 of frame 2 has latched. That line is not later than
// line 0 of frame 2, so slice 0 must still be measured and LATCH_LAST and
// LATCH_MAX must both read its cycles. Frames 0 and 1 measure slice 0 without
// an old line.
void test_old_line(Bench& bench, Scenario sc, uint64_t release) {
  sc = old_line_panel(sc);
  if (release <= FIRST_LATCH_CYCLE || release >= LINE_CYCLES) {
    bench.fail("release " + std::to_string(release) + " is not between the latch and the "
               "first blanking line of the frame");
  }

  // One pose, due at every latch
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  const bat_pose_t pose = bench.frame_config(0).buffer.render_pose;
  bench.stage_pose(pose, 0);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  bench.set_frame_poses(std::vector<std::vector<bat_pose_t>>(
      FRAMES, std::vector<bat_pose_t>(slices_of(sc), pose)));
  bench.start_display();
  bench.set_watchdog((FRAMES + 3) * bench.frame_cycles() + 20000);
  if (bench.display().cycle() != bench.cycle()) bench.fail("display and bench count cycles apart");

  auto vsync = [&](uint32_t frame) { return vsync_cycle(bench, frame); };
  auto pulse = [&](uint32_t frame, uint32_t line) {
    return vsync(frame) + uint64_t(FIRST_ACTIVE + line) * LINE_CYCLES;
  };
  auto latch = [&](uint32_t frame) {
    return vsync(frame) + latch_delay(FIRST_ACTIVE, 0, sc.slice_lines, LINE_CYCLES, sc.latch_lead0);
  };
  if (latch(0) != vsync(0) + FIRST_LATCH_CYCLE) bench.fail("slice 0 is not due in cycle 9");

  // LATCH_LAST after the first left-eye beat of line 0, section 8.4
  auto measure = [&](uint32_t frame) -> uint32_t {
    uint64_t beat = NOT_SEEN;
    while ((beat = first_beat(bench, 0, frame, 0)) == NOT_SEEN) {
      if (bench.cycle() > pulse(frame, 1)) {
        bench.fail("line 0 of frame " + std::to_string(frame) + " not taken on eye 0");
      }
      bench.step();
    }
    run_to(bench, beat + READ_AFTER);
    const uint32_t got = bench.read_reg(BAT_LATCH_LAST_OFFSET);
    const uint32_t want = uint32_t(beat - latch(frame) + 1);
    std::printf("frame %u: vsync %llu, latch +%llu, first beat of line 0 +%llu, LATCH_LAST %u, "
                "expected %u\n",
                frame, (unsigned long long)vsync(frame),
                (unsigned long long)(latch(frame) - vsync(frame)),
                (unsigned long long)(beat - vsync(frame)), got, want);
    bench.check(got == want, "frame " + std::to_string(frame) + ": LATCH_LAST " +
                                 std::to_string(got) + ", expected " + std::to_string(want));
    return want;
  };

  // Frames 0 and 1 without an old line
  const uint32_t first = measure(0);
  const uint32_t held = measure(HELD_FRAME);

  // Hold line 6 until after the next vsync
  run_to(bench, pulse(HELD_FRAME, HELD_LINE) + HOLD_AFTER);
  bench.display().set_hold(true);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const uint32_t lines = bench.display().frame_in_progress(eye).lines_received;
    const uint32_t beats = bench.display().beat_in_line(eye);
    std::printf("%sline %u held with %u of %u beats taken\n", eye_name(eye).c_str(), HELD_LINE,
                beats, ACTIVE_WIDTH / BAT_PIX_PER_CLK);
    bench.check(lines == HELD_LINE && beats != 0,
                eye_name(eye) + "line " + std::to_string(HELD_LINE) + " not in progress at the "
                "hold (" + std::to_string(lines) + " lines and " + std::to_string(beats) +
                " beats taken)");
  }

  // Counters of frames 0 and 1, then the clear
  const uint32_t next = HELD_FRAME + 1;
  run_to(bench, vsync(next) - LINE_CYCLES - STATUS_BEFORE);
  std::printf("before COUNTER_CLEAR:\n");
  expect_count(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect_count(bench, BAT_LATCH_LAST_OFFSET, held, "LATCH_LAST");
  expect_count(bench, BAT_LATCH_MAX_OFFSET, std::max(first, held), "LATCH_MAX");
  run_to(bench, vsync(next) - LINE_CYCLES);
  bench.write_reg(BAT_COUNTER_CLEAR_OFFSET, 1);

  // Release after the latch of frame 2
  run_to(bench, vsync(next) + release);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frame_in_progress(eye).lines_received == HELD_LINE,
                eye_name(eye) + "line " + std::to_string(HELD_LINE) + " ended before the release");
  }
  bench.display().set_hold(false);
  std::printf("tready released at vsync + %llu\n", (unsigned long long)release);

  // Slice 0 of frame 2, measured across the old line
  const uint32_t after = measure(next);
  expect_count(bench, BAT_LATCH_MAX_OFFSET, after, "LATCH_MAX after the clear");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const uint64_t old_beat = first_beat(bench, eye, HELD_FRAME, HELD_LINE + 1);
    std::printf("%sold line %u first beat at vsync + %lld\n", eye_name(eye).c_str(), HELD_LINE + 1,
                (long long)old_beat - (long long)vsync(next));
    bench.check(old_beat != NOT_SEEN && old_beat > latch(next),
                eye_name(eye) + "old line " + std::to_string(HELD_LINE + 1) +
                    " not sent after the latch of frame " + std::to_string(next));
  }

  // Frame 3 starts disabled
  bench.stop_engine();
  while (bench.display().vsync_count() < FRAMES + 1) bench.step();
  bench.steps(64);

  // Frames whole and exact, and the counters since the clear
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const size_t whole = bench.display().frames(eye).size();
    bench.check(whole == FRAMES, eye_name(eye) + "received " + std::to_string(whole) +
                                     " whole frames, expected " + std::to_string(FRAMES));
  }
  bench.compare_frames(0, FRAMES, false);
  std::printf("after frame %u:\n", next);
  expect_count(bench, BAT_LATCH_LAST_OFFSET, after, "LATCH_LAST");
  expect_count(bench, BAT_LATCH_MAX_OFFSET, after, "LATCH_MAX");
  expect_count(bench, BAT_LATCHES_OFFSET, 1, "LATCHES");
  expect_count(bench, BAT_FRAMES_OFFSET, FRAMES + 1 - next, "FRAMES");
  expect_count(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_count(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
                 ACTIVE_LINES - HELD_LINE + ACTIVE_LINES, eye_name(eye) + "LINES_SENT");
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
                 eye_name(eye) + "UNDERFLOW_LINES");
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
                 eye_name(eye) + "ABANDONED_BANDS");
  }
  bench.check_protocol();
}

// Value of a plus argument, or the default when it is absent
uint64_t plus_value(int argc, char** argv, const char* name, uint64_t value) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) {
      return std::strtoull(argv[i] + length, nullptr, 0);
    }
  }
  return value;
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_latch_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                    int argc, char** argv) {
  (void)seed;
  if (test == "latch_old_line") {
    test_old_line(bench, scenario, plus_value(argc, argv, "+release=", 30));
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
