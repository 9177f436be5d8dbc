// =============================================================================
// bat_texstore_tb.cpp: texel store fill, conflict and fill-done test
// =============================================================================

#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

// ===========================================================================
// Geometry and specified figures
// ===========================================================================
#ifndef BAT_PIX_PER_CLK
#define BAT_PIX_PER_CLK 2
#endif

constexpr int kPixPerClk = BAT_PIX_PER_CLK;
constexpr int kGroups = kPixPerClk > 2 ? 2 : 1;
constexpr bool kNarrow = kPixPerClk == 1;
constexpr int kChannels = 3;
constexpr int kBanks = 16;
constexpr int kLanes = kChannels * kBanks;
constexpr int kReadLanes = kGroups * kLanes;
constexpr int kSlotBits = 13;
constexpr int kLinBits = 16;
constexpr uint32_t kCacheLines = 4096;
constexpr uint32_t kSubBanks = 4;
constexpr uint32_t kSubLines = kCacheLines / kSubBanks;
constexpr uint32_t kMaskAll = 0xFFFF;
constexpr uint32_t kMaskLow = 0x00FF;
constexpr uint32_t kMaskHigh = 0xFF00;
constexpr int kStallLevel = 6;
constexpr int kHeadWait = 16;
constexpr uint64_t kWatchdogCycles = 4000000;

uint32_t sub_bank_of(uint32_t slot) { return slot / kSubLines; }

using LaneSet = std::bitset<kReadLanes>;

// Read lane of group g, channel c and texel (x, y) of the tile
int read_lane(int group, int channel, int x, int y) {
  return group * kLanes + channel * kBanks + 4 * y + x;
}

// With one pixel per clock texel (x, y) sits in physical bank
// 2 (y mod 2) + (x mod 2), in its RAM for rows 0-1 or rows 2-3
int physical_bank(int lane) { return 2 * ((lane % kBanks) / 4 % 2) + (lane % 4) % 2; }
int ram_half(int lane) { return (lane % kBanks) / 8; }

// ===========================================================================
// Wide port access
// ===========================================================================
void set_bits(uint64_t& word, int lsb, int width, uint32_t value) {
  uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  word = (word & ~mask) | ((uint64_t(value) << lsb) & mask);
}

template <typename Wide>
void set_bits(Wide& wide, int lsb, int width, uint32_t value) {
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

template <typename Wide>
uint32_t get_bits(const Wide& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= ((wide[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}

// ===========================================================================
// Harness
// ===========================================================================
enum class SlotState { kFree, kFilling, kReady };

struct Beat {
  uint32_t slot = 0;
  uint32_t mask = 0;
  uint16_t data[kBanks][kChannels] = {};
  bool done = false;
  bool error = false;
};

struct Done {
  uint32_t slot = 0;
  uint32_t miss_seq = 0;
  bool error = false;
  uint64_t cycle = 0;
};

struct Read {
  bool valid = false;
  LaneSet lanes;
  uint32_t slot[kReadLanes] = {};
  bool known[kReadLanes] = {};
  uint16_t expect[kReadLanes] = {};
};

// Slots of one state kept in a list per sub-bank for random picks
class SlotPool {
 public:
  SlotPool() : where_(kCacheLines, -1) {}

  void add(uint32_t slot) {
    auto& list = lists_[sub_bank_of(slot)];
    where_[slot] = static_cast<int>(list.size());
    list.push_back(slot);
  }

  void remove(uint32_t slot) {
    auto& list = lists_[sub_bank_of(slot)];
    int index = where_[slot];
    uint32_t last = list.back();
    list[index] = last;
    where_[last] = index;
    list.pop_back();
    where_[slot] = -1;
  }

  bool contains(uint32_t slot) const { return where_[slot] >= 0; }
  size_t size(uint32_t sub) const { return lists_[sub].size(); }
  size_t size() const {
    size_t total = 0;
    for (const auto& list : lists_) total += list.size();
    return total;
  }

  uint32_t pick(std::mt19937_64& rng, uint32_t sub) const {
    const auto& list = lists_[sub];
    return list[rng() % list.size()];
  }

  uint32_t pick_any(std::mt19937_64& rng) const {
    size_t index = rng() % size();
    for (const auto& list : lists_) {
      if (index < list.size()) return list[index];
      index -= list.size();
    }
    return 0;
  }

 private:
  std::vector<uint32_t> lists_[kSubBanks];
  std::vector<int> where_;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vtb{context}), rng_(seed), shadow_(kLanes * kCacheLines, 0),
        known_(kLanes * kCacheLines, false), state_(kCacheLines, SlotState::kFree) {
    for (uint32_t slot = 0; slot < kCacheLines; ++slot) free_.add(slot);
    top_->rst_n = 0;
    idle_inputs();
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // -------------------------------------------------------------------------
  // Stimulus for the next clock edge
  // -------------------------------------------------------------------------
  // Starts a fill of one or two beats, the second beat goes out next clock
  void start_fill(uint32_t slot, bool two_beats, bool error_first, bool error_second,
                  uint32_t single_mask = kMaskAll) {
    free_.remove(slot);
    state_[slot] = SlotState::kFilling;
    Beat first;
    first.slot = slot;
    first.mask = error_first ? kMaskAll : (two_beats ? kMaskLow : single_mask);
    first.error = error_first;
    first.done = !two_beats;
    fill_data(first, error_first);
    planned_.push_back(first);
    if (two_beats) {
      Beat second;
      second.slot = slot;
      bool error = error_first || error_second;
      second.mask = error ? kMaskAll : kMaskHigh;
      second.error = error;
      second.done = true;
      fill_data(second, error);
      planned_.push_back(second);
    }
  }

  bool beat_planned() const { return !planned_.empty(); }

  // Sends the next planned beat, if any, in this clock
  void drive_beat() {
    if (planned_.empty()) return;
    const Beat beat = planned_.front();
    planned_.pop_front();
    top_->fill_valid = 1;
    top_->fill_slot = beat.slot;
    top_->fill_mask = beat.mask;
    for (int texel = 0; texel < kBanks; ++texel) {
      for (int channel = 0; channel < kChannels; ++channel) {
        set_bits(top_->fill_data, (3 * texel + channel) * kLinBits, kLinBits,
                 beat.data[texel][channel]);
      }
    }
    // The read expectations of this clock were taken already, so the shadow
    // can follow the beat now
    for (int texel = 0; texel < kBanks; ++texel) {
      if (!((beat.mask >> texel) & 1u)) continue;
      for (int channel = 0; channel < kChannels; ++channel) {
        size_t index = (channel * kBanks + texel) * kCacheLines + beat.slot;
        shadow_[index] = beat.data[texel][channel];
        known_[index] = true;
      }
    }
    if (beat.done) {
      top_->done_valid = 1;
      top_->done_miss_seq = miss_seq_ & 0xFFFF;
      top_->done_error = beat.error;
      expected_.push_back(Done{beat.slot, miss_seq_ & 0xFFFF, beat.error, cycles_});
      ++miss_seq_;
      ++fills_;
    }
    ++beats_;
  }

  // Drives one read in this clock unless the store stalls, lane = group * 48 +
  // channel * 16 + bank
  bool drive_read(const uint32_t slot[kReadLanes], const LaneSet& lanes) {
    ++read_wanted_;
    if (top_->rd_stall) {
      ++read_stalled_;
      return false;
    }
    top_->rd_en = 1;
    for (int lane = 0; lane < kReadLanes; ++lane) {
      set_bits(top_->rd_lane, lane, 1, lanes[lane]);
      set_bits(top_->rd_slot, lane * kSlotBits, kSlotBits, slot[lane]);
    }
    pending_read_.valid = true;
    pending_read_.lanes = lanes;
    for (int lane = 0; lane < kReadLanes; ++lane) {
      size_t index = (lane % kLanes) * kCacheLines + slot[lane];
      pending_read_.slot[lane] = slot[lane];
      pending_read_.known[lane] = lanes[lane] && known_[index];
      pending_read_.expect[lane] = shadow_[index];
      if (lanes[lane] && state_[slot[lane]] != SlotState::kReady) {
        report("read of a slot whose fill-done has not been seen");
      }
    }
    ++reads_;
    return true;
  }

  // Lanes of the given groups, each with the given chance. With one pixel per
  // clock a physical bank gives at most one lane, taken from the given RAM
  // half or from either.
  LaneSet pick_lanes(int percent, unsigned groups = ~0u, int half = -1) {
    LaneSet lanes;
    for (int group = 0; group < kGroups; ++group) {
      if (!((groups >> group) & 1u)) continue;
      for (int channel = 0; channel < kChannels; ++channel) {
        if (!kNarrow) {
          for (int bank = 0; bank < kBanks; ++bank) {
            if (percent >= 100 || static_cast<int>(rng_() % 100) < percent) {
              lanes.set(group * kLanes + channel * kBanks + bank);
            }
          }
          continue;
        }
        for (int bank = 0; bank < 4; ++bank) {
          if (static_cast<int>(rng_() % 100) >= percent) continue;
          int row_pair = half >= 0 ? half : static_cast<int>(rng_() % 2);
          int x = bank % 2 + 2 * static_cast<int>(rng_() % 2);
          int y = bank / 2 + 2 * row_pair;
          lanes.set(read_lane(group, channel, x, y));
        }
      }
    }
    return lanes;
  }

  // Lane sets that together read every lane once
  std::vector<LaneSet> covering_sets() const {
    std::vector<LaneSet> sets;
    if (!kNarrow) {
      LaneSet all;
      all.set();
      sets.push_back(all);
      return sets;
    }
    for (int index = 0; index < 4; ++index) {
      LaneSet lanes;
      for (int channel = 0; channel < kChannels; ++channel) {
        for (int bank = 0; bank < 4; ++bank) {
          lanes.set(read_lane(0, channel, bank % 2 + 2 * (index % 2), bank / 2 + 2 * (index / 2)));
        }
      }
      sets.push_back(lanes);
    }
    return sets;
  }

  // Every lane of the given groups reads a random finished slot of one
  // sub-bank, one lane per physical bank with one pixel per clock
  bool read_sub_bank(uint32_t sub, unsigned groups = ~0u, int half = kNarrow ? 0 : -1) {
    if (ready_.size(sub) == 0) return false;
    uint32_t slots[kReadLanes];
    for (int lane = 0; lane < kReadLanes; ++lane) slots[lane] = ready_.pick(rng_, sub);
    return drive_read(slots, pick_lanes(100, groups, half));
  }

  // Random lanes read random finished slots
  bool read_random(int lane_percent) {
    if (ready_.size() == 0) return false;
    uint32_t slots[kReadLanes];
    if (kNarrow) {
      for (int lane = 0; lane < kReadLanes; ++lane) slots[lane] = ready_.pick_any(rng_);
      return drive_read(slots, pick_lanes(lane_percent));
    }
    LaneSet lanes;
    for (int lane = 0; lane < kReadLanes; ++lane) {
      slots[lane] = ready_.pick_any(rng_);
      if (static_cast<int>(rng_() % 100) < lane_percent) lanes.set(lane);
    }
    return drive_read(slots, lanes);
  }

  // Reads every lane of one slot, one covering set per clock
  void read_back(uint32_t slot) {
    uint32_t slots[kReadLanes];
    for (int lane = 0; lane < kReadLanes; ++lane) slots[lane] = slot;
    for (const LaneSet& lanes : covering_sets()) {
      while (!drive_read(slots, lanes)) step();
      step();
    }
  }

  // -------------------------------------------------------------------------
  // Clock and checks
  // -------------------------------------------------------------------------
  void step() {
    clock();
    ++cycles_;

    if (pending_read_.valid) {
      for (int lane = 0; lane < kReadLanes; ++lane) {
        if (!pending_read_.known[lane]) continue;
        ++checks_;
        uint32_t seen = get_bits(top_->rd_data, lane * kLinBits, kLinBits);
        if (seen != pending_read_.expect[lane]) {
          if (errors_ < 10) {
            std::printf("ERROR cycle %llu lane %d (group %d channel %d bank %d) slot %u: "
                        "expected 0x%04x, seen 0x%04x\n",
                        (unsigned long long)cycles_, lane, lane / kLanes, lane % kLanes / kBanks,
                        lane % kBanks,
                        pending_read_.slot[lane], pending_read_.expect[lane], seen);
          }
          ++errors_;
        }
      }
    }

    // A fill-done seen now is valid in the coming clock
    if (top_->done_out_valid) {
      if (expected_.empty()) {
        report("fill-done with none expected");
      } else {
        const Done& done = expected_.front();
        if (top_->done_out_slot != done.slot || top_->done_out_miss_seq != done.miss_seq ||
            top_->done_out_error != done.error) {
          report("fill-done out of order or altered");
        }
        uint64_t latency = cycles_ - done.cycle;
        latency_max_ = std::max(latency_max_, latency);
        latency_total_ += latency;
        ++dones_;
        state_[done.slot] = SlotState::kReady;
        ready_.add(done.slot);
        expected_.pop_front();
      }
    }

    top_->fill_valid = 0;
    top_->done_valid = 0;
    top_->rd_en = 0;
    clear_lanes();
    pending_read_ = Read{};
    if (cycles_ > kWatchdogCycles) {
      std::printf("ERROR watchdog expired after %llu cycles\n", (unsigned long long)cycles_);
      ++errors_;
      watchdog_ = true;
    }
  }

  // Reset with whatever is queued, the fills in flight are dropped
  void reset(int cycles) {
    idle_inputs();
    top_->rst_n = 0;
    for (int cycle = 0; cycle < cycles; ++cycle) {
      clock();
      ++cycles_;
      if (top_->done_out_valid) report("fill-done during reset");
      if (top_->rd_stall) report("stall during reset");
    }
    top_->rst_n = 1;
    top_->eval();
    planned_.clear();
    for (const Done& done : expected_) drop_fill(done.slot);
    expected_.clear();
    for (uint32_t slot = 0; slot < kCacheLines; ++slot) {
      if (state_[slot] == SlotState::kFilling) drop_fill(slot);
    }
  }

  // Finished slots go back to the free pool, as the tag unit releases them
  void release_some(int count) {
    for (int index = 0; index < count && ready_.size() > 0; ++index) {
      release(ready_.pick_any(rng_));
    }
  }

  void release_some(int count, uint32_t sub) {
    for (int index = 0; index < count && ready_.size(sub) > 0; ++index) {
      release(ready_.pick(rng_, sub));
    }
  }

  void release(uint32_t slot) {
    ready_.remove(slot);
    state_[slot] = SlotState::kFree;
    free_.add(slot);
  }

  void release_all() { release_some(static_cast<int>(kCacheLines)); }

  // Clocks with no read until every fill-done has been seen
  bool drain(uint64_t limit) {
    for (uint64_t cycle = 0; cycle < limit; ++cycle) {
      if (expected_.empty() && planned_.empty()) return true;
      drive_beat();
      step();
    }
    report("fill-dones missing after the drain limit");
    return false;
  }

  void report(const char* what) {
    if (errors_ < 10) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycles_, what);
    ++errors_;
  }

  uint16_t pattern(uint32_t slot, int texel, int channel, uint32_t salt) const {
    uint32_t value = slot * 0x9E3779B1u + texel * 0x85EBCA77u + channel * 0xC2B2AE3Du + salt;
    value ^= value >> 15;
    value *= 0x2C1B3C6Du;
    value ^= value >> 12;
    return static_cast<uint16_t>(value);
  }

  void reset_stall_figures() {
    read_wanted_ = 0;
    read_stalled_ = 0;
  }

  std::mt19937_64& rng() { return rng_; }
  const SlotPool& free_pool() const { return free_; }
  const SlotPool& ready_pool() const { return ready_; }
  bool stall() const { return top_->rd_stall; }
  bool done_pending() const { return !expected_.empty(); }
  bool watchdog() const { return watchdog_; }
  bool known(int lane, uint32_t slot) const { return known_[lane * kCacheLines + slot]; }
  uint64_t errors() const { return errors_; }
  uint64_t checks() const { return checks_; }
  uint64_t cycles() const { return cycles_; }
  uint64_t beats() const { return beats_; }
  uint64_t fills() const { return fills_; }
  uint64_t dones() const { return dones_; }
  uint64_t reads() const { return reads_; }
  uint64_t read_wanted() const { return read_wanted_; }
  uint64_t read_stalled() const { return read_stalled_; }
  uint64_t latency_max() const { return latency_max_; }
  double latency_mean() const { return dones_ ? double(latency_total_) / dones_ : 0.0; }
  uint32_t border_value(int channel) const { return 0x1234 + 0x1111 * channel; }

 private:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  void idle_inputs() {
    top_->fill_valid = 0;
    top_->done_valid = 0;
    top_->rd_en = 0;
    clear_lanes();
  }

  void clear_lanes() {
    for (int lane = 0; lane < kReadLanes; ++lane) set_bits(top_->rd_lane, lane, 1, 0);
  }

  void fill_data(Beat& beat, bool error) {
    for (int texel = 0; texel < kBanks; ++texel) {
      for (int channel = 0; channel < kChannels; ++channel) {
        beat.data[texel][channel] = error ? static_cast<uint16_t>(border_value(channel))
                                          : static_cast<uint16_t>(rng_());
      }
    }
  }

  // A dropped fill may have landed in part, so its slot is unknown
  void drop_fill(uint32_t slot) {
    for (int lane = 0; lane < kLanes; ++lane) known_[lane * kCacheLines + slot] = false;
    if (state_[slot] == SlotState::kFilling) {
      state_[slot] = SlotState::kFree;
      free_.add(slot);
    }
  }

  std::unique_ptr<Vtb> top_;
  std::mt19937_64 rng_;
  std::vector<uint16_t> shadow_;
  std::vector<bool> known_;
  std::vector<SlotState> state_;
  SlotPool free_;
  SlotPool ready_;
  std::deque<Beat> planned_;
  std::deque<Done> expected_;
  Read pending_read_;
  uint32_t miss_seq_ = 0;
  uint64_t cycles_ = 0;
  uint64_t errors_ = 0;
  uint64_t checks_ = 0;
  uint64_t beats_ = 0;
  uint64_t fills_ = 0;
  uint64_t dones_ = 0;
  uint64_t reads_ = 0;
  uint64_t read_wanted_ = 0;
  uint64_t read_stalled_ = 0;
  uint64_t latency_max_ = 0;
  uint64_t latency_total_ = 0;
  bool watchdog_ = false;
};

// ===========================================================================
// Phases
// ===========================================================================

// Every slot filled whole with no read, then read back with each lane on a
// different slot
void sweep_every_bank(Bench& bench) {
  bench.release_all();
  for (uint32_t slot = 0; slot < kCacheLines; ++slot) {
    bench.start_fill(slot, false, false, false);
    bench.drive_beat();
    bench.step();
  }
  bench.drain(1000);
  uint32_t slots[kReadLanes];
  for (uint32_t base = 0; base < kCacheLines; ++base) {
    for (int lane = 0; lane < kReadLanes; ++lane) {
      slots[lane] = (base + lane * 37) % kCacheLines;
    }
    for (const LaneSet& lanes : bench.covering_sets()) {
      while (!bench.drive_read(slots, lanes)) bench.step();
      bench.step();
    }
  }
}

// Random lanes read random finished slots while fills of one or two beats
// arrive at a given rate, with every fourth fill run at one beat per clock
void random_traffic(Bench& bench, uint64_t cycles, int fill_percent, int read_percent,
                    const char* label) {
  auto& rng = bench.rng();
  bench.reset_stall_figures();
  uint64_t burst = 0;
  for (uint64_t cycle = 0; cycle < cycles && !bench.watchdog(); ++cycle) {
    if (!bench.beat_planned() && bench.free_pool().size() > 0) {
      bool start = burst > 0 || static_cast<int>(rng() % 100) < fill_percent;
      if (start) {
        if (burst == 0 && rng() % 4 == 0) burst = 16 + rng() % 48;
        if (burst > 0) --burst;
        bool two_beats = rng() % 3 == 0;
        bool error = rng() % 16 == 0;
        bench.start_fill(bench.free_pool().pick_any(rng), two_beats, error && !two_beats,
                         error && two_beats);
      }
    }
    if (static_cast<int>(rng() % 100) < read_percent) bench.read_random(70);
    bench.drive_beat();
    bench.step();
    if (bench.ready_pool().size() > kCacheLines / 2) bench.release_some(2);
  }
  bench.drain(1000);
  std::printf("%s: %llu of %llu wanted reads stalled (%.2f %%)\n", label,
              (unsigned long long)bench.read_stalled(), (unsigned long long)bench.read_wanted(),
              bench.read_wanted() ? 100.0 * bench.read_stalled() / bench.read_wanted() : 0.0);
}

// Every lane reads one sub-bank on every clock it may, while beats to that
// sub-bank arrive on every clock in runs. The stall must end within two clocks
// of the end of each run.
void same_sub_bank(Bench& bench, uint32_t sub, int runs, int run_length, int gap) {
  auto& rng = bench.rng();
  bench.reset_stall_figures();
  bool stall_seen = false;
  for (int run = 0; run < runs && !bench.watchdog(); ++run) {
    for (int cycle = 0; cycle < run_length + gap; ++cycle) {
      if (cycle < run_length && !bench.beat_planned() && bench.free_pool().size(sub) > 0) {
        bench.start_fill(bench.free_pool().pick(rng, sub), false, false, false);
      }
      bench.read_sub_bank(sub);
      bench.drive_beat();
      bench.step();
      stall_seen = stall_seen || bench.stall();
      if (cycle >= run_length + 2 && bench.stall()) {
        bench.report("stall more than two clocks after the last beat");
      }
      if (bench.ready_pool().size(sub) > kSubLines / 2) bench.release_some(4, sub);
    }
  }
  if (!stall_seen) bench.report("no stall with every beat meeting a read");
  bench.drain(1000);
  std::printf("one sub-bank, runs of %d beats: %llu of %llu wanted reads stalled (%.2f %%)\n",
              run_length, (unsigned long long)bench.read_stalled(),
              (unsigned long long)bench.read_wanted(),
              bench.read_wanted() ? 100.0 * bench.read_stalled() / bench.read_wanted() : 0.0);
}

// Beats meet reads on every clock until the queue reaches its stall level,
// which must raise the stall exactly after the sixth beat
void queue_to_limit(Bench& bench, uint32_t sub, unsigned groups = ~0u) {
  auto& rng = bench.rng();
  bench.drain(1000);
  for (int beat = 1; beat <= kStallLevel + 12; ++beat) {
    bench.start_fill(bench.free_pool().pick(rng, sub), false, false, false);
    bench.read_sub_bank(sub, groups);
    bench.drive_beat();
    bench.step();
    if (beat < kStallLevel && bench.stall()) bench.report("stall below the stall level");
    if (beat >= kStallLevel && !bench.stall()) bench.report("no stall at the stall level");
  }
  for (int cycle = 0; cycle < 3; ++cycle) {
    bench.read_sub_bank(sub, groups);
    bench.step();
  }
  if (bench.stall()) bench.report("stall three clocks after the last beat");
  bench.drain(1000);
}

// One beat with the given mask and sub-bank meets reads of a sub-bank on
// every clock, from the given groups and RAM half. Gives the clocks from the
// beat to its fill-done and the stalled clocks.
int lone_beat(Bench& bench, uint32_t read_sub, uint32_t beat_sub, uint32_t mask, unsigned groups,
              int half, int* stalls) {
  auto& rng = bench.rng();
  bench.drain(1000);
  bench.start_fill(bench.free_pool().pick(rng, beat_sub), false, false, false, mask);
  bench.read_sub_bank(read_sub, groups, half);
  bench.drive_beat();
  bench.step();
  int cycles = 0;
  *stalls = 0;
  while (bench.done_pending() && cycles < 4 * kHeadWait) {
    bench.read_sub_bank(read_sub, groups, half);
    bench.step();
    *stalls += bench.stall();
    ++cycles;
  }
  if (bench.done_pending()) bench.report("fill-done held past the head wait");
  return cycles + 1;
}

// A beat written without conflict gives its fill-done two clocks later. A
// beat held by reads waits for the head wait, is written in the one stalled
// clock and retires in the next.
void expect_lone_beat(Bench& bench, const char* label, uint32_t read_sub, uint32_t beat_sub,
                      uint32_t mask, unsigned groups, int half, bool held) {
  int stalls = 0;
  int latency = lone_beat(bench, read_sub, beat_sub, mask, groups, half, &stalls);
  int expected = held ? kHeadWait + 2 : 2;
  if (latency != expected || stalls != (held ? 1 : 0)) {
    char text[160];
    std::snprintf(text, sizeof(text), "%s: fill-done after %d clocks with %d stalls, expected %d and %d",
                  label, latency, stalls, expected, held ? 1 : 0);
    bench.report(text);
  }
  std::printf("%s: fill-done %d clocks after the beat, %d stalled clocks\n", label, latency, stalls);
}

// Reads of one bank group hold the beat in that group only, the fill-done
// still waits for it, and the other group's write lands at once
void group_conflicts(Bench& bench, uint32_t sub) {
  for (int group = 0; group < kGroups; ++group) {
    char label[80];
    std::snprintf(label, sizeof(label), "group %d read, beat to its sub-bank", group);
    expect_lone_beat(bench, label, sub, sub, kMaskAll, 1u << group, -1, true);
    std::snprintf(label, sizeof(label), "group %d read, beat to another sub-bank", group);
    expect_lone_beat(bench, label, sub, (sub + 1) % kSubBanks, kMaskAll, 1u << group, -1, false);
    queue_to_limit(bench, sub, 1u << group);
  }
  expect_lone_beat(bench, "both groups read, beat to their sub-bank", sub, sub, kMaskAll, ~0u, -1,
                   true);
}

// With one pixel per clock a half beat of an RGBA16F fill writes only the RAM
// of its two tile rows, so reads of the other RAM leave it alone
void half_conflicts(Bench& bench, uint32_t sub) {
  auto& rng = bench.rng();
  for (int half = 0; half < 2; ++half) {
    uint32_t same = half == 0 ? kMaskLow : kMaskHigh;
    uint32_t other = half == 0 ? kMaskHigh : kMaskLow;
    char label[80];
    std::snprintf(label, sizeof(label), "rows %d-%d read, half beat of the same rows", 2 * half,
                  2 * half + 1);
    expect_lone_beat(bench, label, sub, sub, same, ~0u, half, true);
    std::snprintf(label, sizeof(label), "rows %d-%d read, half beat of the other rows", 2 * half,
                  2 * half + 1);
    expect_lone_beat(bench, label, sub, sub, other, ~0u, half, false);
    std::snprintf(label, sizeof(label), "rows %d-%d read, whole beat", 2 * half, 2 * half + 1);
    expect_lone_beat(bench, label, sub, sub, kMaskAll, ~0u, half, true);

    // Both halves of an RGBA16F fill, one of them held by the reads. A held
    // first beat is written in the stall after the head wait and both retire
    // in the next clock. A held second beat becomes the head two clocks
    // later, when the first retires, and then waits the same way.
    int expected = half == 0 ? kHeadWait + 2 : kHeadWait + 4;
    bench.drain(1000);
    uint32_t slot = bench.free_pool().pick(rng, sub);
    bench.start_fill(slot, true, false, false);
    int stalls = 0;
    int cycles = 0;
    while ((bench.done_pending() || bench.beat_planned()) && cycles < 8 * kHeadWait) {
      bench.read_sub_bank(sub, ~0u, half);
      bench.drive_beat();
      bench.step();
      stalls += bench.stall();
      ++cycles;
    }
    if (stalls != 1 || cycles != expected) {
      char text[120];
      std::snprintf(text, sizeof(text),
                    "RGBA16F fill with rows %d-%d read: %d clocks, %d stalls, expected %d and 1",
                    2 * half, 2 * half + 1, cycles, stalls, expected);
      bench.report(text);
    }
    std::printf("RGBA16F fill, rows %d-%d read: fill-done %d clocks after the first beat, %d "
                "stalled clocks\n", 2 * half, 2 * half + 1, cycles, stalls);
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!bench.known(lane, slot)) bench.report("RGBA16F fill left a lane unwritten");
    }
    bench.read_back(slot);
  }
}

// One beat waits behind reads of its sub-bank on every clock, until the
// head wait raises the stall
void head_wait(Bench& bench, uint32_t sub) {
  auto& rng = bench.rng();
  bench.drain(1000);
  bench.start_fill(bench.free_pool().pick(rng, sub), false, false, false);
  bench.read_sub_bank(sub);
  bench.drive_beat();
  bench.step();
  int stalls = 0;
  int cycles = 0;
  while (bench.done_pending() && cycles < 4 * kHeadWait) {
    bench.read_sub_bank(sub);
    bench.step();
    stalls += bench.stall();
    ++cycles;
  }
  if (bench.done_pending()) bench.report("fill-done held past the head wait");
  if (stalls != 1) bench.report("head wait did not raise exactly one stall clock");
  std::printf("head wait: fill-done %d clocks after the beat with reads on every clock\n",
              cycles + 1);
}

// Two-beat fills, error fills and a two-beat fill with an error second beat,
// each meeting reads of its sub-bank, then read back in every lane
void beats_meet_reads(Bench& bench, uint32_t sub) {
  auto& rng = bench.rng();
  bench.drain(1000);
  for (int round = 0; round < 64 && !bench.watchdog(); ++round) {
    uint32_t slot = bench.free_pool().pick(rng, sub);
    switch (round % 4) {
      case 0: bench.start_fill(slot, true, false, false); break;
      case 1: bench.start_fill(slot, false, true, false); break;
      case 2: bench.start_fill(slot, true, false, true); break;
      default: bench.start_fill(slot, true, true, false); break;
    }
    while (bench.done_pending() || bench.beat_planned()) {
      bench.read_sub_bank(sub);
      bench.drive_beat();
      bench.step();
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!bench.known(lane, slot)) bench.report("fill left a lane unwritten");
    }
    bench.read_back(slot);
  }
}

// Reset while beats are queued behind reads, then check the old slots and
// carry on
void reset_with_queue(Bench& bench, uint32_t sub) {
  auto& rng = bench.rng();
  bench.drain(1000);
  for (int beat = 0; beat < kStallLevel - 1; ++beat) {
    bench.start_fill(bench.free_pool().pick(rng, sub), beat % 2 == 0, false, false);
  }
  for (int cycle = 0; cycle < kStallLevel + 2; ++cycle) {
    bench.read_sub_bank(sub);
    bench.drive_beat();
    bench.step();
  }
  bench.reset(3);
  if (bench.stall()) bench.report("stall after reset");
  for (int cycle = 0; cycle < 8; ++cycle) {
    bench.step();
    if (bench.done_pending()) bench.report("fill-done expected after reset");
  }
  for (int cycle = 0; cycle < 256; ++cycle) {
    bench.read_random(100);
    bench.step();
  }
}

}  // namespace

// ===========================================================================
// Main
// ===========================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint64_t seed = 1;
  uint64_t random_cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (*arg) random_cycles = std::strtoull(arg + 8, nullptr, 10);
  }

  Bench bench(context.get(), seed);

  sweep_every_bank(bench);
  bench.release_some(kCacheLines / 2);
  queue_to_limit(bench, 1);
  head_wait(bench, 2);
  if (kGroups > 1) group_conflicts(bench, 2);
  if (kNarrow) half_conflicts(bench, 2);
  beats_meet_reads(bench, 3);
  same_sub_bank(bench, 0, 16, 48, 16);
  reset_with_queue(bench, 1);
  random_traffic(bench, random_cycles / 2, 30, 100, "random, fills at 30 %");
  random_traffic(bench, random_cycles / 2, 100, 100, "random, fills at one beat per clock");
  sweep_every_bank(bench);

  bool complete = true;
  for (int lane = 0; lane < kLanes && complete; ++lane) {
    for (uint32_t slot = 0; slot < kCacheLines; ++slot) {
      if (!bench.known(lane, slot)) {
        complete = false;
        break;
      }
    }
  }
  if (!complete) {
    std::printf("ERROR the sweep left a bank slot unwritten\n");
  }
  uint64_t minimum_checks = 2ull * kCacheLines * kReadLanes;
  if (bench.checks() < minimum_checks) {
    std::printf("ERROR only %llu lane reads were checked, expected at least %llu\n",
                (unsigned long long)bench.checks(), (unsigned long long)minimum_checks);
  }
  if (bench.dones() == 0 || bench.done_pending()) {
    std::printf("ERROR %llu fill-dones seen, %s still expected\n",
                (unsigned long long)bench.dones(), bench.done_pending() ? "some" : "none");
  }

  bool pass = bench.errors() == 0 && complete && bench.checks() >= minimum_checks &&
              bench.dones() > 0 && !bench.done_pending() && !context->gotError();
  std::printf("fill-done latency after the last beat: mean %.2f, longest %llu clocks\n",
              bench.latency_mean(), (unsigned long long)bench.latency_max());
  std::printf("%s texstore at PIX_PER_CLK %d, seed %llu: %llu cycles, %llu beats, %llu fill-dones, %llu lane reads "
              "checked, %llu errors\n",
              pass ? "PASS" : "FAIL", kPixPerClk, (unsigned long long)seed,
              (unsigned long long)bench.cycles(), (unsigned long long)bench.beats(),
              (unsigned long long)bench.dones(), (unsigned long long)bench.checks(),
              (unsigned long long)bench.errors());
  return pass ? 0 : 1;
}
