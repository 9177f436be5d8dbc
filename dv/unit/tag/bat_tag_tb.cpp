// =============================================================================
// bat_tag_tb.cpp: tag unit test against an independent cache model
// =============================================================================

#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <array>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_model.h"
#include "verilated.h"

namespace {

// =============================================================================
// Field layout, least significant field first
// =============================================================================
constexpr int kChannels = 3;
constexpr int kBanks = 4;
constexpr int kLanes = kChannels * kBanks;

// Pixel rate of the build, given by -DBAT_PIX_PER_CLK
#ifndef BAT_PIX_PER_CLK
#define BAT_PIX_PER_CLK 2
#endif
constexpr int kPixPerClk = BAT_PIX_PER_CLK;
static_assert(kPixPerClk == 1 || kPixPerClk == 2 || kPixPerClk == 4, "PIX_PER_CLK 1, 2 or 4");
constexpr int kPairLanes = kPixPerClk > 2 ? 2 : 1;
constexpr bool kOnePixel = kPixPerClk == 1;

// Cache size of the build, given by -DBAT_CACHE_LINES
#ifndef BAT_CACHE_LINES
#define BAT_CACHE_LINES 8192
#endif
constexpr int kCacheLines = BAT_CACHE_LINES;
constexpr int kBankSlots = kCacheLines / kBanks;
constexpr int kTagWays = 8;
constexpr int kStampBands = 32;

constexpr int kCoordW = 24;
constexpr int kChanCoordW = 58;  // v, u, fade, invalid
constexpr int kPixCoordW = kChannels * kChanCoordW;
constexpr int kPairXpair = 2 * kPixCoordW;
constexpr int kPairLine = kPairXpair + 12;
constexpr int kPairBand = kPairLine + 2;
constexpr int kPairPixValid = kPairBand + 10;
constexpr int kPairEmpty = kPairPixValid + 2;
constexpr int kPairLast = kPairEmpty + 1;
constexpr int kPairFrameStart = kPairLast + 1;
constexpr int kPairW = kPairFrameStart + 2;  // epoch last

constexpr int kSampW = 38;  // outside, frac_y, frac_x, y_low, x_low, fade, invalid
constexpr int kLaneW = 14;
constexpr int kReqLane = 2 * kChannels * kSampW;
constexpr int kReqRelease = kReqLane + kLanes * kLaneW;
constexpr int kReqMissSeq = kReqRelease + kLanes;
constexpr int kReqXpair = kReqMissSeq + 16;
constexpr int kReqLine = kReqXpair + 12;
constexpr int kReqBand = kReqLine + 2;
constexpr int kReqPixValid = kReqBand + 10;
constexpr int kReqEmpty = kReqPixValid + 2;
constexpr int kReqLast = kReqEmpty + 1;
constexpr int kReqW = kReqLast + 2;  // epoch last

constexpr int kFormatRgba16f = 3;

struct Bits {
  std::vector<uint32_t> words;
  explicit Bits(int width) : words((width + 31) / 32, 0) {}
  void put(int lsb, int width, uint64_t value) {
    for (int index = 0; index < width; ++index) {
      int bit = lsb + index;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> index) & 1) {
        words[bit / 32] |= mask;
      } else {
        words[bit / 32] &= ~mask;
      }
    }
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int index = 0; index < width; ++index) {
      int bit = lsb + index;
      value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << index;
    }
    return value;
  }
};

template <std::size_t N>
void to_port(VlWide<N>& port, const Bits& bits) {
  for (std::size_t index = 0; index < N; ++index) port[index] = bits.words[index];
}

template <std::size_t N>
Bits from_port(const VlWide<N>& port, int width) {
  Bits bits(width);
  for (std::size_t index = 0; index < N; ++index) bits.words[index] = port[index];
  return bits;
}

// =============================================================================
// Run state
// =============================================================================
std::mt19937_64 rng;
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 25) {
    std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle, what.c_str());
  }
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

int64_t between(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

double uniform(double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

// =============================================================================
// Test settings
// =============================================================================
struct Settings {
  std::string test = "walk";
  uint64_t pairs = 60000;
  double scale_low = 0.8;
  double scale_high = 1.3;
  double max_angle = 0.26;
  double chroma = 1.5;
  double error_rate = 0.003;
  double abandon_rate = 0.03;
  double buffer_change_rate = 0.5;
  double reset_rate = 0.0;  // per band
  double walk_gap = 0.05;
  double filter_stall = 0.3;
  double miss_stall = 0.2;
  double long_miss_stall = 0.0;  // per cycle, starts a stall of hundreds of cycles
  double invalid_rate = 0.02;
  int latency_low = 20;
  int latency_high = 400;
  int width = 128;     // output pixels per line
  int bands = 12;      // bands per frame
  bool same_rows = false;
  bool alternate = false;   // pairs jump between two tiles of one class
  double slow_miss_rate = 0.0;
  bool large_buffer = false;
  bool scatter = false;  // every pair and channel at a random place
  bool same_set = false;  // misses of one set of the 256-line cache in a row
  int set_rows = 0;       // tile rows of that set read in turn, 0 for none
  int set_run = 1;        // pairs read on one row before the next
  bool chroma_rows = false;  // channels trail each other by whole bands in one set
  bool group_drain = false;  // a new tile group waits for the unit to drain
  int drain_quiet = 0;  // cycles the drained state must last before the group
  bool victim_script = false;  // directed bands of the victim order scripts
  double partial_rate = 0.01;  // groups with a lane short of pixels, four per clock
  double max_wait_share = 0.0;  // throughput limit, 0 for none
  double one_lane_split_rate = 0.0;  // directed groups, four per clock
};

// =============================================================================
// Chromatic band pattern
// =============================================================================
// Every tile sits in class 3 and set 4 of the 256-line build. In band b red,
// green and blue first read the row tiles b + 2, b + 1 and b, so a row tile is
// read in three bands running. Three filler tiles, each read once by every
// channel, follow further along the line.
constexpr int kChromaFillers = 3;
constexpr int kChromaGroupPairs = 6;
constexpr int kChromaWays = 8;
constexpr int kChromaPlacePairs = 256;  // xpair step between groups

struct ChromaTile {
  uint32_t tx = 0;
  uint32_t ty = 0;
};

ChromaTile chroma_tile(int index) {
  return {uint32_t(1 + 32 * (index % 12)), uint32_t(1 + 8 * (index / 12))};
}

// Red, green and blue tile of one group of pairs
struct ChromaGroup {
  int place = 0;
  int tile[kChannels] = {};
};

std::vector<ChromaGroup> chroma_band_groups(int bands, int band) {
  std::vector<ChromaGroup> groups;
  groups.push_back({0, {band + 2, band + 1, band}});
  for (int filler = 0; filler < kChromaFillers; ++filler) {
    int tile = bands + 2 + band * kChromaFillers + filler;
    groups.push_back({1 + filler, {tile, tile, tile}});
  }
  return groups;
}

uint64_t chroma_unique_tiles(int bands) { return uint64_t(bands) * (1 + kChromaFillers) + 2; }

// Misses of the pattern in the one 8-way set. Invalid ways go first. Then
// the free way whose last use is the most bands ago goes first (by_age), or
// any free way (not by_age). Ties go to the first way
// from the one after the last allocation. Every group starts drained but for
// the last request of the group before, so only that group's tiles and those
// of the running job can hold a reference or a fill.
uint64_t chroma_expected_misses(int bands, bool by_age) {
  struct Way {
    bool valid = false;
    int tile = 0;
    int last_use = 0;
  };
  Way ways[kChromaWays];
  int rotate = 0;
  uint64_t misses = 0;
  for (int band = 0; band < bands; ++band) {
    std::set<int> before;
    for (const ChromaGroup& group : chroma_band_groups(bands, band)) {
      std::set<int> taken = before;
      before.clear();
      for (int tile : group.tile) before.insert(tile);
      std::set<int> looked;
      for (int tile : group.tile) {
        if (looked.count(tile)) continue;
        looked.insert(tile);
        int hit = -1;
        for (int way = 0; way < kChromaWays; ++way) {
          if (ways[way].valid && ways[way].tile == tile) hit = way;
        }
        if (hit < 0) {
          misses += 1;
          int best = -1;
          int best_rank = -1;
          for (int step = 0; step < kChromaWays; ++step) {
            int way = (rotate + step) % kChromaWays;
            if (ways[way].valid && taken.count(ways[way].tile)) continue;
            int rank = !ways[way].valid ? 1 << 20 : (by_age ? band - ways[way].last_use : 0);
            if (rank > best_rank) {
              best = way;
              best_rank = rank;
            }
          }
          if (best < 0) return ~uint64_t(0);
          hit = best;
          ways[hit].valid = true;
          ways[hit].tile = tile;
          rotate = (hit + 1) % kChromaWays;
        }
        ways[hit].last_use = band;
        taken.insert(tile);
      }
    }
  }
  return misses;
}

// =============================================================================
// Victim order scripts
// =============================================================================
// Every visit reads one tile per channel for kVisitPairs pairs and then one
// pair on a class 0 tile. The request that the unit keeps between visits then
// holds no reference in bank 3, and a visit waits until the unit has drained,
// so each lookup of bank 3 sees every line of the set free but those of its
// own visit.
constexpr int kVisitPairs = 2;
constexpr int kScriptBank = 3;
const ChromaTile kSeparatorTile = {4, 4};

struct Visit {
  int tile[kChannels] = {};
};

using VisitBand = std::vector<Visit>;

Visit visit_of(int tile) { return Visit{{tile, tile, tile}}; }

// Tiles 0 to 23 are the chroma tiles of set 4 in the 256-line build, and
// tiles 24 to 47 lie four texel columns to the right, in set 5
ChromaTile script_tile(int index) {
  ChromaTile tile = chroma_tile(index % 24);
  tile.tx += uint32_t(4 * (index / 24));
  return tile;
}

// Set of a tile as the cache replacement rule of the specification gives it
int spec_set(const ChromaTile& tile) {
  int sets = kCacheLines / 32;
  int bits = 0;
  while ((1 << bits) < sets) ++bits;
  uint32_t reversed = 0;
  for (int bit = 0; bit < bits; ++bit) {
    if ((tile.ty >> bit) & 1) reversed |= 1u << (bits - 1 - bit);
  }
  return int(((tile.tx / 4) % uint32_t(sets)) ^ reversed);
}

// Stamp wrap. Line 0 of set 4 is last used in band 0 and lines 1 to 7 in
// bands 25 to 31, so in band 32 line 0 looks new and line 1 goes first.
// In set 5 line 0 is last used in band 40, line 1 in band 41 and the others
// in band 71, so in band 72 line 1 (31 bands) goes before line 0 (32 bands).
std::vector<VisitBand> stamp_wrap_script() {
  std::vector<VisitBand> bands;
  VisitBand fill;
  for (int tile = 0; tile < kTagWays; ++tile) fill.push_back(visit_of(tile));
  bands.push_back(fill);
  for (int band = 1; band < 32; ++band) {
    VisitBand reads;
    for (int tile = 1; tile < kTagWays; ++tile) {
      if (band <= 24 + tile) reads.push_back(visit_of(tile));
    }
    bands.push_back(reads);
  }
  bands.push_back({visit_of(8)});
  bands.push_back({visit_of(9)});
  for (int band = 34; band < 38; ++band) bands.push_back({visit_of(8)});
  bands.push_back({visit_of(10), visit_of(0)});
  bands.push_back({visit_of(11)});

  VisitBand fill_next;
  for (int tile = 24; tile < 24 + kTagWays; ++tile) fill_next.push_back(visit_of(tile));
  bands.push_back(fill_next);
  bands.push_back({visit_of(25)});
  for (int band = 42; band < 72; ++band) {
    VisitBand reads;
    for (int tile = 26; tile < 24 + kTagWays; ++tile) reads.push_back(visit_of(tile));
    bands.push_back(reads);
  }
  bands.push_back({visit_of(32)});
  bands.push_back({visit_of(33)});
  bands.push_back({visit_of(34), visit_of(35)});
  return bands;
}

// Ties within a band. Several lines of set 4 share their last band, and the
// rotation after the bank's last allocation chooses among them, wrapping past
// way 7 and continuing from an allocation in set 5. In the last band every
// line ties, and a visit with a hit in channel 0 on the way after the last
// allocation and a miss in the others must pass over the line it holds.
std::vector<VisitBand> stamp_tie_script() {
  std::vector<VisitBand> bands;
  VisitBand fill;
  for (int tile = 0; tile < kTagWays; ++tile) fill.push_back(visit_of(tile));
  bands.push_back(fill);
  bands.push_back({visit_of(1), visit_of(3), visit_of(4)});
  bands.push_back({visit_of(8), visit_of(9), visit_of(10)});
  bands.push_back({visit_of(8), visit_of(9), visit_of(11), visit_of(12)});
  bands.push_back({visit_of(13), visit_of(3), visit_of(14), visit_of(15)});
  bands.push_back({visit_of(16), visit_of(17), visit_of(24), visit_of(25), visit_of(26)});
  bands.push_back({visit_of(18), visit_of(19), visit_of(20)});
  bands.push_back({Visit{{21, 22, 22}}, visit_of(27), visit_of(23)});
  bands.push_back({visit_of(0), visit_of(1), visit_of(2), visit_of(4)});
  bands.push_back({visit_of(2), visit_of(23), visit_of(4), visit_of(20), visit_of(21),
                   visit_of(22), visit_of(0), visit_of(1), Visit{{20, 5, 5}}, visit_of(6)});
  return bands;
}

std::vector<VisitBand> victim_script(const std::string& test) {
  return test == "stamp_wrap" ? stamp_wrap_script() : stamp_tie_script();
}

uint64_t victim_script_pairs(const std::vector<VisitBand>& script) {
  uint64_t pairs = 0;
  for (const VisitBand& band : script) pairs += band.size() * (kVisitPairs + 1);
  return pairs;
}

// Ranks that the scripts must tell apart from the stated order
enum class TieRule { kBank, kSet, kWayZero };

struct VictimRule {
  bool wrap_ages = true;
  TieRule tie = TieRule::kBank;
};

struct ScriptMiss {
  int tile = 0;
  int set = 0;
  int way = 0;
  int band = 0;
  bool operator==(const ScriptMiss& other) const {
    return tile == other.tile && set == other.set && way == other.way;
  }
};

// Misses of bank 3 under the victim order of the specification: free invalid
// ways first, then the free way whose last use is the most bands ago, modulo
// 32, and among equals the first way at or after the one following the
// bank's last allocation. Lines of the running visit hold references or
// fills and are not free. An empty list means the script cannot run.
std::vector<ScriptMiss> victim_script_misses(const std::vector<VisitBand>& script,
                                             const VictimRule& rule) {
  struct Way {
    bool valid = false;
    int tile = -1;
    int last_use = 0;
  };
  std::map<int, std::array<Way, kTagWays>> sets;
  std::map<int, int> set_rotate;
  int bank_rotate = 0;
  std::vector<ScriptMiss> misses;
  for (int band = 0; band < int(script.size()); ++band) {
    for (const Visit& visit : script[size_t(band)]) {
      std::set<std::pair<int, int>> taken;
      std::set<int> looked;
      for (int tile : visit.tile) {
        if (looked.count(tile)) continue;
        looked.insert(tile);
        ChromaTile where = script_tile(tile);
        if (int((where.tx + 2 * where.ty) % kBanks) != kScriptBank) return {};
        int set = spec_set(where);
        auto& ways = sets[set];
        int hit = -1;
        for (int way = 0; way < kTagWays; ++way) {
          if (ways[size_t(way)].valid && ways[size_t(way)].tile == tile) hit = way;
        }
        if (hit < 0) {
          int start = rule.tie == TieRule::kBank  ? bank_rotate
                      : rule.tie == TieRule::kSet ? set_rotate[set]
                                                  : 0;
          int best_rank = -1;
          for (int step = 0; step < kTagWays; ++step) {
            int way = (start + step) % kTagWays;
            if (taken.count({set, way})) continue;
            const Way& line = ways[size_t(way)];
            int age = band - line.last_use;
            if (rule.wrap_ages) age %= kStampBands;
            int rank = line.valid ? age : 1 << 20;
            if (rank > best_rank) {
              hit = way;
              best_rank = rank;
            }
          }
          if (hit < 0) return {};
          misses.push_back({tile, set, hit, band});
          ways[size_t(hit)].valid = true;
          ways[size_t(hit)].tile = tile;
          bank_rotate = (hit + 1) % kTagWays;
          set_rotate[set] = bank_rotate;
        }
        ways[size_t(hit)].last_use = band;
        taken.insert({set, hit});
      }
    }
  }
  return misses;
}

std::string script_miss_text(const ScriptMiss& miss) {
  ChromaTile where = script_tile(miss.tile);
  char text[96];
  std::snprintf(text, sizeof text, "tile (%u, %u) to set %d way %d", where.tx, where.ty, miss.set,
                miss.way);
  return text;
}

// =============================================================================
// Buffers
// =============================================================================
struct Buffer {
  int id = 0;
  uint64_t base = 0;
  uint32_t pitch = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t format = 0;
  uint32_t tile_bytes() const { return format == kFormatRgba16f ? 128 : 64; }
  uint32_t tile_rows() const { return (height + 3) / 4; }
};

std::vector<Buffer> buffers;

Buffer make_buffer(int id, bool large) {
  Buffer buffer;
  buffer.id = id;
  buffer.format = uint32_t(between(0, 3));
  buffer.width = uint32_t(large ? between(1500, 2500) : between(40, 400));
  buffer.height = uint32_t(large ? between(800, 1200) : between(40, 300));
  uint32_t row_bytes = ((buffer.width + 3) / 4) * buffer.tile_bytes();
  buffer.pitch = row_bytes + uint32_t(between(0, 4)) * 128;
  buffer.base = (uint64_t(id + 1) << 30) + uint64_t(between(0, 1000)) * 128;
  return buffer;
}

Bits buffer_bits(const Buffer& buffer) {
  Bits bits(99);
  bits.put(0, 2, buffer.format);
  bits.put(2, 16, buffer.height);
  bits.put(18, 16, buffer.width);
  bits.put(34, 24, buffer.pitch);
  bits.put(58, 40, buffer.base);
  bits.put(98, 1, 1);
  return bits;
}

// =============================================================================
// Pairs and the requests they give
// =============================================================================
struct ChanCoord {
  bool invalid = false;
  uint32_t fade = 256;
  int32_t u = 0;
  int32_t v = 0;
};

struct Pair {
  bool frame_start = false;
  bool last_of_band = false;
  bool empty = false;
  uint32_t pix_valid = 3;
  uint32_t band = 0;
  uint32_t line = 0;
  uint32_t xpair = 0;
  ChanCoord pix[2][kChannels];
  bool drain_before = false;  // testbench only, waits for the unit to drain
};

void put_pair(Bits& bits, int base, const Pair& pair) {
  for (int pix = 0; pix < 2; ++pix) {
    for (int chan = 0; chan < kChannels; ++chan) {
      int lsb = base + pix * kPixCoordW + chan * kChanCoordW;
      const ChanCoord& coord = pair.pix[pix][chan];
      bits.put(lsb, kCoordW, uint32_t(coord.v));
      bits.put(lsb + 24, kCoordW, uint32_t(coord.u));
      bits.put(lsb + 48, 9, coord.fade);
      bits.put(lsb + 57, 1, coord.invalid);
    }
  }
  bits.put(base + kPairXpair, 12, pair.xpair);
  bits.put(base + kPairLine, 2, pair.line);
  bits.put(base + kPairBand, 10, pair.band);
  bits.put(base + kPairPixValid, 2, pair.pix_valid);
  bits.put(base + kPairEmpty, 1, pair.empty);
  bits.put(base + kPairLast, 1, pair.last_of_band);
  bits.put(base + kPairFrameStart, 1, pair.frame_start);
}

// The pair lanes of one clock, lane 0 first
using Group = std::array<Pair, kPairLanes>;

Bits group_bits(const Group& group) {
  Bits bits(kPairLanes * kPairW);
  for (int lane = 0; lane < kPairLanes; ++lane) put_pair(bits, lane * kPairW, group[lane]);
  return bits;
}

// One pixel per clock: the pixel of pair position pix moves to slot 0
Pair single_pixel(const Pair& pair, int pix) {
  Pair single = pair;
  single.pix_valid = 1u << pix;
  for (int chan = 0; chan < kChannels; ++chan) {
    single.pix[0][chan] = pair.pix[pix][chan];
    single.pix[1][chan] = ChanCoord{false, 0, 0, 0};
  }
  return single;
}

struct TileKey {
  int buffer = 0;
  uint32_t tx = 0;
  uint32_t ty = 0;
  bool operator<(const TileKey& other) const {
    if (buffer != other.buffer) return buffer < other.buffer;
    if (ty != other.ty) return ty < other.ty;
    return tx < other.tx;
  }
  bool operator==(const TileKey& other) const {
    return buffer == other.buffer && tx == other.tx && ty == other.ty;
  }
};

std::string tile_name(const TileKey& key) {
  char text[64];
  std::snprintf(text, sizeof text, "buffer %d tile (%u, %u)", key.buffer, key.tx, key.ty);
  return text;
}

struct Expected {
  Pair pair;
  uint32_t pix_mask = 3;
  bool frame_start = false;
  bool last_of_band = false;
  uint64_t accept_cycle = 0;
  bat_footprint_t foot[2][kChannels];
  bool lane_use[kLanes] = {};
  TileKey lane_tile[kLanes];
};

// One request of every pair lane, popped together
using ExpectedGroup = std::array<Expected, kPairLanes>;

// Footprints and lanes of one request, written from the tile classes of the
// interface specification
bool build_lanes(Expected& expected, const Buffer& buffer) {
  bool clash = false;
  for (int pix = 0; pix < (kOnePixel ? 1 : 2); ++pix) {
    for (int chan = 0; chan < kChannels; ++chan) {
      const ChanCoord& coord = expected.pair.pix[pix][chan];
      bool used = kOnePixel ? expected.pair.pix_valid != 0 : ((expected.pair.pix_valid >> pix) & 1);
      bool valid = used && !expected.pair.empty && !coord.invalid;
      bat_footprint(coord.u, coord.v, buffer.width, buffer.height, valid ? 1 : 0,
                    &expected.foot[pix][chan]);
      if (!((expected.pix_mask >> pix) & 1)) continue;
      const bat_footprint_t& foot = expected.foot[pix][chan];
      for (int texel = 0; texel < 4; ++texel) {
        if (!((foot.fetch >> texel) & 1)) continue;
        TileKey key{buffer.id, uint32_t(foot.x0 + (texel & 1)) >> 2,
                    uint32_t(foot.y0 + (texel >> 1)) >> 2};
        int tile_class = int((key.tx + 2 * key.ty) & 3);
        int lane = chan * kBanks + tile_class;
        if (expected.lane_use[lane] && !(expected.lane_tile[lane] == key)) clash = true;
        expected.lane_use[lane] = true;
        expected.lane_tile[lane] = key;
      }
    }
  }
  return !clash;
}

bool pair_splits(const Pair& pair, const Buffer& buffer) {
  if (kOnePixel || pair.empty || pair.pix_valid != 3) return false;
  bool split = false;
  for (int chan = 0; chan < kChannels; ++chan) {
    if (pair.pix[0][chan].invalid || pair.pix[1][chan].invalid) continue;
    bat_footprint_t left, right;
    bat_footprint(pair.pix[0][chan].u, pair.pix[0][chan].v, buffer.width, buffer.height, 1,
                  &left);
    bat_footprint(pair.pix[1][chan].u, pair.pix[1][chan].v, buffer.width, buffer.height, 1,
                  &right);
    split |= bat_pair_split(&left, &right) != 0;
  }
  return split;
}

// =============================================================================
// Walker stimulus
// =============================================================================
struct Mapping {
  double origin_x = 0, origin_y = 0;
  double step_xx = 1, step_xy = 0, step_yx = 0, step_yy = 1;
  double chroma_x[kChannels] = {};
  double chroma_y[kChannels] = {};
};

class Walker {
 public:
  explicit Walker(const Settings& settings) : settings_(settings) {
    if (settings_.victim_script) script_ = victim_script(settings_.test);
  }

  void start_frame(const Buffer& buffer) {
    buffer_ = buffer;
    band_ = 0;
    pending_.clear();
    first_ = true;
    double scale = uniform(settings_.scale_low, settings_.scale_high);
    double angle = uniform(-settings_.max_angle, settings_.max_angle);
    map_.step_xx = scale * std::cos(angle);
    map_.step_xy = settings_.same_rows ? 0.0 : -scale * std::sin(angle);
    map_.step_yx = scale * std::sin(angle);
    map_.step_yy = settings_.same_rows ? 0.0 : scale * std::cos(angle);
    double margin = settings_.same_rows ? 2.0 : -8.0;
    map_.origin_x = uniform(margin, double(buffer.width) * 0.3);
    map_.origin_y = uniform(margin, double(buffer.height) * 0.3);
    for (int chan = 0; chan < kChannels; ++chan) {
      map_.chroma_x[chan] = uniform(-settings_.chroma, settings_.chroma);
      map_.chroma_y[chan] = uniform(-settings_.chroma, settings_.chroma);
    }
  }

  // Next group of the frame, refilling one band at a time
  bool next(Group& group) {
    if (pending_.empty()) {
      if (band_ >= uint32_t(settings_.bands)) return false;
      fill_band();
    }
    group = pending_.front();
    pending_.pop_front();
    return true;
  }

  // Stops the band and leaves the empty marker as its last group
  void abandon() {
    if (pending_.empty() || pending_.front()[0].frame_start) return;
    uint32_t band = pending_.front()[0].band;
    pending_.clear();
    Group marker;
    for (int lane = 0; lane < kPairLanes; ++lane) {
      marker[lane].empty = true;
      marker[lane].last_of_band = true;
      marker[lane].pix_valid = 0;
      marker[lane].band = band;
      marker[lane].xpair = uint32_t(lane);
    }
    pending_.push_back(marker);
    band_ += 1;
  }

  bool mid_band() const { return !pending_.empty() && !pending_.front()[0].last_of_band; }

 private:
  void fill_chroma_band() {
    uint32_t index = 0;
    for (const ChromaGroup& group : chroma_band_groups(settings_.bands, int(band_))) {
      for (int step = 0; step < kChromaGroupPairs; ++step) {
        Pair pair;
        pair.band = band_;
        pair.line = (index / 8) % 4;
        pair.xpair = uint32_t(group.place * kChromaPlacePairs) + index;
        pair.pix_valid = 3;
        pair.drain_before = step == 0;
        for (int pix = 0; pix < 2; ++pix) {
          for (int chan = 0; chan < kChannels; ++chan) {
            ChromaTile tile = chroma_tile(group.tile[chan]);
            ChanCoord& coord = pair.pix[pix][chan];
            coord.u = int32_t(std::floor((4.0 * tile.tx + 1.2 + 0.3 * pix) * 256.0));
            coord.v = int32_t(std::floor((4.0 * tile.ty + 1.2) * 256.0));
            coord.fade = uint32_t(between(0, 256));
          }
        }
        Group single;
        single[0] = pair;
        pending_.push_back(single);
        index += 1;
      }
    }
    close_band();
  }

  // Pairs on one tile per channel, texels 1 to 2 of the tile
  Pair tile_pair(const int (&tiles)[kChannels], uint32_t index) {
    Pair pair;
    pair.band = band_;
    pair.line = (index / 8) % 4;
    pair.xpair = index;
    pair.pix_valid = 3;
    for (int pix = 0; pix < 2; ++pix) {
      for (int chan = 0; chan < kChannels; ++chan) {
        ChromaTile tile = tiles[chan] < 0 ? kSeparatorTile : script_tile(tiles[chan]);
        ChanCoord& coord = pair.pix[pix][chan];
        coord.u = int32_t(std::floor((4.0 * tile.tx + 1.2 + 0.3 * pix) * 256.0));
        coord.v = int32_t(std::floor((4.0 * tile.ty + 1.2) * 256.0));
        coord.fade = uint32_t(between(0, 256));
      }
    }
    return pair;
  }

  void fill_script_band() {
    static const int kSeparator[kChannels] = {-1, -1, -1};
    uint32_t index = 0;
    for (const Visit& visit : script_[band_]) {
      for (int step = 0; step <= kVisitPairs; ++step) {
        Group single;
        single[0] = tile_pair(step < kVisitPairs ? visit.tile : kSeparator, index);
        single[0].drain_before = step == 0;
        pending_.push_back(single);
        index += 1;
      }
    }
    close_band();
  }

  // Flags of the band's first and last group go on every lane
  void close_band() {
    for (Pair& pair : pending_.back()) pair.last_of_band = true;
    if (first_) {
      for (Pair& pair : pending_.front()) pair.frame_start = true;
    }
    first_ = false;
    band_ += 1;
  }

  void fill_band() {
    if (settings_.chroma_rows) {
      fill_chroma_band();
      return;
    }
    if (settings_.victim_script) {
      fill_script_band();
      return;
    }
    int blocks = settings_.width / 16;
    block_invalid_.assign(size_t(blocks) * kChannels, false);
    for (auto&& flag : block_invalid_) flag = chance(settings_.invalid_rate);
    for (int block = 0; block < blocks; ++block) {
      if (kPixPerClk == 2) {
        for (uint32_t line = 0; line < 4; ++line) {
          for (uint32_t offset = 0; offset < 8; ++offset) {
            Group group;
            group[0] = make_pair(block, line, uint32_t(block * 8) + offset);
            pending_.push_back(group);
          }
        }
        continue;
      }

      // Down each group column over the four lines, then right
      for (uint32_t column = 0; column < 16 / uint32_t(kPixPerClk); ++column) {
        for (uint32_t line = 0; line < 4; ++line) {
          Group group;
          if (kOnePixel) {
            Pair pair = make_pair(block, line, uint32_t(block * 8) + column / 2);
            group[0] = single_pixel(pair, int(column & 1));
          } else {
            for (int lane = 0; lane < kPairLanes; ++lane) {
              group[lane] = make_pair(block, line, uint32_t(block * 8) + 2 * column + uint32_t(lane));
            }
            // A lane without its odd pixel or without any pixel now and then
            if (chance(settings_.partial_rate)) {
              int lane = int(between(0, kPairLanes - 1));
              group[lane].pix_valid = uint32_t(between(0, 2));
            }
            if (chance(settings_.one_lane_split_rate)) one_lane_split(group);
          }
          pending_.push_back(group);
        }
      }
    }
    close_band();
  }

  // Four pixels of which exactly one pair spans five texels in red. Red u of
  // pixels 0 to 3 is 0.9, 3.1, 5.3, 7.5 past the base (lane 0 splits) or
  // 0.1, 2.3, 4.9, 7.1 (lane 1 splits), green and blue step one texel.
  void one_lane_split(Group& group) {
    static const double kRedLane0[4] = {0.9, 3.1, 5.3, 7.5};
    static const double kRedLane1[4] = {0.1, 2.3, 4.9, 7.1};
    const double* red = chance(0.5) ? kRedLane0 : kRedLane1;
    double base = std::floor(uniform(4.0, std::max(5.0, double(buffer_.width) - 16.0)));
    double v = uniform(2.0, std::max(3.0, double(buffer_.height) - 4.0));
    for (int lane = 0; lane < kPairLanes; ++lane) {
      group[lane].pix_valid = 3;
      for (int pix = 0; pix < 2; ++pix) {
        int pixel = 2 * lane + pix;
        for (int chan = 0; chan < kChannels; ++chan) {
          ChanCoord& coord = group[lane].pix[pix][chan];
          double u = base + (chan == 0 ? red[pixel] : 1.2 + 0.5 * chan + pixel);
          coord.u = int32_t(std::floor(u * 256.0));
          coord.v = int32_t(std::floor(v * 256.0));
          coord.invalid = false;
        }
      }
    }
  }

  // One pixel pair of the frame mapping
  Pair make_pair(int block, uint32_t line, uint32_t xpair) {
    Pair pair;
    pair.band = band_;
    pair.line = line;
    pair.xpair = xpair;
    pair.pix_valid = 3;
    for (int pix = 0; pix < 2; ++pix) {
      double x = double(xpair * 2 + uint32_t(pix));
      double y = double(band_ * 4 + line);
      for (int chan = 0; chan < kChannels; ++chan) {
        double u = map_.origin_x + map_.step_xx * x + map_.step_xy * y +
                   map_.chroma_x[chan];
        double v = map_.origin_y + map_.step_yx * x + map_.step_yy * y +
                   map_.chroma_y[chan];
        if (settings_.scatter) {
          if (pix == 0) {
            scatter_u_[chan] = uniform(-2.0, double(buffer_.width) + 2.0);
            scatter_v_[chan] = uniform(-2.0, double(buffer_.height) + 2.0);
          }
          u = scatter_u_[chan] + 1.5 * pix;
          v = scatter_v_[chan];
        }
        if (settings_.same_set) {
          // Tiles (1 + 32 c, 1 + 8 k) share class 3 and set 4 of the
          // 256-line build, and 24 of them thrash its eight ways
          u = 5.0 + 128.0 * chan + 0.3 * pix;
          v = double(1 + 8 * (pair.xpair % 8)) * 4.0 + 1.2;
        }
        if (settings_.set_rows > 0) {
          // The same set, one tile row per run of set_run pairs
          uint32_t row = (pair.xpair / uint32_t(settings_.set_run)) % uint32_t(settings_.set_rows);
          u = 5.0 + 128.0 * chan + 0.3 * pix;
          v = double(1 + 8 * row) * 4.0 + 1.2;
        }
        if (settings_.alternate) {
          // Tiles (1, 1) and (5, 1) are both of class 3, and the lanes of one
          // group share one of them
          u = (((xpair / uint32_t(kPairLanes)) & 1) ? 21.0 : 5.0) + 0.3 * pix;
          v = 5.2;
        }
        ChanCoord& coord = pair.pix[pix][chan];
        coord.u = int32_t(std::floor(u * 256.0));
        coord.v = int32_t(std::floor(v * 256.0));
        if (chance(0.05)) coord.u &= ~255;
        if (chance(0.05)) coord.v &= ~255;
        if (chance(0.002)) {
          // Anywhere in the coordinate range
          coord.u = int32_t(between(-(1 << 23), (1 << 23) - 1));
          coord.v = int32_t(between(-(1 << 23), (1 << 23) - 1));
        }
        coord.fade = uint32_t(between(0, 256));
        coord.invalid = block_invalid_[size_t(block) * kChannels + chan];
      }
    }
    return pair;
  }

  const Settings& settings_;
  Buffer buffer_;
  Mapping map_;
  uint32_t band_ = 0;
  bool first_ = true;
  std::deque<Group> pending_;
  std::vector<VisitBand> script_;
  std::vector<bool> block_invalid_;
  double scatter_u_[kChannels] = {};
  double scatter_v_[kChannels] = {};
};

// =============================================================================
// Memory stub
// =============================================================================
struct Outstanding {
  uint64_t due = 0;
  uint32_t slot = 0;
  uint32_t miss_seq = 0;
  bool error = false;
};

// =============================================================================
// Slot model
// =============================================================================
struct SlotState {
  bool allocated = false;
  bool valid = false;  // not invalidated by an error or a buffer change
  bool pending = false;
  bool error_done = false;
  uint64_t error_cycle = 0;
  uint32_t generation = 0;
  TileKey tile;
  int refs = 0;
};

}  // namespace

// =============================================================================
// Testbench
// =============================================================================
int main(int argc, char** argv) {
  // Line buffering keeps the error lines in the log if the run crashes
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  Settings settings;
  uint64_t seed = 1;
  {
    const char* arg;
    if ((arg = context->commandArgsPlusMatch("seed=")) && *arg) seed = std::strtoull(arg + 6, nullptr, 10);
    if ((arg = context->commandArgsPlusMatch("test=")) && *arg) settings.test = std::string(arg + 6);
    if ((arg = context->commandArgsPlusMatch("pairs=")) && *arg) settings.pairs = std::strtoull(arg + 7, nullptr, 10);
  }
  rng.seed(seed * 0x9E3779B97F4A7C15ull + 17);

  const std::string& test = settings.test;
  if (test == "walk") {
    // Defaults
  } else if (test == "steps") {
    // Frames alternate between 2.5 and 4 texels a pixel
    settings.max_angle = 0.1;
    settings.one_lane_split_rate = 0.05;
  } else if (test == "band_reuse") {
    // Every band maps onto the same few tiles, so the last pair of a band and
    // the first pair of the next share lanes
    settings.same_rows = true;
    settings.scale_low = 0.005;
    settings.scale_high = 0.03;
    settings.chroma = 0.5;
    settings.bands = 40;
    settings.abandon_rate = 0.0;
  } else if (test == "miss_stall") {
    settings.long_miss_stall = 0.002;
    settings.miss_stall = 0.5;
  } else if (test == "reset") {
    settings.reset_rate = 0.15;
  } else if (test == "error") {
    settings.error_rate = 0.1;
  } else if (test == "abandon") {
    settings.abandon_rate = 0.3;
  } else if (test == "count_max") {
    settings.alternate = true;
    settings.filter_stall = 0.97;
    settings.invalid_rate = 0.0;
    settings.abandon_rate = 0.0;
    settings.error_rate = 0.0;
    if (kPairLanes > 1) {
      // Lookups of 1 to 6 references, so counts meet the limit of 63 from
      // every side
      settings.invalid_rate = 0.3;
      settings.partial_rate = 0.3;
    }
  } else if (test == "throughput") {
    settings.filter_stall = 0.0;
    settings.miss_stall = 0.0;
    settings.walk_gap = 0.0;
    settings.latency_low = 300;
    settings.latency_high = 600;
    settings.scale_low = 1.0;
    settings.scale_high = 1.2;
    settings.error_rate = 0.0;
    settings.abandon_rate = 0.0;
    settings.invalid_rate = 0.0;
    settings.buffer_change_rate = 0.0;
    settings.width = 512;
    settings.large_buffer = true;
    settings.partial_rate = 0.0;
    settings.max_wait_share = 0.01;
  } else if (test == "same_set") {
    settings.same_set = true;
    settings.large_buffer = true;
    settings.invalid_rate = 0.0;
  } else if (test == "release_hit" || test == "release_alloc") {
    // Runs on tile rows of one set with a filter that never stalls. Two rows
    // of two pairs each are hit again while the releases of the run before
    // are queued. Nine rows of one pair hold 27 tiles in eight ways, so every
    // allocation waits for a release to empty a line.
    settings.set_rows = test == "release_hit" ? 2 : 9;
    settings.set_run = test == "release_hit" ? 2 : 1;
    settings.large_buffer = true;
    settings.invalid_rate = 0.0;
    settings.filter_stall = 0.0;
    settings.miss_stall = 0.0;
    settings.walk_gap = 0.0;
    settings.latency_low = 5;
    settings.latency_high = 20;
    settings.error_rate = 0.0;
    settings.abandon_rate = 0.0;
    if (kCacheLines != 256) {
      std::printf("FAIL test %s needs the 256-line build\n", test.c_str());
      return 1;
    }
  } else if (test == "chroma") {
    // Rows read again by a trailing channel one to three bands later
    settings.chroma_rows = true;
    settings.group_drain = true;
    settings.large_buffer = true;
    settings.bands = 24;
    settings.pairs = uint64_t(settings.bands) * (1 + kChromaFillers) * kChromaGroupPairs;
    settings.buffer_change_rate = 0.0;
    settings.error_rate = 0.0;
    settings.abandon_rate = 0.0;
    settings.invalid_rate = 0.0;
  } else if (test == "stamp_wrap" || test == "stamp_tie") {
    // Directed bands in one bank, every visit after the unit has drained
    settings.victim_script = true;
    settings.group_drain = true;
    settings.drain_quiet = 16;
    settings.large_buffer = true;
    settings.bands = int(victim_script(test).size());
    settings.pairs = victim_script_pairs(victim_script(test));
    settings.buffer_change_rate = 0.0;
    settings.error_rate = 0.0;
    settings.abandon_rate = 0.0;
    settings.invalid_rate = 0.0;
    if (kCacheLines != 256) {
      std::printf("FAIL test %s needs the 256-line build\n", test.c_str());
      return 1;
    }
  } else if (test == "window") {
    // Scattered footprints make many misses, and a slow read holds the
    // frontier back
    settings.scatter = true;
    settings.large_buffer = true;
    settings.slow_miss_rate = 0.01;
    settings.latency_low = 5;
    settings.latency_high = 60;
  } else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }

  Walker walker(settings);
  std::deque<ExpectedGroup> expected;
  std::deque<Outstanding> memory;
  std::map<uint32_t, SlotState> slots;
  std::map<TileKey, std::set<uint32_t>> valid_tiles;
  std::set<int64_t> seen_seq;
  struct SeenMiss {
    TileKey tile;
    int set = 0;
    int way = 0;
    int bank = 0;
  };
  std::vector<SeenMiss> script_seen;
  uint32_t lane_slot[kPairLanes][kLanes] = {};
  bool lane_open[kPairLanes][kLanes] = {};

  Buffer current = make_buffer(0, settings.large_buffer);
  int next_buffer_id = 1;
  buffers.push_back(current);

  uint64_t pairs_sent = 0;
  uint64_t requests_popped = 0;
  uint64_t misses_seen = 0;
  uint64_t splits_expected = 0;
  uint64_t step_stalls_seen = 0;
  uint64_t frame_waits = 0;  // group offered and refused, by its kind
  uint64_t one_lane_splits = 0;  // split groups with a lane that does not split
  uint64_t split_groups = 0;
  uint64_t group_waits = 0;
  uint64_t resets_done = 0;
  uint64_t error_fills = 0;
  uint64_t frames = 0;
  uint64_t abandons = 0;
  uint64_t last_progress = 0;
  uint64_t long_stall_until = 0;
  int64_t max_seq = 0;
  uint64_t first_pair_cycle = 0;
  uint64_t last_pair_cycle = 0;

  bool have_pair = false;
  Group group;
  bool walker_done = false;
  int frame_delay = 0;
  bool change_pulse = false;
  bool buffer_change_pending = false;
  int reset_cycles = 0;

  auto start_frame = [&]() {
    frames += 1;
    if (frames > 1 && chance(settings.buffer_change_rate)) {
      current = make_buffer(next_buffer_id++, settings.large_buffer);
      buffers.push_back(current);
      change_pulse = true;
    }
    if (settings.test == "steps") {
      settings.scale_low = settings.scale_high = (frames % 2) ? 2.5 : 4.0;
    }
    walker.start_frame(current);
    frame_delay = int(between(0, 6));
  };

  auto clear_model = [&]() {
    expected.clear();
    memory.clear();
    slots.clear();
    valid_tiles.clear();
    seen_seq.clear();
    max_seq = 0;
    for (auto& pair_lane : lane_open) {
      for (bool& open : pair_lane) open = false;
    }
    have_pair = false;
  };

  top->clk = 0;
  top->rst_n = 0;
  top->walk_tag_valid = 0;
  top->axi_tag_miss_ready = 0;
  top->axi_tag_fill_done_valid = 0;
  top->filter_tag_req_ready = 0;
  top->regs_tag_buf_changed = 0;
  to_port(top->regs_tag_buf, buffer_bits(current));
  top->eval();
  for (int index = 0; index < 4; ++index) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();
  start_frame();

  const uint64_t watchdog = 40000;
  int drained_cycles = 0;
  uint64_t drain_start = 0;

  while (true) {
    cycle += 1;
    context->time(cycle);

    // =========================================================================
    // Reset in mid-traffic
    // =========================================================================
    if (reset_cycles > 0) {
      reset_cycles -= 1;
      top->rst_n = reset_cycles == 0 ? 1 : 0;
    }

    // =========================================================================
    // Drive inputs
    // =========================================================================
    if (!have_pair && !walker_done && top->rst_n && reset_cycles == 0) {
      if (frame_delay > 0) {
        frame_delay -= 1;
      } else if (!chance(settings.walk_gap)) {
        if (walker.mid_band() && chance(settings.abandon_rate / 200.0)) {
          walker.abandon();
          abandons += 1;
        }
        if (walker.next(group)) {
          have_pair = true;
        } else if (pairs_sent >= settings.pairs) {
          walker_done = true;
          drain_start = cycle;
        } else {
          start_frame();
        }
      }
    }
    // A tile group waits until the previous one has left and its fills are
    // back. The unit keeps the request of the group's last pair until the next
    // pair closes its runs, so that one stays.
    bool drained = expected.size() <= 1 && memory.empty();
    drained_cycles = drained ? drained_cycles + 1 : 0;
    bool group_hold = settings.group_drain && have_pair && group[0].drain_before &&
                      (!drained || drained_cycles <= settings.drain_quiet);
    top->walk_tag_valid = have_pair && !group_hold;
    if (have_pair) to_port(top->walk_tag_pair, group_bits(group));

    top->regs_tag_buf_changed = change_pulse;
    to_port(top->regs_tag_buf, buffer_bits(current));

    if (settings.long_miss_stall > 0 && cycle >= long_stall_until &&
        chance(settings.long_miss_stall)) {
      long_stall_until = cycle + uint64_t(between(200, 1500));
    }
    top->axi_tag_miss_ready = cycle >= long_stall_until && !chance(settings.miss_stall);
    top->filter_tag_req_ready = !chance(settings.filter_stall);

    // Fill completion, any due miss in any order
    bool fill_now = false;
    Outstanding fill;
    if (!memory.empty() && top->rst_n) {
      std::vector<size_t> due;
      for (size_t index = 0; index < memory.size(); ++index) {
        if (memory[index].due <= cycle) due.push_back(index);
      }
      if (!due.empty()) {
        size_t pick = due[size_t(between(0, int64_t(due.size()) - 1))];
        fill = memory[pick];
        memory.erase(memory.begin() + int64_t(pick));
        fill_now = true;
      }
    }
    top->axi_tag_fill_done_valid = fill_now;
    top->axi_tag_fill_done = fill_now ? ((fill.slot << 17) | (fill.miss_seq << 1) | (fill.error ? 1 : 0)) : 0;

    top->clk = 0;
    top->eval();

    // =========================================================================
    // Sample the handshakes of this cycle
    // =========================================================================
    bool in_reset = !top->rst_n;
    bool pulse_driven = top->regs_tag_buf_changed;
    bool pair_taken = !in_reset && top->walk_tag_valid && top->tag_walk_ready;
    bool miss_taken = !in_reset && top->tag_axi_miss_valid && top->axi_tag_miss_ready;
    bool popped = !in_reset && top->tag_filter_req_valid && top->filter_tag_req_ready;
    Bits miss_bits = from_port(top->tag_axi_miss, 70);
    Bits req_bits = from_port(top->tag_filter_req, kPairLanes * kReqW);
    if (!in_reset && bool(top->tag_regs_tag_stall) != (top->walk_tag_valid && !top->tag_walk_ready)) {
      fail("tag stall event differs from an offered pair not taken");
    }
    if (!in_reset && top->tag_regs_step_stall) step_stalls_seen += 1;
    if (!in_reset && top->walk_tag_valid && !top->tag_walk_ready) {
      if (group[0].frame_start) {
        frame_waits += 1;
      } else {
        group_waits += 1;
      }
    }

    top->clk = 1;
    top->eval();

    if (in_reset) {
      continue;
    }

    // =========================================================================
    // Request popped by the filter
    // =========================================================================
    if (popped) {
      requests_popped += 1;
      last_progress = cycle;
      if (expected.empty()) {
        fail("request popped with none expected");
      } else {
        ExpectedGroup head_group = expected.front();
        expected.pop_front();
        bool has_next = !expected.empty();
        if (!head_group[0].last_of_band && !has_next) {
          fail("request left before its successor was mapped");
        }
        for (int pair_lane = 0; pair_lane < kPairLanes; ++pair_lane) {
          const Expected& head = head_group[pair_lane];
          const Expected* next = has_next ? &expected.front()[pair_lane] : nullptr;
          int base = pair_lane * kReqW;
          bool* open = lane_open[pair_lane];
          uint32_t* open_slot = lane_slot[pair_lane];

          auto field = [&](int lsb, int width) { return req_bits.get(base + lsb, width); };
          uint32_t pix_valid = head.pair.pix_valid & head.pix_mask;
          if (field(kReqPixValid, 2) != pix_valid) fail("request pix_valid");
          if (field(kReqLast, 1) != head.last_of_band) fail("request last_of_band");
          if (field(kReqEmpty, 1) != head.pair.empty) fail("request empty");
          if (field(kReqBand, 10) != head.pair.band) fail("request band");
          if (field(kReqLine, 2) != head.pair.line) fail("request line");
          if (field(kReqXpair, 12) != head.pair.xpair) fail("request xpair");

          // Sample fields of each pixel the request carries
          for (int pix = 0; pix < 2; ++pix) {
            bool carried = kOnePixel ? (pix == 0 && pix_valid != 0) : ((pix_valid >> pix) & 1);
            if (kOnePixel && pix == 1) {
              for (int chan = 0; chan < kChannels; ++chan) {
                if (field((kChannels + chan) * kSampW, kSampW) != 0) fail("slot 1 sample built");
              }
            }
            if (!carried) continue;
            for (int chan = 0; chan < kChannels; ++chan) {
              int lsb = (pix * kChannels + chan) * kSampW;
              const bat_footprint_t& foot = head.foot[pix][chan];
              const ChanCoord& coord = head.pair.pix[pix][chan];
              if (field(lsb, 4) != foot.outside) {
                fail("sample outside bits " + std::to_string(field(lsb, 4)) + " expected " +
                     std::to_string(foot.outside) + " x0 " + std::to_string(foot.x0) + " y0 " +
                     std::to_string(foot.y0) + " pix " + std::to_string(pix) + " chan " +
                     std::to_string(chan));
              }
              if (field(lsb + 4, 8) != foot.fy) fail("sample frac_y");
              if (field(lsb + 12, 8) != foot.fx) fail("sample frac_x");
              if (field(lsb + 20, 4) != (uint32_t(foot.y0) & 15)) fail("sample y_low");
              if (field(lsb + 24, 4) != (uint32_t(foot.x0) & 15)) fail("sample x_low");
              if (field(lsb + 28, 9) != coord.fade) fail("sample fade");
              if (field(lsb + 37, 1) != coord.invalid) fail("sample invalid");
            }
          }

          // Lanes, slots, runs and releases
          for (int lane = 0; lane < kLanes; ++lane) {
            bool valid = field(kReqLane + lane * kLaneW + 13, 1);
            uint32_t slot = uint32_t(field(kReqLane + lane * kLaneW, 13));
            bool release = field(kReqRelease + lane, 1);
            if (valid != head.lane_use[lane]) {
              fail("lane " + std::to_string(lane) + " use differs");
              continue;
            }
            bool same_next = next && !head.last_of_band && !next->frame_start &&
                             next->lane_use[lane] && next->lane_tile[lane] == head.lane_tile[lane];
            bool expect_release = head.lane_use[lane] && !same_next;
            if (release != expect_release) fail("lane " + std::to_string(lane) + " release differs");
            if (!valid) continue;

            SlotState& state = slots[slot];
            if (!state.allocated || !(state.tile == head.lane_tile[lane])) {
              fail("lane " + std::to_string(lane) + " slot " + std::to_string(slot) + " holds " +
                   (state.allocated ? tile_name(state.tile) : std::string("nothing")) +
                   ", request needs " + tile_name(head.lane_tile[lane]));
            }
            if (state.pending) fail("request popped before its line was filled");
            if (open[lane]) {
              if (slot != open_slot[lane]) fail("slot changed inside a lane run");
            } else {
              state.refs += 1;
              // A lookup after the error completed must not hit the line
              if (state.error_done && state.error_cycle + 2 < head.accept_cycle) {
                fail("lookup hit a line whose fill failed");
              }
            }
            open_slot[lane] = slot;
            open[lane] = !expect_release;
            if (expect_release) {
              state.refs -= 1;
              if (state.refs < 0) fail("reference count below zero");
            }
          }
        }
      }
    }

    // =========================================================================
    // Pair taken by the tag unit
    // =========================================================================
    if (pulse_driven) buffer_change_pending = true;
    if (pair_taken) {
      last_progress = cycle;
      if (pairs_sent == 0) first_pair_cycle = cycle;
      last_pair_cycle = cycle;
      pairs_sent += 1;
      have_pair = false;
      if (group[0].frame_start) {
        // Buffer change applies as the frame-start group is taken
        if (buffer_change_pending) {
          buffer_change_pending = false;
          for (auto& entry : slots) entry.second.valid = false;
          valid_tiles.clear();
        }
      }
      // A group splits when any of its pairs does. The first request takes
      // pixel 0 of the split lanes and both of the others, the second pixel 1
      // of the split lanes only.
      bool lane_split[kPairLanes];
      bool split = false;
      int split_lanes = 0;
      for (int pair_lane = 0; pair_lane < kPairLanes; ++pair_lane) {
        lane_split[pair_lane] = pair_splits(group[pair_lane], current);
        split |= lane_split[pair_lane];
        split_lanes += lane_split[pair_lane] ? 1 : 0;
      }
      // STEP_STALLS counts split pairs
      splits_expected += uint64_t(split_lanes);
      if (split) split_groups += 1;
      if (split && split_lanes < kPairLanes) one_lane_splits += 1;
      for (int part = 0; part < (split ? 2 : 1); ++part) {
        ExpectedGroup entries;
        for (int pair_lane = 0; pair_lane < kPairLanes; ++pair_lane) {
          const Pair& pair = group[pair_lane];
          Expected& entry = entries[pair_lane];
          entry.pair = pair;
          if (!split) {
            entry.pix_mask = 3u;
          } else if (lane_split[pair_lane]) {
            entry.pix_mask = part == 0 ? 1u : 2u;
          } else {
            entry.pix_mask = part == 0 ? 3u : 0u;
          }
          entry.frame_start = pair.frame_start && part == 0;
          entry.last_of_band = pair.last_of_band && (!split || part == 1);
          entry.accept_cycle = cycle;
          if (!build_lanes(entry, current)) fail("model put two tiles in one lane");
        }
        expected.push_back(entries);
      }
    }
    change_pulse = false;

    // =========================================================================
    // Miss taken by the memory port
    // =========================================================================
    if (miss_taken) {
      misses_seen += 1;
      last_progress = cycle;
      uint32_t miss_seq = uint32_t(miss_bits.get(0, 16));
      uint32_t slot = uint32_t(miss_bits.get(16, 13));
      bool two_beats = miss_bits.get(29, 1);
      uint64_t addr = miss_bits.get(30, 40);

      // Tile from the address
      const Buffer* owner = nullptr;
      for (const Buffer& buffer : buffers) {
        if (addr >= buffer.base && addr < buffer.base + uint64_t(buffer.pitch) * buffer.tile_rows()) {
          owner = &buffer;
        }
      }
      TileKey key;
      if (!owner) {
        fail("miss address outside every buffer");
      } else {
        uint64_t offset = addr - owner->base;
        key.buffer = owner->id;
        key.ty = uint32_t(offset / owner->pitch);
        uint64_t column = offset % owner->pitch;
        key.tx = uint32_t(column / owner->tile_bytes());
        if (column % owner->tile_bytes() != 0) fail("miss address not on a tile");
        if (key.tx * 4 >= owner->width) fail("miss tile beyond the buffer width");
        if (two_beats != (owner->format == kFormatRgba16f)) fail("miss beat count");
      }

      // Miss numbers are 16-bit serial numbers, unwrapped here
      int64_t unwrapped = max_seq + int64_t(int16_t(uint16_t(miss_seq - uint32_t(max_seq))));
      if (seen_seq.count(unwrapped)) fail("miss number used twice");
      seen_seq.insert(unwrapped);
      if (unwrapped > max_seq) max_seq = unwrapped;

      if (owner && int((key.tx + 2 * key.ty) % kBanks) == kScriptBank) {
        int local = int(slot) % kBankSlots;
        script_seen.push_back({key, local / kTagWays, local % kTagWays, int(slot) / kBankSlots});
      }

      SlotState& state = slots[slot];
      if (state.pending) fail("second miss for a slot with a fill in flight");
      if (state.refs > 0) fail("line with references replaced");
      if (state.allocated && state.valid) {
        valid_tiles[state.tile].erase(slot);
      }
      if (owner) {
        auto& holders = valid_tiles[key];
        for (uint32_t other : holders) {
          if (other != slot) fail("tile read again while cached: " + tile_name(key));
        }
        holders.insert(slot);
      }
      state.allocated = true;
      state.valid = true;
      state.pending = true;
      state.error_done = false;
      state.generation += 1;
      state.tile = key;

      Outstanding read;
      read.due = cycle + uint64_t(between(settings.latency_low, settings.latency_high));
      if (chance(settings.slow_miss_rate)) read.due = cycle + uint64_t(between(3000, 8000));
      read.slot = slot;
      read.miss_seq = miss_seq;
      read.error = chance(settings.error_rate);
      memory.push_back(read);
    }

    // =========================================================================
    // Fill delivered this cycle
    // =========================================================================
    if (fill_now) {
      SlotState& state = slots[fill.slot];
      state.pending = false;
      if (fill.error) {
        error_fills += 1;
        state.error_done = true;
        state.error_cycle = cycle;
        if (state.valid) valid_tiles[state.tile].erase(fill.slot);
        state.valid = false;
      }
    }

    // =========================================================================
    // Reset, end and watchdog
    // =========================================================================
    if (settings.reset_rate > 0 && !walker_done && chance(settings.reset_rate / 2000.0) &&
        !memory.empty()) {
      resets_done += 1;
      top->rst_n = 0;
      top->eval();
      reset_cycles = int(between(2, 5));
      clear_model();
      buffer_change_pending = false;
      change_pulse = false;
      start_frame();
      continue;
    }

    if (walker_done && expected.empty() && memory.empty() && cycle > drain_start + 50 &&
        !top->tag_axi_miss_valid) {
      break;
    }
    if (cycle - last_progress > watchdog) {
      fail("watchdog: no progress for " + std::to_string(watchdog) + " cycles");
      break;
    }
  }

  // ===========================================================================
  // End checks
  // ===========================================================================
  for (auto& entry : slots) {
    if (entry.second.refs != 0) fail("slot " + std::to_string(entry.first) + " keeps references");
    if (entry.second.pending) fail("slot " + std::to_string(entry.first) + " keeps a fill");
  }
  for (int pair_lane = 0; pair_lane < kPairLanes; ++pair_lane) {
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lane_open[pair_lane][lane]) fail("lane run left open");
    }
  }
  if (int64_t(seen_seq.size()) != max_seq || (!seen_seq.empty() && *seen_seq.begin() != 1)) {
    fail("miss numbers are not contiguous from one");
  }
  if (!resets_done && step_stalls_seen != splits_expected) {
    fail("step stalls " + std::to_string(step_stalls_seen) + ", expected " +
         std::to_string(splits_expected));
  }
  if (requests_popped == 0 || misses_seen == 0) fail("no traffic");
  if (kPairLanes > 1) {
    std::printf("tag %s: %" PRIu64 " split groups with a lane that does not split\n",
                settings.test.c_str(), one_lane_splits);
    if (settings.one_lane_split_rate > 0.0 && one_lane_splits == 0) {
      fail("no group split in one lane only");
    }
  }
  if (settings.chroma_rows) {
    uint64_t expected_misses = chroma_expected_misses(settings.bands, true);
    uint64_t rotation_misses = chroma_expected_misses(settings.bands, false);
    uint64_t unique_tiles = chroma_unique_tiles(settings.bands);
    std::printf("tag chroma: %" PRIu64 " misses, %" PRIu64 " expected, %" PRIu64
                " unique tiles, %" PRIu64 " without ages\n",
                misses_seen, expected_misses, unique_tiles, rotation_misses);
    if (expected_misses != unique_tiles) fail("chroma model refetches under the stated order");
    if (rotation_misses <= expected_misses) fail("chroma pattern does not tell the victim orders apart");
    if (misses_seen != expected_misses) {
      fail("chroma misses " + std::to_string(misses_seen) + ", expected " +
           std::to_string(expected_misses));
    }
  }

  if (settings.victim_script) {
    std::vector<VisitBand> script = victim_script(settings.test);
    auto misses_under = [&](bool wrap_ages, TieRule tie) {
      return victim_script_misses(script, VictimRule{wrap_ages, tie});
    };
    std::vector<ScriptMiss> stated = misses_under(true, TieRule::kBank);
    std::vector<ScriptMiss> unwrapped = misses_under(false, TieRule::kBank);
    std::vector<ScriptMiss> set_rotation = misses_under(true, TieRule::kSet);
    std::vector<ScriptMiss> way_zero = misses_under(true, TieRule::kWayZero);
    std::printf("tag %s: %zu misses in bank %d, %zu expected\n", settings.test.c_str(),
                script_seen.size(), kScriptBank, stated.size());
    if (stated.empty()) fail("victim script does not run under the stated order");
    if (settings.test == "stamp_wrap" && unwrapped == stated) {
      fail("script does not tell modulo ages from plain ages");
    }
    if (settings.test == "stamp_tie" && (set_rotation == stated || way_zero == stated)) {
      fail("script does not tell the bank rotation from other tie rules");
    }
    for (size_t index = 0; index < std::max(stated.size(), script_seen.size()); ++index) {
      if (index >= stated.size()) {
        fail("unexpected miss of " + tile_name(script_seen[index].tile));
        continue;
      }
      const ScriptMiss& want = stated[index];
      if (index >= script_seen.size()) {
        fail("band " + std::to_string(want.band) + ": missing miss of " + script_miss_text(want));
        continue;
      }
      const SeenMiss& seen = script_seen[index];
      ChromaTile where = script_tile(want.tile);
      TileKey want_key{0, where.tx, where.ty};
      if (!(seen.tile == want_key) || seen.set != want.set || seen.way != want.way ||
          seen.bank != kScriptBank) {
        fail("band " + std::to_string(want.band) + ": expected " + script_miss_text(want) +
             ", seen " + tile_name(seen.tile) + " to bank " + std::to_string(seen.bank) +
             " set " + std::to_string(seen.set) + " way " + std::to_string(seen.way));
      }
    }
  }

  std::printf("tag %s seed %" PRIu64 ": %" PRIu64 " cycles, %" PRIu64 " pairs, %" PRIu64
              " requests, %" PRIu64 " misses, %" PRIu64 " error fills, %" PRIu64
              " splits, %" PRIu64 " frames, %" PRIu64 " abandons, %" PRIu64 " resets\n",
              settings.test.c_str(), seed, cycle, pairs_sent, requests_popped, misses_seen,
              error_fills, splits_expected, frames, abandons, resets_done);
  if (pairs_sent > 1) {
    std::printf("tag %s: %.3f groups of %d pixels per cycle accepted, %" PRIu64
                " cycles waited inside frames, %" PRIu64 " before frame starts\n",
                settings.test.c_str(),
                double(pairs_sent - 1) / double(last_pair_cycle - first_pair_cycle), kPixPerClk,
                group_waits, frame_waits);
  }
  // One group per clock while lookups hit: inside a frame a group may wait
  // only for the second request of a split and, rarely, for the miss path
  if (settings.max_wait_share > 0.0) {
    double wait_share = double(group_waits) - double(split_groups);
    wait_share /= double(pairs_sent ? pairs_sent : 1);
    std::printf("tag %s: %.4f waits per group beyond the splits, limit %.4f\n",
                settings.test.c_str(), wait_share, settings.max_wait_share);
    if (wait_share > settings.max_wait_share) fail("groups wait beyond the split cycles");
  }
  top->final();
  if (errors) {
    std::printf("FAIL tag %s: %d errors\n", settings.test.c_str(), errors);
    return 1;
  }
  std::printf("PASS tag %s\n", settings.test.c_str());
  return 0;
}
