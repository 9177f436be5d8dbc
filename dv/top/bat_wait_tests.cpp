// =============================================================================
// bat_wait_tests.cpp: top-level runs of waiting line starts
// =============================================================================

#include "bat_wait_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

constexpr uint32_t LINE_CYCLES = 152;
constexpr uint64_t NOT_SEEN = ~0ull;

using LineList = std::vector<uint32_t>;

// ===========================================================================
// Panel
// ===========================================================================
// The display takes a beat in every cycle unless it holds tready low
Scenario wait_panel(Scenario sc, uint32_t width) {
  sc.timing.active_width = width;
  sc.timing.line_cycles = LINE_CYCLES;
  sc.timing.rate_num = 100;
  sc.timing.rate_den = 100;
  sc.timing.stall_percent = 0;
  sc.memory.latency_min = 100;
  sc.memory.latency_max = 100;
  sc.pose_mode = PoseMode::RENDER;
  return sc;
}

// One pose, due at every latch, so that a restarted frame keeps the render
// pose and every frame has the same image
void start_run(Bench& bench, const Scenario& sc, uint32_t frames) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  const bat_pose_t pose = bench.frame_config(0).buffer.render_pose;
  bench.stage_pose(pose, 0);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  bench.set_frame_poses(std::vector<std::vector<bat_pose_t>>(
      frames, std::vector<bat_pose_t>(slices_of(sc), pose)));
  bench.start_display();
  bench.set_watchdog((frames + 3) * bench.frame_cycles() + 20000);
}

uint64_t pulse(const Scenario& sc, uint64_t vsync, uint32_t active_line) {
  return vsync + uint64_t(sc.timing.first_active_line + active_line) * sc.timing.line_cycles;
}

void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) bench.step();
}

uint32_t lines_in(Bench& bench, int eye) {
  return bench.display().frame_in_progress(eye).lines_received;
}

LineList all_lines(const Scenario& sc) {
  LineList lines(sc.timing.active_height);
  for (uint32_t line = 0; line < lines.size(); ++line) lines[line] = line;
  return lines;
}

// Line numbers as ranges, for the log
std::string describe(const LineList& lines) {
  std::string text;
  for (size_t i = 0; i < lines.size();) {
    size_t j = i;
    while (j + 1 < lines.size() && lines[j + 1] == lines[j] + 1) ++j;
    text += (text.empty() ? "" : ",") + std::to_string(lines[i]);
    if (j > i) text += "-" + std::to_string(lines[j]);
    i = j + 1;
  }
  return text.empty() ? "none" : text;
}

// ===========================================================================
// Band models
// ===========================================================================
// The rendering time of a band is not specified, so three band models span
// the bench's memory latency and pipeline, and a case holds only when all
// three give its outcome. The slowest fill is 350 cycles, because at 152
// cycles a line a band has about 700 cycles from its claim to its first line.
class WaitModels {
 public:
  WaitModels(Bench& bench, const Scenario& sc) : bench_(bench) {
    const uint32_t extra[3][2] = {{0, 10}, {100, 100}, {250, 300}};
    for (const auto& point : extra) {
      BandModelConfig config;
      config.active_height = sc.timing.active_height;
      config.first_active_line = sc.timing.first_active_line;
      config.line_beats = sc.timing.active_width / BAT_PIX_PER_CLK;
      config.band_buffers = BAT_PIX_PER_CLK == 4 ? 3 : 2;
      config.slice_lines = sc.slice_lines;
      config.frame_lead = sc.frame_lead;
      config.latch_lead = sc.latch_lead;
      config.latch_lead0 = sc.latch_lead0;
      config.fill_cycles = sc.memory.latency_max + point[0];
      config.homography_cycles = point[1];
      models_.push_back(std::make_unique<BandModel>(config));
      bench_.add_band_model(models_.back().get());
    }
  }

  void detach() { bench_.clear_band_models(); }

  // Each model against the lines and counts that the rule gives
  void check_rule(int eye, uint32_t frame, const LineList& want) {
    for (size_t point = 0; point < models_.size(); ++point) {
      std::vector<SentLine> sent = models_[point]->frame_lines(eye, frame);
      LineList lines;
      bool black = false;
      for (const SentLine& line : sent) {
        lines.push_back(line.line);
        black = black || line.black;
      }
      bench_.check(lines == want && !black,
                   "band model " + std::to_string(point) + " sends " + eye_name(eye) + "frame " +
                       std::to_string(frame) + " lines " + describe(lines) +
                       (black ? " with black lines" : "") + ", the rule gives " + describe(want));
    }
  }

  void check_counts(uint32_t timing_errors, uint32_t restarts, const uint32_t (&lines_sent)[2]) {
    for (size_t point = 0; point < models_.size(); ++point) {
      const BandModel& model = *models_[point];
      std::string name = "band model " + std::to_string(point) + " ";
      bench_.check(model.timing_errors() == timing_errors,
                   name + "TIMING_ERRORS " + std::to_string(model.timing_errors()) +
                       ", the rule gives " + std::to_string(timing_errors));
      bench_.check(model.frame_restarts() == restarts,
                   name + "FRAME_RESTARTS " + std::to_string(model.frame_restarts()) +
                       ", the rule gives " + std::to_string(restarts));
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        const BandEyeCounts& counts = model.counts(eye);
        bench_.check(counts.lines_sent == lines_sent[eye] && counts.underflow_lines == 0 &&
                         counts.abandoned_bands == 0,
                     name + eye_name(eye) + "LINES_SENT " + std::to_string(counts.lines_sent) +
                         ", UNDERFLOW_LINES " + std::to_string(counts.underflow_lines) +
                         ", ABANDONED_BANDS " + std::to_string(counts.abandoned_bands) +
                         ", the rule gives " + std::to_string(lines_sent[eye]) + ", 0 and 0");
      }
    }
  }

 private:
  Bench& bench_;
  std::vector<std::unique_ptr<BandModel>> models_;
};

// Frames until the display has sent the given vsyncs, with the engine
// stopped at the last but one
void run_out(Bench& bench, WaitModels& models, uint32_t vsyncs) {
  bool stopped = false;
  while (bench.display().vsync_count() < vsyncs) {
    if (!stopped && bench.display().vsync_count() + 1 >= vsyncs) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  models.detach();
  bench.steps(64);
}

// ===========================================================================
// Checks
// ===========================================================================
// One received frame: the lines the rule gives, in order, each exact
void check_frame(Bench& bench, WaitModels& models, int eye, uint32_t frame, const Frame& seen,
                 const LineList& want) {
  models.check_rule(eye, frame, want);
  const std::string where = eye_name(eye) + "frame " + std::to_string(frame);
  bench.check(seen.lines_received == want.size(),
              where + " carried " + std::to_string(seen.lines_received) +
                  " lines, the rule gives " + std::to_string(want.size()) + " (" +
                  describe(want) + ")");
  const FrameResult image = bench.model_frame(frame);
  const EyeResult& pixels = image.eye[eye];
  uint32_t wrong = 0;
  for (uint32_t y = 0; y < std::min<size_t>(seen.lines_received, want.size()); ++y) {
    for (uint32_t x = 0; x < pixels.width; ++x) {
      if (seen.at(x, y) == pixels.at(x, want[y])) continue;
      if (++wrong <= 8) {
        std::printf("%s: line %u received as %u, pixel %u is 0x%08x for 0x%08x\n", where.c_str(),
                    want[y], y, x, seen.at(x, y), pixels.at(x, want[y]));
      }
      break;
    }
  }
  bench.check(wrong == 0, where + ": " + std::to_string(wrong) + " lines differ from the model");
}

void check_registers(Bench& bench, WaitModels& models, uint32_t timing_errors, uint32_t restarts,
                     const uint32_t (&lines_sent)[2]) {
  models.check_counts(timing_errors, restarts, lines_sent);
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, timing_errors, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, restarts, "FRAME_RESTARTS");
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), lines_sent[eye],
               eye_name(eye) + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
               eye_name(eye) + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               eye_name(eye) + "ABANDONED_BANDS");
  }
  const uint32_t quiet = BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1 | BAT_IRQ_BAND_ABANDON;
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & BAT_IRQ_TIMING_ERROR) != 0, "IRQ_STATUS.TIMING_ERROR not set");
  bench.check((status & quiet) == 0, "IRQ_STATUS has underflow or abandon bits " + hex(status));
  bench.check_protocol();
}

// ===========================================================================
// Third line start during a held line
// ===========================================================================
// Active line a = 4 + 8j is held with lefts[j] beats of eye 0 left to take,
// from before the start of line a+1 until 40 cycles after the start of line
// a+2. Line a+1 waits and the start of line a+2 is ignored, so frame 0 misses
// every line a+2 and frame 1 is whole.
void test_third_start(Bench& bench, Scenario sc, const std::vector<uint32_t>& lefts) {
  sc = wait_panel(sc, 32);
  const uint32_t line_beats = sc.timing.active_width / BAT_PIX_PER_CLK;
  const uint32_t frames = 2;
  WaitModels models(bench, sc);
  start_run(bench, sc, frames);
  const uint64_t vsync = bench.first_vsync_cycle();
  LineList frame0 = all_lines(sc);

  for (size_t j = 0; j < lefts.size(); ++j) {
    const uint32_t held = 4 + 8 * uint32_t(j);
    const uint32_t left = lefts[j];
    if (left == 0 || left >= line_beats || held + 3 >= sc.timing.active_height) {
      bench.fail("no hold with " + std::to_string(left) + " beats left of line " +
                 std::to_string(held));
    }

    // Hold with the given beats of eye 0 left, each ignored line one row fewer
    const uint32_t row = held - uint32_t(j);
    while (!(lines_in(bench, 0) == row && bench.display().beat_in_line(0) == line_beats - left)) {
      if (bench.cycle() >= pulse(sc, vsync, held + 1)) {
        bench.fail("line " + std::to_string(held) + " of eye 0 did not reach " +
                   std::to_string(left) + " beats left before the next line start");
      }
      bench.step();
    }
    bench.display().set_hold(true);
    const uint32_t taken1 = bench.display().beat_in_line(1);
    bench.check(lines_in(bench, 1) == row && taken1 != 0,
                "line " + std::to_string(held) + " of eye 1 was not in progress at the hold");
    std::printf("line %u held with %u and %u beats left, released at cycle %llu\n", held, left,
                line_beats - taken1,
                (unsigned long long)(pulse(sc, vsync, held + 2) + 40));

    run_to(bench, pulse(sc, vsync, held + 2) + 40);
    bench.display().set_hold(false);
    frame0.erase(std::find(frame0.begin(), frame0.end(), held + 2));
  }

  // Frame 0 as received, then frame 1 whole
  bench.display().expect_restart();
  run_to(bench, vsync + bench.frame_cycles() + 1);
  Frame cut[NUM_EYES] = {bench.display().frame_in_progress(0),
                         bench.display().frame_in_progress(1)};
  run_out(bench, models, frames + 1);

  const uint32_t events = uint32_t(lefts.size());
  uint32_t lines_sent[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    // A frame 0 that carried every line was taken whole by the display
    const std::vector<Frame>& whole = bench.display().frames(eye);
    bench.check(whole.size() == 1, eye_name(eye) + "received " + std::to_string(whole.size()) +
                                       " whole frames, expected 1");
    check_frame(bench, models, eye, 0, whole.size() == 2 ? whole[0] : cut[eye], frame0);
    if (!whole.empty()) check_frame(bench, models, eye, 1, whole.back(), all_lines(sc));
    lines_sent[eye] = frames * sc.timing.active_height - events;
  }
  check_registers(bench, models, 2 * events, 0, lines_sent);
}

// ===========================================================================
// Early vsync against a waiting line
// ===========================================================================
// Line 20 is held from 9 cycles after its pulse until 10 cycles after the
// pulse of line 21, which waits, and the display then takes a beat in every
// cycle, so the last beat of line 20 is taken in cycle L. Frame 0 measures L
// without a vsync. Each later pair of frames forces a vsync in cycle L + d
// and then runs one whole frame.
//
// The waiting line begins to be sent in cycle L + 1, once line 20 has been
// sent, and the frame start acts in the cycle after the pulse. The vsync
// therefore drops line 21 when d <= 0, also at d = 0, where both fall in
// cycle L + 1, and line 21 is sent whole when d >= 1.
void test_vsync_behind_wait(Bench& bench, Scenario sc, const std::vector<int>& offsets) {
  sc = wait_panel(sc, 64);
  const uint32_t line_beats = sc.timing.active_width / BAT_PIX_PER_CLK;
  const uint32_t held = 20;
  const uint32_t events = uint32_t(offsets.size());
  const uint32_t frames = 1 + 2 * events;
  WaitModels models(bench, sc);
  start_run(bench, sc, frames + 1);

  uint64_t vsync = bench.first_vsync_cycle();
  uint64_t measured = 0;
  uint32_t measured_left[NUM_EYES] = {};
  std::vector<Frame> cut[NUM_EYES];
  std::vector<LineList> want[NUM_EYES];
  uint32_t lines_sent[NUM_EYES] = {};

  for (int event = -1; event < int(events); ++event) {
    // Hold line 20 until line 21 waits
    run_to(bench, pulse(sc, vsync, held) + 9);
    bench.display().set_hold(true);
    run_to(bench, pulse(sc, vsync, held + 1) + 10);
    uint32_t left[NUM_EYES];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      left[eye] = line_beats - bench.display().beat_in_line(eye);
      bench.check(lines_in(bench, eye) == held && left[eye] < line_beats,
                  eye_name(eye) + "line " + std::to_string(held) +
                      " was not being sent at the start of the next line");
    }
    bench.display().set_hold(false);
    const uint64_t release = bench.cycle();

    // Cycle of the last beat of line 20 on each stream
    uint64_t ends[NUM_EYES] = {NOT_SEEN, NOT_SEEN};
    auto watched_step = [&]() {
      bench.step();
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        if (ends[eye] == NOT_SEEN && lines_in(bench, eye) > held) {
          ends[eye] = bench.display().last_beat_cycle(eye);
        }
      }
    };
    auto run_to_ends = [&]() {
      while (ends[0] == NOT_SEEN || ends[1] == NOT_SEEN) {
        if (bench.cycle() > release + 4 * line_beats) {
          bench.fail("line " + std::to_string(held) + " was not sent after the release");
        }
        watched_step();
      }
    };

    if (event < 0) {
      run_to_ends();
      measured = ends[0] - release;
      for (int eye = 0; eye < NUM_EYES; ++eye) measured_left[eye] = left[eye];
      std::printf("frame 0: %u and %u beats left at the release, last beats %llu and %llu "
                  "cycles after it\n",
                  left[0], left[1], (unsigned long long)(ends[0] - release),
                  (unsigned long long)(ends[1] - release));
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        want[eye].push_back(all_lines(sc));
        lines_sent[eye] += sc.timing.active_height;
      }
      vsync += bench.frame_cycles();
      continue;
    }

    // Vsync aimed at the measured last beat plus d
    const int d = offsets[event];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bench.check(left[eye] == measured_left[eye],
                  eye_name(eye) + std::to_string(left[eye]) + " beats left at the release, " +
                      std::to_string(measured_left[eye]) + " in frame 0, so the aim is off");
    }
    const uint64_t forced = uint64_t(int64_t(release + measured) + d);
    if (forced <= bench.cycle()) bench.fail("the vsync for d = " + std::to_string(d) + " is past");
    while (bench.cycle() < forced) watched_step();
    bench.display().expect_restart();
    bench.display().force_vsync();
    watched_step();
    run_to_ends();

    // Rule outcome from the offset seen on each stream
    const uint32_t frame = 2 * uint32_t(event) + 1;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const int64_t seen_d = int64_t(forced) - int64_t(ends[eye]);
      if (eye == 0) {
        bench.check(seen_d == d, "vsync aimed at d = " + std::to_string(d) + " came at d = " +
                                     std::to_string(seen_d));
      }
      LineList lines(held + (seen_d >= 1 ? 2 : 1));
      for (uint32_t line = 0; line < lines.size(); ++line) lines[line] = line;
      std::printf("frame %u %sd = %lld: vsync in cycle %llu, last beat of line %u in cycle %llu, "
                  "line %u %s\n",
                  frame, eye_name(eye).c_str(), (long long)seen_d, (unsigned long long)forced, held,
                  (unsigned long long)ends[eye], held + 1, seen_d >= 1 ? "sent" : "dropped");
      want[eye].push_back(lines);
      want[eye].push_back(all_lines(sc));
      lines_sent[eye] += uint32_t(lines.size()) + sc.timing.active_height;
    }

    // Frame as received before the first line of the next
    run_to(bench, forced + uint64_t(sc.timing.first_active_line) * sc.timing.line_cycles);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      cut[eye].push_back(bench.display().frame_in_progress(eye));
    }
    vsync = forced + bench.frame_cycles();
  }
  run_out(bench, models, frames + 1);

  // Frame 0, then per offset the cut frame and the whole frame after it
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const std::vector<Frame>& whole = bench.display().frames(eye);
    bench.check(whole.size() == 1 + events, eye_name(eye) + "received " +
                                                std::to_string(whole.size()) +
                                                " whole frames, expected " +
                                                std::to_string(1 + events));
    for (uint32_t frame = 0; frame < frames; ++frame) {
      bool restarted = frame % 2 == 1;
      size_t index = restarted ? frame / 2 : (frame + 1) / 2;
      const std::vector<Frame>& source = restarted ? cut[eye] : whole;
      if (index < source.size()) {
        check_frame(bench, models, eye, frame, source[index], want[eye][frame]);
      } else {
        bench.check(false, eye_name(eye) + "frame " + std::to_string(frame) + " not received");
      }
    }
  }
  check_registers(bench, models, 1 + 2 * events, events, lines_sent);
}

// Values of a plus argument, or the defaults when it is absent
std::vector<int> plus_values(int argc, char** argv, const char* name, std::vector<int> values) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) return {std::atoi(argv[i] + length)};
  }
  return values;
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_wait_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv) {
  (void)seed;
  if (test == "third_start") {
    const int beats = int(32 / BAT_PIX_PER_CLK);
    std::vector<int> lefts = plus_values(argc, argv, "+left=", {1, 2, 3, 4, beats / 2, beats - 1});
    std::sort(lefts.begin(), lefts.end());
    lefts.erase(std::unique(lefts.begin(), lefts.end()), lefts.end());
    test_third_start(bench, scenario, std::vector<uint32_t>(lefts.begin(), lefts.end()));
  } else if (test == "vsync_behind_wait") {
    test_vsync_behind_wait(bench, scenario,
                           plus_values(argc, argv, "+d=", {-4, -3, -2, -1, 0, 1, 2, 3}));
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
