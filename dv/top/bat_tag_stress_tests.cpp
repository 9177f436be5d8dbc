// =============================================================================
// bat_tag_stress_tests.cpp: top-level stress of the cache tag pipeline
// =============================================================================

#include "bat_tag_stress_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bat_regs.h"

#ifndef BAT_CACHE_LINES
#define BAT_CACHE_LINES 8192
#endif

#ifndef BAT_OUTSTANDING
#define BAT_OUTSTANDING 512
#endif

namespace bat {

namespace {

// ===========================================================================
// Cache sets of the specification
// ===========================================================================
constexpr uint32_t BANKS        = 4;
constexpr uint32_t WAYS         = 8;
constexpr uint32_t SETS         = BAT_CACHE_LINES / (BANKS * WAYS);
constexpr uint32_t TILE_BYTES   = 64;
constexpr uint32_t BAND_LINES   = 4;

uint32_t set_bits() {
  uint32_t bits = 0;
  while ((1u << bits) < SETS) ++bits;
  return bits;
}

uint32_t reversed(uint32_t value, uint32_t bits) {
  uint32_t result = 0;
  for (uint32_t bit = 0; bit < bits; ++bit) result |= ((value >> bit) & 1u) << (bits - 1 - bit);
  return result;
}

struct Tile {
  uint32_t x;
  uint32_t y;
};

// Bank and set as one number, bank in the high part
uint32_t bank_set(const Tile& tile) {
  uint32_t bank = (tile.x + 2 * tile.y) % BANKS;
  uint32_t set = ((tile.x >> 2) & (SETS - 1)) ^ reversed(tile.y & (SETS - 1), set_bits());
  return bank * SETS + set;
}

Tile tile_of(const EyeBuffer& buffer, int eye, uint64_t addr) {
  uint64_t offset = addr - buffer.base[eye];
  return Tile{uint32_t((offset % buffer.pitch) / TILE_BYTES), uint32_t(offset / buffer.pitch)};
}

bool in_buffer(const EyeBuffer& buffer, int eye, uint64_t addr) {
  uint64_t rows = (buffer.height + 3) / 4;
  return addr >= buffer.base[eye] && addr < buffer.base[eye] + rows * buffer.pitch;
}

// Tiles read for one pixel, by the footprint rule of section 9.11
std::set<uint64_t> pixel_tiles(const EyeResult& result, const EyeBuffer& buffer, int eye,
                               uint32_t x, uint32_t y) {
  std::set<uint64_t> tiles;
  for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
    const ChannelSample& sample =
        result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
    if (!sample.valid) continue;
    int32_t x0 = sample.u >> 8, y0 = sample.v >> 8;
    uint32_t fx = uint32_t(sample.u) & 255u, fy = uint32_t(sample.v) & 255u;
    for (int n = 0; n < 4; ++n) {
      uint32_t weight_x = (n & 1) ? fx : 256 - fx;
      uint32_t weight_y = (n >> 1) ? fy : 256 - fy;
      int32_t tx = x0 + (n & 1), ty = y0 + (n >> 1);
      bool inside = tx >= 0 && ty >= 0 && tx < int32_t(buffer.width) && ty < int32_t(buffer.height);
      if (weight_x * weight_y == 0 || !inside) continue;
      tiles.insert(FrameModel::tile_address(buffer, eye, uint32_t(tx), uint32_t(ty)));
    }
  }
  return tiles;
}

// ===========================================================================
// Stimulus measures
// ===========================================================================
// Longest run of neighbouring pixels of one line whose lookups all go to one
// set of one bank, and the neighbours that read another tile of a shared set
struct SetRun {
  uint32_t longest = 0;
  uint64_t other_tile = 0;
};

SetRun same_set_runs(const EyeResult& result, const EyeBuffer& buffer, int eye) {
  SetRun runs;
  for (uint32_t y = 0; y < result.height; ++y) {
    std::map<uint32_t, uint32_t> running;
    std::map<uint32_t, std::set<uint64_t>> before;
    for (uint32_t x = 0; x < result.width; ++x) {
      std::map<uint32_t, std::set<uint64_t>> sets;
      for (uint64_t tile : pixel_tiles(result, buffer, eye, x, y)) {
        sets[bank_set(tile_of(buffer, eye, tile))].insert(tile);
      }
      std::map<uint32_t, uint32_t> next;
      for (const auto& entry : sets) {
        auto found = running.find(entry.first);
        next[entry.first] = found == running.end() ? 1 : found->second + 1;
        runs.longest = std::max(runs.longest, next[entry.first]);
        auto earlier = before.find(entry.first);
        if (earlier != before.end() && earlier->second != entry.second) ++runs.other_tile;
      }
      running.swap(next);
      before.swap(sets);
    }
  }
  return runs;
}

// Share of the tiles of each band that the band before it also read
double band_reuse(const EyeResult& result, const EyeBuffer& buffer, int eye) {
  std::set<uint64_t> previous;
  uint64_t shared = 0, total = 0;
  for (uint32_t band = 0; band * BAND_LINES < result.height; ++band) {
    std::set<uint64_t> tiles;
    uint32_t last = std::min(result.height, (band + 1) * BAND_LINES);
    for (uint32_t y = band * BAND_LINES; y < last; ++y) {
      for (uint32_t x = 0; x < result.width; ++x) {
        for (uint64_t tile : pixel_tiles(result, buffer, eye, x, y)) tiles.insert(tile);
      }
    }
    if (band > 0) {
      for (uint64_t tile : tiles) shared += previous.count(tile);
      total += tiles.size();
    }
    previous.swap(tiles);
  }
  return total != 0 ? double(shared) / double(total) : 0.0;
}

// Most distinct tiles that two neighbouring bands put into one set of one bank
uint32_t busiest_set_of_band_pairs(const EyeResult& result, const EyeBuffer& buffer, int eye) {
  uint32_t busiest = 0;
  for (uint32_t band = 0; band * BAND_LINES < result.height; ++band) {
    std::map<uint32_t, std::set<uint64_t>> sets;
    uint32_t last = std::min(result.height, (band + 2) * BAND_LINES);
    for (uint32_t y = band * BAND_LINES; y < last; ++y) {
      for (uint32_t x = 0; x < result.width; ++x) {
        for (uint64_t tile : pixel_tiles(result, buffer, eye, x, y)) {
          sets[bank_set(tile_of(buffer, eye, tile))].insert(tile);
        }
      }
    }
    for (const auto& entry : sets) busiest = std::max(busiest, uint32_t(entry.second.size()));
  }
  return busiest;
}

// ===========================================================================
// Run and checks
// ===========================================================================
struct Expect {
  bool read_once = false;        // no set can overflow, so no tile is read twice
  bool refetch = false;          // the cache must evict and read some tile again
  bool full_window = false;      // OUTSTANDING reads must be in flight at once
};

void start(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
}

// Frames with FRAME_BYTES of both eyes read after every frame start
std::vector<std::vector<uint64_t>> run(Bench& bench, uint32_t frames) {
  std::vector<std::vector<uint64_t>> bytes(NUM_EYES);
  uint64_t seen_vsyncs = 0;
  bool stopped = false;
  auto poll = [&]() {
    // A read ending five or more cycles after the pulse sees the snapshot
    if (bench.display().vsync_count() <= seen_vsyncs) return;
    seen_vsyncs = bench.display().vsync_count();
    if (seen_vsyncs < 2 || seen_vsyncs > frames + 1) return;
    bench.steps(6);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      uint64_t low = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET));
      uint64_t high = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
      bytes[eye].push_back(high << 32 | low);
    }
  };
  while (bench.display().frames(0).size() < frames || bench.display().frames(1).size() < frames) {
    bench.service_poses();
    if (!stopped && bench.display().vsync_count() >= frames) {
      bench.stop_engine();
      stopped = true;
    }
    poll();
    bench.step();
  }
  if (!stopped) bench.stop_engine();
  while (bench.display().vsync_count() < frames + 1) {
    poll();
    bench.step();
  }
  poll();
  bench.steps(64);
  return bytes;
}

void check_reads(Bench& bench, uint32_t frames, const std::vector<std::vector<uint64_t>>& bytes,
                 const Expect& expect) {
  const FrameConfig config = bench.frame_config(0);
  const EyeBuffer& buffer = config.buffer;
  std::vector<FrameResult> model;
  for (uint32_t frame = 0; frame < frames; ++frame) model.push_back(bench.model_frame(frame));

  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string name = "eye " + std::to_string(eye);
    if (bytes[eye].size() != frames) {
      bench.check(false, name + ": FRAME_BYTES read for " + std::to_string(bytes[eye].size()) +
                             " frames, expected " + std::to_string(frames));
      continue;
    }

    // Texel beats of this eye, by frame from the vsync pulses
    std::vector<std::map<uint64_t, uint32_t>> reads(frames);
    std::map<uint64_t, uint32_t> all_reads;
    for (const auto& beat : bench.mem().beat_log()) {
      if (!in_buffer(buffer, eye, beat.addr)) continue;
      if (beat.cycle < bench.first_vsync_cycle()) {
        bench.check(false, name + ": texel read before the first frame start");
        continue;
      }
      uint64_t frame = (beat.cycle - bench.first_vsync_cycle()) / bench.frame_cycles();
      if (frame >= frames) {
        bench.check(false, name + ": texel read after the last active frame");
        continue;
      }
      ++reads[frame][beat.addr];
      ++all_reads[beat.addr];
    }

    // Sets reached by every tile read or needed, for the read-once rule
    std::map<uint32_t, std::set<uint64_t>> sets;
    auto place = [&](uint64_t tile) { sets[bank_set(tile_of(buffer, eye, tile))].insert(tile); };
    for (const auto& entry : all_reads) place(entry.first);
    for (const FrameResult& result : model) {
      for (uint64_t tile : result.eye[eye].tiles) place(tile);
    }
    uint32_t busiest = 0;
    for (const auto& entry : sets) busiest = std::max(busiest, uint32_t(entry.second.size()));

    uint64_t reread = 0;
    for (const auto& entry : all_reads) reread += entry.second - 1;
    std::printf("%s: %zu tiles read, %llu reads again, busiest set holds %u tiles of the run\n",
                name.c_str(), all_reads.size(), (unsigned long long)reread, busiest);

    for (uint32_t frame = 0; frame < frames; ++frame) {
      const EyeResult& want = model[frame].eye[eye];
      std::string where = name + " frame " + std::to_string(frame);
      uint64_t beats = 0, outside = 0;
      for (const auto& entry : reads[frame]) {
        beats += entry.second;
        if (!want.tiles.count(entry.first)) ++outside;
      }
      uint64_t unique = uint64_t(want.tiles.size()) * TILE_BYTES;
      std::printf("%s: FRAME_BYTES %llu, beats seen %llu, unique tile bytes %llu, ratio %.3f\n",
                  where.c_str(), (unsigned long long)bytes[eye][frame], (unsigned long long)beats,
                  (unsigned long long)unique, unique ? double(bytes[eye][frame]) / unique : 0.0);

      // Counter against the beats the memory returned
      bench.check(bytes[eye][frame] == beats * TILE_BYTES,
                  where + ": FRAME_BYTES " + std::to_string(bytes[eye][frame]) + " differs from " +
                      std::to_string(beats * TILE_BYTES) + " bytes returned");

      // Only texels of nonzero weight inside the buffer are read
      bench.check(outside == 0,
                  where + ": " + std::to_string(outside) + " tiles read that no pixel reads");

      // The cache starts cleared, so every tile of frame 0 is read in it
      if (frame == 0) {
        uint64_t missing = 0;
        for (uint64_t tile : want.tiles) missing += reads[0].count(tile) ? 0 : 1;
        bench.check(missing == 0, where + ": " + std::to_string(missing) + " tiles never read");
      }
    }

    if (expect.read_once) {
      bench.check(busiest <= WAYS, name + ": a set holds " + std::to_string(busiest) +
                                       " tiles, so the read-once check does not apply");
      bench.check(reread == 0, name + ": " + std::to_string(reread) +
                                   " tiles read again though no set overflowed");
    }
    if (expect.refetch) {
      bench.check(reread > 0, name + ": no tile was read again, so no line was replaced");
    }
  }

  if (expect.full_window) {
    std::printf("most reads in flight %u, %llu bursts held\n", bench.mem().max_outstanding(),
                (unsigned long long)bench.mem().held_bursts());
    bench.check(bench.mem().max_outstanding() == BAT_OUTSTANDING,
                "most reads in flight " + std::to_string(bench.mem().max_outstanding()) +
                    ", expected OUTSTANDING " + std::to_string(BAT_OUTSTANDING));
  }
}

void finish(Bench& bench, uint32_t frames, const std::vector<std::vector<uint64_t>>& bytes,
            const Expect& expect) {
  bench.compare_frames(0, frames, false);
  bench.check_counters(frames);
  bench.check_protocol();
  check_reads(bench, frames, bytes, expect);
}

// ===========================================================================
// Cases
// ===========================================================================
// Magnified buffers, so that every lookup of a long run of pixels reads one
// tile and goes to one set
void test_same_set(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.roll_degrees = 7.0;
  sc.buffer_width = 64;
  sc.buffer_height = 40;
  sc.eye[0].mesh = "barrel16";
  sc.eye[1].mesh = "barrel16_ca";
  sc.eye[0].source_scale = 0.0625;
  sc.eye[1].source_scale = 0.125;
  sc.eye[1].shift_x = 2.5;
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 600;
  sc.memory.reorder = true;
  sc.frames = 2;
  start(bench, sc);

  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    SetRun runs = same_set_runs(model.eye[eye], bench.frame_config(0).buffer, eye);
    std::printf("eye %d: longest run on one set %u pixels, %u clocks, %llu neighbours read "
                "another tile of a shared set\n", eye, runs.longest, runs.longest / BAT_PIX_PER_CLK,
                (unsigned long long)runs.other_tile);
    bench.check(runs.longest >= 48, "eye " + std::to_string(eye) +
                                        " has no run of 48 pixels on one set");
  }

  auto bytes = run(bench, sc.frames);
  Expect expect;
  expect.read_once = SETS >= 64;
  finish(bench, sc.frames, bytes, expect);
}

// Shallow roll, so that every band reads most of the tiles of the band before it
void test_band_reuse(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.roll_degrees = 3.0;
  sc.buffer_width = 160;
  sc.buffer_height = 80;
  sc.eye[0].mesh = "barrel16_ca";
  sc.eye[1].mesh = "barrel32_ca";
  sc.eye[0].source_scale = 0.5;
  sc.eye[1].source_scale = 1.2;
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 600;
  sc.memory.reorder = true;
  sc.memory.interleave = true;
  sc.frames = 3;
  start(bench, sc);

  FrameResult model = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    const EyeBuffer& buffer = bench.frame_config(0).buffer;
    double reuse = band_reuse(model.eye[eye], buffer, eye);
    uint32_t busiest = busiest_set_of_band_pairs(model.eye[eye], buffer, eye);
    std::printf("eye %d: %.3f of the tiles of a band read by the band before, busiest set of "
                "two bands %u tiles\n", eye, reuse, busiest);
    bench.check(reuse >= 0.4, "eye " + std::to_string(eye) + " bands share too few tiles");
  }

  auto bytes = run(bench, sc.frames);
  Expect expect;
  expect.read_once = SETS >= 64;
  finish(bench, sc.frames, bytes, expect);
}

// Scale and roll that overfill sets of the smallest cache band after band
void test_churn(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.roll_degrees = 20.0;
  sc.buffer_width = 400;
  sc.buffer_height = 240;
  sc.eye[0].mesh = "barrel16_ca";
  sc.eye[1].mesh = "barrel32_ca";
  sc.eye[0].source_scale = 2.5;
  sc.eye[1].source_scale = 3.0;
  sc.eye[1].shift_y = 3.0;
  sc.timing.line_cycles = 600;
  sc.memory.latency_min = 100;
  sc.memory.latency_max = 300;
  sc.memory.reorder = true;
  sc.frames = 2;
  start(bench, sc);

  FrameResult model = bench.model_frame(0);
  uint32_t busiest[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    busiest[eye] = busiest_set_of_band_pairs(model.eye[eye], bench.frame_config(0).buffer, eye);
    std::printf("eye %d: busiest set of two bands %u tiles\n", eye, busiest[eye]);
  }
  bool overfilled = busiest[0] > WAYS && busiest[1] > WAYS;
  if (SETS <= 8) {
    bench.check(overfilled, "two bands do not overfill a set of the cache");
  }

  auto bytes = run(bench, sc.frames);
  Expect expect;
  expect.refetch = overfilled;
  expect.read_once = SETS >= 64;
  finish(bench, sc.frames, bytes, expect);
}

// Texel reads held until the window of OUTSTANDING reads is full, then
// returned on a slow R channel
void test_miss_window(Bench& bench, Scenario sc) {
  sc.pose_mode = PoseMode::RENDER;
  sc.roll_degrees = 5.0;
  sc.buffer_width = 400;
  sc.buffer_height = 240;
  sc.eye[0].mesh = "barrel16_ca";
  sc.eye[1].mesh = "barrel32_ca";
  sc.eye[0].source_scale = 3.0;
  sc.eye[1].source_scale = 3.0;
  sc.timing.first_active_line = 40;
  sc.timing.frame_lines = 40 + 64 + 4;
  sc.timing.line_cycles = 600;
  sc.latch_lead0 = 9000;
  sc.latch_lead = 4000;
  sc.memory.latency_min = 300;
  sc.memory.latency_max = 600;
  sc.memory.reorder = true;
  sc.memory.interleave = true;
  sc.memory.rgap_percent = 30;
  sc.memory.arstall_percent = 10;
  sc.frames = 2;
  start(bench, sc);

  // Texel reads of frame 0 return no earlier than 4,000 cycles after the
  // slice 0 latch, mesh rows as usual. The window fills within about 2,000
  // cycles of the latch, and a hold of 7,500 cycles already costs an
  // underflow line at two pixels per clock.
  const EyeBuffer& buffer = bench.frame_config(0).buffer;
  uint64_t latch = bench.first_vsync_cycle() +
                   latch_delay(sc.timing.first_active_line, 0, sc.slice_lines,
                               sc.timing.line_cycles, sc.latch_lead0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    uint64_t size = uint64_t((buffer.height + 3) / 4) * buffer.pitch;
    bench.mem().add_hold(AxiHoldRange{buffer.base[eye], size, latch + 4000});
  }

  auto bytes = run(bench, sc.frames);
  Expect expect;
  expect.full_window = true;
  expect.read_once = SETS >= 64;
  finish(bench, sc.frames, bytes, expect);
  bench.check(bench.mem().held_bursts() >= BAT_OUTSTANDING, "fewer reads held than OUTSTANDING");
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_tag_stress_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t,
                         int, char**) {
  bench.mem().set_beat_log(true);
  if (test == "tag_same_set") {
    test_same_set(bench, scenario);
  } else if (test == "tag_band_reuse") {
    test_band_reuse(bench, scenario);
  } else if (test == "tag_churn") {
    test_churn(bench, scenario);
  } else if (test == "tag_miss_window") {
    test_miss_window(bench, scenario);
  } else {
    bench.mem().set_beat_log(false);
    return false;
  }
  return true;
}

}  // namespace bat
