// =============================================================================
// bat_top_tests.cpp: top-level test cases
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <initializer_list>
#include <iterator>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bat_bench.h"
#include "bat_directed_tests.h"
#include "bat_feature_tests.h"
#include "bat_port_tests.h"
#include "bat_gap_tests.h"
#include "bat_geom_ref.h"
#include "bat_late_read_tests.h"
#include "bat_latch_tests.h"
#include "bat_shadow_tests.h"
#include "bat_spec_tests.h"
#include "bat_latch_stall_tests.h"
#include "bat_tag_stress_tests.h"
#include "bat_regs.h"
#include "bat_timing_tests.h"
#include "bat_wait_tests.h"
#include "bat_width_tests.h"

using namespace bat;

namespace bat {
void test_random_config(Bench& bench, uint64_t seed);
}

namespace {

// ===========================================================================
// Small panel
// ===========================================================================
Scenario small_panel() {
  Scenario sc;
  sc.timing.active_width = 128;
  sc.timing.active_height = 64;
  sc.timing.first_active_line = 16;
  sc.timing.frame_lines = 16 + 64 + 4;
  sc.timing.line_cycles = 400;
  sc.timing.pix_per_clk = BAT_PIX_PER_CLK;
  sc.timing.rate_num = 90;
  sc.timing.rate_den = 100;
  sc.timing.stall_percent = 2;
  sc.timing.stall_max = 8;
  sc.slice_lines = 8;
  sc.frame_lead = 2000;
  sc.latch_lead = 2400;
  sc.latch_lead0 = 4000;
  sc.buffer_width = 128;
  sc.buffer_height = 64;
  sc.memory.latency_min = 100;
  sc.memory.latency_max = 100;
  sc.eye[0].seed = 11;
  sc.eye[1].seed = 12;
  sc.eye[0].border_color = (200u << 20) | (100u << 10) | 50u;
  sc.eye[1].border_color = (20u << 20) | (700u << 10) | 1000u;
  return sc;
}

Scenario warped_panel() {
  Scenario sc = small_panel();
  sc.buffer_width = 154;
  sc.buffer_height = 77;
  sc.eye[0].mesh = "barrel16";
  sc.eye[1].mesh = "barrel16_ca";
  sc.eye[0].source_scale = 1.2;
  sc.eye[1].source_scale = 1.0;
  sc.eye[0].seed = 21;
  sc.eye[1].seed = 22;
  sc.eye[1].pattern = Pattern::GRADIENT;
  sc.pose_mode = PoseMode::POSE_SET;
  sc.memory.latency_min = 200;
  sc.memory.latency_max = 200;
  return sc;
}

void start(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
}

void finish(Bench& bench, uint32_t frames, bool error_tiles) {
  bench.compare_frames(0, frames, error_tiles);
  bench.check_counters(frames);
  bench.check_protocol();
}

// ===========================================================================
// Tests
// ===========================================================================
void test_smoke(Bench& bench, Scenario sc) {
  sc.frames = 1;
  start(bench, sc);

  // The identity warp must reproduce every texel, computed here without the model
  if (sc.format != BAT_FMT_RGBA8_UNORM) bench.fail("smoke runs RGBA8 UNORM only");
  FrameResult model = bench.model_frame(0);
  uint32_t identity_errors = 0;
  const FrameConfig config = bench.frame_config(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t y = 0; y < sc.timing.active_height; ++y) {
      for (uint32_t x = 0; x < sc.timing.active_width; ++x) {
        uint64_t addr = FrameModel::tile_address(config.buffer, eye, x, y) + ((y & 3) * 4 + (x & 3)) * 4;
        uint32_t want = 0;
        for (int channel = 0; channel < 3; ++channel) {
          uint32_t linear = bench.mem().read8(addr + channel) * 257u;
          want |= ((linear - (linear >> 10) + 32) >> 6) << (20 - 10 * channel);
        }
        if (model.eye[eye].at(x, y) != want) ++identity_errors;
      }
    }
  }
  bench.check(identity_errors == 0,
              std::to_string(identity_errors) + " model pixels differ from the identity warp");
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);

  // The registered frame start acts in the cycle after the pulse, so a read
  // whose setup phase follows that cycle sees the snapshot
  bench.check(bench.frame_bytes_latency() <= 3,
              "FRAME_BYTES snapshot seen " + std::to_string(bench.frame_bytes_latency()) +
                  " cycles after vsync");
}

void test_first_proof(Bench& bench, Scenario sc) {
  sc.frames = 3;
  start(bench, sc);
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);
}

void test_edges(Bench& bench, Scenario sc) {
  // Eye 0 samples half-texel columns on whole rows, eye 1 the reverse
  sc.buffer_width = 96;
  sc.buffer_height = 48;
  sc.eye[0].shift_x = 0.5;
  sc.eye[0].shift_y = 0.0;
  sc.eye[1].shift_x = 0.0;
  sc.eye[1].shift_y = 0.5;
  sc.eye[0].fade_gain = 65536 / 4;
  sc.eye[1].pattern = Pattern::RANDOM;
  sc.frames = 1;
  start(bench, sc);
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);

  // Both outside and tile-edge samples must have occurred
  FrameResult model = bench.model_frame(0);
  uint32_t outside = 0, edge = 0;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (const auto& sample : model.eye[eye].samples) {
      int32_t x = sample.u >> 8, y = sample.v >> 8;
      if (x < 0 || y < 0 || x + 1 >= int32_t(sc.buffer_width) || y + 1 >= int32_t(sc.buffer_height)) {
        ++outside;
      }
      if (((x & 3) == 3 && (sample.u & 255) != 0) || ((sample.u & 1023) == 0)) ++edge;
    }
  }
  std::printf("edges: %u outside samples, %u tile-edge samples\n", outside, edge);
  bench.check(outside > 0 && edge > 0, "edge scenario did not produce outside and edge samples");
}

void test_multi_frame(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.eye[1].mesh = "barrel32_ca";
  sc.memory.latency_min = 150;
  sc.memory.latency_max = 150;
  sc.frames = 4;
  start(bench, sc);
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);
}

// Runs until both streams are inside a line with reads outstanding, resets the
// engine and the memory together, and starts an ID read setup_delay cycles
// after rst_n rises. The read is held until the synchronized reset is released
// on the third edge, and the first cycle after that release is one more wait
// state, so its access phase waits 3 - setup_delay cycles.
void reset_mid_traffic(Bench& bench, const Scenario& sc, uint32_t setup_delay,
                       uint32_t active_line) {
  uint32_t beats_per_line = sc.timing.active_width / sc.timing.pix_per_clk;
  auto inside_line = [&](int eye) {
    uint32_t beat = bench.display().beat_in_line(eye);
    return beat >= beats_per_line / 4 && beat < beats_per_line * 3 / 4;
  };
  uint64_t limit = bench.cycle() + 3 * bench.frame_cycles();
  while (bench.cycle() < limit) {
    bench.service_poses();
    bench.step();
    if (bench.display().vsync_count() >= 1 &&
        bench.display().display_line() >= sc.timing.first_active_line + active_line &&
        bench.mem().outstanding() > 0 && inside_line(0) && inside_line(1)) {
      break;
    }
  }
  std::printf("reset at cycle %llu with %u reads outstanding, display line %u, beats %u and %u "
              "of %u taken in the current lines\n",
              (unsigned long long)bench.cycle(), bench.mem().outstanding(),
              bench.display().display_line(), bench.display().beat_in_line(0),
              bench.display().beat_in_line(1), beats_per_line);
  bench.check(bench.mem().outstanding() > 0, "no read outstanding when reset was asserted");
  bench.check(inside_line(0) && inside_line(1),
              "a stream was not in the middle of a line at reset");

  // The memory drops its outstanding reads with the engine, so no data of
  // them can return after the reset
  uint64_t beats_before = bench.mem().beats();
  uint64_t bursts_before = bench.mem().bursts();
  bench.assert_reset();
  bench.steps(5);
  bench.check(bench.mem().beats() == beats_before, "read data returned during reset");
  bench.release_reset();
  bench.steps(setup_delay);

  uint32_t id = 0;
  bool ok = bench.try_read(BAT_ID_OFFSET, id);
  uint32_t waits = bench.apb().last_wait_cycles();
  uint32_t expected_waits = 3 - setup_delay;
  std::printf("APB read set up %u cycles after rst_n rose: ID 0x%08x, %s, %u wait cycles, "
              "expected %u\n",
              setup_delay, id, ok ? "OKAY" : "PSLVERR or time-out", waits, expected_waits);
  bench.check(ok, "ID read after reset returned PSLVERR or timed out");
  bench.check(id == BAT_ID_VALUE, "ID read after reset returned the wrong value");
  bench.check(waits == expected_waits, "ID read after reset waited " + std::to_string(waits) +
                                           " cycles, expected " +
                                           std::to_string(expected_waits));
  bench.check(bench.read_reg(BAT_CTRL_OFFSET) == 0, "CTRL not cleared by reset");
  bench.check(bench.read_reg(BAT_FRAMES_OFFSET) == 0, "FRAMES not cleared by reset");
  bench.check(bench.read_reg(BAT_LATCHES_OFFSET) == 0, "LATCHES not cleared by reset");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET)) == 0,
                "eye " + std::to_string(eye) + " LINES_SENT not cleared by reset");
  }

  // Disabled after reset, so nothing is fetched
  bench.steps(64);
  bench.check(bench.mem().bursts() == bursts_before && bench.mem().beats() == beats_before,
              "AXI traffic after reset while disabled");
}

// Fresh programming after a reset, so every frame starts from a cleared engine
void restart(Bench& bench, Scenario& sc, uint32_t frames) {
  bench.display().clear_history();
  bench.mem().clear_counts();
  sc.frames = frames;
  bench.build(sc);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
}

void test_reset(Bench& bench, Scenario sc) {
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 600;
  sc.memory.reorder = true;
  sc.frames = 2;
  start(bench, sc);

  // Read set up in the first cycle after rst_n rises, then in the last cycle
  // of the synchronized reset
  reset_mid_traffic(bench, sc, 0, 20);
  restart(bench, sc, 2);
  reset_mid_traffic(bench, sc, 2, 45);

  // Two whole frames after the reset, bit-exact, with FRAME_BYTES of the first
  // one between the unique tile bytes and 1.25 times them
  restart(bench, sc, 2);
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);
}

void test_mem_random(Bench& bench, Scenario sc) {
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 600;
  sc.memory.reorder = true;
  sc.memory.interleave = true;
  sc.memory.rgap_percent = 10;
  sc.memory.arstall_percent = 20;
  sc.frames = 2;
  start(bench, sc);

  // One failing fill per eye, on a tile the first frame reads
  FrameResult model = bench.model_frame(0);
  uint64_t error_tile[NUM_EYES];
  std::set<uint64_t> tiles;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const auto& read = model.eye[eye].tiles;
    if (read.empty()) bench.fail("model frame reads no tile");
    auto middle = read.begin();
    std::advance(middle, read.size() / 2);
    error_tile[eye] = *middle;
    tiles.insert(*middle);
    bench.mem().add_error(AxiErrorRange{*middle, 64, eye == 0 ? 2u : 3u, -1, 1});
  }
  bench.model().set_error_tiles(tiles);

  bench.run_frames(sc.frames);
  bench.compare_frames(0, 1, true);
  bench.model().set_error_tiles({});
  bench.compare_frames(1, 1, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();

  // Error reporting
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t errors = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET));
    bench.check(errors == 1, "eye " + std::to_string(eye) + " FILL_ERRORS is " +
                                 std::to_string(errors) + ", expected 1");
  }
  uint64_t low = bench.read_reg(BAT_FIRST_ERR_ADDR_LO_OFFSET);
  uint64_t high = bench.read_reg(BAT_FIRST_ERR_ADDR_HI_OFFSET);
  uint64_t addr = (high & BAT_FIRST_ERR_ADDR_HI_ADDR_MASK) << 32 | low;
  bench.check((high & BAT_FIRST_ERR_ADDR_HI_VALID_MASK) != 0, "FIRST_ERR_ADDR not valid");
  bench.check(addr == error_tile[0] || addr == error_tile[1],
              "FIRST_ERR_ADDR does not name a failed tile");
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & BAT_IRQ_FILL_ERROR) != 0, "IRQ_STATUS.FILL_ERROR not set");
  bench.check(bench.irq(), "irq low with FILL_ERROR enabled and set");
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  bench.steps(2);
  bench.check((bench.read_reg(BAT_IRQ_STATUS_OFFSET) & BAT_IRQ_FILL_ERROR) == 0,
              "FILL_ERROR not cleared by W1C");
  bench.check(!bench.irq(), "irq still high after W1C of every bit");
  std::printf("memory: %llu bursts, %u most outstanding\n",
              (unsigned long long)bench.mem().bursts(), bench.mem().max_outstanding());
}

void test_mesh_swap(Bench& bench, Scenario sc) {
  sc.frames = 3;
  start(bench, sc);

  // Request the swap in the middle of frame 0, so frame 1 is the first to use it
  while (!(bench.display().vsync_count() == 1 &&
           bench.display().display_line() >= sc.timing.first_active_line + 30)) {
    bench.service_poses();
    bench.step();
  }
  bench.swap_mesh(0, "barrel32_ca", 0x3000800000ull);
  std::printf("mesh swap of eye 0 requested at display line %u of frame 0\n",
              bench.display().display_line());
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);
  FrameConfig old_mesh = bench.frame_config(1);
  old_mesh.eye[0] = bench.frame_config(0).eye[0];
  bench.check(bench.model().render(old_mesh).eye[0].pixels != bench.model_frame(1).eye[0].pixels,
              "the new mesh changes no pixel of frame 1");
}

void test_early_vsync(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 4;
  start(bench, sc);

  // Early vsync in the middle of frame 1
  while (!(bench.display().vsync_count() == 2 &&
           bench.display().display_line() >= sc.timing.first_active_line + 30)) {
    bench.service_poses();
    bench.step();
  }
  bench.display().expect_restart();
  bench.display().force_vsync();
  bench.step();
  uint64_t restart = bench.cycle() - 1;
  std::printf("early vsync at cycle %llu\n", (unsigned long long)restart);
  bench.schedule_poses(3, restart);

  // Frame 0, then two whole frames after the restart
  bool stopped = false;
  while (bench.display().frames(0).size() < 3 || bench.display().frames(1).size() < 3) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= 4) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  while (bench.display().vsync_count() < 5) bench.step();
  bench.steps(64);

  bench.compare_frames(0, 3, false);
  bench.check_protocol();
  auto expect = [&](uint32_t addr, uint32_t want, const std::string& name) {
    uint32_t got = bench.read_reg(addr);
    bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                                 std::to_string(want));
  };
  expect(BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect(BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect(BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
           "eye " + std::to_string(eye) + " UNDERFLOW_LINES");
  }
}

// ===========================================================================
// Early vsync while bands 0 and 1 are rendered
// ===========================================================================
// The cut lands in the blanking of frame 1, after its slice 0 latch and while
// reads are in flight, so the band 0 and 1 fills of the old frame are still
// queued when the new frame starts rendering into the same buffers.
void test_early_vsync_midband(Bench& bench, Scenario sc, uint64_t seed) {
  const PanelTiming& timing = sc.timing;
  sc.pose_mode = PoseMode::POSE_SET;
  sc.memory.latency_min = 600;
  sc.memory.latency_max = 600;
  sc.frames = 2;
  start(bench, sc);
  uint32_t slices = (timing.active_height + sc.slice_lines - 1) / sc.slice_lines;

  // Cut point in frame 1, drawn from the seed
  while (bench.display().vsync_count() < 2) {
    bench.service_poses();
    bench.step();
  }
  uint64_t cut_vsync = bench.cycle() - 1;
  uint64_t latch0 = cut_vsync + latch_delay(timing.first_active_line, 0, sc.slice_lines,
                                            timing.line_cycles, sc.latch_lead0);
  uint64_t first_line = cut_vsync + uint64_t(timing.first_active_line) * timing.line_cycles;
  uint64_t delay = 100 + (seed * 2654435761ull) % 900;
  uint64_t last_cut = first_line - 100;
  while (bench.cycle() < latch0 + delay ||
         (bench.mem().outstanding() == 0 && bench.cycle() < last_cut)) {
    bench.service_poses();
    bench.step();
  }
  std::printf("early vsync %llu cycles after the slice 0 latch of frame 1, display line %u, "
              "%u reads outstanding\n",
              (unsigned long long)(bench.cycle() - latch0), bench.display().display_line(),
              bench.mem().outstanding());
  if (bench.mem().outstanding() == 0) bench.fail("no read outstanding before the first line");
  if (bench.display().frames(0).size() != 1 || bench.display().frames(1).size() != 1) {
    bench.fail("frame 0 not complete at the cut");
  }
  FrameConfig first_config = bench.frame_config(0);
  FrameConfig cut_config = bench.frame_config(1);

  // Restart, with the pose schedule started again at the new frame
  bench.display().force_vsync();
  bench.step();
  uint64_t restart = bench.cycle() - 1;
  bench.schedule_poses(2, restart);

  // Two whole frames after the restart
  bool stopped = false;
  while (bench.display().frames(0).size() < 3 || bench.display().frames(1).size() < 3) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= 4) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  while (bench.display().vsync_count() < 5) bench.step();
  bench.steps(64);

  // Old-frame data in bands 0 and 1 must show as a difference
  FrameResult cut_model = bench.model().render(cut_config);
  FrameResult new_model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t differing = 0;
    for (uint32_t y = 0; y < 8 && y < timing.active_height; ++y) {
      for (uint32_t x = 0; x < timing.active_width; ++x) {
        if (cut_model.eye[eye].at(x, y) != new_model.eye[eye].at(x, y)) ++differing;
      }
    }
    std::printf("eye %d: %u pixels of bands 0 and 1 differ between the cut and the new frame\n",
                eye, differing);
    bench.check(differing != 0, "eye " + std::to_string(eye) +
                                    ": the cut frame and the new frame agree in bands 0 and 1");
  }

  // Displayed frames against the first frame and the two after the restart
  bench.set_frame_poses(
      {first_config.slice_pose, bench.frame_config(0).slice_pose, bench.frame_config(1).slice_pose});
  bench.compare_frames(0, 3, false);
  bench.check_protocol();
  auto expect = [&](uint32_t addr, uint32_t want, const std::string& name) {
    uint32_t got = bench.read_reg(addr);
    bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                                 std::to_string(want));
  };
  expect(BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect(BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect(BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect(BAT_LATCHES_OFFSET, 3 * slices + 1, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0, prefix + "UNDERFLOW_LINES");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0, prefix + "ABANDONED_BANDS");
    expect(BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), 3 * timing.active_height,
           prefix + "LINES_SENT");
  }
}

void test_pose_in_latch(Bench& bench, Scenario sc, int offset) {
  sc.frames = 1;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);

  // Fill the queue with eight due poses before the first frame
  const auto& poses = bench.pose_set();
  for (int i = 1; i <= 8; ++i) {
    bench.stage_pose(poses[i], 0);
    bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  }
  bench.stage_pose(poses[9], 0);

  // Push a ninth in the cycle of slice 0's latch: the access phase is that cycle
  uint64_t latch = bench.first_vsync_cycle() +
                   latch_delay(sc.timing.first_active_line, 0, sc.slice_lines,
                               sc.timing.line_cycles, sc.latch_lead0);
  uint64_t setup = latch - 1 + offset;
  if (bench.cycle() >= setup) bench.fail("setup overran the latch cycle");
  while (bench.cycle() < setup) bench.step();
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  std::printf("latch expected in cycle %llu, push access in cycle %llu\n",
              (unsigned long long)latch, (unsigned long long)(setup + 1));

  // Slice 0 takes pose 8, slice 1 the pushed pose, the rest keep it
  uint32_t slices = sc.timing.active_height / sc.slice_lines;
  std::vector<bat_pose_t> frame(slices, poses[9]);
  frame[0] = poses[8];
  bench.set_frame_poses({frame});
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  auto expect = [&](uint32_t addr, uint32_t want, const std::string& name) {
    uint32_t got = bench.read_reg(addr);
    bench.check(got == want, name + " is " + std::to_string(got) + ", expected " +
                                 std::to_string(want));
  };
  expect(BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect(BAT_STALE_LATCHES_OFFSET, slices - 2, "STALE_LATCHES");
  expect(BAT_LATCHES_OFFSET, slices, "LATCHES");
}

void test_underflow(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);

  // Hold every read issued over twelve lines of frame 0 until the window ends
  uint64_t from = bench.first_vsync_cycle() +
                  uint64_t(sc.timing.first_active_line + 16) * sc.timing.line_cycles;
  uint64_t to = from + 12ull * sc.timing.line_cycles;
  bench.mem().set_stall(from, to);
  bench.run_frames(sc.frames);

  // Frame 0 lines are exact or black, frame 1 is exact
  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const Frame& seen = bench.display().frames(eye).at(0);
    const EyeResult& want = model.eye[eye];
    uint32_t black = 0, wrong = 0, last_black = 0;
    for (uint32_t y = 0; y < want.height; ++y) {
      bool exact = true, dark = true, model_dark = true;
      for (uint32_t x = 0; x < want.width; ++x) {
        exact = exact && seen.at(x, y) == want.at(x, y);
        dark = dark && seen.at(x, y) == 0;
        model_dark = model_dark && want.at(x, y) == 0;
      }
      if (dark && !model_dark) {
        ++black;
        last_black = y;
      } else if (!exact) {
        ++wrong;
      }
    }
    std::printf("underflow eye %d: %u black lines, last at line %u\n", eye, black, last_black);
    bench.check(wrong == 0, "eye " + std::to_string(eye) + ": " + std::to_string(wrong) +
                                " lines neither exact nor black");
    bench.check(black > 0, "eye " + std::to_string(eye) + ": the stall caused no underflow");
    bench.check(last_black + 8 < want.height,
                "eye " + std::to_string(eye) + ": black lines reach the end of the frame");
    uint32_t counted = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    bench.check(counted == black, "eye " + std::to_string(eye) + " UNDERFLOW_LINES is " +
                                      std::to_string(counted) + ", " + std::to_string(black) +
                                      " black lines seen");
    uint32_t abandoned = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET));
    std::printf("underflow eye %d: ABANDONED_BANDS %u\n", eye, abandoned);
    bench.check(abandoned % 2 == 0, "ABANDONED_BANDS is odd");
  }
  bench.check((bench.read_reg(BAT_IRQ_STATUS_OFFSET) & (BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1)) ==
                  (BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1),
              "UNDERFLOW0 and UNDERFLOW1 not both set");
  bench.compare_frames(1, 1, false);
  bench.check_protocol();
}

// Split rule of the Interface Specification, section 9.11, written apart from
// the model: the nonzero-weight texels of both pixels, in any valid channel,
// span more than 4 in x or in y. Returns bit 0 for x and bit 1 for y.
constexpr uint32_t SPLIT_X = 1;
constexpr uint32_t SPLIT_Y = 2;

uint32_t pair_splits(const EyeResult& result, uint32_t x, uint32_t y) {
  uint32_t axes = 0;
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
    if (valid && x_hi - x_lo >= 4) axes |= SPLIT_X;
    if (valid && y_hi - y_lo >= 4) axes |= SPLIT_Y;
  }
  return axes;
}

struct SplitCount {
  uint64_t pairs = 0;       // pairs the rule splits
  uint64_t x_only = 0;      // of those, pairs split by their span in x alone
  uint64_t y_only = 0;      // and in y alone
  uint64_t one_pair = 0;    // four-pixel groups with exactly one split pair
  uint64_t both_pairs = 0;  // four-pixel groups with both pairs split
  uint64_t stalls = 0;      // expected STEP_STALLS at the build's PIX_PER_CLK
};

SplitCount count_splits(const EyeResult& result) {
  SplitCount count;
  for (uint32_t y = 0; y < result.height; ++y) {
    for (uint32_t x = 0; x + 3 < result.width; x += 4) {
      uint32_t left_axes = pair_splits(result, x, y);
      uint32_t right_axes = pair_splits(result, x + 2, y);
      for (uint32_t axes : {left_axes, right_axes}) {
        count.x_only += axes == SPLIT_X;
        count.y_only += axes == SPLIT_Y;
      }
      bool left = left_axes != 0;
      bool right = right_axes != 0;
      count.pairs += uint64_t(left) + uint64_t(right);
      count.one_pair += left != right;
      count.both_pairs += left && right;
    }
  }
  if (BAT_PIX_PER_CLK > 1) count.stalls = count.pairs;
  return count;
}

void test_step_split(Bench& bench, Scenario sc, double roll) {
  sc.buffer_width = 512;
  sc.buffer_height = 256;
  sc.roll_degrees = roll;
  // At 2.6 the even pixels' fractions cycle through fifths, so pairs split in
  // a fixed pattern that gives four-pixel groups with none, one and two splits
  sc.eye[0].source_scale = 2.6;
  sc.eye[1].source_scale = 4.0;
  sc.frames = 1;
  start(bench, sc);
  bench.run_frames(sc.frames);
  finish(bench, sc.frames, false);

  // STEP_STALLS against the rule for this build, and the model against the same
  FrameResult model = bench.model_frame(0);
  SplitCount total;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    SplitCount count = count_splits(model.eye[eye]);
    uint32_t counted = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET));
    std::printf("step split eye %d, %d pixels per clock, roll %.0f: %llu split pairs (%llu by x "
                "alone, %llu by y alone), %llu groups with one and %llu with both pairs split, "
                "STEP_STALLS %u, expected %llu, model %llu\n",
                eye, BAT_PIX_PER_CLK, roll, (unsigned long long)count.pairs,
                (unsigned long long)count.x_only, (unsigned long long)count.y_only,
                (unsigned long long)count.one_pair, (unsigned long long)count.both_pairs, counted,
                (unsigned long long)count.stalls, (unsigned long long)model.eye[eye].step_stalls);
    std::string prefix = "eye " + std::to_string(eye) + " ";
    bench.check(counted == count.stalls, prefix + "STEP_STALLS is " + std::to_string(counted) +
                                             ", the split rule gives " +
                                             std::to_string(count.stalls));
    bench.check(model.eye[eye].step_stalls == count.stalls,
                prefix + "model step stalls differ from the split rule");
    bench.check(model.eye[eye].split_pairs == count.pairs,
                prefix + "model split pairs differ from the split rule");
    total.pairs += count.pairs;
    total.x_only += count.x_only;
    total.y_only += count.y_only;
    total.one_pair += count.one_pair;
    total.both_pairs += count.both_pairs;
  }

  // The scene must tell the counting rules apart
  bench.check(total.pairs > 0, "the scales produced no split pair");
  if (roll == 0.0) bench.check(total.x_only > 0, "no pair split by its span in x alone");
  if (roll != 0.0) bench.check(total.y_only > 0, "no pair split by its span in y alone");
  if (BAT_PIX_PER_CLK == 4) {
    bench.check(total.one_pair > 0 && total.both_pairs > 0,
                "no four-pixel group with one split pair, or none with two");
  }
}

// ===========================================================================
// Geometric accuracy of the specified arithmetic, default panel
// ===========================================================================
void test_accuracy(Bench& bench, Scenario sc, uint32_t cell) {
  sc.timing.active_width = 2880;
  sc.timing.active_height = 2880;
  sc.timing.first_active_line = 40;
  sc.timing.frame_lines = 2940;
  sc.timing.line_cycles = 1700;
  sc.slice_lines = 128;
  sc.buffer_width = 3456;
  sc.buffer_height = 3456;
  std::string mesh = cell == 64 ? "barrel64_ca" : cell == 32 ? "barrel32_ca" : "barrel16_ca";
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    sc.eye[eye].mesh = mesh;
    sc.eye[eye].source_scale = 1.2;
  }
  sc.pose_mode = PoseMode::POSE_SET;
  sc.write_buffers = false;
  bench.build(sc);
  uint32_t slices = (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
  uint32_t frames = uint32_t((bench.pose_set().size() - 1 + slices - 1) / slices);
  bench.schedule_poses(frames);
  bench.model().set_samples_only(true);

  const double limit = 0.25;
  double worst = 0.0, weighted = 0.0, reading_worst = 0.0, inside_worst = 0.0;
  uint64_t samples = 0, over = 0, reading = 0, reading_over = 0;
  for (uint32_t frame = 0; frame < frames; ++frame) {
    FrameConfig config = bench.frame_config(frame);
    FrameResult result = bench.model().render(config);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      AccuracyStats stats = check_accuracy(
          config, eye, result.eye[eye], [&](uint64_t addr) { return bench.mem().read8(addr); },
          limit);
      std::printf("accuracy cell %u frame %u eye %d: %llu samples, worst %.4f texel at (%u, %u) "
                  "channel %d, mean %.4f, %llu above %.2f; inside the buffer %llu samples, "
                  "worst %.4f, %llu above\n",
                  cell, frame, eye, (unsigned long long)stats.samples, stats.worst, stats.worst_x,
                  stats.worst_y, stats.worst_channel, stats.mean,
                  (unsigned long long)stats.over_limit, limit,
                  (unsigned long long)stats.inside_samples, stats.inside_worst,
                  (unsigned long long)stats.inside_over_limit);
      std::printf("accuracy cell %u frame %u eye %d: %llu samples read the buffer, worst %.4f "
                  "texel at (%u, %u), %llu above\n",
                  cell, frame, eye, (unsigned long long)stats.reading_samples,
                  stats.reading_worst, stats.reading_worst_x, stats.reading_worst_y,
                  (unsigned long long)stats.reading_over_limit);
      worst = std::max(worst, stats.worst);
      inside_worst = std::max(inside_worst, stats.inside_worst);
      weighted += stats.mean * double(stats.samples);
      samples += stats.samples;
      over += stats.over_limit;
      reading_worst = std::max(reading_worst, stats.reading_worst);
      reading += stats.reading_samples;
      reading_over += stats.reading_over_limit;
    }
  }
  std::printf("accuracy cell %u: worst %.4f texel, mean %.4f texel over %llu samples, %llu above "
              "%.2f\n",
              cell, worst, samples ? weighted / double(samples) : 0.0,
              (unsigned long long)samples, (unsigned long long)over, limit);
  std::printf("accuracy cell %u: worst %.4f texel over the %llu samples that read the buffer, "
              "%llu above %.2f; worst %.4f where the exact position is inside\n",
              cell, reading_worst, (unsigned long long)reading, (unsigned long long)reading_over,
              limit, inside_worst);

  // The limit holds for samples that read the buffer; the others take the border color
  bench.check(reading > 0, "no sample reads the buffer");
  bench.check(reading_over == 0,
              std::to_string(reading_over) + " samples that read the buffer above 0.25 texel");
}

// ===========================================================================
// Model arithmetic against independent double-precision values
// ===========================================================================
void test_model_check(Bench& bench) {
  // Reciprocal over every input
  double worst = 0.0;
  for (uint32_t wm = 1u << 23; wm < (1u << 24); ++wm) {
    double exact = std::ldexp(1.0, 53) / wm;
    worst = std::max(worst, std::fabs(double(bat_recip(wm)) - exact) / exact);
  }
  std::printf("reciprocal worst relative error %.3g\n", worst);
  bench.check(worst < std::ldexp(1.0, -26), "reciprocal error above 2^-26");

  // Half float conversion
  uint32_t half_errors = 0;
  for (uint32_t half = 0; half < 65536; ++half) {
    uint32_t exponent = (half >> 10) & 31;
    if (exponent == 31) continue;
    double value = (exponent == 0 ? std::ldexp(double(half & 1023), -24)
                                  : std::ldexp(1024.0 + (half & 1023), int(exponent) - 25));
    if (half & 0x8000) value = 0.0;
    double want = std::min(65535.0, value * 65536.0);
    if (std::fabs(double(bat_half_to_linear(half)) - want) > 0.5 + 1e-9) ++half_errors;
  }
  bench.check(half_errors == 0, std::to_string(half_errors) + " half conversions off");
  bench.check(bat_half_to_linear(0x7C00) == 65535 && bat_half_to_linear(0x7C01) == 0 &&
                  bat_half_to_linear(0xBC00) == 0,
              "half infinity, NaN or negative handling");

  // 10-bit and sRGB expansion
  for (uint32_t v = 0; v < 1024; ++v) {
    double want = v * 65535.0 / 1023.0;
    if (std::fabs(bat_unorm10_to_linear(v) - want) > 1.0) {
      bench.check(false, "10-bit expansion of " + std::to_string(v));
    }
  }
  bench.check(bat_srgb_to_linear(0) == 0 && bat_srgb_to_linear(255) == 65535, "sRGB endpoints");
  for (uint32_t v = 1; v < 256; ++v) {
    if (bat_srgb_to_linear(v) < bat_srgb_to_linear(v - 1)) bench.check(false, "sRGB not monotonic");
  }

  // Filter of a flat footprint returns the texel within 0.52 of an output step
  for (uint32_t value = 0; value < 65536; ++value) {
    uint32_t texels[4] = {value, value, value, value};
    uint32_t out = bat_bilinear(texels, 77, 200, 256, 1, 0);
    double want = value * 1023.0 / 65535.0;
    bench.check(std::fabs(out - want) <= 0.52, "flat filter of " + std::to_string(value));
  }

  // Border components pass through unchanged
  for (uint32_t border = 0; border < 1024; ++border) {
    uint32_t texels[4] = {};
    if (bat_bilinear(texels, 0, 0, 256, 0, border) != border) {
      bench.check(false, "border component " + std::to_string(border) + " changed");
    }
  }

  // Identity pose gives the source projection times the mesh matrix
  bat_pose_t identity = {{1 << 30, 0, 0, 0}, {0, 0, 0}};
  bat_eye_geom_t geom = {};
  geom.src_fx = 100 << 16;
  geom.src_fy = 90 << 16;
  geom.src_cx = 50 << 16;
  geom.src_cy = 40 << 16;
  geom.kmesh[0] = 1 << 26;
  geom.kmesh[4] = 1 << 26;
  geom.kmesh[8] = 1 << 28;
  int32_t h[9];
  bat_homography(&identity, &identity, &geom, h, nullptr);
  int32_t want[9] = {100 << 14, 0, 50 << 16, 0, 90 << 14, 40 << 16, 0, 0, 1 << 28};
  for (int i = 0; i < 9; ++i) bench.check(h[i] == want[i], "identity homography entry " + std::to_string(i));

  // Projection of a corner against floating point
  int32_t u, v;
  int valid = bat_corner_project(h, 16 * 1000, -16 * 3000, 1, &u, &v);
  double exact_u = 100.0 * 1000.0 / 16384.0 + 50.0, exact_v = 90.0 * -3000.0 / 16384.0 + 40.0;
  bench.check(valid && std::fabs(u / 4096.0 - exact_u) < 1.0 / 2048 &&
                  std::fabs(v / 4096.0 - exact_v) < 1.0 / 2048,
              "corner projection differs from floating point");
}

// ===========================================================================
// Error, overflow and display timing cases
// ===========================================================================
void expect_reg(Bench& bench, uint32_t addr, uint32_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  bench.check(got == want,
              name + " is " + std::to_string(got) + ", expected " + std::to_string(want));
}

void expect_irq(Bench& bench, uint32_t bits, const std::string& name) {
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & bits) == bits, "IRQ_STATUS." + name + " not set");
  bench.check(bench.irq(), "irq low with " + name + " enabled and set");
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  bench.steps(2);
  bench.check((bench.read_reg(BAT_IRQ_STATUS_OFFSET) & bits) == 0,
              name + " not cleared by W1C");
  bench.check(!bench.irq(), "irq still high after W1C of every bit");
}

// ===========================================================================
// Band model checks
// ===========================================================================
// The specification leaves the rendering time of a band open, so the band
// model runs at three fill and homography times that span the bench's memory
// latency and pipeline, and a case holds only an outcome that all three give.
class BandCheck {
 public:
  BandCheck(Bench& bench, const Scenario& sc) : bench_(bench) {
    const uint32_t extra[3][2] = {{0, 10}, {200, 100}, {600, 300}};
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
  void hold_band(int eye, uint32_t frame, uint32_t band, uint64_t release) {
    for (auto& model : models_) model->hold_band(eye, frame, band, release);
  }
  const BandModel& model() const { return *models_.front(); }

  // Every rendering time gives the same lines and counts
  void check_agreement() {
    for (size_t i = 1; i < models_.size(); ++i) {
      const BandModel& other = *models_[i];
      bool same = other.timing_errors() == model().timing_errors() &&
                  other.frame_restarts() == model().frame_restarts();
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        const std::vector<SentLine>& a = model().lines(eye);
        const std::vector<SentLine>& b = other.lines(eye);
        same = same && a.size() == b.size();
        for (size_t k = 0; same && k < a.size(); ++k) {
          same = a[k].frame == b[k].frame && a[k].line == b[k].line && a[k].black == b[k].black;
        }
      }
      bench_.check(same, "the band model's outcome depends on the rendering time (point " +
                             std::to_string(i) + "), so the case does not decide it");
    }
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const BandEyeCounts& counts = model().counts(eye);
      std::string black;
      for (const SentLine& line : model().lines(eye)) {
        if (line.black) black += " " + std::to_string(line.frame) + ":" + std::to_string(line.line);
      }
      std::printf("band model eye %d: %u lines sent, UNDERFLOW_LINES %u, ABANDONED_BANDS %u, "
                  "black lines (frame:line)%s\n",
                  eye, counts.lines_sent, counts.underflow_lines, counts.abandoned_bands,
                  black.empty() ? " none" : black.c_str());
    }
    std::printf("band model: TIMING_ERRORS %u, FRAME_RESTARTS %u\n", model().timing_errors(),
                model().frame_restarts());
  }

  // One received frame: the model's lines in order, black or exact
  void check_frame(int eye, uint32_t frame, const Frame& seen, const EyeResult& want) {
    std::vector<SentLine> lines = model().frame_lines(eye, frame);
    std::string where = "eye " + std::to_string(eye) + " frame " + std::to_string(frame);
    bench_.check(seen.lines_received == lines.size(),
                 where + " carried " + std::to_string(seen.lines_received) +
                     " lines, the band model sends " + std::to_string(lines.size()));
    uint32_t wrong = 0;
    for (uint32_t y = 0; y < std::min<size_t>(seen.lines_received, lines.size()); ++y) {
      uint32_t line = lines[y].line;
      bool ok = true, model_dark = true;
      uint32_t first_x = 0;
      for (uint32_t x = 0; x < want.width; ++x) {
        uint32_t expected = lines[y].black ? 0u : want.at(x, line);
        if (ok && seen.at(x, y) != expected) first_x = x;
        ok = ok && seen.at(x, y) == expected;
        model_dark = model_dark && want.at(x, line) == 0;
      }
      bench_.check(!(lines[y].black && model_dark),
                   where + " line " + std::to_string(line) + " is black in the image model");
      if (!ok && ++wrong <= 8) {
        std::printf("%s line %u (received as %u) is not %s, pixel %u is 0x%08x for 0x%08x\n",
                    where.c_str(), line, y, lines[y].black ? "black" : "exact", first_x,
                    seen.at(first_x, y), lines[y].black ? 0u : want.at(first_x, line));
      }
    }
    bench_.check(wrong == 0,
                 where + ": " + std::to_string(wrong) + " lines differ from the band model");
  }

  // Counters, status bits and their write-one-to-clear
  void check_registers() {
    const uint32_t watched = BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1 | BAT_IRQ_BAND_ABANDON |
                             BAT_IRQ_TIMING_ERROR;
    uint32_t want_bits = model().timing_errors() ? BAT_IRQ_TIMING_ERROR : 0;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const BandEyeCounts& counts = model().counts(eye);
      std::string prefix = "eye " + std::to_string(eye) + " ";
      expect_reg(bench_, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET),
                 counts.underflow_lines, prefix + "UNDERFLOW_LINES");
      expect_reg(bench_, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET),
                 counts.abandoned_bands, prefix + "ABANDONED_BANDS");
      expect_reg(bench_, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), counts.lines_sent,
                 prefix + "LINES_SENT");
      if (counts.underflow_lines) want_bits |= eye == 0 ? BAT_IRQ_UNDERFLOW0 : BAT_IRQ_UNDERFLOW1;
      if (counts.abandoned_bands) want_bits |= BAT_IRQ_BAND_ABANDON;
    }
    expect_reg(bench_, BAT_TIMING_ERRORS_OFFSET, model().timing_errors(), "TIMING_ERRORS");
    expect_reg(bench_, BAT_FRAME_RESTARTS_OFFSET, model().frame_restarts(), "FRAME_RESTARTS");

    const uint32_t enabled = BAT_IRQ_ALL & ~BAT_IRQ_FRAME_START & ~BAT_IRQ_SUB_RETIRE;
    uint32_t status = bench_.read_reg(BAT_IRQ_STATUS_OFFSET);
    bench_.check((status & watched) == want_bits,
                 "IRQ_STATUS underflow, abandon and timing bits are " +
                     std::to_string(status & watched) + ", the band model gives " +
                     std::to_string(want_bits));
    bench_.check((status & enabled & ~watched) == 0,
                 "IRQ_STATUS has other bits set: " + std::to_string(status & enabled & ~watched));
    bench_.check(bench_.irq() == (want_bits != 0), "irq does not follow the enabled status bits");
    bench_.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
    bench_.steps(2);
    bench_.check((bench_.read_reg(BAT_IRQ_STATUS_OFFSET) & watched) == 0,
                 "status bits not cleared by W1C");
    bench_.check(!bench_.irq(), "irq still high after W1C of every bit");
  }

 private:
  Bench& bench_;
  std::vector<std::unique_ptr<BandModel>> models_;
};

void expect_clean_eyes(Bench& bench, uint32_t frames) {
  const Scenario& sc = bench.scenario();
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
               prefix + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               frames * sc.timing.active_height, prefix + "LINES_SENT");
  }
}

void test_mesh_error(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);

  // One failing mesh beat per eye in frame 0, each row being one burst
  const FrameConfig config = bench.frame_config(0);
  const uint32_t error_row[NUM_EYES] = {2, 3};
  const uint32_t error_beat[NUM_EYES] = {1, 0};
  std::set<uint64_t> invalid;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeConfig& ec = config.eye[eye];
    uint32_t cell = 1u << ec.mesh_cell_log2;
    uint32_t columns = (sc.timing.active_width + cell - 1) / cell + 1;
    uint64_t beat_addr = ec.mesh_base + uint64_t(error_row[eye]) * ec.mesh_stride +
                         64ull * error_beat[eye];
    bench.mem().add_error(
        AxiErrorRange{beat_addr, 64, eye == 0 ? 2u : 3u, int(error_beat[eye]), 1});
    uint32_t first = 4 * error_beat[eye];
    for (uint32_t column = first; column < std::min(columns, first + 4); ++column) {
      invalid.insert(FrameModel::vertex_key(eye, error_row[eye], column));
    }
  }
  FrameResult clean = bench.model_frame(0);
  bench.model().set_invalid_vertices(invalid);
  bench.run_frames(sc.frames);

  // Frame 0 with the vertices invalid, frame 1 whole
  FrameResult damaged = bench.model_frame(0);
  bench.compare_frames(0, 1, false);
  bench.model().set_invalid_vertices({});
  bench.compare_frames(1, 1, false);
  bench.check_protocol();

  // Every channel of a pixel shares its vertices, so a damaged pixel is all border
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t border = sc.eye[eye].border_color;
    uint32_t changed = 0, not_border = 0;
    for (size_t i = 0; i < clean.eye[eye].pixels.size(); ++i) {
      if (clean.eye[eye].pixels[i] == damaged.eye[eye].pixels[i]) continue;
      ++changed;
      if (damaged.eye[eye].pixels[i] != border) ++not_border;
    }
    std::printf("mesh error eye %d: %u pixels take the border color\n", eye, changed);
    bench.check(changed > 0, "eye " + std::to_string(eye) + ": the mesh error changes no pixel");
    bench.check(not_border == 0, "eye " + std::to_string(eye) + ": " +
                                     std::to_string(not_border) +
                                     " damaged model pixels are not the border color");
  }

  bench.check(bench.mem().error_beats() == 2, "memory returned " +
                                                  std::to_string(bench.mem().error_beats()) +
                                                  " error beats, expected 2");
  expect_reg(bench, BAT_MESH_ERRORS_OFFSET, 2, "MESH_ERRORS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 0,
               "eye " + std::to_string(eye) + " FILL_ERRORS");
  }
  expect_clean_eyes(bench, sc.frames);
  expect_irq(bench, BAT_IRQ_MESH_ERROR, "MESH_ERROR");
}

void test_line_overrun(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);

  // Hold tready low from cycle 10 of active line 20 to cycle 50 of line 21
  const uint32_t line = sc.timing.first_active_line + 20;
  const uint32_t line_beats = sc.timing.active_width / BAT_PIX_PER_CLK;
  while (!(bench.display().vsync_count() == 1 && bench.display().display_line() == line &&
           bench.display().line_cycle() >= 10)) {
    bench.service_poses();
    bench.step();
  }
  std::printf("tready held low after beat %llu of line 20\n",
              (unsigned long long)(bench.display().beats(0) % line_beats));
  bench.check(bench.display().beats(0) % line_beats != 0,
              "active line 20 of eye 0 was not in progress when tready fell");
  PanelTiming held = sc.timing;
  held.rate_num = 0;
  held.stall_percent = 0;
  bench.display().configure(held);
  // Pose pushes step the clock themselves, so the probe takes the first cycle of line 21 seen
  bool probed = false, pending_seen = false;
  uint64_t release = bench.cycle() + sc.timing.line_cycles + 40;
  while (bench.cycle() < release) {
    bench.service_poses();
    bench.step();
    if (!probed && bench.display().display_line() == line + 1) {
      probed = true;
      std::printf("line 21 starts with eye 0 at beat %llu, eye 1 at beat %llu of line 20\n",
                  (unsigned long long)(bench.display().beats(0) % line_beats),
                  (unsigned long long)(bench.display().beats(1) % line_beats));
      pending_seen = bench.display().beats(0) % line_beats != 0 &&
                     bench.display().beats(1) % line_beats != 0;
    }
  }
  bench.check(pending_seen, "line 20 was not still being sent at the next line start");
  // Reconfiguring clears the frame in progress, so frame 0 is compared from line 21
  bench.display().configure(sc.timing);
  bench.run_frames(sc.frames);

  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const Frame& seen = bench.display().frames(eye).at(0);
    uint32_t mismatches = 0;
    for (uint32_t y = 21; y < sc.timing.active_height; ++y) {
      for (uint32_t x = 0; x < sc.timing.active_width; ++x) {
        if (seen.at(x, y) != model.eye[eye].at(x, y)) ++mismatches;
      }
    }
    bench.check(mismatches == 0, std::to_string(mismatches) +
                                     " pixel mismatches after the held line in frame 0 eye " +
                                     std::to_string(eye));
  }
  bench.compare_frames(1, 1, false);
  bench.check_protocol();

  // One pulse during the line, seen by both eyes in one cycle
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect_clean_eyes(bench, sc.frames);
  expect_irq(bench, BAT_IRQ_TIMING_ERROR, "TIMING_ERROR");
}

void test_pose_drop(Bench& bench, Scenario sc) {
  sc.frames = 1;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);

  // The oldest pose is the only one due, and the ninth push drops it
  const auto& poses = bench.pose_set();
  const uint64_t never = 1ull << 50;
  bench.stage_pose(poses[1], 0);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  for (int i = 2; i <= 9; ++i) {
    bench.stage_pose(poses[i], never);
    bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  }
  bench.check(bench.display().vsync_count() == 0, "pushes ran past the first vsync");
  uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
  uint32_t entries = (status & BAT_STATUS_POSE_ENTRIES_MASK) >> BAT_STATUS_POSE_ENTRIES_SHIFT;
  bench.check(entries == 8, "pose queue holds " + std::to_string(entries) + " entries, expected 8");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 1, "POSE_DROPS");

  // Every latch is stale and keeps the identity pose of reset
  const bat_pose_t identity = {{1 << 30, 0, 0, 0}, {0, 0, 0}};
  uint32_t slices = sc.timing.active_height / sc.slice_lines;
  bench.set_frame_poses({std::vector<bat_pose_t>(slices, identity)});
  FrameConfig kept = bench.frame_config(0);
  kept.slice_pose.assign(slices, poses[1]);
  bench.check(bench.model().render(kept).eye[0].pixels != bench.model_frame(0).eye[0].pixels,
              "the dropped pose changes no pixel");
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();

  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 1, "POSE_DROPS");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, slices, "STALE_LATCHES");
  expect_reg(bench, BAT_LATCHES_OFFSET, slices, "LATCHES");
  status = bench.read_reg(BAT_STATUS_OFFSET);
  entries = (status & BAT_STATUS_POSE_ENTRIES_MASK) >> BAT_STATUS_POSE_ENTRIES_SHIFT;
  bench.check(entries == 8, "pose queue holds " + std::to_string(entries) +
                                " entries after the frame, expected 8");
  expect_clean_eyes(bench, sc.frames);
  expect_irq(bench, BAT_IRQ_POSE_DROP | BAT_IRQ_STALE_LATCH, "POSE_DROP and STALE_LATCH");

  // A further push drops again
  bench.stage_pose(poses[10], never);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 2, "POSE_DROPS after a further push");
}

void test_sub_queue(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  const uint32_t first_id = 0x1234;
  auto pending = [&]() {
    uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
    return (status & BAT_STATUS_SUB_PENDING_MASK) >> BAT_STATUS_SUB_PENDING_SHIFT;
  };
  auto retire_waiting = [&]() {
    uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
    return (status & BAT_STATUS_RETIRE_WAITING_MASK) >> BAT_STATUS_RETIRE_WAITING_SHIFT;
  };

  // IDs 1 to 3 fill the queue, ID 4 drops the first submission
  for (uint32_t id = 1; id <= 4; ++id) {
    bench.write_reg(BAT_SUB_ID_OFFSET, id);
    bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  }
  bench.check(pending() == 4, "STATUS does not show four pending submissions");
  bench.check(retire_waiting() == 1, "STATUS does not show one retired ID after the drop");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, 0, "CURRENT_ID before the first frame");
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & (BAT_IRQ_SUB_DROP | BAT_IRQ_SUB_RETIRE)) ==
                  (BAT_IRQ_SUB_DROP | BAT_IRQ_SUB_RETIRE),
              "IRQ_STATUS.SUB_DROP and SUB_RETIRE not both set");

  // A misaligned base is refused and leaves the queue as it was
  const uint32_t base0 = uint32_t(bench.frame_config(0).buffer.base[0]);
  bench.write_reg(BAT_SUB_ID_OFFSET, 99);
  bench.write_reg(BAT_SUB_BASE0_LO_OFFSET, base0 + 32);
  bench.check(!bench.try_write(BAT_SUB_SUBMIT_OFFSET, 1), "misaligned submission accepted");
  bench.write_reg(BAT_SUB_BASE0_LO_OFFSET, base0);
  bench.check(pending() == 4, "misaligned submission changed the queue");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS after the misaligned submission");
  bench.check(bench.display().vsync_count() == 0, "submissions ran past the first vsync");

  // Frame 0 takes ID 4 and retires 1 to 3; ID 5 is pending for frame 1
  while (!(bench.display().vsync_count() == 1 &&
           bench.display().display_line() >= sc.timing.first_active_line + 10)) {
    bench.service_poses();
    bench.step();
  }
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 4, "CURRENT_ID in frame 0");
  bench.check(pending() == 0, "pending submissions left after frame 0 started");
  bench.check(retire_waiting() == 4, "STATUS does not show four retired IDs in frame 0");
  bench.write_reg(BAT_SUB_ID_OFFSET, 5);
  bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  bench.check(pending() == 1, "ID 5 is not pending");
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();

  // Retirement order, oldest first, then an empty FIFO reads zero
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 5, "CURRENT_ID");
  bench.check(retire_waiting() == 5, "STATUS does not show five retired IDs");
  const uint32_t order[5] = {first_id, 1, 2, 3, 4};
  for (uint32_t i = 0; i < 5; ++i) {
    expect_reg(bench, BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | order[i],
               "RETIRE_ID read " + std::to_string(i));
  }
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS");
  expect_reg(bench, BAT_RETIRE_LOST_OFFSET, 0, "RETIRE_LOST");
  expect_clean_eyes(bench, sc.frames);
  expect_irq(bench, BAT_IRQ_SUB_DROP, "SUB_DROP");
}

void test_late_vsync(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 2;
  start(bench, sc);

  // Thirty extra blanking lines before the vsync of frame 1
  const uint32_t extra = 30;
  const uint32_t after_last = sc.timing.first_active_line + sc.timing.active_height + 1;
  while (!(bench.display().vsync_count() == 1 && bench.display().display_line() == after_last &&
           bench.display().line_cycle() == 1)) {
    bench.service_poses();
    bench.step();
  }
  bench.check(bench.display().frames(0).size() == 1 && bench.display().frames(1).size() == 1,
              "frame 0 not complete before the late vsync");
  uint32_t restart_line = after_last - extra;
  bench.display().set_start_line(restart_line);
  uint64_t late_vsync = bench.cycle() + (sc.timing.line_cycles - 1) +
                        uint64_t(sc.timing.frame_lines - restart_line - 1) * sc.timing.line_cycles;
  bench.schedule_poses(sc.frames + 1, late_vsync);
  std::printf("late vsync expected in cycle %llu, %u lines late\n",
              (unsigned long long)late_vsync, extra);
  bench.run_frames(sc.frames);

  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
  expect_reg(bench, BAT_LINE_PERIOD_OFFSET, sc.timing.line_cycles, "LINE_PERIOD");
}

void test_fill_error_16f(Bench& bench, Scenario sc) {
  sc.format = BAT_FMT_RGBA16F;
  sc.frames = 2;
  start(bench, sc);

  // Per eye, one tile fails on its first beat and another on its second
  FrameResult model = bench.model_frame(0);
  std::vector<uint64_t> error_tiles;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::vector<uint64_t> read(model.eye[eye].tiles.begin(), model.eye[eye].tiles.end());
    if (read.size() < 6) bench.fail("model frame reads too few tiles");
    for (int beat = 0; beat < 2; ++beat) {
      uint64_t tile = read[read.size() * (beat + 1) / 3];
      bench.mem().add_error(AxiErrorRange{tile, 128, beat == 0 ? 2u : 3u, beat, 1});
      error_tiles.push_back(tile);
    }
  }
  bench.model().set_error_tiles(std::set<uint64_t>(error_tiles.begin(), error_tiles.end()));
  bench.run_frames(sc.frames);
  bench.compare_frames(0, 1, true);

  // The request that missed on each failed tile reads the border color
  for (size_t i = 0; i < error_tiles.size(); ++i) {
    int eye = int(i / 2);
    bench.model().set_error_tiles({error_tiles[i]});
    EyeResult alt = bench.model_frame(0).eye[eye];
    const Frame& seen = bench.display().frames(eye).at(0);
    uint32_t border_pixels = 0;
    for (size_t p = 0; p < alt.pixels.size(); ++p) {
      if (alt.pixels_alt[p] != alt.pixels[p] && seen.pixels[p] == alt.pixels_alt[p]) {
        ++border_pixels;
      }
    }
    std::printf("fill error eye %d beat %zu: %u pixels read the border color\n", eye, i % 2,
                border_pixels);
    bench.check(border_pixels > 0, "eye " + std::to_string(eye) + ": the error on beat " +
                                       std::to_string(i % 2) + " shows no border pixel");
  }
  bench.model().set_error_tiles({});
  bench.compare_frames(1, 1, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();

  bench.check(bench.mem().error_beats() == 4, "memory returned " +
                                                  std::to_string(bench.mem().error_beats()) +
                                                  " error beats, expected 4");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 2,
               "eye " + std::to_string(eye) + " FILL_ERRORS");
  }
  uint64_t low = bench.read_reg(BAT_FIRST_ERR_ADDR_LO_OFFSET);
  uint64_t high = bench.read_reg(BAT_FIRST_ERR_ADDR_HI_OFFSET);
  uint64_t addr = (high & BAT_FIRST_ERR_ADDR_HI_ADDR_MASK) << 32 | low;
  bench.check((high & BAT_FIRST_ERR_ADDR_HI_VALID_MASK) != 0, "FIRST_ERR_ADDR not valid");
  bench.check(std::find(error_tiles.begin(), error_tiles.end(), addr) != error_tiles.end(),
              "FIRST_ERR_ADDR does not name a failed tile");
  expect_reg(bench, BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS");
  expect_irq(bench, BAT_IRQ_FILL_ERROR, "FILL_ERROR");
}

// ===========================================================================
// Band abandonment on one eye
// ===========================================================================
// Tiles read per band by the footprint rule of section 9.11, worked out from
// the model's sample positions
std::vector<std::set<uint64_t>> band_tiles(const FrameConfig& config, const EyeResult& result,
                                           int eye) {
  const EyeBuffer& buffer = config.buffer;
  std::vector<std::set<uint64_t>> tiles((result.height + 3) / 4);
  for (uint32_t y = 0; y < result.height; ++y) {
    for (uint32_t x = 0; x < result.width; ++x) {
      for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
        const ChannelSample& sample =
            result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
        if (!sample.valid) continue;
        int64_t x0 = int64_t(std::floor(sample.u / 256.0));
        int64_t y0 = int64_t(std::floor(sample.v / 256.0));
        uint32_t fx = uint32_t(sample.u) & 255;
        uint32_t fy = uint32_t(sample.v) & 255;
        for (uint32_t dy = 0; dy < 2; ++dy) {
          for (uint32_t dx = 0; dx < 2; ++dx) {
            uint32_t weight = (dx ? fx : 256 - fx) * (dy ? fy : 256 - fy);
            int64_t tx = x0 + dx, ty = y0 + dy;
            if (weight == 0 || tx < 0 || ty < 0 || tx >= int64_t(buffer.width) ||
                ty >= int64_t(buffer.height)) {
              continue;
            }
            tiles[y / 4].insert(FrameModel::tile_address(buffer, eye, uint32_t(tx), uint32_t(ty)));
          }
        }
      }
    }
  }
  return tiles;
}

// Tiles that a band is the first of its frame to read
std::vector<uint64_t> first_reads(const std::vector<std::set<uint64_t>>& tiles, uint32_t band) {
  std::set<uint64_t> earlier;
  for (uint32_t b = 0; b < band; ++b) earlier.insert(tiles[b].begin(), tiles[b].end());
  std::vector<uint64_t> first_read;
  for (uint64_t tile : tiles[band]) {
    if (earlier.count(tile) == 0) first_read.push_back(tile);
  }
  return first_read;
}

// Every tile that band b of eye 0 is the first to read is held in memory until
// 40 cycles after the pulse of the band's last line, so band b is incomplete
// when that line starts. Bands b and b+1 are then abandoned, and every other
// band of both eyes gets its data at the usual latency.
void test_abandon(Bench& bench, Scenario sc, uint32_t band) {
  const PanelTiming& timing = sc.timing;
  const int eye_held = 0;
  const uint32_t bands = timing.active_height / 4;
  if (band < 1 || band + 2 >= bands) bench.fail("band must lie between 1 and " +
                                                std::to_string(bands - 3));
  sc.memory.reorder = true;
  sc.frames = 2;
  BandCheck band_check(bench, sc);
  start(bench, sc);
  uint32_t slices = (timing.active_height + sc.slice_lines - 1) / sc.slice_lines;

  // Tiles first read by the band, with the model's tile set as a cross-check
  const FrameConfig config = bench.frame_config(0);
  FrameResult model = bench.model_frame(0);
  std::vector<std::set<uint64_t>> tiles[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    tiles[eye] = band_tiles(config, model.eye[eye], eye);
    std::set<uint64_t> all;
    for (const auto& set : tiles[eye]) all.insert(set.begin(), set.end());
    bench.check(all == model.eye[eye].tiles,
                "eye " + std::to_string(eye) + ": the footprint rule and the model read " +
                    std::to_string(all.size()) + " and " +
                    std::to_string(model.eye[eye].tiles.size()) + " tiles");
  }
  std::vector<uint64_t> first_read = first_reads(tiles[eye_held], band);
  if (first_read.empty()) bench.fail("band " + std::to_string(band) + " reads no new tile");

  // Pulses at the port, counted from the first vsync
  auto pulse = [&](uint32_t active_line) {
    return bench.first_vsync_cycle() +
           uint64_t(timing.first_active_line + active_line) * timing.line_cycles;
  };
  const uint32_t first_line = 4 * band;
  const uint32_t last_line = first_line + 3;
  const uint64_t release = pulse(last_line) + 40;
  for (uint64_t tile : first_read) {
    bench.mem().add_hold(AxiHoldRange{tile, model.eye[eye_held].tile_bytes, release});
  }
  band_check.hold_band(eye_held, 0, band, release);
  std::printf("abandon: %zu tiles first read by band %u of eye %d held until cycle %llu, "
              "%llu cycles after the pulse of line %u\n",
              first_read.size(), band, eye_held, (unsigned long long)release,
              (unsigned long long)(release - pulse(last_line)), last_line);

  // Status and counters at four points around the band
  const uint32_t quiet_bits = BAT_IRQ_ALL & ~BAT_IRQ_FRAME_START & ~BAT_IRQ_SUB_RETIRE;
  struct Probe {
    uint64_t cycle;
    uint32_t underflows;
    uint32_t abandoned;
    uint32_t status;
    bool irq;
    const char* name;
  };
  const Probe probes[] = {
      {pulse(first_line) - 50, 0, 0, 0, false, "before the band's first line"},
      {pulse(first_line) + 200, 1, 0, BAT_IRQ_UNDERFLOW0, true, "in the band's first line"},
      {pulse(last_line) - 50, 3, 0, BAT_IRQ_UNDERFLOW0, true, "before the band's last line"},
      {pulse(last_line) + 200, 4, 2, BAT_IRQ_UNDERFLOW0 | BAT_IRQ_BAND_ABANDON, true,
       "in the band's last line"},
  };
  uint64_t frame_bytes[NUM_EYES] = {};
  bool bytes_read = false;
  size_t next_probe = 0;
  bool stopped = false;
  while (bench.display().frames(0).size() < sc.frames ||
         bench.display().frames(1).size() < sc.frames) {
    bench.service_poses();
    if (next_probe < std::size(probes) && bench.cycle() >= probes[next_probe].cycle) {
      const Probe& probe = probes[next_probe++];
      std::string where = std::string(" ") + probe.name;
      bool irq = bench.irq();
      uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET) & quiet_bits;
      expect_reg(bench, BAT_EYE_CNT_REG(eye_held, BAT_EYE_UNDERFLOW_LINES_OFFSET),
                 probe.underflows, "eye 0 UNDERFLOW_LINES" + where);
      expect_reg(bench, BAT_EYE_CNT_REG(eye_held, BAT_EYE_ABANDONED_BANDS_OFFSET),
                 probe.abandoned, "eye 0 ABANDONED_BANDS" + where);
      expect_reg(bench, BAT_EYE_CNT_REG(1, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
                 "eye 1 UNDERFLOW_LINES" + where);
      bench.check(status == probe.status, "IRQ_STATUS" + where + " is " + std::to_string(status) +
                                              ", expected " + std::to_string(probe.status));
      bench.check(irq == probe.irq, "irq" + where + " is " + std::to_string(irq));
    }
    if (!bytes_read && bench.display().vsync_count() == 2 &&
        bench.cycle() >= bench.first_vsync_cycle() + bench.frame_cycles() + 100) {
      bytes_read = true;
      for (int eye = 0; eye < NUM_EYES; ++eye) {
        uint64_t low = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET));
        uint64_t high = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
        frame_bytes[eye] = high << 32 | low;
      }
    }
    if (!stopped && bench.display().vsync_count() >= sc.frames) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  while (bench.display().vsync_count() < sc.frames + 1) bench.step();
  band_check.detach();
  bench.steps(64);
  bench.check(next_probe == std::size(probes), "not every probe was taken");
  bench.check(bytes_read, "FRAME_BYTES of frame 0 was not read");
  std::printf("abandon: %llu bursts held, %llu bursts of other data waited behind one\n",
              (unsigned long long)bench.mem().held_bursts(),
              (unsigned long long)bench.mem().bursts_behind_hold());
  bench.check(bench.mem().held_bursts() > 0, "no burst was held");

  // Frame 0: lines of bands b and b+1 black on eye 0, every other line exact
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const Frame& seen = bench.display().frames(eye).at(0);
    const EyeResult& want = model.eye[eye];
    uint32_t black = 0, wrong = 0, model_dark = 0;
    for (uint32_t y = 0; y < want.height; ++y) {
      bool expect_black = eye == eye_held && y >= first_line && y < first_line + 8;
      bool ok = true, dark = true;
      for (uint32_t x = 0; x < want.width; ++x) {
        ok = ok && seen.at(x, y) == (expect_black ? 0u : want.at(x, y));
        dark = dark && want.at(x, y) == 0;
      }
      if (expect_black) {
        black += ok;
        model_dark += dark;
      }
      if (!ok) {
        ++wrong;
        if (wrong <= 8) {
          std::printf("abandon: eye %d line %u is not %s\n", eye, y,
                      expect_black ? "black" : "exact");
        }
      }
    }
    std::printf("abandon eye %d frame 0: %u lines black as expected, %u lines wrong\n", eye, black,
                wrong);
    bench.check(wrong == 0, "eye " + std::to_string(eye) + ": " + std::to_string(wrong) +
                                " lines of frame 0 differ from the expected outcome");
    bench.check(model_dark == 0, "the model gives a black line in bands " +
                                     std::to_string(band) + " and " + std::to_string(band + 1));
  }
  bench.compare_frames(1, 1, false);
  bench.check_protocol();

  // The band model, told of the hold, gives the same lines and counts
  band_check.check_agreement();
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const BandEyeCounts& counts = band_check.model().counts(eye);
    uint32_t black = 0, misplaced = 0;
    for (const SentLine& line : band_check.model().frame_lines(eye, 0)) {
      bool expect_black = eye == eye_held && line.line >= first_line && line.line < first_line + 8;
      black += line.black;
      misplaced += line.black != expect_black;
    }
    bench.check(misplaced == 0 && counts.underflow_lines == black &&
                    counts.abandoned_bands == (eye == eye_held ? 2u : 0u),
                "the band model gives eye " + std::to_string(eye) + " " + std::to_string(black) +
                    " black lines, " + std::to_string(misplaced) + " of them misplaced, and " +
                    std::to_string(counts.abandoned_bands) + " abandoned bands");
  }

  // FRAME_BYTES of frame 0 counts at least the tiles of the bands that were sent
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::set<uint64_t> sent;
    for (uint32_t b = 0; b < tiles[eye].size(); ++b) {
      if (eye == eye_held && (b == band || b == band + 1)) continue;
      sent.insert(tiles[eye][b].begin(), tiles[eye][b].end());
    }
    uint64_t tile_bytes = model.eye[eye].tile_bytes;
    uint64_t floor_bytes = sent.size() * tile_bytes;
    uint64_t unique = model.eye[eye].tiles.size() * tile_bytes;
    std::printf("abandon eye %d: FRAME_BYTES %llu, tiles of the sent bands %llu bytes, all "
                "tiles %llu bytes\n",
                eye, (unsigned long long)frame_bytes[eye], (unsigned long long)floor_bytes,
                (unsigned long long)unique);
    bench.check(frame_bytes[eye] >= floor_bytes && frame_bytes[eye] * 4 <= unique * 5,
                "eye " + std::to_string(eye) + " FRAME_BYTES outside its bounds");
  }

  // Counters and interrupts
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    uint64_t stalls = 0;
    for (uint32_t frame = 0; frame < sc.frames; ++frame) {
      stalls += bench.model_frame(frame).eye[eye].step_stalls;
    }
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET),
               eye == eye_held ? 8 : 0, prefix + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET),
               eye == eye_held ? 2 : 0, prefix + "ABANDONED_BANDS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               sc.frames * timing.active_height, prefix + "LINES_SENT");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 0, prefix + "FILL_ERRORS");
    uint32_t step_stalls = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_STEP_STALLS_OFFSET));
    std::printf("%sSTEP_STALLS %u, model %llu over every band\n", prefix.c_str(), step_stalls,
                (unsigned long long)stalls);
  }
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames * slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET) & quiet_bits;
  bench.check(status == (BAT_IRQ_UNDERFLOW0 | BAT_IRQ_BAND_ABANDON),
              "IRQ_STATUS at the end is " + std::to_string(status) +
                  ", expected UNDERFLOW0 and BAND_ABANDON only");
  expect_irq(bench, BAT_IRQ_UNDERFLOW0 | BAT_IRQ_BAND_ABANDON, "UNDERFLOW0 and BAND_ABANDON");
}

// ===========================================================================
// Early vsync with a line start pending
// ===========================================================================
// tready is held low from cycle 10 of active line 29 of frame 1, so the pulse
// of line 30 pends behind it, and the vsync is forced 390 cycles after that
// pulse. The old frame then ends with line 29, and the pending start sends
// nothing. A period of 390 cycles keeps every latch of the restarted frame
// after its scheduled pose, so no latch is stale.
void test_early_vsync_pending(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 2;
  start(bench, sc);
  const uint32_t slices = (timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
  const uint32_t held_line = 29;
  const uint32_t line_beats = timing.active_width / BAT_PIX_PER_CLK;
  const uint64_t vsync1 = bench.first_vsync_cycle() + bench.frame_cycles();
  const uint64_t held_pulse =
      vsync1 + uint64_t(timing.first_active_line + held_line) * timing.line_cycles;
  const uint64_t cut = held_pulse + timing.line_cycles + 390;
  auto run_to = [&](uint64_t cycle) {
    while (bench.cycle() < cycle) {
      bench.service_poses();
      bench.step();
    }
  };
  auto in_line = [&](int eye) { return bench.display().beats(eye) % line_beats != 0; };

  // Stop the pull in the middle of line 29 of frame 1
  run_to(held_pulse + 10);
  PanelTiming held = timing;
  held.rate_num = 0;
  held.stall_percent = 0;
  bench.display().configure(held);
  run_to(held_pulse + timing.line_cycles + 20);
  bench.check(in_line(0) && in_line(1), "line 29 was not being sent at the pulse of line 30");
  FrameConfig first_config = bench.frame_config(0);

  // Early vsync with the start of line 30 pending, then the pull resumes
  run_to(cut);
  bench.check(bench.display().vsync_count() == 2 && in_line(0) && in_line(1),
              "line 29 of frame 1 was not being sent at the early vsync");
  std::printf("early vsync at cycle %llu, %llu cycles after the pulse of line 30, beats %llu and "
              "%llu of line 29 taken\n",
              (unsigned long long)bench.cycle(),
              (unsigned long long)(bench.cycle() - held_pulse - timing.line_cycles),
              (unsigned long long)(bench.display().beats(0) % line_beats),
              (unsigned long long)(bench.display().beats(1) % line_beats));
  bench.display().expect_restart();
  bench.display().force_vsync();
  bench.step();
  uint64_t restart = bench.cycle() - 1;
  bench.schedule_poses(2, restart);
  run_to(restart + 20);
  bench.display().configure(timing);

  // Two whole frames after the restart
  bool stopped = false;
  while (bench.display().frames(0).size() < 3 || bench.display().frames(1).size() < 3) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= 4) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  while (bench.display().vsync_count() < 5) bench.step();
  bench.steps(64);
  bench.set_frame_poses(
      {first_config.slice_pose, bench.frame_config(0).slice_pose, bench.frame_config(1).slice_pose});
  bench.compare_frames(0, 3, false);
  bench.check_protocol();

  // Latches of frame 1 that fell before the cut, by the rule of section 8.3
  uint32_t cut_latches = 0;
  for (uint32_t slice = 0; slice < slices; ++slice) {
    int64_t lead = slice == 0 ? sc.latch_lead0 : sc.latch_lead;
    int64_t offset =
        int64_t(timing.first_active_line + slice * sc.slice_lines) * timing.line_cycles - lead;
    if (vsync1 + uint64_t(std::max<int64_t>(9, offset)) < cut) ++cut_latches;
  }

  // One error for the start during line 29, one for the vsync
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 2, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, 3 * slices + cut_latches, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
               prefix + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               prefix + "ABANDONED_BANDS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               3 * timing.active_height + held_line + 1, prefix + "LINES_SENT");
  }
  expect_irq(bench, BAT_IRQ_TIMING_ERROR, "TIMING_ERROR");
}

// ===========================================================================
// Line starts during a held line
// ===========================================================================
void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) {
    bench.service_poses();
    bench.step();
  }
}

bool streams_in_line(Bench& bench) {
  const uint32_t line_beats = bench.scenario().timing.active_width / BAT_PIX_PER_CLK;
  return bench.display().beats(0) % line_beats != 0 && bench.display().beats(1) % line_beats != 0;
}

// Both streams stop taking beats from cycle 30 of the held line of frame 0
// until 100 cycles after the pulse two lines later, so the next line waits
// and the one after is ignored for sending (section 8.6). The hold stays set.
void hold_two_starts(Bench& bench, uint32_t held_line) {
  const PanelTiming& timing = bench.scenario().timing;
  const uint32_t line_beats = timing.active_width / BAT_PIX_PER_CLK;
  auto pulse = [&](uint32_t active_line) {
    return bench.first_vsync_cycle() +
           uint64_t(timing.first_active_line + active_line) * timing.line_cycles;
  };
  run_to(bench, pulse(held_line) + 30);
  bench.display().set_hold(true);
  run_to(bench, pulse(held_line + 2) + 100);
  bench.check(streams_in_line(bench),
              "line " + std::to_string(held_line) + " was not being sent at the pulse of line " +
                  std::to_string(held_line + 2));
  std::printf("beats %llu and %llu of line %u taken at the pulse of line %u\n",
              (unsigned long long)(bench.display().beats(0) % line_beats),
              (unsigned long long)(bench.display().beats(1) % line_beats), held_line,
              held_line + 2);
}

// Frames until the display has sent the given vsyncs, with the engine stopped
// at the last but one and the band models detached before the last frame
// start
void finish_frames(Bench& bench, BandCheck& bands, uint32_t vsyncs) {
  bool stopped = false;
  while (bench.display().vsync_count() < vsyncs) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() + 1 >= vsyncs) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  bands.detach();
  bench.steps(64);
  bands.check_agreement();
}

// Frame 0, taken as received when the display did not count it whole, and
// the frames after it against the band model, then the protocol, the band
// model's registers and the latch counts
void check_band_run(Bench& bench, BandCheck& bands, const Frame (&cut)[NUM_EYES],
                    uint32_t frames_after) {
  const Scenario& sc = bench.scenario();
  const uint32_t slices = (sc.timing.active_height + sc.slice_lines - 1) / sc.slice_lines;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const std::vector<Frame>& whole = bench.display().frames(eye);
    bool cut_short = whole.size() == frames_after;
    bench.check(whole.size() == frames_after + (cut_short ? 0 : 1),
                "eye " + std::to_string(eye) + " received " + std::to_string(whole.size()) +
                    " whole frames");
    for (uint32_t frame = 0; frame <= frames_after; ++frame) {
      size_t index = cut_short ? frame - 1 : frame;
      if (cut_short && frame == 0) {
        bands.check_frame(eye, 0, cut[eye], bench.model_frame(0).eye[eye]);
      } else if (index < whole.size()) {
        bands.check_frame(eye, frame, whole[index], bench.model_frame(frame).eye[eye]);
      }
    }
  }
  bench.check_protocol();
  bands.check_registers();
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect_reg(bench, BAT_LATCHES_OFFSET, (frames_after + 1) * slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
}

// A vsync forced now, with the poses of two frames scheduled from it
uint64_t force_vsync_now(Bench& bench) {
  bench.display().expect_restart();
  bench.display().force_vsync();
  bench.step();
  uint64_t restart = bench.cycle() - 1;
  bench.schedule_poses(2, restart);
  return restart;
}

// Frame 0 with the start of the given line ignored, taken as received at the
// next vsync, then frame 1 whole
void run_ignored_start(Bench& bench, BandCheck& bands, uint32_t ignored_line,
                       Frame (&cut)[NUM_EYES]) {
  hold_two_starts(bench, ignored_line - 2);
  bench.display().set_hold(false);
  bench.display().expect_restart();
  run_to(bench, bench.first_vsync_cycle() + bench.frame_cycles() + 1);
  for (int eye = 0; eye < NUM_EYES; ++eye) cut[eye] = bench.display().frame_in_progress(eye);
  finish_frames(bench, bands, 3);
}

// Every tile that a band of frame 0 is the first to read held in memory until
// the release, and the band models told of it
size_t hold_band_reads(Bench& bench, BandCheck& bands, int eye, uint32_t band, uint64_t release) {
  FrameResult model = bench.model_frame(0);
  std::vector<uint64_t> held =
      first_reads(band_tiles(bench.frame_config(0), model.eye[eye], eye), band);
  if (held.empty()) bench.fail("band " + std::to_string(band) + " reads no new tile");
  for (uint64_t tile : held) {
    bench.mem().add_hold(AxiHoldRange{tile, model.eye[eye].tile_bytes, release});
  }
  bands.hold_band(eye, 0, band, release);
  return held.size();
}

// ===========================================================================
// Last line of a band ignored
// ===========================================================================
// Line 22 waits behind line 21, and the start of line 23, the last line of
// band 5, is ignored, so frame 0 carries 63 lines. The lines sent black and
// the counters come from the band model.
void test_ignored_last_line(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.frames = 2;
  BandCheck bands(bench, sc);
  start(bench, sc);
  const uint32_t ignored_line = 23;
  Frame cut[NUM_EYES];
  run_ignored_start(bench, bands, ignored_line, cut);

  // Both frames against the band model
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::vector<SentLine> lines = bands.model().frame_lines(eye, 0);
    bool missing = lines.size() == timing.active_height - 1;
    for (const SentLine& line : lines) missing = missing && line.line != ignored_line;
    bench.check(missing, "the band model does not leave out line " +
                             std::to_string(ignored_line) + " of frame 0");
  }
  check_band_run(bench, bands, cut, 1);
}

// ===========================================================================
// Vsync behind a waiting line start
// ===========================================================================
// Line 62 waits behind line 61 and the start of line 63, the last line of
// band 15, is ignored. A vsync is forced 100 cycles after the pulse of line
// 63, so it is not early and line 62 still waits at the frame start, and the
// pull resumes 50 cycles after the vsync. Line 62 is then read from band 15's
// buffer in frame 1. The band model gives the lines and counters of frame 0
// and of the two frames after the vsync.
void test_waiting_line_vsync(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 2;
  BandCheck bands(bench, sc);
  start(bench, sc);
  const uint32_t held_line = timing.active_height - 3;
  hold_two_starts(bench, held_line);

  // Vsync with line 62 waiting
  FrameConfig first_config = bench.frame_config(0);
  uint64_t restart = force_vsync_now(bench);
  std::printf("vsync at cycle %llu\n", (unsigned long long)restart);
  run_to(bench, restart + 50);
  bench.check(streams_in_line(bench), "line 61 was not being sent 50 cycles after the vsync");
  bench.display().set_hold(false);

  // Frame 0 as received, before the first line of frame 1
  run_to(bench, restart + uint64_t(timing.first_active_line) * timing.line_cycles);
  Frame cut[NUM_EYES] = {bench.display().frame_in_progress(0),
                         bench.display().frame_in_progress(1)};
  finish_frames(bench, bands, 4);
  bench.set_frame_poses(
      {first_config.slice_pose, bench.frame_config(0).slice_pose, bench.frame_config(1).slice_pose});

  check_band_run(bench, bands, cut, 2);
}

// ===========================================================================
// Ignored last line of a late band
// ===========================================================================
// As top_ignored_last_line, and every tile that band 5 of eye 0 is the first
// to read is held in memory until 200 cycles after the pulse of line 23, so
// band 5 of eye 0 is incomplete when the start of its last line is ignored.
// The band model, told of the hold, gives the lines and counters.
void test_ignored_late_band(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const int eye_held = 0;
  const uint32_t band = 5;
  const uint32_t ignored_line = 4 * band + 3;
  sc.memory.reorder = true;
  sc.frames = 2;
  BandCheck bands(bench, sc);
  start(bench, sc);

  // Tiles first read by the band, held in memory
  const uint64_t release = bench.first_vsync_cycle() +
                           uint64_t(timing.first_active_line + ignored_line) * timing.line_cycles +
                           200;
  size_t held = hold_band_reads(bench, bands, eye_held, band, release);
  std::printf("ignored late band: %zu tiles of band %u of eye %d held until cycle %llu\n",
              held, band, eye_held, (unsigned long long)release);

  Frame cut[NUM_EYES];
  run_ignored_start(bench, bands, ignored_line, cut);
  bench.check(bench.mem().held_bursts() > 0, "no burst was held");

  check_band_run(bench, bands, cut, 1);
}

// ===========================================================================
// Vsync behind a waiting last line of a late band
// ===========================================================================
// Every tile that band 15 of eye 0 is the first to read is held in memory
// until 200 cycles after a vsync forced 100 cycles after the pulse of line
// 63. Both streams stop taking beats from cycle 30 of line 62 until 50 cycles
// after the vsync, so line 63, the last line of band 15, waits at the frame
// start and begins to be sent in the new frame while band 15 of eye 0 is
// still incomplete (section 8.7). The band model gives the lines and counters.
void test_waiting_late_band_vsync(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const int eye_held = 0;
  const uint32_t last_line = timing.active_height - 1;
  const uint32_t band = last_line / 4;
  sc.pose_mode = PoseMode::RENDER;
  sc.memory.reorder = true;
  sc.frames = 2;
  BandCheck bands(bench, sc);
  start(bench, sc);
  auto pulse = [&](uint32_t active_line) {
    return bench.first_vsync_cycle() +
           uint64_t(timing.first_active_line + active_line) * timing.line_cycles;
  };
  const uint64_t forced_vsync = pulse(last_line) + 100;
  const uint64_t release = forced_vsync + 200;

  // Tiles first read by the band, held in memory
  size_t held = hold_band_reads(bench, bands, eye_held, band, release);

  // Line 63 waits behind line 62, then the vsync
  run_to(bench, pulse(last_line - 1) + 30);
  bench.display().set_hold(true);
  run_to(bench, forced_vsync);
  bench.check(streams_in_line(bench), "line 62 was not being sent at the vsync");
  FrameConfig first_config = bench.frame_config(0);
  uint64_t restart = force_vsync_now(bench);
  std::printf("waiting late band: %zu tiles of band %u of eye %d held until cycle %llu, vsync at "
              "cycle %llu\n",
              held, band, eye_held, (unsigned long long)release, (unsigned long long)restart);
  run_to(bench, restart + 50);
  bench.display().set_hold(false);

  // Frame 0 as received, before the first line of frame 1
  run_to(bench, restart + uint64_t(timing.first_active_line) * timing.line_cycles);
  Frame cut[NUM_EYES] = {bench.display().frame_in_progress(0),
                         bench.display().frame_in_progress(1)};
  finish_frames(bench, bands, 4);
  bench.check(bench.mem().held_bursts() > 0, "no burst was held");
  bench.set_frame_poses(
      {first_config.slice_pose, bench.frame_config(0).slice_pose, bench.frame_config(1).slice_pose});

  check_band_run(bench, bands, cut, 2);
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
int main(int argc, char** argv) {
  std::string test = "smoke";
  uint64_t seed = 1;
  int format = -1;
  uint32_t cell = 64;
  int push_offset = 0;
  double roll = 0.0;
  uint32_t band = 5;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+format=", 8) == 0) format = std::atoi(argv[i] + 8);
    if (std::strncmp(argv[i], "+cell=", 6) == 0) cell = uint32_t(std::atoi(argv[i] + 6));
    if (std::strncmp(argv[i], "+push_offset=", 13) == 0) push_offset = std::atoi(argv[i] + 13);
    if (std::strncmp(argv[i], "+roll=", 6) == 0) roll = std::atof(argv[i] + 6);
    if (std::strncmp(argv[i], "+band=", 6) == 0) band = uint32_t(std::atoi(argv[i] + 6));
  }

  Bench bench(test, seed, argc, argv);
  Scenario sc = test == "smoke" || test == "edges" || test == "step_split" ? small_panel()
                                                                            : warped_panel();
  if (format >= 0) sc.format = uint32_t(format);
  sc.eye[0].seed += seed * 100;
  sc.eye[1].seed += seed * 100;

  if (test == "smoke") {
    test_smoke(bench, sc);
  } else if (run_gap_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_tag_stress_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_feature_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_port_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_spec_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_latch_stall_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_wait_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_width_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_latch_test(test, bench, sc, seed, argc, argv)) {
  } else if (run_late_read_test(test, bench, sc, seed, argc, argv)) {
  } else if (test == "first_proof") {
    test_first_proof(bench, sc);
  } else if (test == "edges") {
    test_edges(bench, sc);
  } else if (test == "multi_frame") {
    test_multi_frame(bench, sc);
  } else if (test == "reset") {
    test_reset(bench, sc);
  } else if (test == "mem_random") {
    test_mem_random(bench, sc);
  } else if (test == "model_check") {
    test_model_check(bench);
  } else if (test == "accuracy") {
    test_accuracy(bench, sc, cell);
  } else if (test == "mesh_swap") {
    test_mesh_swap(bench, sc);
  } else if (test == "early_vsync") {
    test_early_vsync(bench, sc);
  } else if (test == "early_vsync_midband") {
    test_early_vsync_midband(bench, sc, seed);
  } else if (test == "pose_in_latch") {
    test_pose_in_latch(bench, sc, push_offset);
  } else if (test == "underflow") {
    test_underflow(bench, sc);
  } else if (test == "step_split") {
    test_step_split(bench, sc, roll);
  } else if (test == "mesh_error") {
    test_mesh_error(bench, sc);
  } else if (test == "line_overrun") {
    test_line_overrun(bench, sc);
  } else if (test == "pose_drop") {
    test_pose_drop(bench, sc);
  } else if (test == "sub_queue") {
    test_sub_queue(bench, sc);
  } else if (test == "late_vsync") {
    test_late_vsync(bench, sc);
  } else if (test == "fill_error_16f") {
    test_fill_error_16f(bench, sc);
  } else if (test == "abandon") {
    test_abandon(bench, sc, band);
  } else if (test == "early_vsync_pending") {
    test_early_vsync_pending(bench, sc);
  } else if (test == "ignored_last_line") {
    test_ignored_last_line(bench, sc);
  } else if (test == "waiting_line_vsync") {
    test_waiting_line_vsync(bench, sc);
  } else if (test == "ignored_late_band") {
    test_ignored_late_band(bench, sc);
  } else if (test == "waiting_late_band_vsync") {
    test_waiting_late_band_vsync(bench, sc);
  } else if (test == "random_config") {
    test_random_config(bench, seed);
  } else if (!run_directed_test(test, bench, sc, seed, argc, argv) &&
             !run_shadow_test(test, bench, sc, seed, argc, argv) &&
             !run_timing_test(test, bench, sc, seed, argc, argv)) {
    bench.fail("unknown test " + test);
  }
  bench.pass();
  return 0;
}
