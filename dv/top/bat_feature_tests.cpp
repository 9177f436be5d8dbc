// =============================================================================
// bat_feature_tests.cpp: top-level runs of single features
// =============================================================================

#include "bat_feature_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

// ===========================================================================
// Common steps
// ===========================================================================
// Pose pushes stop 64 cycles ahead of the target, so that an access can be
// placed in an exact cycle
constexpr uint64_t QUIET_CYCLES = 64;

void advance_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) {
    if (bench.cycle() + QUIET_CYCLES < cycle) bench.service_poses();
    bench.step();
  }
  if (bench.cycle() != cycle) {
    bench.fail("bench ran past cycle " + std::to_string(cycle) + " to " +
               std::to_string(bench.cycle()));
  }
}

void write_in_cycle(Bench& bench, uint64_t access_cycle, uint32_t addr, uint32_t value) {
  advance_to(bench, access_cycle - 1);
  bench.write_reg(addr, value);
}

void start(Bench& bench, const Scenario& sc, bool submit = true, uint32_t mesh_eyes = 3) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program(submit, mesh_eyes);
  bench.start_display();
  bench.set_watchdog((sc.frames + 4) * bench.frame_cycles() + 20000);
}

uint32_t compare_frame(Bench& bench, const Frame& seen, const EyeResult& want,
                       const std::string& where) {
  uint32_t mismatches = 0;
  bench.check(seen.lines_received == want.height,
              where + " carried " + std::to_string(seen.lines_received) + " lines, expected " +
                  std::to_string(want.height));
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

void expect_eye_counters(Bench& bench, uint32_t lines_sent, uint32_t underflow_lines) {
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow_lines,
               eye_name(eye) + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               eye_name(eye) + "ABANDONED_BANDS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), lines_sent,
               eye_name(eye) + "LINES_SENT");
  }
}

// ===========================================================================
// Smallest active height
// ===========================================================================
// ACTIVE_HEIGHT 4 gives one band and one slice shorter than SLICE_LINES, so
// every frame has one latch and one band per eye.
void test_min_height(Bench& bench, Scenario sc) {
  sc.timing.active_height = 4;
  sc.timing.frame_lines = sc.timing.first_active_line + sc.timing.active_height + 8;
  sc.frames = 3;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.check(slices_of(sc) == 1, "the panel has more than one slice");

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames, "LATCHES, one per frame");
  expect_eye_counters(bench, sc.frames * 4, 0);

  // The poses differ between frames, so a latch on the wrong pose shows
  bench.check(bench.model_frame(0).eye[0].pixels != bench.model_frame(1).eye[0].pixels,
              "frames 0 and 1 do not differ in the model");
}

// ===========================================================================
// Active height below four lines
// ===========================================================================
// Frame 0 runs with an ACTIVE_HEIGHT of 1, 2 or 3, outside the stated range.
// Its pixels are undefined, but every active line must still be sent with
// full framing, and the following frames at the panel height must be exact.
void test_short_height(Bench& bench, Scenario sc, uint32_t height) {
  const PanelTiming panel = sc.timing;
  const uint32_t line_beats = panel.active_width / BAT_PIX_PER_CLK;
  sc.frames = 3;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.write_reg(BAT_ACTIVE_HEIGHT_OFFSET, height);
  PanelTiming short_panel = panel;
  short_panel.active_height = height;
  bench.display().configure(short_panel);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  bench.check(bench.cycle() < vsync0, "ACTIVE_HEIGHT written after the first vsync");
  write_in_cycle(bench, vsync0 + 200, BAT_ACTIVE_HEIGHT_OFFSET, panel.active_height);

  // Frame 0: exactly the short frame on both streams
  advance_to(bench, vsync_cycle(bench, 1) - 100);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 1,
                eye_name(eye) + "received " + std::to_string(bench.display().frames(eye).size()) +
                    " frames of " + std::to_string(height) + " lines in frame 0, expected 1");
    bench.check(bench.display().beats(eye) == uint64_t(height) * line_beats,
                eye_name(eye) + "sent " + std::to_string(bench.display().beats(eye)) +
                    " beats in frame 0, expected " + std::to_string(height * line_beats));
  }
  expect_reg(bench, BAT_LATCHES_OFFSET, 1, "LATCHES in frame 0");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS in frame 0");
  uint32_t underflow[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), height,
               eye_name(eye) + "LINES_SENT in frame 0");
    underflow[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    std::printf("%sframe 0 of %u lines: UNDERFLOW_LINES %u\n", eye_name(eye).c_str(), height,
                underflow[eye]);
  }
  bench.display().configure(panel);

  // Frames 1 and 2 at the panel height
  bench.run_to_vsyncs(4);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 3,
                eye_name(eye) + "received " + std::to_string(bench.display().frames(eye).size()) +
                    " frames, expected 3");
  }
  for (uint32_t frame = 1; frame < 3; ++frame) {
    FrameResult model = bench.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (bench.display().frames(eye).size() <= frame) continue;
      compare_frame(bench, bench.display().frames(eye)[frame], model.eye[eye],
                    "frame " + std::to_string(frame) + " eye " + std::to_string(eye));
    }
  }
  bench.check_protocol();
  expect_reg(bench, BAT_FRAMES_OFFSET, 4, "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, 1 + 2 * slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               height + 2 * panel.active_height, eye_name(eye) + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow[eye],
               eye_name(eye) + "UNDERFLOW_LINES after frame 0");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               eye_name(eye) + "ABANDONED_BANDS");
  }
}

// ===========================================================================
// Frame-shadowed enable
// ===========================================================================
// CTRL.ENABLE is cleared before the first vsync and set in the middle of
// frame 0, so frame 0 runs disabled. Its frame start still takes the
// submission and the mesh swaps. Frames 1 and 2 run enabled, and a disable
// written in the middle of frame 2 lets that frame finish.
struct StatusView {
  uint32_t active, buffer_valid, pending, swap_pending[NUM_EYES], mesh_valid[NUM_EYES];
};

StatusView read_status(Bench& bench) {
  uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
  StatusView view;
  view.active = field(status, BAT_STATUS_ACTIVE_MASK, BAT_STATUS_ACTIVE_SHIFT);
  view.buffer_valid = field(status, BAT_STATUS_BUFFER_VALID_MASK, BAT_STATUS_BUFFER_VALID_SHIFT);
  view.pending = field(status, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT);
  view.swap_pending[0] =
      field(status, BAT_STATUS_MESH_SWAP_PENDING0_MASK, BAT_STATUS_MESH_SWAP_PENDING0_SHIFT);
  view.swap_pending[1] =
      field(status, BAT_STATUS_MESH_SWAP_PENDING1_MASK, BAT_STATUS_MESH_SWAP_PENDING1_SHIFT);
  view.mesh_valid[0] = field(status, BAT_STATUS_MESH_VALID0_MASK, BAT_STATUS_MESH_VALID0_SHIFT);
  view.mesh_valid[1] = field(status, BAT_STATUS_MESH_VALID1_MASK, BAT_STATUS_MESH_VALID1_SHIFT);
  return view;
}

void expect_status(Bench& bench, const StatusView& want, const std::string& when) {
  StatusView got = read_status(bench);
  auto compare = [&](uint32_t seen, uint32_t expected, const char* name) {
    bench.check(seen == expected, std::string("STATUS ") + name + " is " + std::to_string(seen) +
                                      " " + when + ", expected " + std::to_string(expected));
  };
  compare(got.active, want.active, "ACTIVE");
  compare(got.buffer_valid, want.buffer_valid, "BUFFER_VALID");
  compare(got.pending, want.pending, "pending submissions");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    compare(got.swap_pending[eye], want.swap_pending[eye],
            eye == 0 ? "mesh swap pending 0" : "mesh swap pending 1");
    compare(got.mesh_valid[eye], want.mesh_valid[eye],
            eye == 0 ? "mesh valid 0" : "mesh valid 1");
  }
}

void test_enable(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const uint32_t sub_id = 0x1234;
  sc.frames = 2;
  start(bench, sc);
  bench.write_reg(BAT_CTRL_OFFSET, 0);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  bench.check(bench.cycle() + 100 < vsync0, "CTRL cleared too close to the first vsync");

  // Before the first frame start
  expect_status(bench, StatusView{0, 0, 1, {1, 1}, {0, 0}}, "before the first frame start");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, 0, "CURRENT_ID before the first frame start");

  // Frame 0 runs disabled, and its frame start takes the buffer and meshes
  advance_to(bench, vsync0 + 100);
  expect_status(bench, StatusView{0, 1, 0, {0, 0}, {1, 1}}, "after a disabled frame start");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | sub_id,
             "CURRENT_ID after a disabled frame start");
  expect_reg(bench, BAT_FRAMES_OFFSET, 1, "FRAMES after a disabled frame start");
  write_in_cycle(bench, vsync0 + 200, BAT_CTRL_OFFSET, BAT_CTRL_ENABLE_MASK);
  expect_reg(bench, BAT_CTRL_OFFSET, BAT_CTRL_ENABLE_MASK, "CTRL after the enable write");
  expect_status(bench, StatusView{0, 1, 0, {0, 0}, {1, 1}}, "after the enable write");

  // Poses from frame 1 on, which the model numbers from 0
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  bench.schedule_poses(sc.frames, vsync1);
  advance_to(bench, vsync1 - 10);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().beats(eye) == 0,
                eye_name(eye) + "sent " + std::to_string(bench.display().beats(eye)) +
                    " beats in the disabled frame");
  }
  bench.check(bench.mem().bursts() == 0, std::to_string(bench.mem().bursts()) +
                                             " reads issued in the disabled frame");
  expect_reg(bench, BAT_LATCHES_OFFSET, 0, "LATCHES in the disabled frame");

  advance_to(bench, vsync1 + 100);
  expect_status(bench, StatusView{1, 1, 0, {0, 0}, {1, 1}}, "after the enabling frame start");

  // Disable in the middle of frame 2, before its first active line
  const uint64_t vsync2 = vsync_cycle(bench, 2);
  write_in_cycle(bench, vsync2 + 200, BAT_CTRL_OFFSET, 0);
  expect_status(bench, StatusView{1, 1, 0, {0, 0}, {1, 1}}, "after the disable write");
  const uint64_t vsync3 = vsync_cycle(bench, 3);
  advance_to(bench, vsync3 - 10);
  expect_status(bench, StatusView{1, 1, 0, {0, 0}, {1, 1}}, "at the end of frame 2");
  advance_to(bench, vsync3 + 1);
  const uint64_t bursts_at_stop = bench.mem().bursts();
  const uint64_t beats_at_stop[NUM_EYES] = {bench.display().beats(0), bench.display().beats(1)};
  advance_to(bench, vsync3 + 100);
  expect_status(bench, StatusView{0, 1, 0, {0, 0}, {1, 1}}, "after the disabling frame start");

  // Frame 3 runs disabled to its end
  advance_to(bench, vsync_cycle(bench, 4) + 64);
  bench.check(bench.mem().bursts() == bursts_at_stop,
              std::to_string(bench.mem().bursts() - bursts_at_stop) +
                  " reads issued after the disabling frame start");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().beats(eye) == beats_at_stop[eye],
                eye_name(eye) + "sent beats after the disabling frame start");
    bench.check(bench.display().frames(eye).size() == 2,
                eye_name(eye) + "received " + std::to_string(bench.display().frames(eye).size()) +
                    " frames, expected 2");
  }
  bench.compare_frames(0, 2, false);
  bench.check_protocol();
  expect_reg(bench, BAT_FRAMES_OFFSET, 5, "FRAMES, disabled frames included");
  expect_reg(bench, BAT_LATCHES_OFFSET, 2 * slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_eye_counters(bench, 2 * timing.active_height, 0);
}

// ===========================================================================
// Pose selection order and 64-bit timestamps
// ===========================================================================
// Four poses are queued before the first frame: A due, B not due, C due and D
// not due. Slice 0 must take C, the newest due entry, and remove A, B and C,
// leaving D. B and D carry timestamp 2^32, so a comparison of the low words
// alone would find them due and take D. The later slices find nothing due
// and keep C.
void test_pose_order(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.pose_mode = PoseMode::POSE_SET;
  sc.frames = 1;
  start(bench, sc);
  const uint32_t slices = slices_of(sc);
  const std::vector<bat_pose_t>& set = bench.pose_set();
  struct Queued {
    bat_pose_t pose;
    uint64_t timestamp;
  };
  const uint64_t later = uint64_t(1) << 32;
  const std::vector<Queued> queued = {
      {set[5], 0}, {set[9], later}, {set[13], 7}, {set[17], later}};
  for (const Queued& entry : queued) {
    bench.stage_pose(entry.pose, entry.timestamp);
    bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  }
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  bench.check(bench.cycle() + 20 < vsync0, "poses pushed too close to the first vsync");
  auto entries = [&]() {
    return field(bench.read_reg(BAT_STATUS_OFFSET), BAT_STATUS_POSE_ENTRIES_MASK,
                 BAT_STATUS_POSE_ENTRIES_SHIFT);
  };
  bench.check(entries() == queued.size(), "four poses are not queued");

  // Selection by the rule of the specification at the first latch
  const uint64_t latch0 = vsync0 + latch_delay(timing.first_active_line, 0, sc.slice_lines,
                                               timing.line_cycles, sc.latch_lead0);
  const uint64_t latch_time = latch0 - (bench.cycle() - bench.time_base());
  int selected = -1;
  for (size_t i = 0; i < queued.size(); ++i) {
    if (queued[i].timestamp <= latch_time) selected = int(i);
  }
  if (selected < 0) bench.fail("no queued pose is due at the first latch");
  const uint32_t left = uint32_t(queued.size()) - uint32_t(selected) - 1;
  bench.check(selected == 2 && left == 1, "the script does not select pose C");
  std::printf("slice 0 latch at time base %llu selects pose %c, %u left\n",
              (unsigned long long)latch_time, char('A' + selected), left);

  advance_to(bench, latch0 + 50);
  expect_reg(bench, BAT_LATCHES_OFFSET, 1, "LATCHES after slice 0");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES after slice 0");
  const uint32_t after = entries();
  bench.check(after == left, "STATUS shows " + std::to_string(after) +
                                 " poses after the first latch, expected " +
                                 std::to_string(left));

  bench.set_frame_poses({std::vector<bat_pose_t>(slices, queued[size_t(selected)].pose)});
  bench.run_to_vsyncs(2);
  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 1, eye_name(eye) + "frame 0 not received");
    if (bench.display().frames(eye).empty()) continue;
    compare_frame(bench, bench.display().frames(eye)[0], model.eye[eye],
                  "frame 0 eye " + std::to_string(eye));
  }

  // Pose A (oldest due) and pose D (low word only) give other pixels
  for (int wrong : {0, 3}) {
    FrameConfig config = bench.frame_config(0);
    config.slice_pose.assign(slices, queued[size_t(wrong)].pose);
    bench.check(bench.model().render(config).eye[0].pixels != model.eye[0].pixels,
                std::string("pose ") + char('A' + wrong) + " gives the same frame as pose C");
  }
  bench.check_protocol();
  expect_reg(bench, BAT_LATCHES_OFFSET, slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, slices - 1, "STALE_LATCHES");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  bench.check(entries() == left, "pose D left the queue");
  uint32_t irq_status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((irq_status & BAT_IRQ_STALE_LATCH) != 0, "STALE_LATCH not set");
  bench.check((irq_status & BAT_IRQ_POSE_DROP) == 0, "POSE_DROP set");
  expect_eye_counters(bench, timing.active_height, 0);
}

// ===========================================================================
// Mesh rows read once per frame
// ===========================================================================
// Every 64-byte line of every mesh row that the active area needs must be
// read exactly once in each enabled frame, after that frame's start, and no
// other mesh byte and no texel byte after the disabling frame start.
std::vector<uint64_t> mesh_lines(const EyeConfig& eye, const PanelTiming& timing) {
  const uint32_t cell = 1u << eye.mesh_cell_log2;
  const uint32_t columns = (timing.active_width + cell - 1) / cell + 1;
  const uint32_t rows = (timing.active_height + cell - 1) / cell + 1;
  const uint32_t row_lines = (columns * 16 + 63) / 64;
  std::vector<uint64_t> lines;
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t line = 0; line < row_lines; ++line) {
      lines.push_back(eye.mesh_base + uint64_t(row) * eye.mesh_stride + 64u * line);
    }
  }
  return lines;
}

void test_mesh_reads(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.eye[1].mesh = "barrel64_ca";
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.mem().set_beat_log(true);
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();

  const std::vector<AxiMem::BeatRecord>& log = bench.mem().beat_log();
  const uint64_t disabled_start = vsync_cycle(bench, sc.frames) + 1;
  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    const uint64_t from = vsync_cycle(bench, frame) + 1;
    const uint64_t to = vsync_cycle(bench, frame + 1) + 1;
    std::map<uint64_t, uint32_t> reads;
    for (const AxiMem::BeatRecord& beat : log) {
      if (beat.cycle < from || beat.cycle >= to || beat.addr >> 36 != 3) continue;
      ++reads[beat.addr];
    }
    uint32_t expected_lines = 0;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const EyeConfig config = bench.frame_config(frame).eye[eye];
      uint32_t wrong = 0;
      for (uint64_t line : mesh_lines(config, timing)) {
        ++expected_lines;
        auto found = reads.find(line);
        uint32_t count = found == reads.end() ? 0 : found->second;
        if (found != reads.end()) reads.erase(found);
        if (count == 1) continue;
        if (wrong++ < 4) {
          bench.check(false, "frame " + std::to_string(frame) + " " + eye_name(eye) +
                                 "mesh line " + hex(line) + " read " + std::to_string(count) +
                                 " times");
        }
      }
      bench.check(wrong == 0, "frame " + std::to_string(frame) + " " + eye_name(eye) + "has " +
                                  std::to_string(wrong) + " mesh lines not read exactly once");
    }
    bench.check(reads.empty(), "frame " + std::to_string(frame) + " read " +
                                   std::to_string(reads.size()) + " mesh lines outside the rows");
    std::printf("frame %u: %u mesh lines read once each\n", frame, expected_lines);
  }

  // Frame 0's mesh reads come after its frame start, and nothing after the disable
  uint32_t early = 0, late = 0;
  for (const AxiMem::BeatRecord& beat : log) {
    if (beat.cycle < vsync_cycle(bench, 0) + 1) ++early;
    if (beat.cycle >= disabled_start) ++late;
  }
  bench.check(early == 0, std::to_string(early) + " beats before the first frame start");
  bench.check(late == 0, std::to_string(late) + " beats after the disabling frame start");
}

// ===========================================================================
// Display pulses during reset
// ===========================================================================
// The display runs through two frames while rst_n is low, and rst_n rises in
// the middle of a line. The pulses of the reset must not count, so FRAMES
// holds only the vsyncs after it and LINE_PERIOD stays zero until two line
// starts have followed the reset.
void test_reset_pulses(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.frames = 2;
  bench.build(sc);
  bench.start_display();
  bench.set_watchdog((sc.frames + 8) * bench.frame_cycles() + 20000);
  while (!(bench.display().vsync_count() == 2 && bench.display().display_line() == 5 &&
           bench.display().line_cycle() == timing.line_cycles / 4)) {
    bench.step();
  }
  const uint64_t vsyncs_in_reset = bench.display().vsync_count();
  bench.release_reset();
  bench.steps(4);
  expect_reg(bench, BAT_FRAMES_OFFSET, 0, "FRAMES after the pulses in reset");
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, 0, "LINE_PERIOD after the pulses in reset");

  // One line start after the reset gives no period, the second gives it
  auto after_next_pulse = [&]() {
    const uint32_t line = bench.display().display_line();
    while (bench.display().display_line() == line) bench.step();
    bench.steps(8);
  };
  after_next_pulse();
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, 0, "LINE_PERIOD after one line start");
  after_next_pulse();
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, timing.line_cycles,
             "LINE_PERIOD after two line starts");

  bench.program();
  bench.check(bench.display().vsync_count() == vsyncs_in_reset,
              "a vsync came before the engine was programmed");
  while (bench.display().vsync_count() == vsyncs_in_reset) bench.step();
  const uint64_t first_vsync = bench.cycle() - 1;
  bench.schedule_poses(sc.frames, first_vsync);
  bool stopped = false;
  while (bench.display().frames(0).size() < sc.frames ||
         bench.display().frames(1).size() < sc.frames) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= vsyncs_in_reset + sc.frames) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  if (!stopped) bench.stop_engine();
  while (bench.display().vsync_count() < vsyncs_in_reset + sc.frames + 1) bench.step();
  bench.steps(64);

  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  const uint32_t vsyncs_after = uint32_t(bench.display().vsync_count() - vsyncs_in_reset);
  std::printf("%llu vsyncs in reset, %u after it\n", (unsigned long long)vsyncs_in_reset,
              vsyncs_after);
  expect_reg(bench, BAT_FRAMES_OFFSET, vsyncs_after, "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames * slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, timing.line_cycles, "LINE_PERIOD at the end");
  expect_eye_counters(bench, sc.frames * timing.active_height, 0);
}

// ===========================================================================
// Largest eye buffer
// ===========================================================================
// Both eyes read a buffer of 8,191 x 8,191 texels, the largest SUB_WIDTH and
// SUB_HEIGHT, looking at its bottom-right corner, so the tile addresses use
// the highest tile row and column and the samples leave the buffer on its
// right and bottom edges. Eye 0 fades over 8 texels and eye 1 samples half
// texels. Only the tiles near the corner are written.
void test_large_buffer(Bench& bench, Scenario sc) {
  const uint32_t size = 8191;
  sc.buffer_width = size;
  sc.buffer_height = size;
  sc.write_buffers = false;
  sc.pose_mode = PoseMode::RENDER;
  sc.eye[0].mesh = "identity";
  sc.eye[1].mesh = "identity";
  sc.frames = 2;
  sc.eye[0].shift_x = 8130.0 - size / 2.0;
  sc.eye[0].shift_y = 8172.0 - size / 2.0;
  sc.eye[0].fade_gain = 65536 / 8;
  sc.eye[1].shift_x = 8135.5 - size / 2.0;
  sc.eye[1].shift_y = 8165.5 - size / 2.0;
  sc.eye[1].source_scale = 1.1;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.check(bench.cycle() + 100 < vsync_cycle(bench, 0), "buffer set up too late");

  // Texels of the corner region, random in every byte
  const EyeBuffer buffer = bench.frame_config(0).buffer;
  const uint32_t texel_bytes = buffer.format == BAT_FMT_RGBA16F ? 8 : 4;
  const uint32_t tile_bytes = 16 * texel_bytes;
  std::vector<uint8_t> tile(tile_bytes);
  uint64_t state = 0x9E3779B97F4A7C15ull * (sc.eye[0].seed + 1);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t tile_y = 7900 / 4; tile_y <= (size - 1) / 4; ++tile_y) {
      for (uint32_t tile_x = 7900 / 4; tile_x <= (size - 1) / 4; ++tile_x) {
        for (uint8_t& byte : tile) {
          state ^= state << 13;
          state ^= state >> 7;
          state ^= state << 17;
          byte = uint8_t(state >> 24);
        }
        bench.mem().write(buffer.base[eye] + uint64_t(tile_y) * buffer.pitch +
                              uint64_t(tile_x) * tile_bytes,
                          tile.data(), tile.size());
      }
    }
  }

  // The scene must read the last tile row and column and show both outside edges
  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const uint64_t last_tile = FrameModel::tile_address(buffer, eye, size - 1, size - 1);
    bench.check(model.eye[eye].tiles.count(last_tile) == 1,
                eye_name(eye) + "does not read the last tile");
    uint32_t right = 0, bottom = 0, inside = 0;
    const int32_t last = int32_t(size - 1) * 256;
    for (const ChannelSample& sample : model.eye[eye].samples) {
      if (!sample.valid) continue;
      if (sample.u > last + 256) ++right;
      if (sample.v > last + 256) ++bottom;
      if (sample.u >= 0 && sample.u < last && sample.v >= 0 && sample.v < last) ++inside;
    }
    std::printf("%ssamples right of the buffer %u, below it %u, inside %u, tiles %zu\n",
                eye_name(eye).c_str(), right, bottom, inside, model.eye[eye].tiles.size());
    bench.check(right > 0 && bottom > 0 && inside > 0,
                eye_name(eye) + "misses an outside edge or the inside of the buffer");
  }

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
}

// ===========================================================================
// Corner validity and reciprocal range
// ===========================================================================
// Row 2 of KMESH is set so that w = 6.02 + 10.98 tx + ty over the panel,
// with tx and ty the tangents of the identity mesh. Corners with w at or
// below 1/16 (negative ones included) or at or above 16 are invalid and
// their pixels take the border color, and the valid corners reach every
// shift s of 0 to 7 of the reciprocal. Identity poses keep H equal to
// K_src K, so the w of each corner follows from the registers alone.
void test_w_range(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const double slope_x = 10.98, slope_y = 1.0, offset = 6.02;
  sc.pose_mode = PoseMode::RENDER;
  sc.eye[0].mesh = "identity";
  sc.eye[1].mesh = "identity";
  sc.frames = 2;
  start(bench, sc);

  // Column 0 and 1 entries have an LSB of 2^-40 per mesh unit, and the mesh
  // has 2^14 units per tangent
  const int32_t k20 = int32_t(std::llround(slope_x * 67108864.0));
  const int32_t k21 = int32_t(std::llround(slope_y * 67108864.0));
  const int32_t k22 = int32_t(std::llround(offset * 268435456.0));
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.write_reg(BAT_EYE_REG(eye, BAT_EYE_KMESH_OFFSET(2, 0)), uint32_t(k20));
    bench.write_reg(BAT_EYE_REG(eye, BAT_EYE_KMESH_OFFSET(2, 1)), uint32_t(k21));
    bench.write_reg(BAT_EYE_REG(eye, BAT_EYE_KMESH_OFFSET(2, 2)), uint32_t(k22));
  }
  bench.check(bench.cycle() + 100 < vsync_cycle(bench, 0), "KMESH written too late");
  bench.set_frame_adjust([=](uint32_t, FrameConfig& config) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      config.eye[eye].geom.kmesh[6] = k20;
      config.eye[eye].geom.kmesh[7] = k21;
      config.eye[eye].geom.kmesh[8] = k22;
    }
  });
  bench.schedule_poses(sc.frames);

  // Block corners by their w, from the tangents of the identity mesh
  const double focal = timing.active_width / 2.0;
  uint32_t low = 0, high = 0, shifts[8] = {};
  for (uint32_t y = 0; y <= timing.active_height; y += 4) {
    for (uint32_t x = 0; x <= timing.active_width; x += 16) {
      double tx = (double(x) - timing.active_width / 2.0) / focal;
      double ty = (double(y) - timing.active_height / 2.0) / focal;
      double w = offset + slope_x * tx + slope_y * ty;
      if (w <= 1.0 / 16) {
        ++low;
      } else if (w >= 16.0) {
        ++high;
      } else {
        int shift = 0;
        while (w < 8.0 / double(1 << shift)) ++shift;
        ++shifts[std::min(shift, 7)];
      }
    }
  }
  std::printf("corners with w below 1/16: %u, above 16: %u, by shift:", low, high);
  for (uint32_t count : shifts) std::printf(" %u", count);
  std::printf("\n");
  bench.check(low > 0 && high > 0, "no corner lies outside the w range on both sides");
  for (int shift = 0; shift < 8; ++shift) {
    bench.check(shifts[shift] > 0, "no corner has shift " + std::to_string(shift));
  }

  // The model must give both invalid samples and samples that read texels
  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t invalid = 0, valid = 0;
    for (const ChannelSample& sample : model.eye[eye].samples) {
      (sample.valid ? valid : invalid)++;
    }
    std::printf("%smodel samples valid %u, invalid %u, tiles %zu\n", eye_name(eye).c_str(),
                valid, invalid, model.eye[eye].tiles.size());
    bench.check(invalid > 0 && valid > 0 && !model.eye[eye].tiles.empty(),
                eye_name(eye) + "has no invalid sample or reads no tile");
  }

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
}

// ===========================================================================
// Alignment of a submission
// ===========================================================================
// Submissions whose base or pitch breaks the tile alignment of their format
// must be refused with PSLVERR and leave the queue unchanged. Two aligned
// submissions close to those are accepted, and the first buffer is submitted
// again last, so that frame 0 takes it and retires the others in order. In
// frame 0 two more are pushed, the first buffer again last, so that frame 1
// retires the older pending entry and then the buffer in use.
void test_submit_alignment(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  const EyeBuffer buffer = bench.frame_config(0).buffer;
  bench.check(buffer.format != BAT_FMT_RGBA16F && buffer.pitch % 128 == 0 &&
                  buffer.base[0] % 128 == 0 && buffer.base[1] % 128 == 0,
              "the first buffer is not aligned for every format");
  auto pending = [&]() {
    return field(bench.read_reg(BAT_STATUS_OFFSET), BAT_STATUS_SUB_PENDING_MASK,
                 BAT_STATUS_SUB_PENDING_SHIFT);
  };
  auto stage = [&](uint32_t id, uint32_t format, uint64_t base0, uint64_t base1, uint32_t pitch) {
    bench.write_reg(BAT_SUB_ID_OFFSET, id);
    bench.write_reg(BAT_SUB_FORMAT_OFFSET, format);
    bench.write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(base0));
    bench.write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(base0 >> 32));
    bench.write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(base1));
    bench.write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(base1 >> 32));
    bench.write_reg(BAT_SUB_PITCH_OFFSET, pitch);
  };
  auto submit = [&](bool accepted, const std::string& what) {
    const uint32_t before = pending();
    const uint64_t timeouts = bench.apb().timeouts();
    const bool ok = bench.apb().write(BAT_SUB_SUBMIT_OFFSET, 1);
    bench.check(bench.apb().timeouts() == timeouts, "SUB_SUBMIT of " + what + " got no PREADY");
    bench.check(ok == accepted, "SUB_SUBMIT of " + what + (accepted ? " gave" : " gave no") +
                                    " PSLVERR");
    const uint32_t after = pending();
    bench.check(after == before + (accepted ? 1 : 0),
                "SUB_SUBMIT of " + what + " left " + std::to_string(after) +
                    " pending, expected " + std::to_string(before + (accepted ? 1 : 0)));
  };

  // Refused, one broken rule each
  struct Broken {
    uint32_t format;
    uint64_t base0_offset, base1_offset;
    uint32_t pitch_offset;
    const char* what;
  };
  const Broken broken[] = {
      {BAT_FMT_RGBA8_UNORM, 32, 0, 0, "RGBA8 UNORM with base 0 off by 32"},
      {BAT_FMT_RGBA8_UNORM, 4, 0, 0, "RGBA8 UNORM with base 0 off by 4"},
      {BAT_FMT_RGBA8_SRGB, 0, 16, 0, "RGBA8 sRGB with base 1 off by 16"},
      {BAT_FMT_RGB10A2, 0, 0, 32, "RGB10A2 with the pitch off by 32"},
      {BAT_FMT_RGB10A2, 0, 0, 4, "RGB10A2 with the pitch off by 4"},
      {BAT_FMT_RGBA16F, 64, 0, 0, "RGBA16F with base 0 on 64 bytes"},
      {BAT_FMT_RGBA16F, 0, 64, 0, "RGBA16F with base 1 on 64 bytes"},
      {BAT_FMT_RGBA16F, 0, 0, 64, "RGBA16F with a pitch of 64-byte multiples"},
  };
  uint32_t id = 0x3000;
  for (const Broken& entry : broken) {
    stage(id++, entry.format, buffer.base[0] + entry.base0_offset,
          buffer.base[1] + entry.base1_offset, buffer.pitch + entry.pitch_offset);
    submit(false, entry.what);
  }
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS after the refused submissions");
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID after the refused submissions");

  // Accepted at the smallest steps the rules allow
  stage(0x2001, BAT_FMT_RGB10A2, buffer.base[0] + 64, buffer.base[1] + 192, buffer.pitch + 64);
  submit(true, "RGB10A2 on 64-byte steps");
  stage(0x2002, BAT_FMT_RGBA16F, buffer.base[0] + 128, buffer.base[1] + 384, buffer.pitch + 128);
  submit(true, "RGBA16F on 128-byte steps");
  stage(0x1235, buffer.format, buffer.base[0], buffer.base[1], buffer.pitch);
  submit(true, "the first buffer again");
  bench.check(bench.display().vsync_count() == 0, "submissions ran past the first vsync");

  // Two more in frame 0, taken at the frame start of frame 1
  while (!(bench.display().vsync_count() == 1 &&
           bench.display().display_line() >= sc.timing.first_active_line + 10)) {
    bench.service_poses();
    bench.step();
  }
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 0x1235,
             "CURRENT_ID in frame 0");
  stage(0x2003, BAT_FMT_RGBA8_SRGB, buffer.base[0] + 64, buffer.base[1] + 64, buffer.pitch);
  submit(true, "RGBA8 sRGB in frame 0");
  stage(0x1236, buffer.format, buffer.base[0], buffer.base[1], buffer.pitch);
  submit(true, "the first buffer in frame 0");

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 0x1236, "CURRENT_ID");
  for (uint32_t retired : {0x1234u, 0x2001u, 0x2002u, 0x2003u, 0x1235u}) {
    expect_reg(bench, BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | retired, "RETIRE_ID");
  }
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");
}

// ===========================================================================
// Mesh bursts on a full-width panel
// ===========================================================================
// Both eyes look far right of their buffers, so no texel is read and every
// burst is a mesh read. A mesh row of the 2,880-pixel panel is 46 beats with
// 16-pixel cells and 23 with 32-pixel cells, and rows cross 4 KB boundaries.
// Bursts of at most 16 beats within 4 KB need at least the bursts counted
// here for the rows.
uint64_t least_bursts(uint64_t start, uint32_t beats) {
  uint64_t bursts = 0;
  while (beats != 0) {
    const uint32_t to_page = uint32_t((AxiMem::PAGE_BYTES - start % AxiMem::PAGE_BYTES) / 64);
    const uint32_t segment = std::min(beats, to_page);
    bursts += (segment + 15) / 16;
    beats -= segment;
    start += uint64_t(segment) * 64;
  }
  return bursts;
}

void test_mesh_bursts(Bench& bench, Scenario sc) {
  PanelTiming& timing = sc.timing;
  timing.active_width = 2880;
  timing.active_height = 8;
  timing.frame_lines = timing.first_active_line + timing.active_height + 4;
  timing.line_cycles = timing.active_width / BAT_PIX_PER_CLK + 600;
  sc.latch_lead0 = 12 * timing.line_cycles;
  sc.eye[0].mesh = "barrel16";
  sc.eye[1].mesh = "barrel32_ca";
  sc.eye[0].shift_x = 20000.0;
  sc.eye[1].shift_x = 20000.0;
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.mem().set_beat_log(true);

  uint64_t row_bursts = 0, row_beats = 0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeConfig config = bench.frame_config(0).eye[eye];
    bench.check(bench.model_frame(0).eye[eye].tiles.empty(), eye_name(eye) + "reads texels");
    const uint32_t cell = 1u << config.mesh_cell_log2;
    const uint32_t columns = (timing.active_width + cell - 1) / cell + 1;
    const uint32_t rows = (timing.active_height + cell - 1) / cell + 1;
    const uint32_t beats = (columns * 16 + 63) / 64;
    bench.check(beats > 16, eye_name(eye) + "mesh row fits one burst");
    for (uint32_t row = 0; row < rows; ++row) {
      row_bursts += least_bursts(config.mesh_base + uint64_t(row) * config.mesh_stride, beats);
      row_beats += beats;
    }
  }

  // The long latch lead leaves LATCH_MAX above the bound of the small panels,
  // so the counters are checked here
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_eye_counters(bench, sc.frames * timing.active_height, 0);
  uint64_t texel_beats = 0, mesh_beats = 0;
  for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
    (beat.addr >> 36 == 3 ? mesh_beats : texel_beats)++;
  }
  std::printf("%llu bursts of %llu mesh beats, at least %llu bursts needed\n",
              (unsigned long long)bench.mem().bursts(), (unsigned long long)mesh_beats,
              (unsigned long long)(sc.frames * row_bursts));
  bench.check(texel_beats == 0, std::to_string(texel_beats) + " texel beats read");
  bench.check(mesh_beats == sc.frames * row_beats,
              std::to_string(mesh_beats) + " mesh beats, expected " +
                  std::to_string(sc.frames * row_beats));
  bench.check(bench.mem().bursts() >= sc.frames * row_bursts,
              std::to_string(bench.mem().bursts()) +
                  " bursts are too few for bursts of at most 16 beats");
  expect_reg(bench, BAT_MESH_BYTES_LO_OFFSET, uint32_t(row_beats * 64), "MESH_BYTES_LO");
}

// ===========================================================================
// Frame-start updates seen five cycles after the vsync
// ===========================================================================
// Reads of FRAMES, IRQ_STATUS and the byte snapshots have their access phase
// 5, 7, 9 and 11 cycles after the vsync pulse of frames 1 and 2, with
// FRAME_START cleared before. Each must see the update of that frame start.
// The byte counts are the beats accepted from three cycles before the
// previous frame-start cycle up to four cycles before the new one.
uint32_t read_in_cycle(Bench& bench, uint64_t access_cycle, uint32_t addr) {
  advance_to(bench, access_cycle - 1);
  uint32_t value = 0;
  bench.check(bench.apb().read(addr, value), "read of " + hex(addr) + " failed");
  bench.check(bench.apb().last_wait_cycles() == 0,
              "read of " + hex(addr) + " in cycle " + std::to_string(access_cycle) +
                  " took a wait state");
  return value;
}

void test_frame_start_reads(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.mem().set_beat_log(true);

  for (uint32_t frame = 1; frame <= sc.frames; ++frame) {
    const uint64_t vsync = vsync_cycle(bench, frame);
    if (frame == sc.frames) {
      advance_to(bench, vsync - 2000);
      bench.stop_engine();
    }
    advance_to(bench, vsync - 40);
    bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_FRAME_START);
    bench.check((bench.read_reg(BAT_IRQ_STATUS_OFFSET) & BAT_IRQ_FRAME_START) == 0,
                "FRAME_START not cleared before frame start " + std::to_string(frame));
    expect_reg(bench, BAT_FRAMES_OFFSET, frame, "FRAMES before frame start " +
                                                    std::to_string(frame));

    const uint32_t frames = read_in_cycle(bench, vsync + 5, BAT_FRAMES_OFFSET);
    const uint32_t irq_status = read_in_cycle(bench, vsync + 7, BAT_IRQ_STATUS_OFFSET);
    const uint32_t mesh_bytes = read_in_cycle(bench, vsync + 9, BAT_MESH_BYTES_LO_OFFSET);
    const uint32_t eye_bytes = read_in_cycle(bench, vsync + 11,
                                             BAT_EYE_CNT_REG(1, BAT_EYE_FRAME_BYTES_LO_OFFSET));

    // Beats counted from the log of the memory
    const uint64_t from = vsync_cycle(bench, frame - 1) + 1 - 3;
    const uint64_t to = vsync + 1 - 3;
    uint64_t want_mesh = 0, want_eye = 0;
    for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
      if (beat.cycle < from || beat.cycle >= to) continue;
      if (beat.addr >> 36 == 3) want_mesh += 64;
      if (beat.addr >> 36 == 2) want_eye += 64;
    }
    const std::string where = " 5 to 11 cycles after vsync " + std::to_string(frame);
    bench.check(frames == frame + 1, "FRAMES is " + std::to_string(frames) + where);
    bench.check((irq_status & BAT_IRQ_FRAME_START) != 0, "FRAME_START clear" + where);
    bench.check(mesh_bytes == want_mesh, "MESH_BYTES_LO is " + std::to_string(mesh_bytes) +
                                             ", expected " + std::to_string(want_mesh) + where);
    bench.check(eye_bytes == want_eye, "eye 1 FRAME_BYTES_LO is " + std::to_string(eye_bytes) +
                                           ", expected " + std::to_string(want_eye) + where);
    // Frame 1 finds the buffer in the cache, so only frame 0 must read texels
    bench.check(want_mesh != 0 && (frame > 1 || want_eye != 0),
                "no beat counted for frame " + std::to_string(frame - 1));
  }
  advance_to(bench, vsync_cycle(bench, sc.frames + 1) + 64);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames * slices_of(sc), "LATCHES");
  expect_eye_counters(bench, sc.frames * sc.timing.active_height, 0);
}

// ===========================================================================
// Register values outside their stated ranges
// ===========================================================================
// Frame 0 runs with one register outside its range (SLICE_LINES of 0, 4, 13
// or 255, ACTIVE_WIDTH of 120) or with FIRST_ACTIVE past the end of the
// frame. Its pixels are undefined, but the engine must not hang, every line
// it sends must carry full framing, and frames 1 and 2 must be exact. With
// FIRST_ACTIVE past the frame no active line starts, so frame 0 sends nothing
// and the next vsync is early (section 8.7).
void test_out_of_range(Bench& bench, Scenario sc, const std::string& name) {
  const PanelTiming panel = sc.timing;
  struct Case {
    const char* name;
    uint32_t addr;
    uint32_t value;
    uint32_t panel_value;
  };
  const Case cases[] = {
      {"slice0", BAT_SLICE_LINES_OFFSET, 0, sc.slice_lines},
      {"slice4", BAT_SLICE_LINES_OFFSET, 4, sc.slice_lines},
      {"slice13", BAT_SLICE_LINES_OFFSET, 13, sc.slice_lines},
      {"slice255", BAT_SLICE_LINES_OFFSET, 255, sc.slice_lines},
      {"width120", BAT_ACTIVE_WIDTH_OFFSET, 120, panel.active_width},
      {"first1000", BAT_FIRST_ACTIVE_OFFSET, 1000, panel.first_active_line},
  };
  const Case* chosen = nullptr;
  for (const Case& entry : cases) {
    if (name == entry.name) chosen = &entry;
  }
  if (chosen == nullptr) bench.fail("unknown out-of-range case " + name);
  const bool no_lines = chosen->addr == BAT_FIRST_ACTIVE_OFFSET;

  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 3;
  start(bench, sc);
  bench.write_reg(chosen->addr, chosen->value);
  PanelTiming frame0 = panel;
  if (chosen->addr == BAT_ACTIVE_WIDTH_OFFSET) frame0.active_width = chosen->value;
  bench.display().configure(frame0);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  bench.check(bench.cycle() < vsync0, "the register was written after the first vsync");
  write_in_cycle(bench, vsync0 + 200, chosen->addr, chosen->panel_value);

  // Poses from frame 1 on, which the model numbers from 0
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  bench.schedule_poses(2, vsync1);
  advance_to(bench, vsync1 - 100);
  const uint32_t lines0 = no_lines ? 0 : panel.active_height;
  const uint32_t latches0 = bench.read_reg(BAT_LATCHES_OFFSET);
  uint32_t underflow0[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const uint64_t line_beats = frame0.active_width / BAT_PIX_PER_CLK;
    bench.check(bench.display().beats(eye) == lines0 * line_beats,
                eye_name(eye) + "sent " + std::to_string(bench.display().beats(eye)) +
                    " beats in frame 0, expected " + std::to_string(lines0 * line_beats));
    bench.check(bench.display().frames(eye).size() == (no_lines ? 0u : 1u),
                eye_name(eye) + "frame 0 not received whole");
    underflow0[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    std::printf("%sframe 0: %u lines, UNDERFLOW_LINES %u\n", eye_name(eye).c_str(), lines0,
                underflow0[eye]);
  }
  std::printf("frame 0: LATCHES %u\n", latches0);
  bench.display().configure(panel);

  bench.run_to_vsyncs(4);
  const size_t first = no_lines ? 0 : 1;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == first + 2,
                eye_name(eye) + "received " + std::to_string(bench.display().frames(eye).size()) +
                    " frames, expected " + std::to_string(first + 2));
  }
  for (uint32_t frame = 0; frame < 2; ++frame) {
    FrameResult model = bench.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (bench.display().frames(eye).size() <= first + frame) continue;
      compare_frame(bench, bench.display().frames(eye)[first + frame], model.eye[eye],
                    "frame " + std::to_string(frame + 1) + " eye " + std::to_string(eye));
    }
  }
  bench.check_protocol();
  expect_reg(bench, BAT_FRAMES_OFFSET, 4, "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, latches0 + 2 * slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, no_lines ? 1 : 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, no_lines ? 1 : 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               lines0 + 2 * panel.active_height, eye_name(eye) + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow0[eye],
               eye_name(eye) + "UNDERFLOW_LINES after frame 0");
  }
}

// ===========================================================================
// Line period held at the frame start
// ===========================================================================
// No buffer is submitted, so no eye renders and no slice is held. The line
// before the first vsync lasts 450 cycles instead of 400, and so does every
// later line. LINE_PERIOD still reads 400 in the frame-start cycle and 450
// once the vsync's own line start has been measured, and frame 0 must place
// its latches with the 400 held at its frame start, frame 1 with 450. Each
// latch is found from LATCH_LAST read after its slice's first left-eye beat.
void test_latch_period(Bench& bench, Scenario sc) {
  const uint32_t old_period = sc.timing.line_cycles;
  const uint32_t new_period = old_period + 50;
  const PanelTiming& timing = sc.timing;
  sc.latch_lead0 = 2400;
  sc.latch_lead = 2400;
  sc.frames = 2;
  start(bench, sc, false);
  const uint32_t slices = slices_of(sc);
  const uint32_t line_beats = timing.active_width / BAT_PIX_PER_CLK;

  // Lengthen the last line before the first vsync and every line after it
  while (!(bench.display().vsync_count() == 0 &&
           bench.display().display_line() == timing.frame_lines - 1)) {
    bench.step();
  }
  PanelTiming longer = timing;
  longer.line_cycles = new_period;
  bench.display().configure(longer);
  bench.set_watchdog(bench.cycle() + 4 * uint64_t(new_period) * timing.frame_lines);

  uint64_t beats_before = 0;
  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    // The next clock drives the vsync
    const uint64_t vsyncs = bench.display().vsync_count();
    while (!(bench.display().display_line() == 0 && bench.display().line_cycle() == 0)) {
      bench.step();
    }
    const uint64_t vsync = bench.cycle();
    const uint32_t held = frame == 0 ? old_period : new_period;
    if (frame == 0) {
      // Set up in the vsync cycle, so the access phase is the frame-start cycle
      uint32_t at_start = 0;
      bench.check(bench.apb().read(BAT_LINE_PERIOD_OFFSET, at_start), "LINE_PERIOD read failed");
      bench.check(bench.apb().last_wait_cycles() == 0, "LINE_PERIOD read took a wait state");
      bench.check(at_start == old_period, "LINE_PERIOD in the frame-start cycle is " +
                                              std::to_string(at_start) + ", expected " +
                                              std::to_string(old_period));
      bench.steps(2);
      expect_reg(bench, BAT_LINE_PERIOD_OFFSET, new_period, "LINE_PERIOD after the vsync");
    } else {
      bench.step();
    }
    bench.check(bench.display().vsync_count() == vsyncs + 1, "vsync not in the planned cycle");

    for (uint32_t slice = 0; slice < slices; ++slice) {
      const uint32_t lead = slice == 0 ? sc.latch_lead0 : sc.latch_lead;
      const uint64_t latch =
          vsync + latch_delay(timing.first_active_line, slice, sc.slice_lines, held, lead);
      const uint64_t other =
          vsync + latch_delay(timing.first_active_line, slice, sc.slice_lines,
                              frame == 0 ? new_period : old_period, lead);
      const uint64_t first_beat = beats_before + uint64_t(slice) * sc.slice_lines * line_beats;
      while (bench.display().beats(0) <= first_beat) bench.step();
      const uint64_t beat_cycle = bench.cycle() - 1;
      const uint32_t want = uint32_t(beat_cycle - latch + 1);
      bench.check(latch != other, "the two periods give the same latch");
      bench.steps(4);
      const uint32_t got = bench.read_reg(BAT_LATCH_LAST_OFFSET);
      std::printf("frame %u slice %u: latch %llu, first beat %llu, LATCH_LAST %u, expected %u "
                  "(%u with the other period)\n",
                  frame, slice, (unsigned long long)(latch - vsync),
                  (unsigned long long)(beat_cycle - vsync), got, want,
                  uint32_t(beat_cycle - other + 1));
      bench.check(got == want, "frame " + std::to_string(frame) + " slice " +
                                   std::to_string(slice) + " LATCH_LAST is " +
                                   std::to_string(got) + ", expected " + std::to_string(want));
    }
    beats_before += uint64_t(timing.active_height) * line_beats;
    if (frame + 1 == sc.frames) bench.stop_engine();
  }
  const uint64_t last_vsyncs = bench.display().vsync_count();
  while (bench.display().vsync_count() == last_vsyncs) bench.step();
  bench.steps(64);

  for (const auto& text : bench.mem().violations()) bench.check(false, text);
  for (const auto& text : bench.display().violations()) bench.check(false, text);
  bench.check(bench.mem().bursts() == 0, "a read was issued without a buffer in use");
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames * slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, sc.frames * slices, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, new_period, "LINE_PERIOD at the end");
  expect_eye_counters(bench, sc.frames * timing.active_height, 0);
}

int plus_int(int argc, char** argv, const char* name, int fallback) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) return std::atoi(argv[i] + length);
  }
  return fallback;
}

std::string plus_text(int argc, char** argv, const char* name, const char* fallback) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) return argv[i] + length;
  }
  return fallback;
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_feature_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                      int argc, char** argv) {
  (void)seed;
  if (test == "min_height") {
    test_min_height(bench, scenario);
  } else if (test == "short_height") {
    test_short_height(bench, scenario, uint32_t(plus_int(argc, argv, "+height=", 2)));
  } else if (test == "enable") {
    test_enable(bench, scenario);
  } else if (test == "pose_order") {
    test_pose_order(bench, scenario);
  } else if (test == "mesh_reads") {
    test_mesh_reads(bench, scenario);
  } else if (test == "reset_pulses") {
    test_reset_pulses(bench, scenario);
  } else if (test == "large_buffer") {
    test_large_buffer(bench, scenario);
  } else if (test == "w_range") {
    test_w_range(bench, scenario);
  } else if (test == "submit_alignment") {
    test_submit_alignment(bench, scenario);
  } else if (test == "mesh_bursts") {
    test_mesh_bursts(bench, scenario);
  } else if (test == "frame_start_reads") {
    test_frame_start_reads(bench, scenario);
  } else if (test == "latch_period") {
    test_latch_period(bench, scenario);
  } else if (test == "out_of_range") {
    test_out_of_range(bench, scenario, plus_text(argc, argv, "+case=", ""));
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
