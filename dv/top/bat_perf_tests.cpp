// =============================================================================
// bat_perf_tests.cpp: throughput, late-latch and overfetch runs
// =============================================================================

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "bat_bench.h"
#include "bat_regs.h"
#include "bat_release_sets.h"

using namespace bat;

namespace {

// ===========================================================================
// Panel and targets
// ===========================================================================
constexpr uint32_t DEFAULT_WIDTH   = 2880;
constexpr uint32_t WINDOW_LINES    = 256;
constexpr uint32_t DEFAULT_CYCLES  = 1700;  // 3,000 pixels at 794 Mpixel/s on 450 MHz
constexpr uint32_t FIRST_ACTIVE    = 8;
constexpr uint32_t BLANK_AFTER     = 4;
constexpr uint32_t SLICE_LINES     = 32;
constexpr uint32_t FRAME_LEAD      = 8000;
constexpr uint32_t LATCH_LEAD      = 9200;
constexpr uint32_t LATCH_LEAD0     = 10000;
constexpr double   DEFAULT_SCALE   = 1.2;
constexpr uint32_t LATENCY_MIN     = 300;
constexpr uint32_t LATENCY_MAX     = 600;
constexpr uint32_t LATCH_TARGET    = 10200;
constexpr double   OVERFETCH_LIMIT = 1.25;
constexpr double   MESH_UNIT       = 16384.0;
constexpr uint32_t READ_DELAY      = 200;
constexpr uint32_t SUBMIT_DELAY    = 2000;
constexpr uint32_t POSE_PUSH_AHEAD = 3000;
constexpr uint32_t POSE_DUE_AHEAD  = 2000;

// Panel size, set once from the arguments
uint32_t panel_width   = DEFAULT_WIDTH;
uint32_t panel_height  = DEFAULT_WIDTH;
uint32_t line_cycles   = DEFAULT_CYCLES;
uint32_t source_texels = 3456;
double source_scale    = DEFAULT_SCALE;

uint32_t beats_per_line() { return panel_width / BAT_PIX_PER_CLK; }
uint32_t frame_lines() { return FIRST_ACTIVE + WINDOW_LINES + BLANK_AFTER; }
uint32_t slices() { return (WINDOW_LINES + SLICE_LINES - 1) / SLICE_LINES; }

// ===========================================================================
// Run options
// ===========================================================================
struct Options {
  std::string test = "throughput";
  uint64_t seed = 1;
  uint32_t frames = 3;
  double roll = 15.0;       // degrees about the view axis
  double pitch = 0.0;
  double yaw = 0.0;
  double spread = 0.0;      // red-to-blue vertical spread in texels
  bool spread_edge = false;  // spread from zero at the centre to full at the edge
  uint32_t format = BAT_FMT_RGBA8_UNORM;
  uint32_t rgap_percent = 0;
  uint32_t arstall_percent = 0;
  bool top_window = false;  // window at the top of the panel, else centred
  bool in_order = false;    // memory returns oldest first
  bool new_buffer = false;  // a new submission before every frame
  bool ramp = false;        // angle from 0.9 to 1.0 of full across the slices
  uint32_t latency_min = LATENCY_MIN;
  uint32_t latency_max = LATENCY_MAX;
  uint64_t max_cycles = 0;  // stop early to measure the simulation rate
  uint32_t need_sets = 0;   // share of groups that must reach this many sets in one bank
  double need_share = 0.0;
  bool sets_only = false;   // count the release sets and stop
};

// ===========================================================================
// Pose arithmetic
// ===========================================================================
struct Quat {
  double w, x, y, z;
};

Quat multiply(const Quat& a, const Quat& b) {
  return {a.w * b.w - a.x * b.x - a.y * b.y - a.z * b.z,
          a.w * b.x + a.x * b.w + a.y * b.z - a.z * b.y,
          a.w * b.y - a.x * b.z + a.y * b.w + a.z * b.x,
          a.w * b.z + a.x * b.y - a.y * b.x + a.z * b.w};
}

Quat axis_angle(double x, double y, double z, double degrees) {
  double half = degrees * M_PI / 360.0;
  return {std::cos(half), x * std::sin(half), y * std::sin(half), z * std::sin(half)};
}

int32_t q30(double value) { return int32_t(std::llround(value * double(1 << 30))); }

// Delta rotation of one slice, scaled by the slice's share of the full angle
bat_pose_t slice_pose(const bat_pose_t& render, const Options& options, double share) {
  Quat base = {render.q[0] / double(1 << 30), render.q[1] / double(1 << 30),
               render.q[2] / double(1 << 30), render.q[3] / double(1 << 30)};
  Quat delta = multiply(multiply(axis_angle(0, 0, 1, options.roll * share),
                                 axis_angle(1, 0, 0, options.pitch * share)),
                        axis_angle(0, 1, 0, options.yaw * share));
  Quat latched = multiply(base, delta);
  bat_pose_t pose = render;
  pose.q[0] = q30(latched.w);
  pose.q[1] = q30(latched.x);
  pose.q[2] = q30(latched.y);
  pose.q[3] = q30(latched.z);
  return pose;
}

// ===========================================================================
// Rectilinear mesh with a vertical red-to-blue offset
// ===========================================================================
// Red sits half the spread above green and blue half below, so the red and
// blue footprints of a pixel are the spread apart in y before any rotation.
// With edge_ramp the spread scales with the vertex's distance from the panel
// centre, reaching its full value at the left and right edges and held there
// beyond them, as lateral aberration grows with the field angle.
void write_flat_mesh(AxiMem& mem, const EyeConfig& eye, double focal, double centre_x,
                     double centre_y, double spread_units, bool edge_ramp) {
  uint32_t cell = 1u << eye.mesh_cell_log2;
  uint32_t columns = (panel_width + cell - 1) / cell + 1;
  uint32_t rows = (WINDOW_LINES + cell - 1) / cell + 1;
  const double channel_offset[NUM_CHANNELS] = {-0.5 * spread_units, 0.0, 0.5 * spread_units};
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t column = 0; column < columns; ++column) {
      double tx = (double(column * cell) - centre_x) / focal * MESH_UNIT;
      double ty = (double(row * cell) - centre_y) / focal * MESH_UNIT;
      double edge_share = (double(column * cell) - centre_x) / centre_x;
      edge_share = std::hypot(edge_share, (double(row * cell) - centre_y) / centre_x);
      double share = edge_ramp ? std::min(1.0, edge_share) : 1.0;
      uint8_t record[16] = {};
      for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
        double component[2] = {tx, ty + share * channel_offset[channel]};
        for (int axis = 0; axis < 2; ++axis) {
          double rounded = std::min(32767.0, std::max(-32768.0, std::floor(component[axis] + 0.5)));
          uint16_t bits = uint16_t(int16_t(rounded));
          record[4 * channel + 2 * axis] = uint8_t(bits);
          record[4 * channel + 2 * axis + 1] = uint8_t(bits >> 8);
        }
      }
      mem.write(eye.mesh_base + uint64_t(row) * eye.mesh_stride + 16ull * column, record, 16);
    }
  }
}

// ===========================================================================
// Perf run
// ===========================================================================
struct SliceTiming {
  uint64_t latch_cycle = 0;       // predicted from the latch rule
  uint64_t first_beat_cycle = 0;  // first beat of the slice's first line, left eye
  bool seen = false;
  bool exact = false;             // taken in a cycle the loop stepped itself
  uint32_t latch_last = 0;        // LATCH_LAST read after the first beat
  bool read = false;
};

struct FrameBytes {
  uint64_t eye[NUM_EYES] = {};
  uint64_t mesh = 0;
};

class PerfRun {
 public:
  PerfRun(Bench& bench, const Options& options) : bench_(bench), options_(options) {}

  void setup();
  void report_release_sets();
  void run();
  void report_and_check();

 private:
  Scenario scenario() const;
  void schedule();
  void submit(uint32_t id);
  void note_beats(uint64_t before, uint64_t after, uint64_t cycle, bool exact);
  void after_vsync(uint32_t frame);
  uint64_t vsync_cycle(uint32_t frame) const {
    return first_vsync_ + uint64_t(frame) * frame_lines() * line_cycles;
  }
  uint32_t read_eye(int eye, uint32_t offset) {
    return bench_.read_reg(BAT_EYE_CNT_REG(eye, offset));
  }
  uint64_t read_pair(uint32_t low_addr, uint32_t high_addr) {
    uint64_t low = bench_.read_reg(low_addr);
    uint64_t high = bench_.read_reg(high_addr);
    return high << 32 | low;
  }

  Bench& bench_;
  Options options_;
  Scenario scenario_;
  uint64_t first_vsync_ = 0;
  uint32_t next_id_ = 0x100;

  struct Push {
    uint64_t push_cycle;
    uint64_t timestamp;
    bat_pose_t pose;
  };
  std::vector<Push> pushes_;
  size_t next_push_ = 0;
  std::vector<SliceTiming> slice_;       // [frame * slices + slice]
  std::vector<FrameBytes> frame_bytes_;  // snapshot of each completed frame
  std::vector<bool> frame_bytes_read_;
  std::vector<bool> submitted_;
  std::vector<uint64_t> pending_reads_;  // slice indices waiting for a LATCH_LAST read
  uint32_t inexact_beats_ = 0;
  std::chrono::steady_clock::time_point started_;
};

Scenario PerfRun::scenario() const {
  Scenario sc;
  sc.timing.active_width = panel_width;
  sc.timing.active_height = WINDOW_LINES;
  sc.timing.first_active_line = FIRST_ACTIVE;
  sc.timing.frame_lines = frame_lines();
  sc.timing.line_cycles = line_cycles;
  sc.timing.pix_per_clk = BAT_PIX_PER_CLK;

  // The panel pulls one beat per cycle through the active part of a line
  sc.timing.rate_num = 1;
  sc.timing.rate_den = 1;
  sc.timing.stall_percent = 0;
  sc.slice_lines = SLICE_LINES;
  sc.frame_lead = FRAME_LEAD;
  sc.latch_lead = LATCH_LEAD;
  sc.latch_lead0 = LATCH_LEAD0;
  sc.buffer_width = source_texels;
  sc.buffer_height = source_texels;
  sc.frames = options_.frames;
  sc.pose_mode = PoseMode::RENDER;
  sc.memory.latency_min = options_.latency_min;
  sc.memory.latency_max = options_.latency_max;
  sc.memory.reorder = !options_.in_order;
  sc.memory.rgap_percent = options_.rgap_percent;
  sc.memory.arstall_percent = options_.arstall_percent;
  sc.format = options_.format;
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    sc.eye[eye].mesh = "identity";
    sc.eye[eye].source_scale = source_scale;
    sc.eye[eye].pattern = Pattern::TILE_EDGES;
    sc.eye[eye].seed = 31 + eye + options_.seed * 100;
    sc.eye[eye].border_color =
        eye == 0 ? (300u << 20 | 200u << 10 | 100u) : (60u << 20 | 500u << 10 | 900u);
  }
  return sc;
}

void PerfRun::setup() {
  started_ = std::chrono::steady_clock::now();
  scenario_ = scenario();
  bench_.build(scenario_);

  // Window meshes, replacing the bench's centred identity mesh
  double focal = panel_width / 2.0;
  double window_top = options_.top_window ? 0.0 : (panel_height - WINDOW_LINES) / 2.0;
  double spread_units = options_.spread / (focal * source_scale) * MESH_UNIT;
  FrameConfig config = bench_.frame_config(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    write_flat_mesh(bench_.mem(), config.eye[eye], focal, panel_width / 2.0,
                    panel_height / 2.0 - window_top, spread_units, options_.spread_edge);
  }

  bench_.release_reset();
  bench_.steps(4);
  bench_.program();
  bench_.start_display();
  first_vsync_ = bench_.first_vsync_cycle();
  schedule();
  uint64_t frame_cycles = uint64_t(frame_lines()) * line_cycles;
  bench_.set_watchdog((options_.frames + 3) * frame_cycles + 20000);
  std::printf("setup: %u frames of %u cycles, first vsync in cycle %llu, %.1f s\n",
              options_.frames, unsigned(frame_cycles), (unsigned long long)first_vsync_,
              std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count());
}

// Pose pushes: one per slice, due shortly before its latch
void PerfRun::schedule() {
  const bat_pose_t render = bench_.frame_config(0).buffer.render_pose;
  std::vector<std::vector<bat_pose_t>> frame_poses(options_.frames);
  slice_.assign(size_t(options_.frames) * slices(), SliceTiming());
  uint64_t time_offset = bench_.cycle() - bench_.time_base();
  for (uint32_t frame = 0; frame < options_.frames; ++frame) {
    for (uint32_t slice = 0; slice < slices(); ++slice) {
      double share = options_.ramp ? 0.9 + 0.1 * slice / double(slices() - 1) : 1.0;
      bat_pose_t pose = slice_pose(render, options_, share);
      frame_poses[frame].push_back(pose);
      int64_t lead = slice == 0 ? LATCH_LEAD0 : LATCH_LEAD;
      int64_t offset = int64_t(FIRST_ACTIVE + slice * SLICE_LINES) * line_cycles - lead;
      uint64_t latch = vsync_cycle(frame) + uint64_t(std::max<int64_t>(9, offset));
      slice_[frame * slices() + slice].latch_cycle = latch;
      Push push;
      push.pose = pose;
      push.push_cycle = latch > POSE_PUSH_AHEAD ? latch - POSE_PUSH_AHEAD : 0;
      push.timestamp = latch - POSE_DUE_AHEAD - time_offset;
      pushes_.push_back(push);
    }
  }
  bench_.set_frame_poses(frame_poses);
  frame_bytes_.assign(options_.frames + 1, FrameBytes());
  frame_bytes_read_.assign(options_.frames + 1, false);
  submitted_.assign(options_.frames + 1, false);
}

// A new submission of the same buffer, taken at the next frame start
void PerfRun::submit(uint32_t id) {
  const EyeBuffer& buffer = bench_.frame_config(0).buffer;
  bench_.write_reg(BAT_SUB_ID_OFFSET, id);
  bench_.write_reg(BAT_SUB_FORMAT_OFFSET, buffer.format);
  bench_.write_reg(BAT_SUB_WIDTH_OFFSET, buffer.width);
  bench_.write_reg(BAT_SUB_HEIGHT_OFFSET, buffer.height);
  bench_.write_reg(BAT_SUB_PITCH_OFFSET, buffer.pitch);
  bench_.write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(buffer.base[0]));
  bench_.write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(buffer.base[0] >> 32));
  bench_.write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(buffer.base[1]));
  bench_.write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(buffer.base[1] >> 32));
  const uint32_t pose_regs[7] = {BAT_SUB_QW_OFFSET, BAT_SUB_QX_OFFSET, BAT_SUB_QY_OFFSET,
                                 BAT_SUB_QZ_OFFSET, BAT_SUB_TX_OFFSET, BAT_SUB_TY_OFFSET,
                                 BAT_SUB_TZ_OFFSET};
  for (int i = 0; i < 4; ++i) bench_.write_reg(pose_regs[i], uint32_t(buffer.render_pose.q[i]));
  for (int i = 0; i < 3; ++i) bench_.write_reg(pose_regs[4 + i], uint32_t(buffer.render_pose.t[i]));
  bench_.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);

  // Keep the retire FIFO from filling
  bench_.read_reg(BAT_RETIRE_ID_OFFSET);
}

// Slice starts among the left-eye beats taken since the last call
void PerfRun::note_beats(uint64_t before, uint64_t after, uint64_t cycle, bool exact) {
  uint64_t slice_beats = uint64_t(SLICE_LINES) * beats_per_line();
  uint64_t frame_beats = uint64_t(WINDOW_LINES) * beats_per_line();
  for (uint64_t beat = before; beat < after; ++beat) {
    uint64_t frame = beat / frame_beats;
    uint64_t within = beat % frame_beats;
    if (within % slice_beats != 0 || frame >= options_.frames) continue;
    uint64_t index = frame * slices() + within / slice_beats;
    SliceTiming& timing = slice_[index];
    timing.first_beat_cycle = cycle;
    timing.seen = true;
    timing.exact = exact;
    pending_reads_.push_back(index);
  }
}

void PerfRun::after_vsync(uint32_t frame) {
  // Byte counters of the frame just ended
  if (frame >= 1 && !frame_bytes_read_[frame - 1] &&
      bench_.cycle() >= vsync_cycle(frame) + READ_DELAY) {
    FrameBytes& bytes = frame_bytes_[frame - 1];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bytes.eye[eye] = read_pair(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET),
                                 BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
    }
    bytes.mesh = read_pair(BAT_MESH_BYTES_LO_OFFSET, BAT_MESH_BYTES_HI_OFFSET);
    frame_bytes_read_[frame - 1] = true;
  }

  // Next frame's submission
  if (options_.new_buffer && frame + 1 < options_.frames && !submitted_[frame + 1] &&
      bench_.cycle() >= vsync_cycle(frame) + SUBMIT_DELAY) {
    submit(next_id_++);
    submitted_[frame + 1] = true;
  }
}

void PerfRun::run() {
  bool stopped = false;
  uint64_t end = vsync_cycle(options_.frames) + READ_DELAY + 64;
  while (bench_.cycle() < end) {
    if (options_.max_cycles != 0 && bench_.cycle() >= options_.max_cycles) {
      double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
      std::printf("simulated %llu cycles in %.1f s, %.0f cycles per second\n",
                  (unsigned long long)bench_.cycle(), seconds, double(bench_.cycle()) / seconds);
      bench_.fail("stopped at +max_cycles before the run ended");
    }
    uint64_t beats = bench_.display().beats(0);
    uint64_t cycle = bench_.cycle();

    // Pose pushes
    while (next_push_ < pushes_.size() && pushes_[next_push_].push_cycle <= bench_.cycle()) {
      const Push& push = pushes_[next_push_++];
      bench_.stage_pose(push.pose, push.timestamp);
      bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
    }

    // LATCH_LAST of the slice that started last
    if (!pending_reads_.empty() &&
        bench_.cycle() >= slice_[pending_reads_.front()].first_beat_cycle + READ_DELAY) {
      SliceTiming& timing = slice_[pending_reads_.front()];
      timing.latch_last = bench_.read_reg(BAT_LATCH_LAST_OFFSET);
      timing.read = true;
      pending_reads_.erase(pending_reads_.begin());
    }

    uint32_t vsyncs = uint32_t(bench_.display().vsync_count());
    if (vsyncs >= 1) after_vsync(vsyncs - 1);

    // Disable from the frame after the last one
    if (!stopped && vsyncs >= options_.frames) {
      bench_.stop_engine();
      stopped = true;
    }

    // Beats taken during an APB transfer above cannot be placed to the cycle
    note_beats(beats, bench_.display().beats(0), cycle, false);
    beats = bench_.display().beats(0);
    cycle = bench_.cycle();
    bench_.step();
    note_beats(beats, bench_.display().beats(0), cycle, true);
  }

  for (const SliceTiming& timing : slice_) {
    if (!timing.seen || !timing.exact) ++inexact_beats_;
  }
}

// ===========================================================================
// Results
// ===========================================================================
// Sets per bank that each four-pixel group releases into, from the model's
// sample positions and the set mapping of the specification
void PerfRun::report_release_sets() {
  FrameConfig config = bench_.frame_config(0);
  FrameResult model = bench_.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    ReleaseSets counts = count_release_sets(model.eye[eye], config.buffer.width,
                                            config.buffer.height, BAT_CACHE_LINES, 4);
    std::string histogram;
    for (uint32_t sets = 0; sets < counts.groups.size(); ++sets) {
      if (counts.groups[sets] == 0) continue;
      histogram += " " + std::to_string(sets) + ":" + std::to_string(counts.groups[sets]);
    }
    std::printf("release sets eye %d: %llu four-pixel groups by most sets in one bank%s, "
                "%.3f sets in the busiest bank per group\n",
                eye, (unsigned long long)counts.group_count, histogram.c_str(),
                counts.group_count ? double(counts.busiest_sets) / counts.group_count : 0.0);
    if (options_.need_sets != 0) {
      double share = counts.share_at_least(options_.need_sets);
      std::printf("release sets eye %d: %.3f of the groups reach %u sets in one bank, %.3f "
                  "needed\n",
                  eye, share, options_.need_sets, options_.need_share);
      bench_.check(share >= options_.need_share,
                   "eye " + std::to_string(eye) + ": the stimulus reaches " +
                       std::to_string(options_.need_sets) + " sets in one bank in too few groups");
    }
  }
}

void PerfRun::report_and_check() {
  const std::string& test = options_.test;
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
  std::printf("simulated %llu cycles in %.1f s, %.0f cycles per second\n",
              (unsigned long long)bench_.cycle(), seconds, double(bench_.cycle()) / seconds);

  // Pixels against the model, line by line
  // Every frame has the same poses and buffer, so one model frame serves all
  FrameResult model = bench_.model_frame(0);
  uint64_t display_underflow = 0;
  uint64_t wrong_lines = 0;
  for (uint32_t frame = 0; frame < options_.frames; ++frame) {
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (bench_.display().frames(eye).size() <= frame) {
        bench_.check(false, "frame " + std::to_string(frame) + " of eye " + std::to_string(eye) +
                                " was not received");
        continue;
      }
      const Frame& seen = bench_.display().frames(eye)[frame];
      const EyeResult& want = model.eye[eye];
      uint32_t black = 0, wrong = 0;
      std::string black_lines;
      for (uint32_t y = 0; y < want.height; ++y) {
        bool exact = true, dark = true, model_dark = true;
        uint32_t first_x = 0;
        for (uint32_t x = 0; x < want.width; ++x) {
          if (exact && seen.at(x, y) != want.at(x, y)) first_x = x;
          exact = exact && seen.at(x, y) == want.at(x, y);
          dark = dark && seen.at(x, y) == 0;
          model_dark = model_dark && want.at(x, y) == 0;
        }
        if (exact) continue;
        if (dark && !model_dark) {
          ++black;
          if (black <= 64) black_lines += " " + std::to_string(y);
        } else {
          if (wrong < 4) {
            std::printf("mismatch frame %u eye %d line %u from pixel %u: expected 0x%08x seen "
                        "0x%08x\n",
                        frame, eye, y, first_x, want.at(first_x, y), seen.at(first_x, y));
          }
          ++wrong;
        }
      }
      std::printf("frame %u eye %d: %u black lines, %u wrong lines\n", frame, eye, black, wrong);
      if (black != 0) std::printf("  black lines:%s\n", black_lines.c_str());
      display_underflow += black;
      wrong_lines += wrong;
    }
  }
  bench_.check(wrong_lines == 0, std::to_string(wrong_lines) + " lines neither exact nor black");
  bench_.check_protocol();

  // Model statistics of frame 0
  uint64_t model_stalls[NUM_EYES] = {};
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeResult& result = model.eye[eye];
    int32_t v_min = INT32_MAX, v_max = INT32_MIN, u_min = INT32_MAX, u_max = INT32_MIN;
    uint64_t valid = 0;
    for (const ChannelSample& sample : result.samples) {
      if (!sample.valid) continue;
      ++valid;
      u_min = std::min(u_min, sample.u);
      u_max = std::max(u_max, sample.u);
      v_min = std::min(v_min, sample.v);
      v_max = std::max(v_max, sample.v);
    }
    model_stalls[eye] = uint64_t(options_.frames) * result.step_stalls;
    bench_.check(!result.tiles.empty(),
                 "eye " + std::to_string(eye) + " samples no texel inside its buffer");
    std::printf("model eye %d: %zu unique tiles, %llu step stalls per frame, valid samples %llu, "
                "u %.1f to %.1f, v %.1f to %.1f texels\n",
                eye, result.tiles.size(), (unsigned long long)result.step_stalls,
                (unsigned long long)valid, u_min / 256.0, u_max / 256.0, v_min / 256.0,
                v_max / 256.0);
  }

  // Counters
  uint32_t latches = bench_.read_reg(BAT_LATCHES_OFFSET);
  uint32_t stale = bench_.read_reg(BAT_STALE_LATCHES_OFFSET);
  uint32_t timing_errors = bench_.read_reg(BAT_TIMING_ERRORS_OFFSET);
  uint32_t latch_max = bench_.read_reg(BAT_LATCH_MAX_OFFSET);
  std::printf("LATCHES %u, STALE_LATCHES %u, TIMING_ERRORS %u, LATCH_MAX %u\n", latches, stale,
              timing_errors, latch_max);
  bench_.check(latches == options_.frames * slices(),
               "LATCHES is " + std::to_string(latches) + ", expected " +
                   std::to_string(options_.frames * slices()));
  bench_.check(stale == 0, "STALE_LATCHES is " + std::to_string(stale));
  bench_.check(timing_errors == 0, "TIMING_ERRORS is " + std::to_string(timing_errors));

  uint64_t counted_underflow = 0;
  uint32_t abandoned_bands[NUM_EYES] = {};
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint32_t underflow = read_eye(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET);
    uint32_t abandoned = read_eye(eye, BAT_EYE_ABANDONED_BANDS_OFFSET);
    abandoned_bands[eye] = abandoned;
    uint32_t step_stalls = read_eye(eye, BAT_EYE_STEP_STALLS_OFFSET);
    uint32_t tag_stalls = read_eye(eye, BAT_EYE_TAG_STALLS_OFFSET);
    uint32_t walk_idle = read_eye(eye, BAT_EYE_WALK_IDLE_OFFSET);
    uint32_t lines_sent = read_eye(eye, BAT_EYE_LINES_SENT_OFFSET);
    std::printf("eye %d: UNDERFLOW_LINES %u ABANDONED_BANDS %u STEP_STALLS %u TAG_STALLS %u "
                "WALK_IDLE %u LINES_SENT %u\n",
                eye, underflow, abandoned, step_stalls, tag_stalls, walk_idle, lines_sent);
    counted_underflow += underflow;
    bench_.check(lines_sent == options_.frames * WINDOW_LINES,
                 "eye " + std::to_string(eye) + " LINES_SENT is " + std::to_string(lines_sent));
    bench_.check(step_stalls == model_stalls[eye],
                 "eye " + std::to_string(eye) + " STEP_STALLS is " + std::to_string(step_stalls) +
                     ", model gives " + std::to_string(model_stalls[eye]));
  }
  std::printf("underflow lines: %llu counted, %llu black lines seen by the display\n",
              (unsigned long long)counted_underflow, (unsigned long long)display_underflow);
  bench_.check(counted_underflow == display_underflow,
               "UNDERFLOW_LINES disagree with the black lines the display received");

  // Late latch, measured from the predicted latch cycle and read back
  uint32_t measured_max = 0, read_max = 0, disagree = 0, inclusive = 0;
  for (uint32_t index = 0; index < slice_.size(); ++index) {
    const SliceTiming& timing = slice_[index];
    uint32_t frame = index / slices(), slice = index % slices();
    if (!timing.seen) {
      bench_.check(false, "first beat of frame " + std::to_string(frame) + " slice " +
                              std::to_string(slice) + " not seen");
      continue;
    }
    uint32_t measured = uint32_t(timing.first_beat_cycle - timing.latch_cycle);
    measured_max = std::max(measured_max, measured);
    read_max = std::max(read_max, timing.latch_last);
    // The specification leaves open whether the latch cycle itself is counted
    int64_t offset = int64_t(timing.latch_last) - int64_t(measured);
    if (!timing.read || offset < 0 || offset > 1) ++disagree;
    if (timing.read && offset == 1) ++inclusive;
    std::printf("latch frame %u slice %u: predicted latch %llu, first beat %llu, measured %u, "
                "LATCH_LAST %u\n",
                frame, slice, (unsigned long long)timing.latch_cycle,
                (unsigned long long)timing.first_beat_cycle, measured, timing.latch_last);
  }
  std::printf("late latch: measured worst %u cycles, LATCH_LAST worst %u, LATCH_MAX %u, "
              "%u slices where LATCH_LAST is one above the measurement, %u where it differs "
              "further\n",
              measured_max, read_max, latch_max, inclusive, disagree);
  bench_.check(inexact_beats_ == 0, std::to_string(inexact_beats_) +
                                        " slice starts could not be timed to the cycle");

  // Overfetch of every frame
  double worst_ratio = 0.0;
  for (uint32_t frame = 0; frame < options_.frames; ++frame) {
    if (!frame_bytes_read_[frame]) {
      bench_.check(false, "FRAME_BYTES of frame " + std::to_string(frame) + " not read");
      continue;
    }
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      uint64_t unique = uint64_t(model.eye[eye].tiles.size()) * model.eye[eye].tile_bytes;
      double ratio = unique ? double(frame_bytes_[frame].eye[eye]) / double(unique) : 0.0;
      std::printf("overfetch frame %u eye %d: FRAME_BYTES %llu, unique tile bytes %llu, "
                  "ratio %.3f\n",
                  frame, eye, (unsigned long long)frame_bytes_[frame].eye[eye],
                  (unsigned long long)unique, ratio);
      // An abandoned band may never be fetched, so the floor holds only without one
      bool cold = frame == 0 || options_.new_buffer;
      if (cold) worst_ratio = std::max(worst_ratio, ratio);
      if (cold && abandoned_bands[eye] != 0) {
        std::printf("  unique-tile floor not checked, %u bands abandoned\n", abandoned_bands[eye]);
      } else if (cold) {
        bench_.check(frame_bytes_[frame].eye[eye] >= unique,
                     "frame " + std::to_string(frame) + " eye " + std::to_string(eye) +
                         " read fewer bytes than its unique tiles from a cleared cache");
      }
    }
    std::printf("frame %u: MESH_BYTES %llu\n", frame,
                (unsigned long long)frame_bytes_[frame].mesh);
  }

  // Memory-side totals, when every read belongs to the frames counted
  uint64_t counted = 0;
  for (uint32_t frame = 0; frame < options_.frames; ++frame) {
    counted += frame_bytes_[frame].eye[0] + frame_bytes_[frame].eye[1] + frame_bytes_[frame].mesh;
  }
  std::printf("memory: %llu bytes served, %llu bytes in the frame counters, %u most outstanding\n",
              (unsigned long long)bench_.mem().bytes(), (unsigned long long)counted,
              bench_.mem().max_outstanding());
  bench_.check(counted == bench_.mem().bytes(),
               "byte counters differ from the bytes the memory served");

  // Targets
  if (test == "throughput" || test == "both") {
    bench_.check(counted_underflow == 0 && display_underflow == 0,
                 "throughput target missed: " + std::to_string(counted_underflow) +
                     " underflow lines counted, " + std::to_string(display_underflow) + " seen");
  } else if (test == "latch") {
    bool met = measured_max <= LATCH_TARGET && latch_max <= LATCH_TARGET;
    bench_.check(met && read_max <= LATCH_TARGET,
                 "late-latch target missed: measured " + std::to_string(measured_max) +
                     ", LATCH_MAX " + std::to_string(latch_max) + " cycles");
    bench_.check(disagree == 0, std::to_string(disagree) +
                                    " slices where LATCH_LAST differs from the measurement");
    bench_.check(latch_max == read_max, "LATCH_MAX differs from the largest LATCH_LAST read");
  }
  if (test == "overfetch" || test == "both") {
    bench_.check(worst_ratio <= OVERFETCH_LIMIT,
                 "overfetch target missed: ratio " + std::to_string(worst_ratio));
  }
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
int main(int argc, char** argv) {
  Options options;
  bool frames_given = false;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (std::strncmp(arg, "+test=", 6) == 0) options.test = arg + 6;
    if (std::strncmp(arg, "+seed=", 6) == 0) options.seed = std::strtoull(arg + 6, nullptr, 0);
    if (std::strncmp(arg, "+frames=", 8) == 0) {
      options.frames = uint32_t(std::atoi(arg + 8));
      frames_given = true;
    }
    if (std::strncmp(arg, "+roll=", 6) == 0) options.roll = std::atof(arg + 6);
    if (std::strncmp(arg, "+pitch=", 7) == 0) options.pitch = std::atof(arg + 7);
    if (std::strncmp(arg, "+yaw=", 5) == 0) options.yaw = std::atof(arg + 5);
    if (std::strncmp(arg, "+spread=", 8) == 0) options.spread = std::atof(arg + 8);
    if (std::strncmp(arg, "+latency_min=", 13) == 0) {
      options.latency_min = uint32_t(std::atoi(arg + 13));
    }
    if (std::strncmp(arg, "+latency_max=", 13) == 0) {
      options.latency_max = uint32_t(std::atoi(arg + 13));
    }
    if (std::strncmp(arg, "+max_cycles=", 12) == 0) {
      options.max_cycles = std::strtoull(arg + 12, nullptr, 0);
    }
    if (std::strncmp(arg, "+format=", 8) == 0) options.format = uint32_t(std::atoi(arg + 8));
    if (std::strncmp(arg, "+rgap=", 6) == 0) options.rgap_percent = uint32_t(std::atoi(arg + 6));
    if (std::strncmp(arg, "+arstall=", 9) == 0) {
      options.arstall_percent = uint32_t(std::atoi(arg + 9));
    }
    if (std::strncmp(arg, "+scale=", 7) == 0) source_scale = std::atof(arg + 7);
    if (std::strncmp(arg, "+width=", 7) == 0) panel_width = uint32_t(std::atoi(arg + 7));
    if (std::strncmp(arg, "+line_cycles=", 13) == 0) {
      line_cycles = uint32_t(std::atoi(arg + 13));
    }
    if (std::strcmp(arg, "+spread_edge") == 0) options.spread_edge = true;
    if (std::strcmp(arg, "+new_buffer") == 0) options.new_buffer = true;
    if (std::strcmp(arg, "+window=top") == 0) options.top_window = true;
    if (std::strcmp(arg, "+in_order") == 0) options.in_order = true;
    if (std::strcmp(arg, "+ramp") == 0) options.ramp = true;
    if (std::strncmp(arg, "+need_sets=", 11) == 0) {
      options.need_sets = uint32_t(std::atoi(arg + 11));
    }
    if (std::strncmp(arg, "+need_share=", 12) == 0) options.need_share = std::atof(arg + 12);
    if (std::strcmp(arg, "+sets_only") == 0) options.sets_only = true;
  }

  if (options.test == "latch") {
    options.new_buffer = true;
  } else if (options.test == "overfetch" || options.test == "both" ||
             options.test == "release") {
    if (!frames_given) options.frames = 1;
  } else if (options.test != "throughput") {
    std::printf("FAIL unknown test %s\n", options.test.c_str());
    return 1;
  }
  if (options.frames == 0) {
    std::printf("FAIL +frames must be at least 1\n");
    return 1;
  }
  if (panel_width % 16 != 0 || panel_width / BAT_PIX_PER_CLK >= line_cycles) {
    std::printf("FAIL +width must be a multiple of 16 that fits in +line_cycles\n");
    return 1;
  }
  if (!(source_scale >= 0.5 && source_scale <= 4.0)) {
    std::printf("FAIL +scale must lie between 0.5 and 4\n");
    return 1;
  }
  panel_height = panel_width;
  source_texels = (uint32_t(std::lround(panel_width * source_scale)) + 3) / 4 * 4;

  Bench bench(options.test, options.seed, argc, argv);
  std::printf("perf %s: roll %.1f pitch %.1f yaw %.1f degrees, spread %.1f texels%s, %s window, "
              "%s memory with latency %u to %u cycles, %u%% R gaps, %u%% ARREADY stalls, "
              "%u frames\n",
              options.test.c_str(), options.roll, options.pitch, options.yaw, options.spread,
              options.spread_edge ? " at the edge" : "", options.top_window ? "top" : "centred",
              options.in_order ? "in-order" : "reordering", options.latency_min,
              options.latency_max, options.rgap_percent, options.arstall_percent, options.frames);
  if (options.new_buffer) std::printf("a new submission before every frame\n");
  std::printf("panel %u pixels by %u lines of %u cycles, %d pixels per beat, scale %.2f, buffer "
              "%u texels square, format %u\n",
              panel_width, WINDOW_LINES, line_cycles, BAT_PIX_PER_CLK, source_scale,
              source_texels, options.format);
  PerfRun run(bench, options);
  run.setup();
  run.report_release_sets();
  if (options.sets_only) {
    bench.pass();
    return 0;
  }
  run.run();
  run.report_and_check();
  bench.pass();
  return 0;
}
