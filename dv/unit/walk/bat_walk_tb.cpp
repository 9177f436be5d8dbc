// =============================================================================
// bat_walk_tb.cpp: walker and mesh unit test against the reference model
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================
constexpr int kChannels = 3;
constexpr int kPixelsPerBlock = 64;
constexpr int kMaxLanes = 2;
constexpr int kChanBits = 58;  // invalid, fade 9, u 24, v 24
constexpr int kPixBits = kChannels * kChanBits;
constexpr int kLaneBits = 2 * kPixBits;
constexpr int kCoordBits = 24;
constexpr int kMaxWidth = 2880;
constexpr uint64_t kWatchdogCycles = 200000;

// =============================================================================
// Run state
// =============================================================================
std::unique_ptr<Vtb> top;
std::mt19937_64 rng;

// Abandonments before a frame's first claim, and the tall frames that go
// with them, draw from their own generator, so the other models see the
// same random choices with the option off.
std::mt19937_64 abandon_rng;

bool abandon_chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(abandon_rng) < probability;
}

int64_t abandon_range(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(abandon_rng);
}

// Pixels per clock of the build, read from the harness top after reset
int pix_per_clk = 2;
int band_buffers = 2;  // three at four pixels per clock
int pair_lanes() { return pix_per_clk > 2 ? 2 : 1; }
int groups_per_block() { return kPixelsPerBlock / pix_per_clk; }

// Group fields, every built lane carries the same band, line and flags
bool group_empty() { return (top->pair_empty & 1) != 0; }
bool group_last() { return (top->pair_last_of_band & 1) != 0; }
bool group_frame_start() { return (top->pair_frame_start & 1) != 0; }
int lane_band(int lane) { return int((top->pair_band >> (10 * lane)) & 0x3ff); }
int lane_line(int lane) { return int((top->pair_line >> (2 * lane)) & 3); }
int lane_xpair(int lane) { return int((top->pair_xpair >> (12 * lane)) & 0xfff); }
int lane_pix_valid(int lane) { return int((top->pair_pix_valid >> (2 * lane)) & 3); }
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 25) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

int64_t range(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

// Bit access on Verilator wide ports
template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      port[index / 32] |= mask;
    } else {
      port[index / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= uint64_t((port[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = uint64_t(1) << (width - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

// Pixel coordinates are signed 24-bit values, so the closed form is held to
// that range before the comparison.
int32_t coord24(int32_t value) { return int32_t(bat_sat(value, kCoordBits)); }

// =============================================================================
// Run options
// =============================================================================
enum class Mode { kRandom, kThroughput, kAbandon, kVsync };

struct Options {
  Mode mode = Mode::kRandom;
  int frames = 6;
  int cell = -1;  // cell select, random when negative
  bool resets = false;
  double error_rate = 0.0;
  bool late_writes = false;
  int write_room = 0;  // groups between handover and write, unlimited at zero
  bool late_abandon = false;
};

Options options;

// =============================================================================
// Frame description
// =============================================================================
struct Frame {
  int id = 0;
  bool run = true;
  int width = 64;
  int height = 16;
  int slice_lines = 8;
  uint32_t gain = 0;
  uint64_t mesh_base = 0;
  uint32_t mesh_stride = 0;
  int cell_sel = 0;
  int cell_log2 = 4;
  int columns = 0;
  int rows = 0;
  int beats_per_row = 0;
  int buf_width = 0;
  int buf_height = 0;
  std::vector<std::array<int32_t, 9>> hmat;  // per slice
  std::vector<std::array<int16_t, 6>> vertex;  // row-major
  std::vector<bool> vertex_valid;
  int bands() const { return height / 4; }
  int blocks() const { return width / 16; }
  int slice_of(int band) const { return (4 * band) / slice_lines; }
  int slices() const { return (height + slice_lines - 1) / slice_lines; }
};

std::map<uint64_t, std::pair<const Frame*, int>> mesh_beats;  // address to frame, row * 1024 + beat
std::vector<std::unique_ptr<Frame>> frames;
std::set<uint64_t> error_beats;
uint64_t next_mesh_base = 0x1000000;

std::array<int32_t, 9> random_homography() {
  std::array<int32_t, 9> h{};
  int kind = int(range(0, 9));
  // Scale and shear, Q.28 per mesh unit; translation Q16.16; w row near one
  h[0] = int32_t(range(-(1 << 27), 1 << 27));
  h[1] = int32_t(range(-(1 << 24), 1 << 24));
  h[2] = int32_t(range(-(200 << 16), 3000 << 16));
  h[3] = int32_t(range(-(1 << 24), 1 << 24));
  h[4] = int32_t(range(-(1 << 27), 1 << 27));
  h[5] = int32_t(range(-(200 << 16), 3000 << 16));
  h[6] = int32_t(range(-(1 << 20), 1 << 20));
  h[7] = int32_t(range(-(1 << 20), 1 << 20));
  h[8] = int32_t(range(1 << 27, 1 << 29));
  if (kind == 0) {
    for (auto& value : h) value = int32_t(rng());
  } else if (kind == 1) {
    h[8] = int32_t(range(1 << 23, 1 << 25));  // w near the low limit
    h[6] = int32_t(range(-(1 << 22), 1 << 22));
  }
  return h;
}

std::unique_ptr<Frame> make_frame(int id, bool big) {
  auto frame = std::make_unique<Frame>();
  frame->id = id;
  frame->cell_sel = options.cell >= 0 ? options.cell : int(range(0, 3));
  frame->cell_log2 = 4 + std::min(frame->cell_sel, 2);
  if (big) {
    frame->width = kMaxWidth;
    frame->height = 16;
  } else if (options.late_abandon && abandon_chance(0.4)) {
    // Narrow and tall, so that a frame may begin far down its mesh
    frame->width = 16 * int(abandon_range(1, 4));
    frame->height = 4 * int(abandon_range(64, 256));
  } else {
    frame->width = 16 * int(range(1, 24));
    frame->height = 4 * int(range(1, 16));
  }
  frame->slice_lines = 4 * int(range(2, 8));
  frame->gain = chance(0.3) ? 0 : uint32_t(range(1, (1 << 20) - 1));
  frame->buf_width = int(range(1, 8191));
  frame->buf_height = int(range(1, 8191));
  int cell = 1 << frame->cell_log2;
  frame->columns = (frame->width + cell - 1) / cell + 1;
  frame->rows = (frame->height + cell - 1) / cell + 1;
  frame->beats_per_row = (frame->columns + 3) / 4;
  frame->mesh_stride = uint32_t(64 * (frame->beats_per_row + range(0, 70)));
  frame->mesh_base = next_mesh_base + 64 * uint64_t(range(0, 63));
  next_mesh_base += (uint64_t(frame->mesh_stride) * frame->rows + 0x10000) & ~uint64_t(0xfff);
  for (int slice = 0; slice < frame->slices(); ++slice) {
    frame->hmat.push_back(random_homography());
  }
  frame->vertex.resize(size_t(frame->rows) * frame->columns);
  frame->vertex_valid.assign(frame->vertex.size(), true);
  int spread = int(range(0, 3));
  for (auto& record : frame->vertex) {
    for (auto& value : record) {
      value = spread == 0 ? int16_t(rng()) : int16_t(range(-3000, 3000));
    }
  }
  for (int row = 0; row < frame->rows; ++row) {
    for (int beat = 0; beat < frame->beats_per_row; ++beat) {
      uint64_t address = frame->mesh_base + uint64_t(row) * frame->mesh_stride + 64 * beat;
      mesh_beats[address] = {frame.get(), row * 1024 + beat};
      if (chance(options.error_rate)) {
        error_beats.insert(address);
        for (int slot = 0; slot < 4; ++slot) {
          int column = 4 * beat + slot;
          if (column < frame->columns) {
            frame->vertex_valid[size_t(row) * frame->columns + column] = false;
          }
        }
      }
    }
  }
  return frame;
}

// =============================================================================
// Expected corners from the reference model
// =============================================================================
struct Corner {
  bool valid = false;
  int32_t u = 0;
  int32_t v = 0;
  bool dir_valid = false;
  int32_t dir_x = 0;
  int32_t dir_y = 0;
};

Corner model_corner(const Frame& frame, int band, int column, int row_sel, int channel) {
  int x = 16 * column;
  int y = 4 * band + 4 * row_sel;
  int k = frame.cell_log2;
  int cell = 1 << k;
  int cx = x >> k, fx = x & (cell - 1);
  int cy = y >> k, fy = y & (cell - 1);
  int32_t comp[2][2][2];
  bool valid = true;
  for (int dy = 0; dy < 2; ++dy) {
    for (int dx = 0; dx < 2; ++dx) {
      int weight_x = dx ? fx : cell - fx;
      int weight_y = dy ? fy : cell - fy;
      if (weight_x == 0 || weight_y == 0) {
        comp[dy][dx][0] = comp[dy][dx][1] = 0;
        continue;
      }
      size_t index = size_t(cy + dy) * frame.columns + (cx + dx);
      valid = valid && frame.vertex_valid[index];
      comp[dy][dx][0] = frame.vertex[index][2 * channel];
      comp[dy][dx][1] = frame.vertex[index][2 * channel + 1];
    }
  }
  Corner corner;
  corner.dir_valid = valid;
  corner.dir_x = bat_corner_direction(comp[0][0][0], comp[0][1][0], comp[1][0][0], comp[1][1][0],
                                      uint32_t(fx), uint32_t(fy), uint32_t(k));
  corner.dir_y = bat_corner_direction(comp[0][0][1], comp[0][1][1], comp[1][0][1], comp[1][1][1],
                                      uint32_t(fx), uint32_t(fy), uint32_t(k));
  int32_t u = 0, v = 0;
  corner.valid = bat_corner_project(frame.hmat[size_t(frame.slice_of(band))].data(),
                                    corner.dir_x, corner.dir_y, valid ? 1 : 0, &u, &v) != 0;
  corner.u = u;
  corner.v = v;
  return corner;
}

struct BandCorners {
  int band = -1;
  std::vector<Corner> corner;  // [column][row][channel]
  const Corner& at(int column, int row, int channel) const {
    return corner[size_t(column) * 6 + row * 3 + channel];
  }
};

BandCorners band_corners(const Frame& frame, int band) {
  BandCorners result;
  result.band = band;
  for (int column = 0; column <= frame.blocks(); ++column) {
    for (int row = 0; row < 2; ++row) {
      for (int channel = 0; channel < kChannels; ++channel) {
        result.corner.push_back(model_corner(frame, band, column, row, channel));
      }
    }
  }
  return result;
}

// =============================================================================
// WALK_IDLE reference
// =============================================================================
// The bench keeps its own count of the event's two conditions from the
// walker's ports. A band is open from its claim until its own last group
// leaves, and a stop (frame start, early vsync, abandonment without keep)
// closes every open band. Groups of a stopped band that leave later close
// nothing, and they are told apart by band number and frame parity. A frame
// has bands left from its mesh start until its last band is claimed, and the
// next band to claim moves to b + 2 at a restarting abandonment of band b.
// The walker tests an abandonment one cycle after its pulse, and a restarting
// abandonment takes effect one cycle later still, as the walker applies it
// from its registered skip target. A frame start or early vsync in the test
// cycle wins over the restart. An abandonment taken after a frame start and
// before the frame begins sets the band the frame begins at. The walker
// registers the event, so the value seen in a cycle is compared with the
// bench's value of the cycle before.
struct IdleCheck {
  bool enabled = false;
  bool have_previous = false;
  bool previous_expect = false;
  std::deque<int> open_bands;
  int parity = 0;
  bool frame_open = false;
  int next_claim = 0;
  int frame_bands = 0;
  bool restart_tested = false;
  bool restart_due = false;
  int restart_band = 0;
  int begin_band = 0;
  bool stop_before = false;  // frame start or early vsync in the cycle before
  uint64_t checked_cycles = 0;
  uint64_t idle_cycles = 0;
  uint64_t open_idle_cycles = 0;
  uint64_t waiting_idle_cycles = 0;
  uint64_t stale_ends = 0;

  void clear() {
    have_previous = false;
    open_bands.clear();
    parity = 0;
    restart_tested = false;
    restart_due = false;
    frame_open = false;
    next_claim = 0;
    frame_bands = 0;
    begin_band = 0;
    stop_before = false;
  }

  void observe(int bands_of_frame) {
    if (!enabled) return;
    bool idle = top->walk_idle;
    if (have_previous) {
      ++checked_cycles;
      if (idle != previous_expect) {
        fail(std::string("WALK_IDLE ") + (idle ? "high" : "low") + ", the bench counts " +
             (previous_expect ? "an idle cycle" : "no idle cycle") + " (open bands " +
             std::to_string(open_bands.size()) + ", frame open " + std::to_string(frame_open) +
             ", next band " + std::to_string(next_claim) + " of " + std::to_string(frame_bands) +
             ")");
      }
    }

    // This cycle's event from the state before the clock edge
    bool offered = top->pair_valid;
    bool left = top->rob_buf_free && frame_open && next_claim < frame_bands;
    previous_expect = !offered && (!open_bands.empty() || left);
    have_previous = true;
    if (previous_expect) {
      ++idle_cycles;
      if (!open_bands.empty()) ++open_idle_cycles;
      if (open_bands.empty()) ++waiting_idle_cycles;
    }

    // Claims, band ends, frame start and stops of this cycle
    if (top->rob_band_start) {
      open_bands.push_back(int(top->rob_band));
      next_claim = int(top->rob_band) + 1;
    }
    if (offered && top->pair_ready && group_last()) {
      bool own = !open_bands.empty() && lane_band(0) == open_bands.front() &&
                 int(top->pair_epoch) == parity;
      if (own && !group_empty()) {
        open_bands.pop_front();
      } else {
        ++stale_ends;
      }
    }
    if (top->frame_run) {
      frame_open = true;
      next_claim = begin_band;
      frame_bands = bands_of_frame;
    }
    if (restart_due) {
      restart_due = false;
      open_bands.clear();
      next_claim = restart_band + 2;
    }
    if (restart_tested) {
      restart_tested = false;
      restart_due = !top->seq_frame_start && !top->seq_early_vsync;
    }
    if (top->rob_abandon && !top->rob_abandon_keep && !top->seq_frame_start &&
        !top->seq_early_vsync && !stop_before) {
      restart_tested = true;
      restart_band = int(top->rob_abandon_band);
      if (!frame_open) begin_band = restart_band + 2;
    }
    if (top->seq_frame_start || top->seq_early_vsync) {
      open_bands.clear();
      frame_open = false;
      begin_band = 0;
    }
    if (top->seq_frame_start) parity ^= 1;
    stop_before = top->seq_frame_start || top->seq_early_vsync;
  }
};

IdleCheck idle_check;

// =============================================================================
// Filter writes
// =============================================================================
// The bench stands in for the tag unit, filter and reorder buffer. Every
// group the walker hands over comes back as a filter write, in order and at
// most one a cycle, 20 to 200 cycles after its handover unless a group ahead
// of it is written later. With late writes a chosen group is held until two
// or three more frame starts have passed, and every group behind it waits.
// The write model draws from its own generator, so the other models see the
// same random choices as before it was added.
//
// Frames are told apart in the stream of groups. A frame's first group
// carries frame_start, and the groups up to the next such group belong to
// that frame and carry its parity. The walker must not hand over a group of
// a frame while a group of an earlier frame with the same parity is still
// unwritten. After a frame start the walker may begin the frame (frame_run)
// only once every group of its parity is written, and it must then begin it,
// and send its first group, within the bounds below. A group of that parity
// offered by the walker is not yet written, and the bounds count from the
// last cycle in which the bench refused a group for want of room, because
// the walker's flush may wait for a place in its pair queue.
//
// A frame start takes effect at the end of its cycle, since the walker may
// still begin the frame before it, or hand over a group, in that cycle.
constexpr uint64_t kBeginBound = 4000;         // last write to frame_run
constexpr uint64_t kQuietWait = 2000;          // a wait this long finds the flush done
constexpr uint64_t kBeginAfterQuietWait = 8;   // last write to frame_run after such a wait
constexpr uint64_t kFirstGroupBound = 10000;   // last write to the frame's first group

std::mt19937_64 write_rng;

struct PendingWrite {
  bool last = false;
  int epoch = 0;
  int frame = 0;  // in the stream of groups
  uint64_t due = 0;
  bool held = false;
  uint64_t release_starts = 0;  // frame starts that a held group waits for
  uint64_t release_delay = 0;   // cycles after the last of them
};

struct WriteModel {
  bool late = false;
  size_t room = 0;
  bool all_started = false;
  std::deque<PendingWrite> queue;
  uint64_t last_due = 0;
  std::array<std::map<int, int>, 2> unwritten;  // per parity, frame to groups
  std::array<int, 2> unwritten_groups{{0, 0}};
  int stream_frame = 0;
  int stream_epoch = -1;
  int parity = 0;
  uint64_t starts = 0;
  bool hold_queued = false;

  // The latest frame start
  bool start_due = false;
  bool start_run = false;
  uint64_t refused_cycle = 0;
  bool waiting = false;
  bool wait_found = false;  // groups of its parity unwritten at the frame start
  std::deque<int> begun_parities;  // frames begun and without a first group yet
  bool wait_run = false;
  bool begun = false;
  int wait_parity = 0;
  uint64_t wait_pulse = 0;
  bool wait_clear = false;
  uint64_t clear_cycle = 0;

  // Statistics
  uint64_t handed = 0;
  uint64_t written = 0;
  uint64_t holds = 0;
  uint64_t waited_frames = 0;
  uint64_t quiet_waits = 0;
  uint64_t superseded = 0;
  uint64_t begun_after_wait = 0;
  uint64_t begin_latency_max = 0;
  uint64_t first_latency_max = 0;
  uint64_t wait_max = 0;
  size_t depth_max = 0;

  int64_t draw(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(write_rng);
  }

  bool draw_chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(write_rng) < probability;
  }

  void clear() {
    queue.clear();
    last_due = 0;
    unwritten = {};
    unwritten_groups = {{0, 0}};
    stream_frame = 0;
    stream_epoch = -1;
    parity = 0;
    hold_queued = false;
    start_due = false;
    waiting = false;
    begun = false;
    begun_parities.clear();
  }

  bool has_room() const { return room == 0 || queue.size() < room; }

  // One write a cycle, driven before the clock edge. Fields of a cycle
  // without a write are random, since the walker must ignore them.
  void drive() {
    top->filter_write_valid = 0;
    top->filter_write_last = draw_chance(0.5) ? 1 : 0;
    top->filter_write_epoch = draw_chance(0.5) ? 1 : 0;
    if (queue.empty()) return;
    PendingWrite& head = queue.front();
    if (head.held) {
      if (starts < head.release_starts && !all_started) return;
      head.held = false;
      head.due = cycle + head.release_delay;
      hold_queued = false;
    }
    if (head.due > cycle) return;
    top->filter_write_valid = 1;
    top->filter_write_last = head.last ? 1 : 0;
    top->filter_write_epoch = uint32_t(head.epoch);
    ++written;
    auto& frames_left = unwritten[size_t(head.epoch)];
    if (--frames_left[head.frame] == 0) frames_left.erase(head.frame);
    --unwritten_groups[size_t(head.epoch)];
    if (waiting && !begun && head.epoch == wait_parity &&
        unwritten_groups[size_t(wait_parity)] == 0) {
      wait_clear = true;
      clear_cycle = cycle;
      wait_max = std::max(wait_max, cycle - wait_pulse);
    }
    queue.pop_front();
  }

  void frame_start(bool run) {
    start_due = true;
    start_run = run;
  }

  void apply_frame_start(bool run) {
    ++starts;
    parity ^= 1;
    if (waiting && wait_found && wait_run && !begun) ++superseded;
    waiting = true;
    begun = false;
    wait_run = run;
    wait_parity = parity;
    wait_pulse = cycle;
    wait_clear = unwritten_groups[size_t(parity)] == 0;
    clear_cycle = cycle;
    wait_found = !wait_clear;
    if (wait_found && run) ++waited_frames;
  }

  void handover(bool first, bool last, int epoch) {
    ++handed;
    if (first) {
      ++stream_frame;
      stream_epoch = epoch;
    } else if (stream_epoch >= 0 && epoch != stream_epoch) {
      fail("group of parity " + std::to_string(epoch) + " after the first group of a frame of "
           "parity " + std::to_string(stream_epoch));
    }
    const auto& older = unwritten[size_t(epoch)];
    if (!older.empty() && older.begin()->first < stream_frame) {
      fail(std::string(first ? "first group" : "group") + " of a frame of parity " +
           std::to_string(epoch) + " handed over with " +
           std::to_string(unwritten_groups[size_t(epoch)]) +
           " groups of an earlier frame of that parity unwritten");
    }

    // A first group belongs to the oldest begun frame of its parity that has
    // none yet. It may be of a frame stopped by a later frame start, because
    // groups already issued still leave the pair queue after a stop. Frames
    // of one parity never overlap, so the match is never ambiguous.
    if (first) {
      while (!begun_parities.empty() && begun_parities.front() != epoch) {
        begun_parities.pop_front();
      }
      if (begun_parities.empty()) {
        fail("first group of a frame without its frame_run");
      } else {
        begun_parities.pop_front();
        if (waiting && begun && begun_parities.empty()) {
          uint64_t ready_cycle = std::max(clear_cycle, refused_cycle + 1);
          first_latency_max = std::max(first_latency_max, cycle - std::min(ready_cycle, cycle));
          waiting = false;
        }
      }
    }
    if (waiting && !begun && epoch == wait_parity) {
      // An earlier frame's group left the pair queue during the wait
      wait_clear = false;
    }

    PendingWrite write;
    write.last = last;
    write.epoch = epoch;
    write.frame = stream_frame;
    write.due = std::max(cycle + uint64_t(draw(20, 200)), last_due + 1);
    last_due = write.due;
    if (late && !hold_queued && !all_started && draw_chance(last ? 0.02 : 0.0005)) {
      write.held = true;
      write.release_starts = starts + uint64_t(draw(2, 3));
      write.release_delay = uint64_t(draw(0, 400));
      hold_queued = true;
      ++holds;
    }
    ++unwritten[size_t(epoch)][stream_frame];
    ++unwritten_groups[size_t(epoch)];
    queue.push_back(write);
    depth_max = std::max(depth_max, queue.size());
  }

  // A begun frame of the same parity that has no first group by now was
  // stopped before it issued one, since every group of that parity is
  // written before a frame of it begins
  void begin_frame() {
    begun = true;
    begun_parities.erase(
        std::remove(begun_parities.begin(), begun_parities.end(), wait_parity),
        begun_parities.end());
    begun_parities.push_back(wait_parity);
  }

  // Frame begin and its bounds, from the state before the clock edge
  void observe() {
    if (top->pair_valid && !top->pair_ready && !has_room()) refused_cycle = cycle;
    if (waiting && !begun && top->pair_valid && int(top->pair_epoch) == wait_parity) {
      wait_clear = false;
    }
    uint64_t ready_cycle = std::max(clear_cycle, refused_cycle + 1);
    if (top->frame_run) {
      if (!waiting || begun) {
        fail("frame_run without a frame start waiting");
      } else if (!wait_run) {
        fail("frame_run for a frame that does not render");
      } else if (!wait_clear) {
        fail("frame of parity " + std::to_string(wait_parity) + " began with " +
             std::to_string(unwritten_groups[size_t(wait_parity)]) +
             " groups of that parity unwritten");
        begin_frame();
      } else {
        begin_frame();
        uint64_t latency = cycle - std::min(ready_cycle, cycle);
        bool quiet = room == 0 && clear_cycle - wait_pulse >= kQuietWait;
        if (clear_cycle > wait_pulse) {
          ++begun_after_wait;
          begin_latency_max = std::max(begin_latency_max, latency);
        }
        if (quiet) ++quiet_waits;
        uint64_t bound = quiet ? kBeginAfterQuietWait : kBeginBound;
        if (latency > bound) {
          fail("frame began " + std::to_string(latency) + " cycles after the last write of "
               "its parity, bound " + std::to_string(bound));
        }
      }
    }
    if (waiting && wait_run && wait_clear && !begun && cycle > ready_cycle + kBeginBound) {
      fail("frame not begun " + std::to_string(kBeginBound) +
           " cycles after the last write of its parity");
      waiting = false;
    }
    if (waiting && begun && cycle > ready_cycle + kFirstGroupBound) {
      fail("no first group " + std::to_string(kFirstGroupBound) +
           " cycles after the last write of the frame's parity");
      waiting = false;
    }
    if (start_due) {
      start_due = false;
      apply_frame_start(start_run);
    }
  }
};

WriteModel write_model;

// =============================================================================
// Harness models
// =============================================================================
struct Burst {
  uint64_t address;
  int beats;
  int sent;
  int slot;
  int first_beat;
};

struct VxResult {
  uint64_t due;
  bool valid;
  int32_t u;
  int32_t v;
};

struct Claim {
  int band;
  const Frame* frame;
  int epoch;
  int parity;
};

struct Stats {
  uint64_t pairs = 0;  // groups
  uint64_t pixels = 0;
  uint64_t timed_groups = 0;
  uint64_t timed_cycles = 0;
  uint64_t stall_cycles = 0;  // inside bands
  uint64_t markers = 0;
  uint64_t bands_done = 0;
  uint64_t requests = 0;
  uint64_t mesh_beats = 0;
  uint64_t mesh_errors = 0;
  uint64_t abandons = 0;
  uint64_t kept_abandons = 0;  // band b+2 claimed at the abandonment
  uint64_t wait_abandons = 0;  // before the frame begins, writes of its parity unwritten
  uint64_t flush_abandons = 0;  // before the frame begins, no such wait
  uint64_t begin_abandons = 0;  // in the cycle the frame begins
  uint64_t run_abandons = 0;    // after the frame begins, before its first claim
  uint64_t old_abandons = 0;    // of the old frame, in the cycle after a frame start
  uint64_t skipped_begins = 0;  // frames whose first claim is a later band
  uint64_t later_slice_begins = 0;
  uint64_t vsyncs = 0;
  uint64_t resets = 0;
  uint64_t idle_pulses = 0;
  uint64_t throughput_bands = 0;
  uint64_t invalid_channels = 0;
  uint64_t band_gap_max = 0;
  uint64_t band_gaps = 0;
};

Stats stats;

struct Bench {
  // Frame sequencing
  Frame* frame = nullptr;
  int frame_count = 0;
  bool frame_pending = false;
  uint64_t frame_start_due = 0;
  bool early_vsync_due = false;
  uint64_t frame_period = 0;  // late writes only, a frame start then cuts the frame

  // Reorder buffer model, a claim takes any free buffer
  std::array<bool, 3> buf_free{{true, true, true}};
  std::array<int, 3> buf_band{{-1, -1, -1}};
  std::array<uint64_t, 3> free_due{{0, 0, 0}};
  std::array<bool, 3> free_pending{{false, false, false}};
  std::deque<Claim> claimed;
  int epoch = 0;
  int open_epoch = 0;
  int expect_claim = -1;
  int bands_finished = 0;
  bool abandon_due = false;
  int abandon_band = 0;
  int abandon_limit = -1;  // bands up to this one were abandoned in the frame
  bool frame_claimed = false;
  bool frame_begun = false;
  bool old_pulse = false;
  bool abandoned_after_begin = false;
  int first_slice = -1;  // first slice the walker takes in the frame
  uint64_t last_abandon_cycle = 0;

  // Homography model
  std::array<bool, 2> hbuf_valid{{false, false}};
  std::array<int, 2> hbuf_slice{{0, 0}};
  std::array<std::array<int32_t, 9>, 2> hbuf_matrix{};
  int next_slice = 0;
  bool hbuf_clear_due = false;

  // Corner transform model
  int vx_latency = 20;
  std::deque<VxResult> vx_queue;
  int req_band_index = -1;
  int req_item = 0;
  bool stop_seen = false;
  // A stop's flush sends every queued request before the next claim, so the
  // first claim after a stop starts the request cursor afresh. Otherwise the
  // next band's top corners, which are the stopped band's bottom corners,
  // would pass for the rest of the stopped band.
  bool restart_pending = false;

  // Mesh memory model
  const Frame* previous_frame = nullptr;
  const Frame* request_frame = nullptr;
  uint64_t started_cycle = ~uint64_t(0);
  std::vector<Burst> bursts;
  std::set<uint64_t> fetched;

  // Pair scoreboard
  BandCorners corners;
  int pair_band = -1;
  int pair_index = 0;
  bool band_open = false;
  uint64_t band_first_cycle = 0;
  uint64_t last_progress = 0;

  // Back-pressure
  double tag_ready_rate = 1.0;
  double vx_ready_rate = 1.0;
  double mesh_ready_rate = 1.0;
  double mesh_beat_rate = 1.0;
  uint64_t display_delay = 0;
  double slice_rate = 1.0;

  void free_all() {
    buf_free = {true, true, true};
    buf_band = {-1, -1, -1};
    free_pending = {false, false, false};
  }

  bool any_free() const {
    for (int index = 0; index < band_buffers; ++index) {
      if (buf_free[size_t(index)]) return true;
    }
    return false;
  }

  void clear_models() {
    idle_check.clear();
    write_model.clear();
    free_all();
    abandon_limit = -1;
    claimed.clear();
    expect_claim = -1;
    hbuf_valid = {false, false};
    next_slice = 0;
    vx_queue.clear();
    req_band_index = -1;
    req_item = 0;
    bursts.clear();
    request_frame = nullptr;
    pair_band = -1;
    band_open = false;
    abandon_due = false;
    early_vsync_due = false;
  }

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------
  void start_frame(bool early) {
    ++frame_count;
    if (std::getenv("WALK_TRACE")) {
      std::printf("%llu frame start %d early %d\n", (unsigned long long)cycle, frame_count + 1,
                  int(early));
    }
    bool big = options.mode == Mode::kThroughput;
    frames.push_back(make_frame(frame_count, big));
    previous_frame = frame;
    started_cycle = cycle;
    frame = frames.back().get();
    frame->run = !(options.mode == Mode::kRandom && chance(0.1));
    top->cfg_enable = frame->run ? 1 : 0;
    top->cfg_active_width = uint32_t(frame->width);
    top->cfg_active_height = uint32_t(frame->height);
    top->cfg_slice_lines = uint32_t(frame->slice_lines);
    top->cfg_fade_gain = frame->gain;
    top->cfg_mesh_base = frame->mesh_base;
    top->cfg_mesh_stride = frame->mesh_stride;
    top->cfg_mesh_cell = uint32_t(frame->cell_sel);
    top->cfg_mesh_valid = 1;
    top->cfg_buf_valid = 1;
    top->cfg_buf_width = uint32_t(frame->buf_width);
    top->cfg_buf_height = uint32_t(frame->buf_height);
    top->seq_frame_start = 1;
    top->seq_early_vsync = early ? 1 : 0;
    if (early) ++stats.vsyncs;
    write_model.frame_start(frame->run);
    if (options.late_writes) frame_period = uint64_t(write_model.draw(1000, 10000));

    // Stop of the old frame: buffers, homography and claims start afresh
    free_all();
    ++epoch;
    abandon_limit = -1;
    expect_claim = 0;
    hbuf_clear_due = true;
    bands_finished = 0;
    stop_seen = true;
    restart_pending = true;
    req_band_index = -1;
    abandon_due = false;
    frame_claimed = false;
    frame_begun = false;
    old_pulse = false;
    abandoned_after_begin = false;
    first_slice = -1;
  }

  std::set<const Frame*> framed;  // frames whose first group has left
  uint64_t last_band_end = 0;
  const Frame* open_frame = nullptr;

  // ---------------------------------------------------------------------------
  // Inputs for one cycle
  // ---------------------------------------------------------------------------
  void drive() {
    top->seq_frame_start = 0;
    top->seq_early_vsync = 0;
    top->rob_abandon = 0;
    top->rob_abandon_keep = 0;
    write_model.drive();

    // The homography unit drops the old frame's matrices one cycle after the
    // frame start, as a registered unit does
    if (hbuf_clear_due) {
      hbuf_clear_due = false;
      hbuf_valid = {false, false};
      next_slice = 0;
    }

    if (frame_pending && cycle >= frame_start_due) {
      frame_pending = false;
      start_frame(early_vsync_due);
      early_vsync_due = false;
    }

    // Reorder buffer frees
    for (size_t index = 0; index < size_t(band_buffers); ++index) {
      if (free_pending[index] && cycle >= free_due[index]) {
        free_pending[index] = false;
        buf_free[index] = true;
        buf_band[index] = -1;
      }
    }

    // Abandon of the oldest open band. With three buffers a band b+2 that is
    // already claimed keeps its buffer and the walker carries on, so such
    // moments are picked more often.
    bool third_claimed = band_buffers > 2 && band_open && expect_claim == pair_band + 3;
    bool abandon_now = options.mode == Mode::kAbandon && frame != nullptr && band_open &&
                       open_epoch == epoch && pair_index > 5 &&
                       chance(third_claimed ? 0.01 : 0.002) && pair_band > abandon_limit;
    if (abandon_now && third_claimed) {
      int band = pair_band;
      top->rob_abandon = 1;
      top->rob_abandon_band = uint32_t(band);
      top->rob_abandon_keep = 1;
      ++stats.abandons;
      ++stats.kept_abandons;
      abandon_limit = band + 1;
      if (std::getenv("WALK_TRACE")) {
        std::printf("%llu abandon %d, band %d keeps running\n", (unsigned long long)cycle, band,
                    band + 2);
      }
      for (size_t index = 0; index < size_t(band_buffers); ++index) {
        if (buf_band[index] == band || buf_band[index] == band + 1) {
          buf_free[index] = true;
          buf_band[index] = -1;
          free_pending[index] = false;
        }
      }
      bands_finished = std::max(bands_finished, band + 2);
    } else if (abandon_now) {
      int band = pair_band;
      top->rob_abandon = 1;
      top->rob_abandon_band = uint32_t(band);
      ++stats.abandons;
      if (std::getenv("WALK_TRACE")) {
        std::printf("%llu abandon %d open %d\n", (unsigned long long)cycle, band, int(band_open));
      }
      free_all();
      ++epoch;
      abandon_limit = band + 1;
      expect_claim = band + 2;
      bands_finished = std::max(bands_finished, band + 2);
      stop_seen = true;
      restart_pending = true;
      req_band_index = -1;
    }

    // Abandonments before the frame's first claim
    // Line starts go on while the walker waits for the work of the frame's
    // parity, and the reorder buffer abandons bands b and b + 1 when the last
    // line of a band b without a complete buffer starts. The next such band
    // is b + 2, or a later one after skipped line starts. Pulses are placed
    // more densely where the walker leaves its flush or begins the frame.
    //
    // The pulse in the cycle after a frame start is of a line of the old
    // frame, taken by the reorder buffer in the frame start cycle, and it
    // leaves the new frame as it is. Its band is one the new frame has, and
    // no pulse of the new frame follows it before the frame begins, so that
    // a walker that took it would begin at the wrong band.
    constexpr uint64_t kAbandonSpacing = 24;
    if (options.late_abandon && frame != nullptr && previous_frame != nullptr &&
        cycle == started_cycle + 1 && abandon_chance(0.25)) {
      int high = std::min(previous_frame->bands(), frame->bands() - 2) - 1;
      top->rob_abandon = 1;
      top->rob_abandon_band = uint32_t(abandon_range(0, std::max(high, 0)));
      old_pulse = true;
      ++stats.old_abandons;
    } else if (options.late_abandon && frame != nullptr && frame->run && !frame_claimed &&
               (!old_pulse || frame_begun) && !top->seq_frame_start &&
               cycle > started_cycle + 1 && cycle >= last_abandon_cycle + kAbandonSpacing) {
      int low = abandon_limit + 1;
      int high = frame->bands() - 3;
      bool beginning = top->frame_run;
      uint64_t ready = std::max(write_model.clear_cycle, started_cycle);
      bool near = write_model.wait_clear && cycle <= ready + 24;
      double probability = beginning ? 0.3 : near ? 0.1 : 0.003;
      if (low <= high && abandon_chance(probability)) {
        int band = abandon_chance(0.6) ? low : int(abandon_range(low, high));
        bool waiting = write_model.waiting && write_model.wait_found && !write_model.begun;
        top->rob_abandon = 1;
        top->rob_abandon_band = uint32_t(band);
        ++stats.abandons;
        if (beginning) {
          ++stats.begin_abandons;
        } else if (frame_begun) {
          ++stats.run_abandons;
          abandoned_after_begin = true;
        } else if (waiting) {
          ++stats.wait_abandons;
        } else {
          ++stats.flush_abandons;
        }
        if (std::getenv("WALK_TRACE")) {
          std::printf("%llu abandon %d before the first claim, begun %d beginning %d waiting %d\n",
                      (unsigned long long)cycle, band, int(frame_begun), int(beginning),
                      int(waiting));
        }
        last_abandon_cycle = cycle;
        free_all();
        ++epoch;
        abandon_limit = band + 1;
        expect_claim = band + 2;
        bands_finished = std::max(bands_finished, band + 2);
        stop_seen = true;
        restart_pending = true;
        req_band_index = -1;
      }
    }

    // Early vsync in the middle of a frame
    if (options.mode == Mode::kVsync && frame != nullptr && !frame_pending && band_open &&
        chance(0.002)) {
      frame_pending = true;
      frame_start_due = cycle;
      early_vsync_due = true;
      frame_pending = false;
      start_frame(true);
    }

    top->rob_buf_free = any_free() ? 1 : 0;

    // Homography publication
    if (frame != nullptr && next_slice < frame->slices() && chance(slice_rate)) {
      bool used_valid = top->slice_used_valid;
      int used = int(top->slice_used);
      bool allowed = used_valid ? next_slice <= used + 1 : next_slice == 0;
      if (allowed) {
        int target = next_slice % 2;
        if (used_valid) {
          for (int index = 0; index < 2; ++index) {
            if (hbuf_valid[index] && hbuf_slice[index] == used) target = 1 - index;
          }
        }
        hbuf_valid[target] = true;
        hbuf_slice[target] = next_slice;
        hbuf_matrix[target] = frame->hmat[size_t(next_slice)];
        ++next_slice;
      }
    }
    top->hbuf_valid = (hbuf_valid[0] ? 1 : 0) | (hbuf_valid[1] ? 2 : 0);
    top->hbuf_slice = uint32_t(hbuf_slice[0]) | (uint32_t(hbuf_slice[1]) << 10);
    for (int index = 0; index < 2; ++index) {
      for (int entry = 0; entry < 9; ++entry) {
        put_bits(top->hbuf_matrix, index * 288 + entry * 32, 32,
                 uint32_t(hbuf_matrix[index][size_t(entry)]));
      }
    }

    // Corner transform results, in order
    top->vx_res_valid = 0;
    if (!vx_queue.empty() && vx_queue.front().due <= cycle) {
      VxResult result = vx_queue.front();
      vx_queue.pop_front();
      top->vx_res_valid = 1;
      top->vx_res_point_valid = result.valid ? 1 : 0;
      top->vx_res_u = uint32_t(result.u) & 0xfffffff;
      top->vx_res_v = uint32_t(result.v) & 0xfffffff;
    }
    top->vx_req_ready = chance(vx_ready_rate) ? 1 : 0;

    // Mesh beats, any burst in any order, each burst's beats in order
    top->mesh_beat_valid = 0;
    if (!bursts.empty() && chance(mesh_beat_rate)) {
      size_t pick = size_t(range(0, int64_t(bursts.size()) - 1));
      Burst& burst = bursts[pick];
      uint64_t address = burst.address + 64 * uint64_t(burst.sent);
      top->mesh_beat_valid = 1;
      top->mesh_beat_slot = uint32_t(burst.slot);
      top->mesh_beat_index = uint32_t(burst.first_beat + burst.sent);
      bool error = error_beats.count(address) != 0;
      top->mesh_beat_error = error ? 1 : 0;
      auto found = mesh_beats.find(address);
      for (int word = 0; word < 16; ++word) top->mesh_beat_data[size_t(word)] = uint32_t(rng());
      if (found != mesh_beats.end()) {
        const Frame* owner = found->second.first;
        int row = found->second.second / 1024;
        int beat = found->second.second % 1024;
        for (int slot = 0; slot < 4; ++slot) {
          int column = 4 * beat + slot;
          if (column >= owner->columns) continue;
          const auto& record = owner->vertex[size_t(row) * owner->columns + column];
          for (int comp = 0; comp < 6; ++comp) {
            put_bits(top->mesh_beat_data, slot * 128 + comp * 16, 16, uint16_t(record[comp]));
          }
        }
      }
      ++stats.mesh_beats;
      if (error) ++stats.mesh_errors;
      if (++burst.sent == burst.beats) bursts.erase(bursts.begin() + long(pick));
    }
    top->mesh_req_ready = chance(mesh_ready_rate) ? 1 : 0;
    top->pair_ready = chance(tag_ready_rate) && write_model.has_room() ? 1 : 0;
  }

  // ---------------------------------------------------------------------------
  // Observation before the clock edge
  // ---------------------------------------------------------------------------
  void observe() {
    if (top->frame_run) frame_begun = true;
    if (frame_begun && first_slice < 0 && top->slice_used_valid) {
      first_slice = int(top->slice_used);
    }
    if (top->rob_band_start) on_claim(int(top->rob_band));
    if (top->vx_req_valid && top->vx_req_ready) on_request();
    // A request raised before a frame start belongs to the frame before it
    if (top->mesh_req_valid && request_frame == nullptr) {
      request_frame = started_cycle == cycle ? previous_frame : frame;
    }
    if (top->mesh_req_valid && top->mesh_req_ready) {
      on_mesh_request();
      request_frame = nullptr;
    }
    if (top->pair_valid && top->pair_ready) {
      write_model.handover(group_frame_start(), group_last(), int(top->pair_epoch));
      on_pair();
    }
    if (top->walk_idle) ++stats.idle_pulses;
    idle_check.observe(frame != nullptr ? frame->bands() : 0);
    write_model.observe();
  }

  void on_claim(int band) {
    if (std::getenv("WALK_TRACE")) std::printf("%llu claim %d\n", (unsigned long long)cycle, band);
    if (frame == nullptr) {
      fail("claim without a frame");
      return;
    }
    if (expect_claim >= 0 && band != expect_claim) {
      fail("claimed band " + std::to_string(band) + ", expected " + std::to_string(expect_claim));
    }
    if (band >= frame->bands()) fail("claim past the last band");
    if (band <= abandon_limit) {
      fail("claimed band " + std::to_string(band) + ", bands up to " +
           std::to_string(abandon_limit) + " abandoned in the frame");
    }

    // The matrix in use is that of the band's slice, and a frame that begins
    // at a later band takes up that band's slice first
    int slice = frame->slice_of(band);
    if (!top->slice_used_valid || int(top->slice_used) != slice) {
      fail("claimed band " + std::to_string(band) + " of slice " + std::to_string(slice) +
           " with slice " + std::to_string(int(top->slice_used)) + " in use, valid " +
           std::to_string(int(top->slice_used_valid)));
    }
    if (!frame_claimed) {
      frame_claimed = true;
      if (band > 0) ++stats.skipped_begins;
      if (slice > 0 && !abandoned_after_begin) ++stats.later_slice_begins;
      if (!abandoned_after_begin && first_slice != slice) {
        fail("frame begins at band " + std::to_string(band) + " of slice " +
             std::to_string(slice) + " and first takes slice " + std::to_string(first_slice));
      }
    }
    size_t buffer = 0;
    while (buffer < size_t(band_buffers) && !buf_free[buffer]) ++buffer;
    if (buffer == size_t(band_buffers)) {
      fail("claim with every buffer busy, band " + std::to_string(band));
    } else {
      buf_free[buffer] = false;
      buf_band[buffer] = band;
    }
    claimed.push_back({band, frame, epoch, write_model.parity});
    if (restart_pending) {
      restart_pending = false;
      stop_seen = false;
      req_band_index = -1;
      req_item = 0;
    }
    expect_claim = band + 1;
  }

  void on_request() {
    ++stats.requests;
    int hsel = top->vx_req_hsel;
    int channel = top->vx_req_channel;
    bool dir_valid = top->vx_req_dir_valid;
    int32_t dir_x = int32_t(sign_extend(top->vx_req_dir_x, 20));
    int32_t dir_y = int32_t(sign_extend(top->vx_req_dir_y, 20));
    int32_t u = 0, v = 0;
    bool valid = bat_corner_project(hbuf_matrix[size_t(hsel)].data(), dir_x, dir_y,
                                    dir_valid ? 1 : 0, &u, &v) != 0;
    vx_queue.push_back({cycle + uint64_t(vx_latency), valid, u, v});

    // Requests follow the claimed bands, a stop may cut a band short
    if (frame == nullptr) return;
    int items_per_band = (frame->blocks() + 1) * 6;
    auto matches = [&](int band, int item) {
      if (band < 0 || band >= frame->bands()) return false;
      if (item >= items_per_band) return false;
      int column = item / 6, row = (item / 3) % 2;
      if (channel != item % 3) return false;
      Corner corner = model_corner(*frame, band, column, row, channel);
      return corner.dir_valid == dir_valid && corner.dir_x == dir_x && corner.dir_y == dir_y;
    };
    bool ok = false;
    if (req_band_index >= 0 && req_item < items_per_band && matches(req_band_index, req_item)) {
      ok = true;
    } else {
      for (const Claim& claim : claimed) {
        bool stale = !stop_seen && claim.epoch != epoch;
        if (claim.frame == frame && !stale && claim.band != req_band_index &&
            matches(claim.band, 0)) {
          req_band_index = claim.band;
          req_item = 0;
          ok = true;
          break;
        }
      }
      if (!ok && stop_seen) return;  // queued request of a stopped band
    }
    if (!ok) {
      for (const Claim& claim : claimed) {
        int band = claim.band;
        Corner corner = model_corner(*frame, band, 0, 0, channel);
        std::printf("claimed band %d item 0 model dir %d,%d valid %d cell %d\n", band,
                    corner.dir_x, corner.dir_y, int(corner.dir_valid), frame->cell_log2);
      }
      for (int band = 0; band < frame->bands(); ++band) {
        for (int item = 0; item < items_per_band; ++item) {
          if (matches(band, item)) std::printf("request matches band %d item %d\n", band, item);
        }
      }
      if (req_band_index >= 0) {
        int column = req_item / 6, row = (req_item / 3) % 2;
        Corner corner = model_corner(*frame, req_band_index, column, row, channel);
        std::printf("cursor model dir %d,%d valid %d items %d\n", corner.dir_x, corner.dir_y,
                    int(corner.dir_valid), items_per_band);
      }
      fail("corner request channel " + std::to_string(channel) + " dir " +
           std::to_string(dir_x) + "," + std::to_string(dir_y) + " valid " +
           std::to_string(dir_valid) + " does not match band " + std::to_string(req_band_index) +
           " item " + std::to_string(req_item));
      return;
    }
    stop_seen = false;
    int slice = frame->slice_of(req_band_index);
    if (!hbuf_valid[size_t(hsel)] || hbuf_slice[size_t(hsel)] != slice) {
      fail("corner request uses homography buffer " + std::to_string(hsel) + " without slice " +
           std::to_string(slice));
    }
    ++req_item;
  }

  void on_mesh_request() {
    uint64_t address = top->mesh_req_addr;
    int beats = int(top->mesh_req_len) + 1;
    int slot = int(top->mesh_req_slot);
    int first = int(top->mesh_req_first_beat);
    if (beats > 16) fail("mesh burst of " + std::to_string(beats) + " beats");
    if ((address & 63) != 0) fail("unaligned mesh address");
    if ((address >> 12) != ((address + 64 * uint64_t(beats) - 1) >> 12)) {
      fail("mesh burst crosses 4 KB");
    }
    for (int beat = 0; beat < beats; ++beat) {
      uint64_t beat_address = address + 64 * uint64_t(beat);
      auto found = mesh_beats.find(beat_address);
      if (found == mesh_beats.end() || found->second.first != request_frame) {
        std::printf("mesh read %llx beats %d slot %d first %d, frame base %llx stride %u rows %d "
                    "beats %d owner %d\n",
                    (unsigned long long)address, beats, slot, first,
                    (unsigned long long)frame->mesh_base, frame->mesh_stride, frame->rows,
                    frame->beats_per_row, found == mesh_beats.end() ? -1 : found->second.first->id);
        fail("mesh read outside the current frame's mesh");
        break;
      }
      int row = found->second.second / 1024;
      int index = found->second.second % 1024;
      if (row % 4 != slot || index != first + beat) fail("mesh slot or beat number wrong");
      if (!fetched.insert(beat_address).second) fail("mesh beat fetched twice in a frame");
    }
    bursts.push_back({address, beats, 0, slot, first});
  }

  // Lane fields that every lane of a group shares, and zero in unbuilt lanes
  void check_lanes() {
    int lanes = pair_lanes();
    for (int lane = 0; lane < kMaxLanes; ++lane) {
      bool built = lane < lanes;
      auto bit = [&](uint32_t field) { return int((field >> lane) & 1); };
      auto want = [&](uint32_t field) { return built ? int(field & 1) : 0; };
      if (bit(top->pair_empty) != want(top->pair_empty) ||
          bit(top->pair_last_of_band) != want(top->pair_last_of_band) ||
          bit(top->pair_frame_start) != want(top->pair_frame_start) ||
          lane_band(lane) != (built ? lane_band(0) : 0) ||
          lane_line(lane) != (built ? lane_line(0) : 0) ||
          lane_pix_valid(lane) != (built ? lane_pix_valid(0) : 0)) {
        fail("lane " + std::to_string(lane) + " flags, band or line differ from lane 0");
      }
      if (!built) {
        if (lane_xpair(lane) != 0 || get_bits(top->pair_pix, lane * kLaneBits, 64) != 0) {
          fail("unbuilt lane " + std::to_string(lane) + " not zero");
        }
      }
    }
  }

  uint64_t previous_group_cycle = 0;

  void on_pair() {
    last_progress = cycle;
    check_lanes();
    bool empty = group_empty();
    bool last = group_last();
    int band = lane_band(0);
    if (std::getenv("WALK_TRACE") && (empty || pair_index == 0 || !band_open)) {
      std::printf("%llu group band %d empty %d open %d index %d\n", (unsigned long long)cycle,
                  band, int(empty), int(band_open), pair_index);
    }
    if (empty) {
      ++stats.markers;
      if (!last) fail("empty group without last_of_band");
      if (lane_pix_valid(0) != 0) fail("empty group with pixels");
      if (!(band_open && open_epoch < epoch && band == pair_band)) {
        fail("unexpected empty group for band " + std::to_string(band));
      }
      band_open = false;
      return;
    }
    bool opening = false;
    if (band_open && band != pair_band && open_epoch < epoch) {
      fail("missing empty group for stopped band " + std::to_string(pair_band));
      band_open = false;
    }
    if (!band_open) {
      // Bands claimed but never started were dropped by a stop. The first
      // group of a frame opens the latest claim of its band and parity, which
      // may come before a frame start that stopped it, because its groups
      // still leave the pair queue after the stop.
      if (group_frame_start()) {
        size_t match = claimed.size();
        for (size_t index = claimed.size(); index-- > 0;) {
          if (claimed[index].band == band && claimed[index].parity == int(top->pair_epoch)) {
            match = index;
            break;
          }
        }
        if (match == claimed.size()) {
          claimed.clear();
        } else {
          claimed.erase(claimed.begin(), claimed.begin() + long(match));
        }
      } else {
        while (!claimed.empty() && claimed.front().band != band) claimed.pop_front();
      }
      if (claimed.empty()) {
        fail("group for unclaimed band " + std::to_string(band));
        return;
      }
      pair_band = band;
      pair_index = 0;
      band_open = true;
      open_frame = claimed.front().frame;
      open_epoch = claimed.front().epoch;
      corners = band_corners(*open_frame, band);
      band_first_cycle = cycle;
      opening = true;
      if (last_band_end != 0 && open_epoch == epoch && band > 0) {
        uint64_t gap = cycle - last_band_end - 1;
        stats.band_gap_max = std::max(stats.band_gap_max, gap);
        ++stats.band_gaps;
      }
    }
    if (band != pair_band) {
      fail("group of band " + std::to_string(band) + " inside band " + std::to_string(pair_band));
      return;
    }
    ++stats.pairs;
    if (pair_index > 0 && cycle != previous_group_cycle + 1) {
      stats.stall_cycles += cycle - previous_group_cycle - 1;
      if (options.mode == Mode::kThroughput) {
        std::printf("walk: %llu cycles without a group before group %d of band %d\n",
                    (unsigned long long)(cycle - previous_group_cycle - 1), pair_index, band);
      }
    }
    previous_group_cycle = cycle;

    // Group k of a block sits in group column k / 4 and line k % 4
    int block = pair_index / groups_per_block();
    int within = pair_index % groups_per_block();
    int group_column = within / 4;
    int line = within % 4;
    const Frame& owner = *open_frame;
    int groups_per_band = owner.blocks() * groups_per_block();
    bool expect_last = pair_index == groups_per_band - 1;
    if (last != expect_last) fail("last_of_band wrong at group " + std::to_string(pair_index));
    bool expect_frame_start = opening && framed.count(open_frame) == 0;
    if (opening) framed.insert(open_frame);
    if (group_frame_start() != expect_frame_start) fail("frame_start flag wrong");

    for (int lane = 0; lane < pair_lanes(); ++lane) {
      // Pixel columns a of each slot in the block, and the lane's xpair and pix_valid
      std::array<int, 2> columns{{-1, -1}};
      int xpair = 0;
      int pix_valid = 3;
      if (pix_per_clk == 1) {
        columns[0] = group_column;
        xpair = 8 * block + group_column / 2;
        pix_valid = 1 << (group_column % 2);
      } else {
        int first = pix_per_clk * group_column + 2 * lane;
        columns = {{first, first + 1}};
        xpair = 8 * block + first / 2;
      }
      if (lane_line(lane) != line || lane_xpair(lane) != xpair) {
        fail("group order, lane " + std::to_string(lane) + ": line " +
             std::to_string(lane_line(lane)) + " xpair " + std::to_string(lane_xpair(lane)) +
             ", expected " + std::to_string(line) + " " + std::to_string(xpair));
      }
      if (lane_pix_valid(lane) != pix_valid) {
        fail("pix_valid " + std::to_string(lane_pix_valid(lane)) + ", expected " +
             std::to_string(pix_valid));
      }
      for (int slot = 0; slot < 2; ++slot) {
        int base = lane * kLaneBits + slot * kPixBits;
        int a = columns[size_t(slot)];
        if (a < 0) {
          // A one-pixel lane has no slot 1
          for (int channel = 0; channel < kChannels; ++channel) {
            if (get_bits(top->pair_pix, base + channel * kChanBits, kChanBits) != 0) {
              fail("slot 1 of a one-pixel lane not zero");
              break;
            }
          }
          continue;
        }
        ++stats.pixels;
        for (int channel = 0; channel < kChannels; ++channel) {
          const Corner& c00 = corners.at(block, 0, channel);
          const Corner& c10 = corners.at(block + 1, 0, channel);
          const Corner& c01 = corners.at(block, 1, channel);
          const Corner& c11 = corners.at(block + 1, 1, channel);
          bool invalid = !(c00.valid && c10.valid && c01.valid && c11.valid);
          int32_t u = coord24(
              bat_pixel_coord(c00.u, c10.u, c01.u, c11.u, uint32_t(a), uint32_t(line)));
          int32_t v = coord24(
              bat_pixel_coord(c00.v, c10.v, c01.v, c11.v, uint32_t(a), uint32_t(line)));
          uint32_t fade = bat_edge_fade(u, v, uint32_t(owner.buf_width),
                                        uint32_t(owner.buf_height), owner.gain);
          int lsb = base + channel * kChanBits;
          int32_t got_v = int32_t(sign_extend(get_bits(top->pair_pix, lsb, 24), 24));
          int32_t got_u = int32_t(sign_extend(get_bits(top->pair_pix, lsb + 24, 24), 24));
          uint32_t got_fade = uint32_t(get_bits(top->pair_pix, lsb + 48, 9));
          bool got_invalid = get_bits(top->pair_pix, lsb + 57, 1) != 0;
          if (invalid) ++stats.invalid_channels;
          if (got_u != u || got_v != v || got_fade != fade || got_invalid != invalid) {
            char text[256];
            std::snprintf(text, sizeof text,
                          "band %d group %d lane %d slot %d channel %d: got u %d v %d fade %u "
                          "inv %d, expected u %d v %d fade %u inv %d",
                          band, pair_index, lane, slot, channel, got_u, got_v, got_fade,
                          got_invalid, u, v, fade, invalid);
            fail(text);
          }
        }
      }
    }

    ++pair_index;
    if (expect_last) {
      band_open = false;
      ++stats.bands_done;
      uint64_t span = cycle - band_first_cycle + 1;
      if (options.mode == Mode::kThroughput) {
        ++stats.throughput_bands;
        stats.timed_groups += uint64_t(groups_per_band);
        stats.timed_cycles += span;
        if (span != uint64_t(groups_per_band)) {
          fail("band " + std::to_string(band) + " took " + std::to_string(span) +
               " cycles for " + std::to_string(groups_per_band) + " groups");
        }
      }
      if (!claimed.empty() && claimed.front().band == band) claimed.pop_front();
      last_band_end = cycle;
      for (size_t buffer = 0; buffer < size_t(band_buffers); ++buffer) {
        if (open_epoch == epoch && buf_band[buffer] == band && !free_pending[buffer]) {
          free_pending[buffer] = true;
          free_due[buffer] = cycle + display_delay;
          bands_finished = std::max(bands_finished, band + 1);
        }
      }
    }
  }

  bool frame_finished() const {
    if (frame == nullptr) return true;
    if (!frame->run) return true;
    return bands_finished >= frame->bands() && !band_open;
  }
};

// =============================================================================
// Clocking
// =============================================================================
void step(Bench& bench) {
  bench.drive();
  top->clk = 0;
  top->eval();
  bench.observe();
  top->clk = 1;
  top->eval();
  ++cycle;
}

void reset(Bench& bench, int cycles) {
  top->rst_n = 0;
  for (int index = 0; index < cycles; ++index) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    ++cycle;
  }
  top->rst_n = 1;
  bench.clear_models();
  bench.frame = nullptr;
}

const char* plus_arg(const char* name) {
  const char* match = Verilated::commandArgsPlusMatch(name);
  return (match != nullptr && match[0] != '\0') ? match : nullptr;
}

}  // namespace

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  if (const char* arg = plus_arg("seed=")) {
    seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = plus_arg("mode=")) {
    std::string mode = arg + 6;
    if (mode == "throughput") options.mode = Mode::kThroughput;
    else if (mode == "abandon") options.mode = Mode::kAbandon;
    else if (mode == "vsync") options.mode = Mode::kVsync;
    else if (mode != "random") {
      std::printf("FAIL unknown mode %s\n", mode.c_str());
      return 1;
    }
  }
  if (const char* arg = plus_arg("frames=")) {
    options.frames = std::atoi(arg + 8);
  }
  if (const char* arg = plus_arg("cell=")) {
    options.cell = std::atoi(arg + 6);
  }
  if (Verilated::commandArgsPlusMatch("resets")[0]) options.resets = true;
  if (const char* arg = plus_arg("mesh_errors=")) {
    options.error_rate = std::atof(arg + 13);
  }
  if (Verilated::commandArgsPlusMatch("late_writes")[0]) options.late_writes = true;
  if (Verilated::commandArgsPlusMatch("late_abandon")[0]) options.late_abandon = true;
  if (const char* arg = plus_arg("write_room=")) {
    options.write_room = std::atoi(arg + 12);
  }
  rng.seed(seed);
  write_rng.seed(seed ^ 0x5a5a5a5aULL);
  abandon_rng.seed(seed ^ 0x3c3c3c3cULL);
  write_model.late = options.late_writes;
  write_model.room = size_t(std::max(options.write_room, 0));
  top = std::make_unique<Vtb>();

  Bench bench;
  idle_check.enabled = true;
  if (options.mode == Mode::kThroughput) {
    bench.vx_latency = 32;
  } else {
    bench.vx_latency = int(range(4, 40));
    bench.tag_ready_rate = chance(0.5) ? 1.0 : 0.6;
    bench.vx_ready_rate = chance(0.5) ? 1.0 : 0.5;
    bench.mesh_ready_rate = 0.7;
    bench.mesh_beat_rate = 0.6;
    bench.display_delay = uint64_t(range(0, 300));
    bench.slice_rate = chance(0.5) ? 1.0 : 0.01;
  }

  if (const char* arg = plus_arg("vx_ready=")) bench.vx_ready_rate = std::atof(arg + 10);

  top->rst_n = 1;
  top->clk = 0;
  top->eval();
  reset(bench, 4);
  pix_per_clk = int(top->pix_per_clk);
  band_buffers = pix_per_clk > 2 ? 3 : 2;
  if (pix_per_clk != 1 && pix_per_clk != 2 && pix_per_clk != 4) {
    std::printf("FAIL harness built with %d pixels per clock\n", pix_per_clk);
    return 1;
  }

  int frames_started = 0;
  bool reset_done = !options.resets;
  uint64_t reset_at = uint64_t(range(3000, 20000));
  bench.last_progress = cycle;
  while (true) {
    if (!bench.frame_pending && bench.frame_finished()) {
      if (frames_started == options.frames) break;
      bench.frame_pending = true;
      bench.frame_start_due = cycle + uint64_t(range(1, 40));
      ++frames_started;
    } else if (options.late_writes && !bench.frame_pending && bench.frame != nullptr &&
               frames_started < options.frames &&
               cycle - bench.started_cycle >= bench.frame_period) {
      bench.frame_pending = true;
      bench.frame_start_due = cycle;
      ++frames_started;
    }
    write_model.all_started = frames_started == options.frames;
    if (!reset_done && cycle >= reset_at) {
      reset_done = true;
      ++stats.resets;
      reset(bench, int(range(1, 4)));
      bench.frame_pending = true;
      bench.frame_start_due = cycle + uint64_t(range(0, 10));
      bench.band_open = false;
    }
    step(bench);
    if (bench.frame_pending || !bench.frame_finished()) {
      if (cycle - bench.last_progress > kWatchdogCycles) {
        fail("watchdog: no pair for " + std::to_string(kWatchdogCycles) + " cycles");
        std::printf("frame %d run %d bands %d width %d cell %d slices %d finished %d open %d "
                    "pair band %d claimed %zu free %d%d hbuf %d:%d %d:%d next slice %d used %d:%d\n",
                    bench.frame ? bench.frame->id : -1, bench.frame ? bench.frame->run : 0,
                    bench.frame ? bench.frame->bands() : 0, bench.frame ? bench.frame->width : 0,
                    bench.frame ? bench.frame->cell_log2 : 0, bench.frame ? bench.frame->slices() : 0,
                    bench.bands_finished, bench.band_open, bench.pair_band, bench.claimed.size(),
                    int(bench.buf_free[0]), int(bench.buf_free[1]), int(bench.hbuf_valid[0]),
                    bench.hbuf_slice[0], int(bench.hbuf_valid[1]), bench.hbuf_slice[1],
                    bench.next_slice, int(top->slice_used_valid), int(top->slice_used));
        break;
      }
    } else {
      bench.last_progress = cycle;
    }
    if (errors > 25) break;
  }
  for (int index = 0; index < 40; ++index) step(bench);
  if (bench.band_open && bench.open_epoch < bench.epoch) fail("empty pair never sent");

  // Every group handed over is written in the end
  write_model.all_started = true;
  uint64_t drain_start = cycle;
  while (!write_model.queue.empty() && cycle - drain_start < 100000) step(bench);
  if (!write_model.queue.empty()) {
    fail(std::to_string(write_model.queue.size()) + " groups never written");
  }

  top->final();
  top.reset();
  std::printf(
      "walk: %llu cycles, %llu pairs, %llu bands, %llu markers, %llu corner requests, %llu mesh "
      "beats (%llu errors), %llu invalid channels, %llu abandons, %llu early vsyncs, %llu "
      "resets, %llu idle cycles, %llu bands timed\n",
      (unsigned long long)cycle, (unsigned long long)stats.pairs,
      (unsigned long long)stats.bands_done, (unsigned long long)stats.markers,
      (unsigned long long)stats.requests, (unsigned long long)stats.mesh_beats,
      (unsigned long long)stats.mesh_errors, (unsigned long long)stats.invalid_channels,
      (unsigned long long)stats.abandons, (unsigned long long)stats.vsyncs,
      (unsigned long long)stats.resets, (unsigned long long)stats.idle_pulses,
      (unsigned long long)stats.throughput_bands);
  std::printf("walk: %d pixels per clock, %llu groups (pairs above) with %llu pixels checked\n",
              pix_per_clk, (unsigned long long)stats.pairs, (unsigned long long)stats.pixels);
  if (options.mode == Mode::kThroughput) {
    std::printf("walk: %llu band changes inside frames, longest gap %llu cycles\n",
                (unsigned long long)stats.band_gaps, (unsigned long long)stats.band_gap_max);
    std::printf("walk: timed bands %llu groups in %llu cycles, %.4f groups per clock\n",
                (unsigned long long)stats.timed_groups, (unsigned long long)stats.timed_cycles,
                stats.timed_cycles ? double(stats.timed_groups) / double(stats.timed_cycles) : 0.0);
  }
  if (stats.pairs == 0) fail("no pairs checked");
  std::printf("walk: WALK_IDLE checked on %llu cycles, %llu idle, %llu with a band open, %llu "
              "waiting for a claim, %llu band ends of stopped bands\n",
              (unsigned long long)idle_check.checked_cycles,
              (unsigned long long)idle_check.idle_cycles,
              (unsigned long long)idle_check.open_idle_cycles,
              (unsigned long long)idle_check.waiting_idle_cycles,
              (unsigned long long)idle_check.stale_ends);
  if (idle_check.open_idle_cycles == 0 || idle_check.waiting_idle_cycles == 0) {
    fail("WALK_IDLE never counted with a band open or with a claim waiting");
  }
  std::printf("walk: %llu groups handed over, %llu written, at most %zu unwritten, %llu held "
              "across frame starts\n",
              (unsigned long long)write_model.handed, (unsigned long long)write_model.written,
              write_model.depth_max, (unsigned long long)write_model.holds);
  std::printf("walk: %llu frame starts found groups of their parity unwritten, %llu of them "
              "superseded before they began, longest wait %llu cycles\n",
              (unsigned long long)write_model.waited_frames,
              (unsigned long long)write_model.superseded, (unsigned long long)write_model.wait_max);
  std::printf("walk: %llu frames began after a wait, at most %llu cycles after the last write "
              "(%llu after a wait of %llu cycles or more), first group at most %llu cycles after "
              "it\n",
              (unsigned long long)write_model.begun_after_wait,
              (unsigned long long)write_model.begin_latency_max,
              (unsigned long long)write_model.quiet_waits, (unsigned long long)kQuietWait,
              (unsigned long long)write_model.first_latency_max);
  if (write_model.handed == 0) fail("no group handed over to the write model");
  if (options.late_writes) {
    if (write_model.holds == 0) fail("no group held across frame starts");
    if (write_model.begun_after_wait == 0) fail("no frame began after waiting for writes");
    if (write_model.superseded == 0) fail("no waiting frame superseded by the next frame start");
    if (write_model.room == 0 && write_model.quiet_waits == 0) {
      fail("no frame began after a wait of " + std::to_string(kQuietWait) + " cycles or more");
    }
  }
  if (options.late_abandon) {
    std::printf("walk: abandonments before a frame's first claim: %llu while the frame waited "
                "for writes, %llu in other flushes, %llu as it began, %llu after it began; "
                "%llu of the old frame after a frame start; %llu frames began at a later band, "
                "%llu in a later slice\n",
                (unsigned long long)stats.wait_abandons, (unsigned long long)stats.flush_abandons,
                (unsigned long long)stats.begin_abandons, (unsigned long long)stats.run_abandons,
                (unsigned long long)stats.old_abandons, (unsigned long long)stats.skipped_begins,
                (unsigned long long)stats.later_slice_begins);
    if (stats.wait_abandons == 0 || stats.begin_abandons == 0 || stats.old_abandons == 0) {
      fail("no abandonment while a frame waited for writes, as a frame began or of the old "
           "frame after a frame start");
    }
    if (stats.later_slice_begins == 0) fail("no frame began in a later slice");
  }
  if (options.mode == Mode::kThroughput && stats.throughput_bands == 0) fail("no band timed");
  if (options.mode == Mode::kThroughput && stats.band_gap_max != 0) {
    fail("gap between bands with free buffers");
  }
  if (options.mode == Mode::kAbandon && stats.abandons == 0) fail("no abandon issued");
  if (options.mode == Mode::kAbandon && band_buffers > 2) {
    std::printf("walk: %llu abandons with band b+2 claimed and running on\n",
                (unsigned long long)stats.kept_abandons);
    if (stats.kept_abandons == 0) fail("no abandon with band b+2 claimed");
  }
  if (options.mode == Mode::kVsync && stats.vsyncs == 0) fail("no early vsync issued");
  if (options.error_rate > 0 && stats.mesh_errors == 0) fail("no mesh error beat returned");
  if (errors == 0) {
    std::printf("PASS walk seed %llu\n", (unsigned long long)seed);
    return 0;
  }
  std::printf("FAIL walk seed %llu: %d errors\n", (unsigned long long)seed, errors);
  return 1;
}
