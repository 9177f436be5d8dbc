// =============================================================================
// bat_late_read_tests.cpp: top-level runs of texel reads returning frames late
// =============================================================================

#include "bat_late_read_tests.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

constexpr uint32_t LINE_CYCLES    = 152;
constexpr uint32_t FIRST_ACTIVE   = 5;
constexpr uint32_t ACTIVE_WIDTH   = 32;
constexpr uint32_t BAND_LINES     = 4;
constexpr uint32_t LATENCY_MIN    = 10;
constexpr uint32_t LATENCY_MAX    = 40;
constexpr uint64_t SUBMIT_BEFORE  = 2 * LINE_CYCLES + 64;
constexpr uint64_t COUNT_AFTER    = 16;
constexpr uint64_t BUFFER_STEP    = 0x4000000ull;
constexpr uint32_t BUFFER_ID      = 0x7000;

// Late band of the directed runs
constexpr uint32_t LATE_FRAME     = 1;
constexpr uint32_t LATE_BAND      = 1;
constexpr uint64_t RETURN_AFTER   = 200;

// Abandonment while frame 3 waits, held reads returning in the middle of its
// line 4, a line period after line 3 began
constexpr uint64_t WAIT_RETURN_AFTER = (FIRST_ACTIVE + 4) * LINE_CYCLES + LINE_CYCLES / 2;

// Seeded runs
constexpr uint32_t HOLD_FRAMES    = 12;
constexpr uint32_t HOLD_ONE_IN    = 3;
constexpr uint32_t HOLD_TILES_MAX = 2;
constexpr uint64_t HOLD_MARGIN    = 100;
constexpr uint32_t EXACT_FRAMES   = 2;

// Panels of two and eight bands, each with one blanking line after its
// active lines
struct Panel {
  uint32_t active_lines;
  uint32_t frame_lines;
  uint32_t bands() const { return active_lines / BAND_LINES; }
  uint64_t frame_cycles() const { return uint64_t(frame_lines) * LINE_CYCLES; }
};

constexpr Panel SHORT_PANEL = {8, FIRST_ACTIVE + 8 + 1};
constexpr Panel TALL_PANEL  = {32, FIRST_ACTIVE + 32 + 1};

// The specification sets no bound on the drain after a late read. A frame is
// held to whole and exact lines when every hold of it and of earlier frames
// ended seven line periods before its vsync, many times the rendering of two
// bands per eye (4B clocks each) with reads of 40 cycles.
constexpr uint64_t DRAIN_CYCLES   = 7 * LINE_CYCLES;

// A band after the abandoned ones of the waiting frame is held to exact lines
// when its first line starts DRAIN_CYCLES and one line period after the last
// held read returned. The drain covers the work of the two frames left behind
// the held reads and the rendering of the band and of the band before it. The
// extra line period is there because a band is abandoned with the band before
// it when that band's last line, one line earlier, finds it incomplete.
constexpr uint64_t EXACT_AFTER    = DRAIN_CYCLES + LINE_CYCLES;

struct TileHold {
  int eye;
  uint32_t frame;
  uint64_t tile;
  uint32_t bytes;
  uint64_t until;
};

struct EyeCounts {
  uint32_t underflow = 0;
  uint32_t abandoned = 0;
  uint32_t sent = 0;
};

using HoldPlan = std::function<std::vector<TileHold>(Bench&, const std::vector<FrameResult>&)>;

// ===========================================================================
// Panel
// ===========================================================================
// One slice a frame and one blanking line after the active lines, slice 0
// latched in cycle 9 of every frame, and a display that takes a beat in every
// cycle. Reads return out of order, so that a held burst holds back only the
// later bursts of its own ID.
Scenario late_panel(Scenario sc, const Panel& panel, uint32_t frames) {
  sc.timing.active_width = ACTIVE_WIDTH;
  sc.timing.active_height = panel.active_lines;
  sc.timing.first_active_line = FIRST_ACTIVE;
  sc.timing.frame_lines = panel.frame_lines;
  sc.timing.line_cycles = LINE_CYCLES;
  sc.timing.rate_num = 100;
  sc.timing.rate_den = 100;
  sc.timing.stall_percent = 0;
  sc.slice_lines = panel.active_lines;
  sc.frame_lead = 0;
  sc.latch_lead0 = (FIRST_ACTIVE + 2) * LINE_CYCLES;
  sc.memory.latency_min = LATENCY_MIN;
  sc.memory.latency_max = LATENCY_MAX;
  sc.memory.reorder = true;
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = frames;
  return sc;
}

void start_panel(Bench& bench, const Scenario& sc, const Panel& panel) {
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
  if (bench.frame_cycles() != panel.frame_cycles()) {
    bench.fail("panel frame is not " + std::to_string(panel.frame_lines) + " lines of " +
               std::to_string(LINE_CYCLES) + " cycles");
  }
}

void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) bench.step();
}

uint64_t vsync_at(const Bench& bench, uint64_t first_vsync, uint32_t frame) {
  return first_vsync + uint64_t(frame) * bench.frame_cycles();
}

// ===========================================================================
// Line checks
// ===========================================================================
bool line_is(const Frame& seen, uint32_t row, const EyeResult* want, uint32_t line) {
  for (uint32_t x = 0; x < seen.width; ++x) {
    if (seen.at(x, row) != (want != nullptr ? want->at(x, line) : 0u)) return false;
  }
  return true;
}

uint32_t channels_alike(const Frame& seen, uint32_t row, const EyeResult& other, uint32_t line) {
  uint32_t alike = 0;
  for (uint32_t x = 0; x < seen.width; ++x) {
    for (uint32_t shift = 0; shift < 30; shift += 10) {
      alike += ((seen.at(x, row) ^ other.at(x, line)) >> shift & 1023u) == 0 ? 1 : 0;
    }
  }
  return alike;
}

// A line that is neither its frame's nor black, named by the model line of
// any frame that it resembles most
void report_stray_line(Bench& bench, const std::vector<FrameResult>& images, const Frame& seen,
                       int eye, uint32_t frame, uint32_t line) {
  uint32_t best = 0, best_frame = 0, best_line = 0;
  for (uint32_t other = 0; other < images.size(); ++other) {
    for (uint32_t row = 0; row < images[other].eye[eye].height; ++row) {
      const uint32_t alike = channels_alike(seen, line, images[other].eye[eye], row);
      if (alike > best) {
        best = alike;
        best_frame = other;
        best_line = row;
      }
    }
  }
  const uint32_t own = channels_alike(seen, line, images[frame].eye[eye], line);
  const uint32_t channels = ACTIVE_WIDTH * NUM_CHANNELS;
  std::printf("%sframe %u line %u: %u of %u channels equal its own line, %u equal line %u of "
              "frame %u\n",
              eye_name(eye).c_str(), frame, line, own, channels, best, best_line, best_frame);
  const std::string where =
      eye_name(eye) + "frame " + std::to_string(frame) + " line " + std::to_string(line);
  if (best == channels && best_frame != frame) {
    bench.check(false, where + " carries line " + std::to_string(best_line) + " of frame " +
                           std::to_string(best_frame));
  } else {
    bench.check(false, where + " is neither its own line nor black");
  }
}

// ===========================================================================
// Frames with a buffer of their own and held reads
// ===========================================================================
// Every frame takes a buffer of its own texels, submitted two lines before
// its vsync, and the last frame's successor starts disabled. The per-eye
// counters are read in the blanking line of every frame, after the last beat
// of the last active line, and cleared, so each count belongs to one frame.
// Every line of every frame must be its own frame's model line or black, with
// the black lines equal to UNDERFLOW_LINES. A black last line of a band that
// no earlier abandonment covers abandons it and the band after it, so that
// band must be black too. A frame whose vsync follows every hold of it and of
// the frames before it by DRAIN_CYCLES must be exact.
void run_held_frames(Bench& bench, Scenario sc, const Panel& panel, uint32_t frames,
                     const HoldPlan& plan) {
  sc = late_panel(sc, panel, frames);
  start_panel(bench, sc, panel);
  const uint64_t first_vsync = vsync_cycle(bench, 0);
  auto vsync = [&](uint32_t frame) { return vsync_at(bench, first_vsync, frame); };

  // Buffers by frame
  std::vector<EyeBuffer> buffers(frames, bench.frame_config(0).buffer);
  for (uint32_t frame = 1; frame < frames; ++frame) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      EyeBuffer& buffer = buffers[frame];
      buffer.base[eye] += frame * BUFFER_STEP;
      write_buffer(bench.mem(), buffer.base[eye], buffer.pitch, buffer.format, buffer.width,
                   buffer.height, Pattern::RANDOM, sc.eye[eye].seed + 1000 * frame);
    }
  }
  bench.set_frame_adjust([=](uint32_t frame, FrameConfig& config) {
    config.buffer = buffers[std::min(frame, frames - 1)];
  });

  // Model images, each line told apart from the same line of every other frame
  std::vector<FrameResult> images;
  for (uint32_t frame = 0; frame < frames; ++frame) images.push_back(bench.model_frame(frame));
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t line = 0; line < panel.active_lines; ++line) {
      for (uint32_t frame = 0; frame < frames; ++frame) {
        const EyeResult& image = images[frame].eye[eye];
        bool black = true;
        for (uint32_t x = 0; x < ACTIVE_WIDTH; ++x) black = black && image.at(x, line) == 0;
        if (black) {
          bench.fail(eye_name(eye) + "line " + std::to_string(line) + " of frame " +
                     std::to_string(frame) + " is black in the model");
        }
        for (uint32_t other = 0; other < frame; ++other) {
          bool same = true;
          for (uint32_t x = 0; x < ACTIVE_WIDTH; ++x) {
            same = same && image.at(x, line) == images[other].eye[eye].at(x, line);
          }
          if (same) {
            bench.fail(eye_name(eye) + "line " + std::to_string(line) + " is the same in frames " +
                       std::to_string(other) + " and " + std::to_string(frame) + " of the model");
          }
        }
      }
    }
  }

  // Holds, each from its frame's vsync
  const std::vector<TileHold> holds = plan(bench, images);
  for (const TileHold& hold : holds) {
    if (hold.frame == 0 || hold.frame >= frames) bench.fail("a hold outside frames 1 and on");
    bench.mem().add_hold(AxiHoldRange{hold.tile, hold.bytes, hold.until, vsync(hold.frame)});
  }
  auto must_be_exact = [&](uint32_t frame) {
    for (const TileHold& hold : holds) {
      if (hold.frame <= frame && hold.until + DRAIN_CYCLES > vsync(frame)) return false;
    }
    return true;
  };
  bench.mem().set_beat_log(true);
  if (bench.cycle() >= vsync(0)) bench.fail("the holds were set up after the first vsync");

  // Frames, with the counters read and cleared in each blanking line
  std::vector<std::array<EyeCounts, NUM_EYES>> counts(frames);
  for (uint32_t frame = 0; frame < frames; ++frame) {
    const uint64_t next = vsync(frame + 1);
    run_to(bench, next - SUBMIT_BEFORE);
    if (frame + 1 < frames) {
      submit_buffer(bench, buffers[frame + 1], BUFFER_ID + frame + 1);
    } else {
      bench.stop_engine();
    }
    if (bench.cycle() > next - LINE_CYCLES + COUNT_AFTER) {
      bench.fail("buffer of frame " + std::to_string(frame + 1) + " submitted late");
    }
    run_to(bench, next - LINE_CYCLES + COUNT_AFTER);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      EyeCounts& eye_counts = counts[frame][eye];
      eye_counts.underflow = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
      eye_counts.abandoned = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET));
      eye_counts.sent = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET));
    }
    const uint32_t timing_errors = bench.read_reg(BAT_TIMING_ERRORS_OFFSET);
    bench.check(timing_errors == 0, "frame " + std::to_string(frame) + ": TIMING_ERRORS " +
                                        std::to_string(timing_errors) + ", expected 0");
    bench.write_reg(BAT_COUNTER_CLEAR_OFFSET, 1);
    if (bench.cycle() >= next) {
      bench.fail("counters of frame " + std::to_string(frame) + " cleared after its end");
    }
  }
  run_to(bench, vsync(frames) + 64);

  // Lines, counters and abandonments by frame
  uint32_t exact_frames = 0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const std::vector<Frame>& seen = bench.display().frames(eye);
    bench.check(seen.size() == frames, eye_name(eye) + "received " + std::to_string(seen.size()) +
                                           " whole frames, expected " + std::to_string(frames));
    for (uint32_t frame = 0; frame < std::min<size_t>(frames, seen.size()); ++frame) {
      const std::string where = eye_name(eye) + "frame " + std::to_string(frame);
      const EyeResult& image = images[frame].eye[eye];
      std::vector<bool> black(panel.active_lines, false);
      std::string black_lines;
      uint32_t blacks = 0;
      for (uint32_t line = 0; line < panel.active_lines; ++line) {
        if (line_is(seen[frame], line, &image, line)) continue;
        if (line_is(seen[frame], line, nullptr, line)) {
          black[line] = true;
          ++blacks;
          black_lines += " " + std::to_string(line);
          continue;
        }
        report_stray_line(bench, images, seen[frame], eye, frame, line);
      }

      // Abandonments, two bands each time
      uint32_t abandoned = 0;
      std::vector<bool> band_abandoned(panel.bands() + 1, false);
      for (uint32_t band = 0; band < panel.bands(); ++band) {
        const uint32_t last = band * BAND_LINES + BAND_LINES - 1;
        if (!black[last] || band_abandoned[band]) continue;
        band_abandoned[band] = band_abandoned[band + 1] = true;
        abandoned += 2;
        for (uint32_t line = last + 1; line < std::min(last + 1 + BAND_LINES, panel.active_lines);
             ++line) {
          bench.check(black[line], where + " line " + std::to_string(line) +
                                       " is not black, though band " + std::to_string(band) +
                                       " was incomplete at line " + std::to_string(last));
        }
      }

      const EyeCounts& got = counts[frame][eye];
      const bool exact = must_be_exact(frame);
      if (exact && eye == 0) ++exact_frames;
      std::printf("%s: black lines [%s ], UNDERFLOW_LINES %u, ABANDONED_BANDS %u (expected %u), "
                  "LINES_SENT %u%s\n",
                  where.c_str(), black_lines.c_str(), got.underflow, got.abandoned, abandoned,
                  got.sent, exact ? ", must be exact" : "");
      bench.check(got.underflow == blacks, where + ": UNDERFLOW_LINES " +
                                               std::to_string(got.underflow) + ", " +
                                               std::to_string(blacks) + " black lines seen");
      bench.check(got.abandoned == abandoned, where + ": ABANDONED_BANDS " +
                                                  std::to_string(got.abandoned) + ", expected " +
                                                  std::to_string(abandoned));
      bench.check(got.sent == panel.active_lines,
                  where + ": LINES_SENT " + std::to_string(got.sent) + ", expected " +
                      std::to_string(panel.active_lines));
      bench.check(!exact || blacks == 0, where + " has black lines after the late reads drained");
    }
  }
  std::printf("%u of %u frames held to exact lines\n", exact_frames, frames);
  bench.check(must_be_exact(frames - 1), "the last frame is not held to exact lines");

  // The reads that were held, and the frame starts they crossed
  std::printf("%llu bursts held, %llu behind a held one of the same ID\n",
              (unsigned long long)bench.mem().held_bursts(),
              (unsigned long long)bench.mem().bursts_behind_hold());
  bench.check(bench.mem().held_bursts() != 0, "no read was held");
  bench.check_protocol();
}

// Held bursts of one hold, with the frame starts between their issue and the
// return of their last beat
struct HeldReads {
  uint32_t bursts = 0;
  uint32_t crossed = 0;
  uint64_t first_return = ~0ull;
  uint64_t last_return = 0;
};

HeldReads held_reads(Bench& bench, const TileHold& hold, uint64_t first_vsync) {
  HeldReads result;
  const uint64_t from = vsync_at(bench, first_vsync, hold.frame);
  for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
    if (read.cycle < from || read.cycle >= hold.until) continue;
    const uint64_t end = read.addr + uint64_t(read.beats) * AxiMem::BEAT_BYTES;
    if (end <= hold.tile || read.addr >= hold.tile + hold.bytes) continue;
    ++result.bursts;
    for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
      if (beat.cycle <= read.cycle || beat.addr != read.addr) continue;
      result.first_return = std::min(result.first_return, beat.cycle);
      result.last_return = std::max(result.last_return, beat.cycle);
      uint32_t crossed = 0;
      for (uint32_t frame = hold.frame + 1; vsync_at(bench, first_vsync, frame) <= beat.cycle;
           ++frame) {
        if (vsync_at(bench, first_vsync, frame) > read.cycle) ++crossed;
      }
      result.crossed = std::max(result.crossed, crossed);
      break;
    }
  }
  return result;
}

// ===========================================================================
// Band of frame 1 returning K frame starts late
// ===========================================================================
// Holds the tiles that band 1 of frame 1 is the first to read, on both eyes,
// from the vsync of frame 1 until return_after cycles after the vsync of
// frame 1 + K
HoldPlan late_band_plan(uint32_t late, uint64_t return_after, uint64_t& first_vsync,
                        std::vector<TileHold>& planned) {
  return [=, &first_vsync, &planned](Bench& bench, const std::vector<FrameResult>& images) {
    first_vsync = vsync_cycle(bench, 0);
    const uint64_t until = vsync_at(bench, first_vsync, LATE_FRAME + late) + return_after;
    const FrameConfig config = bench.frame_config(LATE_FRAME);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const std::vector<uint64_t> tiles =
          band_first_tiles(config, images[LATE_FRAME].eye[eye], eye, LATE_BAND);
      if (tiles.empty()) bench.fail("band " + std::to_string(LATE_BAND) + " reads no new tile");
      const uint32_t bytes = images[LATE_FRAME].eye[eye].tile_bytes;
      for (uint64_t tile : tiles) planned.push_back(TileHold{eye, LATE_FRAME, tile, bytes, until});
      std::printf("%s%zu tiles first read by band %u of frame %u held to vsync + %llu of frame "
                  "%u\n",
                  eye_name(eye).c_str(), tiles.size(), LATE_BAND, LATE_FRAME,
                  (unsigned long long)return_after, LATE_FRAME + late);
    }
    return planned;
  };
}

// Every held read of frame 1 returns return_after or more cycles after the
// vsync of frame 1 + K, having crossed K frame starts. Band 0 of frame 1
// completes, so its lines are exact, and band 1 is black. Gives the cycle of
// the last held beat returned.
uint64_t check_late_band(Bench& bench, const Panel& panel, const std::vector<TileHold>& planned,
                         uint64_t first_vsync, uint32_t late, uint64_t return_after) {
  const uint64_t late_vsync = vsync_at(bench, first_vsync, LATE_FRAME + late);
  uint64_t last_return = 0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    HeldReads eye_reads;
    for (const TileHold& hold : planned) {
      if (hold.eye != eye) continue;
      const HeldReads reads = held_reads(bench, hold, first_vsync);
      eye_reads.bursts += reads.bursts;
      eye_reads.crossed = std::max(eye_reads.crossed, reads.crossed);
      eye_reads.first_return = std::min(eye_reads.first_return, reads.first_return);
      eye_reads.last_return = std::max(eye_reads.last_return, reads.last_return);
    }
    last_return = std::max(last_return, eye_reads.last_return);
    std::printf("%s%u reads held, returned from vsync + %lld to vsync + %lld of frame %u\n",
                eye_name(eye).c_str(), eye_reads.bursts,
                (long long)eye_reads.first_return - (long long)late_vsync,
                (long long)eye_reads.last_return - (long long)late_vsync, LATE_FRAME + late);
    bench.check(eye_reads.bursts != 0 && eye_reads.crossed == late &&
                    eye_reads.first_return >= late_vsync + return_after,
                eye_name(eye) + "the reads of band " + std::to_string(LATE_BAND) +
                    " did not all return after " + std::to_string(late) + " frame starts");

    // Bands of the late frame up to its late band
    const std::vector<Frame>& seen = bench.display().frames(eye);
    if (seen.size() <= LATE_FRAME) continue;
    const FrameResult image = bench.model_frame(LATE_FRAME);
    for (uint32_t line = 0; line < std::min(panel.active_lines, (LATE_BAND + 1) * BAND_LINES);
         ++line) {
      const bool band_late = line / BAND_LINES == LATE_BAND;
      bench.check(line_is(seen[LATE_FRAME], line, band_late ? nullptr : &image.eye[eye], line),
                  eye_name(eye) + "line " + std::to_string(line) + " of frame " +
                      std::to_string(LATE_FRAME) + " is not " + (band_late ? "black" : "exact"));
    }
  }
  return last_return;
}

// The tiles that band 1 of frame 1 is the first to read return 200 cycles
// after the vsync of frame 1 + K. Band 0 completes, so lines 0 to 3 of frame
// 1 are exact and lines 4 to 7 black. With K = 2 the reads return in the
// frame of the same parity as frame 1, and with K = 3 in the frame after it.
// Frames 1 + K + 1 and 1 + K + 2 follow the return by more than DRAIN_CYCLES.
void test_late_band_reads(Bench& bench, Scenario sc, uint32_t late) {
  if (late < 1 || late > 3) bench.fail("the band returns one to three frame starts late");
  const uint32_t frames = LATE_FRAME + late + 3;
  uint64_t first_vsync = 0;
  std::vector<TileHold> planned;
  run_held_frames(bench, sc, SHORT_PANEL, frames,
                  late_band_plan(late, RETURN_AFTER, first_vsync, planned));
  check_late_band(bench, SHORT_PANEL, planned, first_vsync, late, RETURN_AFTER);
}

// ===========================================================================
// Bands abandoned while a frame waits for its parity's work
// ===========================================================================
// On the tall panel the tiles that band 1 of frame 1 is the first to read
// return in the middle of line 4 of frame 3. Frame 3 shares the parity of
// frame 1, so its rendering cannot start before that return. Band 0 is then
// incomplete when line 3 begins, bands 0 and 1 are abandoned and black,
// rendering goes on at band 2, and no tile that bands 0 and 1 alone read is
// fetched. A band from band 2 on must be exact when its first line starts
// EXACT_AFTER or more after the last held read returned, which holds bands 4
// to 7. Frame 4 must be exact.
void test_late_abandon_reads(Bench& bench, Scenario sc) {
  static_assert(WAIT_RETURN_AFTER > (FIRST_ACTIVE + BAND_LINES) * LINE_CYCLES,
                "the held reads return before line 4 of the waiting frame starts");
  const uint32_t late = 2;
  const uint32_t wait_frame = LATE_FRAME + late;
  const uint32_t frames = wait_frame + 2;
  uint64_t first_vsync = 0;
  std::vector<TileHold> planned;
  run_held_frames(bench, sc, TALL_PANEL, frames,
                  late_band_plan(late, WAIT_RETURN_AFTER, first_vsync, planned));
  const uint64_t last_return =
      check_late_band(bench, TALL_PANEL, planned, first_vsync, late, WAIT_RETURN_AFTER);

  // Bands held to exact lines
  const uint64_t wait_vsync = vsync_at(bench, first_vsync, wait_frame);
  const uint32_t resume_band = 2;
  std::vector<bool> must_be_exact(TALL_PANEL.bands(), false);
  uint32_t exact_bands = 0;
  for (uint32_t band = resume_band; band < TALL_PANEL.bands(); ++band) {
    const uint64_t first_line =
        wait_vsync + uint64_t(FIRST_ACTIVE + band * BAND_LINES) * LINE_CYCLES;
    must_be_exact[band] = first_line >= last_return + EXACT_AFTER;
    exact_bands += must_be_exact[band] ? 1 : 0;
  }
  std::printf("last held read returned at vsync + %lld of frame %u, %u bands of it held exact\n",
              (long long)last_return - (long long)wait_vsync, wait_frame, exact_bands);
  bench.check(exact_bands != 0, "no band of frame " + std::to_string(wait_frame) +
                                    " starts late enough after the held reads to be exact");

  // Waiting frame by band. Bands 0 and 1 are abandoned before its rendering
  // can start, so no tile that they alone read is fetched.
  const FrameResult image = bench.model_frame(wait_frame);
  const FrameConfig wait_config = bench.frame_config(wait_frame);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const std::vector<std::set<uint64_t>> tiles = band_tiles(wait_config, image.eye[eye], eye);
    std::set<uint64_t> abandoned_only;
    for (uint32_t band = 0; band < resume_band; ++band) {
      for (uint64_t tile : tiles[band]) {
        bool later = false;
        for (uint32_t other = resume_band; other < tiles.size(); ++other) {
          later = later || tiles[other].count(tile) != 0;
        }
        if (!later) abandoned_only.insert(tile);
      }
    }
    const uint64_t tile_bytes = image.eye[eye].tile_bytes;
    const std::set<uint64_t>& frame_tiles = image.eye[eye].tiles;
    uint64_t first_read = 0;
    uint32_t abandoned_reads = 0;
    for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
      if (read.cycle < wait_vsync) continue;
      const uint64_t end = read.addr + uint64_t(read.beats) * AxiMem::BEAT_BYTES;
      auto overlaps = [&](const std::set<uint64_t>& set) {
        auto tile = set.lower_bound(read.addr >= tile_bytes ? read.addr - tile_bytes + 1 : 0);
        return tile != set.end() && *tile < end;
      };
      if (first_read == 0 && overlaps(frame_tiles)) first_read = read.cycle;
      if (overlaps(abandoned_only)) ++abandoned_reads;
    }
    std::printf("%sfirst texel read of frame %u at vsync + %lld, %u reads of the %zu tiles that "
                "bands 0 and 1 alone read\n",
                eye_name(eye).c_str(), wait_frame,
                first_read != 0 ? (long long)(first_read - wait_vsync) : -1ll, abandoned_reads,
                abandoned_only.size());
    bench.check(!abandoned_only.empty(), eye_name(eye) + "bands 0 and 1 of frame " +
                                             std::to_string(wait_frame) +
                                             " read no tile that later bands do not");
    bench.check(abandoned_reads == 0, eye_name(eye) + "frame " + std::to_string(wait_frame) +
                                          " fetched tiles of bands 0 and 1 after abandoning them");

    const std::vector<Frame>& seen = bench.display().frames(eye);
    if (seen.size() <= wait_frame) continue;
    std::string outcome;
    for (uint32_t band = 0; band < TALL_PANEL.bands(); ++band) {
      uint32_t exact = 0, black = 0;
      for (uint32_t line = band * BAND_LINES; line < (band + 1) * BAND_LINES; ++line) {
        exact += line_is(seen[wait_frame], line, &image.eye[eye], line) ? 1 : 0;
        black += line_is(seen[wait_frame], line, nullptr, line) ? 1 : 0;
      }
      outcome += exact == BAND_LINES ? " exact" : black == BAND_LINES ? " black" : " mixed";
      const std::string where = eye_name(eye) + "band " + std::to_string(band) + " of frame " +
                                std::to_string(wait_frame);
      if (band < resume_band) {
        bench.check(black == BAND_LINES,
                    where + " is not black, though its rendering waited past line 3");
      } else if (must_be_exact[band]) {
        bench.check(exact == BAND_LINES, where + " is not exact, though its first line starts " +
                                             std::to_string(EXACT_AFTER) +
                                             " cycles or more after the held reads returned");
      }
    }
    std::printf("%sframe %u by band:%s\n", eye_name(eye).c_str(), wait_frame, outcome.c_str());
  }
}

// ===========================================================================
// Seeded late reads
// ===========================================================================
// Each of frames 1 to 12 holds reads with a chance of 1 in 3, and at least
// three of them do. A holding frame holds one or two tiles of its own buffer,
// of either eye, until a random cycle of the frame 0 to 3 frame starts later.
// Three holding frames, chosen at random, are dealt one, two and three frame
// starts. The run goes on until two frames are held to exact lines.
void test_late_read_stress(Bench& bench, Scenario sc, uint64_t seed) {
  std::mt19937_64 rng(seed * 6364136223846793005ull + 1442695040888963407ull);
  const uint64_t frame_cycles = SHORT_PANEL.frame_cycles();

  // Holding frames and the frame starts their reads cross
  std::vector<uint32_t> holding;
  std::uniform_int_distribution<uint32_t> chance(0, HOLD_ONE_IN - 1);
  for (uint32_t frame = 1; frame <= HOLD_FRAMES; ++frame) {
    if (chance(rng) == 0) holding.push_back(frame);
  }
  std::uniform_int_distribution<uint32_t> any_frame(1, HOLD_FRAMES);
  while (holding.size() < 3) {
    const uint32_t frame = any_frame(rng);
    if (std::find(holding.begin(), holding.end(), frame) == holding.end()) {
      holding.push_back(frame);
    }
  }
  std::sort(holding.begin(), holding.end());
  std::vector<uint32_t> crossings = {1, 2, 3};
  std::uniform_int_distribution<uint32_t> any_crossing(0, 3);
  while (crossings.size() < holding.size()) crossings.push_back(any_crossing(rng));
  std::shuffle(crossings.begin(), crossings.end(), rng);
  std::uniform_int_distribution<uint64_t> offset(HOLD_MARGIN, frame_cycles - HOLD_MARGIN);
  std::vector<uint64_t> return_after(holding.size());
  uint64_t last_return = 0;
  for (size_t index = 0; index < holding.size(); ++index) {
    return_after[index] = (holding[index] + crossings[index]) * frame_cycles + offset(rng);
    last_return = std::max(last_return, return_after[index]);
  }
  const uint32_t frames =
      uint32_t((last_return + DRAIN_CYCLES + frame_cycles - 1) / frame_cycles) + EXACT_FRAMES;

  // Tiles held, from the model's footprint of each holding frame
  uint64_t first_vsync = 0;
  std::vector<TileHold> planned;
  run_held_frames(bench, sc, SHORT_PANEL, frames, [&](Bench& b,
                                                      const std::vector<FrameResult>& images) {
    first_vsync = vsync_cycle(b, 0);
    std::uniform_int_distribution<uint32_t> tile_count(1, HOLD_TILES_MAX);
    for (size_t index = 0; index < holding.size(); ++index) {
      const uint32_t frame = holding[index];
      const uint64_t until = first_vsync + return_after[index];
      std::vector<std::pair<int, uint64_t>> all;
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        for (uint64_t tile : images[frame].eye[eye].tiles) all.push_back({eye, tile});
      }
      if (all.size() < HOLD_TILES_MAX) {
        b.fail("frame " + std::to_string(frame) + " reads fewer tiles than it holds");
      }
      std::shuffle(all.begin(), all.end(), rng);
      const uint32_t count = tile_count(rng);
      for (uint32_t pick = 0; pick < count; ++pick) {
        const int eye = all[pick].first;
        planned.push_back(
            TileHold{eye, frame, all[pick].second, images[frame].eye[eye].tile_bytes, until});
        std::printf("frame %u: eye %d tile 0x%llx held to vsync + %llu of frame %u\n", frame,
                    eye, (unsigned long long)all[pick].second,
                    (unsigned long long)(return_after[index] % frame_cycles),
                    uint32_t(return_after[index] / frame_cycles));
      }
    }
    return planned;
  });

  // Frame starts crossed by the reads that were held
  std::set<uint32_t> crossed;
  for (const TileHold& hold : planned) {
    const HeldReads reads = held_reads(bench, hold, first_vsync);
    std::printf("frame %u: eye %d tile 0x%llx, %u reads held, %u frame starts crossed\n",
                hold.frame, hold.eye, (unsigned long long)hold.tile, reads.bursts, reads.crossed);
    if (reads.bursts != 0) crossed.insert(reads.crossed);
  }
  std::string list;
  for (uint32_t count : crossed) list += " " + std::to_string(count);
  std::printf("held reads crossed [%s ] frame starts\n", list.c_str());
  for (uint32_t count = 1; count <= 3; ++count) {
    bench.check(crossed.count(count) != 0,
                "no held read crossed " + std::to_string(count) + " frame starts");
  }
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
bool run_late_read_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                        int argc, char** argv) {
  if (test == "late_band_reads") {
    test_late_band_reads(bench, scenario, uint32_t(plus_value(argc, argv, "+late=", 2)));
  } else if (test == "late_abandon_reads") {
    test_late_abandon_reads(bench, scenario);
  } else if (test == "late_read_stress") {
    test_late_read_stress(bench, scenario, seed);
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
