// =============================================================================
// bat_band_model.h: band buffer and line sending reference model
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace bat {

// ===========================================================================
// Configuration
// ===========================================================================
// Rendering time is not specified. A band walks for four line periods of
// beats (4B clocks) from the later of its claim, its slice's homography and
// the walk of the band before it, and completes fill_cycles after its walk.
struct BandModelConfig {
  uint32_t active_height = 0;
  uint32_t first_active_line = 0;
  uint32_t line_beats = 0;
  uint32_t band_buffers = 2;
  uint32_t slice_lines = 8;
  uint32_t frame_lead = 0;
  uint32_t latch_lead = 0;
  uint32_t latch_lead0 = 0;
  uint32_t homography_cycles = 0;
  uint32_t fill_cycles = 0;
};

// ===========================================================================
// Results
// ===========================================================================
struct SentLine {
  uint32_t frame = 0;  // frame starts seen before the line, less one
  uint32_t line = 0;   // active line
  bool black = false;  // sent black and counted in UNDERFLOW_LINES
};

struct BandEyeCounts {
  uint32_t underflow_lines = 0;
  uint32_t abandoned_bands = 0;
  uint32_t lines_sent = 0;
};

// ===========================================================================
// Model
// ===========================================================================
class BandModel {
 public:
  static constexpr int EYES = 2;
  static constexpr uint64_t NEVER = ~0ull;

  explicit BandModel(const BandModelConfig& config);

  // One clock at the ports: the display pulses and, per stream, whether the
  // last beat of a line was taken
  void step(uint64_t cycle, bool vsync, bool line_start, const bool line_end[EYES]);

  // A band whose reads the memory holds completes no earlier than the release
  void hold_band(int eye, uint32_t frame, uint32_t band, uint64_t release) {
    holds_.push_back({eye, frame, band, release});
  }

  const std::vector<SentLine>& lines(int eye) const { return eye_[eye].sent; }
  const BandEyeCounts& counts(int eye) const { return eye_[eye].counts; }
  uint32_t timing_errors() const { return timing_errors_; }
  uint32_t frame_restarts() const { return frame_restarts_; }
  uint32_t frames() const { return frames_; }
  std::vector<SentLine> frame_lines(int eye, uint32_t frame) const;

 private:
  struct Band {
    int buffer = -1;
    uint64_t claimed = NEVER;
    bool abandoned = false;
    bool ended = false;
    uint64_t walk_start = NEVER;
    uint64_t walk_end = NEVER;
    uint64_t complete = NEVER;
  };
  struct Buffer {
    bool held = false;
    uint32_t frame = 0;
    uint32_t band = 0;
  };
  struct Line {
    bool valid = false;
    uint32_t frame = 0;
    uint32_t line = 0;
    bool from_buffer = false;
  };
  struct Eye {
    std::vector<std::vector<Band>> frames;
    std::vector<Buffer> buffers;
    uint32_t next_band = 0;
    bool free_all_at_line_end = false;
    uint64_t walker_free = 0;
    Line sending;
    Line pending;
    uint64_t pending_begin = NEVER;
    std::vector<SentLine> sent;
    BandEyeCounts counts;
  };

  struct PortLine {
    uint64_t seen = 0;          // cycle the engine sees the pulse
    uint64_t pulse = 0;         // cycle at the port
    uint32_t display_line = 0;
  };

  uint32_t bands_per_frame() const { return (config_.active_height + 3) / 4; }
  bool is_last_of_band(uint32_t line) const {
    return line % 4 == 3 || line + 1 == config_.active_height;
  }
  void frame_start(uint64_t cycle);
  void seen_line_start(const PortLine& port, uint64_t cycle);
  void start_line(Eye& eye, const Line& line, uint64_t cycle);
  void end_line(Eye& eye, uint64_t cycle);
  void abandon(Eye& eye, uint32_t band, uint64_t cycle);
  void claim(Eye& eye, uint64_t cycle);
  void schedule(Eye& eye, uint32_t band);
  int free_buffer(const Eye& eye) const;
  void release(Eye& eye, int index);
  void release_if_unread(Eye& eye, uint32_t frame, uint32_t band);
  void count_error(uint64_t cycle);

  struct Hold {
    int eye;
    uint32_t frame;
    uint32_t band;
    uint64_t release;
  };

  BandModelConfig config_;
  Eye eye_[EYES];
  std::vector<Hold> holds_;

  // Display lines and frame timing
  bool started_ = false;
  uint32_t frame_ = 0;
  uint32_t display_line_ = 0;
  uint64_t last_pulse_ = NEVER;
  uint64_t line_period_ = 0;
  uint64_t frame_period_ = 0;
  uint64_t vsync_cycle_ = 0;
  uint64_t frame_vsync_ = 0;
  bool last_line_started_ = false;
  std::vector<uint64_t> slice_ready_;

  // Port events not yet seen by the engine
  std::vector<PortLine> delayed_;
  uint64_t frame_start_due_ = NEVER;
  bool frame_start_early_ = false;

  uint32_t timing_errors_ = 0;
  uint32_t frame_restarts_ = 0;
  uint32_t frames_ = 0;
  uint64_t error_cycle_ = NEVER;
};

}  // namespace bat
