// =============================================================================
// bat_random_tests.cpp: random top-level configurations
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <initializer_list>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bat_bench.h"
#include "bat_regs.h"
#include "bat_timing_tests.h"

namespace bat {

namespace {

// MAX_WIDTH of the builds top, top_p1 and top_p4
constexpr uint32_t MAX_WIDTH = 2880;
constexpr uint32_t PIXELS = BAT_PIX_PER_CLK;

// Every bench action keeps this far from a latch window, a vsync or another action
constexpr uint64_t MARGIN = 64;
constexpr uint64_t SLIP = 120;
constexpr uint64_t NONE = ~0ull;

// Simulated cycles of one run, to keep it within a few minutes
constexpr uint64_t CYCLE_BUDGET = 110000;

// Throughput target conditions. The builds keep the default CACHE_LINES. The
// pipeline figure is the 700 cycles of the specification less its latency of 600.
constexpr uint64_t PIPELINE_CYCLES = 100;
constexpr uint32_t TARGET_RATE_PERCENT = 88;
constexpr double TARGET_SCALE = 1.2;
constexpr double TARGET_SCALE_P4 = 1.0;
constexpr double TARGET_TURN = 15.0;

// Scales that split pixel pairs, and the share of runs that draw them
constexpr double SPLIT_CHANCE    = 0.4;
constexpr double SPLIT_SCALE_MIN = 2.2;
constexpr double SPLIT_SCALE_MAX = 3.4;
constexpr double SPLIT_SCALE_LOW = 1.6;
constexpr double SPLIT_READ_LOAD = 5.6;

// ===========================================================================
// Drawing
// ===========================================================================
class Draw {
 public:
  explicit Draw(uint64_t seed) : rng_(seed * 0x9E3779B97F4A7C15ull + 12345) {}
  double real(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng_);
  }
  int64_t integer(int64_t low, int64_t high) {
    if (high <= low) return low;
    return std::uniform_int_distribution<int64_t>(low, high)(rng_);
  }
  bool chance(double probability) { return real(0.0, 1.0) < probability; }
  template <typename T>
  T pick(std::initializer_list<T> values) {
    return *(values.begin() + integer(0, int64_t(values.size()) - 1));
  }
  uint64_t bits() { return rng_(); }

 private:
  std::mt19937_64 rng_;
};

// ===========================================================================
// Quaternions in double precision
// ===========================================================================
struct Quat {
  double w = 1, x = 0, y = 0, z = 0;
};

Quat multiply(const Quat& a, const Quat& b) {
  return {a.w * b.w - a.x * b.x - a.y * b.y - a.z * b.z,
          a.w * b.x + a.x * b.w + a.y * b.z - a.z * b.y,
          a.w * b.y - a.x * b.z + a.y * b.w + a.z * b.x,
          a.w * b.z + a.x * b.y - a.y * b.x + a.z * b.w};
}

Quat random_turn(Draw& draw, double max_degrees) {
  double ax = draw.real(-1, 1), ay = draw.real(-1, 1), az = draw.real(-1, 1);
  double norm = std::sqrt(ax * ax + ay * ay + az * az);
  if (norm < 1e-6) return Quat();
  double half = draw.real(0.0, max_degrees) * M_PI / 360.0;
  double s = std::sin(half) / norm;
  return {std::cos(half), ax * s, ay * s, az * s};
}

bat_pose_t to_pose(const Quat& q, const double t[3]) {
  const double one = double(1 << 30);
  bat_pose_t pose;
  pose.q[0] = int32_t(std::llround(q.w * one));
  pose.q[1] = int32_t(std::llround(q.x * one));
  pose.q[2] = int32_t(std::llround(q.y * one));
  pose.q[3] = int32_t(std::llround(q.z * one));
  for (int i = 0; i < 3; ++i) pose.t[i] = int32_t(std::llround(t[i] * 16777216.0));
  return pose;
}

int32_t fixed(double value, int fraction_bits) {
  return int32_t(std::llround(std::ldexp(value, fraction_bits)));
}

std::string pose_text(const bat_pose_t& pose) {
  char text[160];
  std::snprintf(text, sizeof text, "q %d %d %d %d t %d %d %d", pose.q[0], pose.q[1], pose.q[2],
                pose.q[3], pose.t[0], pose.t[1], pose.t[2]);
  return text;
}

// ===========================================================================
// Drawn configuration
// ===========================================================================
struct MeshDraw {
  uint32_t cell_log2 = 4;
  double k1 = 0, k2 = 0;
  double red = 1, blue = 1;     // chromatic scale against green
  double centre_x = 0, centre_y = 0;
  double reach = 1;             // pixels from the centre to the farthest vertex
  double amplitude = 1;         // tangent at the farthest vertex before distortion
  double jitter = 0;            // mesh units
  uint64_t seed = 0;
  uint64_t base = 0;
  uint32_t stride = 0;
};

struct EyeDraw {
  bool enabled = true;          // mesh swapped in before frame 0
  MeshDraw mesh;
  int later_frame = -1;         // frame that takes a second mesh
  MeshDraw later;
  double scale = 1.0;           // largest source texels per output pixel
  double spread = 0.0;          // chromatic spread in texels at the window edge
  uint32_t border = 0;
  uint32_t fade = 0;
  double kdiag[2] = {1, 1};
  double centre_tangent[2] = {0, 0};
  double shift[2] = {0, 0};
  double focal = 1;             // source texels per tangent unit
  bat_eye_geom_t geom = {};
};

struct Submission {
  uint32_t id = 0;
  uint32_t format = 0;
  uint32_t pitch = 0;
  uint64_t base[NUM_EYES] = {};
  Quat render_q;
  double render_t[3] = {};
  bat_pose_t render = {};
  Pattern pattern = Pattern::TILE_EDGES;
  uint64_t seed = 0;
  bool used = false;
};

struct PosePush {
  uint64_t cycle = 0;
  uint64_t timestamp = 0;       // time base
  bat_pose_t pose = {};
  uint64_t done = NONE;         // cycle of the push write
};

struct Latch {
  uint32_t frame = 0;
  uint32_t slice = 0;
  uint64_t earliest = 0;
  uint64_t latest = 0;
  bool fires = true;
  bat_pose_t pose = {};
  bool stale = false;
};

struct FramePlan {
  uint64_t vsync = 0;
  uint64_t cut = NONE;          // early vsync that ends the frame
  uint32_t lines = 0;           // active lines whose start arrives
  int buffer = -1;              // submission in use
  bool new_buffer = false;
  bool mesh_valid[NUM_EYES] = {};
  MeshDraw mesh[NUM_EYES];
  std::vector<bat_pose_t> slice_pose;
  bool lead_error = false;
};

enum class Kind { SUBMIT, POSE, RETIRE_READ, MESH_SWAP, FRAME_READ, STOP };

struct Action {
  uint64_t cycle;
  Kind kind;
  int index;
};

// Mesh direction of one channel at an output pixel, in tangent units
void mesh_tangent(const MeshDraw& mesh, double x, double y, int channel, double out[2]) {
  double sx = (x - mesh.centre_x) / mesh.reach;
  double sy = (y - mesh.centre_y) / mesh.reach;
  double r2 = sx * sx + sy * sy;
  double radial = 1.0 + mesh.k1 * r2 + mesh.k2 * r2 * r2;
  double chroma = channel == 0 ? mesh.red : channel == 2 ? mesh.blue : 1.0;
  out[0] = mesh.amplitude * sx * radial * chroma;
  out[1] = mesh.amplitude * sy * radial * chroma;
}

// Largest tangent step between neighbouring pixels of the window
double largest_step(const MeshDraw& mesh, uint32_t width, uint32_t height) {
  double largest = 0.0;
  for (int i = 0; i <= 16; ++i) {
    for (int j = 0; j <= 16; ++j) {
      double x = width * i / 16.0, y = height * j / 16.0;
      for (int channel = 0; channel < 3; ++channel) {
        double a[2], b[2], c[2];
        mesh_tangent(mesh, x, y, channel, a);
        mesh_tangent(mesh, x + 1, y, channel, b);
        mesh_tangent(mesh, x, y + 1, channel, c);
        largest = std::max(largest, std::hypot(b[0] - a[0], b[1] - a[1]));
        largest = std::max(largest, std::hypot(c[0] - a[0], c[1] - a[1]));
      }
    }
  }
  return largest;
}

const char* format_name(uint32_t format) {
  static const char* names[4] = {"RGBA8_UNORM", "RGBA8_SRGB", "RGB10A2", "RGBA16F"};
  return names[format & 3];
}

// ===========================================================================
// Test
// ===========================================================================
class RandomConfig {
 public:
  RandomConfig(Bench& bench, uint64_t seed, bool force_split)
      : bench_(bench), draw_(seed), split_draw_(seed + 0x5EED), seed_(seed), force_split_(force_split) {}
  void run();

 private:
  // Drawing
  void draw_window();
  void draw_eyes();
  void draw_mesh(MeshDraw& mesh, int eye, int version);
  void fit_eye(EyeDraw& eye);
  void draw_submissions();
  void print() const;

  // Planning, after the display starts
  void plan_frames();
  void plan_latches();
  void plan_actions();
  void plan_poses();
  void model_queues();
  bool busy(uint64_t start, uint64_t length, bool avoid_latches) const;
  uint64_t place(uint64_t low, uint64_t high, uint64_t length, bool avoid_latches);
  void reserve(uint64_t start, uint64_t length) { busy_.push_back({start, start + length}); }
  bat_pose_t latched_pose(uint32_t frame);

  // Running
  void write_memory();
  void program();
  void execute(const Action& action);
  void submit(int index);
  void frame_read();
  void retire_read();

  // Checking
  void judge_target();
  void compare();
  void band_rules(int e, uint32_t frame, const std::vector<bool>& black, bool model_black);
  void print_reach();
  void check_final();
  void expect(uint32_t addr, uint64_t want, const std::string& name);

  // Helpers
  uint32_t lead(uint32_t slice) const { return slice == 0 ? latch_lead0_ : latch_lead_; }
  uint32_t slices() const { return (height_ + slice_lines_ - 1) / slice_lines_; }
  uint32_t line_beats() const { return width_ / PIXELS; }
  uint64_t frame_cycles() const { return uint64_t(frame_lines_) * period_; }
  FrameConfig frame_config(uint32_t frame) const;
  void tangent(const MeshDraw& mesh, double x, double y, int channel, double out[2]) const {
    mesh_tangent(mesh, x, y, channel, out);
  }
  void write_mesh_data(const MeshDraw& mesh);
  uint64_t mesh_bytes(const MeshDraw& mesh) const;

  Bench& bench_;
  Draw draw_;
  Draw split_draw_;             // split scales, apart from the other draws of a seed
  uint64_t seed_;
  bool force_split_ = false;
  bool split_run_ = false;
  uint32_t split_eyes_ = 0;     // bit per eye
  double split_scale_ = 0.0;

  // Window and display
  uint32_t width_ = 0, height_ = 0;
  uint32_t first_active_ = 0;
  uint32_t frame_lines_ = 0;
  uint32_t period_ = 0;
  uint32_t frame_lead_ = 0;
  uint32_t slice_lines_ = 8;
  uint32_t latch_lead0_ = 0, latch_lead_ = 0;
  uint32_t frames_ = 3;
  std::string shape_, timing_kind_, lead0_kind_, lead_kind_;
  PanelTiming timing_;
  AxiMemConfig memory_;
  bool tight_ = false;          // the draw allows underflow
  bool one_pose_ = false;
  bool want_cut_ = false;
  double max_delta_ = 15.0;

  // Eyes, buffers and registers
  EyeDraw eye_[NUM_EYES];
  double plane_n_[3] = {0, 0, 1};
  double plane_inv_dist_ = 0.5;
  uint32_t buffer_width_ = 0, buffer_height_ = 0;
  std::vector<Submission> subs_;
  std::vector<std::vector<int>> groups_;   // submissions written together
  std::vector<int> group_frame_;           // frame whose start takes the group, 0 before the display
  uint32_t irq_enable_ = 0;

  // Schedule
  uint64_t time_offset_ = 0;
  uint64_t first_vsync_ = 0;
  uint64_t disable_vsync_ = 0;
  std::vector<FramePlan> plan_;
  int cut_frame_ = -1;
  std::vector<Latch> latches_;
  std::vector<Action> actions_;
  std::vector<std::pair<uint64_t, uint64_t>> busy_;
  std::vector<PosePush> pushes_;
  std::vector<uint64_t> group_cycle_;
  std::vector<uint64_t> retire_cycle_;
  std::vector<uint64_t> swap_cycle_[NUM_EYES];

  // Expected from the queue models
  uint32_t stale_ = 0, pose_drops_ = 0, pose_left_ = 0;
  uint32_t sub_drops_ = 0, retire_lost_ = 0, retirements_ = 0;
  std::vector<std::vector<uint32_t>> retire_expect_;
  std::vector<uint32_t> retire_final_;
  int final_buffer_ = -1;
  uint32_t pending_final_ = 0;

  // Seen during the run
  struct Snapshot {
    uint64_t frame_bytes[NUM_EYES] = {};
    uint64_t mesh_bytes = 0;
    uint32_t underflow[NUM_EYES] = {};
    uint32_t abandoned[NUM_EYES] = {};
    uint32_t stalls[NUM_EYES] = {};
    uint32_t lines[NUM_EYES] = {};
  };
  std::vector<Snapshot> snapshots_;   // taken after the start of frames 1 to frames_
  Frame cut_[NUM_EYES];
  bool cut_taken_ = false;
  size_t retire_reads_done_ = 0;
  std::vector<FrameResult> model_;
  uint32_t black_mismatch_[NUM_EYES] = {};
  uint64_t split_rule_[NUM_EYES] = {};
  uint64_t exact_stalls_[NUM_EYES] = {};
  uint32_t exact_frames_[NUM_EYES] = {};
  uint32_t black_lines_[NUM_EYES] = {};

  // Throughput target, and the black lines of rendered frames
  bool target_ = false;
  bool overfetch_target_ = false;
  std::vector<std::string> outside_;
  bool cut_dropped_ = false;
  bool disable_watched_ = false;
  uint64_t beats_at_disable_[NUM_EYES] = {};
  std::vector<uint32_t> black_seen_[NUM_EYES];
  std::vector<uint32_t> black_picture_[NUM_EYES];
  std::vector<uint32_t> black_last_[NUM_EYES];
  uint32_t stalls_seen_[NUM_EYES] = {};

  // Band rules applied to the black lines, and the counts they give
  bool decided_[NUM_EYES] = {true, true};
  uint32_t abandons_[NUM_EYES] = {};
  std::vector<uint32_t> frame_abandons_[NUM_EYES];
  std::vector<bool> frame_decided_[NUM_EYES];
};

// ===========================================================================
// Window, display and leads
// ===========================================================================
void RandomConfig::draw_window() {
  double draw_shape = draw_.real(0, 1);
  int shape = draw_shape < 0.2 ? 0 : draw_shape < 0.4 ? 1 : draw_shape < 0.8 ? 2 : 3;
  if (force_split_) shape = split_draw_.chance(0.3) ? 0 : 2;
  switch (shape) {
    case 0:
      shape_ = "narrow";
      width_ = 16 * uint32_t(draw_.integer(1, 4));
      height_ = 4 * uint32_t(draw_.integer(1, 16));
      break;
    case 1:
      shape_ = "one band";
      height_ = 4;
      width_ = draw_.pick<uint32_t>({MAX_WIDTH, MAX_WIDTH - 16, 16 * uint32_t(2 * draw_.integer(8, 89) + 1)});
      break;
    case 2:
      shape_ = "regular";
      width_ = 16 * uint32_t(2 * draw_.integer(1, 9) + 1);
      height_ = 4 * uint32_t(draw_.integer(2, 20));
      break;
    default:
      shape_ = "wide";
      width_ = 16 * uint32_t(draw_.integer(40, MAX_WIDTH / 16));
      height_ = 4 * uint32_t(draw_.integer(1, 3));
      break;
  }

  // Line period: blanking long, near the default panel's, or short
  uint32_t beats = line_beats();
  double kind = draw_.real(0, 1);
  uint32_t blank;
  if (kind < 0.35) {
    timing_kind_ = "long blanking";
    blank = uint32_t(draw_.integer(700, 1500));
  } else if (kind < 0.8) {
    timing_kind_ = "default blanking";
    blank = std::max<uint32_t>(260, beats / 7) + uint32_t(draw_.integer(0, 200));
  } else {
    timing_kind_ = "short blanking";
    blank = uint32_t(draw_.integer(100, 250));
    tight_ = true;
  }
  period_ = beats + blank;
  first_active_ = uint32_t(draw_.integer(2, 20));

  // Two frames and the disabling frame within the cycle budget
  while (4ull * (first_active_ + height_ + 3) * period_ > CYCLE_BUDGET) {
    if (height_ > 4) {
      height_ -= 4;
    } else if (first_active_ > 2) {
      --first_active_;
    } else {
      break;
    }
  }
  frame_lines_ = first_active_ + height_ + uint32_t(draw_.integer(1, 3));
  slice_lines_ = 4 * uint32_t(draw_.integer(2, std::min<int64_t>(32, std::max<int64_t>(2, height_ / 4 + 1))));

  // Frame lead on either side of the first active line, the boundary included
  uint64_t top = uint64_t(first_active_) * period_;
  switch (int(draw_.integer(0, 4))) {
    case 0: frame_lead_ = uint32_t(top); break;
    case 1: frame_lead_ = uint32_t(top + 1); break;
    case 2: frame_lead_ = uint32_t(top + draw_.integer(2, 3000)); break;
    default: frame_lead_ = uint32_t(draw_.integer(0, int64_t(top) - 1)); break;
  }

  // Latch leads, in some runs beyond the first active line
  uint64_t render = 4ull * beats + 2500;
  double k0 = draw_.real(0, 1);
  if (k0 < 0.55) {
    lead0_kind_ = "normal";
    latch_lead0_ = uint32_t(draw_.integer(int64_t(std::min(top, render)), int64_t(top)));
  } else if (k0 < 0.85) {
    lead0_kind_ = "beyond first active line";
    latch_lead0_ = uint32_t(top + draw_.integer(1, 20000));
  } else {
    lead0_kind_ = "short";
    latch_lead0_ = uint32_t(draw_.integer(0, int64_t(4ull * beats + 1500)));
    tight_ = true;
  }
  uint64_t slice_cycles = uint64_t(slice_lines_) * period_;
  double k = draw_.real(0, 1);
  if (k < 0.7) {
    lead_kind_ = "normal";
    latch_lead_ = uint32_t(draw_.integer(int64_t(std::min(slice_cycles, render)), int64_t(slice_cycles)));
  } else if (k < 0.85) {
    lead_kind_ = "beyond first active line";
    latch_lead_ = uint32_t(top + slice_cycles + draw_.integer(1, 5000));
  } else {
    lead_kind_ = "short";
    latch_lead_ = uint32_t(draw_.integer(0, int64_t(4ull * beats + 1500)));
    tight_ = true;
  }

  // Frames within the cycle budget
  frames_ = uint32_t(draw_.integer(2, 4));
  while (frames_ > 2 && (frames_ + 2) * frame_cycles() > CYCLE_BUDGET) --frames_;
  want_cut_ = !tight_ && draw_.chance(0.4);
  one_pose_ = tight_ || draw_.chance(0.15);
  max_delta_ = draw_.pick<double>({3.0, 8.0, 15.0});

  // Display pull rate leaves the line time to spare even with stalls
  timing_.line_cycles = period_;
  timing_.frame_lines = frame_lines_;
  timing_.first_active_line = first_active_;
  timing_.active_height = height_;
  timing_.active_width = width_;
  timing_.pix_per_clk = PIXELS;
  timing_.rate_den = 100;
  if (blank >= 200) {
    timing_.rate_num = uint32_t(std::min<uint64_t>(100, std::max<uint64_t>(40, (100ull * beats + period_ - 151) / (period_ - 150))));
    timing_.stall_percent = 1;
    timing_.stall_max = 4;
  } else {
    timing_.rate_num = 100;
    timing_.stall_percent = 0;
  }

  // Memory
  memory_.latency_min = uint32_t(draw_.integer(300, 600));
  memory_.latency_max = uint32_t(draw_.integer(memory_.latency_min, 600));
  memory_.reorder = draw_.chance(0.6);
  memory_.interleave = draw_.chance(0.5);
  memory_.rgap_percent = uint32_t(draw_.integer(0, 15));
  memory_.arstall_percent = uint32_t(draw_.integer(0, 25));
}

// ===========================================================================
// Meshes and eye geometry
// ===========================================================================
void RandomConfig::draw_mesh(MeshDraw& mesh, int eye, int version) {
  mesh.cell_log2 = 4 + uint32_t(draw_.integer(0, 2));
  bool strong = draw_.chance(0.5);
  mesh.k1 = strong ? draw_.real(0.25, 0.5) : draw_.real(-0.2, 0.25);
  mesh.k2 = strong ? draw_.real(0.05, 0.2) : draw_.real(0.0, 0.05);
  mesh.centre_x = width_ / 2.0 + draw_.real(-0.1, 0.1) * width_;
  mesh.centre_y = height_ / 2.0 + draw_.real(-0.1, 0.1) * std::max(height_, 16u);
  uint32_t cell = 1u << mesh.cell_log2;
  double far_x = double((width_ + cell - 1) / cell * cell);
  double far_y = double((height_ + cell - 1) / cell * cell);
  double dx = std::max(mesh.centre_x, far_x - mesh.centre_x);
  double dy = std::max(mesh.centre_y, far_y - mesh.centre_y);
  mesh.reach = std::sqrt(dx * dx + dy * dy);
  mesh.amplitude = 1.0;
  mesh.jitter = draw_.chance(0.4) ? draw_.real(0.5, 3.0) : 0.0;
  mesh.seed = draw_.bits();
  mesh.stride = mesh_stride(width_, mesh.cell_log2) + 64 * uint32_t(draw_.integer(0, 3));
  mesh.base = 0x3000000000ull + uint64_t(eye) * 0x4000000ull + uint64_t(version) * 0x1000000ull +
              64ull * uint64_t(draw_.integer(0, 4000));
}

void RandomConfig::fit_eye(EyeDraw& eye) {
  // Focal length that gives the drawn scale at the most magnified pixel
  double step = largest_step(eye.mesh, width_, height_);
  double kd = std::max(eye.kdiag[0], eye.kdiag[1]);
  eye.focal = eye.scale / (step * kd);

  // Red and blue apart by the spread at the window corner farthest out
  double far = 0.0;
  for (double x : {0.0, double(width_)}) {
    for (double y : {0.0, double(height_)}) {
      double t[2];
      tangent(eye.mesh, x, y, 1, t);
      far = std::max(far, std::hypot(t[0], t[1]) * eye.focal);
    }
  }
  double delta = far > 1.0 ? std::min(0.05, eye.spread / far) : 0.0;
  eye.mesh.red = 1.0 - delta / 2;
  eye.mesh.blue = 1.0 + delta / 2;
  eye.focal /= eye.mesh.blue;

  // A second mesh keeps the largest step
  if (eye.later_frame >= 0) {
    eye.later.red = eye.mesh.red;
    eye.later.blue = eye.mesh.blue;
    double later_step = largest_step(eye.later, width_, height_);
    eye.later.amplitude = later_step > 0 ? std::min(1.1, step / later_step) : 1.0;
  }

  double centre[2];
  tangent(eye.mesh, width_ / 2.0, height_ / 2.0, 1, centre);
  eye.centre_tangent[0] = centre[0];
  eye.centre_tangent[1] = centre[1];
}

void RandomConfig::draw_eyes() {
  // Pairs split past about two texels a pixel (Interface Specification, section
  // 9.11). The scale is capped so that the reads of a band, both eyes together,
  // fit the read port in its four line periods.
  split_run_ = force_split_ || split_draw_.chance(SPLIT_CHANCE);
  split_eyes_ = uint32_t(split_draw_.integer(1, 3));
  double cap = std::sqrt(0.25 + SPLIT_READ_LOAD * period_ / width_) - 0.5;
  split_scale_ = std::min(cap, split_draw_.real(SPLIT_SCALE_MIN, SPLIT_SCALE_MAX));
  if (force_split_) {
    split_scale_ = std::max(split_scale_, SPLIT_SCALE_MIN);
    split_eyes_ = 3;
  }
  if (split_scale_ < SPLIT_SCALE_LOW) split_run_ = false;

  int disabled = draw_.chance(0.15) ? int(draw_.integer(0, 1)) : -1;
  for (int e = 0; e < NUM_EYES; ++e) {
    EyeDraw& eye = eye_[e];
    eye.enabled = e != disabled;
    draw_mesh(eye.mesh, e, 0);
    if (frames_ >= 2 && draw_.chance(e == disabled ? 0.5 : 0.25)) {
      eye.later_frame = int(draw_.integer(1, frames_ - 1));
      draw_mesh(eye.later, e, 1);
    }
    // A few runs go past 1.2 and outside the throughput target, so that pairs split
    double kind = draw_.real(0, 1);
    eye.scale = kind < 0.3 ? 1.2 : kind < 0.9 ? draw_.real(0.5, 1.2) : draw_.real(2.0, 3.0);
    if (split_run_ && (split_eyes_ >> e & 1) != 0) eye.scale = split_scale_;
    eye.spread = draw_.chance(0.5) ? draw_.real(0.0, 12.0) : 0.0;
    eye.border = uint32_t(draw_.bits() & 0x3FFFFFFF);
    switch (int(draw_.integer(0, 3))) {
      case 0: eye.fade = 0; break;
      case 1: eye.fade = 65536 / uint32_t(draw_.integer(1, 40)); break;
      case 2: eye.fade = uint32_t(draw_.integer(1, 0xFFFFF)); break;
      default: eye.fade = 0; break;
    }
    eye.kdiag[0] = 1.0 + draw_.real(-0.03, 0.03);
    eye.kdiag[1] = 1.0 + draw_.real(-0.03, 0.03);
    eye.shift[0] = draw_.pick<double>({0.0, 0.5, draw_.real(-6, 6)});
    eye.shift[1] = draw_.pick<double>({0.0, 0.5, draw_.real(-6, 6)});
    fit_eye(eye);
  }

  // Plane
  double tilt = draw_.real(0, 15) * M_PI / 180, turn = draw_.real(0, 2 * M_PI);
  plane_n_[0] = std::sin(tilt) * std::cos(turn);
  plane_n_[1] = std::sin(tilt) * std::sin(turn);
  plane_n_[2] = std::cos(tilt);
  plane_inv_dist_ = draw_.real(0.0, 2.0);

  // Buffer covering the window of the wider eye, with room for turns in some runs
  double extent[2] = {1, 1};
  for (const EyeDraw& eye : eye_) {
    double low[2] = {1e9, 1e9}, high[2] = {-1e9, -1e9};
    for (int i = 0; i <= 8; ++i) {
      for (int j = 0; j <= 8; ++j) {
        double t[2];
        tangent(eye.mesh, width_ * i / 8.0, height_ * j / 8.0, 1, t);
        for (int axis = 0; axis < 2; ++axis) {
          low[axis] = std::min(low[axis], t[axis] * eye.focal);
          high[axis] = std::max(high[axis], t[axis] * eye.focal);
        }
      }
    }
    for (int axis = 0; axis < 2; ++axis) extent[axis] = std::max(extent[axis], high[axis] - low[axis]);
  }
  // Rows for the turn of a wide window, sin(15 degrees) of its width at most
  // The KMESH offsets, the eye translation and the plane move the image by a few
  // hundredths of the focal length, so both sides get that much room as well
  double turn_room = extent[0] * std::sin(max_delta_ * M_PI / 180) * draw_.real(0.6, 1);
  double shift_room = 0.12 * std::max(eye_[0].focal, eye_[1].focal);
  buffer_width_ = uint32_t(std::min(8191.0, std::ceil(extent[0] * draw_.real(0.85, 1.3) + shift_room) + 4));
  buffer_height_ = uint32_t(std::min(8191.0, std::ceil(extent[1] * draw_.real(0.85, 1.3) + turn_room + shift_room) + 4));
  while (uint64_t(buffer_width_) * buffer_height_ > 1500000) buffer_height_ = buffer_height_ * 3 / 4;

  for (EyeDraw& eye : eye_) {
    bat_eye_geom_t& g = eye.geom;
    g.src_fx = fixed(eye.focal, 16);
    g.src_fy = fixed(eye.focal * draw_.real(0.97, 1.0), 16);
    double offset_x = draw_.real(-0.02, 0.02), offset_y = draw_.real(-0.02, 0.02);
    g.src_cx = fixed(buffer_width_ / 2.0 - eye.focal * (eye.centre_tangent[0] + offset_x) + eye.shift[0], 16);
    g.src_cy = fixed(buffer_height_ / 2.0 - eye.focal * (eye.centre_tangent[1] + offset_y) + eye.shift[1], 16);
    bool left = &eye == &eye_[0];
    g.eye_ofs[0] = fixed((left ? -0.032 : 0.032) + draw_.real(-0.004, 0.004), 24);
    g.eye_ofs[1] = fixed(draw_.real(-0.003, 0.003), 24);
    g.eye_ofs[2] = fixed(draw_.real(-0.003, 0.003), 24);
    g.kmesh[0] = fixed(eye.kdiag[0] / 16384.0, 40);
    g.kmesh[1] = fixed(draw_.real(-0.01, 0.01) / 16384.0, 40);
    g.kmesh[2] = fixed(offset_x, 28);
    g.kmesh[3] = fixed(draw_.real(-0.01, 0.01) / 16384.0, 40);
    g.kmesh[4] = fixed(eye.kdiag[1] / 16384.0, 40);
    g.kmesh[5] = fixed(offset_y, 28);
    g.kmesh[6] = fixed(draw_.real(-0.003, 0.003) / 16384.0, 40);
    g.kmesh[7] = fixed(draw_.real(-0.003, 0.003) / 16384.0, 40);
    g.kmesh[8] = fixed(draw_.real(0.98, 1.02), 28);
    for (int i = 0; i < 3; ++i) g.plane_n[i] = fixed(plane_n_[i], 30);
    g.plane_inv_dist = fixed(plane_inv_dist_, 24);
  }
}

// ===========================================================================
// Submissions
// ===========================================================================
void RandomConfig::draw_submissions() {
  Quat render;
  {
    double yaw = draw_.real(-30, 30), pitch = draw_.real(-20, 20), roll = draw_.real(-20, 20);
    auto about = [](double x, double y, double z, double degrees) {
      double half = degrees * M_PI / 360.0;
      return Quat{std::cos(half), x * std::sin(half), y * std::sin(half), z * std::sin(half)};
    };
    render = multiply(multiply(about(0, 1, 0, yaw), about(1, 0, 0, pitch)), about(0, 0, 1, roll));
  }
  double position[3] = {draw_.real(-0.1, 0.1), draw_.real(-0.1, 0.1), draw_.real(-0.1, 0.1)};
  uint32_t format = uint32_t(draw_.integer(0, 3));
  auto make = [&]() {
    Submission sub;
    sub.id = uint32_t(draw_.integer(1, 0xFFFF));
    if (draw_.chance(0.5)) format = uint32_t(draw_.integer(0, 3));
    sub.format = format;
    uint32_t tile_bytes = format == BAT_FMT_RGBA16F ? 128 : 64;
    sub.pitch = ((buffer_width_ + 3) / 4 + uint32_t(draw_.integer(0, 4))) * tile_bytes;
    for (int e = 0; e < NUM_EYES; ++e) {
      sub.base[e] = 0x1000000000ull * uint64_t(e + 1) + 0x4000000ull * subs_.size() +
                    uint64_t(tile_bytes) * uint64_t(draw_.integer(0, 2000));
    }
    if (!subs_.empty()) render = multiply(render, random_turn(draw_, 5.0));
    for (double& p : position) p += draw_.real(-0.01, 0.01);
    sub.render_q = render;
    for (int i = 0; i < 3; ++i) sub.render_t[i] = position[i];
    sub.render = to_pose(render, position);
    sub.pattern = draw_.pick<Pattern>({Pattern::TILE_EDGES, Pattern::RANDOM, Pattern::GRADIENT});
    sub.seed = draw_.bits();
    subs_.push_back(sub);
    return int(subs_.size()) - 1;
  };

  // Before the display: none, one, or two of which the older is discarded
  int initial = draw_.chance(0.12) ? 0 : draw_.chance(0.8) ? 1 : 2;
  if (initial > 0) {
    groups_.push_back({});
    for (int i = 0; i < initial; ++i) groups_.back().push_back(make());
    group_frame_.push_back(0);
  }

  // Between frames, taken at the next frame start
  for (uint32_t frame = 1; frame < frames_; ++frame) {
    if (!(draw_.chance(0.35) || (initial == 0 && frame == 1))) continue;
    int count = draw_.pick<int>({1, 1, 2, 3, 5});
    groups_.push_back({});
    for (int i = 0; i < count; ++i) groups_.back().push_back(make());
    group_frame_.push_back(int(frame));
  }
  irq_enable_ = uint32_t(draw_.bits() & BAT_IRQ_ALL);
}

// ===========================================================================
// Configuration report
// ===========================================================================
void RandomConfig::print() const {
  std::printf("random_config seed %llu, PIX_PER_CLK %u\n", (unsigned long long)seed_, PIXELS);
  std::printf("  window %u x %u (%s), first active line %u, %u lines a frame, %u frames\n",
              width_, height_, shape_.c_str(), first_active_, frame_lines_, frames_);
  std::printf("  line period %u (%s, %u beats), pull %u%%, stalls %u%%\n", period_,
              timing_kind_.c_str(), line_beats(), timing_.rate_num, timing_.stall_percent);
  std::printf("  FRAME_LEAD %u (first active line at %u), SLICE_LINES %u\n", frame_lead_,
              first_active_ * period_, slice_lines_);
  std::printf("  LATCH_LEAD0 %u (%s), LATCH_LEAD %u (%s)\n", latch_lead0_, lead0_kind_.c_str(),
              latch_lead_, lead_kind_.c_str());
  std::printf("  memory latency %u to %u, reorder %d, interleave %d, R gaps %u%%, ARREADY stalls %u%%\n",
              memory_.latency_min, memory_.latency_max, memory_.reorder, memory_.interleave,
              memory_.rgap_percent, memory_.arstall_percent);
  std::printf("  buffer %u x %u, plane n (%.4f %.4f %.4f) 1/d %.3f, pose delta up to %.0f deg%s\n",
              buffer_width_, buffer_height_, plane_n_[0], plane_n_[1], plane_n_[2],
              plane_inv_dist_, max_delta_, one_pose_ ? ", one pose" : ", poses per slice");
  for (int e = 0; e < NUM_EYES; ++e) {
    const EyeDraw& eye = eye_[e];
    std::printf("  eye %d: %s, cell %u, k1 %.3f k2 %.3f, centre (%.1f, %.1f), jitter %.1f, "
                "scale %.3f, spread %.2f, border 0x%08x, fade %u, focal %.2f\n",
                e, eye.enabled ? "mesh" : "no mesh", 1u << eye.mesh.cell_log2, eye.mesh.k1,
                eye.mesh.k2, eye.mesh.centre_x, eye.mesh.centre_y, eye.mesh.jitter, eye.scale,
                eye.spread, eye.border, eye.fade, eye.focal);
    if (eye.later_frame >= 0) {
      std::printf("  eye %d: mesh from frame %d, cell %u, k1 %.3f k2 %.3f, amplitude %.3f\n", e,
                  eye.later_frame, 1u << eye.later.cell_log2, eye.later.k1, eye.later.k2,
                  eye.later.amplitude);
    }
    const bat_eye_geom_t& g = eye.geom;
    std::printf("  eye %d: SRC %d %d %d %d, EYE_OFS %d %d %d, KMESH", e, g.src_fx, g.src_fy,
                g.src_cx, g.src_cy, g.eye_ofs[0], g.eye_ofs[1], g.eye_ofs[2]);
    for (int32_t k : g.kmesh) std::printf(" %d", k);
    std::printf("\n");
  }
  for (size_t g = 0; g < groups_.size(); ++g) {
    std::printf("  submissions for frame %d:", group_frame_[g]);
    for (int index : groups_[g]) {
      const Submission& sub = subs_[index];
      std::printf(" [ID 0x%04x %s pitch %u base 0x%llx 0x%llx %s]", sub.id,
                  format_name(sub.format), sub.pitch, (unsigned long long)sub.base[0],
                  (unsigned long long)sub.base[1], pose_text(sub.render).c_str());
    }
    std::printf("\n");
  }
  std::printf("  IRQ_ENABLE 0x%03x\n", irq_enable_);
  if (split_run_) {
    std::printf("  split scale %.3f on eye%s%s\n", split_scale_, (split_eyes_ & 1) ? " 0" : "",
                (split_eyes_ & 2) ? " 1" : "");
  }
  std::fflush(stdout);
}

// ===========================================================================
// Memory and registers
// ===========================================================================
void RandomConfig::write_mesh_data(const MeshDraw& mesh) {
  std::mt19937_64 rng(mesh.seed);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  uint32_t cell = 1u << mesh.cell_log2;
  uint32_t columns = (width_ + cell - 1) / cell + 1;
  uint32_t rows = (height_ + cell - 1) / cell + 1;
  for (uint32_t row = 0; row < rows; ++row) {
    for (uint32_t column = 0; column < columns; ++column) {
      uint8_t record[16];
      for (uint8_t& byte : record) byte = uint8_t(rng());
      for (int channel = 0; channel < 3; ++channel) {
        double t[2];
        tangent(mesh, double(column * cell), double(row * cell), channel, t);
        for (int axis = 0; axis < 2; ++axis) {
          double value = std::floor(t[axis] * 16384.0 + mesh.jitter * unit(rng) + 0.5);
          value = std::min(32767.0, std::max(-32768.0, value));
          uint16_t bits = uint16_t(int16_t(value));
          record[4 * channel + 2 * axis] = uint8_t(bits);
          record[4 * channel + 2 * axis + 1] = uint8_t(bits >> 8);
        }
      }
      bench_.mem().write(mesh.base + uint64_t(row) * mesh.stride + 16ull * column, record, 16);
    }
  }
}

uint64_t RandomConfig::mesh_bytes(const MeshDraw& mesh) const {
  uint32_t cell = 1u << mesh.cell_log2;
  uint64_t columns = (width_ + cell - 1) / cell + 1;
  uint64_t rows = (height_ + cell - 1) / cell + 1;
  return rows * ((columns * 16 + 63) / 64 * 64);
}

void RandomConfig::write_memory() {
  for (const EyeDraw& eye : eye_) {
    write_mesh_data(eye.mesh);
    if (eye.later_frame >= 0) write_mesh_data(eye.later);
  }
  for (Submission& sub : subs_) {
    if (!sub.used) continue;
    for (int e = 0; e < NUM_EYES; ++e) {
      write_buffer(bench_.mem(), sub.base[e], sub.pitch, sub.format, buffer_width_,
                   buffer_height_, sub.pattern, sub.seed + e);
    }
  }
}

void RandomConfig::program() {
  expect(BAT_ID_OFFSET, BAT_ID_VALUE, "ID");
  bench_.calibrate_time();
  time_offset_ = bench_.cycle() - bench_.time_base();

  bench_.write_reg(BAT_ACTIVE_WIDTH_OFFSET, width_);
  bench_.write_reg(BAT_ACTIVE_HEIGHT_OFFSET, height_);
  bench_.write_reg(BAT_FIRST_ACTIVE_OFFSET, first_active_);
  bench_.write_reg(BAT_FRAME_LEAD_OFFSET, frame_lead_);
  bench_.write_reg(BAT_SLICE_LINES_OFFSET, slice_lines_);
  bench_.write_reg(BAT_LATCH_LEAD_OFFSET, latch_lead_);
  bench_.write_reg(BAT_LATCH_LEAD0_OFFSET, latch_lead0_);
  const bat_eye_geom_t& g0 = eye_[0].geom;
  bench_.write_reg(BAT_PLANE_NX_OFFSET, uint32_t(g0.plane_n[0]));
  bench_.write_reg(BAT_PLANE_NY_OFFSET, uint32_t(g0.plane_n[1]));
  bench_.write_reg(BAT_PLANE_NZ_OFFSET, uint32_t(g0.plane_n[2]));
  bench_.write_reg(BAT_PLANE_INV_DIST_OFFSET, uint32_t(g0.plane_inv_dist));

  for (int e = 0; e < NUM_EYES; ++e) {
    const EyeDraw& eye = eye_[e];
    const bat_eye_geom_t& g = eye.geom;
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_SRC_FX_OFFSET), uint32_t(g.src_fx));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_SRC_FY_OFFSET), uint32_t(g.src_fy));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_SRC_CX_OFFSET), uint32_t(g.src_cx));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_SRC_CY_OFFSET), uint32_t(g.src_cy));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_EYE_OFS_X_OFFSET), uint32_t(g.eye_ofs[0]));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_EYE_OFS_Y_OFFSET), uint32_t(g.eye_ofs[1]));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_EYE_OFS_Z_OFFSET), uint32_t(g.eye_ofs[2]));
    for (int row = 0; row < 3; ++row) {
      for (int column = 0; column < 3; ++column) {
        bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_KMESH_OFFSET(row, column)),
                         uint32_t(g.kmesh[row * 3 + column]));
      }
    }
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_BORDER_COLOR_OFFSET), eye.border);
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_FADE_GAIN_OFFSET), eye.fade);
    if (!eye.enabled) continue;
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(eye.mesh.base));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(eye.mesh.base >> 32));
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_STRIDE_OFFSET), eye.mesh.stride);
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_CELL_OFFSET), eye.mesh.cell_log2 - 4);
    bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);
  }

  if (!groups_.empty() && group_frame_[0] == 0) {
    for (int index : groups_[0]) submit(index);
  }
  bench_.write_reg(BAT_IRQ_ENABLE_OFFSET, irq_enable_);
  bench_.write_reg(BAT_CTRL_OFFSET, BAT_CTRL_ENABLE_MASK);
}

void RandomConfig::submit(int index) {
  const Submission& sub = subs_[index];
  bench_.write_reg(BAT_SUB_ID_OFFSET, sub.id);
  bench_.write_reg(BAT_SUB_FORMAT_OFFSET, sub.format);
  bench_.write_reg(BAT_SUB_WIDTH_OFFSET, buffer_width_);
  bench_.write_reg(BAT_SUB_HEIGHT_OFFSET, buffer_height_);
  bench_.write_reg(BAT_SUB_PITCH_OFFSET, sub.pitch);
  bench_.write_reg(BAT_SUB_BASE0_LO_OFFSET, uint32_t(sub.base[0]));
  bench_.write_reg(BAT_SUB_BASE0_HI_OFFSET, uint32_t(sub.base[0] >> 32));
  bench_.write_reg(BAT_SUB_BASE1_LO_OFFSET, uint32_t(sub.base[1]));
  bench_.write_reg(BAT_SUB_BASE1_HI_OFFSET, uint32_t(sub.base[1] >> 32));
  const uint32_t regs[7] = {BAT_SUB_QW_OFFSET, BAT_SUB_QX_OFFSET, BAT_SUB_QY_OFFSET,
                            BAT_SUB_QZ_OFFSET, BAT_SUB_TX_OFFSET, BAT_SUB_TY_OFFSET,
                            BAT_SUB_TZ_OFFSET};
  for (int i = 0; i < 4; ++i) bench_.write_reg(regs[i], uint32_t(sub.render.q[i]));
  for (int i = 0; i < 3; ++i) bench_.write_reg(regs[4 + i], uint32_t(sub.render.t[i]));
  bench_.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
}

// ===========================================================================
// Frame and latch plan
// ===========================================================================
void RandomConfig::plan_frames() {
  plan_.assign(frames_, FramePlan());
  uint64_t vsync = first_vsync_;
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    plan_[frame].vsync = vsync;
    plan_[frame].lines = height_;
    vsync += frame_cycles();
  }
  disable_vsync_ = vsync;
  plan_latches();

  // Early vsync away from every latch window, line start and the first active line
  if (want_cut_) {
    uint32_t frame = uint32_t(draw_.integer(0, frames_ - 2));
    for (int attempt = 0; attempt < 60 && cut_frame_ < 0; ++attempt) {
      uint64_t line = uint64_t(draw_.integer(1, first_active_ + height_ - 2));
      uint64_t offset = line * period_ + uint64_t(draw_.integer(25, period_ - 25));
      uint64_t cut = plan_[frame].vsync + offset;
      uint64_t top = plan_[frame].vsync + uint64_t(first_active_) * period_;
      if (cut + 40 > top && cut < top + 40) continue;
      bool clear = true;
      for (const Latch& latch : latches_) {
        clear &= cut + 300 < latch.earliest || cut > latch.latest + 300;
      }
      if (!clear) continue;
      cut_frame_ = int(frame);
      FramePlan& cut_plan = plan_[frame];
      cut_plan.cut = cut;
      cut_plan.lines = cut > top ? uint32_t(std::min<uint64_t>(height_, (cut - top) / period_ + 1)) : 0;
      uint64_t next = cut;
      for (uint32_t later = frame + 1; later < frames_; ++later) {
        plan_[later].vsync = next;
        next += frame_cycles();
      }
      disable_vsync_ = next;
      plan_latches();
    }
    cut_dropped_ = cut_frame_ < 0;
  }

  for (FramePlan& fp : plan_) {
    uint64_t top = fp.vsync + uint64_t(first_active_) * period_;
    bool first_line = fp.cut == NONE || fp.cut > top;
    fp.lead_error = first_line && uint64_t(first_active_) * period_ < frame_lead_;
  }
}

void RandomConfig::plan_latches() {
  latches_.clear();
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    const FramePlan& fp = plan_[frame];
    int64_t previous_earliest = INT64_MIN / 2, previous_latest = INT64_MIN / 2;
    for (uint32_t slice = 0; slice < slices(); ++slice) {
      int64_t due = int64_t(first_active_ + slice * slice_lines_) * period_ - int64_t(lead(slice));
      int64_t nominal = int64_t(fp.vsync) + std::max<int64_t>(9, due);
      Latch latch;
      latch.frame = frame;
      latch.slice = slice;
      int64_t earliest = std::max(nominal, previous_earliest + 105);
      int64_t latest = std::max(nominal, previous_latest + 105) + 400;

      // The homography may wait for both eyes to leave slice k - 2
      if (slice >= 2) {
        int64_t leave = int64_t(fp.vsync) +
                        int64_t(first_active_ + (slice - 1) * slice_lines_ - 4) * period_;
        if (earliest + 104 < leave + 300) {
          latest = std::max<int64_t>(
              latest, int64_t(fp.vsync) + int64_t(first_active_ + slice * slice_lines_) * period_ + 400);
        }
      }
      latch.earliest = uint64_t(earliest);
      latch.latest = uint64_t(latest);
      latch.fires = fp.cut == NONE || latch.latest < fp.cut;
      previous_earliest = earliest;
      previous_latest = latest;
      latches_.push_back(latch);
    }
  }
}

// ===========================================================================
// Action placement
// ===========================================================================
bool RandomConfig::busy(uint64_t start, uint64_t length, bool avoid_latches) const {
  uint64_t end = start + length + SLIP;
  for (const auto& interval : busy_) {
    if (start < interval.second + MARGIN && interval.first < end + MARGIN) return true;
  }
  if (avoid_latches) {
    for (const Latch& latch : latches_) {
      if (start < latch.latest + MARGIN && latch.earliest < end + MARGIN) return true;
    }
  }
  return false;
}

uint64_t RandomConfig::place(uint64_t low, uint64_t high, uint64_t length, bool avoid_latches) {
  if (high <= low) return NONE;
  uint64_t start = low + uint64_t(draw_.integer(0, int64_t((high - low) / 3)));
  for (uint64_t at = start; at + length + SLIP < high; at += 8) {
    if (!busy(at, length, avoid_latches)) {
      reserve(at, length + SLIP);
      return at;
    }
  }
  for (uint64_t at = low; at < start && at + length + SLIP < high; at += 8) {
    if (!busy(at, length, avoid_latches)) {
      reserve(at, length + SLIP);
      return at;
    }
  }
  return NONE;
}

void RandomConfig::plan_actions() {
  uint64_t now = bench_.cycle();

  // Vsyncs, the early vsync and the counter reads after each frame start
  for (uint32_t frame = 0; frame < frames_; ++frame) reserve(plan_[frame].vsync - 60, 200);
  reserve(disable_vsync_ - 60, 200);
  if (cut_frame_ >= 0) reserve(plan_[cut_frame_].cut - 200, 220);
  for (uint32_t frame = 1; frame <= frames_; ++frame) {
    uint64_t vsync = frame < frames_ ? plan_[frame].vsync : disable_vsync_;
    actions_.push_back({vsync + 6, Kind::FRAME_READ, int(frame)});
  }

  // Submission groups in the frame before the one that takes them
  group_cycle_.assign(groups_.size(), NONE);
  for (size_t g = 0; g < groups_.size(); ++g) {
    int frame = group_frame_[g];
    if (frame == 0) continue;
    const FramePlan& before = plan_[frame - 1];
    uint64_t end = plan_[frame].vsync;
    uint64_t at = place(before.vsync + 200, end - 200, 40ull * groups_[g].size(), false);
    if (at == NONE) bench_.fail("random_config: no room for a submission group");
    group_cycle_[g] = at;
    actions_.push_back({at, Kind::SUBMIT, int(g)});
  }

  // Mesh swaps in the frame before the new mesh
  for (int e = 0; e < NUM_EYES; ++e) {
    int frame = eye_[e].later_frame;
    if (frame < 0) continue;
    uint64_t at = place(plan_[frame - 1].vsync + 200, plan_[frame].vsync - 200, 20, false);
    if (at == NONE) bench_.fail("random_config: no room for a mesh swap");
    swap_cycle_[e].push_back(at);
    actions_.push_back({at, Kind::MESH_SWAP, e});
  }

  // Retire FIFO reads, and the disable write in the last frame
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    if (!draw_.chance(0.4)) continue;
    uint64_t end = frame + 1 < frames_ ? plan_[frame + 1].vsync : disable_vsync_;
    uint64_t at = place(plan_[frame].vsync + 200, end - 200, 40, false);
    if (at == NONE) continue;
    retire_cycle_.push_back(at);
    actions_.push_back({at, Kind::RETIRE_READ, int(retire_cycle_.size()) - 1});
  }
  uint64_t stop = place(plan_[frames_ - 1].vsync + 200, disable_vsync_ - 200, 10, false);
  if (stop == NONE) bench_.fail("random_config: no room for the disable write");
  actions_.push_back({stop, Kind::STOP, 0});
  (void)now;
}

// ===========================================================================
// Pose plan
// ===========================================================================
bat_pose_t RandomConfig::latched_pose(uint32_t frame) {
  // Around the render pose of the buffer the frame uses, or of the first one submitted
  int index = frame < plan_.size() && plan_[frame].buffer >= 0 ? plan_[frame].buffer : 0;
  const Submission& sub = subs_[std::min<size_t>(index, subs_.size() - 1)];
  Quat q = multiply(sub.render_q, random_turn(draw_, max_delta_));
  double t[3];
  for (int i = 0; i < 3; ++i) t[i] = sub.render_t[i] + draw_.real(-0.02, 0.02);
  return to_pose(q, t);
}

void RandomConfig::plan_poses() {
  uint64_t now = bench_.cycle() + 20;
  auto stamp = [&](uint64_t cycle) { return cycle - time_offset_; };

  // Firing latches in order, with the gap of free cycles before each
  std::vector<const Latch*> firing;
  for (const Latch& latch : latches_) {
    if (latch.fires) firing.push_back(&latch);
  }
  auto gap_low = [&](size_t j) { return j == 0 ? now : firing[j - 1]->latest + MARGIN; };
  auto gap_high = [&](size_t j) {
    return firing[j]->earliest > MARGIN ? firing[j]->earliest - MARGIN : 0;
  };
  auto push = [&](uint64_t low, uint64_t high, uint64_t timestamp, const bat_pose_t& pose) {
    uint64_t at = place(low, high, 24, true);
    if (at == NONE) return false;
    PosePush p;
    p.cycle = at;
    p.timestamp = timestamp;
    p.pose = pose;
    pushes_.push_back(p);
    return true;
  };
  auto stamp_in = [&](size_t j) {
    uint64_t low = gap_low(j), high = gap_high(j);
    return stamp(high > low ? uint64_t(draw_.integer(int64_t(low), int64_t(high))) : low);
  };

  if (one_pose_) {
    uint64_t timestamp = stamp(now) - std::min<uint64_t>(stamp(now), uint64_t(draw_.integer(0, 1000)));
    if (!push(now, gap_high(0), timestamp, latched_pose(0))) {
      bench_.fail("random_config: no room for the first pose");
    }
    return;
  }

  for (size_t j = 0; j < firing.size(); ++j) {
    uint64_t low = gap_low(j), high = gap_high(j);
    if (high < low + 2 * SLIP + 120) continue;
    uint32_t frame = firing[j]->frame;
    double kind = draw_.real(0, 1);
    uint64_t cursor = low;
    auto next_push = [&](uint64_t timestamp) {
      size_t before = pushes_.size();
      if (!push(cursor, high, timestamp, latched_pose(frame))) return false;
      cursor = pushes_[before].cycle + 24 + SLIP;
      return true;
    };
    if (kind < 0.55 || j == 0) {
      next_push(stamp_in(j));
    } else if (kind < 0.67) {
      // No pose due, so the latch keeps the previous one
    } else if (kind < 0.85) {
      // Two due poses pushed out of timestamp order, the later push wins
      uint64_t a = stamp_in(j), b = stamp_in(j);
      if (next_push(std::max(a, b))) next_push(std::min(a, b));
    } else if (kind < 0.93 && j + 1 < firing.size()) {
      // A pose due at the next latch, then one due now that removes it
      if (next_push(stamp_in(j + 1))) next_push(stamp_in(j));
    } else if (kind < 0.97) {
      // Nine pushes overflow the queue
      for (int n = 0; n < 9; ++n) {
        if (!next_push(stamp_in(j))) break;
      }
    } else {
      // Never due in this run
      if (next_push(stamp(disable_vsync_) + (1ull << 36))) next_push(stamp_in(j));
    }
  }
}

// ===========================================================================
// Queue models
// ===========================================================================
void RandomConfig::model_queues() {
  // Submission queue and retire FIFO
  std::deque<int> pending;
  std::deque<uint32_t> fifo;
  int current = -1;
  auto retire = [&](int index) {
    ++retirements_;
    if (fifo.size() == BAT_RETIRE_FIFO_DEPTH) {
      ++retire_lost_;
    } else {
      fifo.push_back(subs_[index].id);
    }
  };
  auto add = [&](int index) {
    if (pending.size() == BAT_SUB_QUEUE_DEPTH) {
      retire(pending.front());
      pending.pop_front();
      ++sub_drops_;
    }
    pending.push_back(index);
  };

  struct Event {
    uint64_t cycle;
    int order;   // same-cycle order never arises, this keeps the sort stable
    int kind;    // 0 group, 1 frame start, 2 retire read
    int index;
  };
  std::vector<Event> events;
  for (size_t g = 0; g < groups_.size(); ++g) {
    events.push_back({group_frame_[g] == 0 ? 0 : group_cycle_[g], 0, 0, int(g)});
  }
  for (uint32_t frame = 0; frame < frames_; ++frame) events.push_back({plan_[frame].vsync, 1, 1, int(frame)});
  for (size_t r = 0; r < retire_cycle_.size(); ++r) events.push_back({retire_cycle_[r], 2, 2, int(r)});
  std::sort(events.begin(), events.end(), [](const Event& a, const Event& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.order < b.order;
  });
  retire_expect_.assign(retire_cycle_.size(), {});
  for (const Event& event : events) {
    if (event.kind == 0) {
      for (int index : groups_[event.index]) add(index);
    } else if (event.kind == 1) {
      FramePlan& fp = plan_[event.index];
      if (!pending.empty()) {
        int taken = pending.back();
        pending.pop_back();
        while (!pending.empty()) {
          retire(pending.front());
          pending.pop_front();
        }
        if (current >= 0) retire(current);
        current = taken;
        subs_[taken].used = true;
        fp.new_buffer = true;
      }
      fp.buffer = current;
    } else {
      retire_expect_[event.index].assign(fifo.begin(), fifo.end());
      fifo.clear();
    }
  }
  retire_final_.assign(fifo.begin(), fifo.end());
  final_buffer_ = current;
  pending_final_ = uint32_t(pending.size());

  // Meshes in effect per frame
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    for (int e = 0; e < NUM_EYES; ++e) {
      const EyeDraw& eye = eye_[e];
      bool later = eye.later_frame >= 0 && int(frame) >= eye.later_frame;
      plan_[frame].mesh_valid[e] = eye.enabled || later;
      plan_[frame].mesh[e] = later ? eye.later : eye.mesh;
    }
  }
}

void RandomConfig::run() {
  draw_window();
  draw_eyes();
  draw_submissions();
  print();

  bench_.mem().configure(memory_);
  bench_.release_reset();
  bench_.steps(4);
  program();

  // Display starts four lines before its first vsync, so LINE_PERIOD is known at frame 0
  Display& display = bench_.display();
  display.configure(timing_);
  display.set_start_line(frame_lines_ - 4);
  display.set_strict_restart(true);
  display.set_running(true);
  first_vsync_ = bench_.cycle() + 4ull * period_;
  plan_frames();
  plan_actions();

  // Buffers in use follow from the submissions, and the poses are planned around them
  model_queues();
  plan_poses();
  for (size_t p = 0; p < pushes_.size(); ++p) actions_.push_back({pushes_[p].cycle, Kind::POSE, int(p)});
  std::sort(actions_.begin(), actions_.end(), [](const Action& a, const Action& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : int(a.kind) < int(b.kind);
  });

  // Pose queue: pushes and latches in time order, none in the same cycle
  {
    std::vector<std::pair<uint64_t, int>> events;   // index >= 0 push, < 0 latch
    for (size_t p = 0; p < pushes_.size(); ++p) events.push_back({pushes_[p].cycle, int(p)});
    for (size_t l = 0; l < latches_.size(); ++l) {
      if (latches_[l].fires) events.push_back({latches_[l].earliest, -1 - int(l)});
    }
    std::sort(events.begin(), events.end());
    std::deque<PosePush> queue;
    bat_pose_t held = bat_pose_t{{1 << 30, 0, 0, 0}, {0, 0, 0}};
    for (const auto& event : events) {
      if (event.second >= 0) {
        if (queue.size() == BAT_POSE_QUEUE_DEPTH) {
          queue.pop_front();
          ++pose_drops_;
        }
        queue.push_back(pushes_[event.second]);
        continue;
      }
      Latch& latch = latches_[size_t(-1 - event.second)];
      uint64_t now = latch.earliest - time_offset_;
      int chosen = -1;
      for (int i = int(queue.size()) - 1; i >= 0; --i) {
        if (queue[i].timestamp <= now) {
          chosen = i;
          break;
        }
      }
      if (chosen < 0) {
        latch.stale = true;
        ++stale_;
      } else {
        held = queue[chosen].pose;
        queue.erase(queue.begin(), queue.begin() + chosen + 1);
      }
      latch.pose = held;
    }
    pose_left_ = uint32_t(queue.size());
  }
  bat_pose_t held = bat_pose_t{{1 << 30, 0, 0, 0}, {0, 0, 0}};
  for (const Latch& latch : latches_) {
    FramePlan& fp = plan_[latch.frame];
    if (latch.fires) held = latch.pose;
    fp.slice_pose.push_back(held);
  }

  std::printf("  first vsync at cycle %llu, frame of %llu cycles, disable frame start at %llu\n",
              (unsigned long long)first_vsync_, (unsigned long long)frame_cycles(),
              (unsigned long long)disable_vsync_);
  if (cut_frame_ >= 0) {
    std::printf("  early vsync at cycle %llu in frame %d, after %u active line starts\n",
                (unsigned long long)plan_[cut_frame_].cut, cut_frame_, plan_[cut_frame_].lines);
  }
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    const FramePlan& fp = plan_[frame];
    std::printf("  frame %u: vsync %llu, buffer %d%s, mesh %d %d, lead error %d\n", frame,
                (unsigned long long)fp.vsync, fp.buffer, fp.new_buffer ? " (new)" : "",
                fp.mesh_valid[0], fp.mesh_valid[1], fp.lead_error);
  }
  for (const Latch& latch : latches_) {
    std::printf("  latch frame %u slice %u: %llu to %llu%s%s %s\n", latch.frame, latch.slice,
                (unsigned long long)latch.earliest, (unsigned long long)latch.latest,
                latch.fires ? "" : " (cut)", latch.stale ? " stale" : "",
                pose_text(latch.pose).c_str());
  }
  for (const PosePush& p : pushes_) {
    std::printf("  pose push at %llu, timestamp %llu, %s\n", (unsigned long long)p.cycle,
                (unsigned long long)p.timestamp, pose_text(p.pose).c_str());
  }
  std::printf("  expected: %u stale latches, %u pose drops, %u poses left, %u submission drops, "
              "%u retirements, %u lost\n",
              stale_, pose_drops_, pose_left_, sub_drops_, retirements_, retire_lost_);
  std::fflush(stdout);

  judge_target();
  write_memory();

  // The display runs on into the disabled frame, past its first active line
  // start when that start counts no timing error, and stops short of it otherwise
  uint64_t top = uint64_t(first_active_) * period_;
  bool lead_short = top < frame_lead_;
  uint64_t display_stop = disable_vsync_ + (lead_short ? top - 20 : top + 2ull * period_);
  uint64_t end = display_stop + 300;
  bench_.set_watchdog(end - bench_.cycle() + 20000);

  // Run until the disabling frame has started and the display is stopped
  size_t next = 0;
  while (bench_.cycle() < end) {
    uint64_t cycle = bench_.cycle();
    if (cut_frame_ >= 0 && cycle == plan_[cut_frame_].cut) {
      display.expect_restart();
      display.force_vsync();
    }
    if (cycle == disable_vsync_ + 1) {
      for (int e = 0; e < NUM_EYES; ++e) beats_at_disable_[e] = display.beats(e);
      disable_watched_ = true;
    }
    if (cycle >= display_stop) display.set_running(false);
    if (next < actions_.size() && actions_[next].cycle <= cycle) {
      const Action& action = actions_[next++];
      if (cycle > action.cycle + SLIP) {
        bench_.check(false, "bench action late by " + std::to_string(cycle - action.cycle) + " cycles");
      }
      execute(action);
      continue;
    }
    bench_.step();
  }
  if (cut_frame_ >= 0) {
    for (int e = 0; e < NUM_EYES; ++e) {
      if (display.restarts(e) != 1) {
        bench_.check(false, "eye " + std::to_string(e) + " restarted " +
                                std::to_string(display.restarts(e)) + " frames, expected 1");
      } else {
        cut_[e] = display.restarted_frame(e);
        cut_taken_ = true;
      }
    }
    if (!cut_taken_) bench_.fail("the frame cut by the early vsync was not captured");
  }

  // Nothing is sent once the disabling frame has started
  std::printf("display ran %llu cycles into the disabled frame%s\n",
              (unsigned long long)(display_stop - disable_vsync_),
              lead_short ? ", stopped before its first active line" : "");
  for (int e = 0; e < NUM_EYES; ++e) {
    bench_.check(disable_watched_ && display.beats(e) == beats_at_disable_[e],
                 "eye " + std::to_string(e) + " sent " +
                     std::to_string(display.beats(e) - beats_at_disable_[e]) +
                     " beats after the disabling frame start");
  }

  compare();
  check_final();
  bench_.check_protocol();
}

void RandomConfig::execute(const Action& action) {
  switch (action.kind) {
    case Kind::SUBMIT:
      for (int index : groups_[action.index]) submit(index);
      break;
    case Kind::POSE: {
      PosePush& p = pushes_[action.index];
      bench_.stage_pose(p.pose, p.timestamp);
      p.done = bench_.cycle();
      bench_.write_reg(BAT_POSE_PUSH_OFFSET, 1);
      for (const Latch& latch : latches_) {
        if (latch.fires && p.done + 4 >= latch.earliest && p.done <= latch.latest + 4) {
          bench_.check(false, "pose push at cycle " + std::to_string(p.done) + " inside a latch window");
        }
      }
      break;
    }
    case Kind::RETIRE_READ:
      retire_read();
      break;
    case Kind::MESH_SWAP: {
      int e = action.index;
      const MeshDraw& mesh = eye_[e].later;
      bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(mesh.base));
      bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(mesh.base >> 32));
      bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_STRIDE_OFFSET), mesh.stride);
      bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_CELL_OFFSET), mesh.cell_log2 - 4);
      bench_.write_reg(BAT_EYE_REG(e, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);
      break;
    }
    case Kind::FRAME_READ:
      frame_read();
      break;
    case Kind::STOP:
      bench_.write_reg(BAT_CTRL_OFFSET, 0);
      break;
  }
}

void RandomConfig::frame_read() {
  Snapshot s;
  for (int e = 0; e < NUM_EYES; ++e) {
    uint64_t low = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_FRAME_BYTES_LO_OFFSET));
    uint64_t high = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_FRAME_BYTES_HI_OFFSET));
    s.frame_bytes[e] = high << 32 | low;
  }
  uint64_t low = bench_.read_reg(BAT_MESH_BYTES_LO_OFFSET);
  uint64_t high = bench_.read_reg(BAT_MESH_BYTES_HI_OFFSET);
  s.mesh_bytes = high << 32 | low;
  for (int e = 0; e < NUM_EYES; ++e) {
    s.underflow[e] = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    s.abandoned[e] = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_ABANDONED_BANDS_OFFSET));
    s.stalls[e] = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_STEP_STALLS_OFFSET));
    s.lines[e] = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_LINES_SENT_OFFSET));
  }
  if (snapshots_.empty() && cut_frame_ != 0) expect(BAT_LINE_PERIOD_OFFSET, period_, "LINE_PERIOD");
  snapshots_.push_back(s);
}

void RandomConfig::retire_read() {
  const std::vector<uint32_t>& want = retire_expect_[retire_reads_done_++];
  for (size_t i = 0; i < want.size(); ++i) {
    expect(BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | want[i],
           "RETIRE_ID read " + std::to_string(i) + " at cycle " + std::to_string(bench_.cycle()));
  }
  expect(BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the emptied FIFO");
}

void RandomConfig::expect(uint32_t addr, uint64_t want, const std::string& name) {
  uint32_t got = bench_.read_reg(addr);
  if (got != want) {
    char text[64];
    std::snprintf(text, sizeof text, " is 0x%x, expected 0x%llx", got, (unsigned long long)want);
    bench_.check(false, name + text);
  }
}

// ===========================================================================
// Pixels
// ===========================================================================
FrameConfig RandomConfig::frame_config(uint32_t frame) const {
  const FramePlan& fp = plan_[frame];
  FrameConfig config;
  config.enable = true;
  config.active_width = width_;
  config.active_height = height_;
  config.slice_lines = slice_lines_;
  config.pix_per_clk = PIXELS;
  for (int e = 0; e < NUM_EYES; ++e) {
    EyeConfig& ec = config.eye[e];
    ec.geom = eye_[e].geom;
    ec.border_color = eye_[e].border;
    ec.fade_gain = eye_[e].fade;
    ec.mesh_base = fp.mesh[e].base;
    ec.mesh_stride = fp.mesh[e].stride;
    ec.mesh_cell_log2 = fp.mesh[e].cell_log2;
    ec.mesh_valid = fp.mesh_valid[e];
  }
  EyeBuffer& buffer = config.buffer;
  buffer.valid = fp.buffer >= 0;
  if (buffer.valid) {
    const Submission& sub = subs_[fp.buffer];
    buffer.format = sub.format;
    buffer.width = buffer_width_;
    buffer.height = buffer_height_;
    buffer.pitch = sub.pitch;
    buffer.base[0] = sub.base[0];
    buffer.base[1] = sub.base[1];
    buffer.render_pose = sub.render;
  }
  config.slice_pose = fp.slice_pose;
  return config;
}

void RandomConfig::compare() {
  const Display& display = bench_.display();
  model_.clear();
  for (uint32_t frame = 0; frame < frames_; ++frame) {
    model_.push_back(bench_.model().render(frame_config(frame)));
  }

  for (int e = 0; e < NUM_EYES; ++e) {
    size_t received = 0;
    uint32_t reported = 0;
    black_seen_[e].assign(frames_, 0);
    black_picture_[e].assign(frames_, 0);
    black_last_[e].assign(frames_, 0);
    frame_abandons_[e].assign(frames_, 0);
    frame_decided_[e].assign(frames_, true);
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      const FramePlan& fp = plan_[frame];
      bool rendering = fp.buffer >= 0 && fp.mesh_valid[e];
      const Frame* seen = nullptr;
      if (int(frame) == cut_frame_) {
        seen = &cut_[e];
        bench_.check(seen->lines_received == fp.lines,
                     "eye " + std::to_string(e) + " received " + std::to_string(seen->lines_received) +
                         " lines of the cut frame " + std::to_string(frame) + ", expected " +
                         std::to_string(fp.lines));
      } else if (received < display.frames(e).size()) {
        seen = &display.frames(e)[received++];
      } else {
        bench_.check(false, "frame " + std::to_string(frame) + " of eye " + std::to_string(e) +
                                " was not received");
        continue;
      }
      const EyeResult& want = model_[frame].eye[e];
      uint32_t lines = std::min(fp.lines, seen->lines_received);
      std::vector<bool> line_black(lines, false);
      bool model_black = false;
      for (uint32_t y = 0; y < lines; ++y) {
        bool equal = true, black = true, want_black = true;
        uint32_t first_x = 0;
        for (uint32_t x = 0; x < width_; ++x) {
          uint32_t got = seen->at(x, y);
          black &= got == 0;
          want_black &= want.at(x, y) == 0;
          if (equal && got != want.at(x, y)) {
            equal = false;
            first_x = x;
          }
        }
        if (black) ++black_lines_[e];
        if (black && rendering) ++black_seen_[e][frame];
        line_black[y] = black;
        model_black |= want_black;
        if (equal) continue;
        if (black) {
          ++black_mismatch_[e];
          ++black_picture_[e][frame];
          if (y % 4 == 3 && int(frame) != cut_frame_) ++black_last_[e][frame];
          continue;
        }
        if (reported++ < 6) {
          const ChannelSample& red = want.samples[(size_t(y) * width_ + first_x) * 3];
          std::printf("mismatch frame %u eye %d line %u: first pixel %u expected 0x%08x seen 0x%08x "
                      "(red u %.3f v %.3f valid %d)\n",
                      frame, e, y, first_x, want.at(first_x, y), seen->at(first_x, y),
                      red.u / 256.0, red.v / 256.0, red.valid);
        }
        bench_.check(false, "frame " + std::to_string(frame) + " eye " + std::to_string(e) +
                                " line " + std::to_string(y) + " differs from the model");
      }
      if (rendering) band_rules(e, frame, line_black, model_black);
    }
    bench_.check(received == display.frames(e).size(),
                 "eye " + std::to_string(e) + " sent more frames than planned");
    std::printf("eye %d: %u black lines, %u of them where the model has a picture\n", e,
                black_lines_[e], black_mismatch_[e]);
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      std::printf("eye %d frame %u: %u black lines in rendering, %u where the model has a picture, "
                  "%u of them last lines of a band\n",
                  e, frame, black_seen_[e][frame], black_picture_[e][frame], black_last_[e][frame]);
    }
  }
}

// ===========================================================================
// Band rules of the Bands and Underflow section
// ===========================================================================
// A line sent from its band buffer is never black, and an underflow line is.
// A band that is complete stays so until its last line is read, so once a line
// of a band is read no later line of it is sent black. A black last line of a
// band that is not abandoned abandons it and the next, whose lines are then
// all black. These rules need no rendering time, so they hold in every draw.
// A frame in which the model has an all-black line cannot tell an underflow
// from a read, and its rules and counts are left open.
void RandomConfig::band_rules(int e, uint32_t frame, const std::vector<bool>& black, bool model_black) {
  std::string where = "eye " + std::to_string(e) + " frame " + std::to_string(frame) + " ";
  if (model_black) {
    decided_[e] = false;
    frame_decided_[e][frame] = false;
    std::printf("%shas an all-black model line, band rules not applied\n", where.c_str());
    return;
  }
  uint32_t lines = uint32_t(black.size());
  uint32_t bands = (lines + 3) / 4;
  std::vector<bool> abandoned(bands + 1, false);
  for (uint32_t band = 0; band < bands; ++band) {
    bool read = false;
    for (uint32_t y = 4 * band; y < std::min(lines, 4 * band + 4); ++y) {
      std::string line = where + "line " + std::to_string(y) + " ";
      if (!black[y]) {
        read = true;
        bench_.check(!abandoned[band], line + "read from band " + std::to_string(band) +
                                           ", which was abandoned");
      } else {
        bench_.check(!read, line + "black after an earlier line of its band was read");
      }
    }
    uint32_t last = 4 * band + 3;
    if (last < lines && black[last] && !abandoned[band]) {
      abandoned[band] = true;
      abandoned[band + 1] = true;
      ++abandons_[e];
      ++frame_abandons_[e][frame];
    }
  }
}

// ===========================================================================
// Throughput target of the Where the Targets Apply section
// ===========================================================================
void RandomConfig::judge_target() {
  outside_.clear();
  std::vector<std::string> overfetch_outside;
  auto both = [&](const std::string& reason) {
    outside_.push_back(reason);
    overfetch_outside.push_back(reason);
  };
  char text[160];

  // Format, scale, turn and latency bind both targets
  for (const FramePlan& fp : plan_) {
    if (fp.buffer >= 0 && subs_[fp.buffer].format == BAT_FMT_RGBA16F) {
      outside_.push_back("RGBA16F in a frame");
      break;
    }
  }
  for (int e = 0; e < NUM_EYES; ++e) {
    if (eye_[e].scale > TARGET_SCALE) {
      std::snprintf(text, sizeof text, "eye %d scale %.3f above %.1f", e, eye_[e].scale, TARGET_SCALE);
      both(text);
    } else if (PIXELS == 4 && eye_[e].scale > TARGET_SCALE_P4) {
      std::snprintf(text, sizeof text, "eye %d scale %.3f above %.1f at four pixels per clock", e,
                    eye_[e].scale, TARGET_SCALE_P4);
      outside_.push_back(text);
    }
  }
  if (max_delta_ > TARGET_TURN) both("pose turn above 15 degrees");
  if (latches_[0].stale) both("first latch without a pose, so the turn is unbounded");
  if (memory_.latency_min < 300 || memory_.latency_max > 600) both("memory latency outside 300 to 600");

  // Display rate and blanking bind throughput
  if (uint64_t(timing_.rate_num) * 100 > uint64_t(TARGET_RATE_PERCENT) * timing_.rate_den) {
    std::snprintf(text, sizeof text, "display rate %u%% above %u%%", 100 * timing_.rate_num / timing_.rate_den,
                  TARGET_RATE_PERCENT);
    outside_.push_back(text);
  }
  uint64_t beats = line_beats();
  uint64_t room = PIXELS == 4 ? 9ull * period_ - 5 * beats : 5ull * (period_ - beats);
  uint64_t need = memory_.latency_max + PIPELINE_CYCLES;
  if (room <= need) {
    std::snprintf(text, sizeof text, "blanking room %llu not above latency and pipeline %llu",
                  (unsigned long long)room, (unsigned long long)need);
    outside_.push_back(text);
  }

  // A slice's bands render only after its latch
  for (const Latch& latch : latches_) {
    if (!latch.fires) continue;
    uint64_t line = plan_[latch.frame].vsync +
                    uint64_t(first_active_ + latch.slice * slice_lines_) * period_;
    if (line < latch.latest + 4ull * beats + 2500) {
      std::snprintf(text, sizeof text, "latch of frame %u slice %u too late for its first band",
                    latch.frame, latch.slice);
      outside_.push_back(text);
      break;
    }
  }

  target_ = outside_.empty();
  overfetch_target_ = overfetch_outside.empty();
  std::printf("throughput target: %s", target_ ? "applies, zero black lines checked in every frame" : "outside:");
  for (const std::string& reason : outside_) std::printf(" [%s]", reason.c_str());
  if (target_ && cut_frame_ >= 0) std::printf(" except the frame cut by the early vsync");
  std::printf("\noverfetch target: %s\n", overfetch_target_ ? "applies to 32-bit frames" : "outside");
  std::fflush(stdout);
}

// ===========================================================================
// Counters, status and interrupts
// ===========================================================================
void RandomConfig::check_final() {
  uint32_t firing = 0;
  uint64_t latch_bound = 0;
  for (const Latch& latch : latches_) {
    if (!latch.fires) continue;
    ++firing;
    const FramePlan& fp = plan_[latch.frame];
    uint64_t line = fp.vsync + uint64_t(first_active_ + latch.slice * slice_lines_) * period_;
    if (latch.slice * slice_lines_ >= fp.lines && int(latch.frame) == cut_frame_) {
      // The specification leaves open which beat ends a measurement cut short by a restart
      line = plan_[latch.frame + 1].vsync + uint64_t(first_active_) * period_;
    }
    latch_bound = std::max(latch_bound, line + period_ - latch.earliest + 1);
  }
  uint32_t lead_errors = 0;
  for (const FramePlan& fp : plan_) lead_errors += fp.lead_error;
  uint32_t timing_errors = lead_errors + (cut_frame_ >= 0 ? 1 : 0);

  expect(BAT_FRAMES_OFFSET, frames_ + 1, "FRAMES");
  expect(BAT_LATCHES_OFFSET, firing, "LATCHES");
  expect(BAT_STALE_LATCHES_OFFSET, stale_, "STALE_LATCHES");
  expect(BAT_POSE_DROPS_OFFSET, pose_drops_, "POSE_DROPS");
  expect(BAT_SUB_DROPS_OFFSET, sub_drops_, "SUB_DROPS");
  expect(BAT_RETIRE_LOST_OFFSET, retire_lost_, "RETIRE_LOST");
  expect(BAT_TIMING_ERRORS_OFFSET, timing_errors, "TIMING_ERRORS");
  expect(BAT_FRAME_RESTARTS_OFFSET, cut_frame_ >= 0 ? 1 : 0, "FRAME_RESTARTS");
  expect(BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS");
  expect(BAT_FIRST_ERR_ADDR_HI_OFFSET, 0, "FIRST_ERR_ADDR_HI");
  uint32_t latch_max = bench_.read_reg(BAT_LATCH_MAX_OFFSET);
  std::printf("LATCH_MAX %u, bound %llu\n", latch_max, (unsigned long long)latch_bound);
  bench_.check(latch_max <= latch_bound, "LATCH_MAX above the latest first beat of any slice");
  if (!tight_) bench_.check(latch_max != 0, "LATCH_MAX is zero");

  // A frame is clean for the exact counts when it was not cut and the band
  // rules found no abandoned band in it. A band that completes late is still
  // rendered and fetched in full.
  auto clean_frame = [&](int e, uint32_t frame) {
    return int(frame) != cut_frame_ && frame_decided_[e][frame] && frame_abandons_[e][frame] == 0;
  };

  uint32_t step_bound[NUM_EYES] = {};
  for (int e = 0; e < NUM_EYES; ++e) {
    std::string prefix = "eye " + std::to_string(e) + " ";
    uint32_t underflow = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_UNDERFLOW_LINES_OFFSET));
    uint32_t abandoned = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_ABANDONED_BANDS_OFFSET));
    uint32_t stalls = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_STEP_STALLS_OFFSET));
    uint32_t lines = bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_LINES_SENT_OFFSET));
    std::printf("%sUNDERFLOW_LINES %u ABANDONED_BANDS %u STEP_STALLS %u LINES_SENT %u "
                "TAG_STALLS %u WALK_IDLE %u\n",
                prefix.c_str(), underflow, abandoned, stalls, lines,
                bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_TAG_STALLS_OFFSET)),
                bench_.read_reg(BAT_EYE_CNT_REG(e, BAT_EYE_WALK_IDLE_OFFSET)));
    expect(BAT_EYE_CNT_REG(e, BAT_EYE_FILL_ERRORS_OFFSET), 0, prefix + "FILL_ERRORS");

    uint32_t want_lines = 0;
    bool renders = false;
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      want_lines += plan_[frame].lines;
      renders |= plan_[frame].buffer >= 0 && plan_[frame].mesh_valid[e];
    }
    bench_.check(lines == want_lines, prefix + "LINES_SENT " + std::to_string(lines) +
                                         ", expected " + std::to_string(want_lines));

    // Black lines where the model has a picture are underflows, and every underflow is black
    bench_.check(underflow >= black_mismatch_[e],
                 prefix + "UNDERFLOW_LINES below the lines seen black against the model");
    bench_.check(underflow <= black_lines_[e], prefix + "UNDERFLOW_LINES above the black lines seen");
    if (decided_[e]) {
      uint32_t black_total = 0;
      for (uint32_t frame = 0; frame < frames_; ++frame) black_total += black_seen_[e][frame];
      bench_.check(underflow == black_total, prefix + "UNDERFLOW_LINES " + std::to_string(underflow) +
                                                 ", black lines seen in rendering " +
                                                 std::to_string(black_total));
      bench_.check(abandoned == 2 * abandons_[e],
                   prefix + "ABANDONED_BANDS " + std::to_string(abandoned) + ", expected " +
                       std::to_string(2 * abandons_[e]) + " from the black last lines of bands");
    } else {
      std::printf("%sUNDERFLOW_LINES and ABANDONED_BANDS bounded only, a model line is black\n",
                  prefix.c_str());
    }
    bench_.check(abandoned % 2 == 0, prefix + "ABANDONED_BANDS odd");
    bench_.check(abandoned <= 2 * underflow, prefix + "ABANDONED_BANDS without black lines");
    if (!renders) bench_.check(underflow == 0, prefix + "UNDERFLOW_LINES without rendering");
    // Zero black lines within the throughput target. Outside it no independent
    // prediction of the black lines is made, and they are reported per frame.
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      if (target_ && int(frame) != cut_frame_) {
        bench_.check(black_picture_[e][frame] == 0,
                     prefix + "frame " + std::to_string(frame) + " has " +
                         std::to_string(black_picture_[e][frame]) +
                         " black lines where the model has a picture, within the throughput target");
      } else if (black_picture_[e][frame] != 0) {
        std::printf("%sframe %u: %u black lines where the model has a picture, outside the "
                    "throughput target, reported\n",
                    prefix.c_str(), frame, black_picture_[e][frame]);
      }
    }
    if (target_ && cut_frame_ < 0) {
      bench_.check(underflow == 0 && abandoned == 0,
                   prefix + "underflow within the throughput target's conditions");
    }
    stalls_seen_[e] = stalls;

    // Step stalls count each split pair once with two and four pixels per clock
    // and never with one. A frame's count is exact when neither it nor the frame
    // before was cut or abandoned a band by the band rules. Other frames are
    // bounded by the model.
    uint64_t exact = 0, full = 0;
    bool all_clean = true;
    std::string skipped;
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      uint64_t count = model_[frame].eye[e].step_stalls;
      uint64_t rule = split_pairs(model_[frame].eye[e], 0, height_);
      split_rule_[e] += rule_split_pairs(model_[frame].eye[e], 0, height_);
      bench_.check(count == rule, prefix + "model step stalls of frame " + std::to_string(frame) +
                                      " are " + std::to_string(count) + ", the split rule gives " +
                                      std::to_string(rule));
      full += count;
      bool clean = cut_frame_ < 0 || int(frame) != cut_frame_ + 1;
      clean = clean && frame < snapshots_.size() && clean_frame(e, frame);
      clean = clean && (frame == 0 || (frame_decided_[e][frame - 1] && frame_abandons_[e][frame - 1] == 0));
      if (clean) {
        uint32_t s0 = frame == 0 ? 0 : snapshots_[frame - 1].stalls[e];
        uint32_t delta = snapshots_[frame].stalls[e] - s0;
        bench_.check(delta == count, prefix + "STEP_STALLS of frame " + std::to_string(frame) +
                                         " is " + std::to_string(delta) + ", expected " +
                                         std::to_string(count));
        exact += count;
        ++exact_frames_[e];
      } else {
        all_clean = false;
        skipped += " " + std::to_string(frame);
      }
    }
    step_bound[e] = uint32_t(full);
    if (all_clean) {
      bench_.check(stalls == full, prefix + "STEP_STALLS " + std::to_string(stalls) +
                                       ", expected " + std::to_string(full));
    } else {
      bench_.check(stalls <= full, prefix + "STEP_STALLS above the model's count of every frame");
    }
    exact_stalls_[e] = exact;
    std::printf("%sstep stalls: %llu split pairs by the rule, %llu checked exactly over %u frames, "
                "frames skipped:%s\n",
                prefix.c_str(), (unsigned long long)split_rule_[e], (unsigned long long)exact,
                exact_frames_[e], skipped.empty() ? " none" : skipped.c_str());

    // Bytes per frame after each frame start
    for (uint32_t frame = 0; frame < frames_ && frame < snapshots_.size(); ++frame) {
      const FramePlan& fp = plan_[frame];
      const Snapshot& now = snapshots_[frame];
      bool clean = clean_frame(e, frame);
      uint64_t unique = uint64_t(model_[frame].eye[e].tiles.size()) * model_[frame].eye[e].tile_bytes;
      uint64_t bytes = now.frame_bytes[e];
      std::printf("%sframe %u: FRAME_BYTES %llu, unique tile bytes %llu\n", prefix.c_str(), frame,
                  (unsigned long long)bytes, (unsigned long long)unique);
      bool rendering = fp.buffer >= 0 && fp.mesh_valid[e];
      if (!rendering && int(frame) != cut_frame_) {
        bench_.check(bytes == 0, prefix + "FRAME_BYTES of frame " + std::to_string(frame) +
                                     " without rendering");
      }
      if (!rendering) continue;
      if (!clean) {
        std::printf("%sframe %u: byte checks skipped, abandoned band, undecided or cut\n", prefix.c_str(), frame);
        continue;
      }
      if (fp.new_buffer) {
        bench_.check(bytes >= unique, prefix + "FRAME_BYTES of frame " + std::to_string(frame) +
                                          " below the unique tile bytes");
      }
      double ratio = unique == 0 ? 0.0 : double(bytes) / double(unique);
      if (overfetch_target_ && subs_[fp.buffer].format != BAT_FMT_RGBA16F) {
        bench_.check(double(bytes) <= 1.25 * double(unique),
                     prefix + "overfetch above 1.25 in frame " + std::to_string(frame));
        std::printf("%sframe %u: overfetch %.3f, limit 1.25 checked\n", prefix.c_str(), frame, ratio);
      } else {
        std::printf("%sframe %u: overfetch %.3f, outside the overfetch target, reported\n",
                    prefix.c_str(), frame, ratio);
      }
    }
  }
  (void)step_bound;

  // A split run must reach the counter: split pairs in the scene, and with two
  // or four pixels per clock a nonzero count checked exactly
  if (force_split_) {
    bench_.check(split_rule_[0] + split_rule_[1] > 0, "split run: the scene splits no pair");
    if (PIXELS > 1) {
      bench_.check(exact_stalls_[0] + exact_stalls_[1] > 0,
                   "split run: no nonzero STEP_STALLS count was checked exactly");
    }
  }

  // Mesh bytes of complete frames without abandonment
  for (uint32_t frame = 0; frame < frames_ && frame < snapshots_.size(); ++frame) {
    const FramePlan& fp = plan_[frame];
    bool clean = true;
    uint64_t want = 0;
    for (int e = 0; e < NUM_EYES; ++e) {
      clean = clean && clean_frame(e, frame);
      if (fp.buffer >= 0 && fp.mesh_valid[e]) want += mesh_bytes(fp.mesh[e]);
    }
    if (!clean) {
      std::printf("MESH_BYTES of frame %u skipped, abandoned band, undecided or cut\n", frame);
      continue;
    }
    bench_.check(snapshots_[frame].mesh_bytes == want,
                 "MESH_BYTES of frame " + std::to_string(frame) + " is " +
                     std::to_string(snapshots_[frame].mesh_bytes) + ", expected " + std::to_string(want));
  }

  // Status
  uint32_t status = 0;
  status |= final_buffer_ >= 0 ? BAT_STATUS_BUFFER_VALID_MASK : 0;
  status |= pending_final_ << BAT_STATUS_SUB_PENDING_SHIFT;
  status |= pose_left_ << BAT_STATUS_POSE_ENTRIES_SHIFT;
  status |= uint32_t(retire_final_.size()) << BAT_STATUS_RETIRE_WAITING_SHIFT;
  status |= plan_.back().mesh_valid[0] ? BAT_STATUS_MESH_VALID0_MASK : 0;
  status |= plan_.back().mesh_valid[1] ? BAT_STATUS_MESH_VALID1_MASK : 0;
  expect(BAT_STATUS_OFFSET, status, "STATUS");
  expect(BAT_CURRENT_ID_OFFSET, final_buffer_ >= 0 ? BAT_CURRENT_ID_VALID_MASK | subs_[final_buffer_].id : 0,
         "CURRENT_ID");

  // Interrupt status from the events of the run. The underflow and abandon
  // bits follow from the black lines. A black line where the model has a
  // picture sets UNDERFLOW, and a black last line of a band means the band was
  // abandoned. No black line in rendering clears both. Black lines that match
  // a black model line leave the bit open, and it is reported.
  uint32_t irq_status = BAT_IRQ_FRAME_START;
  uint32_t open = 0;
  uint32_t any_black = 0, last_black = 0;
  const uint32_t underflow_bit[NUM_EYES] = {BAT_IRQ_UNDERFLOW0, BAT_IRQ_UNDERFLOW1};
  for (int e = 0; e < NUM_EYES; ++e) {
    uint32_t seen = 0, picture = 0;
    for (uint32_t frame = 0; frame < frames_; ++frame) {
      seen += black_seen_[e][frame];
      picture += black_picture_[e][frame];
      last_black += black_last_[e][frame];
    }
    any_black += seen;
    if (picture != 0) {
      irq_status |= underflow_bit[e];
    } else if (seen != 0) {
      open |= underflow_bit[e];
    }
  }
  if (last_black != 0) {
    irq_status |= BAT_IRQ_BAND_ABANDON;
  } else if (any_black != 0) {
    open |= BAT_IRQ_BAND_ABANDON;
  }
  for (int e = 0; e < NUM_EYES; ++e) {
    uint32_t seen = 0;
    for (uint32_t frame = 0; frame < frames_; ++frame) seen += black_seen_[e][frame];
    if (decided_[e] && seen != 0) {
      irq_status |= underflow_bit[e];
      open &= ~underflow_bit[e];
    }
  }
  if (decided_[0] && decided_[1]) {
    open &= ~BAT_IRQ_BAND_ABANDON;
    irq_status &= ~BAT_IRQ_BAND_ABANDON;
    if (abandons_[0] + abandons_[1] != 0) irq_status |= BAT_IRQ_BAND_ABANDON;
  }
  if (timing_errors != 0) irq_status |= BAT_IRQ_TIMING_ERROR;
  if (sub_drops_ != 0) irq_status |= BAT_IRQ_SUB_DROP;
  if (pose_drops_ != 0) irq_status |= BAT_IRQ_POSE_DROP;
  if (stale_ != 0) irq_status |= BAT_IRQ_STALE_LATCH;
  if (retirements_ != 0) irq_status |= BAT_IRQ_SUB_RETIRE;
  uint32_t irq_seen = bench_.read_reg(BAT_IRQ_STATUS_OFFSET);
  char irq_text[160];
  std::snprintf(irq_text, sizeof irq_text, "IRQ_STATUS 0x%03x, expected 0x%03x with bits 0x%03x open",
                irq_seen, irq_status, open);
  std::printf("%s\n", irq_text);
  bench_.check((irq_seen & ~open) == irq_status, irq_text);
  bench_.step();
  bench_.check(bench_.irq() == ((irq_seen & irq_enable_) != 0), "irq does not follow IRQ_STATUS and IRQ_ENABLE");
  bench_.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  expect(BAT_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS after clearing every bit");
  bench_.step();
  bench_.check(!bench_.irq(), "irq high after IRQ_STATUS was cleared");

  // Retire FIFO, oldest first
  for (size_t i = 0; i < retire_final_.size(); ++i) {
    expect(BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | retire_final_[i],
           "final RETIRE_ID read " + std::to_string(i));
  }
  expect(BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");
  print_reach();
}

// ===========================================================================
// Rare draws reached
// ===========================================================================
void RandomConfig::print_reach() {
  bool lead_error = false, swap = false, no_mesh = false, format_16f = false;
  for (const FramePlan& fp : plan_) {
    lead_error |= fp.lead_error;
    if (fp.buffer >= 0 && subs_[fp.buffer].format == BAT_FMT_RGBA16F) format_16f = true;
  }
  bool later_group = false;
  for (int frame : group_frame_) later_group |= frame > 0;
  for (int e = 0; e < NUM_EYES; ++e) {
    swap |= eye_[e].later_frame >= 0;
    no_mesh |= !eye_[e].enabled;
  }
  std::vector<std::pair<const char*, bool>> draws = {
      {"early vsync", cut_frame_ >= 0},
      {"short FRAME_LEAD", lead_error},
      {"stale latch", stale_ != 0},
      {"POSE_DROPS", pose_drops_ != 0},
      {"SUB_DROPS", sub_drops_ != 0},
      {"RETIRE_LOST", retire_lost_ != 0},
      {"STEP_STALLS", stalls_seen_[0] + stalls_seen_[1] != 0},
      {"split scale", split_run_},
      {"mesh swap", swap},
      {"eye without mesh", no_mesh},
      {"RGBA16F", format_16f},
      {"new buffer after frame 0", later_group},
      {"zero-black check", target_},
      {"COUNTER_CLEAR", false},
  };
  std::string reached, missed;
  for (const auto& draw : draws) (draw.second ? reached : missed) += std::string(" [") + draw.first + "]";
  std::printf("reached:%s\nnot reached:%s\n", reached.empty() ? " none" : reached.c_str(),
              missed.c_str());
  if (cut_dropped_) std::printf("an early vsync was drawn and found no place, so the run has none\n");
}

}  // namespace

void test_random_config(Bench& bench, uint64_t seed) {
  RandomConfig test(bench, seed, false);
  test.run();
}

void test_random_split(Bench& bench, uint64_t seed) {
  RandomConfig test(bench, seed, true);
  test.run();
}

}  // namespace bat
