// =============================================================================
// bat_latch_tests.cpp: top-level runs of held old lines and latches
// =============================================================================

#include "bat_latch_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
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
constexpr uint32_t BAND_LINES     = 4;
constexpr uint32_t HELD_FRAME     = 1;
constexpr uint32_t HELD_LINE      = 6;
constexpr uint64_t HOLD_AFTER     = 9;
constexpr uint64_t READ_AFTER     = 8;
constexpr uint64_t STATUS_BEFORE  = 64;
constexpr uint64_t SUBMIT_BEFORE  = 2 * LINE_CYCLES + 64;

// Buffers of the held and the measured frame, and the read holds
constexpr uint64_t BUFFER_STEP       = 0x4000000ull;
constexpr uint32_t HELD_BUFFER_ID    = 0x5678;
constexpr uint32_t NEXT_BUFFER_ID    = 0x9ABC;
constexpr uint64_t FRAME_READ_HOLD   = 500;
constexpr uint64_t BAND_READ_HOLD    = 200;
constexpr uint32_t HELD_BAND         = 1;
constexpr uint32_t WATCHED_IRQ       = BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1 |
                                       BAT_IRQ_BAND_ABANDON | BAT_IRQ_TIMING_ERROR;

// Texel reads held back from the held frame
enum class ReadHold { NONE, FRAME, BAND };

struct HeldLineCase {
  uint32_t spans = 1;          // frame starts that the held line meets
  uint64_t release = 30;       // tready released this long after the last of them
  bool new_buffers = false;    // a buffer of its own for the held and the measured frame
  ReadHold reads = ReadHold::NONE;
};

// ===========================================================================
// Panel
// ===========================================================================
// One slice a frame and one blanking line after the active lines. The display
// takes a beat in every cycle unless it holds tready low. LATCH_LEAD0 puts
// slice 0 due before the vsync, so it latches in cycle 9 of every frame.
Scenario old_line_panel(Scenario sc, uint32_t frames) {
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
  sc.frames = frames;
  return sc;
}

// One pose, due at every latch
void start_panel(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  const bat_pose_t pose = bench.frame_config(0).buffer.render_pose;
  bench.stage_pose(pose, 0);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  bench.set_frame_poses(std::vector<std::vector<bat_pose_t>>(
      sc.frames, std::vector<bat_pose_t>(slices_of(sc), pose)));
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  if (bench.display().cycle() != bench.cycle()) bench.fail("display and bench count cycles apart");
}

void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) bench.step();
}

// First beat of an active line in a frame as the stream counts them
const LineBeat* first_beat(Bench& bench, int eye, uint64_t stream_frame, uint32_t line) {
  for (const LineBeat& beat : bench.display().first_beats(eye)) {
    if (beat.frame == stream_frame && beat.line == line) return &beat;
  }
  return nullptr;
}

void expect_count(Bench& bench, uint32_t addr, uint64_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  std::printf("  %-26s %8u  expected %llu\n", name.c_str(), got, (unsigned long long)want);
  bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                               std::to_string(want));
}

void expect_irq(Bench& bench, uint32_t want) {
  const uint32_t got = bench.read_reg(BAT_IRQ_STATUS_OFFSET) & WATCHED_IRQ;
  std::printf("  %-26s %8s  expected %s\n", "IRQ_STATUS underflow, abandon, timing",
              hex(got).c_str(), hex(want).c_str());
  bench.check(got == want, "IRQ_STATUS underflow, abandon and timing bits are " + hex(got) +
                               ", expected " + hex(want));
}



// Pixels of a received line that differ from the model's line, or from black
uint32_t line_differences(const Frame& seen, uint32_t row, const EyeResult* want, uint32_t line,
                          uint32_t& first_x) {
  uint32_t wrong = 0;
  first_x = 0;
  for (uint32_t x = 0; x < seen.width; ++x) {
    const uint32_t expected = want != nullptr ? want->at(x, line) : 0u;
    if (seen.at(x, row) == expected) continue;
    if (wrong++ == 0) first_x = x;
  }
  return wrong;
}

// One received line against the model's line, or against black
uint32_t compare_line(Bench& bench, const Frame& seen, uint32_t row, const EyeResult* want,
                      uint32_t line, const std::string& where) {
  uint32_t first_x = 0;
  const uint32_t wrong = line_differences(seen, row, want, line, first_x);
  if (wrong != 0) {
    std::printf("%s: %u pixels differ, pixel %u is 0x%08x, expected 0x%08x (%s)\n", where.c_str(),
                wrong, first_x, seen.at(first_x, row),
                want != nullptr ? want->at(first_x, line) : 0u,
                want != nullptr ? "model" : "black");
  }
  bench.check(wrong == 0, where + " is not " + (want != nullptr ? "exact" : "black"));
  return wrong;
}

// ===========================================================================
// Line held across one or two frame starts
// ===========================================================================
// Line 6 of frame N (1) is held from 9 cycles after its pulse, so line 7
// waits. Every later vsync is not early, because the line start of line 7
// has arrived, and the active line starts of a frame in between are ignored,
// because the slot for a waiting line is taken. The counters are cleared one
// line before the last of these vsyncs, and the hold ends the given cycles
// after it, so the old line 7 is sent after slice 0 of the measured frame has
// latched. That line is not later than line 0 of the measured frame, so slice
// 0 must still be measured and LATCH_LAST and LATCH_MAX must both read its
// cycles. Frames 0 and N measure slice 0 without an old line.
//
// With new buffers, frame N takes a buffer of other texels, so its reads miss,
// and the measured frame takes a third one, so the old line 7 differs from
// line 7 of the measured frame. The read holds of the held frame are these:
//   FRAME  every read of its buffer returns at vsync(N+1) + 500, so band 0 is
//          incomplete at line 3, bands 0 and 1 are abandoned and every line
//          of frame N is black, the old line 7 included
//   BAND   the tiles that band 1 is the first to read return 200 cycles after
//          the last vsync, so band 1 is incomplete, and not abandoned, when
//          the old line 7 begins
//
// The BAND reads are still in flight at the start of the measured frame,
// which has the held frame's parity. Its rendering can start late, so each
// of its lines must be exact or black, its black lines are counted as its
// underflows and abandon bands by section 8.5, and no line may carry the held
// frame's line. UNDERFLOW_LINES is read once more before line 0 of the
// measured frame is offered, to take the old line 7 apart from that frame.
void test_held_line(Bench& bench, Scenario sc, const HeldLineCase& hc) {
  if (hc.spans < 1 || hc.spans > 2) bench.fail("a held line meets one or two frame starts");
  if (hc.reads != ReadHold::NONE && !hc.new_buffers) {
    bench.fail("read holds need a buffer of its own for the held frame");
  }
  const uint32_t measured = HELD_FRAME + hc.spans;
  const uint32_t frames = measured + 1;
  sc = old_line_panel(sc, frames);

  // Reads return out of order, so that a held burst holds back only later
  // bursts of its own ID
  if (hc.reads != ReadHold::NONE) sc.memory.reorder = true;
  if (hc.release <= uint64_t(FIRST_LATCH_CYCLE) || hc.release >= LINE_CYCLES) {
    bench.fail("release " + std::to_string(hc.release) + " is not between the latch and the "
               "first blanking line of the frame");
  }
  start_panel(bench, sc);

  // The frames between the held one and the measured one send no line
  auto stream_frame = [&](uint32_t frame) -> uint32_t {
    return frame <= HELD_FRAME ? frame : frame - (hc.spans - 1);
  };
  auto vsync = [&](uint32_t frame) { return vsync_cycle(bench, frame); };
  auto pulse = [&](uint32_t frame, uint32_t line) {
    return vsync(frame) + uint64_t(FIRST_ACTIVE + line) * LINE_CYCLES;
  };
  auto latch = [&](uint32_t frame) {
    return vsync(frame) + latch_delay(FIRST_ACTIVE, 0, sc.slice_lines, LINE_CYCLES, sc.latch_lead0);
  };
  if (latch(0) != vsync(0) + FIRST_LATCH_CYCLE) bench.fail("slice 0 is not due in cycle 9");

  // Buffers in use by frame
  const EyeBuffer first_buffer = bench.frame_config(0).buffer;
  EyeBuffer held_buffer = first_buffer;
  EyeBuffer next_buffer = first_buffer;
  if (hc.new_buffers) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      held_buffer.base[eye] += BUFFER_STEP;
      next_buffer.base[eye] += 2 * BUFFER_STEP;
      write_buffer(bench.mem(), held_buffer.base[eye], held_buffer.pitch, held_buffer.format,
                   held_buffer.width, held_buffer.height, Pattern::RANDOM, sc.eye[eye].seed + 1000);
      write_buffer(bench.mem(), next_buffer.base[eye], next_buffer.pitch, next_buffer.format,
                   next_buffer.width, next_buffer.height, Pattern::RANDOM, sc.eye[eye].seed + 2000);
    }
    bench.set_frame_adjust([=](uint32_t frame, FrameConfig& config) {
      if (frame >= measured) {
        config.buffer = next_buffer;
      } else if (frame >= HELD_FRAME) {
        config.buffer = held_buffer;
      }
    });
  }

  // Read holds of the held frame
  if (hc.reads == ReadHold::FRAME) {
    const uint64_t until = vsync(HELD_FRAME + 1) + FRAME_READ_HOLD;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bench.mem().add_hold(AxiHoldRange{held_buffer.base[eye], BUFFER_STEP, until,
                                        vsync(HELD_FRAME)});
    }
    std::printf("reads of the buffer of frame %u held from its vsync to vsync + %llu of frame %u\n",
                HELD_FRAME, (unsigned long long)FRAME_READ_HOLD, HELD_FRAME + 1);
  } else if (hc.reads == ReadHold::BAND) {
    const uint64_t until = vsync(measured) + BAND_READ_HOLD;
    const FrameConfig config = bench.frame_config(HELD_FRAME);
    const FrameResult image = bench.model_frame(HELD_FRAME);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const std::vector<uint64_t> tiles =
          band_first_tiles(config, image.eye[eye], eye, HELD_BAND);
      if (tiles.empty()) bench.fail("band " + std::to_string(HELD_BAND) + " reads no new tile");
      for (uint64_t tile : tiles) {
        bench.mem().add_hold(
            AxiHoldRange{tile, image.eye[eye].tile_bytes, until, vsync(HELD_FRAME)});
      }
      std::printf("%s%zu tiles first read by band %u of frame %u held to vsync + %llu of frame "
                  "%u\n",
                  eye_name(eye).c_str(), tiles.size(), HELD_BAND, HELD_FRAME,
                  (unsigned long long)BAND_READ_HOLD, measured);
    }
  }

  // LATCH_LAST after the first left-eye beat of line 0, section 8.4
  auto measure = [&](uint32_t frame) -> uint32_t {
    const LineBeat* beat = nullptr;
    while ((beat = first_beat(bench, 0, stream_frame(frame), 0)) == nullptr) {
      if (bench.cycle() > pulse(frame, 1)) {
        bench.fail("line 0 of frame " + std::to_string(frame) + " not taken on eye 0");
      }
      bench.step();
    }
    const uint64_t taken = beat->cycle;
    run_to(bench, taken + READ_AFTER);
    const uint32_t got = bench.read_reg(BAT_LATCH_LAST_OFFSET);
    const uint32_t want = uint32_t(taken - latch(frame) + 1);
    std::printf("frame %u: vsync %llu, latch +%llu, first beat of line 0 +%llu, LATCH_LAST %u, "
                "expected %u\n",
                frame, (unsigned long long)vsync(frame),
                (unsigned long long)(latch(frame) - vsync(frame)),
                (unsigned long long)(taken - vsync(frame)), got, want);
    bench.check(got == want, "frame " + std::to_string(frame) + ": LATCH_LAST " +
                                 std::to_string(got) + ", expected " + std::to_string(want));
    return want;
  };

  // Frames 0 and N without an old line
  const uint32_t first = measure(0);
  if (hc.new_buffers) submit_buffer(bench, held_buffer, HELD_BUFFER_ID);
  if (bench.cycle() >= vsync(HELD_FRAME)) bench.fail("the held frame's buffer was submitted late");
  const uint32_t held = measure(HELD_FRAME);

  // Hold line 6 until after the last vsync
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
  if (hc.new_buffers) {
    run_to(bench, vsync(measured) - SUBMIT_BEFORE);
    submit_buffer(bench, next_buffer, NEXT_BUFFER_ID);
  }

  // Counters before the clear. Line 7 of frame N waits, and with two frame
  // starts every active line start of frame N+1 is ignored. The cached bands
  // of frame N+1 are complete at its ignored last-line starts, so none is
  // abandoned. Held reads make lines 0 to 6 of frame N black and abandon its
  // bands 0 and 1 (FRAME), or make lines 4 to 6 black (BAND), and then band
  // 1 of frame N+1 is incomplete at the ignored start of line 7.
  uint32_t underflow_before = 0, abandoned_before = 0;
  if (hc.reads == ReadHold::FRAME) {
    underflow_before = HELD_LINE + 1;
    abandoned_before = 2;
  } else if (hc.reads == ReadHold::BAND) {
    underflow_before = HELD_LINE + 1 - HELD_BAND * BAND_LINES;
    abandoned_before = hc.spans == 2 ? 2 : 0;
  }
  run_to(bench, vsync(measured) - LINE_CYCLES - STATUS_BEFORE);
  std::printf("before COUNTER_CLEAR:\n");
  expect_count(bench, BAT_TIMING_ERRORS_OFFSET, 1 + ACTIVE_LINES * (hc.spans - 1),
               "TIMING_ERRORS");
  expect_count(bench, BAT_LATCH_LAST_OFFSET, held, "LATCH_LAST");
  expect_count(bench, BAT_LATCH_MAX_OFFSET, std::max(first, held), "LATCH_MAX");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
                 ACTIVE_LINES * HELD_FRAME + HELD_LINE, eye_name(eye) + "LINES_SENT");
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow_before,
                 eye_name(eye) + "UNDERFLOW_LINES");
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), abandoned_before,
                 eye_name(eye) + "ABANDONED_BANDS");
  }
  if (bench.cycle() > vsync(measured) - LINE_CYCLES) bench.fail("counters read past the clear");
  run_to(bench, vsync(measured) - LINE_CYCLES);
  bench.write_reg(BAT_COUNTER_CLEAR_OFFSET, 1);
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);

  // Release after the latch of the measured frame
  run_to(bench, vsync(measured) + hc.release);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frame_in_progress(eye).lines_received == HELD_LINE,
                eye_name(eye) + "line " + std::to_string(HELD_LINE) + " ended before the release");
  }
  bench.display().set_hold(false);
  std::printf("tready released at vsync + %llu of frame %u\n", (unsigned long long)hc.release,
              measured);

  // Underflows of the old line 7 alone, before line 0 of the measured frame
  // is offered
  auto black = [&](uint32_t frame, uint32_t line) {
    if (frame != HELD_FRAME) return false;
    if (hc.reads == ReadHold::FRAME) return true;
    return hc.reads == ReadHold::BAND && line / BAND_LINES == HELD_BAND;
  };
  const bool old_black = black(HELD_FRAME, HELD_LINE + 1);
  run_to(bench, pulse(measured, 0) - STATUS_BEFORE);
  std::printf("before line 0 of frame %u:\n", measured);
  uint32_t old_underflows[NUM_EYES] = {};
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const LineBeat* old_beat = first_beat(bench, eye, HELD_FRAME, HELD_LINE + 1);
    if (old_beat == nullptr || old_beat->offered + READ_AFTER > bench.cycle()) {
      bench.fail(eye_name(eye) + "old line " + std::to_string(HELD_LINE + 1) +
                 " not offered before the underflow count of the old lines");
    }
    old_underflows[eye] =
        bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    std::printf("  %-26s %8u  expected %u\n", (eye_name(eye) + "UNDERFLOW_LINES").c_str(),
                old_underflows[eye], old_black ? 1u : 0u);
    bench.check(old_underflows[eye] == (old_black ? 1u : 0u),
                eye_name(eye) + "UNDERFLOW_LINES is " + std::to_string(old_underflows[eye]) +
                    " after the old line " + std::to_string(HELD_LINE + 1) + ", expected " +
                    (old_black ? "1" : "0"));
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
                 eye_name(eye) + "ABANDONED_BANDS");
  }
  if (bench.cycle() >= pulse(measured, 0)) {
    bench.fail("old line counts read after the pulse of line 0 of frame " +
               std::to_string(measured));
  }

  // Slice 0 of the measured frame, across the old line
  const uint32_t after = measure(measured);
  expect_count(bench, BAT_LATCH_MAX_OFFSET, after, "LATCH_MAX after the clear");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const LineBeat* old_beat = first_beat(bench, eye, HELD_FRAME, HELD_LINE + 1);
    std::printf("%sold line %u first beat at vsync + %lld of frame %u\n", eye_name(eye).c_str(),
                HELD_LINE + 1,
                old_beat ? (long long)old_beat->cycle - (long long)vsync(measured) : -1ll,
                measured);
    bench.check(old_beat != nullptr && old_beat->cycle > latch(measured),
                eye_name(eye) + "old line " + std::to_string(HELD_LINE + 1) +
                    " not sent after the latch of frame " + std::to_string(measured));
  }
  if (hc.reads != ReadHold::NONE) {
    std::printf("%llu bursts held, %llu behind a held one of the same ID\n",
                (unsigned long long)bench.mem().held_bursts(),
                (unsigned long long)bench.mem().bursts_behind_hold());
    bench.check(bench.mem().held_bursts() != 0, "no read was held");
    bench.check(hc.reads != ReadHold::BAND || bench.mem().bursts_behind_hold() == 0,
                "a read of another band waited behind a held one");
  }

  // The frame after starts disabled
  bench.stop_engine();
  while (bench.display().vsync_count() < frames + 1) bench.step();
  bench.steps(64);

  // Lines against the model, black where the held reads leave a band
  // incomplete or abandoned, and either in the measured frame of BAND
  const bool late_start = hc.reads == ReadHold::BAND;
  const FrameResult held_image = bench.model_frame(HELD_FRAME);
  const FrameResult measured_image = bench.model_frame(measured);
  std::vector<bool> measured_black[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    measured_black[eye].assign(ACTIVE_LINES, false);
    const std::vector<Frame>& seen = bench.display().frames(eye);
    const size_t whole = frames - (hc.spans - 1);
    bench.check(seen.size() == whole, eye_name(eye) + "received " + std::to_string(seen.size()) +
                                          " whole frames, expected " + std::to_string(whole));
    for (uint32_t frame = 0; frame < frames; ++frame) {
      if (frame > HELD_FRAME && frame < measured) continue;
      if (stream_frame(frame) >= seen.size()) continue;
      const FrameResult image = bench.model_frame(frame);
      for (uint32_t line = 0; line < ACTIVE_LINES; ++line) {
        const Frame& lines = seen[stream_frame(frame)];
        const std::string where =
            eye_name(eye) + "frame " + std::to_string(frame) + " line " + std::to_string(line);
        uint32_t first_x = 0;
        if (frame == measured && late_start &&
            line_differences(lines, line, nullptr, line, first_x) == 0) {
          measured_black[eye][line] = true;
          std::printf("%s black\n", where.c_str());
        } else {
          compare_line(bench, lines, line, black(frame, line) ? nullptr : &image.eye[eye], line,
                       where);
        }
        if (frame != measured || !hc.new_buffers) continue;

        // No line of the measured frame is the held frame's line
        bool model_same = true, held_line = true;
        for (uint32_t x = 0; x < ACTIVE_WIDTH; ++x) {
          model_same = model_same &&
                       measured_image.eye[eye].at(x, line) == held_image.eye[eye].at(x, line);
          held_line = held_line && lines.at(x, line) == held_image.eye[eye].at(x, line);
        }
        if (model_same) {
          bench.fail(where + " is the same in frames " + std::to_string(HELD_FRAME) + " and " +
                     std::to_string(measured) + " of the model");
        }
        if (held_line) {
          std::printf("%s carries line %u of frame %u\n", where.c_str(), line, HELD_FRAME);
        }
        bench.check(!held_line, where + " carries line " + std::to_string(line) + " of frame " +
                                    std::to_string(HELD_FRAME));
      }
    }
  }

  // Black lines of the measured frame by section 8.5. A band once complete
  // serves its remaining lines, and a black last line abandons its band and
  // the next, whose lines are then all black.
  uint32_t measured_underflows[NUM_EYES] = {}, measured_abandoned[NUM_EYES] = {};
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t abandoned_through = 0;
    bool abandoned = false;
    for (uint32_t band = 0; band < ACTIVE_LINES / BAND_LINES; ++band) {
      const bool band_abandoned = abandoned && band <= abandoned_through;
      bool served = false;
      for (uint32_t line = band * BAND_LINES; line < (band + 1) * BAND_LINES; ++line) {
        const bool is_black = measured_black[eye][line];
        const std::string where = eye_name(eye) + "frame " + std::to_string(measured) +
                                  " line " + std::to_string(line);
        bench.check(!band_abandoned || is_black, where + " is not black in an abandoned band");
        bench.check(!served || !is_black, where + " is black after an earlier line of its "
                                          "band was read from its buffer");
        served = served || !is_black;
        if (is_black) ++measured_underflows[eye];
        if (is_black && !band_abandoned && line == (band + 1) * BAND_LINES - 1) {
          abandoned = true;
          abandoned_through = band + 1;
          measured_abandoned[eye] += 2;
        }
      }
    }
    std::printf("%sframe %u: %u black lines, %u bands abandoned by them\n",
                eye_name(eye).c_str(), measured, measured_underflows[eye],
                measured_abandoned[eye]);
  }
  std::printf("old line %u of frame %u expected %s\n", HELD_LINE + 1, HELD_FRAME,
              old_black ? "black" : "with the pixels of its own frame");

  // The old line 7 tells its own frame's image from the measured frame's
  if (hc.new_buffers && !old_black) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bool differs = false;
      for (uint32_t x = 0; x < ACTIVE_WIDTH; ++x) {
        differs = differs || held_image.eye[eye].at(x, HELD_LINE + 1) !=
                                 measured_image.eye[eye].at(x, HELD_LINE + 1);
      }
      bench.check(differs, eye_name(eye) + "line " + std::to_string(HELD_LINE + 1) +
                               " is the same in frames " + std::to_string(HELD_FRAME) + " and " +
                               std::to_string(measured) + " of the model");
    }
  }

  // Counters since the clear: the end of line 6, the old line 7 and the
  // measured frame, with the old line 7 black and abandoning no band when
  // its band is incomplete or abandoned (section 8.7). The measured frame
  // adds its own black lines and abandonments, none unless it started late.
  std::printf("after frame %u:\n", measured);
  expect_count(bench, BAT_LATCH_LAST_OFFSET, after, "LATCH_LAST");
  expect_count(bench, BAT_LATCH_MAX_OFFSET, after, "LATCH_MAX");
  expect_count(bench, BAT_LATCHES_OFFSET, 1, "LATCHES");
  expect_count(bench, BAT_FRAMES_OFFSET, frames + 1 - measured, "FRAMES");
  expect_count(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_count(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  uint32_t irq_want = 0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
                 ACTIVE_LINES - HELD_LINE + ACTIVE_LINES, eye_name(eye) + "LINES_SENT");
    const uint32_t underflows =
        bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    const uint32_t want = (old_black ? 1 : 0) + measured_underflows[eye];
    std::printf("  %-26s %8u  expected %u\n", (eye_name(eye) + "UNDERFLOW_LINES").c_str(),
                underflows, want);
    bench.check(underflows == want, eye_name(eye) + "UNDERFLOW_LINES is " +
                                        std::to_string(underflows) + ", expected " +
                                        std::to_string(want));
    const uint32_t own = underflows - old_underflows[eye];
    std::printf("  %-26s %8u  expected %u\n",
                (eye_name(eye) + "of them in frame " + std::to_string(measured)).c_str(), own,
                measured_underflows[eye]);
    bench.check(own == measured_underflows[eye],
                eye_name(eye) + "frame " + std::to_string(measured) + " counts " +
                    std::to_string(own) + " underflow lines and sends " +
                    std::to_string(measured_underflows[eye]) + " black");
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET),
                 measured_abandoned[eye], eye_name(eye) + "ABANDONED_BANDS");
    if (old_black || measured_underflows[eye] != 0) {
      irq_want |= eye == 0 ? BAT_IRQ_UNDERFLOW0 : BAT_IRQ_UNDERFLOW1;
    }
    if (measured_abandoned[eye] != 0) irq_want |= BAT_IRQ_BAND_ABANDON;
  }
  expect_irq(bench, irq_want);
  bench.check_protocol();
}

// ===========================================================================
// Old line 0 after an early vsync
// ===========================================================================
// Both streams hold tready low from the pulse of line 0 of frame 1, so its
// first beat, with tuser, waits. The vsync is forced the given cycles after
// that pulse, before line 1 starts, so it is early. The engine finishes the
// line being sent, so the old line 0 goes out whole after the frame start,
// with tuser on its first beat (section 7), and frame 2 follows with its own
// tuser and every line exact.
void test_old_line0(Bench& bench, Scenario sc, uint64_t cut_after, uint64_t release) {
  const uint32_t cut_frame = 1;
  const uint32_t frames = cut_frame + 2;
  sc = old_line_panel(sc, frames);
  if (cut_after < 4 || cut_after >= LINE_CYCLES) {
    bench.fail("the vsync must come between the offer of line 0 and the pulse of line 1");
  }
  if (release == 0 || release >= FIRST_ACTIVE * LINE_CYCLES) {
    bench.fail("release " + std::to_string(release) + " is not before line 0 of the new frame");
  }
  start_panel(bench, sc);
  const uint64_t line0_pulse = vsync_cycle(bench, cut_frame) + FIRST_ACTIVE * LINE_CYCLES;

  // Line 0 of frame 1 held before its first beat
  run_to(bench, line0_pulse);
  bench.display().set_hold(true);
  run_to(bench, line0_pulse + cut_after);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(first_beat(bench, eye, cut_frame, 0) == nullptr,
                eye_name(eye) + "line 0 of frame 1 taken before the early vsync");
  }

  // Early vsync, then the release
  bench.display().expect_restart();
  bench.display().force_vsync();
  bench.step();
  const uint64_t cut = bench.cycle() - 1;
  if (bench.display().vsync_count() != cut_frame + 2) bench.fail("the early vsync was not driven");
  run_to(bench, cut + release);
  bench.display().set_hold(false);
  std::printf("early vsync %llu cycles after the pulse of line 0, tready released at vsync + "
              "%llu\n",
              (unsigned long long)cut_after, (unsigned long long)release);

  // Frame 2 whole, and the frame after starts disabled
  run_to(bench, cut + bench.frame_cycles() - LINE_CYCLES);
  bench.stop_engine();
  while (bench.display().vsync_count() < frames + 1) bench.step();
  bench.steps(64);

  // The old line 0 and the new frame's line 0, each with tuser on its first beat
  const FrameResult cut_image = bench.model_frame(cut_frame);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::vector<LineBeat> line0;
    for (const LineBeat& beat : bench.display().first_beats(eye)) {
      if (beat.line == 0 && beat.cycle > line0_pulse) line0.push_back(beat);
    }
    bench.check(line0.size() == 2, eye_name(eye) + std::to_string(line0.size()) +
                                       " first beats of line 0 after the hold, expected 2");
    if (line0.size() == 2) {
      const LineBeat& old_beat = line0[0];
      const LineBeat& new_beat = line0[1];
      std::printf("%sold line 0: offered at vsync %+lld, taken at vsync + %llu, tuser %d, "
                  "expected 1\n",
                  eye_name(eye).c_str(), (long long)old_beat.offered - (long long)cut,
                  (unsigned long long)(old_beat.cycle - cut), old_beat.tuser);
      std::printf("%snew line 0: taken at vsync + %llu, tuser %d, expected 1\n",
                  eye_name(eye).c_str(), (unsigned long long)(new_beat.cycle - cut),
                  new_beat.tuser);
      bench.check(old_beat.offered <= cut,
                  eye_name(eye) + "the old line 0 was not offered before the early vsync");
      bench.check(old_beat.cycle >= cut + release && old_beat.tuser,
                  eye_name(eye) + "the old line 0 was not taken after the release with tuser");
      bench.check(new_beat.cycle > cut + FIRST_ACTIVE * LINE_CYCLES && new_beat.tuser,
                  eye_name(eye) + "line 0 of frame 2 was not taken after its pulse with tuser");
    }

    // The cut frame holds the old line 0 only
    const Frame& cut_seen = bench.display().restarted_frame(eye);
    std::printf("%scut frame: %u lines, expected 1; restarts %llu, expected 1\n",
                eye_name(eye).c_str(), cut_seen.lines_received,
                (unsigned long long)bench.display().restarts(eye));
    bench.check(bench.display().restarts(eye) == 1 && cut_seen.lines_received == 1,
                eye_name(eye) + "the cut frame did not end after its old line 0");
    if (cut_seen.lines_received >= 1) {
      compare_line(bench, cut_seen, 0, &cut_image.eye[eye], 0, eye_name(eye) + "old line 0");
    }

    // Frames 0 and 2 whole and exact
    const std::vector<Frame>& seen = bench.display().frames(eye);
    bench.check(seen.size() == 2, eye_name(eye) + "received " + std::to_string(seen.size()) +
                                      " whole frames, expected 2");
    for (size_t index = 0; index < std::min<size_t>(seen.size(), 2); ++index) {
      const uint32_t frame = index == 0 ? 0 : cut_frame + 1;
      const FrameResult image = bench.model_frame(frame);
      for (uint32_t line = 0; line < ACTIVE_LINES; ++line) {
        compare_line(bench, seen[index], line, &image.eye[eye], line,
                     eye_name(eye) + "frame " + std::to_string(frame) + " line " +
                         std::to_string(line));
      }
    }
  }

  // One early vsync and one old line
  std::printf("after frame %u:\n", cut_frame + 1);
  expect_count(bench, BAT_FRAMES_OFFSET, frames + 1, "FRAMES");
  expect_count(bench, BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect_count(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect_count(bench, BAT_LATCHES_OFFSET, frames, "LATCHES");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_count(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), 2 * ACTIVE_LINES + 1,
                 eye_name(eye) + "LINES_SENT");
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
  HeldLineCase hc;
  hc.release = plus_value(argc, argv, "+release=", 30);
  if (test == "latch_old_line") {
    test_held_line(bench, scenario, hc);
  } else if (test == "latch_two_frames") {
    hc.spans = 2;
    test_held_line(bench, scenario, hc);
  } else if (test == "two_frames_black" || test == "two_frames_band_black" ||
             test == "two_frames_old_pixels") {
    hc.spans = 2;
    hc.new_buffers = true;
    if (test == "two_frames_black") hc.reads = ReadHold::FRAME;
    if (test == "two_frames_band_black") hc.reads = ReadHold::BAND;
    test_held_line(bench, scenario, hc);
  } else if (test == "old_line0_early_vsync") {
    test_old_line0(bench, scenario, plus_value(argc, argv, "+cut=", 76),
                   plus_value(argc, argv, "+release=", 30));
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
