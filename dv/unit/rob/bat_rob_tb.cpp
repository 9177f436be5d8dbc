// =============================================================================
// bat_rob_tb.cpp: reorder buffer and line formatter unit test
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vtb.h"
#include "bat_bits.h"
#include "verilated.h"

#ifndef BAT_PIX_PER_CLK
#define BAT_PIX_PER_CLK 2
#endif

namespace {

// =============================================================================
// Interface layouts
// =============================================================================
constexpr int kPix = BAT_PIX_PER_CLK;
constexpr int kLanes = kPix > 2 ? 2 : 1;  // pair lanes of a group
constexpr int kPixelW = 30;
constexpr int kWriteW = 89;  // one bat_rob_write_t
constexpr int kWriteWords = (kLanes * kWriteW + 31) / 32;
constexpr int kBandLines = 4;
constexpr uint32_t kBuffers = kPix > 2 ? 3 : 2;  // band buffers
constexpr uint64_t kNever = ~uint64_t(0);

BatLayout write_layout() {
  BatLayout layout;
  layout.add("epoch", 1);
  layout.add("last_of_band", 1);
  layout.add("empty", 1);
  layout.add("pix_valid", 2);
  layout.add("band", 10);
  layout.add("line", 2);
  layout.add("xpair", 12);
  layout.add("pixel1", kPixelW);
  layout.add("pixel0", kPixelW);
  layout.close();
  return layout;
}

BatLayout frame_cfg_layout() {
  BatLayout layout;
  layout.add("enable", 1);
  layout.add("active_width", 13);
  layout.add("active_height", 13);
  layout.add("first_active_line", 16);
  layout.add("frame_lead", 32);
  layout.add("slice_lines", 8);
  layout.add("latch_lead", 32);
  layout.add("latch_lead0", 32);
  layout.add("border1", kPixelW);
  layout.add("border0", kPixelW);
  layout.add("fade1", 20);
  layout.add("fade0", 20);
  layout.close();
  return layout;
}

BatLayout eye_buf_layout() {
  BatLayout layout;
  layout.add("valid", 1);
  layout.add("base", 40);
  layout.add("pitch", 24);
  layout.add("width", 16);
  layout.add("height", 16);
  layout.add("format", 2);
  layout.close();
  return layout;
}

// One pixel of a beat, narrow or wide port
inline uint64_t pixel_of(uint64_t data, int pix) { return (data >> (pix * kPixelW)) & 0x3FFFFFFFu; }

template <std::size_t N>
uint64_t pixel_of(const VlWide<N>& data, int pix) {
  return bat_get(&data[0], pix * kPixelW, kPixelW);
}

// Nonzero pixel value of one rendered position
uint32_t pixel_value(uint32_t frame, uint32_t band, uint32_t line, uint32_t x) {
  uint32_t hash = frame * 0x9E3779B1u ^ band * 0x85EBCA77u ^ line * 0xC2B2AE3Du ^ x * 0x27D4EB2Fu;
  hash ^= hash >> 15;
  hash *= 0x2C1B3C6Du;
  hash ^= hash >> 12;
  return (hash & 0x3FFFFFFFu) | 0x20000000u;
}

// =============================================================================
// Frame settings
// =============================================================================
struct FrameSetup {
  uint32_t width;
  uint32_t height;
  uint32_t line_period;
  uint32_t short_period_pct;  // lines that start before the previous ends
  uint32_t ready_pct;
  uint32_t render_pct;        // chance of a write per cycle
  uint32_t render_delay;      // cycles from the claim to the first write
  bool enable;
  bool buffer;
  int early_after;            // active lines before an early vsync, or -1
  bool burst;                 // three line starts in a row on one line
  int hold_band;              // band whose last write waits past its last line, or -1
  bool drop_last;             // the dropped start of a burst is a last line never sent
  int burst_line;             // line whose start opens the burst
  bool end_waiting;           // the next vsync comes while the burst's lines wait
  bool expect_clean;          // no black line and no abandonment in this frame
  bool end_waiting_last;      // the next vsync comes while the last line waits
  bool vsync_take;            // the early vsync comes about when a waiting line is due
  int overrun_left;           // beats of the held line left at two further starts, or 0
  bool vsync_sweep;           // early vsync placed around the held line's last beat
  int sweep_left;             // beats of the held line left while the next start waits
  int sweep_offset;           // vsync cycle less the cycle its last beat is due
  bool old_line;              // the last line waits behind the held line at the vsync
  bool old_line_early;        // an early vsync comes while the held line's first beat waits
  bool old_first_offered;     // the last line's first beat is offered before the vsync
  int old_left;               // beats of the held line left at the last line's start
  int old_rise;               // tready rise less the vsync cycle, or kHoldThrough
  bool held_through;          // every line start meets two held lines, tready stays low
};

// Line held in the directed cases, the first of its band
constexpr uint32_t kHeldLine = 4;

// tready rise placed by the next frame instead of this one
constexpr int kHoldThrough = 1 << 30;

// Full display rate, every band rendered at once, no timing fault
void calm(FrameSetup& setup) {
  setup.short_period_pct = 0;
  setup.ready_pct = 100;
  setup.render_pct = 100;
  setup.render_delay = 0;
  setup.enable = true;
  setup.buffer = true;
  setup.early_after = -1;
  setup.burst = false;
}

struct LaneWrite {
  uint32_t pix_valid;
  uint32_t xpair;
  uint32_t pixel[2];
};

// One group: lane records sharing band, line and flags
struct Write {
  uint64_t due;
  uint32_t frame;
  bool epoch;
  bool last_of_band;
  bool empty;
  uint32_t band;
  uint32_t line;
  LaneWrite lane[kLanes];
};

// Renderer work: a pixel, pair or group of one line and its lane masks
struct RenderItem {
  uint32_t line;
  uint32_t unit;
  uint32_t mask[kLanes];
};

struct LineRecord {
  uint32_t line;
  uint32_t frame;
  uint64_t pulse;
  bool buffer;
  uint32_t width;
  bool waited = false;    // started while another line was being sent
};

class RobTest {
 public:
  explicit RobTest(uint32_t seed) : rng_(seed) {
    wr_ = write_layout();
    cfg_ = frame_cfg_layout();
    buf_ = eye_buf_layout();
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb>(context_.get());
  }
  ~RobTest() { top_->final(); }

  int run(int frames);
  int run_directed();
  void args(int argc, char** argv) { context_->commandArgs(argc, argv); }
  bool drop_last_ = false;  // bursts leave a band's last line unsent
  bool end_waiting_last_late_ = false;  // late frames end with their last line waiting
  bool early_vsync_at_take_ = false;    // early vsyncs meet a waiting line
  bool line_overrun_ = false;           // directed starts while a held line has beats left
  bool vsync_at_last_beat_ = false;     // directed early vsyncs around a held line's last beat
  bool old_frame_first_beat_ = false;   // directed old lines sent after a vsync that is not early
  bool early_old_first_beat_ = false;   // directed first beats held across an early vsync
  bool two_frames_held_ = false;        // directed old lines held across two frame starts

 private:
  static uint64_t key(uint32_t frame, uint32_t band) { return (uint64_t(frame) << 16) | band; }

  uint32_t rand(uint32_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(uint32_t pct) { return rand(100) < pct; }

  void fail(const char* what) {
    ++errors_;
    if (errors_ - print_base_ < 12) {
      std::printf("FAIL: cycle %llu %s\n", (unsigned long long)cycle_, what);
    }
  }

  // ===========================================================================
  // Port access
  // ===========================================================================
  void set_cfg(bool enable, uint32_t width) {
    bat_put(&top_->regs_rob_frame_cfg[0], cfg_.at("enable").lsb, 1, enable);
    bat_put(&top_->regs_rob_frame_cfg[0], cfg_.at("active_width").lsb, 13, width);
  }

  void set_buffer(bool valid) {
    bat_put(&top_->regs_rob_eye_buf[0], buf_.at("valid").lsb, 1, valid);
  }

  // Fields that a record does not use are left random: the pixels outside
  // pix_valid, slot 1 at one pixel per clock, and the xpair of a lane with no
  // pixel now and then
  void drive_write(const Write* write) {
    for (int word = 0; word < kWriteWords; ++word) top_->filter_rob_write[word] = rng_();
    top_->filter_rob_write_valid = write != nullptr;
    if (!write) return;
    uint32_t* words = &top_->filter_rob_write[0];
    for (int lane = 0; lane < kLanes; ++lane) {
      const LaneWrite& record = write->lane[lane];
      int base = lane * kWriteW;
      bat_put(words, base + wr_.at("epoch").lsb, 1, write->epoch);
      bat_put(words, base + wr_.at("last_of_band").lsb, 1, write->last_of_band);
      bat_put(words, base + wr_.at("empty").lsb, 1, write->empty);
      bat_put(words, base + wr_.at("pix_valid").lsb, 2, record.pix_valid);
      bat_put(words, base + wr_.at("band").lsb, 10, write->band);
      bat_put(words, base + wr_.at("line").lsb, 2, write->line);
      if (record.pix_valid != 0 || rand(4) != 0) {
        bat_put(words, base + wr_.at("xpair").lsb, 12, record.xpair);
      }
      if (kPix == 1) {
        if (record.pix_valid) bat_put(words, base + wr_.at("pixel0").lsb, kPixelW, record.pixel[0]);
      } else {
        if (record.pix_valid & 1) bat_put(words, base + wr_.at("pixel0").lsb, kPixelW, record.pixel[0]);
        if (record.pix_valid & 2) bat_put(words, base + wr_.at("pixel1").lsb, kPixelW, record.pixel[1]);
      }
    }
  }

  // ===========================================================================
  // Renderer: claims bands, writes them in a random order through a delay
  // ===========================================================================
  void render_start_frame() {
    render_band_ = 0;
    render_active_ = false;
    render_frame_ = frame_;
    render_epoch_ = epoch_;
  }

  void render_stop() {
    if (render_active_) {
      Write marker{};
      marker.due = cycle_ + 1;
      marker.last_of_band = true;
      marker.epoch = render_epoch_;
      marker.empty = true;
      marker.band = render_current_;
      delay_.push_back(marker);
      render_active_ = false;
      render_queue_.clear();
    }
  }

  // Work of one line as the filter would write it. Pairs split now and then
  // into their even and odd pixel. A group of two pair lanes is written
  // whole, split as the tag unit splits it (slot 0 of every lane, then slot 1
  // of the split lanes), or one lane at a time.
  void plan_line(uint32_t line) {
    if (kPix == 1) {
      for (uint32_t x = 0; x < width_; ++x) render_queue_.push_back({line, x / 2, {1u << (x % 2)}});
      return;
    }
    uint32_t units = width_ / (2 * kLanes);
    for (uint32_t unit = 0; unit < units; ++unit) {
      RenderItem whole{line, unit, {}};
      for (int lane = 0; lane < kLanes; ++lane) whole.mask[lane] = 3;
      uint32_t choice = rand(40);
      if (choice == 0 && kLanes == 1) {
        render_queue_.push_back({line, unit, {1}});
        render_queue_.push_back({line, unit, {2}});
      } else if (choice == 0) {
        uint32_t split = 1 + rand(3);
        RenderItem first{line, unit, {}};
        RenderItem second{line, unit, {}};
        for (int lane = 0; lane < kLanes; ++lane) {
          bool lane_split = (split >> lane) & 1;
          first.mask[lane] = lane_split ? 1 : 3;
          second.mask[lane] = lane_split ? 2 : 0;
        }
        render_queue_.push_back(first);
        render_queue_.push_back(second);
      } else if (choice == 1 && kLanes > 1) {
        for (int lane = 0; lane < kLanes; ++lane) {
          RenderItem single{line, unit, {}};
          single.mask[lane] = 3;
          render_queue_.push_back(single);
        }
      } else {
        render_queue_.push_back(whole);
      }
    }
  }

  void render_step(bool band_start_allowed) {
    top_->walk_rob_band_start = 0;
    top_->walk_rob_band = rng_() & 1023;
    if (!render_enabled_) return;

    if (!render_active_ && band_start_allowed && render_band_ < bands_ &&
        top_->rob_walk_buf_free && rand(100) < 50) {
      claim_check(render_band_);
      must_free_[key(render_frame_, render_band_)] = kNever;
      if (abandoned_.count(key(render_frame_, render_band_))) {
        release_by(key(render_frame_, render_band_), cycle_);
      }
      render_current_ = render_band_;
      ++render_band_;
      render_active_ = true;
      render_wait_ = setup_.render_delay;
      top_->walk_rob_band_start = 1;
      top_->walk_rob_band = render_current_;
      claimed_[render_current_] = cycle_;
      render_queue_.clear();
      for (uint32_t line = 0; line < kBandLines; ++line) plan_line(line);
      std::shuffle(render_queue_.begin(), render_queue_.end(), rng_);
      return;
    }

    if (render_active_) {
      if (render_wait_ > 0) {
        --render_wait_;
        return;
      }
      if (!chance(setup_.render_pct) || render_queue_.empty()) return;
      RenderItem item = render_queue_.front();
      render_queue_.pop_front();
      Write write{};
      write.due = cycle_ + 6 + rand(4);
      write.band = render_current_;
      write.frame = render_frame_;
      write.epoch = render_epoch_;
      write.line = item.line;
      write.last_of_band = render_queue_.empty();
      uint32_t global_line = render_current_ * kBandLines + write.line;
      for (int lane = 0; lane < kLanes; ++lane) {
        LaneWrite& record = write.lane[lane];
        record.pix_valid = item.mask[lane];
        record.xpair = item.unit * kLanes + lane;
        uint32_t first_x = record.xpair * 2;
        if (kPix == 1) {
          record.pixel[0] = pixel_value(render_frame_, render_current_, global_line,
                                        first_x + (record.pix_valid >> 1));
          record.pixel[1] = 0;
        } else {
          record.pixel[0] = pixel_value(render_frame_, render_current_, global_line, first_x);
          record.pixel[1] = pixel_value(render_frame_, render_current_, global_line, first_x + 1);
        }
      }
      if (!delay_.empty()) write.due = std::max(write.due, delay_.back().due);
      if (write.last_of_band && int(write.band) == setup_.hold_band) {
        // Held until the band's last line has started
        late_ = write;
        late_.due = kNever;
        late_valid_ = true;
      } else {
        delay_.push_back(write);
      }
      if (render_queue_.empty()) render_active_ = false;
    }
  }

  void deliver_write() {
    if (!delay_.empty() && delay_.front().due <= cycle_) {
      const Write& write = delay_.front();
      drive_write(&write);
      if (write.last_of_band && !write.empty) {
        complete_at_[key(write.frame, write.band)] = cycle_;
      }
      delay_.pop_front();
    } else if (late_valid_ && late_.due <= cycle_) {
      drive_write(&late_);
      complete_at_[key(late_.frame, late_.band)] = cycle_;
      late_valid_ = false;
    } else {
      drive_write(nullptr);
    }
  }

  // ===========================================================================
  // Band buffer model
  // ===========================================================================
  // A band holds a buffer from its claim to its last line start or its
  // abandonment. The release at the line start comes before the design's
  // release at the line's last beat, so the model never holds more bands
  // than the design.
  void claim_check(uint32_t band) {
    char text[160];
    if (held_.size() >= kBuffers) {
      std::snprintf(text, sizeof(text), "band %u claimed while %zu bands hold buffers", band,
                    held_.size());
      fail(text);
    }
    if (band >= 2 && held_.count(band - 2) && !complete_at_.count(key(render_frame_, band - 2))) {
      ++deep_claims_;
    }
    held_.insert(band);
  }

  void release_band(uint32_t band) { held_.erase(band); }

  // A band holds its buffer at most until its last line has left the stream,
  // its abandonment, or, once it has ended (last line start ignored, frame
  // over), until no line of it waits or is sent. The design must report a
  // free buffer a few cycles after fewer bands than buffers are held that way.
  void release_by(uint64_t band_key, uint64_t when) {
    auto entry = must_free_.find(band_key);
    if (entry != must_free_.end() && entry->second > when) entry->second = when;
  }

  bool band_has_line(uint64_t band_key) const {
    for (const LineRecord& record : lines_) {
      if (key(record.frame, record.line / kBandLines) == band_key) return true;
    }
    return false;
  }

  void end_band(uint64_t band_key) { ended_.insert(band_key); }

  // An ignored start of a band's last line abandons the band when it is not
  // complete at that start. A band completes two cycles after its last write,
  // so a start within three cycles of that write is not judged.
  void expect_ignored_abandon(uint32_t band) {
    uint64_t band_key = key(frame_, band);
    if (!setup_.buffer || abandoned_.count(band_key)) return;
    auto done = complete_at_.find(band_key);
    bool complete = done != complete_at_.end() && done->second + 3 < cycle_;
    if (done != complete_at_.end() && !complete) return;
    ignored_checks_.push_back({band_key, cycle_ + 3, !complete});
  }

  void ignored_check() {
    while (!ignored_checks_.empty() && ignored_checks_.front().due <= cycle_) {
      const IgnoredCheck& check = ignored_checks_.front();
      bool abandoned = abandoned_.count(check.band_key) != 0;
      if (abandoned != check.abandon) {
        char text[120];
        std::snprintf(text, sizeof(text), "ignored last line start of %s band %u %s",
                      check.abandon ? "incomplete" : "complete", uint32_t(check.band_key & 0xFFFF),
                      abandoned ? "abandoned it" : "did not abandon it");
        fail(text);
      }
      ++(check.abandon ? ignored_abandons_ : ignored_kept_);
      ignored_checks_.pop_front();
    }
  }

  void free_check() {
    for (auto band = ended_.begin(); band != ended_.end();) {
      if (!band_has_line(*band) && must_free_.count(*band)) {
        release_by(*band, cycle_);
        ++ended_frees_;
        band = ended_.erase(band);
      } else {
        ++band;
      }
    }
    uint32_t held = 0;
    for (auto band = must_free_.begin(); band != must_free_.end();) {
      if (band->second != kNever && band->second + kFreeSlack <= cycle_) {
        band = must_free_.erase(band);
      } else {
        ++held;
        ++band;
      }
    }
    if (held < kBuffers) {
      ++free_checks_;
      if (!top_->rob_walk_buf_free) {
        char text[120];
        std::snprintf(text, sizeof(text), "no free buffer reported while %u bands may hold one", held);
        fail(text);
      }
    }
  }

  // ===========================================================================
  // Stream sink and scoreboard
  // ===========================================================================
  void sink_sample();
  void first_beat_report();
  void check_line(const LineRecord& record, bool black, uint64_t first_beat);
  void end_frame_checks();

  void step() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void clear_pulses() {
    top_->seq_rob_frame_start = 0;
    top_->seq_rob_early_vsync = 0;
    top_->seq_rob_line_start = 0;
    top_->seq_rob_line = rng_() & 0x1FFF;
  }

  void cycle(bool band_start_allowed = true);
  void do_reset();
  void run_frame(const FrameSetup& setup, bool reset_inside);
  bool directed_start(uint32_t line);
  void display_start(uint32_t line);
  void hold_line(uint32_t line, uint32_t left);
  void line_overrun(uint32_t line);
  void vsync_at_last_beat(uint32_t line);
  void old_line_across_vsync(uint32_t line);
  bool old_line_case(const FrameSetup& setup, uint32_t watched);
  void early_vsync_first_beat(uint32_t line);
  void place_vsync(uint64_t vsync, int rise);
  void two_frames_case(bool incomplete, int left, int rise);
  void early_vsync_drop();
  FrameSetup directed_setup(uint32_t width);

  std::mt19937 rng_;
  BatLayout wr_;
  BatLayout cfg_;
  BatLayout buf_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  // Frame under test
  FrameSetup setup_{};
  uint32_t frame_ = 1;
  uint32_t width_ = 64;
  uint32_t bands_ = 0;
  bool cfg_pending_ = false;

  // Renderer
  bool render_enabled_ = false;
  bool render_active_ = false;
  uint32_t render_band_ = 0;
  uint32_t render_current_ = 0;
  uint32_t render_frame_ = 0;
  bool epoch_ = false;         // frame parity as the reorder buffer keeps it
  bool render_epoch_ = false;
  uint32_t render_wait_ = 0;
  std::deque<RenderItem> render_queue_;
  std::deque<Write> delay_;
  std::map<uint32_t, uint64_t> complete_at_;
  std::map<uint32_t, uint64_t> claimed_;
  std::set<uint32_t> held_;  // bands of the frame holding a buffer
  std::map<uint64_t, uint64_t> must_free_;  // band, cycle by which its buffer is free
  std::set<uint64_t> ended_;                // ended bands with a line still to send
  uint64_t free_checks_ = 0;
  uint64_t ended_frees_ = 0;
  uint64_t clean_frames_ = 0;
  uint64_t end_waiting_frames_ = 0;
  uint64_t end_waiting_last_frames_ = 0;
  uint64_t vsync_lines_sent_ = 0;
  uint64_t vsync_lines_dropped_ = 0;
  struct IgnoredCheck {
    uint64_t band_key;
    uint64_t due;
    bool abandon;
  };
  std::deque<IgnoredCheck> ignored_checks_;
  uint64_t ignored_abandons_ = 0;
  uint64_t ignored_kept_ = 0;
  std::map<uint32_t, uint32_t> black_in_frame_;
  std::vector<uint32_t> clean_pending_;  // frames to check at the next drained frame end
  static constexpr uint64_t kFreeSlack = 4;
  std::set<uint64_t> kept_;  // bands that kept their buffer through an abandonment
  Write late_{};
  bool late_valid_ = false;
  uint64_t deep_claims_ = 0;
  uint64_t dropped_last_ = 0;
  uint64_t kept_abandons_ = 0;
  uint64_t kept_data_lines_ = 0;

  // Directed cases
  int print_base_ = 0;               // errors before the current case
  int ready_force_ = -1;             // tready forced low (0) or high (1), else random
  uint64_t ready_low_until_ = 0;     // tready low before this cycle
  uint64_t line_end_cycle_ = kNever;  // cycle in which the latest last beat was taken
  static constexpr uint32_t kNoLine = ~0u;
  uint32_t stray_beats_ = 0;         // beats of a line sent with none started
  uint32_t watch_line_ = kNoLine;    // line whose first beat is looked for
  uint32_t watch_frame_ = 0;
  bool watch_seen_ = false;
  uint64_t watch_take_ = kNever;     // cycle in which its first beat was taken
  bool watch_reported_ = false;      // that first beat was reported to the sequencer
  bool watch_black_ = false;         // the watched line was sent black
  uint64_t zero_take_ = kNever;      // first beat of line 0 of the frame after the watched one
  bool zero_reported_ = false;
  uint64_t vsync_cycle_ = kNever;    // frame start cycle of a directed vsync
  uint32_t sweep_frame_ = 0;
  uint32_t sweep_line_ = kHeldLine;
  uint64_t sweep_vsync_ = kNever;    // cycle of the swept early vsync
  uint64_t held_end_cycle_ = kNever;  // cycle in which the held line's last beat was taken
  bool watch_expect_sent_ = false;   // the watched line is to be sent

  // Lines
  std::deque<LineRecord> lines_;  // accepted, not finished
  std::vector<uint32_t> beat_pixels_;
  uint32_t beats_in_line_ = 0;
  uint64_t line_first_beat_ = 0;
  std::set<uint64_t> abandoned_;  // frame and band
  std::vector<uint64_t> abandon_pulses_;
  bool early_pending_ = false;
  uint32_t expect_abandons_ = 0;
  uint32_t expect_timing_errors_ = 0;
  uint32_t expect_underflows_ = 0;
  uint32_t seen_timing_errors_ = 0;
  uint32_t seen_underflows_ = 0;
  uint32_t seen_band_abandoned_ = 0;
  uint32_t seen_lines_sent_ = 0;
  uint32_t expect_lines_sent_ = 0;
  struct FirstBeat {
    uint64_t due;
    uint32_t line;
  };
  std::deque<FirstBeat> first_beats_due_;  // reports the sequencer must see
  uint64_t first_beats_reported_ = 0;
  uint64_t old_first_beats_ = 0;           // first beats of old-frame lines, never reported
  uint64_t lines_checked_ = 0;
  uint64_t black_lines_ = 0;
  uint64_t data_lines_ = 0;
  uint64_t dropped_lines_ = 0;
  uint64_t resets_ = 0;
  uint64_t abandons_ = 0;
};

// Every first beat of a current-frame line is reported in the cycle after
// its take with its line number, and no other report is seen
void RobTest::first_beat_report() {
  char text[160];
  bool report = top_->rob_seq_first_beat;
  uint32_t line = top_->rob_seq_first_beat_line;
  if (!first_beats_due_.empty() && first_beats_due_.front().due <= cycle_) {
    const FirstBeat& due = first_beats_due_.front();
    if (!report || due.due != cycle_) {
      std::snprintf(text, sizeof(text), "no first beat report for line %u", due.line);
      fail(text);
    } else if (line != due.line) {
      std::snprintf(text, sizeof(text), "first beat report of line %u, expected line %u", line,
                    due.line);
      fail(text);
    }
    first_beats_due_.pop_front();
    if (report) ++first_beats_reported_;
  } else if (report) {
    std::snprintf(text, sizeof(text), "first beat report of line %u with no current-frame line "
                  "taken", line);
    fail(text);
  }
  if (report && watch_take_ + 1 == cycle_) watch_reported_ = true;
  if (report && zero_take_ + 1 == cycle_ && line == 0) zero_reported_ = true;
}

void RobTest::sink_sample() {
  // Registered event pulses
  if (top_->rob_regs_timing_error) ++seen_timing_errors_;
  if (top_->rob_regs_underflow_line) ++seen_underflows_;
  if (top_->rob_regs_band_abandoned) ++seen_band_abandoned_;
  if (top_->rob_regs_line_sent) ++seen_lines_sent_;
  first_beat_report();
  if (top_->rob_walk_abandon) {
    // A band already abandoned in this frame never starts a new abandonment
    if (abandoned_.count(key(frame_, top_->rob_walk_abandon_band))) {
      fail("abandonment of a band that was already abandoned");
    }
    abandon_pulses_.push_back(key(frame_, top_->rob_walk_abandon_band));
    ++abandons_;
    abandoned_.insert(key(frame_, top_->rob_walk_abandon_band));
    abandoned_.insert(key(frame_, top_->rob_walk_abandon_band + 1));
    release_by(key(frame_, top_->rob_walk_abandon_band), cycle_);
    release_by(key(frame_, top_->rob_walk_abandon_band + 1), cycle_);
    if (render_enabled_ && render_frame_ == frame_) {
      uint32_t band = top_->rob_walk_abandon_band;
      release_band(band);
      release_band(band + 1);
      // Band b+2 claimed before the pulse cycle keeps its buffer
      auto third = claimed_.find(band + 2);
      bool model_keep = held_.count(band + 2) && third != claimed_.end() && third->second < cycle_;
      if (bool(top_->rob_walk_abandon_keep) != model_keep) {
        fail(model_keep ? "abandonment without the keep flag while band b+2 holds a buffer"
                        : "keep flag set while band b+2 holds no buffer");
      }
      if (held_.count(band + 2)) {
        ++kept_abandons_;
        kept_.insert(key(frame_, band + 2));
      }
      if (render_active_ && render_current_ <= band + 1) render_stop();
      if (render_band_ <= band + 2) render_band_ = band + 2;
    }
  }

  // Stream handshake
  if (!top_->vid_tvalid || !top_->vid_tready) return;
  if (lines_.empty()) {
    if (stray_beats_ == 0) fail("beat with no line started");
    stray_beats_ = top_->vid_tlast ? 0 : stray_beats_ + 1;
    return;
  }
  const LineRecord& record = lines_.front();
  if (beats_in_line_ == 0) {
    line_first_beat_ = cycle_;
    // Only a line of the current frame is later than the slices of that
    // frame, so only its first beat is reported, one cycle after the take.
    // A beat taken in the frame start cycle belongs to the old frame.
    if (record.frame == frame_) {
      first_beats_due_.push_back({cycle_ + 1, record.line});
    } else {
      ++old_first_beats_;
    }
    if (record.frame == watch_frame_ && record.line == watch_line_) {
      watch_seen_ = true;
      watch_take_ = cycle_;
    }
    if (record.frame == watch_frame_ + 1 && record.line == 0) zero_take_ = cycle_;
  }
  bool expect_user = (record.line == 0) && beats_in_line_ == 0;
  if (bool(top_->vid_tuser) != expect_user) fail("tuser");
  for (int pix = 0; pix < kPix; ++pix) {
    beat_pixels_.push_back(uint32_t(pixel_of(top_->vid_tdata, pix)));
  }
  ++beats_in_line_;
  uint32_t beats = record.width / kPix;
  bool last = beats_in_line_ == beats;
  if (bool(top_->vid_tlast) != last) fail("tlast");
  if (last) {
    bool black = true;
    for (uint32_t value : beat_pixels_) black = black && value == 0;
    check_line(record, black, line_first_beat_);
    if (record.frame == watch_frame_ && record.line == watch_line_) watch_black_ = black;
    if (record.line % kBandLines == kBandLines - 1) {
      release_by(key(record.frame, record.line / kBandLines), cycle_);
    }
    line_end_cycle_ = cycle_;
    if (record.frame == sweep_frame_ && record.line == sweep_line_) held_end_cycle_ = cycle_;
    lines_.pop_front();
    beat_pixels_.clear();
    beats_in_line_ = 0;
  }
}

void RobTest::check_line(const LineRecord& record, bool black, uint64_t first_beat) {
  ++lines_checked_;
  ++expect_lines_sent_;
  uint32_t band = record.line / kBandLines;
  bool abandoned = abandoned_.count(key(record.frame, band)) != 0;
  auto done = complete_at_.find(key(record.frame, band));
  uint64_t complete = (done != complete_at_.end()) ? done->second : kNever;
  char text[200];

  if (!record.buffer) {
    if (!black) fail("line with data while no buffer is in use");
    ++black_lines_;
    return;
  }
  if (black) {
    ++black_lines_;
    ++black_in_frame_[record.frame];
    ++expect_underflows_;
    // A band complete well before the line start must be sent
    if (complete != kNever && complete + 2 < record.pulse && !abandoned) {
      std::snprintf(text, sizeof(text), "line %u black although band %u completed at %llu, pulse %llu",
                    record.line, band, (unsigned long long)complete, (unsigned long long)record.pulse);
      fail(text);
    }
    // A line of the old frame taken after the frame start abandons nothing
    if ((record.line % kBandLines) == kBandLines - 1 && complete == kNever &&
        record.frame == frame_) {
      bool covered = abandoned_.count(key(record.frame, band)) != 0;
      if (!covered) {
        std::snprintf(text, sizeof(text), "band %u incomplete at its last line but not abandoned", band);
        fail(text);
      }
    }
    return;
  }
  ++data_lines_;
  if (kept_.count(key(record.frame, band))) ++kept_data_lines_;
  if (abandoned) {
    std::snprintf(text, sizeof(text), "line %u of abandoned band %u sent with data", record.line, band);
    fail(text);
  }
  if (complete == kNever || complete >= first_beat) {
    std::snprintf(text, sizeof(text), "line %u of frame %u sent before band %u completed (frame now %u)",
                  record.line, record.frame, band, frame_);
    fail(text);
  }
  for (uint32_t x = 0; x < record.width; ++x) {
    uint32_t expected = pixel_value(record.frame, band, record.line, x);
    if (beat_pixels_[x] != expected) {
      std::snprintf(text, sizeof(text), "line %u pixel %u is %08x, expected %08x", record.line, x,
                    beat_pixels_[x], expected);
      fail(text);
      break;
    }
  }
}

void RobTest::cycle(bool band_start_allowed) {
  if (cfg_pending_) {
    set_cfg(setup_.enable, setup_.width);
    set_buffer(setup_.buffer);
    cfg_pending_ = false;
  }
  render_step(band_start_allowed);
  deliver_write();
  bool ready = chance(setup_.ready_pct);
  if (ready_force_ >= 0) ready = ready_force_ != 0;
  if (cycle_ < ready_low_until_) ready = false;
  top_->vid_tready = ready ? 1 : 0;
  top_->eval();
  sink_sample();
  free_check();
  ignored_check();
  step();
  clear_pulses();
}

void RobTest::do_reset() {
  top_->rst_n = 0;
  epoch_ = false;
  clear_pulses();
  top_->filter_rob_write_valid = 0;
  top_->walk_rob_band_start = 0;
  top_->eval();
  for (int i = 0; i < 4; ++i) {
    if (top_->vid_tvalid) fail("tvalid during reset");
    step();
  }
  top_->rst_n = 1;
  top_->eval();
  lines_.clear();
  beat_pixels_.clear();
  beats_in_line_ = 0;
  stray_beats_ = 0;
  delay_.clear();
  held_.clear();
  must_free_.clear();
  ended_.clear();
  ignored_checks_.clear();
  clean_pending_.clear();
  late_valid_ = false;
  render_active_ = false;
  render_enabled_ = false;
  render_queue_.clear();
  abandon_pulses_.clear();
  abandoned_.clear();
  complete_at_.clear();
  seen_timing_errors_ = expect_timing_errors_ = 0;
  seen_underflows_ = expect_underflows_ = 0;
  seen_band_abandoned_ = expect_abandons_ = 0;
  seen_lines_sent_ = expect_lines_sent_ = 0;
  first_beats_due_.clear();
  ++resets_;
}

void RobTest::end_frame_checks() {
  // Pulses are registered, so let them land
  for (int i = 0; i < 3; ++i) cycle(false);
  char text[200];
  if (seen_underflows_ != expect_underflows_) {
    std::snprintf(text, sizeof(text), "underflow events %u, black lines with a buffer %u",
                  seen_underflows_, expect_underflows_);
    fail(text);
  }
  if (seen_timing_errors_ != expect_timing_errors_) {
    std::snprintf(text, sizeof(text), "timing errors %u, expected %u", seen_timing_errors_,
                  expect_timing_errors_);
    fail(text);
  }
  if (seen_band_abandoned_ != 2 * abandon_pulses_.size()) {
    std::snprintf(text, sizeof(text), "band abandoned events %u for %zu abandonments",
                  seen_band_abandoned_, abandon_pulses_.size());
    fail(text);
  }
  if (seen_lines_sent_ != expect_lines_sent_) {
    std::snprintf(text, sizeof(text), "line sent events %u, lines %u", seen_lines_sent_,
                  expect_lines_sent_);
    fail(text);
  }
  if (!first_beats_due_.empty()) {
    std::snprintf(text, sizeof(text), "%zu first beat reports still due after the frame",
                  first_beats_due_.size());
    fail(text);
  }
  for (uint32_t clean : clean_pending_) {
    ++clean_frames_;
    uint32_t frame_abandons = 0;
    for (uint64_t pulse : abandon_pulses_) frame_abandons += (pulse >> 16) == clean;
    if (black_in_frame_[clean] != 0 || frame_abandons != 0) {
      std::snprintf(text, sizeof(text), "frame %u with no late band sent %u black lines and %u "
                    "abandonments", clean, black_in_frame_[clean], frame_abandons);
      fail(text);
    }
  }
  clean_pending_.clear();
  seen_underflows_ = expect_underflows_ = 0;
  seen_timing_errors_ = expect_timing_errors_ = 0;
  seen_band_abandoned_ = 0;
  seen_lines_sent_ = expect_lines_sent_ = 0;
  abandon_pulses_.clear();
}

void RobTest::run_frame(const FrameSetup& setup, bool reset_inside) {
  setup_ = setup;
  ++frame_;
  width_ = setup.width;
  bands_ = setup.height / kBandLines;
  uint32_t beats = width_ / kPix;
  bool early = setup.early_after >= 0;

  // Vsync, then the frame configuration one cycle later
  top_->seq_rob_frame_start = 1;
  top_->seq_rob_early_vsync = early_pending_ ? 1 : 0;
  early_pending_ = false;
  if (render_active_ || !delay_.empty()) render_stop();
  claimed_.clear();
  held_.clear();
  for (const auto& band : must_free_) {
    if (band.second == kNever) end_band(band.first);
  }
  late_valid_ = false;
  cfg_pending_ = true;
  render_enabled_ = false;
  epoch_ = !epoch_;
  cycle(false);

  // The renderer waits for the old frame's writes to drain
  while (!delay_.empty()) cycle(false);
  render_enabled_ = setup.enable && setup.buffer;
  render_start_frame();

  // Lead-in before the first active line
  uint32_t lead = 200 + rand(400);
  if (setup.expect_clean) {
    lead += 8 * beats;
    clean_pending_.push_back(frame_);
  }
  for (uint32_t i = 0; i < lead; ++i) cycle();

  uint32_t reset_line = reset_inside ? rand(setup.height) : ~0u;
  uint32_t last_line = early ? uint32_t(setup.early_after) : setup.height;

  // Every start of the frame comes while two lines of the previous frame are
  // held, and the next vsync places the tready rise
  if (setup.held_through) {
    for (uint32_t line = 0; line < setup.height; ++line) {
      display_start(line);
      for (uint32_t i = 1; i < setup.line_period; ++i) cycle();
    }
    place_vsync(cycle_ + setup.line_period, setup.old_rise);
    return;
  }

  for (uint32_t line = 0; line < last_line; ++line) {
    if (line == reset_line) {
      do_reset();
      return;
    }

    // Line start, with the line-start-during-a-line rule
    bool busy = !lines_.empty();
    if (setup.enable) {
      if (busy) ++expect_timing_errors_;
      if (lines_.size() >= 2) {
        fail("testbench allowed two lines outstanding");
      }
      lines_.push_back({line, frame_, cycle_, setup.buffer, width_});
    }
    top_->seq_rob_line_start = 1;
    top_->seq_rob_line = line;
    if (line % kBandLines == kBandLines - 1) release_band(line / kBandLines);
    if (late_valid_ && int(line) == setup.hold_band * kBandLines + kBandLines - 1) {
      late_.due = cycle_ + 20;
    }
    if (setup.old_line_early && line == kHeldLine) ready_force_ = 0;
    cycle();

    // The last line waits behind the held line at a vsync that is not early
    if (setup.old_line && setup.enable && line + 2 == last_line) {
      old_line_across_vsync(line);
      return;
    }

    // Early vsync while the line's first beat waits
    if (setup.old_line_early && setup.enable && line == kHeldLine) {
      early_vsync_first_beat(line);
      return;
    }

    // Three starts in a row: the third finds the pending slot full. A burst
    // that drops a band's last line moves on past it, since the display
    // never repeats a line, and any other burst drops an inner line that
    // starts again in its own period.
    if (setup.burst && setup.enable && int(line) == setup.burst_line && !busy && beats > 4) {
      top_->seq_rob_line_start = 1;
      top_->seq_rob_line = line + 1;
      cycle();
      top_->seq_rob_line_start = 1;
      top_->seq_rob_line = line + 2;
      if (setup.drop_last) {
        uint32_t band = (line + 2) / kBandLines;
        release_band(band);
        end_band(key(frame_, band));
        expect_ignored_abandon(band);
      }
      cycle();
      lines_.push_back({line + 1, frame_, cycle_ - 2, setup.buffer, width_});
      expect_timing_errors_ += 2;
      ++dropped_lines_;
      ++line;
      if (setup.drop_last) {
        ++line;
        ++dropped_last_;
      }
      if (setup.end_waiting) {
        // The next vsync finds one line sent and one waiting
        ++end_waiting_frames_;
        return;
      }
    }

    // Two further starts while the line is held with beats left
    if (setup.overrun_left > 0 && setup.enable && line == kHeldLine) {
      line_overrun(line);
      line += 2;
    }

    // The next start waits behind the held line, and the early vsync comes
    // around that line's last beat
    if (setup.vsync_sweep && setup.enable && line == kHeldLine) {
      vsync_at_last_beat(line);
      return;
    }

    // Two starts in a row on the frame's last two lines, and the vsync while
    // the last one waits
    if (setup.end_waiting_last && setup.enable && line + 2 == last_line && !busy && beats > 4) {
      top_->seq_rob_line_start = 1;
      top_->seq_rob_line = line + 1;
      lines_.push_back({line + 1, frame_, cycle_, setup.buffer, width_});
      release_band((line + 1) / kBandLines);
      ++expect_timing_errors_;
      cycle();
      ++end_waiting_frames_;
      ++end_waiting_last_frames_;
      return;
    }

    // Line period, shortened now and then so the next start lands in a line
    uint32_t period = setup.line_period;
    if (chance(setup.short_period_pct)) period = beats / 2 + rand(beats / 2 + 1);
    for (uint32_t i = 1; i < period || lines_.size() >= 2; ++i) {
      cycle();
      if (i > 200000) {
        fail("watchdog: line never finished");
        return;
      }
    }
  }

  // Early vsync, with no line waiting behind the one being sent, or, in the
  // vsync-take mode, with a line waiting and the vsync placed around the
  // cycle in which that line is due
  if (early && setup.vsync_take && setup.enable && beats > 4) {
    while (!lines_.empty()) cycle();
    for (uint32_t line = last_line; line < last_line + 2; ++line) {
      if (line % kBandLines == kBandLines - 1) release_band(line / kBandLines);
    }
    top_->seq_rob_line_start = 1;
    top_->seq_rob_line = last_line;
    lines_.push_back({last_line, frame_, cycle_, setup.buffer, width_});
    cycle();
    top_->seq_rob_line_start = 1;
    top_->seq_rob_line = last_line + 1;
    LineRecord waiting{last_line + 1, frame_, cycle_, setup.buffer, width_};
    waiting.waited = true;
    lines_.push_back(waiting);
    ++expect_timing_errors_;
    cycle();
    // Most vsyncs come in the cycle the waiting line is due, the first cycle
    // after the last beat of the line before it was taken
    if (chance(60)) {
      for (uint32_t i = 0; lines_.size() == 2; ++i) {
        cycle();
        if (i > 200000) {
          fail("watchdog: line never finished");
          return;
        }
      }
    } else {
      uint32_t delay = beats - 6 + rand(14);
      for (uint32_t i = 0; i < delay; ++i) cycle();
    }
    size_t waiting_lines = lines_.size();
    early_vsync_drop();
    ++(lines_.size() == waiting_lines ? vsync_lines_sent_ : vsync_lines_dropped_);
    early_pending_ = true;
    return;
  }
  if (early) {
    for (int i = 0; i < 3 || lines_.size() > 1; ++i) cycle();
    early_pending_ = true;
    return;
  }

  // Drain the frame
  uint64_t start = cycle_;
  while (!lines_.empty()) {
    cycle();
    if (cycle_ - start > 400000) {
      fail("watchdog: frame never drained");
      return;
    }
  }
  end_frame_checks();
}

// =============================================================================
// Directed cases
// =============================================================================
// A line start as section 8.6 treats it: the line is sent at once, waits
// behind the line being sent, or is ignored while another line waits.
// Returns whether the line is kept for sending.
bool RobTest::directed_start(uint32_t line) {
  bool busy = !lines_.empty();
  bool ignored = lines_.size() >= 2;
  if (busy) ++expect_timing_errors_;
  if (line % kBandLines == kBandLines - 1) fail("directed start on the last line of a band");
  if (ignored) {
    ++dropped_lines_;
  } else {
    LineRecord record{line, frame_, cycle_, setup_.buffer, width_};
    record.waited = busy;
    lines_.push_back(record);
  }
  top_->seq_rob_line_start = 1;
  top_->seq_rob_line = line;
  return !ignored;
}

// Any line start of a frame as section 8.6 treats it. An ignored start of a
// band's last line ends the band, and abandons it when it is incomplete.
void RobTest::display_start(uint32_t line) {
  bool busy = !lines_.empty();
  uint32_t band = line / kBandLines;
  bool last = line % kBandLines == kBandLines - 1;
  if (busy) ++expect_timing_errors_;
  if (last) release_band(band);
  if (lines_.size() >= 2) {
    ++dropped_lines_;
    if (last) {
      end_band(key(frame_, band));
      expect_ignored_abandon(band);
    }
  } else {
    LineRecord record{line, frame_, cycle_, setup_.buffer, width_};
    record.waited = busy;
    lines_.push_back(record);
  }
  top_->seq_rob_line_start = 1;
  top_->seq_rob_line = line;
  cycle();
}

// Beats of the front line are taken until left remain, then tready is held
// low, with the remaining beats offered
void RobTest::hold_line(uint32_t line, uint32_t left) {
  uint32_t beats = width_ / kPix;
  ready_force_ = 1;
  for (int i = 0; lines_.empty() || beats_in_line_ + left < beats; ++i) {
    cycle();
    if (i > 10000) {
      fail("watchdog: held line never reached its beat count");
      return;
    }
  }
  ready_force_ = 0;
  for (int i = 0; i < 12; ++i) cycle();
  if (lines_.empty() || lines_.front().line != line || beats_in_line_ + left != beats) {
    fail("held line not at its beat count");
  }
  if (!top_->vid_tvalid) fail("held line offers no beat");
}

// Line overrun: the starts of lines a+1 and a+2 arrive while line a is held
// with overrun_left beats not yet taken
void RobTest::line_overrun(uint32_t line) {
  hold_line(line, uint32_t(setup_.overrun_left));
  bool next_kept = directed_start(line + 1);
  cycle();
  for (int i = 0; i < 6; ++i) cycle();
  bool third_kept = directed_start(line + 2);
  watch_line_ = line + 2;
  watch_frame_ = frame_;
  watch_seen_ = false;
  cycle();
  for (int i = 0; i < 6; ++i) cycle();
  std::printf("rob: expected line %u %s, line %u %s\n", line + 1, next_kept ? "sent" : "ignored",
              line + 2, third_kept ? "sent" : "ignored");
  watch_expect_sent_ = third_kept;
  ready_force_ = -1;
}

// An early vsync drops the waiting line, also in the cycle in which it
// would begin to be sent, the first cycle after the last beat of the line
// before it was taken. Called in the vsync cycle, before its handshake.
void RobTest::early_vsync_drop() {
  if (lines_.size() == 2) {
    lines_.pop_back();
  } else if (lines_.size() == 1 && lines_.front().waited && beats_in_line_ == 0 &&
             line_end_cycle_ + 1 == cycle_) {
    lines_.pop_front();
  }
}

// Early vsync at the last beat: the start of line a+1 waits behind line a,
// held with sweep_left beats left. tready then stays high from cycle R, so the last beat of line a
// is due in cycle L = R + sweep_left - 1, and the early vsync comes in cycle
// L + sweep_offset.
void RobTest::vsync_at_last_beat(uint32_t line) {
  hold_line(line, uint32_t(setup_.sweep_left));
  directed_start(line + 1);
  watch_line_ = line + 1;
  watch_frame_ = frame_;
  watch_seen_ = false;
  sweep_frame_ = frame_;
  sweep_line_ = line;
  held_end_cycle_ = kNever;
  cycle();
  for (int i = 0; i < 4; ++i) cycle();

  uint64_t rise = cycle_ + 8;
  uint64_t last_due = rise + uint64_t(setup_.sweep_left) - 1;
  sweep_vsync_ = uint64_t(int64_t(last_due) + setup_.sweep_offset);
  ready_low_until_ = rise;
  ready_force_ = 1;
  while (cycle_ < sweep_vsync_) cycle();

  early_vsync_drop();
  watch_expect_sent_ = false;
  for (const LineRecord& record : lines_) {
    if (record.line == line + 1 && record.frame == frame_) watch_expect_sent_ = true;
  }
  early_pending_ = true;
}

// The next frame start comes in cycle vsync, and tready is high from cycle
// vsync + rise on
void RobTest::place_vsync(uint64_t vsync, int rise) {
  vsync_cycle_ = vsync;
  ready_low_until_ = rise == kHoldThrough ? kNever : uint64_t(int64_t(vsync) + rise);
  ready_force_ = 1;
  while (cycle_ < vsync) cycle();
}

// Old line across a vsync that is not early: the frame's last line starts
// while line a is held with old_left beats left, and the vsync comes before
// that last line is sent. With old_first_offered the held line ends first
// and the last line's first beat is offered with tready low, so that the
// rise places its take around the frame start.
void RobTest::old_line_across_vsync(uint32_t line) {
  hold_line(line, uint32_t(setup_.old_left));
  uint32_t last = line + 1;
  LineRecord waiting{last, frame_, cycle_, setup_.buffer, width_};
  waiting.waited = true;
  lines_.push_back(waiting);
  if (last % kBandLines == kBandLines - 1) release_band(last / kBandLines);
  ++expect_timing_errors_;
  top_->seq_rob_line_start = 1;
  top_->seq_rob_line = last;
  watch_line_ = last;
  watch_frame_ = frame_;
  sweep_frame_ = frame_;
  sweep_line_ = line;
  cycle();
  for (int i = 0; i < 4; ++i) cycle();

  if (setup_.old_first_offered) {
    ready_force_ = 1;
    for (int i = 0; lines_.size() > 1; ++i) {
      cycle();
      if (i > 10000) {
        fail("watchdog: held line never finished");
        return;
      }
    }
    ready_force_ = 0;
    for (int i = 0; !top_->vid_tvalid; ++i) {
      cycle();
      if (i > 10000) {
        fail("watchdog: last line never offered its first beat");
        return;
      }
    }
  }
  place_vsync(cycle_ + 8, setup_.old_rise);
}

// Early vsync while the first beat of line a waits with tready low. Line a
// is the line being sent, so it is finished after the frame start.
void RobTest::early_vsync_first_beat(uint32_t line) {
  watch_line_ = line;
  watch_frame_ = frame_;
  for (int i = 0; !top_->vid_tvalid; ++i) {
    cycle();
    if (i > 10000) {
      fail("watchdog: line never offered its first beat");
      return;
    }
  }
  for (int i = 0; i < 4; ++i) cycle();
  place_vsync(cycle_ + 4, setup_.old_rise);
  early_vsync_drop();
  early_pending_ = true;
}

FrameSetup RobTest::directed_setup(uint32_t width) {
  FrameSetup setup{};
  calm(setup);
  setup.width = width;
  setup.height = 16;
  setup.line_period = 2 * width / kPix + 16;
  setup.hold_band = -1;
  return setup;
}

// One frame that ends with an old line still to send, then a frame after
// it. The old line's first beat is reported only when it is taken before
// the frame start, and line 0 of the next frame is reported. Returns whether
// the old line's first beat was seen.
bool RobTest::old_line_case(const FrameSetup& setup, uint32_t watched) {
  watch_take_ = kNever;
  watch_reported_ = false;
  zero_take_ = kNever;
  zero_reported_ = false;
  held_end_cycle_ = kNever;
  vsync_cycle_ = kNever;
  uint32_t old_frame = frame_ + 1;
  run_frame(setup, false);
  run_frame(directed_setup(64), false);
  ready_force_ = -1;
  ready_low_until_ = 0;
  watch_line_ = kNoLine;

  char text[200];
  if (watch_frame_ != old_frame || watch_take_ == kNever || vsync_cycle_ == kNever) {
    std::snprintf(text, sizeof(text), "line %u of frame %u never sent or the vsync never placed",
                  watched, old_frame);
    fail(text);
    return false;
  }
  int64_t offset = int64_t(watch_take_) - int64_t(vsync_cycle_);
  bool expect_report = offset < 0;
  if (watch_reported_ != expect_report) {
    std::snprintf(text, sizeof(text), "first beat of old line %u taken at vsync%+lld %s",
                  watched, (long long)offset, watch_reported_ ? "reported" : "not reported");
    fail(text);
  }
  if (zero_take_ == kNever || !zero_reported_) {
    fail("first beat of line 0 of the next frame not reported");
  }
  std::printf("rob: line %u of frame %u first beat at vsync%+lld, report expected %s, seen %s, "
              "line 0 of frame %u reported %s\n",
              watched, old_frame, (long long)offset, expect_report ? "yes" : "no",
              watch_reported_ ? "yes" : "no", old_frame + 1, zero_reported_ ? "yes" : "no");
  return true;
}

// Old lines held across two frame starts that are not early. Line 6 of an
// 8-line frame is held with left beats to go and line 7 waits behind it.
// tready stays low through the whole next frame, whose starts are all
// ignored, and rises rise cycles after the vsync of the frame after that,
// which has the parity of the old frame. With incomplete the last write of
// band 1 never comes, so line 7 is black. Either way the old lines abandon
// no band, line 7's first beat is not reported, and the frame after is
// sent exactly.
void RobTest::two_frames_case(bool incomplete, int left, int rise) {
  watch_take_ = kNever;
  watch_reported_ = false;
  watch_black_ = false;
  watch_seen_ = false;
  vsync_cycle_ = kNever;
  uint64_t abandons_before = abandons_;
  uint32_t old_frame = frame_ + 1;

  FrameSetup first = directed_setup(64);
  first.height = 8;
  first.old_line = true;
  first.old_left = left;
  first.old_rise = kHoldThrough;
  first.hold_band = incomplete ? 1 : -1;
  run_frame(first, false);

  FrameSetup through = directed_setup(64);
  through.height = 8;
  through.held_through = true;
  through.old_rise = rise;
  through.expect_clean = true;
  run_frame(through, false);

  FrameSetup next = directed_setup(64);
  next.expect_clean = true;
  run_frame(next, false);
  uint64_t last_vsync = vsync_cycle_;
  ready_force_ = -1;
  ready_low_until_ = 0;
  watch_line_ = kNoLine;

  char text[200];
  if (!watch_seen_ || watch_take_ == kNever || last_vsync == kNever) {
    std::snprintf(text, sizeof(text), "line 7 of frame %u never sent or the vsync never placed",
                  old_frame);
    fail(text);
    return;
  }
  int64_t offset = int64_t(watch_take_) - int64_t(last_vsync);
  if (offset < rise) fail("first beat of old line 7 taken before the tready rise");
  if (watch_reported_) fail("first beat of old line 7 reported to the sequencer");
  if (watch_black_ != incomplete) {
    fail(incomplete ? "old line 7 of an incomplete band sent with data"
                    : "old line 7 of a complete band sent black");
  }
  if (abandons_ != abandons_before) fail("abandonment while old lines were held");

  // With three buffers the new frame's band 1 claims a buffer while the old
  // frame's band 1 still holds its own with the same parity
  auto claim = claimed_.find(1);
  bool claimed = claim != claimed_.end();
  int64_t claim_offset = claimed ? int64_t(claim->second) - int64_t(last_vsync) : 0;
  if (kBuffers > 2 && incomplete && rise > 100 && (!claimed || claim_offset >= rise)) {
    fail("band 1 of the last frame not claimed while the old band 1 held its buffer");
  }
  std::printf("rob: line 7 of frame %u first beat at vsync%+lld %s, reported %s, band 1 of "
              "frame %u %s at vsync%+lld, %llu abandonments\n",
              old_frame, (long long)offset, watch_black_ ? "black" : "with data",
              watch_reported_ ? "yes" : "no", old_frame + 2, claimed ? "claimed" : "not claimed",
              (long long)claim_offset, (unsigned long long)(abandons_ - abandons_before));
}

// Each case runs from a reset, so that a failure stays with its case
int RobTest::run_directed() {
  top_->clk = 0;
  top_->rst_n = 0;
  clear_pulses();
  top_->vid_tready = 0;
  top_->filter_rob_write_valid = 0;
  top_->walk_rob_band_start = 0;
  top_->eval();
  int cases = 0;
  int failed = 0;

  auto finish_case = [&](uint32_t watched, int start_errors, bool seen_sent) {
    ++cases;
    bool pass = errors_ == start_errors;
    failed += pass ? 0 : 1;
    std::printf("rob: line %u expected %s, seen %s: %s\n", watched,
                watch_expect_sent_ ? "sent" : "not sent", seen_sent ? "sent" : "not sent",
                pass ? "PASS" : "FAIL");
  };

  if (line_overrun_) {
    for (int left = 1; left <= 4; ++left) {
      int start_errors = errors_;
      print_base_ = errors_;
      do_reset();
      std::printf("rob: line overrun, line %u held with %d beats left when lines %u and %u start\n",
                  kHeldLine, left, kHeldLine + 1, kHeldLine + 2);
      run_frame(directed_setup(16 * kPix), false);
      FrameSetup setup = directed_setup(16 * kPix);
      setup.overrun_left = left;
      setup.expect_clean = true;
      run_frame(setup, false);
      watch_line_ = kNoLine;
      run_frame(directed_setup(16 * kPix), false);
      finish_case(kHeldLine + 2, start_errors, watch_seen_);
    }
  }

  if (vsync_at_last_beat_) {
    for (int left : {1, 8}) {
      for (int offset = -3; offset <= 2; ++offset) {
        int start_errors = errors_;
        print_base_ = errors_;
        do_reset();
        std::printf("rob: vsync at last beat, line %u held with %d beats left, line %u "
                    "waiting, early vsync at L%+d\n",
                    kHeldLine, left, kHeldLine + 1, offset);
        run_frame(directed_setup(64), false);
        FrameSetup setup = directed_setup(64);
        setup.vsync_sweep = true;
        setup.sweep_left = left;
        setup.sweep_offset = offset;
        run_frame(setup, false);
        run_frame(directed_setup(64), false);
        ready_force_ = -1;
        ready_low_until_ = 0;
        // The held line's last beat is taken in its planned cycle, else the
        // vsync did not land where the case places it
        if (held_end_cycle_ == kNever ||
            int64_t(sweep_vsync_) - int64_t(held_end_cycle_) != offset) {
          char text[160];
          std::snprintf(text, sizeof(text), "vsync at cycle %llu, held line's last beat at %llu",
                        (unsigned long long)sweep_vsync_, (unsigned long long)held_end_cycle_);
          fail(text);
        }
        finish_case(kHeldLine + 1, start_errors, watch_seen_);
      }
    }
  }

  // Old line across a vsync that is not early. The rise sweep places the
  // old line's take after the frame start, as the held line then ends after
  // it, and with the first beat offered it places that beat's take around
  // the frame start cycle.
  struct OldCase {
    bool offered;
    int left;
    int rise;
  };
  std::set<int64_t> old_offsets;
  bool old_taken_late = false;
  if (old_frame_first_beat_) {
    std::vector<OldCase> sweep;
    for (int left : {1, 8}) {
      for (int rise : {-3, 0, 3, 30}) sweep.push_back({false, left, rise});
    }
    for (int rise = -2; rise <= 2; ++rise) sweep.push_back({true, 1, rise});
    for (const OldCase& old : sweep) {
      int start_errors = errors_;
      print_base_ = errors_;
      do_reset();
      std::printf("rob: old line across a vsync, line 6 held with %d beats left, line 7 "
                  "waiting%s, tready rise at vsync%+d\n",
                  old.left, old.offered ? " with its first beat offered" : "", old.rise);
      run_frame(directed_setup(64), false);
      FrameSetup setup = directed_setup(64);
      setup.height = 8;
      setup.old_line = true;
      setup.old_left = old.left;
      setup.old_rise = old.rise;
      setup.old_first_offered = old.offered;
      bool placed = old_line_case(setup, 7);
      if (old.offered && placed && int64_t(watch_take_) - int64_t(vsync_cycle_) != old.rise) {
        fail("first beat of the old line not taken at the tready rise");
      }
      if (placed) old_offsets.insert(int64_t(watch_take_) - int64_t(vsync_cycle_));
      if (held_end_cycle_ != kNever && held_end_cycle_ >= vsync_cycle_) old_taken_late = true;
      ++cases;
      failed += errors_ == start_errors ? 0 : 1;
    }
    if (!old_taken_late || !old_offsets.count(-1) || !old_offsets.count(0) ||
        !old_offsets.count(1)) {
      fail("no old line taken after the frame start, or no first beat taken one cycle before, "
           "at or one cycle after it");
    }
  }

  // Early vsync while the first beat of the line being sent waits. The rise
  // places that beat's take around the frame start cycle.
  if (early_old_first_beat_) {
    for (int rise : {-2, -1, 0, 1, 2, 30}) {
      int start_errors = errors_;
      print_base_ = errors_;
      do_reset();
      std::printf("rob: early vsync with the first beat of line %u waiting, tready rise at "
                  "vsync%+d\n",
                  kHeldLine, rise);
      run_frame(directed_setup(64), false);
      FrameSetup setup = directed_setup(64);
      setup.old_line_early = true;
      setup.old_rise = rise;
      bool placed = old_line_case(setup, kHeldLine);
      if (placed && int64_t(watch_take_) - int64_t(vsync_cycle_) != rise) {
        fail("first beat of the old line not taken at the tready rise");
      }
      ++cases;
      failed += errors_ == start_errors ? 0 : 1;
    }
  }

  // Old lines held across two frame starts that are not early
  if (two_frames_held_) {
    for (bool incomplete : {false, true}) {
      for (int left : {1, 8}) {
        for (int rise : {30, 150}) {
          int start_errors = errors_;
          print_base_ = errors_;
          do_reset();
          std::printf("rob: two frame starts, line 6 held with %d beats left, line 7 waiting, "
                      "band 1 %s, tready rise at vsync%+d of the second frame after\n",
                      left, incomplete ? "incomplete" : "complete", rise);
          run_frame(directed_setup(64), false);
          two_frames_case(incomplete, left, rise);
          ++cases;
          failed += errors_ == start_errors ? 0 : 1;
        }
      }
    }
  }

  std::printf("rob: %d directed cases, %d failed\n", cases, failed);
  if (cases == 0) fail("no directed case selected");
  top_->final();
  if (context_->gotError()) fail("checker reported an error at the end of the run");
  return errors_ == 0 ? 0 : 1;
}

int RobTest::run(int frames) {
  top_->clk = 0;
  top_->rst_n = 0;
  clear_pulses();
  top_->vid_tready = 0;
  top_->filter_rob_write_valid = 0;
  top_->walk_rob_band_start = 0;
  top_->eval();
  do_reset();
  resets_ = 0;

  bool clean_next = false;
  for (int frame = 0; frame < frames; ++frame) {
    FrameSetup setup{};
    setup.width = 16 * (1 + rand(6));
    setup.height = 4 * (2 + rand(5));
    uint32_t beats = setup.width / kPix;
    setup.line_period = beats + 4 + rand(beats);
    calm(setup);
    setup.hold_band = -1;
    setup.drop_last = false;
    setup.end_waiting = false;
    setup.expect_clean = false;
    setup.end_waiting_last = false;
    setup.vsync_take = false;
    setup.overrun_left = 0;
    setup.vsync_sweep = false;

    // Directed frames first, then random mixes
    switch (frame) {
      case 0: break;
      case 1: setup.ready_pct = 60; break;
      case 2: setup.render_pct = 15; break;                      // late bands
      case 3: setup.render_delay = setup.line_period * 9; break;  // abandonment
      case 4: setup.buffer = false; break;
      case 5: setup.enable = false; break;
      case 6: setup.short_period_pct = 40; setup.ready_pct = 70; break;
      case 7: setup.early_after = int(setup.height / 2); break;
      case 8: setup.burst = true; break;
      case 9: setup.early_after = 1; break;
      case 10: setup.early_after = int(setup.height / 2); setup.ready_pct = 10; break;  // line stalled
      case 13:
      case 14:
      case 15:
        // An ignored last line start, then a vsync behind a waiting line
        // that is not its band's last, then a frame after it. Every band
        // renders in time, so no line of these frames may be black.
        // The two frames across the vsync differ in width
        setup.height = 24;
        setup.width = frame == 14 ? 32 : 64;
        setup.line_period = 2 * setup.width / kPix + 16;
        setup.burst = frame != 15;
        setup.drop_last = frame != 15;
        setup.end_waiting = frame == 14;
        setup.expect_clean = true;
        break;
      case 16:
        // An ignored last line start of a band that is still rendering
        setup.height = 16;
        setup.width = 64;
        setup.line_period = 64 / kPix + 8;
        setup.burst = true;
        setup.drop_last = true;
        setup.render_delay = 1000 + setup.line_period * 8;
        break;
      case 11:
      case 12:
        // With three buffers band b+2 holds one when b and b+1 are abandoned
        if (kBuffers > 2) {
          setup.height = 24;
          setup.hold_band = int(frame - 10);
          break;
        }
        [[fallthrough]];
      default:
        setup.ready_pct = 50 + rand(51);
        setup.render_pct = chance(70) ? 100 : 10 + rand(60);
        setup.render_delay = chance(20) ? rand(setup.line_period * 10) : 0;
        setup.short_period_pct = chance(30) ? rand(40) : 0;
        setup.buffer = chance(90);
        setup.enable = chance(92);
        setup.early_after = chance(10) ? int(rand(setup.height)) : -1;
        setup.burst = chance(10);
        break;
    }
    // The late frame that ends with its last line waiting, then a frame
    // whose bands are all in time
    bool late_end = end_waiting_last_late_ && frame > 16 && !clean_next && chance(25);
    if (late_end) {
      setup.enable = true;
      setup.buffer = true;
      setup.burst = false;
      setup.early_after = -1;
      setup.render_pct = 100;
      setup.render_delay = 1000 + setup.line_period * 8;
      setup.end_waiting_last = true;
    } else if (clean_next) {
      calm(setup);
      setup.expect_clean = true;
    }
    if (early_vsync_at_take_ && frame > 16 && !late_end && !clean_next && chance(30)) {
      setup.enable = true;
      setup.ready_pct = 100;
      setup.early_after = int(1 + rand(setup.height - 3));
      setup.vsync_take = true;
      setup.burst = false;
    }
    bool reset_inside = frame >= 10 && chance(8) && (frame < 13 || frame > 16) && !late_end &&
                        !clean_next;
    clean_next = late_end;
    if (drop_last_ && setup.burst && frame > 16) {
      setup.drop_last = true;
      if (chance(50)) setup.height = 8;
    }
    setup.burst_line = setup.end_waiting ? int(setup.height) - 3 : setup.drop_last ? 1 : 0;
    run_frame(setup, reset_inside);
    if (errors_ > 10) break;
  }

  std::printf("rob: %llu lines checked, %llu with data, %llu black, %llu dropped starts, %llu abandonments, "
              "%llu resets, %llu cycles\n",
              (unsigned long long)lines_checked_, (unsigned long long)data_lines_,
              (unsigned long long)black_lines_, (unsigned long long)dropped_lines_,
              (unsigned long long)abandons_, (unsigned long long)resets_, (unsigned long long)cycle_);
  std::printf("rob: %u band buffers, %llu claims with band b-2 incomplete, %llu abandonments with "
              "band b+2 holding a buffer, %llu data lines of such kept bands\n",
              kBuffers, (unsigned long long)deep_claims_, (unsigned long long)kept_abandons_,
              (unsigned long long)kept_data_lines_);
  if (data_lines_ == 0 || black_lines_ == 0 || abandons_ == 0 || dropped_lines_ == 0) {
    fail("a line kind or event was never exercised");
  }
  if (kBuffers > 2 && (deep_claims_ == 0 || kept_abandons_ == 0 || kept_data_lines_ == 0)) {
    fail("no claim two bands ahead or no abandonment with band b+2 holding a buffer");
  }
  if (drop_last_) {
    std::printf("rob: %llu last lines of a band left unsent\n", (unsigned long long)dropped_last_);
    if (dropped_last_ == 0) fail("no last line left unsent");
  }
  if (end_waiting_last_late_) {
    std::printf("rob: %llu late frames ended with their last line waiting\n",
                (unsigned long long)end_waiting_last_frames_);
    if (end_waiting_last_frames_ == 0) fail("no late frame ended with its last line waiting");
  }
  if (early_vsync_at_take_) {
    std::printf("rob: lines waiting at an early vsync: %llu sent, %llu dropped\n",
                (unsigned long long)vsync_lines_sent_, (unsigned long long)vsync_lines_dropped_);
    if (vsync_lines_sent_ == 0 || vsync_lines_dropped_ == 0) {
      fail("no line waiting at an early vsync was both sent and dropped");
    }
  }
  std::printf("rob: %llu first beats reported, %llu first beats of old-frame lines not reported\n",
              (unsigned long long)first_beats_reported_, (unsigned long long)old_first_beats_);
  std::printf("rob: free flag checked on %llu cycles, %llu buffers of ended bands freed, %llu "
              "frames ended with lines waiting, %llu frames checked for no black line\n",
              (unsigned long long)free_checks_, (unsigned long long)ended_frees_,
              (unsigned long long)end_waiting_frames_, (unsigned long long)clean_frames_);
  std::printf("rob: %llu ignored last line starts of an incomplete band abandoned it, %llu of a "
              "complete band did not\n",
              (unsigned long long)ignored_abandons_, (unsigned long long)ignored_kept_);
  if (free_checks_ == 0 || ended_frees_ == 0 || end_waiting_frames_ == 0 || clean_frames_ < 2 ||
      ignored_abandons_ == 0 || ignored_kept_ == 0) {
    fail("the release of an ended band, a frame with no black line or an ignored last line start "
         "was never checked");
  }
  if (kBuffers == 2 && (deep_claims_ != 0 || kept_abandons_ != 0)) {
    fail("band b+2 held a buffer with two buffers");
  }

  // The checker's end-of-run counts, a missed required case is an error
  top_->final();
  if (context_->gotError()) fail("checker reported an error at the end of the run");
  return errors_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int frames = 60;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));
  arg = Verilated::commandArgsPlusMatch("frames=");
  if (arg && *arg) frames = std::atoi(arg + 8);

  auto test = std::make_unique<RobTest>(seed);
  test->args(argc, argv);
  arg = Verilated::commandArgsPlusMatch("drop_last");
  test->drop_last_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("end_waiting_last_late");
  test->end_waiting_last_late_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("early_vsync_at_take");
  test->early_vsync_at_take_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("line_overrun");
  test->line_overrun_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("vsync_at_last_beat");
  test->vsync_at_last_beat_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("old_frame_first_beat");
  test->old_frame_first_beat_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("early_old_first_beat");
  test->early_old_first_beat_ = arg && *arg;
  arg = Verilated::commandArgsPlusMatch("two_frames_held");
  test->two_frames_held_ = arg && *arg;
  bool directed = test->line_overrun_ || test->vsync_at_last_beat_ ||
                  test->old_frame_first_beat_ || test->early_old_first_beat_ ||
                  test->two_frames_held_;
  int result = directed ? test->run_directed() : test->run(frames);
  std::printf("%s: rob pix_per_clk %d seed %u\n", result == 0 ? "PASS" : "FAIL", kPix, seed);
  return result;
}
