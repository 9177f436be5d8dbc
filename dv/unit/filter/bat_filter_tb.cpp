// =============================================================================
// bat_filter_tb.cpp: filter unit test against the reference model
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_bits.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

// =============================================================================
// Geometry of the interface
// =============================================================================
#ifndef BAT_PIX_PER_CLK
#define BAT_PIX_PER_CLK 2
#endif

constexpr int kPixPerClk = BAT_PIX_PER_CLK;
constexpr int kPairLanes = kPixPerClk > 2 ? 2 : 1;
constexpr int kPixels = kPixPerClk < 2 ? 1 : 2;
constexpr int kChannels = 3;
constexpr int kBanks = 16;
constexpr int kLanes = 12;
constexpr int kSlotW = 13;
constexpr int kSlots = 1 << kSlotW;
constexpr int kLinW = 16;
constexpr int kPixelW = 30;
constexpr int kLatencyMax = 12;
constexpr int kEye = 0;

// Single bits of a read port of up to 64 bits or of a wide one
inline uint64_t port_bits(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <typename Wide>
uint64_t port_bits(const Wide& wide, int lsb, int width) {
  return bat_get(&wide[0], lsb, width);
}

std::string name2(const char* base, int a, int b = -1) {
  std::string text = std::string(base) + std::to_string(a);
  if (b >= 0) text += "." + std::to_string(b);
  return text;
}

BatLayout request_layout() {
  BatLayout layout;
  layout.add("epoch", 1);
  layout.add("last_of_band", 1);
  layout.add("empty", 1);
  layout.add("pix_valid", 2);
  layout.add("band", 10);
  layout.add("line", 2);
  layout.add("xpair", 12);
  layout.add("miss_seq", 16);
  layout.add("release_lane", 12);
  for (int lane = kLanes - 1; lane >= 0; --lane) {
    layout.add(name2("lane_valid", lane), 1);
    layout.add(name2("lane_slot", lane), kSlotW);
  }
  for (int pix = 1; pix >= 0; --pix) {
    for (int chan = kChannels - 1; chan >= 0; --chan) {
      layout.add(name2("invalid", pix, chan), 1);
      layout.add(name2("fade", pix, chan), 9);
      layout.add(name2("x_low", pix, chan), 4);
      layout.add(name2("y_low", pix, chan), 4);
      layout.add(name2("frac_x", pix, chan), 8);
      layout.add(name2("frac_y", pix, chan), 8);
      layout.add(name2("outside", pix, chan), 4);
    }
  }
  layout.close();
  return layout;
}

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

// =============================================================================
// Stimulus records
// =============================================================================
struct PixelChannel {
  bool valid;
  int32_t u;
  int32_t v;
  uint32_t fade;
};

struct Request {
  bool last_of_band;
  bool empty;
  uint32_t pix_valid;
  uint32_t band;
  uint32_t line;
  uint32_t xpair;
  PixelChannel chan[2][kChannels];
};

struct Expected {
  uint64_t meta;
  uint32_t pix_valid;
  bool empty;
  uint32_t pixel[2];
  Request request;
};

// One record per pair lane, popped together
struct Group {
  Request lane[kPairLanes];
};

struct GroupExpected {
  Expected lane[kPairLanes];
  uint64_t cycle;
};

class FilterTest {
 public:
  explicit FilterTest(uint32_t seed) : rng_(seed) {
    req_ = request_layout();
    wr_ = write_layout();
    cfg_ = frame_cfg_layout();
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb>(context_.get());
    for (int chan = 0; chan < kChannels; ++chan) {
      for (int bank = 0; bank < kBanks; ++bank) {
        for (int slot = 0; slot < kSlots; ++slot) {
          store_[chan][bank][slot] = uint16_t(rng_());
        }
      }
    }
  }
  ~FilterTest() { top_->final(); }

  int run(int requests);

 private:
  // ===========================================================================
  // Source image and texel store
  // ===========================================================================
  uint32_t source_texel(int chan, int x, int y) const {
    uint32_t hash = uint32_t(x) * 0x9E3779B1u ^ uint32_t(y) * 0x85EBCA77u ^ uint32_t(chan) * 0xC2B2AE3Du;
    hash ^= hash >> 15;
    hash *= 0x2C1B3C6Du;
    hash ^= hash >> 13;
    switch (extreme_) {
      case 1: return 0;
      case 2: return 65535;
      default: return hash & 0xFFFF;
    }
  }

  uint32_t slot_for_tile(int chan, int tile_x, int tile_y) {
    uint64_t key = (uint64_t(chan) << 48) | (uint64_t(uint16_t(tile_y)) << 16) | uint16_t(tile_x);
    auto found = tile_slot_.find(key);
    if (found != tile_slot_.end()) {
      request_slots_.insert(found->second);
      return found->second;
    }

    // A slot already used by this request is never reallocated under it
    uint32_t slot = next_slot_;
    while (request_slots_.count(slot)) slot = (slot + 1) % kSlots;
    next_slot_ = (slot + 1 + (rng_() % 7)) % kSlots;
    request_slots_.insert(slot);
    auto previous = slot_tile_.find(slot);
    if (previous != slot_tile_.end()) tile_slot_.erase(previous->second);
    slot_tile_[slot] = key;
    tile_slot_[key] = slot;
    for (int texel = 0; texel < 16; ++texel) {
      int x = tile_x * 4 + (texel & 3);
      int y = tile_y * 4 + (texel >> 2);
      store_[chan][texel][slot] = uint16_t(source_texel(chan, x, y));
    }
    return slot;
  }

  // ===========================================================================
  // Request generation
  // ===========================================================================
  int32_t random_coord(uint32_t size) {
    int32_t span = int32_t(size + 6) * 256;
    int32_t coord = int32_t(rng_() % uint32_t(span)) - 3 * 256;
    switch (rng_() % 8) {
      case 0: coord &= ~255; break;                       // texel centre
      case 1: coord = (coord & ~(4 * 256 - 1)); break;    // tile edge
      case 2: coord = (coord & ~(4 * 256 - 1)) - 1; break; // just before a tile edge
      default: break;
    }
    return coord;
  }

  uint32_t random_fade() {
    switch (rng_() % 6) {
      case 0: return 256;
      case 1: return 0;
      case 2: return 256;
      default: return rng_() % 257;
    }
  }

  bat_footprint_t footprint(const PixelChannel& pc) const {
    bat_footprint_t fp;
    bat_footprint(pc.u, pc.v, buf_width_, buf_height_, pc.valid ? 1 : 0, &fp);
    if (!pc.valid) {
      for (int texel = 0; texel < 4; ++texel) fp.weight[texel] = 0;
    }
    return fp;
  }

  // Pixels of one pair lane at random positions, split by the footprint rule.
  // With one pixel per clock the pixel sits in slot 0.
  Request random_lane(bool* split) {
    Request pair{};
    pair.pix_valid = 3;
    for (int chan = 0; chan < kChannels; ++chan) {
      PixelChannel& left = pair.chan[0][chan];
      PixelChannel& right = pair.chan[1][chan];
      left.valid = (rng_() % 12) != 0;
      right.valid = (rng_() % 12) != 0;
      left.u = random_coord(buf_width_);
      left.v = random_coord(buf_height_);
      int32_t step = (rng_() % 3 == 0) ? 1024 : 512;
      right.u = left.u + int32_t(rng_() % uint32_t(2 * step)) - step;
      right.v = left.v + int32_t(rng_() % uint32_t(2 * step)) - step;
      left.fade = random_fade();
      right.fade = random_fade();
    }
    *split = false;
    if (kPixels == 1) {
      pair.pix_valid = 1u << (rng_() & 1);
      return pair;
    }
    for (int chan = 0; chan < kChannels; ++chan) {
      bat_footprint_t left = footprint(pair.chan[0][chan]);
      bat_footprint_t right = footprint(pair.chan[1][chan]);
      if (bat_pair_split(&left, &right)) *split = true;
    }
    if ((rng_() % 10) == 0 && !*split) pair.pix_valid = 1u << (rng_() & 1);
    return pair;
  }

  // A group whose lanes share band, line and flags. When any lane splits the
  // group goes out twice, first with slot 0 of the split lanes and every
  // pixel of the others, then with slot 1 of the split lanes only.
  void make_group(std::deque<Group>& out) {
    uint32_t band = rng_() & 1023;
    uint32_t line = rng_() & 3;
    uint32_t first_xpair = (rng_() & 4095) / kPairLanes * kPairLanes;
    bool last_of_band = (rng_() % 16) == 0;
    bool empty = (rng_() % 40) == 0;
    Group group{};
    bool split[kPairLanes] = {};
    bool any_split = false;
    for (int lane = 0; lane < kPairLanes; ++lane) {
      Request& request = group.lane[lane];
      if (empty) {
        request = Request{};
        request.pix_valid = 0;
      } else {
        request = random_lane(&split[lane]);
      }
      request.band = band;
      request.line = line;
      request.xpair = first_xpair + lane;
      request.empty = empty;
      request.last_of_band = empty || last_of_band;
      any_split = any_split || split[lane];
    }
    if (!any_split) {
      out.push_back(group);
      return;
    }
    ++splits_;
    Group first = group;
    Group second = group;
    for (int lane = 0; lane < kPairLanes; ++lane) {
      first.lane[lane].last_of_band = false;
      first.lane[lane].pix_valid = split[lane] ? 1 : group.lane[lane].pix_valid;
      second.lane[lane].pix_valid = split[lane] ? 2 : 0;
    }
    out.push_back(first);
    out.push_back(second);
  }

  // ===========================================================================
  // Request encoding and expected output
  // ===========================================================================
  void field(const char* name, uint64_t value) {
    const BatLayout::Field& f = req_.at(name);
    if (f.lsb < 0) {
      std::printf("FAIL: unknown field %s\n", name);
      std::exit(1);
    }
    bat_put(&top_->tag_filter_req[0], lane_base_ + f.lsb, f.width, value);
  }

  void field(const std::string& name, uint64_t value) { field(name.c_str(), value); }

  void noise_requests() {
    int width = kPairLanes * req_.width();
    for (int bit = 0; bit < width; bit += 32) {
      bat_put(&top_->tag_filter_req[0], bit, std::min(32, width - bit), rng_());
    }
  }

  // A slot read by one lane of the group is never reallocated for another
  void encode(const Group& group, GroupExpected& expected) {
    noise_requests();
    request_slots_.clear();
    for (int lane = 0; lane < kPairLanes; ++lane) {
      lane_base_ = lane * req_.width();
      encode_lane(group.lane[lane], expected.lane[lane]);
    }
    lane_base_ = 0;
  }

  void encode_lane(const Request& request, Expected& expected) {
    field("last_of_band", request.last_of_band);
    field("empty", request.empty);
    field("pix_valid", request.pix_valid);
    field("band", request.band);
    field("line", request.line);
    field("xpair", request.xpair);

    int lane_tile_x[kLanes];
    int lane_tile_y[kLanes];
    bool lane_used[kLanes] = {};
    for (int lane = 0; lane < kLanes; ++lane) {
      field(name2("lane_valid", lane), 0);
    }

    expected.request = request;
    expected.pix_valid = request.pix_valid;
    expected.empty = request.empty;
    expected.pixel[0] = expected.pixel[1] = 0;
    for (int pix = 0; pix < kPixels; ++pix) {
      uint32_t comp[kChannels] = {};
      bool pixel_on = !request.empty &&
                      (kPixels == 1 ? request.pix_valid != 0 : ((request.pix_valid >> pix) & 1));
      for (int chan = 0; chan < kChannels; ++chan) {
        const PixelChannel& pc = request.chan[pix][chan];
        bat_footprint_t fp = footprint(pc);
        if (pixel_on) {
          field(name2("invalid", pix, chan), pc.valid ? 0 : 1);
          field(name2("fade", pix, chan), pc.fade);
          field(name2("x_low", pix, chan), uint32_t(fp.x0) & 15);
          field(name2("y_low", pix, chan), uint32_t(fp.y0) & 15);
          field(name2("frac_x", pix, chan), fp.fx);
          field(name2("frac_y", pix, chan), fp.fy);
          field(name2("outside", pix, chan), fp.outside);
        }
        uint32_t texels[4];
        for (int texel = 0; texel < 4; ++texel) {
          int x = fp.x0 + (texel & 1);
          int y = fp.y0 + (texel >> 1);
          if ((fp.outside >> texel) & 1) {
            texels[texel] = bat_border16(border_[chan]);
          } else {
            texels[texel] = source_texel(chan, x, y);
          }
          if (pixel_on && ((fp.fetch >> texel) & 1)) {
            int tile_x = x >> 2;
            int tile_y = y >> 2;
            int tile_class = ((tile_x & 3) + 2 * (tile_y & 1)) & 3;
            int lane = chan * 4 + tile_class;
            if (lane_used[lane] && (lane_tile_x[lane] != tile_x || lane_tile_y[lane] != tile_y)) {
              std::printf("FAIL: stimulus puts two tiles in lane %d\n", lane);
              std::exit(1);
            }
            lane_used[lane] = true;
            lane_tile_x[lane] = tile_x;
            lane_tile_y[lane] = tile_y;
          }
        }
        comp[chan] = bat_bilinear(texels, fp.fx, fp.fy, pc.fade, pc.valid ? 1 : 0, border_[chan]);
      }
      if (pixel_on) expected.pixel[pix] = bat_pack_pixel(comp[0], comp[1], comp[2]);
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lane_used[lane]) {
        uint32_t slot = slot_for_tile(lane / 4, lane_tile_x[lane], lane_tile_y[lane]);
        field(name2("lane_valid", lane), 1);
        field(name2("lane_slot", lane), slot);
      }
    }
    expected.meta = (uint64_t(request.last_of_band) << 27) | (uint64_t(request.empty) << 26) |
                    (uint64_t(request.pix_valid) << 24) | (uint64_t(request.band) << 14) |
                    (uint64_t(request.line) << 12) | request.xpair;
  }

  void set_border(uint32_t red, uint32_t green, uint32_t blue) {
    border_[0] = red;
    border_[1] = green;
    border_[2] = blue;
    const BatLayout::Field& f = cfg_.at(kEye == 0 ? "border0" : "border1");
    bat_put(&top_->regs_filter_frame_cfg[0], f.lsb, f.width, bat_pack_pixel(red, green, blue));
  }

  // ===========================================================================
  // Clocking and checking
  // ===========================================================================
  void step();
  bool check_write();

  std::mt19937 rng_;
  BatLayout req_;
  BatLayout wr_;
  BatLayout cfg_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  uint16_t store_[kChannels][kBanks][kSlots];
  std::map<uint64_t, uint32_t> tile_slot_;
  std::map<uint32_t, uint64_t> slot_tile_;
  std::set<uint32_t> request_slots_;
  uint32_t next_slot_ = 0;
  int lane_base_ = 0;
  uint32_t buf_width_ = 16;
  uint32_t buf_height_ = 16;
  uint32_t border_[kChannels] = {};
  int extreme_ = 0;
  uint64_t cycle_ = 0;
  std::deque<GroupExpected> expected_;
  uint32_t read_data_[kPairLanes][kChannels][kBanks] = {};
  bool read_lane_[kPairLanes][kChannels][kBanks] = {};
  bool read_pending_ = false;
  uint64_t stalls_ = 0;
  bool held_ = false;
  GroupExpected held_expected_{};
  int errors_ = 0;
  uint64_t writes_checked_ = 0;
  uint64_t pixels_checked_ = 0;
  uint64_t splits_ = 0;
  uint64_t resets_ = 0;
};

void FilterTest::step() {
  context_->timeInc(1);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk = 0;
  top_->eval();
  ++cycle_;
}

bool FilterTest::check_write() {
  if (!top_->filter_rob_write_valid) return true;
  const uint32_t* words = &top_->filter_rob_write[0];
  if (expected_.empty()) {
    std::printf("FAIL: cycle %llu unexpected write meta %llx\n", (unsigned long long)cycle_,
                (unsigned long long)bat_get(words, wr_.at("xpair").lsb, 28));
    return false;
  }
  GroupExpected group = expected_.front();
  expected_.pop_front();
  bool all_good = true;
  for (int lane = 0; lane < kPairLanes; ++lane) {
    int base = lane * wr_.width();
    const Expected& exp = group.lane[lane];
    uint64_t meta = bat_get(words, base + wr_.at("xpair").lsb, 28);
    uint32_t pixel[2] = {uint32_t(bat_get(words, base + wr_.at("pixel0").lsb, kPixelW)),
                         uint32_t(bat_get(words, base + wr_.at("pixel1").lsb, kPixelW))};
    bool good = (meta == exp.meta);
    if (!exp.empty) {
      for (int pix = 0; pix < kPixels; ++pix) {
        bool on = kPixels == 1 ? exp.pix_valid != 0 : ((exp.pix_valid >> pix) & 1);
        if (on) {
          ++pixels_checked_;
          if (pixel[pix] != exp.pixel[pix]) good = false;
        }
      }
    }
    // Slot 1 is not built with one pixel per clock
    if (kPixels == 1 && pixel[1] != 0) good = false;
    ++writes_checked_;
    if (!good) {
      std::printf("FAIL: cycle %llu lane %d write meta %llx pixels %08x %08x expected meta %llx "
                  "pixels %08x %08x\n",
                  (unsigned long long)cycle_, lane, (unsigned long long)meta, pixel[0], pixel[1],
                  (unsigned long long)exp.meta, exp.pixel[0], exp.pixel[1]);
      for (int pix = 0; pix < kPixels; ++pix) {
        for (int chan = 0; chan < kChannels; ++chan) {
          const PixelChannel& pc = exp.request.chan[pix][chan];
          std::printf("  pixel %d channel %d valid %d u %d v %d fade %u\n", pix, chan, pc.valid,
                      pc.u, pc.v, pc.fade);
        }
      }
      std::printf("  buffer %u x %u\n", buf_width_, buf_height_);
    }
    all_good = all_good && good;
  }
  return all_good;
}

int FilterTest::run(int requests) {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->tag_filter_req_valid = 0;
  top_->texstore_filter_rd_stall = 0;
  set_border(0, 511, 1023);
  top_->eval();
  for (int i = 0; i < 4; ++i) step();
  top_->rst_n = 1;
  top_->eval();

  // Directed phases first, then random mixes
  struct Phase {
    uint32_t width, height, red, green, blue;
    int extreme;
  };
  const Phase phases[] = {
      {16, 16, 0, 511, 1023, 2},  {16, 16, 512, 513, 1022, 1}, {1, 1, 100, 200, 300, 0},
      {5, 3, 1023, 0, 512, 0},    {64, 48, 0, 0, 0, 0},         {300, 200, 777, 31, 32, 0},
      {4, 64, 511, 512, 1, 0},    {97, 13, 123, 456, 789, 0},
  };
  const int phase_count = int(sizeof(phases) / sizeof(phases[0]));
  int per_phase = requests / phase_count + 1;

  std::deque<Group> pending;
  int issued = 0;
  int phase = -1;
  int phase_issued = per_phase;
  uint64_t next_reset = 2000 + rng_() % 4000;
  uint64_t watchdog = uint64_t(requests) * 40 + 10000;

  while (issued < requests || !pending.empty() || !expected_.empty()) {
    if (cycle_ > watchdog) {
      std::printf("FAIL: watchdog at cycle %llu, %zu writes outstanding\n",
                  (unsigned long long)cycle_, expected_.size());
      return 1;
    }

    // Phase change only while the pipeline is empty
    if (phase_issued >= per_phase && pending.empty() && expected_.empty()) {
      phase = (phase + 1) % phase_count;
      phase_issued = 0;
      buf_width_ = phases[phase].width;
      buf_height_ = phases[phase].height;
      extreme_ = phases[phase].extreme;
      set_border(phases[phase].red, phases[phase].green, phases[phase].blue);
      tile_slot_.clear();
      slot_tile_.clear();
      for (int i = 0; i < 3; ++i) {
        top_->tag_filter_req_valid = 0;
        top_->eval();
        if (!check_write()) ++errors_;
        step();
      }
    }

    // Reset in mid-traffic
    if (cycle_ == next_reset) {
      top_->rst_n = 0;
      top_->eval();
      expected_.clear();
      read_pending_ = false;
      held_ = false;
      top_->tag_filter_req_valid = 0;
      ++resets_;
      for (int i = 0; i < 3; ++i) {
        if (top_->filter_tag_req_ready || top_->filter_rob_write_valid) {
          std::printf("FAIL: filter active during reset\n");
          ++errors_;
        }
        step();
      }
      top_->rst_n = 1;
      top_->eval();
      next_reset = cycle_ + 3000 + rng_() % 6000;
    }

    // Offer the next request with random gaps
    bool offer = false;
    if (pending.empty() && issued < requests && phase_issued < per_phase) {
      make_group(pending);
      ++issued;
      ++phase_issued;
    }
    if (!pending.empty() && (held_ || (rng_() % 4) != 0)) offer = true;

    top_->tag_filter_req_valid = offer ? 1 : 0;
    if (offer) {
      // An offered request stays unchanged until it is taken
      if (!held_) encode(pending.front(), held_expected_);
    } else {
      noise_requests();
    }

    // The texel store stalls reads in random cycles
    bool stall = (rng_() % 8) == 0;
    top_->texstore_filter_rd_stall = stall ? 1 : 0;
    stalls_ += stall;

    // Texel store data of the previous cycle's read, noise in lanes not read
    for (int lane = 0; lane < kPairLanes; ++lane) {
      for (int chan = 0; chan < kChannels; ++chan) {
        for (int bank = 0; bank < kBanks; ++bank) {
          uint32_t value = read_pending_ && read_lane_[lane][chan][bank]
                               ? read_data_[lane][chan][bank]
                               : (rng_() & 0xFFFF);
          int index = (lane * kChannels + chan) * kBanks + bank;
          bat_put(&top_->texstore_filter_rd_data[0], index * kLinW, kLinW, value);
        }
      }
    }
    top_->eval();

    if (!check_write()) ++errors_;

    bool pop = offer && top_->filter_tag_req_ready;
    if (stall && top_->filter_tag_req_ready) {
      std::printf("FAIL: cycle %llu request ready during a read stall\n",
                  (unsigned long long)cycle_);
      ++errors_;
    }
    if (pop != bool(top_->filter_texstore_rd_en)) {
      std::printf("FAIL: cycle %llu read enable %d for pop %d\n", (unsigned long long)cycle_,
                  top_->filter_texstore_rd_en, pop);
      ++errors_;
    }
    read_pending_ = top_->filter_texstore_rd_en;
    for (int lane = 0; lane < kPairLanes; ++lane) {
      for (int chan = 0; chan < kChannels; ++chan) {
        int used_in_bank[4] = {};
        for (int bank = 0; bank < kBanks; ++bank) {
          int index = (lane * kChannels + chan) * kBanks + bank;
          uint32_t slot =
              uint32_t(bat_get(&top_->filter_texstore_rd_slot[0], index * kSlotW, kSlotW));
          read_data_[lane][chan][bank] = store_[chan][bank][slot];
          read_lane_[lane][chan][bank] = port_bits(top_->filter_texstore_rd_lane, index, 1) != 0;
          if (read_pending_ && read_lane_[lane][chan][bank]) {
            ++used_in_bank[2 * ((bank / 4) % 2) + bank % 2];
          }
        }
        // With one pixel per clock the store serves one texel per physical bank
        if (kPixels == 1 && *std::max_element(used_in_bank, used_in_bank + 4) > 1) {
          std::printf("FAIL: cycle %llu lane %d channel %d reads two texels of one bank\n",
                      (unsigned long long)cycle_, lane, chan);
          ++errors_;
        }
      }
    }
    held_ = offer && !pop;
    if (pop) {
      held_expected_.cycle = cycle_;
      expected_.push_back(held_expected_);
      pending.pop_front();
    }
    if (!expected_.empty() && cycle_ - expected_.front().cycle > kLatencyMax) {
      std::printf("FAIL: write for the pop at cycle %llu is late\n",
                  (unsigned long long)expected_.front().cycle);
      return 1;
    }
    step();
    if (errors_ > 10) break;
  }

  std::printf("filter at PIX_PER_CLK %d: %llu lane writes, %llu pixels checked, %llu split "
              "groups, %llu resets, %llu stalls, %llu cycles\n",
              kPixPerClk, (unsigned long long)writes_checked_, (unsigned long long)pixels_checked_,
              (unsigned long long)splits_, (unsigned long long)resets_,
              (unsigned long long)stalls_, (unsigned long long)cycle_);
  if (writes_checked_ == 0 || pixels_checked_ == 0) {
    std::printf("FAIL: nothing was checked\n");
    return 1;
  }
  if (kPixels == 2 && splits_ == 0) {
    std::printf("FAIL: no step over two texels was split\n");
    return 1;
  }
  return errors_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int requests = 20000;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));
  arg = Verilated::commandArgsPlusMatch("requests=");
  if (arg && *arg) requests = std::atoi(arg + 10);

  auto test = std::make_unique<FilterTest>(seed);
  int result = test->run(requests);
  std::printf("%s: filter seed %u\n", result == 0 ? "PASS" : "FAIL", seed);
  return result;
}
