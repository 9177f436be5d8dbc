// =============================================================================
// bat_axi_mem.h: AXI4 read-only memory model
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

namespace bat {

// ===========================================================================
// Pin image
// ===========================================================================
struct AxiPins {
  // AR channel, engine to memory
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  uint32_t arcache = 0;
  uint32_t arprot = 0;
  bool arlock = false;
  uint32_t arqos = 0;
  // AR ready, memory to engine
  bool arready = false;
  // R channel, memory to engine
  bool rvalid = false;
  uint32_t rid = 0;
  uint8_t rdata[64] = {};
  uint32_t rresp = 0;
  bool rlast = false;
  // R ready, engine to memory
  bool rready = false;
};

// ===========================================================================
// Configuration
// ===========================================================================
struct AxiMemConfig {
  uint32_t latency_min = 100;
  uint32_t latency_max = 100;
  bool reorder = false;         // pick any ready ID, not the oldest
  bool interleave = false;      // switch ID between beats of a burst
  uint32_t rgap_percent = 0;    // chance of an idle cycle on R
  uint32_t arstall_percent = 0; // chance of ARREADY low
};

struct AxiHoldRange {
  uint64_t base;
  uint64_t size;
  uint64_t until;    // bursts touching the range return no earlier than this cycle
  uint64_t from = 0; // and are accepted in this cycle or later
};

struct AxiErrorRange {
  uint64_t base;
  uint64_t size;
  uint32_t resp;     // 2 SLVERR, 3 DECERR
  int beat;          // -1 every beat, else only this beat of the burst
  int remaining;     // bursts still to fail, -1 unlimited
};

// ===========================================================================
// Memory model
// ===========================================================================
class AxiMem {
 public:
  static constexpr uint32_t BEAT_BYTES = 64;
  static constexpr uint64_t PAGE_BYTES = 4096;

  explicit AxiMem(uint64_t seed) : rng_(seed) {}

  void configure(const AxiMemConfig& config) { config_ = config; }
  const AxiMemConfig& config() const { return config_; }

  // Backing store
  void write(uint64_t addr, const uint8_t* data, size_t bytes);
  void write8(uint64_t addr, uint8_t value) { write(addr, &value, 1); }
  uint8_t read8(uint64_t addr) const;
  void read(uint64_t addr, uint8_t* data, size_t bytes) const;

  // Bursts accepted in [from, to) return no earlier than cycle to
  void set_stall(uint64_t from, uint64_t to) {
    stall_from_ = from;
    stall_to_ = to;
  }

  // ARREADY held low in cycles [from, to)
  void set_ar_block(uint64_t from, uint64_t to) {
    ar_block_from_ = from;
    ar_block_to_ = to;
  }

  // Bursts in flight now return no earlier than cycle until
  void delay_in_flight(uint64_t until);

  // Bursts that touch the range and are accepted before its end cycle wait for it
  void add_hold(const AxiHoldRange& range) { holds_.push_back(range); }
  uint64_t held_bursts() const { return held_bursts_; }
  uint64_t bursts_behind_hold() const { return bursts_behind_hold_; }

  // Error injection
  void add_error(const AxiErrorRange& range) { errors_.push_back(range); }
  void clear_errors() { errors_.clear(); }

  // Cycle interface: drive() before the clock edge, sample() at the edge
  void drive(AxiPins& pins);
  void sample(const AxiPins& pins);

  // Reset drops every transaction in flight
  void reset();

  // Accounting
  uint64_t cycle() const { return cycle_; }
  uint64_t bursts() const { return bursts_; }
  uint64_t beats() const { return beats_; }
  uint64_t bytes() const { return beats_ * BEAT_BYTES; }
  uint64_t error_beats() const { return error_beats_; }
  uint32_t outstanding() const { return outstanding_; }
  uint32_t max_outstanding() const { return max_outstanding_; }
  const std::unordered_set<uint64_t>& lines_read() const { return lines_read_; }
  void clear_counts();
  const std::vector<std::string>& violations() const { return violations_; }
  bool idle() const { return outstanding_ == 0; }

  // Accepted R beats with their cycle and address, kept while logging is on
  struct BeatRecord {
    uint64_t cycle;
    uint64_t addr;
  };
  void set_beat_log(bool on) { log_beats_ = on; }
  const std::vector<BeatRecord>& beat_log() const { return beat_log_; }

  // Every accepted burst, with an R beat taken in the same cycle flagged
  struct ReadRecord {
    uint64_t cycle;
    uint64_t addr;
    uint32_t id;
    uint32_t beats;
    bool with_beat;
  };
  const std::vector<ReadRecord>& read_log() const { return read_log_; }

 private:
  struct Burst {
    uint64_t order;
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t next_beat = 0;
    uint64_t ready_cycle;
    bool held = false;
    uint32_t error_resp = 0;
    int error_beat = -1;
  };

  void violation(const std::string& text);
  Burst* pick_burst();

  AxiMemConfig config_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::vector<AxiErrorRange> errors_;
  std::vector<AxiHoldRange> holds_;
  uint64_t held_bursts_ = 0;
  uint64_t bursts_behind_hold_ = 0;
  std::map<uint32_t, std::deque<Burst>> by_id_;
  uint64_t order_ = 0;
  uint64_t stall_from_ = 0;
  uint64_t stall_to_ = 0;
  uint64_t ar_block_from_ = 0;
  uint64_t ar_block_to_ = 0;
  uint64_t cycle_ = 0;
  Burst* active_ = nullptr;   // burst whose beat is on the R channel
  bool driving_ = false;
  bool arready_driven_ = false;
  AxiPins ar_hold_;
  bool ar_pending_ = false;
  bool r_pending_ = false;
  AxiPins r_hold_;
  uint64_t bursts_ = 0;
  uint64_t beats_ = 0;
  uint64_t error_beats_ = 0;
  uint32_t outstanding_ = 0;
  uint32_t max_outstanding_ = 0;
  std::unordered_set<uint64_t> lines_read_;
  std::vector<std::string> violations_;
  bool log_beats_ = false;
  std::vector<BeatRecord> beat_log_;
  std::vector<ReadRecord> read_log_;
};

}  // namespace bat
