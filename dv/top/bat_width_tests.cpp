// =============================================================================
// bat_width_tests.cpp: top-level runs of lines across a width change
// =============================================================================

#include "bat_width_tests.h"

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

// ===========================================================================
// Common steps
// ===========================================================================
constexpr uint32_t WIDTH_STEP = 16;
constexpr int64_t RELEASE_DELAY = 50;
constexpr uint64_t NEW_BUFFER_OFFSET = 0x4000000ull;
constexpr uint32_t NEW_BUFFER_ID = 0x5678;

void advance_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) {
    bench.service_poses();
    bench.step();
  }
}

// Steps until the condition holds, and fails after the given cycle
template <typename Condition>
void advance_until(Bench& bench, uint64_t limit, const std::string& what, Condition done) {
  while (!done()) {
    if (bench.cycle() > limit) bench.fail(what + " by cycle " + std::to_string(limit));
    bench.service_poses();
    bench.step();
  }
}

int64_t plus_value(int argc, char** argv, const char* name, int64_t fallback) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) {
      return std::strtoll(argv[i] + length, nullptr, 0);
    }
  }
  return fallback;
}

bool legal_width(uint32_t width) { return width != 0 && width % WIDTH_STEP == 0; }

uint32_t compare_frame(Bench& bench, const Frame& seen, const EyeResult& want,
                       const std::string& where) {
  bench.check(seen.width == want.width && seen.lines_received == want.height,
              where + " is " + std::to_string(seen.width) + " pixels by " +
                  std::to_string(seen.lines_received) + " lines, expected " +
                  std::to_string(want.width) + " by " + std::to_string(want.height));
  if (seen.width != want.width || seen.lines_received != want.height) return 1;
  uint32_t mismatches = 0;
  for (uint32_t y = 0; y < want.height; ++y) {
    for (uint32_t x = 0; x < want.width; ++x) {
      if (seen.at(x, y) == want.at(x, y)) continue;
      if (mismatches < 8) {
        std::printf("mismatch %s pixel (%u, %u): expected 0x%08x seen 0x%08x\n", where.c_str(),
                    x, y, want.at(x, y), seen.at(x, y));
      }
      ++mismatches;
    }
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " pixel mismatches in " + where);
  return mismatches;
}


const LineBeat* first_beat_of(Bench& bench, int eye, uint64_t frame, uint32_t line) {
  for (const LineBeat& beat : bench.display().first_beats(eye)) {
    if (beat.frame == frame && beat.line == line) return &beat;
  }
  return nullptr;
}

// ===========================================================================
// Old lines after a width change
// ===========================================================================
// Frame 0 runs at the old width. The new width is written 1,000 cycles into
// frame 0 and takes effect at the frame start of frame 1. Both streams stop
// taking beats once each has taken the first beat of line H - 2, so the
// start of line H - 1 arrives while line H - 2 is still sent and waits. The
// vsync after line H - 1 has started is not early, and by default the pull
// resumes 50 cycles after it. Lines H - 2 and H - 1 are then sent in frame 1
// with the old width, and line H - 1 is the first line that begins after the
// frame start. Other release offsets move the start of line H - 1 across the
// frame-start cycle. A negative one resumes the pull before the vsync, so
// line H - 1 begins in frame 0 and may still be sent at the frame start. The
// display checks every line against the width of its own frame and is
// switched to the new width only once frame 0 has arrived whole.
//
// With a legal old width frame 0 is compared with the reference model, and
// the counters are exact. An old width outside its stated range gives
// undefined pixels, so frame 0 is held to its framing only. Frame 1 is
// compared in both cases. With new_buffer a second buffer of other texels is
// submitted with the new width, so frame 1 also changes the buffer in use.
void test_old_width_line(Bench& bench, Scenario sc, uint32_t old_width, uint32_t new_width,
                         bool new_buffer, int64_t release_offset) {
  const bool old_defined = legal_width(old_width);
  if (!legal_width(new_width)) bench.fail("the new width must be legal");
  if (old_width % BAT_PIX_PER_CLK != 0) bench.fail("the old width is not a whole beat count");
  if (old_width == new_width) bench.fail("the widths must differ");

  // Mesh and focal length cover the wider frame
  const uint32_t wide = std::max(old_width, new_width);
  sc.timing.active_width = (wide + WIDTH_STEP - 1) / WIDTH_STEP * WIDTH_STEP;
  sc.timing.stall_percent = 0;
  sc.frames = 2;
  PanelTiming old_panel = sc.timing;
  old_panel.active_width = old_width;
  PanelTiming new_panel = sc.timing;
  new_panel.active_width = new_width;
  const PanelTiming& timing = sc.timing;
  const uint32_t height = timing.active_height;
  const uint32_t old_beats = old_width / BAT_PIX_PER_CLK;
  const uint32_t new_beats = new_width / BAT_PIX_PER_CLK;

  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  EyeBuffer next_buffer = bench.frame_config(0).buffer;
  for (uint64_t& base : next_buffer.base) base += NEW_BUFFER_OFFSET;
  bench.set_frame_adjust(
      [old_width, new_width, new_buffer, next_buffer](uint32_t frame, FrameConfig& config) {
        config.active_width = frame == 0 ? old_width : new_width;
        if (new_buffer && frame != 0) config.buffer = next_buffer;
      });

  // Old width for frame 0
  bench.write_reg(BAT_ACTIVE_WIDTH_OFFSET, old_width);
  bench.display().configure(old_panel);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  bench.check(bench.cycle() < vsync0, "the old width was written after the first vsync");
  auto pulse = [&](uint32_t active_line) {
    return vsync0 + uint64_t(timing.first_active_line + active_line) * timing.line_cycles;
  };

  // New width written within frame 0
  advance_to(bench, vsync0 + 1000);
  bench.write_reg(BAT_ACTIVE_WIDTH_OFFSET, new_width);
  expect_reg(bench, BAT_ACTIVE_WIDTH_OFFSET, new_width, "ACTIVE_WIDTH");
  if (new_buffer) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      write_buffer(bench.mem(), next_buffer.base[eye], next_buffer.pitch, next_buffer.format,
                   next_buffer.width, next_buffer.height, Pattern::RANDOM,
                   sc.eye[eye].seed + 1000);
    }
    submit_buffer(bench, next_buffer, NEW_BUFFER_ID);
  }

  // Line H - 2 held after its first beat
  advance_to(bench, pulse(height - 2));
  advance_until(bench, pulse(height - 2) + timing.line_cycles / 2,
                "line " + std::to_string(height - 2) + " did not start on both streams", [&]() {
                  return bench.display().beat_in_line(0) != 0 &&
                         bench.display().beat_in_line(1) != 0;
                });
  bench.display().set_hold(true);
  const uint64_t hold_cycle = bench.cycle();
  const uint64_t release_cycle = uint64_t(int64_t(vsync1) + release_offset);
  if (release_offset > 1) {
    advance_to(bench, vsync1 + 1);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const Frame& part = bench.display().frame_in_progress(eye);
      bench.check(part.lines_received == height - 2 && bench.display().beat_in_line(eye) != 0,
                  eye_name(eye) + "is not inside line " + std::to_string(height - 2) +
                      " at the vsync (" + std::to_string(part.lines_received) + " lines and " +
                      std::to_string(bench.display().beat_in_line(eye)) + " beats taken)");
    }
    bench.check(bench.display().vsync_count() == 2, "the vsync of frame 1 was not driven");
  }

  // Old lines after the frame start
  if (release_cycle <= pulse(height - 1)) bench.fail("the hold ends before line H - 1 starts");
  advance_to(bench, release_cycle);
  bench.display().set_hold(false);
  const uint64_t new_first_pulse =
      vsync1 + uint64_t(timing.first_active_line) * timing.line_cycles;
  advance_until(bench, new_first_pulse, "frame 0 did not arrive whole", [&]() {
    return bench.display().frames(0).size() == 1 && bench.display().frames(1).size() == 1;
  });
  bench.display().configure(new_panel);
  const uint64_t switch_cycle = bench.cycle();
  std::printf("widths %u to %u: hold from cycle %llu, vsync %llu, release %llu, frame 0 whole at "
              "%llu\n",
              old_width, new_width, (unsigned long long)hold_cycle, (unsigned long long)vsync1,
              (unsigned long long)release_cycle, (unsigned long long)switch_cycle);

  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().beats(eye) == uint64_t(height) * old_beats,
                eye_name(eye) + "took " + std::to_string(bench.display().beats(eye)) +
                    " beats in frame 0, expected " + std::to_string(uint64_t(height) * old_beats));
    const LineBeat* last = first_beat_of(bench, eye, 0, height - 1);
    bench.check(last != nullptr && last->cycle >= release_cycle &&
                    (release_offset <= 1 || last->cycle > vsync1 + 1),
                eye_name(eye) + "line " + std::to_string(height - 1) +
                    " was not sent after the release");
    if (last != nullptr) {
      std::printf("%sline %u first beat at vsync + %lld\n", eye_name(eye).c_str(), height - 1,
                  (long long)(last->cycle - vsync1));
    }
  }
  uint32_t underflow_old[NUM_EYES], abandoned_old[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    underflow_old[eye] =
        bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    abandoned_old[eye] =
        bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET));
    std::printf("%sframe 0: UNDERFLOW_LINES %u, ABANDONED_BANDS %u\n", eye_name(eye).c_str(),
                underflow_old[eye], abandoned_old[eye]);
  }
  bench.check(bench.cycle() < new_first_pulse, "the counters of frame 0 were read too late");

  // Frame 1 at the new width, the engine stopped at its frame start
  bench.run_to_vsyncs(3);

  // Frames against the reference model
  const FrameResult model_new = bench.model_frame(1);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const std::vector<Frame>& frames = bench.display().frames(eye);
    bench.check(frames.size() == 2, eye_name(eye) + "received " + std::to_string(frames.size()) +
                                        " whole frames, expected 2");
    if (frames.size() < 2) continue;
    if (old_defined) {
      compare_frame(bench, frames[0], bench.model_frame(0).eye[eye],
                    "frame 0 " + eye_name(eye) + "at width " + std::to_string(old_width));
    }
    compare_frame(bench, frames[1], model_new.eye[eye],
                  "frame 1 " + eye_name(eye) + "at width " + std::to_string(new_width));
    bench.check(bench.display().beats(eye) == uint64_t(height) * (old_beats + new_beats),
                eye_name(eye) + "took " + std::to_string(bench.display().beats(eye)) +
                    " beats in frames 0 and 1");
  }
  bench.check_protocol();

  // Either buffer would show in the last old line and in frame 1
  if (new_buffer && old_defined) {
    FrameConfig old_lines = bench.frame_config(0);
    old_lines.buffer = next_buffer;
    FrameConfig new_lines = bench.frame_config(1);
    new_lines.buffer = bench.frame_config(0).buffer;
    const FrameResult old_swapped = bench.model().render(old_lines);
    const FrameResult new_swapped = bench.model().render(new_lines);
    const FrameResult model_old = bench.model_frame(0);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bool line_differs = false;
      for (uint32_t x = 0; x < old_width; ++x) {
        line_differs = line_differs || old_swapped.eye[eye].at(x, height - 1) !=
                                           model_old.eye[eye].at(x, height - 1);
      }
      bench.check(line_differs, eye_name(eye) + "line " + std::to_string(height - 1) +
                                    " is the same from either buffer in the model");
      bench.check(new_swapped.eye[eye].pixels != model_new.eye[eye].pixels,
                  eye_name(eye) + "frame 1 is the same from either buffer in the model");
    }
  }

  // One pending line start, no restart, no underflow
  expect_reg(bench, BAT_FRAMES_OFFSET, 3, "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, 2 * slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const uint32_t underflow_want = old_defined ? 0 : underflow_old[eye];
    const uint32_t abandoned_want = old_defined ? 0 : abandoned_old[eye];
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), 2 * height,
               eye_name(eye) + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow_want,
               eye_name(eye) + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), abandoned_want,
               eye_name(eye) + "ABANDONED_BANDS");
  }
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_width_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                    int argc, char** argv) {
  (void)seed;
  if (test == "old_width_line") {
    test_old_width_line(bench, scenario, uint32_t(plus_value(argc, argv, "+old_width=", 32)),
                        uint32_t(plus_value(argc, argv, "+new_width=", 64)),
                        plus_value(argc, argv, "+new_buffer=", 0) != 0,
                        plus_value(argc, argv, "+release=", RELEASE_DELAY));
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
