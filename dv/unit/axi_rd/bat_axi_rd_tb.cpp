// =============================================================================
// bat_axi_rd_tb.cpp: AXI read master and fill path test
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

constexpr int kEyes = 2;
constexpr int kTexels = 16;
constexpr int kChannels = 3;
constexpr int kBeatBytes = 64;
constexpr int kBeatWords = kBeatBytes / 4;
constexpr int kSlots = 8192;
constexpr int kRings = 4;
constexpr int kMeshRegions = 8;
constexpr int kMeshRegionBeats = 16;
constexpr int kIds = 256;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespExOkay = 1;
constexpr uint32_t kRespSlvErr = 2;
constexpr uint32_t kRespDecErr = 3;
constexpr uint32_t kFormatHalf = BAT_FMT_RGBA16F;
constexpr uint64_t kEyeBase[kEyes] = {0x1234000000ull, 0xAB00000000ull};
constexpr uint64_t kMeshBase[kEyes] = {0x00C0000000ull, 0xF000000000ull};
constexpr int kMaxReports = 12;
constexpr uint32_t kIssueSlack = 8;

// ===========================================================================
// Port access
// ===========================================================================
template <typename Wide>
uint64_t wide_get(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= uint64_t((wide[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

template <typename Wide>
void wide_set(Wide& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

template <typename Scalar>
uint64_t field(Scalar value, int lsb, int width) {
  return (uint64_t(value) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <typename Scalar>
void set_field(Scalar& target, int lsb, int width, uint64_t value) {
  uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  uint64_t word = uint64_t(target);
  word = (word & ~mask) | ((value << lsb) & mask);
  target = static_cast<Scalar>(word);
}

// ===========================================================================
// Memory image
// ===========================================================================
// Every 16-bit word is a function of its address. One in four is taken from a
// list of half-float values at the edges of the conversion table.
constexpr uint16_t kSpecialHalves[] = {
    0x0000, 0x0001, 0x007F, 0x0080, 0x0081, 0x00FF, 0x0180, 0x03FF, 0x0400, 0x0401, 0x07FF,
    0x1C00, 0x1E00, 0x2000, 0x23FF, 0x2400, 0x27FF, 0x3800, 0x3BFF, 0x3C00, 0x3C01, 0x7BFF,
    0x7C00, 0x7C01, 0x7E00, 0x7FFF, 0x8000, 0x8001, 0xBC00, 0xFC00, 0xFFFF, 0x3555};

class Memory {
 public:
  explicit Memory(uint64_t seed) : salt_(seed * 0x9E3779B97F4A7C15ull + 1) {}

  uint16_t half(uint64_t addr) const {
    uint64_t hash = mix((addr >> 1) ^ salt_);
    if ((hash & 3) == 0) {
      return kSpecialHalves[(hash >> 2) % (sizeof(kSpecialHalves) / sizeof(kSpecialHalves[0]))];
    }
    return static_cast<uint16_t>(hash >> 24);
  }

  uint8_t byte(uint64_t addr) const {
    uint16_t value = half(addr);
    return (addr & 1) ? uint8_t(value >> 8) : uint8_t(value);
  }

  void read(uint64_t addr, uint8_t* data, size_t bytes) const {
    for (size_t index = 0; index < bytes; ++index) data[index] = byte(addr + index);
  }

 private:
  static uint64_t mix(uint64_t value) {
    value ^= value >> 33;
    value *= 0xFF51AFD7ED558CCDull;
    value ^= value >> 33;
    value *= 0xC4CEB9FE1A85EC53ull;
    value ^= value >> 33;
    return value;
  }
  uint64_t salt_;
};

// ===========================================================================
// Reads and bursts
// ===========================================================================
struct Request {
  bool mesh = false;
  int eye = 0;
  uint64_t addr = 0;
  uint32_t beats = 1;
  bool two_beats = false;
  uint32_t slot = 0;
  uint32_t seq = 0;
  uint32_t format = 0;
  uint32_t ring = 0;
  uint32_t first_beat = 0;
  bool granted = false;
  bool issued = false;
  std::vector<uint32_t> resp;
  uint32_t outputs = 0;
};

struct Burst {
  uint32_t id = 0;
  uint64_t order = 0;
  uint64_t ready_cycle = 0;
  uint32_t next_beat = 0;
  Request* request = nullptr;
};

struct Phase {
  std::string name;
  uint64_t cycles = 2000;
  uint32_t miss_percent[kEyes] = {50, 50};
  uint32_t mesh_percent[kEyes] = {5, 5};
  uint32_t format[kEyes] = {0, 0};
  bool churn_formats = false;
  uint32_t arstall_percent = 20;
  uint32_t latency_min = 20;
  uint32_t latency_max = 200;
  uint32_t rgap_percent = 10;
  bool interleave = true;
  bool reorder = true;
  uint32_t error_permille = 0;
  int64_t reset_at = -1;
  bool expect_full = false;
};

struct Coverage {
  uint64_t fills[4] = {};
  uint64_t half_error_first = 0;
  uint64_t half_error_second = 0;
  uint64_t half_error_both = 0;
  uint64_t word_errors = 0;
  uint64_t mesh_beats = 0;
  uint64_t mesh_errors = 0;
  uint64_t interleaved_beats = 0;
  uint64_t reordered_bursts = 0;
  uint64_t shared_id_issues = 0;
  uint64_t both_mesh_waiting = 0;
  uint64_t both_miss_waiting = 0;
  uint64_t mid_traffic_resets = 0;
};

// ===========================================================================
// Bench
// ===========================================================================
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, uint32_t outstanding, uint32_t select)
      : context_(context), top_(new Vtb{context}), rng_(seed), memory_(seed),
        outstanding_(outstanding) {
    top_->dut_select = select;
    reads_per_id_ = outstanding > kIds ? outstanding / kIds : 1;
    for (int eye = 0; eye < kEyes; ++eye) {
      border_[eye] = uint32_t(rng_()) & 0x3FFFFFFF;
      set_field(top_->eye_border, 30 * eye, 30, border_[eye]);
    }
  }

  ~Bench() { finish(); }

  // Runs the final blocks once, so the checkers' end-of-run checks count
  void finish() {
    if (finished_) return;
    finished_ = true;
    top_->final();
  }

  // =========================================================================
  // Reset
  // =========================================================================
  void reset(uint32_t cycles) {
    top_->rst_n = 0;
    for (uint32_t cycle = 0; cycle < cycles; ++cycle) {
      drive_idle();
      top_->clk = 0;
      context_->timeInc(1);
      top_->eval();
      // The first cycle of a reset from time zero has seen no reset edge yet
      if (cycle > 0) check_reset_outputs();
      top_->clk = 1;
      context_->timeInc(1);
      top_->eval();
      ++cycle_;
    }
    drop_everything();
    top_->rst_n = 1;
  }

  // =========================================================================
  // One phase: traffic for a while, then drain
  // =========================================================================
  void run_phase(const Phase& phase) {
    phase_ = phase;
    max_in_flight_ = 0;
    full_after_ = 0;
    for (int eye = 0; eye < kEyes; ++eye) set_format(eye, phase.format[eye]);
    uint64_t start = cycle_;
    phase_start_ = cycle_;
    while (cycle_ - start < phase.cycles && !failed_hard()) {
      if (phase.reset_at >= 0 && cycle_ - start == uint64_t(phase.reset_at)) {
        if (in_flight_ == 0) report("reset phase had no reads in flight at the reset");
        ++coverage_.mid_traffic_resets;
        reset(4);
      }
      step(true);
    }
    uint64_t drain_limit = cycle_ + 20000 + 8ull * phase.latency_max;
    while (!idle() && cycle_ < drain_limit && !failed_hard()) step(false);
    if (!idle()) {
      report("watchdog: phase " + phase.name + " did not drain, " + std::to_string(in_flight_) +
             " bursts in flight, " + std::to_string(pending_count()) + " reads pending");
      watchdog_ = true;
    }
    if (phase.expect_full && max_in_flight_ != outstanding_) {
      report("phase " + phase.name + " reached " + std::to_string(max_in_flight_) +
             " reads in flight, expected " + std::to_string(outstanding_));
    }
    // One read per clock from the start of the phase, a few cycles of pipeline
    if (phase.expect_full && full_after_ > outstanding_ + kIssueSlack) {
      report("tracker filled after " + std::to_string(full_after_) + " cycles, expected at most " +
             std::to_string(outstanding_ + kIssueSlack));
    }
    std::printf("phase %-10s done at cycle %llu, peak %u reads in flight", phase.name.c_str(),
                (unsigned long long)cycle_, max_in_flight_);
    if (full_after_) std::printf(", full after %llu cycles", (unsigned long long)full_after_);
    std::printf("\n");
  }

  bool failed_hard() const { return watchdog_ || errors_ > 1000; }
  uint64_t errors() const { return errors_; }
  uint64_t cycles() const { return cycle_; }
  const Coverage& coverage() const { return coverage_; }
  uint64_t completed() const { return completed_; }

  void report(const std::string& text) {
    if (errors_ < kMaxReports) {
      std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    }
    ++errors_;
  }

 private:
  // =========================================================================
  // Requesters
  // =========================================================================
  void set_format(int eye, uint32_t format) {
    format_[eye] = format;
    set_field(top_->eye_format, 2 * eye, 2, format);
  }

  Request* new_miss(int eye) {
    bool two = format_[eye] == kFormatHalf;
    uint32_t slot = 0;
    for (int attempt = 0;; ++attempt) {
      slot = uint32_t(rng_() % kSlots);
      if (!texel_pending_[eye].count(slot)) break;
      if (attempt > 64) return nullptr;
    }
    auto request = std::make_unique<Request>();
    request->eye = eye;
    request->two_beats = two;
    request->beats = two ? 2 : 1;
    request->slot = slot;
    request->seq = next_seq_[eye]++ & 0xFFFF;
    uint64_t unit = two ? 128 : 64;
    request->addr = kEyeBase[eye] + (rng_() % (1u << 20)) * unit;
    Request* raw = request.get();
    texel_pending_[eye][slot] = raw;
    requests_.push_back(std::move(request));
    return raw;
  }

  Request* new_mesh(int eye) {
    std::vector<uint32_t> free_keys;
    for (uint32_t key = 0; key < kRings * kMeshRegions; ++key) {
      if (!mesh_pending_[eye].count(key)) free_keys.push_back(key);
    }
    if (free_keys.empty()) return nullptr;
    uint32_t key = free_keys[rng_() % free_keys.size()];
    auto request = std::make_unique<Request>();
    request->mesh = true;
    request->eye = eye;
    request->ring = key / kMeshRegions;
    request->first_beat = (key % kMeshRegions) * kMeshRegionBeats;
    uint32_t page_beat = uint32_t(rng_() % 64);
    uint32_t room = 64 - page_beat;
    request->beats = 1 + uint32_t(rng_() % std::min<uint32_t>(16, room));
    request->addr = kMeshBase[eye] + (rng_() % 4096) * 4096 + page_beat * kBeatBytes;
    Request* raw = request.get();
    mesh_pending_[eye][key] = raw;
    requests_.push_back(std::move(request));
    return raw;
  }

  void drive_requesters(bool generate) {
    for (int eye = 0; eye < kEyes; ++eye) {
      if (!miss_current_[eye] && generate && rng_() % 100 < phase_.miss_percent[eye]) {
        miss_current_[eye] = new_miss(eye);
      }
      if (!mesh_current_[eye] && generate && rng_() % 100 < phase_.mesh_percent[eye]) {
        mesh_current_[eye] = new_mesh(eye);
      }
      Request* miss = miss_current_[eye];
      set_field(top_->miss_valid, eye, 1, miss != nullptr);
      if (miss) {
        wide_set(top_->miss_addr, 40 * eye, 40, miss->addr);
        set_field(top_->miss_two_beats, eye, 1, miss->two_beats);
        set_field(top_->miss_slot, 13 * eye, 13, miss->slot);
        set_field(top_->miss_seq, 16 * eye, 16, miss->seq);
      } else {
        // Idle payload changes freely
        wide_set(top_->miss_addr, 40 * eye, 40, rng_() & 0xFFFFFFFFFFull);
        set_field(top_->miss_slot, 13 * eye, 13, rng_());
      }
      Request* mesh = mesh_current_[eye];
      set_field(top_->mesh_valid, eye, 1, mesh != nullptr);
      if (mesh) {
        wide_set(top_->mesh_addr, 40 * eye, 40, mesh->addr);
        set_field(top_->mesh_len, 8 * eye, 8, mesh->beats - 1);
        set_field(top_->mesh_ring_slot, 2 * eye, 2, mesh->ring);
        set_field(top_->mesh_first_beat, 7 * eye, 7, mesh->first_beat);
      }
    }
    if (phase_.churn_formats) {
      // Only one-beat formats, so a tile's burst length never changes
      for (int eye = 0; eye < kEyes; ++eye) set_format(eye, uint32_t(rng_() % 3));
    }
  }

  // =========================================================================
  // Memory side
  // =========================================================================
  void drive_memory() {
    top_->axi_arready = (rng_() % 100) >= phase_.arstall_percent;
    if (!r_held_) choose_beat();
    top_->axi_rvalid = r_held_;
    if (r_held_) {
      Burst& burst = by_id_[r_id_].front();
      Request* request = burst.request;
      uint8_t data[kBeatBytes];
      memory_.read(request->addr + uint64_t(burst.next_beat) * kBeatBytes, data, kBeatBytes);
      for (int word = 0; word < kBeatWords; ++word) {
        top_->axi_rdata[word] = uint32_t(data[4 * word]) | uint32_t(data[4 * word + 1]) << 8 |
                                uint32_t(data[4 * word + 2]) << 16 |
                                uint32_t(data[4 * word + 3]) << 24;
      }
      top_->axi_rid = r_id_;
      top_->axi_rresp = request->resp[burst.next_beat];
      top_->axi_rlast = burst.next_beat + 1 == request->beats;
    } else {
      top_->axi_rid = uint32_t(rng_());
      top_->axi_rlast = rng_() & 1;
    }
  }

  void choose_beat() {
    if (rng_() % 100 < phase_.rgap_percent) return;
    bool continuing = r_active_ && !by_id_[r_active_id_].empty() &&
                      by_id_[r_active_id_].front().next_beat != 0;
    if (continuing && !phase_.interleave) {
      r_id_ = r_active_id_;
      r_held_ = true;
      return;
    }
    std::vector<uint32_t> ready;
    uint64_t oldest_order = ~0ull;
    uint32_t oldest_id = 0;
    for (auto& entry : by_id_) {
      if (entry.second.empty()) continue;
      const Burst& front = entry.second.front();
      if (front.ready_cycle > cycle_) continue;
      ready.push_back(entry.first);
      if (front.order < oldest_order) {
        oldest_order = front.order;
        oldest_id = entry.first;
      }
    }
    if (ready.empty()) return;
    uint32_t id = phase_.reorder ? ready[rng_() % ready.size()] : oldest_id;
    if (continuing && id != r_active_id_) ++coverage_.interleaved_beats;
    if (by_id_[id].front().order != oldest_order && by_id_[id].front().next_beat == 0) {
      ++coverage_.reordered_bursts;
    }
    r_id_ = id;
    r_held_ = true;
  }

  void accept_ar() {
    if (grant_queue_.empty()) {
      report("read address with no granted request");
      return;
    }
    Request* request = grant_queue_.front();
    grant_queue_.pop_front();
    uint64_t addr = top_->axi_araddr;
    uint32_t id = top_->axi_arid;
    if (addr != request->addr || top_->axi_arlen + 1 != request->beats) {
      char text[160];
      std::snprintf(text, sizeof(text), "AR addr 0x%010llx len %u, expected 0x%010llx len %u",
                    (unsigned long long)addr, top_->axi_arlen, (unsigned long long)request->addr,
                    request->beats - 1);
      report(text);
    }
    if (top_->axi_arsize != 6 || top_->axi_arburst != 1 || top_->axi_arcache != 3 ||
        top_->axi_arprot != 0 || top_->axi_arlock != 0 || top_->axi_arqos != 0) {
      report("AR fixed fields wrong");
    }
    if ((addr & 4095) + uint64_t(top_->axi_arlen + 1) * kBeatBytes > 4096) {
      report("burst crosses a 4 KB boundary");
    }
    if (id >= outstanding_) report("ARID beyond the tracker size");
    if (by_id_[id].size() >= reads_per_id_) report("too many reads on ARID " + std::to_string(id));
    if (!by_id_[id].empty()) ++coverage_.shared_id_issues;
    if (in_flight_ >= outstanding_) report("more reads in flight than OUTSTANDING");

    request->issued = true;
    request->resp.assign(request->beats, kRespOkay);
    for (uint32_t beat = 0; beat < request->beats; ++beat) {
      uint32_t roll = uint32_t(rng_() % 1000);
      if (roll < phase_.error_permille) {
        request->resp[beat] = (rng_() & 1) ? kRespSlvErr : kRespDecErr;
      } else if (roll % 7 == 0) {
        request->resp[beat] = kRespExOkay;
      }
    }
    Burst burst;
    burst.id = id;
    burst.order = order_++;
    uint32_t span = phase_.latency_max - phase_.latency_min + 1;
    burst.ready_cycle = cycle_ + phase_.latency_min + uint32_t(rng_() % span);
    burst.request = request;
    by_id_[id].push_back(burst);
    ++in_flight_;
    max_in_flight_ = std::max(max_in_flight_, in_flight_);
    if (in_flight_ == outstanding_ && full_after_ == 0) full_after_ = cycle_ - phase_start_ + 1;
  }

  void accept_r() {
    Burst& burst = by_id_[r_id_].front();
    r_active_ = true;
    r_active_id_ = r_id_;
    ++burst.next_beat;
    if (burst.next_beat == burst.request->beats) {
      by_id_[r_id_].pop_front();
      --in_flight_;
    }
    r_held_ = false;
  }

  // =========================================================================
  // Output checks
  // =========================================================================
  static bool is_error(uint32_t resp) { return resp >= kRespSlvErr; }

  void check_fill(int eye) {
    uint32_t slot = uint32_t(field(top_->fill_slot, 13 * eye, 13));
    auto found = texel_pending_[eye].find(slot);
    if (found == texel_pending_[eye].end() || !found->second->issued) {
      report("fill to eye " + std::to_string(eye) + " slot " + std::to_string(slot) +
             " with no read in flight");
      return;
    }
    Request* request = found->second;
    uint32_t beat = request->outputs;
    if (beat >= request->beats) {
      report("extra fill write for slot " + std::to_string(slot));
      return;
    }
    bool error_so_far = false;
    for (uint32_t index = 0; index <= beat; ++index) error_so_far |= is_error(request->resp[index]);

    uint32_t expect_mask = 0xFFFF;
    uint32_t expect[kTexels][kChannels];
    if (error_so_far) {
      for (int texel = 0; texel < kTexels; ++texel) {
        for (int channel = 0; channel < kChannels; ++channel) {
          expect[texel][channel] = bat_border16((border_[eye] >> (10 * (2 - channel))) & 1023);
        }
      }
    } else {
      uint8_t bytes[2 * kBeatBytes];
      memory_.read(request->addr, bytes, request->beats * kBeatBytes);
      bat_unpack_tile(request->format, bytes, expect);
      if (request->two_beats) expect_mask = beat == 0 ? 0x00FF : 0xFF00;
      ++coverage_.fills[request->format & 3];
    }

    uint32_t mask = uint32_t(field(top_->fill_mask, 16 * eye, 16));
    if (mask != expect_mask) {
      char text[120];
      std::snprintf(text, sizeof(text), "eye %d slot %u beat %u mask 0x%04x, expected 0x%04x", eye,
                    slot, beat, mask, expect_mask);
      report(text);
    }
    for (int texel = 0; texel < kTexels; ++texel) {
      if (!((expect_mask >> texel) & 1)) continue;
      for (int channel = 0; channel < kChannels; ++channel) {
        int lsb = eye * 768 + (3 * texel + channel) * 16;
        uint32_t seen = uint32_t(wide_get(top_->fill_data, lsb, 16));
        if (seen != expect[texel][channel]) {
          char text[200];
          std::snprintf(text, sizeof(text),
                        "eye %d slot %u format %u beat %u texel %d channel %d: 0x%04x, expected "
                        "0x%04x%s",
                        eye, slot, request->format, beat, texel, channel, seen,
                        expect[texel][channel], error_so_far ? " (border)" : "");
          report(text);
        }
      }
    }
    ++request->outputs;
  }

  void check_done(int eye, bool& error_pulse_expected, uint64_t& error_addr) {
    uint32_t slot = uint32_t(field(top_->done_slot, 13 * eye, 13));
    auto found = texel_pending_[eye].find(slot);
    if (found == texel_pending_[eye].end() || !found->second->issued) {
      report("fill done for eye " + std::to_string(eye) + " slot " + std::to_string(slot) +
             " with no read in flight");
      return;
    }
    Request* request = found->second;
    bool error = false;
    for (uint32_t resp : request->resp) error |= is_error(resp);
    if (request->outputs != request->beats) {
      report("fill done for slot " + std::to_string(slot) + " before its last write");
    }
    if (field(top_->done_seq, 16 * eye, 16) != request->seq) {
      report("fill done miss number mismatch on slot " + std::to_string(slot));
    }
    if (bool(field(top_->done_error, eye, 1)) != error) {
      report("fill done error flag mismatch on slot " + std::to_string(slot));
    }
    if (bool(field(top_->event_fill_error, eye, 1)) != error) {
      report("fill error event mismatch on eye " + std::to_string(eye));
    }
    if (error) {
      error_pulse_expected = true;
      error_addr = request->addr;
      if (request->two_beats) {
        bool first = is_error(request->resp[0]);
        bool second = is_error(request->resp[1]);
        coverage_.half_error_first += first && !second;
        coverage_.half_error_second += !first && second;
        coverage_.half_error_both += first && second;
      } else {
        ++coverage_.word_errors;
      }
    }
    texel_pending_[eye].erase(found);
    ++completed_;
  }

  void check_mesh(int eye) {
    uint32_t ring = uint32_t(field(top_->beat_ring_slot, 2 * eye, 2));
    uint32_t index = uint32_t(field(top_->beat_index, 7 * eye, 7));
    uint32_t key = ring * kMeshRegions + index / kMeshRegionBeats;
    auto found = mesh_pending_[eye].find(key);
    if (found == mesh_pending_[eye].end() || !found->second->issued) {
      report("mesh beat for eye " + std::to_string(eye) + " ring " + std::to_string(ring) +
             " beat " + std::to_string(index) + " with no read in flight");
      return;
    }
    Request* request = found->second;
    uint32_t beat = index - request->first_beat;
    if (beat != request->outputs || beat >= request->beats) {
      report("mesh beat index " + std::to_string(index) + " out of order");
      return;
    }
    uint8_t data[kBeatBytes];
    memory_.read(request->addr + uint64_t(beat) * kBeatBytes, data, kBeatBytes);
    for (int byte = 0; byte < kBeatBytes; ++byte) {
      uint32_t seen = uint32_t(wide_get(top_->beat_data, eye * 512 + 8 * byte, 8));
      if (seen != data[byte]) {
        report("mesh data mismatch at byte " + std::to_string(byte));
        break;
      }
    }
    bool error = is_error(request->resp[beat]);
    if (bool(field(top_->beat_error, eye, 1)) != error) report("mesh beat error flag mismatch");
    if (bool(field(top_->event_mesh_error, eye, 1)) != error) report("mesh error event mismatch");
    ++coverage_.mesh_beats;
    coverage_.mesh_errors += error;
    if (++request->outputs == request->beats) {
      mesh_pending_[eye].erase(found);
      ++completed_;
    }
  }

  void check_outputs() {
    bool error_pulse_expected = false;
    uint64_t error_addr = 0;
    for (int eye = 0; eye < kEyes; ++eye) {
      bool fill = field(top_->fill_valid, eye, 1);
      bool done = field(top_->done_valid, eye, 1);
      bool mesh = field(top_->beat_valid, eye, 1);
      if (bool(field(top_->event_texel_beat, eye, 1)) != fill) report("texel beat event mismatch");
      if (bool(field(top_->event_mesh_beat, eye, 1)) != mesh) report("mesh beat event mismatch");
      if (fill) check_fill(eye);
      if (done) {
        check_done(eye, error_pulse_expected, error_addr);
      } else if (field(top_->event_fill_error, eye, 1)) {
        report("fill error event without a fill done");
      }
      if (mesh) {
        check_mesh(eye);
      } else if (field(top_->event_mesh_error, eye, 1)) {
        report("mesh error event without a mesh beat");
      }
    }
    if (bool(top_->error_valid) != error_pulse_expected) {
      report("error address pulse mismatch");
    } else if (error_pulse_expected && top_->error_addr != error_addr) {
      report("error address mismatch");
    }
  }

  void check_reset_outputs() {
    if (top_->axi_arvalid || top_->axi_rready || top_->miss_ready || top_->mesh_ready ||
        top_->fill_valid || top_->done_valid || top_->beat_valid) {
      report("handshake or output active during reset");
    }
  }

  // =========================================================================
  // Clock
  // =========================================================================
  void drive_idle() {
    top_->miss_valid = 0;
    top_->mesh_valid = 0;
    top_->axi_rvalid = 0;
    top_->axi_arready = rng_() & 1;
  }

  void step(bool generate) {
    drive_requesters(generate);
    drive_memory();
    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();

    // Handshakes and outputs of this cycle
    bool ar_fire = top_->axi_arvalid && top_->axi_arready;
    bool r_fire = top_->axi_rvalid && top_->axi_rready;
    if (top_->axi_rvalid && !top_->axi_rready) report("RREADY low out of reset");
    if ((top_->miss_valid & 3) == 3) ++coverage_.both_miss_waiting;
    if ((top_->mesh_valid & 3) == 3) ++coverage_.both_mesh_waiting;
    check_outputs();
    if (ar_fire) accept_ar();
    if (r_fire) accept_r();
    for (int eye = 0; eye < kEyes; ++eye) {
      bool mesh_fire = field(top_->mesh_valid, eye, 1) && field(top_->mesh_ready, eye, 1);
      bool miss_fire = field(top_->miss_valid, eye, 1) && field(top_->miss_ready, eye, 1);
      if (mesh_fire) {
        mesh_current_[eye]->granted = true;
        grant_queue_.push_back(mesh_current_[eye]);
        mesh_current_[eye] = nullptr;
      }
      if (miss_fire) {
        Request* request = miss_current_[eye];
        request->granted = true;
        request->format = format_[eye];
        grant_queue_.push_back(request);
        miss_current_[eye] = nullptr;
      }
    }

    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    ++cycle_;
  }

  bool idle() const {
    return in_flight_ == 0 && grant_queue_.empty() && pending_count() == 0 && !r_held_ &&
           !miss_current_[0] && !miss_current_[1] && !mesh_current_[0] && !mesh_current_[1];
  }

  size_t pending_count() const {
    size_t count = 0;
    for (int eye = 0; eye < kEyes; ++eye) {
      count += texel_pending_[eye].size() + mesh_pending_[eye].size();
    }
    return count;
  }

  // The memory is reset with the engine, so every read in flight is lost
  void drop_everything() {
    by_id_.clear();
    grant_queue_.clear();
    in_flight_ = 0;
    r_held_ = false;
    r_active_ = false;
    for (int eye = 0; eye < kEyes; ++eye) {
      texel_pending_[eye].clear();
      mesh_pending_[eye].clear();
      miss_current_[eye] = nullptr;
      mesh_current_[eye] = nullptr;
    }
    requests_.clear();
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb> top_;
  std::mt19937_64 rng_;
  Memory memory_;
  uint32_t outstanding_;
  bool finished_ = false;
  uint32_t reads_per_id_ = 1;
  Phase phase_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  bool watchdog_ = false;
  uint64_t completed_ = 0;
  uint32_t border_[kEyes] = {};
  uint32_t format_[kEyes] = {};
  uint32_t next_seq_[kEyes] = {};
  Request* miss_current_[kEyes] = {};
  Request* mesh_current_[kEyes] = {};
  std::map<uint32_t, Request*> texel_pending_[kEyes];
  std::map<uint32_t, Request*> mesh_pending_[kEyes];
  std::deque<std::unique_ptr<Request>> requests_;
  std::deque<Request*> grant_queue_;
  std::map<uint32_t, std::deque<Burst>> by_id_;
  uint64_t order_ = 0;
  uint32_t in_flight_ = 0;
  uint32_t max_in_flight_ = 0;
  uint64_t phase_start_ = 0;
  uint64_t full_after_ = 0;
  bool r_held_ = false;
  uint32_t r_id_ = 0;
  bool r_active_ = false;
  uint32_t r_active_id_ = 0;
  Coverage coverage_;
};

// ===========================================================================
// Conversion cross-check
// ===========================================================================
// The model's conversions against the formulas of the specification, written
// here a second time so that a fault in either shows.
uint32_t spec_rs(uint32_t value, int shift) { return (value + (1u << (shift - 1))) >> shift; }

uint32_t spec_half(uint32_t half) {
  uint32_t sign = half >> 15, exponent = (half >> 10) & 31, mantissa = half & 1023;
  if (sign) return 0;
  if (exponent == 31) return mantissa == 0 ? 65535 : 0;
  if (exponent == 0) return spec_rs(mantissa, 8);
  if (exponent <= 8) return spec_rs(1024 + mantissa, 9 - int(exponent));
  uint64_t value = uint64_t(1024 + mantissa) << (exponent - 9);
  return value > 65535 ? 65535 : uint32_t(value);
}

uint32_t spec_srgb(uint32_t code) {
  double value = code / 255.0;
  double linear = value <= 0.04045 ? value / 12.92 : std::pow((value + 0.055) / 1.055, 2.4);
  return uint32_t(std::floor(65535.0 * linear + 0.5));
}

int cross_check_model() {
  int mismatches = 0;
  for (uint32_t half = 0; half < 65536; ++half) mismatches += bat_half_to_linear(half) != spec_half(half);
  for (uint32_t code = 0; code < 256; ++code) mismatches += bat_srgb_to_linear(code) != spec_srgb(code);
  for (uint32_t code = 0; code < 1024; ++code) {
    mismatches += bat_unorm10_to_linear(code) != code * 64 + (code >> 4);
    mismatches += bat_border16(code) != code * 64 + (code >> 4);
  }
  return mismatches;
}

}  // namespace

// ===========================================================================
// Main
// ===========================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint64_t seed = 1;
  uint32_t outstanding = 512;
  uint64_t scale = 100;
  if (const char* arg = context->commandArgsPlusMatch("seed="); arg && *arg) {
    seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("outstanding="); arg && *arg) {
    outstanding = uint32_t(std::strtoul(arg + 13, nullptr, 10));
  }
  if (const char* arg = context->commandArgsPlusMatch("scale="); arg && *arg) {
    scale = std::strtoull(arg + 7, nullptr, 10);
  }
  uint32_t select = outstanding == 512 ? 0 : outstanding == 256 ? 1 : outstanding == 64 ? 2 : 3;
  if (select == 3) {
    std::printf("FAIL axi_rd: +outstanding must be 64, 256 or 512\n");
    return 1;
  }

  int model_mismatches = cross_check_model();
  if (model_mismatches) {
    std::printf("ERROR %d conversion values differ between the model and the specification\n",
                model_mismatches);
  }

  Bench bench(context.get(), seed, outstanding, select);
  bench.reset(5);

  auto cycles = [scale](uint64_t base) { return std::max<uint64_t>(200, base * scale / 100); };
  std::vector<Phase> phases;
  for (uint32_t format = 0; format < 4; ++format) {
    Phase phase;
    phase.name = "format" + std::to_string(format);
    phase.cycles = cycles(3000);
    phase.format[0] = format;
    phase.format[1] = (format + 1) % 4;
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "churn";
    phase.cycles = cycles(4000);
    phase.churn_formats = true;
    phase.latency_min = 50;
    phase.latency_max = 400;
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "errors";
    phase.cycles = cycles(8000);
    phase.format[0] = kFormatHalf;
    phase.format[1] = 2;
    phase.error_permille = 150;
    phase.mesh_percent[0] = phase.mesh_percent[1] = 10;
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "compete";
    phase.cycles = cycles(5000);
    phase.format[0] = 1;
    phase.format[1] = kFormatHalf;
    phase.miss_percent[0] = phase.miss_percent[1] = 100;
    phase.mesh_percent[0] = phase.mesh_percent[1] = 60;
    phase.arstall_percent = 85;
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "full";
    phase.cycles = cycles(4000);
    phase.format[0] = 0;
    phase.format[1] = 2;
    phase.miss_percent[0] = phase.miss_percent[1] = 100;
    phase.arstall_percent = 0;
    phase.latency_min = 2500;
    phase.latency_max = 3000;
    phase.rgap_percent = 0;
    phase.expect_full = true;
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "reset";
    phase.cycles = cycles(4000);
    phase.format[0] = kFormatHalf;
    phase.format[1] = 1;
    phase.miss_percent[0] = phase.miss_percent[1] = 80;
    phase.mesh_percent[0] = phase.mesh_percent[1] = 10;
    phase.latency_min = 300;
    phase.latency_max = 600;
    phase.error_permille = 50;
    phase.reset_at = int64_t(cycles(1500));
    phases.push_back(phase);
  }
  {
    Phase phase;
    phase.name = "inorder";
    phase.cycles = cycles(3000);
    phase.format[0] = 2;
    phase.format[1] = kFormatHalf;
    phase.interleave = false;
    phase.reorder = false;
    phase.error_permille = 30;
    phases.push_back(phase);
  }
  std::mt19937_64 phase_rng(seed * 31 + 7);
  for (int round = 0; round < 3; ++round) {
    Phase phase;
    phase.name = "random" + std::to_string(round);
    phase.cycles = cycles(6000);
    for (int eye = 0; eye < 2; ++eye) {
      phase.format[eye] = uint32_t(phase_rng() % 4);
      phase.miss_percent[eye] = uint32_t(phase_rng() % 101);
      phase.mesh_percent[eye] = uint32_t(phase_rng() % 30);
    }
    phase.arstall_percent = uint32_t(phase_rng() % 90);
    phase.latency_min = 1 + uint32_t(phase_rng() % 300);
    phase.latency_max = phase.latency_min + uint32_t(phase_rng() % 600);
    phase.rgap_percent = uint32_t(phase_rng() % 50);
    phase.interleave = phase_rng() & 1;
    phase.reorder = phase_rng() & 1;
    phase.error_permille = uint32_t(phase_rng() % 100);
    phases.push_back(phase);
  }

  for (const Phase& phase : phases) {
    if (bench.failed_hard()) break;
    bench.run_phase(phase);
  }

  // Every case the phases are built to reach must have happened
  const Coverage& coverage = bench.coverage();
  struct Goal {
    const char* name;
    uint64_t count;
  } goals[] = {
      {"RGBA8 UNORM fills", coverage.fills[0]},
      {"RGBA8 sRGB fills", coverage.fills[1]},
      {"RGB10A2 fills", coverage.fills[2]},
      {"RGBA16F fills", coverage.fills[3]},
      {"RGBA16F error on the first beat only", coverage.half_error_first},
      {"RGBA16F error on the second beat only", coverage.half_error_second},
      {"RGBA16F error on both beats", coverage.half_error_both},
      {"one-beat tile errors", coverage.word_errors},
      {"mesh beats", coverage.mesh_beats},
      {"mesh beat errors", coverage.mesh_errors},
      {"interleaved beats", coverage.interleaved_beats},
      {"reordered bursts", coverage.reordered_bursts},
      {"both eyes' misses waiting", coverage.both_miss_waiting},
      {"both meshes waiting", coverage.both_mesh_waiting},
      {"resets with reads in flight", coverage.mid_traffic_resets},
      {"reads issued on an ID already in flight", outstanding > 256 ? coverage.shared_id_issues : 1},
  };
  for (const Goal& goal : goals) {
    std::printf("coverage %-40s %llu\n", goal.name, (unsigned long long)goal.count);
    if (goal.count == 0) bench.report(std::string("case not reached: ") + goal.name);
  }

  bench.finish();
  bool pass = bench.errors() == 0 && model_mismatches == 0 && !context->gotError();
  std::printf("%s axi_rd seed %llu outstanding %u: %llu cycles, %llu reads completed, %llu errors\n",
              pass ? "PASS" : "FAIL", (unsigned long long)seed, outstanding,
              (unsigned long long)bench.cycles(), (unsigned long long)bench.completed(),
              (unsigned long long)bench.errors());
  return pass ? 0 : 1;
}
