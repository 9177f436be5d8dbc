// =============================================================================
// bat_port_tests.cpp: top-level runs of the read port and counters
// =============================================================================

#include "bat_port_tests.h"

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

// ===========================================================================
// Common steps
// ===========================================================================
void expect_value(Bench& bench, uint32_t addr, uint64_t want, const std::string& name) {
  uint32_t got = bench.read_reg(addr);
  bench.check(got == want,
              name + " is " + std::to_string(got) + ", expected " + std::to_string(want));
}

void start(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 4) * bench.frame_cycles() + 20000);
}

void advance_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) {
    bench.service_poses();
    bench.step();
  }
}

// Frames with the engine stopped before the last vsync, without the overfetch
// check of run_frames, which a frame with reads held past its end cannot meet
void run_to_frames(Bench& bench, uint32_t frames) {
  Display& display = bench.display();
  bool stopped = false;
  while (display.frames(0).size() < frames || display.frames(1).size() < frames) {
    bench.service_poses();
    if (!stopped && display.vsync_count() >= frames) {
      bench.stop_engine();
      stopped = true;
    }
    bench.step();
  }
  if (!stopped) bench.stop_engine();
  while (display.vsync_count() < frames + 1) bench.step();
  bench.steps(64);
}

void print_speed(Bench& bench, std::chrono::steady_clock::time_point started) {
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("%llu cycles in %.1f s, %.0f cycles per second\n",
              (unsigned long long)bench.cycle(), seconds,
              seconds > 0.0 ? double(bench.cycle()) / seconds : 0.0);
}

// ===========================================================================
// Read classes of the bench's address map
// ===========================================================================
enum class ReadKind { TEXEL, MESH, OTHER };

struct ReadClass {
  ReadKind kind;
  int eye;
};

ReadClass classify(uint64_t addr) {
  switch (addr >> 36) {
    case 1:
      return {ReadKind::TEXEL, 0};
    case 2:
      return {ReadKind::TEXEL, 1};
    case 3:
      return {ReadKind::MESH, int(addr >> 20 & 1)};
    default:
      return {ReadKind::OTHER, -1};
  }
}

std::string read_label(uint64_t addr) {
  ReadClass read = classify(addr);
  if (read.kind == ReadKind::MESH) return "M" + std::to_string(read.eye);
  if (read.kind == ReadKind::TEXEL) return "T" + std::to_string(read.eye);
  return "?";
}

// ===========================================================================
// Checks of the reads waiting after a blocked read port
// ===========================================================================
// Issue in every cycle while reads wait (Interface Specification, section 10),
// from the release to the cycle until, as long as a later read of the window
// shows that reads still wait
void check_every_cycle(Bench& bench, const std::vector<AxiMem::ReadRecord>& drain,
                       const std::set<uint64_t>& beat_cycles, uint64_t release, uint64_t until) {
  std::set<uint64_t> read_cycles;
  for (const AxiMem::ReadRecord& read : drain) read_cycles.insert(read.cycle);
  const uint64_t last_read = drain.back().cycle;
  for (uint64_t cycle = release; cycle <= std::min(until, last_read); ++cycle) {
    if (read_cycles.count(cycle)) continue;
    bench.check(false, "no read in cycle " + std::to_string(cycle) + ", " +
                           std::to_string(cycle - release) + " cycles after the block, " +
                           (beat_cycles.count(cycle) ? "with" : "without") +
                           " an R beat, while reads of the window follow");
    break;
  }
}

// Mesh reads ahead of texel reads (section 10). The first read was chosen
// before the block.
void check_mesh_first(Bench& bench, const std::vector<AxiMem::ReadRecord>& drain) {
  bool texel_seen = false;
  for (size_t k = 1; k < drain.size(); ++k) {
    ReadKind kind = classify(drain[k].addr).kind;
    if (kind == ReadKind::TEXEL) texel_seen = true;
    if (kind == ReadKind::MESH && texel_seen) {
      bench.check(false, "mesh read " + std::to_string(k) + " of the window at cycle " +
                             std::to_string(drain[k].cycle) + " went after a texel read");
      break;
    }
  }
}

// The eyes take turns among texel reads while both have one waiting (section 10)
void check_turns(Bench& bench, const std::vector<AxiMem::ReadRecord>& drain) {
  std::vector<size_t> texels;
  for (size_t k = 0; k < drain.size(); ++k) {
    if (classify(drain[k].addr).kind == ReadKind::TEXEL) texels.push_back(k);
  }
  for (size_t i = 1; i < texels.size(); ++i) {
    int eye = classify(drain[texels[i]].addr).eye;
    if (classify(drain[texels[i - 1]].addr).eye != eye) continue;
    bool other_waits = false;
    for (size_t j = i + 1; j < texels.size(); ++j) {
      other_waits = other_waits || classify(drain[texels[j]].addr).eye != eye;
    }
    if (other_waits) {
      bench.check(false, "reads " + std::to_string(texels[i - 1]) + " and " +
                             std::to_string(texels[i]) + " of the window are both of " +
                             eye_name(eye) + "while the other eye had a read waiting");
      break;
    }
  }
}

// ===========================================================================
// Reads waiting after a blocked read port
// ===========================================================================
struct PortBlock {
  uint64_t from;
  uint64_t release;
  uint64_t window_end;   // one latency after the release
  uint32_t in_flight;    // reads in flight at the release
};

void report_counts(Bench& bench) {
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::printf("%sUNDERFLOW_LINES %u ABANDONED_BANDS %u\n", eye_name(eye).c_str(),
                bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET)),
                bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET)));
  }
}

// Reads of the window, none of them accepted while ARREADY was low, and the
// first in the release cycle
std::vector<AxiMem::ReadRecord> window_reads(Bench& bench, const PortBlock& block) {
  std::vector<AxiMem::ReadRecord> drain;
  for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
    if (read.cycle >= block.from && read.cycle < block.release) {
      bench.check(false, "read accepted in cycle " + std::to_string(read.cycle) +
                             " while ARREADY was low");
    }
    if (read.cycle >= block.release && read.cycle < block.window_end) drain.push_back(read);
  }
  std::printf("ARREADY low from cycle %llu to %llu, %u reads in flight at its end\n",
              (unsigned long long)block.from, (unsigned long long)block.release,
              block.in_flight);
  if (drain.empty() || drain.front().cycle != block.release) {
    bench.fail("no read waited through the block, " + std::to_string(drain.size()) +
               " reads in the window");
  }
  return drain;
}

void check_window(Bench& bench, const PortBlock& block, bool mesh_first) {
  const std::vector<AxiMem::ReadRecord> drain = window_reads(bench, block);
  std::set<uint64_t> beat_cycles;
  for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
    if (beat.cycle >= block.release && beat.cycle < block.window_end) {
      beat_cycles.insert(beat.cycle);
    }
  }

  std::string order;
  uint32_t mesh_reads = 0, texel_reads[NUM_EYES] = {}, with_beat = 0;
  for (size_t k = 0; k < drain.size(); ++k) {
    ReadClass read = classify(drain[k].addr);
    if (k < 48) order += read_label(drain[k].addr) + " ";
    if (k == 0) continue;
    if (read.kind == ReadKind::MESH) ++mesh_reads;
    if (read.kind == ReadKind::TEXEL) ++texel_reads[read.eye];
    if (drain[k].with_beat) ++with_beat;
  }
  std::printf("%zu reads from cycle %llu, %u mesh, %u and %u texel, %u with an R beat, %zu R "
              "beats in the window\norder: %s\n",
              drain.size(), (unsigned long long)block.release, mesh_reads, texel_reads[0],
              texel_reads[1], with_beat, beat_cycles.size(), order.c_str());

  // The window must hold every case the checks below compare
  if (mesh_first) {
    bench.check(mesh_reads > 0, "no mesh read waited at the end of the block");
    bench.check(texel_reads[0] + texel_reads[1] > 0,
                "no texel read waited at the end of the block");
    check_mesh_first(bench, drain);
  } else {
    // Only the reads up to the cycle after the last returning beat are
    // compared, because later the misses can reach the port at the rate the
    // tag units find them, which the ports do not show
    std::vector<AxiMem::ReadRecord> part;
    uint64_t last_beat = beat_cycles.empty() ? block.release : *beat_cycles.rbegin();
    for (const AxiMem::ReadRecord& read : drain) {
      if (read.cycle <= last_beat + 1) part.push_back(read);
    }
    std::printf("%zu reads compared, up to cycle %llu\n", part.size(),
                (unsigned long long)(last_beat + 1));
    bench.check(texel_reads[0] >= 2 && texel_reads[1] >= 2,
                "fewer than two texel reads of an eye waited at the end of the block");
    bench.check(with_beat >= 4, "fewer than four reads met a returning beat");
    check_every_cycle(bench, drain, beat_cycles, block.release, last_beat + 1);
    check_turns(bench, part);
  }
}

// ARREADY is held low for 5 line periods from the 32nd texel read of frame 0,
// about 50 cycles into the walk of band 0 (panel of top_first_proof,
// 200-cycle latency). The reads in flight at its start return from its last
// cycle on, so no fill completes during the block and R beats arrive while
// the waiting reads go out. By its end the walkers have offered bands 0 and
// 1, so for one latency the reads are the misses of those bands that waited
// and any that the returning beats release.
void test_read_turns(Bench& bench, Scenario sc) {
  const auto started = std::chrono::steady_clock::now();
  const uint64_t line = sc.timing.line_cycles;
  sc.frames = 2;
  start(bench, sc);
  bench.mem().set_beat_log(true);

  const uint64_t vsync0 = vsync_cycle(bench, 0);
  const auto& reads = bench.mem().read_log();
  size_t seen = 0;
  uint32_t texels = 0;
  while (texels < 32) {
    if (bench.cycle() > vsync0 + bench.frame_cycles()) {
      bench.fail("frame 0 read fewer than 32 texel tiles");
    }
    bench.service_poses();
    bench.step();
    for (; seen < reads.size(); ++seen) {
      bool texel = classify(reads[seen].addr).kind == ReadKind::TEXEL;
      if (reads[seen].cycle > vsync0 && texel) ++texels;
    }
  }
  PortBlock block;
  block.from = bench.cycle();
  block.release = block.from + 5 * line;
  block.window_end = block.release + sc.memory.latency_min;
  bench.mem().set_ar_block(block.from, block.release);
  bench.mem().delay_in_flight(block.release);

  advance_to(bench, block.release);
  block.in_flight = bench.mem().outstanding();
  run_to_frames(bench, sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  report_counts(bench);
  check_window(bench, block, false);
  print_speed(bench, started);
}

// ARREADY is held low from active line 48 of frame 0 until 4 line periods
// after the vsync of frame 1. By its end both eyes hold misses of the last
// bands of frame 0, and the mesh reads of frame 1 are due. The walkers of
// frame 1 wait for their mesh, so for one latency the reads are the ones that
// waited and any that the returning beats of frame 0 release.
PortBlock start_frame_block(Bench& bench, Scenario& sc) {
  const uint64_t line = sc.timing.line_cycles;
  sc.frames = 3;
  start(bench, sc);
  bench.mem().set_beat_log(true);

  const uint64_t vsync1 = vsync_cycle(bench, 1);
  PortBlock block;
  block.from = vsync1 - 20 * line;
  block.release = vsync1 + 4 * line;
  block.window_end = block.release + sc.memory.latency_min;
  bench.mem().set_ar_block(block.from, block.release);
  return block;
}

void test_read_mesh_first(Bench& bench, Scenario sc) {
  const auto started = std::chrono::steady_clock::now();
  PortBlock block = start_frame_block(bench, sc);
  advance_to(bench, block.release);
  block.in_flight = bench.mem().outstanding();
  run_to_frames(bench, sc.frames);
  bench.compare_frames(1, 2, false);
  bench.check_protocol();
  report_counts(bench);
  check_window(bench, block, true);
  print_speed(bench, started);
}

// ===========================================================================
// Mesh reads of a frame start after a blocked read port
// ===========================================================================
// Mesh reads of one eye issued from its first mesh read after a frame start
// until the first beat of any of them returns
struct MeshGroup {
  int eye;
  uint32_t frame;
  uint64_t first_cycle;
  uint64_t last_cycle;
  uint64_t first_beat;
  std::vector<AxiMem::ReadRecord> reads;
};

MeshGroup find_mesh_group(Bench& bench, int eye, uint32_t frame) {
  MeshGroup group{eye, frame, UINT64_MAX, 0, UINT64_MAX, {}};
  const uint64_t frame_start = vsync_cycle(bench, frame) + 1;
  for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
    ReadClass kind = classify(read.addr);
    if (read.cycle < frame_start || kind.kind != ReadKind::MESH || kind.eye != eye) continue;
    group.first_cycle = read.cycle;
    break;
  }
  if (group.first_cycle == UINT64_MAX) return group;

  for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
    ReadClass kind = classify(beat.addr);
    if (beat.cycle <= group.first_cycle || kind.kind != ReadKind::MESH || kind.eye != eye) continue;
    group.first_beat = beat.cycle;
    break;
  }
  for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
    ReadClass kind = classify(read.addr);
    if (read.cycle < group.first_cycle || read.cycle >= group.first_beat) continue;
    if (kind.kind != ReadKind::MESH || kind.eye != eye) continue;
    group.reads.push_back(read);
    group.last_cycle = read.cycle;
  }
  return group;
}

// No texel read between the mesh reads of one group (Interface
// Specification, section 10). The streamer offers each burst whose row its
// ring can take in the cycle after the previous one is taken, so from the
// first of them to the last a mesh read always waits.
void check_group_unbroken(Bench& bench, const MeshGroup& group) {
  std::string rows;
  for (const AxiMem::ReadRecord& read : group.reads) {
    char text[48];
    std::snprintf(text, sizeof(text), " %llx/%u@%llu", (unsigned long long)(read.addr & 0xFFFFF),
                  read.beats, (unsigned long long)read.cycle);
    rows += text;
  }
  std::printf("%sframe %u mesh group of %zu reads, first beat at %llu:%s\n",
              eye_name(group.eye).c_str(), group.frame, group.reads.size(),
              (unsigned long long)group.first_beat, rows.c_str());
  for (const AxiMem::ReadRecord& read : bench.mem().read_log()) {
    if (read.cycle <= group.first_cycle || read.cycle >= group.last_cycle) continue;
    if (classify(read.addr).kind != ReadKind::TEXEL) continue;
    bench.check(false, "texel read " + read_label(read.addr) + " at cycle " +
                           std::to_string(read.cycle) + " between the frame " +
                           std::to_string(group.frame) + " mesh reads of " + eye_name(group.eye) +
                           "at cycles " + std::to_string(group.first_cycle) + " and " +
                           std::to_string(group.last_cycle));
    break;
  }
}

// Texel reads that may precede the first mesh read after the block: the one
// held on the AR channel and one more chosen before the mesh read was offered
constexpr uint32_t TEXEL_READS_AHEAD = 2;

// The stimulus of test_read_mesh_first. WALK_IDLE of an eye grows in frame 1
// only once its walker has started that frame, in the cycle after its mesh
// fetch starts (Belfort-ATW Microarchitecture, section 3), so an eye whose count
// grows between 64 cycles and 2 line periods after the vsync started its
// fetch at least 2 line periods before the block ended. Its first mesh read
// may then follow no more than TEXEL_READS_AHEAD texel reads.
void test_read_mesh_order(Bench& bench, Scenario sc) {
  const auto started = std::chrono::steady_clock::now();
  const uint64_t line = sc.timing.line_cycles;
  PortBlock block = start_frame_block(bench, sc);
  const uint64_t vsync1 = vsync_cycle(bench, 1);

  // Walker start of frame 1 seen in WALK_IDLE
  const uint64_t idle_base_cycle = vsync1 + 64;
  const uint64_t idle_seen_cycle = vsync1 + 2 * line;
  uint32_t idle_base[NUM_EYES], idle_seen[NUM_EYES], idle_release[NUM_EYES];
  bool fetch_started[NUM_EYES];
  advance_to(bench, idle_base_cycle);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    idle_base[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
  }
  advance_to(bench, idle_seen_cycle);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    idle_seen[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
    fetch_started[eye] = idle_seen[eye] > idle_base[eye];
  }
  advance_to(bench, block.release - 16);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    idle_release[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
    std::printf("%sWALK_IDLE %u, %u and %u at %llu, %llu and %llu cycles after the vsync of "
                "frame 1, mesh fetch %s\n",
                eye_name(eye).c_str(), idle_base[eye], idle_seen[eye], idle_release[eye],
                (unsigned long long)(idle_base_cycle - vsync1),
                (unsigned long long)(idle_seen_cycle - vsync1),
                (unsigned long long)(block.release - 16 - vsync1),
                fetch_started[eye] ? "started in the block" : "not seen in the block");
  }

  advance_to(bench, block.release);
  block.in_flight = bench.mem().outstanding();

  // Walker start after the block, reported only, because no document bounds
  // the cycles from a fetch start to its first offered read
  uint64_t late_seen[NUM_EYES] = {};
  for (int eye = 0; eye < NUM_EYES; ++eye) late_seen[eye] = fetch_started[eye] ? 0 : UINT64_MAX;
  while (bench.cycle() < block.window_end &&
         (late_seen[0] == UINT64_MAX || late_seen[1] == UINT64_MAX)) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (late_seen[eye] != UINT64_MAX) continue;
      uint32_t idle = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
      if (idle > idle_release[eye]) late_seen[eye] = bench.cycle();
    }
    bench.service_poses();
  }
  run_to_frames(bench, sc.frames);
  bench.compare_frames(1, 2, false);
  bench.check_protocol();
  report_counts(bench);

  // Reads of the window
  const std::vector<AxiMem::ReadRecord> drain = window_reads(bench, block);
  std::string order;
  for (size_t k = 0; k < drain.size() && k < 48; ++k) order += read_label(drain[k].addr) + " ";
  std::printf("%zu reads from cycle %llu\norder: %s\n", drain.size(),
              (unsigned long long)block.release, order.c_str());

  // Unbroken mesh groups of frames 1 and 2
  for (uint32_t frame = 1; frame < sc.frames; ++frame) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      MeshGroup group = find_mesh_group(bench, eye, frame);
      if (group.reads.size() < 2) {
        bench.check(false, eye_name(eye) + "frame " + std::to_string(frame) + " has " +
                               std::to_string(group.reads.size()) +
                               " mesh reads before its first mesh beat, too few to compare");
        continue;
      }
      check_group_unbroken(bench, group);
    }
  }

  // First mesh read of an eye whose fetch started in the block
  bool compared = false;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    if (!fetch_started[eye]) continue;
    compared = true;
    uint32_t texels_ahead = 0;
    size_t index = drain.size();
    for (size_t k = 0; k < drain.size(); ++k) {
      ReadClass read = classify(drain[k].addr);
      if (read.kind == ReadKind::MESH && read.eye == eye) {
        index = k;
        break;
      }
      if (read.kind == ReadKind::TEXEL) ++texels_ahead;
    }
    if (index == drain.size()) {
      bench.check(false, eye_name(eye) + "started its mesh fetch in the block and issued no "
                                         "mesh read in the window");
      continue;
    }
    std::printf("%sfirst mesh read is read %zu of the window, after %u texel reads\n",
                eye_name(eye).c_str(), index, texels_ahead);
    bench.check(texels_ahead <= TEXEL_READS_AHEAD,
                eye_name(eye) + "first mesh read of frame 1 followed " +
                    std::to_string(texels_ahead) + " texel reads after the block, more than " +
                    std::to_string(TEXEL_READS_AHEAD));
  }
  bench.check(compared, "no eye started its mesh fetch of frame 1 in the block");

  for (int eye = 0; eye < NUM_EYES; ++eye) {
    if (fetch_started[eye]) continue;
    if (late_seen[eye] == UINT64_MAX) {
      std::printf("%sWALK_IDLE did not grow in the window\n", eye_name(eye).c_str());
      continue;
    }
    uint32_t texels_after = 0;
    for (const AxiMem::ReadRecord& read : drain) {
      ReadClass kind = classify(read.addr);
      if (kind.kind == ReadKind::MESH && kind.eye == eye) break;
      if (kind.kind == ReadKind::TEXEL && read.cycle >= late_seen[eye]) ++texels_after;
    }
    std::printf("%sWALK_IDLE grew by cycle %llu, %llu cycles after the block, and %u texel reads "
                "followed before its first mesh read\n",
                eye_name(eye).c_str(), (unsigned long long)late_seen[eye],
                (unsigned long long)(late_seen[eye] - block.release), texels_after);
  }
  print_speed(bench, started);
}

// ===========================================================================
// Bounds of TAG_STALLS and WALK_IDLE
// ===========================================================================
// Frame 0 of a 2,880 x 8 window holds the texel reads of eye 0 until 10 line
// periods after its vsync, and frame 1 the mesh reads of eye 1 until 5. The
// holds are kept in different frames, because a missing mesh of one eye also
// idles the walker of the other. Eye 1 cannot offer a pixel group before its
// mesh arrives, and until then each cycle of its frame counts in WALK_IDLE,
// either with a band claimed or with a buffer free and bands left. Eye 0
// fills its request queue with requests whose data is held, and from then on
// each cycle in which its walker has a pair ready counts in TAG_STALLS. The
// queue holds at most 2,048 requests, which the walker offers within the 4
// line periods of the band (throughput, Interface Specification, section
// 8.8) after the slice 0 latch and the mesh.
void test_counter_bounds(Bench& bench, Scenario sc) {
  const auto started = std::chrono::steady_clock::now();
  PanelTiming& timing = sc.timing;
  timing.active_width = 2880;
  timing.active_height = 8;
  timing.frame_lines = timing.first_active_line + timing.active_height + 4;
  timing.line_cycles = timing.active_width / BAT_PIX_PER_CLK + 600;
  const uint64_t line = timing.line_cycles;
  sc.latch_lead0 = uint32_t((timing.first_active_line - 1) * line);
  sc.buffer_width = 2880;
  sc.buffer_height = 16;
  sc.pose_mode = PoseMode::RENDER;
  for (EyeScenario& eye : sc.eye) {
    eye.mesh = "identity";
    eye.source_scale = 1.0;
  }
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 300;
  sc.frames = 2;
  start(bench, sc);
  bench.mem().set_beat_log(true);

  const uint64_t vsync0 = vsync_cycle(bench, 0);
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  const uint64_t texel_hold = vsync0 + 10 * line;
  const uint64_t mesh_hold = vsync1 + 5 * line;
  bench.mem().add_hold(AxiHoldRange{0x1000000000ull, 0x1000000000ull, texel_hold, 0});
  bench.mem().add_hold(AxiHoldRange{0x3000100000ull, 0x100000ull, mesh_hold, vsync1});

  advance_to(bench, vsync0 - 200);
  const uint64_t clear_cycle = bench.cycle();
  bench.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();

  const uint64_t read_cycle = bench.cycle();
  uint32_t tag_stalls[NUM_EYES], walk_idle[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    tag_stalls[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_TAG_STALLS_OFFSET));
    walk_idle[eye] = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET));
    std::printf("%sTAG_STALLS %u WALK_IDLE %u over %llu cycles\n", eye_name(eye).c_str(),
                tag_stalls[eye], walk_idle[eye], (unsigned long long)(read_cycle - clear_cycle));
    bench.check(tag_stalls[eye] <= read_cycle - clear_cycle,
                eye_name(eye) + "TAG_STALLS exceeds the cycles since the clear");
    bench.check(walk_idle[eye] <= read_cycle - clear_cycle,
                eye_name(eye) + "WALK_IDLE exceeds the cycles since the clear");
    expect_value(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
                 eye_name(eye) + "UNDERFLOW_LINES");
    expect_value(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
                 sc.frames * timing.active_height, eye_name(eye) + "LINES_SENT");
  }
  expect_value(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_value(bench, BAT_LATCHES_OFFSET, sc.frames, "LATCHES");

  // Eye 1 idles at least until its first mesh beat
  uint64_t first_mesh_beat = UINT64_MAX;
  for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
    if (beat.cycle < vsync1) continue;
    ReadClass read = classify(beat.addr);
    if (read.kind == ReadKind::MESH && read.eye == 1) {
      first_mesh_beat = std::min(first_mesh_beat, beat.cycle);
    }
  }
  bench.check(bench.mem().held_bursts() > 0, "no read was held");
  const uint64_t walk_bound = first_mesh_beat - vsync1 - 16;
  std::printf("eye 1 first mesh beat %llu cycles after the vsync of frame 1, WALK_IDLE at least "
              "%llu\n",
              (unsigned long long)(first_mesh_beat - vsync1), (unsigned long long)walk_bound);
  bench.check(first_mesh_beat != UINT64_MAX && walk_idle[1] >= walk_bound,
              "eye 1 WALK_IDLE below the cycles before its first mesh beat");

  const uint64_t queue_full = line + sc.memory.latency_max + 4 * line;
  const uint64_t stall_bound = texel_hold - vsync0 - queue_full;
  std::printf("eye 0 TAG_STALLS at least %llu\n", (unsigned long long)stall_bound);
  bench.check(tag_stalls[0] >= stall_bound, "eye 0 TAG_STALLS below the cycles its held "
                                            "requests kept the queue full");

  // A disabled frame neither claims bands nor offers pairs
  bench.steps(bench.frame_cycles());
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_value(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_TAG_STALLS_OFFSET), tag_stalls[eye],
                 eye_name(eye) + "TAG_STALLS over a disabled frame");
    expect_value(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_WALK_IDLE_OFFSET), walk_idle[eye],
                 eye_name(eye) + "WALK_IDLE over a disabled frame");
  }
  print_speed(bench, started);
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_port_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv) {
  (void)seed;
  (void)argc;
  (void)argv;
  if (test == "read_turns") {
    test_read_turns(bench, scenario);
  } else if (test == "read_mesh_first") {
    test_read_mesh_first(bench, scenario);
  } else if (test == "read_mesh_order") {
    test_read_mesh_order(bench, scenario);
  } else if (test == "counter_bounds") {
    test_counter_bounds(bench, scenario);
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
