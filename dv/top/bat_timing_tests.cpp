// =============================================================================
// bat_timing_tests.cpp: frame-start and pair-split timing runs
// =============================================================================

#include "bat_timing_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "bat_regs.h"

namespace bat {

namespace {

// ===========================================================================
// Pair split rule
// ===========================================================================
// Written from the Interface Specification, section 9.11, apart from the
// model: the nonzero-weight texels of both pixels of a pair, in any valid
// channel, span more than 4 texels in x or in y. Both pixels of a pair lie in
// one block, so they share the validity of each channel.
bool pair_split(const EyeResult& result, uint32_t x, uint32_t y) {
  bool split = false;
  for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
    int64_t x_lo = INT64_MAX, x_hi = INT64_MIN, y_lo = INT64_MAX, y_hi = INT64_MIN;
    bool valid = true;
    for (uint32_t pixel = x; pixel < x + 2; ++pixel) {
      const ChannelSample& sample =
          result.samples[(size_t(y) * result.width + pixel) * NUM_CHANNELS + channel];
      valid = valid && sample.valid;
      int64_t u0 = int64_t(std::floor(sample.u / 256.0));
      int64_t v0 = int64_t(std::floor(sample.v / 256.0));
      x_lo = std::min(x_lo, u0);
      y_lo = std::min(y_lo, v0);
      x_hi = std::max(x_hi, u0 + ((sample.u & 255) != 0 ? 1 : 0));
      y_hi = std::max(y_hi, v0 + ((sample.v & 255) != 0 ? 1 : 0));
    }
    split = split || (valid && (x_hi - x_lo >= 4 || y_hi - y_lo >= 4));
  }
  return split;
}

// ===========================================================================
// Slow start of a frame
// ===========================================================================
// Slices 0 to 2 latch back to back at t_vsync + 9, 114 and 219, and slice 3
// is due at t_vsync + 300. Every read accepted from the vsync until the
// release cycle returns at that cycle, so no mesh row arrives and no eye can
// walk a pixel of band 0 before it. Slice 2's matrix replaces slice 0's only
// once both eyes have moved on to slice 1, so slice 3 cannot latch before
// then, and bands 0 and 1 must still show slice 0's pose.
//
// The plain run releases the reads 2,500 cycles after the vsync, well before
// active line 0. The abandon run releases them 50 cycles after the pulse of
// line 3, so band 0 is incomplete at its last line and bands 0 and 1 are
// abandoned (section 8.5), and rendering goes on at band 2 of slice 1.
constexpr uint32_t SLOW_FRAMES        = 3;
constexpr uint32_t CHAINED_SLICES     = 3;
constexpr uint64_t HOMOGRAPHY_SPACING = 105;
constexpr uint64_t DUE_MARGIN         = 8;
constexpr uint64_t SLICE3_DUE         = 300;
constexpr uint64_t HOLD_END           = 322;
constexpr uint64_t PLAIN_RELEASE      = 2500;
constexpr uint64_t ABANDON_AFTER_LINE = 3;
constexpr uint64_t ABANDON_SLACK      = 50;
constexpr uint64_t PROBE_AFTER_HOLD   = 80;
constexpr uint64_t PROBE_BEFORE       = 60;
constexpr uint32_t LEAD0_PAST_LINE    = 1600;
constexpr uint32_t ABANDONED_LINES    = 8;

class SlowStart {
 public:
  SlowStart(Bench& bench, const Scenario& scenario, uint64_t seed, bool abandon, bool one_eye);
  void run();
  void check();

 private:
  struct FrameProbe {
    uint64_t vsync = 0;
    uint64_t release = 0;
    uint64_t early_probe = 0;      // cycle of the LATCHES read past the hold
    uint64_t late_probe = 0;       // cycle of the LATCHES read before the release
    uint32_t early_latches = ~0u;
    uint32_t late_latches = ~0u;
    uint64_t beats_at_vsync = 0;
    uint64_t beats_before_release = 0;
    uint64_t bursts_at_vsync = 0;
    uint64_t bursts_before_release = 0;
    uint32_t outstanding_at_vsync = 0;
    uint32_t outstanding_before_release = 0;
    uint64_t last_accept = 0;          // last burst accepted before the vsync
    bool beats_at_vsync_taken = false;
    bool before_release_taken = false;
  };

  uint64_t vsync(uint32_t frame) const { return first_vsync_ + frame * bench_.frame_cycles(); }
  uint64_t latch_cycle(uint32_t frame, uint32_t slice) const {
    return vsync(frame) + FIRST_LATCH_CYCLE + slice * HOMOGRAPHY_SPACING;
  }
  uint64_t time_of(uint64_t cycle) const { return cycle - time_offset_; }
  uint64_t line_pulse(uint32_t frame, uint32_t line) const {
    return vsync(frame) + uint64_t(sc_.timing.first_active_line + line) * sc_.timing.line_cycles;
  }

  void stage_motion(const bat_pose_t& pose);
  void push_stamped(uint64_t timestamp);
  void service();
  void watch_memory();

  Bench& bench_;
  Scenario sc_;
  bool abandon_ = false;
  uint32_t slices_ = 0;
  uint64_t first_vsync_ = 0;
  uint64_t seen_vsync_ = 0;
  uint64_t time_offset_ = 0;
  std::vector<std::vector<bat_pose_t>> poses_;
  std::vector<FrameProbe> probes_;
  uint32_t stall_frame_ = 0;
  uint32_t pushed_ = 0;
  bool motion_staged_ = false;
  bool stopped_ = false;
  uint32_t late_pushes_ = 0;
  uint64_t bursts_seen_ = 0;
  uint64_t last_accept_ = 0;
};

SlowStart::SlowStart(Bench& bench, const Scenario& scenario, uint64_t seed, bool abandon,
                     bool one_eye)
    : bench_(bench), sc_(scenario), abandon_(abandon) {
  // Without a mesh eye 1 does not render, holds no slice and sends black lines
  if (one_eye) sc_.eye[1].mesh_valid = false;
  const PanelTiming& timing = sc_.timing;
  slices_ = (timing.active_height + sc_.slice_lines - 1) / sc_.slice_lines;
  sc_.latch_lead0 = timing.first_active_line * timing.line_cycles + LEAD0_PAST_LINE;
  sc_.latch_lead = uint32_t((timing.first_active_line + CHAINED_SLICES * sc_.slice_lines) *
                                timing.line_cycles -
                            SLICE3_DUE);
  sc_.frames = SLOW_FRAMES;

  // Memory within the latency range of the targets, reordered on odd seeds
  sc_.memory.latency_min = 300;
  sc_.memory.latency_max = 600;
  sc_.memory.reorder = (seed & 1) != 0;
  sc_.pose_first = 1 + uint32_t(seed * 7) % 32;
}

void SlowStart::run() {
  const PanelTiming& timing = sc_.timing;
  bench_.build(sc_);
  bench_.release_reset();
  bench_.steps(4);
  bench_.program();
  bench_.start_display();
  bench_.set_watchdog((SLOW_FRAMES + 3) * bench_.frame_cycles() + 20000);
  first_vsync_ = bench_.first_vsync_cycle();
  time_offset_ = bench_.cycle() - bench_.time_base();

  // Due cycles of the first four slices
  for (uint32_t slice = 0; slice <= CHAINED_SLICES; ++slice) {
    uint64_t due = latch_delay(timing.first_active_line, slice, sc_.slice_lines,
                               timing.line_cycles, slice == 0 ? sc_.latch_lead0 : sc_.latch_lead);
    uint64_t limit = slice < CHAINED_SLICES ? FIRST_LATCH_CYCLE + slice * HOMOGRAPHY_SPACING
                                            : HOLD_END;
    std::printf("slice %u: due %llu cycles after the vsync\n", slice, (unsigned long long)due);
    if (due > limit) bench_.fail("slice leads do not bring slices 0 to 3 ahead of the hold");
  }
  std::printf("LATCH_LEAD0 %u, LATCH_LEAD %u, %u slices of %u lines, line period %u, "
              "latency %u to %u, reorder %d, reads released %s\n",
              sc_.latch_lead0, sc_.latch_lead, slices_, sc_.slice_lines, timing.line_cycles,
              sc_.memory.latency_min, sc_.memory.latency_max, sc_.memory.reorder,
              abandon_ ? "50 cycles after the pulse of active line 3" : "2,500 cycles after the vsync");

  // A pose of its own for every slice
  const auto& set = bench_.pose_set();
  uint32_t next = sc_.pose_first;
  poses_.assign(SLOW_FRAMES, std::vector<bat_pose_t>(slices_));
  for (auto& frame : poses_) {
    for (auto& pose : frame) {
      if (next >= set.size()) next = 1;
      pose = set[next++];
    }
  }
  bench_.set_frame_poses(poses_);

  probes_.assign(SLOW_FRAMES, FrameProbe());
  for (uint32_t frame = 0; frame < SLOW_FRAMES; ++frame) {
    FrameProbe& probe = probes_[frame];
    probe.vsync = vsync(frame);
    probe.release = abandon_ ? line_pulse(frame, ABANDON_AFTER_LINE) + ABANDON_SLACK
                             : probe.vsync + PLAIN_RELEASE;
    probe.early_probe = probe.vsync + HOLD_END + PROBE_AFTER_HOLD;
    probe.late_probe = (abandon_ ? line_pulse(frame, ABANDON_AFTER_LINE) : probe.release) -
                       PROBE_BEFORE;
  }
  bench_.mem().set_stall(probes_[0].vsync, probes_[0].release);

  while (bench_.display().frames(0).size() < SLOW_FRAMES ||
         bench_.display().frames(1).size() < SLOW_FRAMES ||
         bench_.display().vsync_count() < SLOW_FRAMES + 1) {
    service();
    uint64_t vsyncs = bench_.display().vsync_count();
    uint64_t cycle = bench_.cycle();
    watch_memory();
    bench_.step();
    if (vsyncs == 0 && bench_.display().vsync_count() == 1) seen_vsync_ = cycle;
  }
  bench_.steps(64);
}

void SlowStart::watch_memory() {
  uint64_t now = bench_.cycle();
  if (bench_.mem().bursts() != bursts_seen_) {
    bursts_seen_ = bench_.mem().bursts();
    last_accept_ = now - 1;
  }
  for (FrameProbe& probe : probes_) {
    if (!probe.beats_at_vsync_taken && now >= probe.vsync) {
      probe.beats_at_vsync = bench_.mem().beats();
      probe.bursts_at_vsync = bench_.mem().bursts();
      probe.outstanding_at_vsync = bench_.mem().outstanding();
      probe.last_accept = last_accept_;
      probe.beats_at_vsync_taken = true;
    }
    if (!probe.before_release_taken && now + 1 >= probe.release) {
      probe.beats_before_release = bench_.mem().beats();
      probe.bursts_before_release = bench_.mem().bursts();
      probe.outstanding_before_release = bench_.mem().outstanding();
      probe.before_release_taken = true;
    }
  }

  // The next frame's window, once this one has passed
  if (stall_frame_ + 1 < SLOW_FRAMES && now > probes_[stall_frame_].release) {
    ++stall_frame_;
    bench_.mem().set_stall(probes_[stall_frame_].vsync, probes_[stall_frame_].release);
  }
}

void SlowStart::stage_motion(const bat_pose_t& pose) {
  bench_.stage_motion(pose);
}

void SlowStart::push_stamped(uint64_t timestamp) {
  bench_.write_reg(BAT_POSE_TIME_LO_OFFSET, uint32_t(timestamp));
  bench_.write_reg(BAT_POSE_TIME_HI_OFFSET, uint32_t(timestamp >> 32));
  bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  ++pushed_;
  motion_staged_ = false;
}

void SlowStart::service() {
  uint64_t now = bench_.cycle();
  if (!stopped_ && bench_.display().vsync_count() >= SLOW_FRAMES) {
    bench_.stop_engine();
    stopped_ = true;
  }

  // Latch count past the hold and just before the reads come back
  for (FrameProbe& probe : probes_) {
    if (probe.early_latches == ~0u && now >= probe.early_probe) {
      probe.early_latches = bench_.read_reg(BAT_LATCHES_OFFSET);
      probe.early_probe = now;
    }
    if (probe.late_latches == ~0u && now >= probe.late_probe) {
      probe.late_latches = bench_.read_reg(BAT_LATCHES_OFFSET);
      probe.late_probe = now;
    }
  }

  // Poses in latch order. The chained poses of a frame go in after the last
  // latch of the frame before, due a few cycles ahead of their latches, and
  // each later pose once LATCHES shows the latch before it.
  uint32_t total = SLOW_FRAMES * slices_;
  if (pushed_ >= total) return;
  uint32_t latches = bench_.read_reg(BAT_LATCHES_OFFSET);
  uint32_t frame = pushed_ / slices_;
  uint32_t slice = pushed_ % slices_;
  if (slice == 0) {
    if (latches < pushed_) return;
    for (uint32_t chained = 0; chained < CHAINED_SLICES && chained < slices_; ++chained) {
      stage_motion(poses_[frame][chained]);
      push_stamped(time_of(latch_cycle(frame, chained)) - DUE_MARGIN);
    }
    if (bench_.cycle() + DUE_MARGIN >= vsync(frame)) {
      bench_.check(false, "chained poses of frame " + std::to_string(frame) + " pushed after its vsync");
    }
    return;
  }
  if (slice < CHAINED_SLICES) return;
  if (latches > pushed_) {
    ++late_pushes_;
    bench_.check(false, "pose of frame " + std::to_string(frame) + " slice " +
                            std::to_string(slice) + " pushed after its latch");
    ++pushed_;
    motion_staged_ = false;
    return;
  }
  if (!motion_staged_) {
    stage_motion(poses_[frame][slice]);
    motion_staged_ = true;
    return;
  }
  if (latches == pushed_) push_stamped(bench_.time_base());
}

void SlowStart::check() {
  const PanelTiming& timing = sc_.timing;
  // The black lines of the abandon run are checked line by line below
  if (!abandon_) bench_.compare_frames(0, SLOW_FRAMES, false);
  bench_.check_protocol();
  bench_.check(seen_vsync_ == first_vsync_, "first vsync seen in cycle " +
                                                std::to_string(seen_vsync_) + ", expected " +
                                                std::to_string(first_vsync_));

  // Slice 0 held until the eyes move on, seen as the latch count
  for (uint32_t frame = 0; frame < SLOW_FRAMES; ++frame) {
    const FrameProbe& probe = probes_[frame];
    uint32_t want = frame * slices_ + CHAINED_SLICES;
    std::string name = "frame " + std::to_string(frame);
    std::printf("%s: vsync %llu, reads released at %llu, LATCHES %u at +%llu and %u at +%llu, "
                "expected %u, %llu bursts held\n",
                name.c_str(), (unsigned long long)probe.vsync, (unsigned long long)probe.release,
                probe.early_latches, (unsigned long long)(probe.early_probe - probe.vsync),
                probe.late_latches, (unsigned long long)(probe.late_probe - probe.vsync), want,
                (unsigned long long)(probe.bursts_before_release - probe.bursts_at_vsync));
    bench_.check(probe.early_latches == want,
                 name + ": LATCHES " + std::to_string(probe.early_latches) + " past the hold, expected " +
                     std::to_string(want));
    bench_.check(probe.late_latches == want,
                 name + ": LATCHES " + std::to_string(probe.late_latches) +
                     " before the reads return, expected " + std::to_string(want));
    bench_.check(probe.late_probe + PROBE_BEFORE / 2 < probe.release,
                 name + ": the late LATCHES read ended too close to the release");
    // Reads of the frame before may still return, none accepted since the vsync
    uint64_t held = probe.bursts_before_release - probe.bursts_at_vsync;
    std::printf("%s: %u reads outstanding at the vsync, the last accepted in cycle %llu, %llu beats "
                "returned before the release, %u reads outstanding then\n",
                name.c_str(), probe.outstanding_at_vsync, (unsigned long long)probe.last_accept,
                (unsigned long long)(probe.beats_before_release - probe.beats_at_vsync),
                probe.outstanding_before_release);
    bench_.check(probe.outstanding_before_release >= held,
                 name + ": a read accepted after the vsync returned before the release cycle");
    bench_.check(probe.bursts_before_release > probe.bursts_at_vsync,
                 name + ": no read was issued between the vsync and the release");
  }

  // The test can fail: slice 2's pose in place of slice 0's changes bands 0 and 1
  for (uint32_t frame = 0; frame < SLOW_FRAMES; ++frame) {
    FrameConfig config = bench_.frame_config(frame);
    FrameResult right = bench_.model().render(config);
    config.slice_pose[0] = config.slice_pose[2];
    FrameResult wrong = bench_.model().render(config);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (!sc_.eye[eye].mesh_valid) continue;
      uint32_t differ = 0;
      for (uint32_t y = 0; y < sc_.slice_lines; ++y) {
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          differ += right.eye[eye].at(x, y) != wrong.eye[eye].at(x, y);
        }
      }
      std::printf("frame %u eye %d: %u pixels of slice 0 change with slice 2's pose\n", frame, eye,
                  differ);
      bench_.check(differ > 0, "slice 0 and slice 2 poses give the same pixels");
    }
  }

  // Black lines, in the same place on both eyes
  uint32_t want_black = abandon_ ? ABANDONED_LINES : 0;
  for (uint32_t frame = 0; frame < SLOW_FRAMES; ++frame) {
    FrameResult model = bench_.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (bench_.display().frames(eye).size() <= frame) continue;
      const Frame& seen = bench_.display().frames(eye)[frame];
      std::string lines;
      uint32_t black = 0, wrong = 0;
      for (uint32_t y = 0; y < timing.active_height; ++y) {
        bool exact = true, dark = true;
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          exact = exact && seen.at(x, y) == model.eye[eye].at(x, y);
          dark = dark && seen.at(x, y) == 0;
        }
        bool expect_black = y < want_black && sc_.eye[eye].mesh_valid;
        if (dark && !exact) {
          ++black;
          lines += " " + std::to_string(y);
        }
        if (expect_black ? !(dark && !exact) : !exact) ++wrong;
      }
      std::printf("frame %u eye %d: %u black lines%s%s\n", frame, eye, black, black ? ":" : "",
                  lines.c_str());
      bench_.check(wrong == 0, "frame " + std::to_string(frame) + " eye " + std::to_string(eye) +
                                   ": " + std::to_string(wrong) + " lines differ from lines 0 to " +
                                   std::to_string(want_black) + " black and the rest exact");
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
  expect(BAT_LATCHES_OFFSET, uint64_t(SLOW_FRAMES) * slices_, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect(BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect(BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    uint64_t all = 0, kept = 0, model = 0;
    for (uint32_t frame = 0; frame < SLOW_FRAMES; ++frame) {
      FrameResult result = bench_.model_frame(frame);
      all += split_pairs(result.eye[eye], 0, timing.active_height);
      kept += split_pairs(result.eye[eye], want_black, timing.active_height);
      model += result.eye[eye].step_stalls;
    }
    bench_.check(model == all, prefix + "model step stalls " + std::to_string(model) +
                                   " differ from the split rule, " + std::to_string(all));
    uint32_t stalls = bench_.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET));
    std::printf("%sSTEP_STALLS %u, split rule %llu over every line, %llu past the black lines\n",
                prefix.c_str(), stalls, (unsigned long long)all, (unsigned long long)kept);
    if (abandon_) {
      // Pairs of the abandoned bands may or may not have been walked
      bench_.check(stalls >= kept && stalls <= all, prefix + "STEP_STALLS outside the split rule's bounds");
    } else {
      bench_.check(stalls == all, prefix + "STEP_STALLS differs from the split rule");
    }
    bool renders = sc_.eye[eye].mesh_valid;
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET),
           renders ? uint64_t(SLOW_FRAMES) * want_black : 0, prefix + "UNDERFLOW_LINES");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET),
           renders && abandon_ ? 2ull * SLOW_FRAMES : 0, prefix + "ABANDONED_BANDS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), uint64_t(SLOW_FRAMES) * timing.active_height,
           prefix + "LINES_SENT");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 0, prefix + "FILL_ERRORS");
  }

  // Status bits and the interrupt line
  uint32_t events = BAT_IRQ_FRAME_START;
  if (abandon_) events |= BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1 | BAT_IRQ_BAND_ABANDON;
  expect(BAT_IRQ_STATUS_OFFSET, events, "IRQ_STATUS");
  uint32_t enabled = bench_.read_reg(BAT_IRQ_ENABLE_OFFSET);
  bench_.step();
  bench_.check(bench_.irq() == ((events & enabled) != 0), "irq does not follow IRQ_STATUS");
  bench_.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  expect(BAT_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS after W1C");
  bench_.step();
  bench_.check(!bench_.irq(), "irq high with IRQ_STATUS clear");
  bench_.check(late_pushes_ == 0, std::to_string(late_pushes_) + " poses pushed too late");
}


// ===========================================================================
// Early vsync while a homography is computed
// ===========================================================================
// Slices 0 to 2 latch back to back at t_vsync + 9, 114 and 219. In frame 1 an
// early vsync comes 50 cycles after slice 2's latch, while its homography is
// computed, and the frame start abandons that computation (Interface
// Specification, section 8.3), so slice 0 of the new frame latches at its own
// cycle 9. The new frame's second pose is stamped 30 cycles after the vsync:
// a slice 0 latch that waited for the old computation to end at + 54 would
// take it instead of the first. Frames 0, the new frame and the one after it
// are checked.
constexpr uint32_t EV_FRAMES       = 4;     // frame 1 is cut short
constexpr uint32_t EV_CUT_FRAME    = 1;
constexpr uint64_t EV_CUT_AFTER    = 50;    // cycles after slice 2's latch
constexpr uint64_t EV_SECOND_STAMP = 30;    // cycles after the early vsync
constexpr uint32_t EV_LEAD_PAST    = 400;

class EarlyVsyncInHomography {
 public:
  EarlyVsyncInHomography(Bench& bench, const Scenario& scenario);
  void run();
  void check();

 private:
  struct Chained {
    uint32_t first_latch;    // latch index of the group's slice 0
    uint32_t gate;           // latches that must have fired before the push
    uint64_t vsync;          // its frame's vsync
    uint64_t stamps[CHAINED_SLICES];
    bool pushed = false;
  };

  uint64_t time_of(uint64_t cycle) const { return cycle - time_offset_; }
  uint32_t frame_of_latch(uint32_t latch) const;
  void service();
  void stage_motion(const bat_pose_t& pose);
  void push_stamped(uint64_t timestamp);

  Bench& bench_;
  Scenario sc_;
  uint32_t slices_ = 0;
  uint64_t vsync_[EV_FRAMES] = {};
  uint64_t cut_ = 0;
  uint64_t time_offset_ = 0;
  std::vector<bat_pose_t> poses_;          // by latch index
  std::vector<Chained> chained_;
  std::vector<bool> is_chained_;
  uint32_t total_latches_ = 0;
  uint32_t pushed_ = 0;
  bool motion_staged_ = false;
  bool stopped_ = false;
  uint32_t late_pushes_ = 0;
  uint64_t seen_first_vsync_ = 0;
};

EarlyVsyncInHomography::EarlyVsyncInHomography(Bench& bench, const Scenario& scenario)
    : bench_(bench), sc_(scenario) {
  const PanelTiming& timing = sc_.timing;
  slices_ = (timing.active_height + sc_.slice_lines - 1) / sc_.slice_lines;
  sc_.latch_lead0 = timing.first_active_line * timing.line_cycles + LEAD0_PAST_LINE;
  sc_.latch_lead = (timing.first_active_line + (CHAINED_SLICES - 1) * sc_.slice_lines) *
                       timing.line_cycles -
                   uint32_t(FIRST_LATCH_CYCLE + (CHAINED_SLICES - 1) * HOMOGRAPHY_SPACING) +
                   EV_LEAD_PAST;
  sc_.frames = EV_FRAMES;
}

uint32_t EarlyVsyncInHomography::frame_of_latch(uint32_t latch) const {
  // Frame 1 has only its chained latches before the cut
  if (latch < slices_) return 0;
  if (latch < slices_ + CHAINED_SLICES) return 1;
  return 2 + (latch - slices_ - CHAINED_SLICES) / slices_;
}

void EarlyVsyncInHomography::run() {
  bench_.build(sc_);
  bench_.release_reset();
  bench_.steps(4);
  bench_.program();
  bench_.start_display();
  bench_.set_watchdog((EV_FRAMES + 3) * bench_.frame_cycles() + 20000);
  time_offset_ = bench_.cycle() - bench_.time_base();

  vsync_[0] = bench_.first_vsync_cycle();
  vsync_[1] = vsync_[0] + bench_.frame_cycles();
  cut_ = vsync_[1] + FIRST_LATCH_CYCLE + (CHAINED_SLICES - 1) * HOMOGRAPHY_SPACING + EV_CUT_AFTER;
  vsync_[2] = cut_;
  vsync_[3] = cut_ + bench_.frame_cycles();
  total_latches_ = 3 * slices_ + CHAINED_SLICES;
  std::printf("LATCH_LEAD0 %u, LATCH_LEAD %u, early vsync in cycle %llu, %llu cycles after the "
              "vsync of frame 1\n",
              sc_.latch_lead0, sc_.latch_lead, (unsigned long long)cut_,
              (unsigned long long)(cut_ - vsync_[1]));

  // A pose of its own for every latch, and the chained stamps of each frame
  const auto& set = bench_.pose_set();
  uint32_t next = sc_.pose_first;
  poses_.resize(total_latches_);
  for (auto& pose : poses_) {
    if (next >= set.size()) next = 1;
    pose = set[next++];
  }
  is_chained_.assign(total_latches_, false);
  for (uint32_t frame = 0; frame < EV_FRAMES; ++frame) {
    Chained group;
    group.first_latch = frame == 0 ? 0 : frame == 1 ? slices_ : slices_ + CHAINED_SLICES + (frame - 2) * slices_;
    group.vsync = vsync_[frame];
    // The new frame's poses go in with frame 1's, as no push may meet the cut
    group.gate = frame == 2 ? slices_ : group.first_latch;
    for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
      uint64_t latch = vsync_[frame] + FIRST_LATCH_CYCLE + slice * HOMOGRAPHY_SPACING;
      group.stamps[slice] = time_of(latch) - DUE_MARGIN;
      is_chained_[group.first_latch + slice] = true;
    }
    if (frame == 2) group.stamps[1] = time_of(cut_ + EV_SECOND_STAMP);
    chained_.push_back(group);
  }

  while (bench_.display().frames(0).size() < EV_FRAMES - 1 ||
         bench_.display().frames(1).size() < EV_FRAMES - 1 ||
         bench_.display().vsync_count() < EV_FRAMES + 1) {
    if (bench_.cycle() == cut_) {
      bench_.display().expect_restart();
      bench_.display().force_vsync();
    } else if (bench_.cycle() + 40 < cut_ || bench_.cycle() > cut_ + 4) {
      service();
    }
    uint64_t vsyncs = bench_.display().vsync_count();
    uint64_t cycle = bench_.cycle();
    bench_.step();
    if (vsyncs == 0 && bench_.display().vsync_count() == 1) seen_first_vsync_ = cycle;
  }
  bench_.steps(64);
}

void EarlyVsyncInHomography::stage_motion(const bat_pose_t& pose) {
  bench_.stage_motion(pose);
}

void EarlyVsyncInHomography::push_stamped(uint64_t timestamp) {
  bench_.write_reg(BAT_POSE_TIME_LO_OFFSET, uint32_t(timestamp));
  bench_.write_reg(BAT_POSE_TIME_HI_OFFSET, uint32_t(timestamp >> 32));
  bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  ++pushed_;
  motion_staged_ = false;
}

void EarlyVsyncInHomography::service() {
  if (!stopped_ && bench_.display().vsync_count() >= EV_FRAMES) {
    bench_.stop_engine();
    stopped_ = true;
  }
  if (pushed_ >= total_latches_) return;
  uint32_t latches = bench_.read_reg(BAT_LATCHES_OFFSET);

  // Chained groups go in once every latch before them has fired, ahead of
  // their vsync. The groups of frames 1 and 2 go in together.
  if (is_chained_[pushed_]) {
    for (Chained& group : chained_) {
      if (group.pushed || group.first_latch != pushed_ || latches < group.gate) continue;
      for (uint32_t slice = 0; slice < CHAINED_SLICES; ++slice) {
        stage_motion(poses_[pushed_]);
        push_stamped(group.stamps[slice]);
      }
      group.pushed = true;
      if (bench_.cycle() + DUE_MARGIN >= group.vsync) {
        bench_.check(false, "chained poses of latch " + std::to_string(group.first_latch) +
                                " pushed after their vsync");
      }
    }
    return;
  }
  if (latches > pushed_) {
    ++late_pushes_;
    bench_.check(false, "pose of latch " + std::to_string(pushed_) + " pushed after its latch");
    ++pushed_;
    motion_staged_ = false;
    return;
  }
  if (!motion_staged_) {
    stage_motion(poses_[pushed_]);
    motion_staged_ = true;
    return;
  }
  if (latches == pushed_) push_stamped(bench_.time_base());
}

void EarlyVsyncInHomography::check() {
  const PanelTiming& timing = sc_.timing;
  bench_.check_protocol();
  bench_.check(seen_first_vsync_ == vsync_[0], "first vsync seen in cycle " +
                                                   std::to_string(seen_first_vsync_));

  // Frames 0, 2 and 3, each with the poses of its own latches
  uint32_t first_latch[EV_FRAMES] = {0, slices_, slices_ + CHAINED_SLICES,
                                     2 * slices_ + CHAINED_SLICES};
  uint64_t stalls[NUM_EYES] = {};
  uint32_t received = 0;
  for (uint32_t frame = 0; frame < EV_FRAMES; ++frame) {
    if (frame == EV_CUT_FRAME) continue;
    FrameConfig config = bench_.frame_config(0);
    config.slice_pose.assign(poses_.begin() + first_latch[frame],
                             poses_.begin() + first_latch[frame] + slices_);
    FrameResult want = bench_.model().render(config);
    FrameConfig late = config;
    late.slice_pose[0] = late.slice_pose[1];
    FrameResult wrong = bench_.model().render(late);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      std::string name = "frame " + std::to_string(frame) + " eye " + std::to_string(eye);
      stalls[eye] += split_pairs(want.eye[eye], 0, timing.active_height);
      if (bench_.display().frames(eye).size() <= received) {
        bench_.check(false, name + " was not received");
        continue;
      }
      const Frame& seen = bench_.display().frames(eye)[received];
      uint32_t mismatches = 0, apart = 0;
      for (uint32_t y = 0; y < timing.active_height; ++y) {
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          mismatches += seen.at(x, y) != want.eye[eye].at(x, y);
          if (y < sc_.slice_lines) apart += want.eye[eye].at(x, y) != wrong.eye[eye].at(x, y);
        }
      }
      std::printf("%s: %u pixel mismatches, %u pixels of slice 0 change with slice 1's pose\n",
                  name.c_str(), mismatches, apart);
      bench_.check(mismatches == 0, name + ": " + std::to_string(mismatches) + " pixel mismatches");
      if (frame == EV_CUT_FRAME + 1) bench_.check(apart > 0, name + ": slices 0 and 1 give the same pixels");
    }
    ++received;
  }

  auto expect = [&](uint32_t addr, uint64_t want, const std::string& name) {
    uint32_t got = bench_.read_reg(addr);
    std::printf("%s %u\n", name.c_str(), got);
    bench_.check(got == want, name + " is " + std::to_string(got) + ", expected " + std::to_string(want));
  };
  expect(BAT_FRAMES_OFFSET, bench_.display().vsync_count(), "FRAMES");
  expect(BAT_LATCHES_OFFSET, total_latches_, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect(BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect(BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0, prefix + "UNDERFLOW_LINES");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0, prefix + "ABANDONED_BANDS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET), stalls[eye], prefix + "STEP_STALLS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), uint64_t(EV_FRAMES - 1) * timing.active_height,
           prefix + "LINES_SENT");
  }
  bench_.check(late_pushes_ == 0, std::to_string(late_pushes_) + " poses pushed too late");
}

// ===========================================================================
// Vsync without a line-start pulse
// ===========================================================================
// The display drives disp_vsync alone at the start of each frame. The vsync
// still starts display line 0 (Interface Specification, section 8.1), so
// LINE_PERIOD read after the pulse of line 1 is one line period, and active
// line 0 begins at its line start after the pulse of display line
// FIRST_ACTIVE. An engine that took the vsync for no line start would count
// one line less and send every line a line period late.
constexpr uint32_t ALONE_FRAMES       = 3;
constexpr uint64_t PERIOD_READ_AFTER  = 10;
constexpr uint64_t FIRST_BEAT_WITHIN  = 100;

void test_vsync_alone(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.frames = ALONE_FRAMES;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.display().set_vsync_alone(true);
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);

  uint64_t line_beats = timing.active_width / BAT_PIX_PER_CLK;
  uint64_t frame_beats = line_beats * timing.active_height;
  std::vector<uint64_t> first_beat(ALONE_FRAMES, 0);
  std::vector<uint32_t> period(ALONE_FRAMES, 0);
  std::vector<uint64_t> period_read(ALONE_FRAMES, 0);
  bool stopped = false;
  while (bench.display().frames(0).size() < ALONE_FRAMES ||
         bench.display().frames(1).size() < ALONE_FRAMES ||
         bench.display().vsync_count() < ALONE_FRAMES + 1) {
    uint64_t now = bench.cycle();
    bool read = false;
    for (uint32_t frame = 0; frame < ALONE_FRAMES && !read; ++frame) {
      uint64_t line1 = bench.first_vsync_cycle() + frame * bench.frame_cycles() + timing.line_cycles;
      if (period[frame] == 0 && now >= line1 + PERIOD_READ_AFTER) {
        period[frame] = bench.read_reg(BAT_LINE_PERIOD_OFFSET);
        period_read[frame] = now - line1;
        read = true;
      }
    }
    if (read) continue;
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= ALONE_FRAMES) {
      bench.stop_engine();
      stopped = true;
    }
    uint64_t beats = bench.display().beats(0);
    uint64_t cycle = bench.cycle();
    bench.step();
    for (uint32_t frame = 0; frame < ALONE_FRAMES; ++frame) {
      uint64_t beat = frame * frame_beats;
      if (beat >= beats && beat < bench.display().beats(0)) first_beat[frame] = cycle;
    }
  }
  bench.steps(64);

  bench.compare_frames(0, ALONE_FRAMES, false);
  bench.check_counters(ALONE_FRAMES);
  bench.check_protocol();
  for (uint32_t frame = 0; frame < ALONE_FRAMES; ++frame) {
    uint64_t pulse = bench.first_vsync_cycle() + frame * bench.frame_cycles() +
                     uint64_t(timing.first_active_line) * timing.line_cycles;
    std::string name = "frame " + std::to_string(frame);
    std::printf("%s: LINE_PERIOD %u read %llu cycles after the pulse of line 1, first beat of "
                "active line 0 %lld cycles after its pulse\n",
                name.c_str(), period[frame], (unsigned long long)period_read[frame],
                (long long)(first_beat[frame] - pulse));
    bench.check(period[frame] == timing.line_cycles,
                name + ": LINE_PERIOD " + std::to_string(period[frame]) + " after line 1");
    bench.check(first_beat[frame] >= pulse + 3 && first_beat[frame] < pulse + FIRST_BEAT_WITHIN,
                name + ": active line 0 did not begin at its line start");
  }
}

// ===========================================================================
// W1C of FRAME_START around the frame start
// ===========================================================================
// FRAME_START is set in the frame-start cycle, the cycle after the vsync
// pulse. A write of 1 to the bit with its access phase in that cycle leaves
// the bit set (Interface Specification, sections 5.6 and 12), a write in the
// cycle before is followed by the event, and only a write in the cycle after
// clears it. Frame 1 is used, so the bit is already set from frame 0.
constexpr uint32_t W1C_FRAMES = 2;
constexpr uint32_t W1C_FRAME  = 1;
constexpr uint64_t W1C_READ   = 20;

void test_w1c_at_frame_start(Bench& bench, Scenario sc, int offset) {
  sc.frames = W1C_FRAMES;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);

  uint64_t frame_start = bench.first_vsync_cycle() + W1C_FRAME * bench.frame_cycles() + 1;
  uint64_t access = uint64_t(int64_t(frame_start) + offset);
  bool stays = offset <= 0;
  uint32_t before = 0, after = 0;
  bool written = false, read = false, stopped = false;
  while (bench.display().frames(0).size() < W1C_FRAMES ||
         bench.display().frames(1).size() < W1C_FRAMES ||
         bench.display().vsync_count() < W1C_FRAMES + 1) {
    uint64_t now = bench.cycle();
    if (!written && now + 1 == access) {
      bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_FRAME_START);
      written = true;
      continue;
    }
    if (!written && now + 40 == access) {
      before = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
      continue;
    }
    if (!written && now + 1 > access) bench.fail("the W1C setup cycle was missed");
    if (written && !read && now >= frame_start + W1C_READ) {
      after = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
      read = true;
      continue;
    }
    if (now + 60 < access || now > access + 4) bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= W1C_FRAMES) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  bench.steps(64);

  std::printf("W1C of FRAME_START in cycle %llu, frame start %llu: IRQ_STATUS 0x%03x before, "
              "0x%03x after, FRAME_START expected %s\n",
              (unsigned long long)access, (unsigned long long)frame_start, before, after,
              stays ? "set" : "clear");
  bench.check((before & BAT_IRQ_FRAME_START) != 0, "FRAME_START not set by frame 0");
  bench.check(((after & BAT_IRQ_FRAME_START) != 0) == stays,
              std::string("FRAME_START ") + (stays ? "cleared" : "left set") + " by the W1C");
  bench.compare_frames(0, W1C_FRAMES, false);
  bench.check_counters(W1C_FRAMES);
  bench.check_protocol();
}

// ===========================================================================
// Submission or mesh swap in the frame-start cycle
// ===========================================================================
// A second buffer is submitted, or a second mesh requested for eye 0, with
// the access phase of SUB_SUBMIT or MESH_SWAP placed relative to the frame
// start of frame 1, the cycle after its vsync pulse. A request in that cycle
// stays pending for the frame start of frame 2 (Interface Specification,
// section 12), and one in the cycle before is taken by frame 1. The second
// buffer has the size and render pose of the first and other texels, and the
// second mesh other cells and distortion, so the pixels tell them apart.
constexpr uint32_t SWITCH_FRAMES     = 3;
constexpr uint32_t SWITCH_FRAME      = 1;
constexpr uint32_t FIRST_ID          = 0x1234;
constexpr uint32_t SECOND_ID         = 0x2345;
constexpr uint64_t SECOND_BASE_SHIFT = 0x4000000ull;
constexpr uint64_t SECOND_SEED       = 5000;
constexpr uint64_t SECOND_MESH_BASE  = 0x3000800000ull;
constexpr uint64_t STATUS_READ_DELAY = 20;
constexpr uint64_t QUIET_AROUND      = 40;

enum class Switch { SUBMIT, MESH_SWAP };

void test_at_frame_start(Bench& bench, Scenario sc, int offset, Switch kind) {
  const bool mesh = kind == Switch::MESH_SWAP;
  const char* request = mesh ? "MESH_SWAP" : "SUB_SUBMIT";
  sc.frames = SWITCH_FRAMES;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();

  // Second buffer or mesh, staged well before frame 1
  FrameConfig base = bench.frame_config(0);
  EyeBuffer second = base.buffer;
  EyeConfig second_eye = base.eye[0];
  if (mesh) {
    const MeshParams& params = bench.mesh_set().at("barrel32_ca");
    const PanelTiming& timing = sc.timing;
    second_eye.mesh_base = SECOND_MESH_BASE;
    second_eye.mesh_cell_log2 = params.cell_log2;
    second_eye.mesh_stride = mesh_stride(timing.active_width, params.cell_log2);
    write_mesh(bench.mem(), second_eye.mesh_base, second_eye.mesh_stride, timing.active_width,
               timing.active_height, params, timing.active_width / 2.0, timing.active_width / 2.0,
               timing.active_height / 2.0);
  } else {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      second.base[eye] = base.buffer.base[eye] + SECOND_BASE_SHIFT;
      write_buffer(bench.mem(), second.base[eye], second.pitch, second.format, second.width,
                   second.height, Pattern::RANDOM, sc.eye[eye].seed + SECOND_SEED);
    }
    bench.write_reg(BAT_SUB_ID_OFFSET, SECOND_ID);
    bench.write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(second.base[0]));
    bench.write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(second.base[0] >> 32));
    bench.write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(second.base[1]));
    bench.write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(second.base[1] >> 32));
  }

  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);

  uint64_t pulse = bench.first_vsync_cycle() + SWITCH_FRAME * bench.frame_cycles();
  uint64_t frame_start = pulse + 1;
  uint64_t access = uint64_t(int64_t(frame_start) + offset);
  uint32_t taken_by = offset < 0 ? SWITCH_FRAME : SWITCH_FRAME + 1;
  std::printf("frame %u: vsync pulse in cycle %llu, frame start %llu, %s access in cycle %llu, "
              "taken from frame %u\n",
              SWITCH_FRAME, (unsigned long long)pulse, (unsigned long long)frame_start, request,
              (unsigned long long)access, taken_by);

  // The mesh registers are staged once frame 0 has copied the first mesh
  auto stage_mesh = [&]() {
    bench.write_reg(BAT_EYE_REG(0, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(second_eye.mesh_base));
    bench.write_reg(BAT_EYE_REG(0, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(second_eye.mesh_base >> 32));
    bench.write_reg(BAT_EYE_REG(0, BAT_EYE_MESH_STRIDE_OFFSET), second_eye.mesh_stride);
    bench.write_reg(BAT_EYE_REG(0, BAT_EYE_MESH_CELL_OFFSET), second_eye.mesh_cell_log2 - 4);
  };

  bool stopped = false, requested = false, status_read = false, staged = !mesh;
  uint32_t status = 0, current = 0;
  uint64_t seen_pulse = 0;
  uint64_t first_pulse = bench.first_vsync_cycle();
  while (bench.display().frames(0).size() < SWITCH_FRAMES ||
         bench.display().frames(1).size() < SWITCH_FRAMES ||
         bench.display().vsync_count() < SWITCH_FRAMES + 1) {
    if (!staged && bench.cycle() > first_pulse + STATUS_READ_DELAY) {
      stage_mesh();
      staged = true;
      continue;
    }
    if (!requested && bench.cycle() + 1 == access) {
      bench.write_reg(mesh ? BAT_EYE_REG(0, BAT_EYE_MESH_SWAP_OFFSET) : BAT_SUB_SUBMIT_OFFSET,
                      mesh ? BAT_MESH_SWAP_REQUEST_MASK : 1);
      requested = true;
      continue;
    }
    if (!requested && bench.cycle() + 1 > access) bench.fail("the request's setup cycle was missed");
    if (!status_read && bench.cycle() >= frame_start + STATUS_READ_DELAY) {
      status = bench.read_reg(BAT_STATUS_OFFSET);
      current = bench.read_reg(BAT_CURRENT_ID_OFFSET);
      status_read = true;
      continue;
    }
    if (bench.cycle() + QUIET_AROUND < access || bench.cycle() > access + QUIET_AROUND) {
      bench.service_poses();
    }
    if (!stopped && bench.display().vsync_count() >= SWITCH_FRAMES) {
      bench.stop_engine();
      stopped = true;
    }
    uint64_t vsyncs = bench.display().vsync_count();
    uint64_t cycle = bench.cycle();
    bench.step();
    if (vsyncs == 0 && bench.display().vsync_count() == 1) seen_pulse = cycle;
  }
  bench.steps(64);

  // Frame 1's pulse follows from frame 0's, which no APB transfer overlaps
  bench.check(seen_pulse == first_pulse, "vsync of frame 0 seen in cycle " + std::to_string(seen_pulse) +
                                             ", expected " + std::to_string(first_pulse));

  // State after frame 1's start
  bool early = taken_by == SWITCH_FRAME;
  std::printf("after frame %u start: STATUS 0x%08x, CURRENT_ID 0x%08x\n", SWITCH_FRAME, status, current);
  if (mesh) {
    bench.check(((status & BAT_STATUS_MESH_SWAP_PENDING0_MASK) != 0) == !early,
                "STATUS mesh swap pending of eye 0 after the frame start differs");
  } else {
    uint32_t pending = (status & BAT_STATUS_SUB_PENDING_MASK) >> BAT_STATUS_SUB_PENDING_SHIFT;
    bench.check(pending == (early ? 0u : 1u),
                "pending submissions after the frame start are " + std::to_string(pending));
    bench.check(current == (BAT_CURRENT_ID_VALID_MASK | (early ? SECOND_ID : FIRST_ID)),
                "CURRENT_ID after the frame start differs");
  }

  // Pixels of each frame from the buffer and mesh it takes, the two apart
  auto expect = [&](uint32_t addr, uint64_t want, const std::string& name) {
    uint32_t got = bench.read_reg(addr);
    std::printf("%s %u\n", name.c_str(), got);
    bench.check(got == want, name + " is " + std::to_string(got) + ", expected " + std::to_string(want));
  };
  uint64_t stalls[NUM_EYES] = {};
  for (uint32_t frame = 0; frame < SWITCH_FRAMES; ++frame) {
    FrameConfig config = bench.frame_config(frame);
    FrameResult first = bench.model().render(config);
    if (mesh) {
      config.eye[0] = second_eye;
    } else {
      config.buffer = second;
    }
    FrameResult other = bench.model().render(config);
    const FrameResult& want = frame >= taken_by ? other : first;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      stalls[eye] += want.eye[eye].step_stalls;
      std::string name = "frame " + std::to_string(frame) + " eye " + std::to_string(eye);
      if (bench.display().frames(eye).size() <= frame) {
        bench.check(false, name + " was not received");
        continue;
      }
      const Frame& seen = bench.display().frames(eye)[frame];
      uint32_t wrong = 0, apart = 0;
      for (uint32_t y = 0; y < sc.timing.active_height; ++y) {
        for (uint32_t x = 0; x < sc.timing.active_width; ++x) {
          wrong += seen.at(x, y) != want.eye[eye].at(x, y);
          apart += first.eye[eye].at(x, y) != other.eye[eye].at(x, y);
        }
      }
      std::printf("%s: %u pixels differ from the %s %s, %u pixels tell the two apart\n",
                  name.c_str(), wrong, frame >= taken_by ? "second" : "first",
                  mesh ? "mesh" : "buffer", apart);
      bench.check(wrong == 0, name + ": " + std::to_string(wrong) + " pixel mismatches");
      if (!mesh || eye == 0) bench.check(apart > 0, name + ": the two give the same pixels");
    }
  }
  bench.check_protocol();

  // Counters
  uint32_t slices = (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
  expect(BAT_FRAMES_OFFSET, bench.display().vsync_count(), "FRAMES");
  expect(BAT_LATCHES_OFFSET, uint64_t(SWITCH_FRAMES) * slices, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect(BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS");
  expect(BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0, prefix + "UNDERFLOW_LINES");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0, prefix + "ABANDONED_BANDS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET), stalls[eye], prefix + "STEP_STALLS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
           uint64_t(SWITCH_FRAMES) * sc.timing.active_height, prefix + "LINES_SENT");
  }

  // The first buffer retires at the frame start that takes the second
  if (mesh) {
    expect(BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID");
    uint32_t final_status = bench.read_reg(BAT_STATUS_OFFSET);
    bench.check((final_status & BAT_STATUS_MESH_SWAP_PENDING0_MASK) == 0, "mesh swap still pending");
  } else {
    expect(BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | SECOND_ID, "final CURRENT_ID");
    expect(BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | FIRST_ID, "RETIRE_ID");
    expect(BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");
    uint32_t irq_status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
    bench.check((irq_status & BAT_IRQ_SUB_RETIRE) != 0, "SUB_RETIRE not set");
  }
}

}  // namespace

// ===========================================================================
// Split pair counts
// ===========================================================================
uint64_t rule_split_pairs(const EyeResult& result, uint32_t first, uint32_t last) {
  uint64_t count = 0;
  if (result.samples.empty()) return 0;
  for (uint32_t y = first; y < last && y < result.height; ++y) {
    for (uint32_t x = 0; x + 1 < result.width; x += 2) count += pair_split(result, x, y);
  }
  return count;
}

uint64_t split_pairs(const EyeResult& result, uint32_t first, uint32_t last) {
  return BAT_PIX_PER_CLK == 1 ? 0 : rule_split_pairs(result, first, last);
}

// ===========================================================================
// Dispatch
// ===========================================================================
bool run_timing_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                     int argc, char** argv) {
  int offset = 0;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+offset=", 8) == 0) offset = std::atoi(argv[i] + 8);
  }
  if (test == "slow_start" || test == "slow_start_abandon" || test == "slow_start_one_eye") {
    SlowStart run(bench, scenario, seed, test == "slow_start_abandon", test == "slow_start_one_eye");
    run.run();
    run.check();
    return true;
  }
  if (test == "submit_at_frame_start") {
    test_at_frame_start(bench, scenario, offset, Switch::SUBMIT);
    return true;
  }
  if (test == "mesh_swap_at_frame_start") {
    test_at_frame_start(bench, scenario, offset, Switch::MESH_SWAP);
    return true;
  }
  if (test == "early_vsync_in_homography") {
    EarlyVsyncInHomography run(bench, scenario);
    run.run();
    run.check();
    return true;
  }
  if (test == "vsync_alone") {
    test_vsync_alone(bench, scenario);
    return true;
  }
  if (test == "w1c_at_frame_start") {
    test_w1c_at_frame_start(bench, scenario, offset);
    return true;
  }
  if (test == "random_split") {
    test_random_split(bench, seed);
    return true;
  }
  return false;
}

}  // namespace bat
