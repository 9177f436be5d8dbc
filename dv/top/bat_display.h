// =============================================================================
// bat_display.h: display controller and video sink model
// =============================================================================

#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace bat {

// ===========================================================================
// Panel timing
// ===========================================================================
struct PanelTiming {
  uint32_t line_cycles = 1700;       // cycles between line-start pulses
  uint32_t frame_lines = 2940;       // lines between vsync pulses
  uint32_t first_active_line = 12;   // line count from vsync
  uint32_t active_height = 2880;
  uint32_t active_width = 2880;
  uint32_t pix_per_clk = 2;
  uint32_t rate_num = 96;            // beats per cycle, as rate_num / rate_den
  uint32_t rate_den = 100;
  uint32_t stall_percent = 0;        // chance of a stall burst starting
  uint32_t stall_max = 8;            // longest stall burst in cycles
};

// ===========================================================================
// One received frame of one eye
// ===========================================================================
struct Frame {
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t lines_received = 0;
  std::vector<uint32_t> pixels;   // 30-bit RGB, row-major
  uint32_t at(uint32_t x, uint32_t y) const { return pixels[size_t(y) * width + x]; }
};

// Cycle in which the first beat of a line was taken
struct LineBeat {
  uint64_t frame = 0;     // frames completed on the stream before this line
  uint32_t line = 0;
  uint64_t cycle = 0;
  uint64_t offered = 0;   // cycle in which the beat was first offered
  bool tuser = false;
};

// ===========================================================================
// Stream pins of one eye
// ===========================================================================
struct VideoPins {
  bool tvalid = false;
  bool tready = false;
  bool tuser = false;
  bool tlast = false;
  uint32_t pixel[4] = {};   // pixel 0 is tdata[29:0]
};

// ===========================================================================
// Display model
// ===========================================================================
class Display {
 public:
  static constexpr int EYES = 2;

  explicit Display(uint64_t seed) : rng_(seed) {}

  void configure(const PanelTiming& timing);
  const PanelTiming& timing() const { return timing_; }

  // Pulse generation
  void drive(bool& vsync, bool& line_start, VideoPins (&video)[EYES]);
  void sample(const VideoPins (&video)[EYES]);

  // Restart the line and frame counters now, as an early vsync does
  void force_vsync() { force_vsync_ = true; }
  // The next start of frame may cut the current frame short without error
  void expect_restart() {
    for (bool& flag : restart_allowed_) flag = true;
  }
  // Flag a beat of the old frame once the new frame's first active line has started
  void set_strict_restart(bool strict) { strict_restart_ = strict; }
  void set_running(bool running) { running_ = running; }
  // Hold tready low on both streams, keeping the frame in progress
  void set_hold(bool hold) { hold_ = hold; }
  // Drive the vsync pulse without a line-start pulse in the same cycle
  void set_vsync_alone(bool alone) { vsync_alone_ = alone; }
  void reset_stream_state();
  void clear_history();

  // Results
  uint64_t vsync_count() const { return vsync_count_; }
  uint32_t display_line() const { return line_; }
  uint32_t line_cycle() const { return line_cycle_; }
  uint64_t frames_done(int eye) const { return frames_done_[eye]; }
  const Frame& last_frame(int eye) const { return last_frame_[eye]; }
  const Frame& frame_in_progress(int eye) const { return current_[eye]; }
  // The frame cut short by the last restart, as received up to the new tuser
  const Frame& restarted_frame(int eye) const { return restarted_[eye]; }
  uint64_t restarts(int eye) const { return restarts_[eye]; }
  const std::vector<Frame>& frames(int eye) const { return frames_[eye]; }
  void set_keep_frames(bool keep) { keep_frames_ = keep; }
  void set_start_line(uint32_t line) { line_ = line; }
  uint64_t beats(int eye) const { return beats_[eye]; }
  uint32_t beat_in_line(int eye) const { return beat_in_line_[eye]; }
  const std::vector<std::string>& violations() const { return violations_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t last_beat_cycle(int eye) const { return last_beat_cycle_[eye]; }
  const std::vector<LineBeat>& first_beats(int eye) const { return first_beats_[eye]; }

 private:
  void violation(int eye, const std::string& text);
  void clear_frame(int eye);

  PanelTiming timing_;
  std::mt19937_64 rng_;
  bool running_ = false;
  bool hold_ = false;
  bool vsync_alone_ = false;
  bool force_vsync_ = false;
  bool strict_restart_ = false;
  uint64_t cycle_ = 0;
  uint32_t line_ = 0;         // display line within the frame
  uint32_t line_cycle_ = 0;   // cycle within the line
  uint64_t vsync_count_ = 0;
  uint64_t vsync_cycle_ = 0;
  uint32_t cut_line_ = 0;     // display line the latest vsync cut, frame_lines when none
  uint32_t line_starts_in_frame_ = 0;

  // Pull rate
  uint32_t rate_acc_ = 0;
  uint32_t tokens_[EYES] = {};
  uint32_t stall_left_[EYES] = {};

  // Stream framing per eye
  bool in_frame_[EYES] = {};
  bool restart_allowed_[EYES] = {};
  bool pulsed_[EYES] = {};   // a vsync came during the frame, so its lines have had their pulses
  bool offering_[EYES] = {};  // a beat was offered and not taken in the last cycle
  uint64_t offer_cycle_[EYES] = {};
  uint32_t line_in_frame_[EYES] = {};
  uint32_t beat_in_line_[EYES] = {};
  uint64_t frames_done_[EYES] = {};
  uint64_t beats_[EYES] = {};
  uint64_t last_beat_cycle_[EYES] = {};
  Frame current_[EYES];
  Frame last_frame_[EYES];
  Frame restarted_[EYES];
  uint64_t restarts_[EYES] = {};
  std::vector<Frame> frames_[EYES];
  std::vector<LineBeat> first_beats_[EYES];
  bool keep_frames_ = true;
  std::vector<std::string> violations_;
};

}  // namespace bat
