// =============================================================================
// bat_display.cpp: display controller and video sink model
// =============================================================================

#include "bat_display.h"

#include <algorithm>
#include <cstdio>

namespace bat {

void Display::configure(const PanelTiming& timing) {
  timing_ = timing;
  for (int eye = 0; eye < EYES; ++eye) {
    current_[eye].width = timing.active_width;
    current_[eye].height = timing.active_height;
    current_[eye].pixels.assign(size_t(timing.active_width) * timing.active_height, 0);
  }
}

void Display::clear_frame(int eye) {
  Frame& frame = current_[eye];
  frame.lines_received = 0;
  std::fill(frame.pixels.begin(), frame.pixels.end(), 0u);
}

void Display::violation(int eye, const std::string& text) {
  char prefix[64];
  std::snprintf(prefix, sizeof prefix, "display cycle %llu eye %d: ",
                (unsigned long long)cycle_, eye);
  if (violations_.size() < 64) violations_.push_back(prefix + text);
}

void Display::reset_stream_state() {
  for (int eye = 0; eye < EYES; ++eye) {
    in_frame_[eye] = false;
    pulsed_[eye] = false;
    offering_[eye] = false;
    line_in_frame_[eye] = 0;
    beat_in_line_[eye] = 0;
    tokens_[eye] = 0;
    stall_left_[eye] = 0;
  }
}

void Display::clear_history() {
  reset_stream_state();
  vsync_count_ = 0;
  line_ = 0;
  line_cycle_ = 0;
  for (int eye = 0; eye < EYES; ++eye) {
    frames_[eye].clear();
    first_beats_[eye].clear();
    frames_done_[eye] = 0;
  }
}

// ===========================================================================
// Pulses and pull
// ===========================================================================
void Display::drive(bool& vsync, bool& line_start, VideoPins (&video)[EYES]) {
  vsync = false;
  line_start = false;
  if (running_) {
    uint32_t cut = timing_.frame_lines;
    if (force_vsync_) {
      force_vsync_ = false;
      cut = line_;
      line_ = 0;
      line_cycle_ = 0;
    }
    if (line_cycle_ == 0) {
      line_start = true;
      if (line_ == 0) {
        vsync = true;
        line_start = !vsync_alone_;
        ++vsync_count_;
        vsync_cycle_ = cycle_;
        cut_line_ = cut;
        for (int eye = 0; eye < EYES; ++eye) pulsed_[eye] = in_frame_[eye];
      }
    }
  }

  // Pull at the panel rate, with random stall bursts
  rate_acc_ += timing_.rate_num;
  bool token = rate_acc_ >= timing_.rate_den;
  if (token) rate_acc_ -= timing_.rate_den;
  std::uniform_int_distribution<uint32_t> percent(0, 99);
  for (int eye = 0; eye < EYES; ++eye) {
    if (token && tokens_[eye] < 4) ++tokens_[eye];
    if (stall_left_[eye] == 0 && timing_.stall_percent != 0 &&
        percent(rng_) < timing_.stall_percent) {
      std::uniform_int_distribution<uint32_t> length(1, timing_.stall_max);
      stall_left_[eye] = length(rng_);
    }
    bool stalled = stall_left_[eye] != 0;
    if (stalled) --stall_left_[eye];
    video[eye].tready = tokens_[eye] != 0 && !stalled && !hold_;
  }
}

// ===========================================================================
// Framing checks at the clock edge
// ===========================================================================
void Display::sample(const VideoPins (&video)[EYES]) {
  uint32_t beats_per_line = timing_.active_width / timing_.pix_per_clk;
  for (int eye = 0; eye < EYES; ++eye) {
    const VideoPins& pins = video[eye];

    // Idle sideband, checked in every cycle
    if (!pins.tvalid) {
      if ((pins.tuser || pins.tlast) && cycle_ != 0) {
        char text[64];
        std::snprintf(text, sizeof text, "tuser %d, tlast %d while tvalid is low", pins.tuser,
                      pins.tlast);
        violation(eye, text);
      }
      offering_[eye] = false;
      continue;
    }

    // Early offer, judged in the first cycle of the offer. A beat first offered
    // up to the vsync cycle belongs to the frame before, because the frame
    // start acts one cycle later, and it stays that frame's beat however late
    // it is taken.
    const bool new_offer = !offering_[eye];
    if (new_offer) offer_cycle_[eye] = cycle_;
    const bool old_frame = vsync_count_ != 0 && offer_cycle_[eye] <= vsync_cycle_;
    if (new_offer && beat_in_line_[eye] == 0 && !(pulsed_[eye] && !pins.tuser)) {
      uint32_t line = pins.tuser ? 0 : line_in_frame_[eye];
      uint32_t display_line = timing_.first_active_line + line;
      bool early = line_ < display_line || (line_ == display_line && line_cycle_ == 0);
      if (old_frame) early = cut_line_ < display_line;
      if (running_ && early) {
        char text[96];
        std::snprintf(text, sizeof text, "active line %u offered in display line %u cycle %u",
                      line, old_frame ? cut_line_ : line_, old_frame ? 0 : line_cycle_);
        violation(eye, text);
      }
    }
    offering_[eye] = !pins.tready;
    if (!pins.tready) continue;
    --tokens_[eye];
    ++beats_[eye];
    last_beat_cycle_[eye] = cycle_;
    char text[160];

    // Start of frame
    if (pins.tuser) {
      if (beat_in_line_[eye] != 0) {
        std::snprintf(text, sizeof text, "tuser on beat %u of a line", beat_in_line_[eye]);
        violation(eye, text);
      }
      if (in_frame_[eye] && restart_allowed_[eye]) {
        restart_allowed_[eye] = false;
        restarted_[eye] = current_[eye];
        ++restarts_[eye];
      } else if (in_frame_[eye]) {
        std::snprintf(text, sizeof text, "tuser after %u of %u lines", line_in_frame_[eye],
                      timing_.active_height);
        violation(eye, text);
      }
      in_frame_[eye] = true;
      pulsed_[eye] = old_frame;
      line_in_frame_[eye] = 0;
      beat_in_line_[eye] = 0;
      clear_frame(eye);
    } else if (!in_frame_[eye]) {
      violation(eye, "beat outside a frame");
      continue;
    } else if (beat_in_line_[eye] == 0 && line_in_frame_[eye] == 0) {
      violation(eye, "first beat of a frame without tuser");
    }

    // Old frame after the new frame's first active line start
    if (strict_restart_ && pulsed_[eye] && !pins.tuser && line_ >= timing_.first_active_line) {
      std::snprintf(text, sizeof text, "beat of active line %u of the old frame in display line %u",
                    line_in_frame_[eye], line_);
      violation(eye, text);
    }

    // Line may not start until three cycles after its pulse
    if (beat_in_line_[eye] == 0 && !pulsed_[eye]) {
      uint32_t display_line = timing_.first_active_line + line_in_frame_[eye];
      if (line_ < display_line || (line_ == display_line && line_cycle_ < 3)) {
        std::snprintf(text, sizeof text, "active line %u started in display line %u",
                      line_in_frame_[eye], line_);
        violation(eye, text);
      }
    }

    if (beat_in_line_[eye] == 0) {
      first_beats_[eye].push_back(
          LineBeat{frames_done_[eye], line_in_frame_[eye], cycle_, offer_cycle_[eye], pins.tuser});
    }

    // Store pixels
    Frame& frame = current_[eye];
    for (uint32_t p = 0; p < timing_.pix_per_clk; ++p) {
      uint32_t x = beat_in_line_[eye] * timing_.pix_per_clk + p;
      if (x < frame.width && line_in_frame_[eye] < frame.height) {
        frame.pixels[size_t(line_in_frame_[eye]) * frame.width + x] = pins.pixel[p];
      }
    }

    // End of line
    bool last_beat = beat_in_line_[eye] + 1 == beats_per_line;
    if (pins.tlast != last_beat) {
      std::snprintf(text, sizeof text, "tlast %d on beat %u of %u in line %u", pins.tlast,
                    beat_in_line_[eye], beats_per_line, line_in_frame_[eye]);
      violation(eye, text);
    }
    if (pins.tlast || last_beat) {
      beat_in_line_[eye] = 0;
      ++line_in_frame_[eye];
      frame.lines_received = line_in_frame_[eye];
      if (line_in_frame_[eye] == timing_.active_height) {
        last_frame_[eye] = frame;
        if (keep_frames_) frames_[eye].push_back(frame);
        ++frames_done_[eye];
        in_frame_[eye] = false;
        clear_frame(eye);
      }
    } else {
      ++beat_in_line_[eye];
    }
  }

  // Display counters
  if (running_) {
    if (++line_cycle_ == timing_.line_cycles) {
      line_cycle_ = 0;
      if (++line_ == timing_.frame_lines) line_ = 0;
    }
  }
  ++cycle_;
}

}  // namespace bat
