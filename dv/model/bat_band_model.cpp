// =============================================================================
// bat_band_model.cpp: band buffer and line sending reference model
// =============================================================================

#include "bat_band_model.h"

#include <algorithm>

namespace bat {

namespace {

constexpr uint32_t LINE_START_DELAY = 3;
constexpr uint32_t FRAME_START_DELAY = 1;
constexpr uint32_t LATCH_MIN = 9;

}  // namespace

BandModel::BandModel(const BandModelConfig& config) : config_(config) {
  for (Eye& eye : eye_) eye.buffers.assign(config_.band_buffers, Buffer());
}

std::vector<SentLine> BandModel::frame_lines(int eye, uint32_t frame) const {
  std::vector<SentLine> lines;
  for (const SentLine& line : eye_[eye].sent) {
    if (line.frame == frame) lines.push_back(line);
  }
  return lines;
}

void BandModel::count_error(uint64_t cycle) {
  if (error_cycle_ == cycle) return;
  error_cycle_ = cycle;
  ++timing_errors_;
}

// ===========================================================================
// Clock
// ===========================================================================
void BandModel::step(uint64_t cycle, bool vsync, bool line_start, const bool line_end[EYES]) {
  // Last beats taken
  for (int e = 0; e < EYES; ++e) {
    if (line_end[e] && eye_[e].sending.valid) end_line(eye_[e], cycle);
  }

  // Registered frame start
  if (frame_start_due_ == cycle) frame_start(cycle);

  // Waiting lines begin in the cycle after the line ahead was sent, so an
  // early frame start in that cycle drops them first
  for (Eye& eye : eye_) {
    if (eye.pending_begin != cycle) continue;
    eye.pending_begin = NEVER;
    if (!eye.pending.valid) continue;
    Line next = eye.pending;
    eye.pending.valid = false;
    start_line(eye, next, cycle);
  }

  // Line starts as the engine sees them
  while (!delayed_.empty() && delayed_.front().seen == cycle) {
    seen_line_start(delayed_.front(), cycle);
    delayed_.erase(delayed_.begin());
  }

  // Pulses at the port
  if (vsync || line_start) {
    if (vsync) {
      frame_start_due_ = cycle + FRAME_START_DELAY;
      frame_start_early_ = started_ && !last_line_started_;
      vsync_cycle_ = cycle;
      display_line_ = 0;
    } else {
      ++display_line_;
    }

    // For the early vsync test a line has started once its pulse has arrived
    if (display_line_ + 1 == config_.first_active_line + config_.active_height) {
      last_line_started_ = true;
    }
    delayed_.push_back({cycle + LINE_START_DELAY, cycle, display_line_});
  }

  for (Eye& eye : eye_) claim(eye, cycle);

  // LINE_PERIOD takes the new interval after the frame start has read it
  if (vsync || line_start) {
    if (last_pulse_ != NEVER && vsync) frame_period_ = line_period_;
    if (last_pulse_ != NEVER) line_period_ = cycle - last_pulse_;
    last_pulse_ = cycle;
  }
}

// ===========================================================================
// Frame start
// ===========================================================================
void BandModel::frame_start(uint64_t cycle) {
  bool early = frame_start_early_;
  frame_ = frames_++;
  started_ = true;
  last_line_started_ = false;
  frame_vsync_ = vsync_cycle_;
  if (early) {
    ++frame_restarts_;
    count_error(cycle);
  }

  // Latch of each slice by the rule of section 8.3, in slice order
  uint32_t slices = (config_.active_height + config_.slice_lines - 1) / config_.slice_lines;
  slice_ready_.assign(slices, 0);
  uint64_t ready = 0;
  for (uint32_t slice = 0; slice < slices; ++slice) {
    int64_t lead = slice == 0 ? config_.latch_lead0 : config_.latch_lead;
    int64_t offset =
        int64_t(config_.first_active_line + slice * config_.slice_lines) * int64_t(frame_period_) -
        lead;
    uint64_t latch = frame_vsync_ + uint64_t(std::max<int64_t>(LATCH_MIN, offset));
    if (frame_period_ == 0 && slice > 0) latch = 0;
    latch = std::max(latch, ready + 1);
    ready = latch + 1 + config_.homography_cycles;
    slice_ready_[slice] = ready;
  }

  for (Eye& eye : eye_) {
    if (early) {
      // Every buffer is freed once the line being sent has been read
      eye.pending.valid = false;
      if (eye.sending.valid && eye.sending.from_buffer) {
        eye.free_all_at_line_end = true;
      } else {
        for (int index = 0; index < int(eye.buffers.size()); ++index) release(eye, index);
      }
    } else if (!eye.frames.empty()) {
      // Every band of the old frame ends
      std::vector<Band>& old_bands = eye.frames.back();
      uint32_t old_frame = uint32_t(eye.frames.size() - 1);
      for (Band& band : old_bands) band.ended = true;
      for (uint32_t b = 0; b < old_bands.size(); ++b) release_if_unread(eye, old_frame, b);
    }
    eye.frames.push_back(std::vector<Band>(bands_per_frame()));
    eye.next_band = 0;
    eye.walker_free = early ? cycle : std::max(eye.walker_free, cycle);
  }
}

// ===========================================================================
// Buffers, section 8.5
// ===========================================================================
void BandModel::release(Eye& eye, int index) {
  Buffer& buffer = eye.buffers[index];
  if (!buffer.held) return;
  buffer.held = false;
  eye.frames[buffer.frame][buffer.band].buffer = -1;
}

// An ended band gives its buffer up once no line of the band waits or reads it
void BandModel::release_if_unread(Eye& eye, uint32_t frame, uint32_t band_index) {
  const Band& band = eye.frames[frame][band_index];
  if (!band.ended || band.buffer < 0) return;
  const Line& pending = eye.pending;
  const Line& sending = eye.sending;
  if (pending.valid && pending.frame == frame && pending.line / 4 == band_index) return;
  if (sending.valid && sending.from_buffer && sending.frame == frame &&
      sending.line / 4 == band_index) {
    return;
  }
  release(eye, band.buffer);
}

// ===========================================================================
// Line starts and ends
// ===========================================================================
void BandModel::seen_line_start(const PortLine& port, uint64_t cycle) {
  if (!started_) return;
  const uint32_t first = config_.first_active_line;
  const uint32_t height = config_.active_height;
  if (port.display_line < first || port.display_line >= first + height) return;
  uint32_t active = port.display_line - first;
  if (active == 0 && port.pulse - frame_vsync_ < config_.frame_lead) count_error(cycle);

  Line line;
  line.valid = true;
  line.frame = frame_;
  line.line = active;
  for (Eye& eye : eye_) {
    if (!eye.sending.valid && !eye.pending.valid) {
      start_line(eye, line, cycle);
      continue;
    }
    count_error(cycle);
    if (!eye.pending.valid) {
      eye.pending = line;
      continue;
    }

    // Ignored for sending, section 8.6. A band's last line ends the band, or
    // abandons it as a sent last line would when the band is late.
    if (!is_last_of_band(active)) continue;
    Band& band = eye.frames[frame_][active / 4];
    bool complete = band.buffer >= 0 && band.complete <= cycle;
    if (!complete && !band.abandoned) {
      abandon(eye, active / 4, cycle);
    } else {
      band.ended = true;
      release_if_unread(eye, frame_, active / 4);
    }
  }
}

void BandModel::start_line(Eye& eye, const Line& line, uint64_t cycle) {
  const uint32_t band_index = line.line / 4;
  Band& band = eye.frames[line.frame][band_index];
  bool ready = band.buffer >= 0 && !band.abandoned && band.complete <= cycle;
  eye.sending = line;
  eye.sending.from_buffer = ready;
  eye.sent.push_back(SentLine{line.frame, line.line, !ready});
  ++eye.counts.lines_sent;
  if (ready) return;

  ++eye.counts.underflow_lines;
  release_if_unread(eye, line.frame, band_index);
  if (is_last_of_band(line.line) && !band.abandoned && line.frame == frame_) {
    abandon(eye, band_index, cycle);
  }
}

void BandModel::end_line(Eye& eye, uint64_t cycle) {
  Line line = eye.sending;
  eye.sending.valid = false;
  if (line.from_buffer && is_last_of_band(line.line)) {
    Band& band = eye.frames[line.frame][line.line / 4];
    if (band.buffer >= 0) release(eye, band.buffer);
  } else {
    release_if_unread(eye, line.frame, line.line / 4);
  }
  if (eye.free_all_at_line_end) {
    eye.free_all_at_line_end = false;
    for (int index = 0; index < int(eye.buffers.size()); ++index) {
      if (eye.buffers[index].frame != frame_) release(eye, index);
    }
  }
  if (eye.pending.valid) eye.pending_begin = cycle + 1;
}

// ===========================================================================
// Abandonment, section 8.5
// ===========================================================================
void BandModel::abandon(Eye& eye, uint32_t band_index, uint64_t cycle) {
  std::vector<Band>& bands = eye.frames[frame_];
  eye.counts.abandoned_bands += 2;
  uint32_t keep = band_index + 2;
  bool keep_claimed = keep < bands.size() && bands[keep].buffer >= 0;
  for (uint32_t b = band_index; b < std::min<size_t>(keep, bands.size()); ++b) {
    bands[b].abandoned = true;
    if (bands[b].buffer >= 0) release(eye, bands[b].buffer);
  }

  // The walker leaves the abandoned bands for band b+2
  eye.walker_free = cycle;
  if (keep_claimed && bands[keep].walk_start > cycle) {
    schedule(eye, keep);
  } else if (keep_claimed) {
    eye.walker_free = bands[keep].walk_end;
  }
  eye.next_band = std::max(eye.next_band, keep);
}

// ===========================================================================
// Claims
// ===========================================================================
int BandModel::free_buffer(const Eye& eye) const {
  for (int index = 0; index < int(eye.buffers.size()); ++index) {
    if (!eye.buffers[index].held) return index;
  }
  return -1;
}

void BandModel::claim(Eye& eye, uint64_t cycle) {
  if (!started_) return;
  std::vector<Band>& bands = eye.frames[frame_];
  while (eye.next_band < bands.size()) {
    int index = free_buffer(eye);
    if (index < 0) return;
    uint32_t band_index = eye.next_band++;
    Buffer& buffer = eye.buffers[index];
    buffer.held = true;
    buffer.frame = frame_;
    buffer.band = band_index;
    Band& band = bands[band_index];
    band.buffer = index;
    band.claimed = cycle;
    schedule(eye, band_index);
    release_if_unread(eye, frame_, band_index);
  }
}

// Walk of 4B clocks after the claim, the slice's homography and the band
// before it, then the fill of its last requests
void BandModel::schedule(Eye& eye, uint32_t band_index) {
  Band& band = eye.frames[frame_][band_index];
  uint32_t slice = band_index * 4 / config_.slice_lines;
  band.walk_start = std::max({band.claimed, slice_ready_[slice], eye.walker_free});
  band.walk_end = band.walk_start + 4ull * config_.line_beats;
  band.complete = band.walk_end + config_.fill_cycles;
  int eye_index = &eye == &eye_[0] ? 0 : 1;
  for (const Hold& hold : holds_) {
    if (hold.eye == eye_index && hold.frame == frame_ && hold.band == band_index) {
      band.complete = std::max(band.complete, hold.release + 1);
    }
  }
  eye.walker_free = band.walk_end;
}

}  // namespace bat
