// =============================================================================
// bat_bench.h: bat_top testbench core
// =============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_apb_driver.h"
#include "bat_axi_mem.h"
#include "bat_band_model.h"
#include "bat_display.h"
#include "bat_frame_model.h"
#include "bat_stimulus.h"
#include "verilated.h"

#ifndef BAT_PIX_PER_CLK
#define BAT_PIX_PER_CLK 2
#endif

namespace bat {

// ===========================================================================
// Scenario of one run
// ===========================================================================
enum class PoseMode { RENDER, POSE_SET };

struct EyeScenario {
  std::string mesh = "identity";
  Pattern pattern = Pattern::TILE_EDGES;
  uint64_t seed = 1;
  uint32_t border_color = 0;
  uint32_t fade_gain = 0;
  double source_scale = 1.0;   // source texels per output pixel
  double shift_x = 0.0;        // principal point offset in texels
  double shift_y = 0.0;
  bool mesh_valid = true;      // mesh swapped in when the registers are programmed
};

struct Scenario {
  PanelTiming timing;
  uint32_t slice_lines = 8;
  uint32_t frame_lead = 2000;
  uint32_t latch_lead = 2400;
  uint32_t latch_lead0 = 4000;
  uint32_t format = BAT_FMT_RGBA8_UNORM;
  uint32_t buffer_width = 128;
  uint32_t buffer_height = 64;
  uint32_t pad_tiles = 3;
  EyeScenario eye[NUM_EYES];
  uint32_t frames = 1;
  PoseMode pose_mode = PoseMode::RENDER;
  uint32_t pose_first = 1;      // first latched pose in the pose set
  double roll_degrees = 0.0;    // roll of every latched pose against the render pose
  AxiMemConfig memory;
  bool write_buffers = true;
};

// ===========================================================================
// Slice latch cycle after its vsync
// ===========================================================================
// The lead may pass the slice's first line, so the difference is signed, and
// the latch never fires before cycle 9 of the frame.
constexpr int64_t FIRST_LATCH_CYCLE = 9;

inline uint64_t latch_delay(uint32_t first_active, uint32_t slice, uint32_t slice_lines,
                            uint32_t period, uint32_t lead) {
  int64_t due = (int64_t(first_active) + int64_t(slice) * slice_lines) * int64_t(period) -
                int64_t(lead);
  return uint64_t(std::max<int64_t>(FIRST_LATCH_CYCLE, due));
}

// ===========================================================================
// Bench
// ===========================================================================
class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Bench();

  // Clock and reset
  void step();
  void steps(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) step();
  }
  void assert_reset();   // asynchronous, between clock edges
  void release_reset();  // rst_n rises before the next edge
  void set_watchdog(uint64_t cycles) { watchdog_limit_ = cycle_ + cycles; }

  // Registers through the register header
  void write_reg(uint32_t addr, uint32_t value);
  uint32_t read_reg(uint32_t addr);
  bool try_write(uint32_t addr, uint32_t value) { return apb_.write(addr, value); }
  bool try_read(uint32_t addr, uint32_t& value) { return apb_.read(addr, value); }
  ApbDriver& apb() { return apb_; }

  // Scenario
  void build(const Scenario& scenario);
  // Without submit no buffer is pushed, and only eyes in mesh_eyes get a mesh swap
  void program(bool submit = true, uint32_t mesh_eyes = 3);
  void start_display();
  // Frame 0 of the schedule starts at first_vsync, or at the display's first vsync
  void schedule_poses(uint32_t frames, uint64_t first_vsync = 0);
  void service_poses();
  // Direct pose pushes, for cycle-exact cases
  void stage_pose(const bat_pose_t& pose, uint64_t timestamp);
  // Quaternion and translation only, for a push stamped later
  void stage_motion(const bat_pose_t& pose);
  void set_frame_poses(const std::vector<std::vector<bat_pose_t>>& poses) { frame_poses_ = poses; }
  // Changes to the configuration of a frame, applied after the poses and mesh swaps
  void set_frame_adjust(std::function<void(uint32_t, FrameConfig&)> adjust) {
    frame_adjust_ = std::move(adjust);
  }
  uint64_t first_vsync_cycle() const {
    return display_start_cycle_ +
           uint64_t(scenario_.timing.frame_lines - display_start_line_) * scenario_.timing.line_cycles;
  }
  void run_frames(uint32_t frames);
  void stop_engine();
  // Runs until the display has sent the given vsyncs, with the engine
  // stopped at the last but one
  void run_to_vsyncs(uint32_t vsyncs);
  // New mesh for one eye, requested now, in effect from the next frame start
  void swap_mesh(int eye, const std::string& mesh, uint64_t base);
  uint64_t time_base() const { return cycle_ - time_offset_; }
  void calibrate_time();

  // Checks
  FrameConfig frame_config(uint32_t frame) const;
  uint32_t compare_frames(uint32_t first, uint32_t count, bool allow_error_tiles);
  void check_counters(uint32_t active_frames);
  void check_protocol();
  void check(bool condition, const std::string& text);
  // Band models stepped with every clock, from the pins the bench drives and sees
  void add_band_model(BandModel* model) { band_models_.push_back(model); }
  void clear_band_models() { band_models_.clear(); }
  [[noreturn]] void fail(const std::string& text);
  void pass();

  // Parts
  AxiMem& mem() { return mem_; }
  Display& display() { return display_; }
  FrameModel& model() { return model_; }
  const Scenario& scenario() const { return scenario_; }
  const std::vector<bat_pose_t>& pose_set() const { return pose_set_; }
  const std::map<std::string, MeshParams>& mesh_set() const { return mesh_set_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t frame_bytes_latency() const { return frame_bytes_latency_; }
  uint32_t failures() const { return uint32_t(errors_.size()); }
  uint64_t frame_cycles() const {
    return uint64_t(scenario_.timing.line_cycles) * scenario_.timing.frame_lines;
  }
  bool irq() const { return top_->irq; }
  FrameResult model_frame(uint32_t frame) const { return model_.render(frame_config(frame)); }

 private:
  struct PosePush {
    uint64_t push_time;
    uint64_t timestamp;
    bat_pose_t pose;
  };

  void drive_inputs();
  void read_outputs();

  std::string test_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  AxiPins axi_;
  ApbPins apb_pins_;
  VideoPins video_[Display::EYES];
  VideoPins video_hold_[Display::EYES];
  bool video_waiting_[Display::EYES] = {};
  bool vsync_ = false;
  bool line_start_ = false;
  AxiMem mem_;
  Display display_;
  ApbDriver apb_;
  FrameModel model_;

  uint64_t cycle_ = 0;
  uint32_t frame_bytes_latency_ = 0;
  uint64_t watchdog_limit_ = 0;
  uint64_t time_offset_ = 0;
  uint64_t reset_rise_cycle_ = 0;
  bool in_reset_ = true;
  std::vector<std::string> errors_;
  std::vector<BandModel*> band_models_;

  Scenario scenario_;
  std::vector<bat_pose_t> pose_set_;
  std::map<std::string, MeshParams> mesh_set_;
  FrameConfig base_config_;
  std::vector<std::vector<bat_pose_t>> frame_poses_;
  std::function<void(uint32_t, FrameConfig&)> frame_adjust_;
  std::vector<PosePush> pose_pushes_;
  struct MeshSwap {
    uint32_t first_frame;
    int eye;
    EyeConfig config;
  };
  std::vector<MeshSwap> mesh_swaps_;
  size_t next_push_ = 0;
  uint64_t display_start_cycle_ = 0;
  uint32_t display_start_line_ = 0;
};

}  // namespace bat
