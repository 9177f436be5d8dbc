// =============================================================================
// bat_axi_mem.cpp: AXI4 read-only memory model
// =============================================================================

#include "bat_axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace bat {

// ===========================================================================
// Backing store
// ===========================================================================
void AxiMem::write(uint64_t addr, const uint8_t* data, size_t bytes) {
  for (size_t i = 0; i < bytes; ++i) {
    uint64_t byte_addr = addr + i;
    auto& page = pages_[byte_addr / PAGE_BYTES];
    if (page.empty()) page.assign(PAGE_BYTES, 0);
    page[byte_addr % PAGE_BYTES] = data[i];
  }
}

uint8_t AxiMem::read8(uint64_t addr) const {
  auto found = pages_.find(addr / PAGE_BYTES);
  if (found == pages_.end()) return 0;
  return found->second[addr % PAGE_BYTES];
}

void AxiMem::read(uint64_t addr, uint8_t* data, size_t bytes) const {
  for (size_t i = 0; i < bytes; ++i) data[i] = read8(addr + i);
}

// ===========================================================================
// Bookkeeping
// ===========================================================================
void AxiMem::violation(const std::string& text) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "axi cycle %llu: ", (unsigned long long)cycle_);
  if (violations_.size() < 64) violations_.push_back(prefix + text);
}

void AxiMem::clear_counts() {
  bursts_ = 0;
  beats_ = 0;
  error_beats_ = 0;
  max_outstanding_ = outstanding_;
  lines_read_.clear();
}

void AxiMem::delay_in_flight(uint64_t until) {
  for (auto& entry : by_id_) {
    for (Burst& burst : entry.second) burst.ready_cycle = std::max(burst.ready_cycle, until);
  }
}

void AxiMem::reset() {
  by_id_.clear();
  active_ = nullptr;
  r_pending_ = false;
  ar_pending_ = false;
  outstanding_ = 0;
}

// ===========================================================================
// Response selection
// ===========================================================================
AxiMem::Burst* AxiMem::pick_burst() {
  // Continue the open burst unless beats may interleave
  if (!config_.interleave && active_ != nullptr && active_->next_beat > 0) return active_;

  std::vector<Burst*> ready;
  Burst* oldest = nullptr;
  for (auto& entry : by_id_) {
    if (entry.second.empty()) continue;
    Burst* head = &entry.second.front();
    if (oldest == nullptr || head->order < oldest->order) oldest = head;
    if (head->ready_cycle <= cycle_) ready.push_back(head);
  }
  if (ready.empty()) return nullptr;
  if (!config_.reorder) {
    return (oldest->ready_cycle <= cycle_) ? oldest : nullptr;
  }
  std::uniform_int_distribution<size_t> pick(0, ready.size() - 1);
  return ready[pick(rng_)];
}

// ===========================================================================
// Drive
// ===========================================================================
void AxiMem::drive(AxiPins& pins) {
  std::uniform_int_distribution<uint32_t> percent(0, 99);
  pins.arready = percent(rng_) >= config_.arstall_percent;
  if (cycle_ >= ar_block_from_ && cycle_ < ar_block_to_) pins.arready = false;

  // Hold a presented beat until it is taken
  if (r_pending_) {
    pins.rvalid = true;
    pins.rid = r_hold_.rid;
    pins.rresp = r_hold_.rresp;
    pins.rlast = r_hold_.rlast;
    std::memcpy(pins.rdata, r_hold_.rdata, BEAT_BYTES);
    return;
  }

  pins.rvalid = false;
  pins.rlast = false;
  pins.rresp = 0;
  pins.rid = 0;
  std::memset(pins.rdata, 0, BEAT_BYTES);
  if (config_.rgap_percent != 0 && percent(rng_) < config_.rgap_percent) return;

  Burst* burst = pick_burst();
  if (burst == nullptr) return;
  active_ = burst;
  uint64_t beat_addr = burst->addr + uint64_t(burst->next_beat) * BEAT_BYTES;
  pins.rvalid = true;
  pins.rid = burst->id;
  pins.rlast = burst->next_beat + 1 == burst->beats;
  bool error = burst->error_resp != 0 &&
               (burst->error_beat < 0 || burst->error_beat == int(burst->next_beat));
  pins.rresp = error ? burst->error_resp : 0;
  read(beat_addr, pins.rdata, BEAT_BYTES);
  r_hold_.rid = pins.rid;
  r_hold_.rresp = pins.rresp;
  r_hold_.rlast = pins.rlast;
  std::memcpy(r_hold_.rdata, pins.rdata, BEAT_BYTES);
  r_pending_ = true;
}

// ===========================================================================
// Sample at the clock edge
// ===========================================================================
void AxiMem::sample(const AxiPins& pins) {
  // AR stability while waiting
  if (ar_pending_) {
    if (!pins.arvalid) {
      violation("ARVALID dropped before ARREADY");
    } else if (pins.araddr != ar_hold_.araddr || pins.arid != ar_hold_.arid ||
               pins.arlen != ar_hold_.arlen) {
      violation("AR payload changed while ARVALID waited");
    }
  }
  ar_pending_ = pins.arvalid && !pins.arready;
  if (ar_pending_) ar_hold_ = pins;
  bool beat_taken = r_pending_ && pins.rready;

  // AR accept
  if (pins.arvalid && pins.arready) {
    uint32_t beats = pins.arlen + 1;
    char text[160];
    if (pins.arburst != 1) {
      std::snprintf(text, sizeof text, "ARBURST %u is not INCR at 0x%llx", pins.arburst,
                    (unsigned long long)pins.araddr);
      violation(text);
    }
    if (pins.arsize != 6) {
      std::snprintf(text, sizeof text, "ARSIZE %u is not 64 bytes at 0x%llx", pins.arsize,
                    (unsigned long long)pins.araddr);
      violation(text);
    }
    if (pins.araddr % BEAT_BYTES != 0) {
      std::snprintf(text, sizeof text, "ARADDR 0x%llx not beat aligned",
                    (unsigned long long)pins.araddr);
      violation(text);
    }
    // A texel read is one or two beats and a mesh burst at most 16 (Interface
    // Specification, sections 6.2 and 10)
    if (beats > 16) {
      std::snprintf(text, sizeof text, "burst at 0x%llx of %u beats, more than 16",
                    (unsigned long long)pins.araddr, beats);
      violation(text);
    }
    if ((pins.araddr % PAGE_BYTES) + uint64_t(beats) * BEAT_BYTES > PAGE_BYTES) {
      std::snprintf(text, sizeof text, "burst at 0x%llx of %u beats crosses 4 KB",
                    (unsigned long long)pins.araddr, beats);
      violation(text);
    }
    Burst burst;
    burst.order = order_++;
    burst.id = pins.arid;
    burst.addr = pins.araddr & ~uint64_t(BEAT_BYTES - 1);
    burst.beats = beats;
    std::uniform_int_distribution<uint32_t> latency(config_.latency_min,
                                                    std::max(config_.latency_min,
                                                             config_.latency_max));
    burst.ready_cycle = cycle_ + latency(rng_);
    if (cycle_ >= stall_from_ && cycle_ < stall_to_) {
      burst.ready_cycle = std::max(burst.ready_cycle, stall_to_);
    }
    uint64_t end = burst.addr + uint64_t(beats) * BEAT_BYTES;
    for (const auto& hold : holds_) {
      bool in_window = cycle_ >= hold.from && cycle_ < hold.until;
      if (in_window && burst.addr < hold.base + hold.size && hold.base < end) {
        burst.ready_cycle = std::max(burst.ready_cycle, hold.until);
        burst.held = true;
      }
    }
    if (burst.held) ++held_bursts_;

    // A later burst of the same ID waits behind a held one, as AXI ordering requires
    for (const auto& earlier : by_id_[pins.arid]) {
      if (earlier.held && earlier.ready_cycle > burst.ready_cycle) {
        ++bursts_behind_hold_;
        break;
      }
    }
    for (auto& range : errors_) {
      if (range.remaining == 0) continue;
      if (burst.addr < range.base + range.size && range.base < end) {
        burst.error_resp = range.resp;
        burst.error_beat = range.beat;
        if (range.remaining > 0) --range.remaining;
        break;
      }
    }
    read_log_.push_back(ReadRecord{cycle_, burst.addr, burst.id, beats, beat_taken});
    by_id_[burst.id].push_back(burst);
    ++bursts_;
    ++outstanding_;
    max_outstanding_ = std::max(max_outstanding_, outstanding_);
  }

  // R accept
  if (r_pending_ && pins.rready) {
    r_pending_ = false;
    Burst* burst = active_;
    uint64_t beat_addr = burst->addr + uint64_t(burst->next_beat) * BEAT_BYTES;
    lines_read_.insert(beat_addr / BEAT_BYTES);
    if (log_beats_) beat_log_.push_back(BeatRecord{cycle_, beat_addr});
    ++beats_;
    if (r_hold_.rresp != 0) ++error_beats_;
    ++burst->next_beat;
    if (burst->next_beat == burst->beats) {
      auto& queue = by_id_[burst->id];
      queue.pop_front();
      if (queue.empty()) by_id_.erase(burst->id);
      active_ = nullptr;
      --outstanding_;
    }
  }

  ++cycle_;
}

}  // namespace bat
