// =============================================================================
// bat_texstore_tb.cpp: texel store fill and read test
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 3;
constexpr int kBanks = 16;
constexpr int kLanes = kChannels * kBanks;
constexpr int kSlotBits = 13;
constexpr int kLinBits = 16;
constexpr uint32_t kCacheLines = 4096;
constexpr uint64_t kWatchdogCycles = 2000000;

// ===========================================================================
// Wide port access
// ===========================================================================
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
struct Read {
  bool valid = false;
  uint32_t slot[kLanes] = {};
  bool known[kLanes] = {};
  uint16_t expect[kLanes] = {};
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vtb{context}), rng_(seed),
        shadow_(kLanes * kCacheLines, 0), written_(kLanes * kCacheLines, false) {}

  ~Bench() { top_->final(); }

  // Drives one fill for the next clock edge
  void fill(uint32_t slot, uint32_t mask, const uint16_t data[kBanks][kChannels]) {
    top_->fill_valid = 1;
    top_->fill_slot = slot;
    top_->fill_mask = mask;
    for (int texel = 0; texel < kBanks; ++texel) {
      for (int channel = 0; channel < kChannels; ++channel) {
        set_bits(top_->fill_data, (3 * texel + channel) * kLinBits, kLinBits, data[texel][channel]);
      }
    }
    pending_fill_ = true;
    fill_slot_ = slot;
    fill_mask_ = mask;
    for (int texel = 0; texel < kBanks; ++texel) {
      for (int channel = 0; channel < kChannels; ++channel) {
        fill_data_[texel][channel] = data[texel][channel];
      }
    }
  }

  // Drives one read for the next clock edge, lane = channel * 16 + bank
  void read(const uint32_t slot[kLanes]) {
    top_->rd_en = 1;
    for (int lane = 0; lane < kLanes; ++lane) {
      set_bits(top_->rd_slot, lane * kSlotBits, kSlotBits, slot[lane]);
    }
    pending_read_.valid = true;
    for (int lane = 0; lane < kLanes; ++lane) {
      size_t index = lane * kCacheLines + slot[lane];
      pending_read_.slot[lane] = slot[lane];
      pending_read_.known[lane] = written_[index];
      pending_read_.expect[lane] = shadow_[index];
    }
  }

  void idle_read_slots() {
    for (int lane = 0; lane < kLanes; ++lane) {
      set_bits(top_->rd_slot, lane * kSlotBits, kSlotBits, rng_() % kCacheLines);
    }
  }

  // One clock: inputs were set by fill() and read(), data checked after the edge
  void step() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycles_;

    if (pending_fill_) {
      for (int texel = 0; texel < kBanks; ++texel) {
        if ((fill_mask_ >> texel) & 1u) {
          for (int channel = 0; channel < kChannels; ++channel) {
            size_t index = (channel * kBanks + texel) * kCacheLines + fill_slot_;
            shadow_[index] = fill_data_[texel][channel];
            written_[index] = true;
          }
        }
      }
    }

    if (pending_read_.valid) {
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!pending_read_.known[lane]) continue;
        ++checks_;
        uint32_t seen = get_bits(top_->rd_data, lane * kLinBits, kLinBits);
        if (seen != pending_read_.expect[lane]) {
          if (errors_ < 10) {
            std::printf("ERROR cycle %llu lane %d (channel %d bank %d) slot %u: expected 0x%04x, "
                        "seen 0x%04x\n",
                        (unsigned long long)cycles_, lane, lane / kBanks, lane % kBanks,
                        pending_read_.slot[lane], pending_read_.expect[lane], seen);
          }
          ++errors_;
        }
      }
    }

    top_->fill_valid = 0;
    top_->rd_en = 0;
    pending_fill_ = false;
    pending_read_ = Read{};
    if (cycles_ > kWatchdogCycles) {
      std::printf("ERROR watchdog expired after %llu cycles\n", (unsigned long long)cycles_);
      ++errors_;
      watchdog_ = true;
    }
  }

  uint16_t pattern(uint32_t slot, int texel, int channel, uint32_t salt) const {
    uint32_t value = slot * 0x9E3779B1u + texel * 0x85EBCA77u + channel * 0xC2B2AE3Du + salt;
    value ^= value >> 15;
    value *= 0x2C1B3C6Du;
    value ^= value >> 12;
    return static_cast<uint16_t>(value);
  }

  std::mt19937_64& rng() { return rng_; }
  bool watchdog() const { return watchdog_; }
  uint64_t errors() const { return errors_; }
  uint64_t checks() const { return checks_; }
  uint64_t cycles() const { return cycles_; }
  bool known(int lane, uint32_t slot) const { return written_[lane * kCacheLines + slot]; }

 private:
  std::unique_ptr<Vtb> top_;
  std::mt19937_64 rng_;
  std::vector<uint16_t> shadow_;
  std::vector<bool> written_;
  bool pending_fill_ = false;
  uint32_t fill_slot_ = 0;
  uint32_t fill_mask_ = 0;
  uint16_t fill_data_[kBanks][kChannels] = {};
  Read pending_read_;
  uint64_t cycles_ = 0;
  uint64_t errors_ = 0;
  uint64_t checks_ = 0;
  bool watchdog_ = false;
};

// ===========================================================================
// Phases
// ===========================================================================

// Every slot filled whole, then read back with each lane on a different slot
void sweep_every_bank(Bench& bench, uint32_t salt) {
  uint16_t data[kBanks][kChannels];
  for (uint32_t slot = 0; slot < kCacheLines; ++slot) {
    for (int texel = 0; texel < kBanks; ++texel) {
      for (int channel = 0; channel < kChannels; ++channel) {
        data[texel][channel] = bench.pattern(slot, texel, channel, salt);
      }
    }
    bench.fill(slot, 0xFFFF, data);
    bench.idle_read_slots();
    bench.step();
  }
  uint32_t slots[kLanes];
  for (uint32_t base = 0; base < kCacheLines; ++base) {
    for (int lane = 0; lane < kLanes; ++lane) {
      slots[lane] = (base + lane * 37) % kCacheLines;
    }
    bench.read(slots);
    bench.step();
  }
}

// Random masked fills and reads, including a read of the slot being filled
void random_traffic(Bench& bench, uint64_t cycles, uint32_t slot_span) {
  auto& rng = bench.rng();
  uint16_t data[kBanks][kChannels];
  uint32_t slots[kLanes];
  for (uint64_t cycle = 0; cycle < cycles && !bench.watchdog(); ++cycle) {
    uint32_t fill_slot = rng() % slot_span;
    bool do_fill = (rng() % 100) < 60;
    bool do_read = (rng() % 100) < 70;
    if (do_fill) {
      uint32_t mask;
      switch (rng() % 4) {
        case 0: mask = 0x00FF; break;
        case 1: mask = 0xFF00; break;
        case 2: mask = static_cast<uint32_t>(rng() & 0xFFFF); break;
        default: mask = 0xFFFF; break;
      }
      for (int texel = 0; texel < kBanks; ++texel) {
        for (int channel = 0; channel < kChannels; ++channel) {
          data[texel][channel] = static_cast<uint16_t>(rng());
        }
      }
      bench.fill(fill_slot, mask, data);
    }
    if (do_read) {
      bool same = (rng() % 4) == 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        slots[lane] = same ? fill_slot : static_cast<uint32_t>(rng() % slot_span);
      }
      bench.read(slots);
    } else {
      bench.idle_read_slots();
    }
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

  // Nothing is known about the store before the first fill
  sweep_every_bank(bench, static_cast<uint32_t>(seed));
  random_traffic(bench, random_cycles / 2, 64);
  random_traffic(bench, random_cycles / 2, kCacheLines);
  sweep_every_bank(bench, static_cast<uint32_t>(seed * 7 + 3));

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
  uint64_t minimum_checks = 2ull * kCacheLines * kLanes;
  if (bench.checks() < minimum_checks) {
    std::printf("ERROR only %llu lane reads were checked, expected at least %llu\n",
                (unsigned long long)bench.checks(), (unsigned long long)minimum_checks);
  }

  bool pass = bench.errors() == 0 && complete && bench.checks() >= minimum_checks &&
              !context->gotError();
  std::printf("%s texstore seed %llu: %llu cycles, %llu lane reads checked, %llu mismatches\n",
              pass ? "PASS" : "FAIL", (unsigned long long)seed,
              (unsigned long long)bench.cycles(), (unsigned long long)bench.checks(),
              (unsigned long long)bench.errors());
  return pass ? 0 : 1;
}
