// =============================================================================
// bat_seq_tb.cpp: sequencer test against the display timing rules
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

// =============================================================================
// Run state
// =============================================================================
std::mt19937_64 rng;
uint64_t now = 0;
int errors = 0;
long checks = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 30) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(now), what.c_str());
  }
}

void expect_eq(const char* what, uint64_t seen, uint64_t expected) {
  ++checks;
  if (seen != expected) {
    char text[200];
    std::snprintf(text, sizeof text, "%s: seen %llu expected %llu", what,
                  static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(expected));
    fail(text);
  }
}

uint64_t below(uint64_t limit) { return std::uniform_int_distribution<uint64_t>(0, limit - 1)(rng); }

// Pipeline contract of the sequencer, in cycles after the port pulse
constexpr uint64_t FRAME_START_DELAY = 1;
constexpr uint64_t LINE_EVENT_DELAY = 3;
constexpr uint64_t LINE_PERIOD_DELAY = 2;
constexpr int64_t LATCH_MIN_CYCLES = 9;  // from the vsync at the port
constexpr uint64_t LATCH_MIN_SPACING = 4;
constexpr size_t MEASURE_DEPTH = 4;

// =============================================================================
// Frame configuration and display schedule
// =============================================================================
struct Config {
  bool enable = true;
  uint32_t first_active = 20;
  uint32_t height = 64;
  uint32_t slice = 8;
  uint32_t lead = 1000;
  uint32_t lead0 = 2000;
  uint32_t frame_lead = 0;
};

struct FrameTiming {
  Config config;
  uint32_t period = 100;
  uint32_t lines = 100;  // display lines before the next vsync
};

// =============================================================================
// Reference of the sequencer rules
// =============================================================================
struct Reference {
  // Port history
  bool have_line = false;
  uint64_t last_line_port = 0;
  uint32_t period_measured = 0;
  std::deque<std::pair<uint64_t, uint32_t>> period_updates;  // visible cycle, value
  uint32_t line_period = 0;

  bool frame_valid = false;
  bool frame_open = false;
  Config frame_config;
  uint64_t vsync_port = 0;
  uint64_t frame_start = 0;
  uint32_t display_line = 0;
  uint32_t frame_period = 0;

  // Latch schedule of the current frame
  uint32_t next_slice = 0;
  uint64_t last_latch = 0;
  bool latched_any = false;

  // Expected pulses by cycle
  std::map<uint64_t, int> frame_starts, early_vsyncs, timing_errors;
  std::map<uint64_t, std::pair<uint32_t, bool>> line_events;

  void reset() { *this = Reference(); }

  // Port pulses of cycle t (sampled at its rising edge)
  void port(uint64_t t, bool vsync, bool line_start, const Config& config) {
    if (!(vsync || line_start)) return;
    if (have_line) {
      period_measured = uint32_t(std::min<uint64_t>(t - last_line_port, 0xFFFFFFFFull));
      period_updates.push_back({t + LINE_PERIOD_DELAY, period_measured});
    }
    have_line = true;
    last_line_port = t;
    if (vsync) {
      frame_starts[t + FRAME_START_DELAY] = 1;
      if (frame_open) {
        early_vsyncs[t + FRAME_START_DELAY] = 1;
        timing_errors[t + FRAME_START_DELAY] = 1;
      }
      frame_valid = true;
      frame_config = config;
      vsync_port = t;
      frame_start = t + FRAME_START_DELAY;
      display_line = 0;
      frame_period = line_period_at(frame_start);
      frame_open = config.height != 0;
      next_slice = 0;
      latched_any = false;
    } else if (frame_valid) {
      display_line = std::min<uint32_t>(display_line + 1, 0xFFFF);
    } else {
      return;
    }
    const Config& c = frame_config;
    if (display_line >= c.first_active && display_line - c.first_active < c.height) {
      uint32_t active = display_line - c.first_active;
      line_events[t + LINE_EVENT_DELAY] = {active, active == 0};
      if (active == 0 && t - vsync_port < c.frame_lead) timing_errors[t + LINE_EVENT_DELAY] = 1;
      if (active + 1 == c.height) frame_open = false;
    }
  }

  // LINE_PERIOD as seen in cycle c, before later port pulses land
  uint32_t line_period_at(uint64_t c) {
    while (!period_updates.empty() && period_updates.front().first <= c) {
      line_period = period_updates.front().second;
      period_updates.pop_front();
    }
    return line_period;
  }

  bool slice_exists(uint32_t slice) const {
    return uint64_t(slice) * frame_config.slice < frame_config.height;
  }

  uint64_t nominal(uint32_t slice) const {
    const Config& c = frame_config;
    int64_t offset = int64_t(uint64_t(c.first_active) + uint64_t(slice) * c.slice) * frame_period;
    int64_t lead = slice == 0 ? c.lead0 : c.lead;
    int64_t target = std::max<int64_t>(LATCH_MIN_CYCLES, offset - lead);
    target = std::min<int64_t>(target, 0xFFFFFFFFll);
    return vsync_port + uint64_t(target);
  }

  // Whether slice next_slice latches in cycle c
  bool latch_due(uint64_t c, bool busy_before, bool vsync_before) const {
    if (!frame_valid || c <= frame_start || !slice_exists(next_slice)) return false;
    if (!frame_config.enable) return false;
    if (next_slice >= 1024) return false;
    if (c < nominal(next_slice)) return false;
    if (latched_any && c < last_latch + LATCH_MIN_SPACING) return false;
    return !busy_before && !vsync_before;
  }
};

// =============================================================================
// Bench
// =============================================================================
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb(context)) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Reference ref;
  Config config;
  uint32_t busy_cycles = 150;
  uint64_t latches = 0, starts = 0, measured = 0, early = 0, timing = 0, lines = 0;
  uint64_t late_latches = 0;
  bool in_reset = true;

  void set_reset(bool asserted) {
    in_reset = asserted;
    top_->rst_n = asserted ? 0 : 1;
    top_->eval();
    if (asserted) {
      ref.reset();
      busy_until_ = 0;
      busy_ = false;
      beats_.clear();
      measure_queue_.clear();
      measure_due_ = {false, 0};
      measure_drain_ = false;
      beat_held_ = false;
      latch_push_ = {false, {0, 0}};
      prev_vsync_ = false;
    }
  }

  // One cycle with the given port pulses
  void step(bool vsync, bool line_start) {
    top_->disp_vsync = vsync;
    top_->disp_line_start = line_start;
    top_->cfg_enable = config.enable;
    top_->cfg_active_height = config.height;
    top_->cfg_first_active_line = config.first_active;
    top_->cfg_frame_lead = config.frame_lead;
    top_->cfg_slice_lines = config.slice;
    top_->cfg_latch_lead = config.lead;
    top_->cfg_latch_lead0 = config.lead0;
    top_->homography_seq_busy = busy_;
    bool beat = false;
    uint32_t beat_line = 0;
    if (!beats_.empty() && beats_.front().first == now) {
      beat = true;
      beat_line = beats_.front().second;
      beats_.pop_front();
    }
    top_->rob_seq_first_beat = beat;
    top_->rob_seq_first_beat_line = beat_line;
    top_->clk = 0;
    top_->eval();

    if (!in_reset) check_cycle(beat, beat_line);

    // Port pulses land at this edge
    if (!in_reset) ref.port(now, vsync, line_start, config);
    prev_vsync_ = vsync && !in_reset;
    top_->clk = 1;
    top_->eval();
    if (Verilated::gotError()) fail("assertion or simulation error");
    ++now;
  }

  void run_frames(const std::vector<FrameTiming>& frames) {
    for (const FrameTiming& frame : frames) {
      config = frame.config;
      for (uint32_t line = 0; line < frame.lines; ++line) {
        for (uint32_t cycle = 0; cycle < frame.period; ++cycle) {
          step(line == 0 && cycle == 0, line != 0 && cycle == 0);
        }
      }
    }
  }

  // A few lines before the first vsync so the line period is known
  void preroll(uint32_t period) {
    for (int line = 0; line < 3; ++line) {
      for (uint32_t cycle = 0; cycle < period; ++cycle) step(false, cycle == 0);
    }
  }

  void start(uint32_t period) {
    set_reset(true);
    for (int cycle = 0; cycle < 3; ++cycle) step(false, false);
    set_reset(false);
    step(false, false);
    preroll(period);
  }

 private:
  void check_cycle(bool beat, uint32_t beat_line) {
    uint64_t c = now;
    expect_eq("line period", top_->seq_regs_line_period, ref.line_period_at(c));
    expect_eq("frame start", top_->seq_frame_start, ref.frame_starts.erase(c));
    bool early_expected = ref.early_vsyncs.erase(c);
    expect_eq("early vsync", top_->seq_early_vsync, early_expected);
    early += top_->seq_early_vsync;
    bool timing_expected = ref.timing_errors.erase(c);
    expect_eq("timing error", top_->seq_regs_timing_error, timing_expected);
    timing += top_->seq_regs_timing_error;

    auto line = ref.line_events.find(c);
    bool line_expected = line != ref.line_events.end();
    expect_eq("line start", top_->seq_line_start, line_expected);
    if (line_expected) {
      expect_eq("line number", top_->seq_line, line->second.first);
      expect_eq("line first", top_->seq_line_first, line->second.second);
      ++lines;
      // Left-eye first beat some cycles later
      if (top_->seq_line_start) {
        uint64_t when = c + 1 + below(40);
        if (beats_.empty() || beats_.back().first < when) beats_.push_back({when, line->second.first});
      }
      ref.line_events.erase(line);
    }

    // Latch
    bool due = ref.latch_due(c, busy_before_, prev_vsync_);
    expect_eq("latch", top_->seq_regs_latch, due);
    if (top_->seq_regs_latch && due) {
      uint32_t slice = ref.next_slice;
      uint32_t first_line = slice * ref.frame_config.slice;
      latch_push_ = {true, {first_line, c}};
      ref.last_latch = c;
      ref.latched_any = true;
      ++ref.next_slice;
      ++latches;
      uint64_t line_port = ref.vsync_port + uint64_t(ref.frame_config.first_active + first_line) *
                                                ref.frame_period;
      if (c > line_port) ++late_latches;
      if (!next_cycle_vsync_blocks()) pending_start_ = {true, slice};
      else pending_start_ = {false, 0};
    }

    // Homography start one cycle after the latch
    bool start_expected = start_due_.first;
    expect_eq("homography start", top_->seq_homography_start, start_expected);
    if (start_expected) expect_eq("homography slice", top_->seq_homography_slice, start_due_.second);
    if (top_->seq_homography_start) {
      ++starts;
      busy_until_ = c + busy_cycles;
    }
    start_due_ = pending_start_;
    pending_start_ = {false, 0};

    // Latch to first beat. The measurement queue keeps four latches with
    // their slice's first line; its head is compared once per cycle with the
    // newest first beat taken after that latch.
    expect_eq("latch cycles valid", top_->seq_regs_latch_cycles_valid, measure_due_.first);
    if (measure_due_.first) {
      expect_eq("latch cycles", top_->seq_regs_latch_cycles, measure_due_.second);
      ++measured;
    }
    measure_due_ = {false, 0};
    size_t queue_size = measure_queue_.size();
    bool pop = false;
    if (!measure_queue_.empty()) {
      const auto& head = measure_queue_.front();
      if (measure_drain_) {
        pop = true;
      } else if (beat_held_ && beat_cycle_ > head.second) {
        if (head.first == beat_held_line_) {
          measure_due_ = {true, beat_cycle_ - head.second};
          pop = true;
        } else if (head.first < beat_held_line_) {
          pop = true;
        }
      }
    }
    if (pop) measure_queue_.pop_front();
    if (latch_push_.first && queue_size < MEASURE_DEPTH) measure_queue_.push_back(latch_push_.second);
    latch_push_ = {false, {0, 0}};
    measure_drain_ = top_->seq_frame_start || (measure_drain_ && queue_size > 1);
    if (top_->seq_frame_start) {
      beat_held_ = false;
    } else if (beat) {
      beat_held_ = true;
      beat_held_line_ = beat_line;
      beat_cycle_ = c;
    }
    if (trace_ && (beat || top_->seq_regs_latch || top_->seq_frame_start)) {
      std::printf("trace %llu beat %d line %u latch %d frame %d\n",
                  static_cast<unsigned long long>(c), beat, beat_line, top_->seq_regs_latch,
                  top_->seq_frame_start);
    }

    // Busy seen by the next cycle's latch decision
    busy_before_ = busy_;
    busy_ = c + 1 <= busy_until_ && busy_until_ != 0;
  }

  // A vsync at the port in this cycle drops the start of a latch made now
  bool next_cycle_vsync_blocks() const { return top_->disp_vsync; }

  std::unique_ptr<Vtb> top_;

 public:
  bool trace_ = false;

 private:
  bool busy_ = false;
  bool busy_before_ = false;
  bool prev_vsync_ = false;
  uint64_t busy_until_ = 0;
  std::pair<bool, uint32_t> pending_start_ = {false, 0};
  std::pair<bool, uint32_t> start_due_ = {false, 0};
  std::deque<std::pair<uint64_t, uint32_t>> beats_;
  std::deque<std::pair<uint32_t, uint64_t>> measure_queue_;
  std::pair<bool, std::pair<uint32_t, uint64_t>> latch_push_ = {false, {0, 0}};
  std::pair<bool, uint64_t> measure_due_ = {false, 0};
  bool measure_drain_ = false;
  bool beat_held_ = false;
  uint32_t beat_held_line_ = 0;
  uint64_t beat_cycle_ = 0;
};

// =============================================================================
// Cases
// =============================================================================
uint64_t expected_slices(const Config& config) {
  if (config.slice == 0) return 0;
  return (config.height + config.slice - 1) / config.slice;
}

void require(bool condition, const char* what) {
  ++checks;
  if (!condition) fail(what);
}

void case_slices(Bench& bench, uint32_t slice, uint32_t period) {
  FrameTiming frame;
  frame.period = period;
  frame.config.first_active = 30;
  frame.config.height = 256;
  frame.config.slice = slice;
  frame.config.lead = 9 * period / 2;
  frame.config.lead0 = 12 * period;
  frame.lines = 300;
  bench.busy_cycles = 150;
  bench.start(period);
  uint64_t before = bench.latches;
  bench.run_frames({frame, frame, frame});
  // The first frame already sees the configuration at its frame start
  expect_eq("latches in three frames", bench.latches - before, 3 * expected_slices(frame.config));
}

void case_slice0_lead(Bench& bench) {
  // Slice 0 lead beyond the vsync: the latch fires at the earliest point,
  // and the short back porch is a timing error
  FrameTiming frame;
  frame.period = 120;
  frame.config.first_active = 3;
  frame.config.height = 40;
  frame.config.slice = 16;
  frame.config.lead = 600;
  frame.config.lead0 = 5000;
  frame.config.frame_lead = 1000;
  frame.lines = 60;
  bench.start(frame.period);
  uint64_t timing_before = bench.timing;
  bench.run_frames({frame, frame});
  expect_eq("short lead timing errors", bench.timing - timing_before, 2);
  // Lead long enough: no timing error
  frame.config.frame_lead = 3 * 120;
  timing_before = bench.timing;
  bench.run_frames({frame, frame});
  expect_eq("no timing error at the exact lead", bench.timing - timing_before, 0);
}

void case_late_latch(Bench& bench) {
  // A busy homography holds latches past their slice's first line
  FrameTiming frame;
  frame.period = 60;
  frame.config.first_active = 10;
  frame.config.height = 96;
  frame.config.slice = 8;
  frame.config.lead = 200;
  frame.config.lead0 = 400;
  frame.lines = 120;
  bench.start(frame.period);
  bench.busy_cycles = 900;
  uint64_t before = bench.latches;
  bench.run_frames({frame, frame});
  require(bench.late_latches > 0, "no latch was held past its first line");
  require(bench.latches - before > 0, "no latch in the late case");
  bench.busy_cycles = 150;
}

void case_early_vsync(Bench& bench) {
  FrameTiming normal;
  normal.period = 80;
  normal.config.first_active = 8;
  normal.config.height = 48;
  normal.config.slice = 8;
  normal.config.lead = 300;
  normal.config.lead0 = 500;
  normal.lines = 64;
  FrameTiming cut = normal;
  cut.lines = 30;  // vsync before the last active line
  FrameTiming exact = normal;
  exact.lines = 8 + 48;  // vsync right after the last active line starts
  FrameTiming longer = normal;
  longer.lines = 90;
  bench.start(normal.period);
  uint64_t early_before = bench.early;
  bench.run_frames({normal, cut, normal, exact, longer, normal});
  expect_eq("early vsyncs", bench.early - early_before, 1);
}

void case_random(Bench& bench, int frames) {
  bench.start(100);
  for (int index = 0; index < frames; ++index) {
    FrameTiming frame;
    frame.period = 20 + uint32_t(below(200));
    frame.config.slice = 4 * (2 + uint32_t(below(31)));
    frame.config.first_active = uint32_t(below(40));
    frame.config.height = 4 * uint32_t(below(64));
    frame.config.lead = uint32_t(below(6 * frame.period));
    frame.config.lead0 = uint32_t(below(12 * frame.period));
    frame.config.frame_lead = uint32_t(below(30 * frame.period));
    frame.lines = frame.config.first_active + frame.config.height + uint32_t(below(20));
    if (below(6) == 0) frame.lines = 1 + uint32_t(below(frame.lines));
    bench.busy_cycles = 10 + uint32_t(below(400));
    frame.config.enable = below(10) != 0;
    if (below(12) == 0) {
      // Reset in mid-traffic
      for (uint32_t cycle = 0; cycle < below(500); ++cycle) bench.step(false, false);
      bench.start(frame.period);
    }
    // Line period changes between frames, so the first frame after a change
    // uses the old one for its latch points
    bench.run_frames({frame});
  }
}

}  // namespace

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = 1;
  std::string test = "all";
  int frames = 200;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(std::strchr(arg, '=') + 1, nullptr, 0);
  }
  if (const char* arg = context->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::strchr(arg, '=') + 1;
  }
  if (const char* arg = context->commandArgsPlusMatch("frames=")) {
    if (*arg) frames = std::atoi(std::strchr(arg, '=') + 1);
  }
  rng.seed(seed);

  Bench bench(context.get());
  bench.trace_ = context->commandArgsPlusMatch("trace")[0] != 0;
  bool all = test == "all", directed = test == "directed";
  int ran = 0;
  if (all || directed || test == "slice8") {
    case_slices(bench, 8, 150);
    ++ran;
  }
  if (all || directed || test == "slice128") {
    case_slices(bench, 128, 90);
    ++ran;
  }
  if (all || directed || test == "slice0_lead") {
    case_slice0_lead(bench);
    ++ran;
  }
  if (all || directed || test == "late_latch") {
    case_late_latch(bench);
    ++ran;
  }
  if (all || directed || test == "early_vsync") {
    case_early_vsync(bench);
    ++ran;
  }
  if (all || test == "random") {
    case_random(bench, frames);
    ++ran;
  }
  if (ran == 0) fail("unknown test " + test);
  if (bench.latches == 0 || bench.lines == 0) fail("no latch or no line event seen");

  std::printf("latches %llu starts %llu measured %llu late %llu early %llu timing %llu lines %llu\n",
              static_cast<unsigned long long>(bench.latches),
              static_cast<unsigned long long>(bench.starts),
              static_cast<unsigned long long>(bench.measured),
              static_cast<unsigned long long>(bench.late_latches),
              static_cast<unsigned long long>(bench.early),
              static_cast<unsigned long long>(bench.timing),
              static_cast<unsigned long long>(bench.lines));
  std::printf("%s seq seed=%llu test=%s cycles=%llu checks=%ld errors=%d\n",
              errors ? "FAIL" : "PASS", static_cast<unsigned long long>(seed), test.c_str(),
              static_cast<unsigned long long>(now), checks, errors);
  return errors ? 1 : 0;
}
