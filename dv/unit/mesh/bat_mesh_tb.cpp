// =============================================================================
// bat_mesh_tb.cpp: mesh streamer unit test
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

// =============================================================================
// Run state
// =============================================================================
constexpr int kMaxWidth = 2880;
constexpr int kVertexBits = 96;
constexpr uint64_t kWatchdogCycles = 100000;

std::unique_ptr<Vtb> top;
std::mt19937_64 rng;
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 25) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

int64_t range(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      port[index / 32] |= mask;
    } else {
      port[index / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = lsb + bit;
    value |= uint64_t((port[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

const char* plus_arg(const char* name) {
  const char* match = Verilated::commandArgsPlusMatch(name);
  return (match != nullptr && match[0] != '\0') ? match : nullptr;
}

// =============================================================================
// Mesh frames
// =============================================================================
struct Frame {
  int id = 0;
  bool run = true;
  int width = 0;
  int height = 0;
  int cell_sel = 0;
  int columns = 0;
  int rows = 0;
  int beats_per_row = 0;
  uint64_t base = 0;
  uint32_t stride = 0;
  std::vector<std::array<uint16_t, 6>> vertex;
  std::vector<bool> valid;
  std::set<uint64_t> fetched;
  std::vector<int> beats_back;  // per row
};

std::vector<std::unique_ptr<Frame>> frames;
std::map<uint64_t, std::pair<Frame*, int>> memory;  // beat address to frame, row * 1024 + beat
uint64_t next_base = 0x200000;
double error_rate = 0.02;
// Reads whose second row is still arriving, as the walker's lower corner row does
bool ragged_reads = false;

Frame* make_frame(int id) {
  frames.push_back(std::make_unique<Frame>());
  Frame* frame = frames.back().get();
  frame->id = id;
  frame->run = chance(0.9);
  frame->cell_sel = int(range(0, 3));
  int cell_log2 = 4 + std::min(frame->cell_sel, 2);
  frame->width = chance(0.2) ? kMaxWidth : 16 * int(range(1, kMaxWidth / 16));
  frame->height = 4 * int(range(1, 64));
  int cell = 1 << cell_log2;
  frame->columns = (frame->width + cell - 1) / cell + 1;
  frame->rows = (frame->height + cell - 1) / cell + 1;
  frame->beats_per_row = (frame->columns + 3) / 4;
  frame->stride = uint32_t(64 * (frame->beats_per_row + range(0, 40)));
  frame->base = next_base + 64 * uint64_t(range(0, 63));
  next_base += (uint64_t(frame->stride) * frame->rows + 0x2000) & ~uint64_t(0xfff);
  frame->vertex.resize(size_t(frame->rows) * frame->columns);
  frame->valid.assign(frame->vertex.size(), true);
  frame->beats_back.assign(size_t(frame->rows), 0);
  for (auto& record : frame->vertex) {
    for (auto& value : record) value = uint16_t(rng());
  }
  for (int row = 0; row < frame->rows; ++row) {
    for (int beat = 0; beat < frame->beats_per_row; ++beat) {
      uint64_t address = frame->base + uint64_t(row) * frame->stride + 64 * uint64_t(beat);
      memory[address] = {frame, row * 1024 + beat};
    }
  }
  return frame;
}

struct Burst {
  Frame* frame;
  uint64_t address;
  int beats;
  int sent;
  int slot;
  int first;
};

// =============================================================================
// Bench
// =============================================================================
struct Bench {
  Frame* frame = nullptr;
  Frame* previous = nullptr;
  Frame* request_frame = nullptr;
  uint64_t started_cycle = ~uint64_t(0);
  std::vector<Burst> bursts;
  int base_row = 0;
  bool read_pending = false;
  int read_row = 0;
  int read_col = 0;
  int read_rows_ready = 2;
  uint64_t progress = 0;
  double ready_rate = 0.7;
  double beat_rate = 0.6;
  uint64_t reads = 0;
  uint64_t error_beats = 0;
  uint64_t invalid_reads = 0;
  uint64_t beats = 0;
  uint64_t rows_done = 0;
  uint64_t frames_done = 0;
  uint64_t restarts = 0;
  // Cycle in which the next burst is due, after a taken one whose successor
  // the ring rules allow
  uint64_t request_due = ~uint64_t(0);
  uint64_t requests_due = 0;

  void start(bool restart) {
    previous = frame;
    frame = make_frame(int(frames.size()));
    started_cycle = cycle;
    top->cfg_active_width = uint32_t(frame->width);
    top->cfg_active_height = uint32_t(frame->height);
    top->cfg_mesh_base = frame->base;
    top->cfg_mesh_stride = frame->stride;
    top->cfg_mesh_cell = uint32_t(frame->cell_sel);
    top->frame_start = 1;
    top->frame_run = frame->run ? 1 : 0;
    base_row = 0;
    progress = cycle;
    request_due = ~uint64_t(0);
    if (restart) ++restarts;
  }

  bool frame_done() const {
    if (frame == nullptr) return true;
    if (!frame->run) return cycle > started_cycle + 200;
    return base_row >= frame->rows - 1;
  }

  void drive() {
    top->rd_en = 0;

    // Beat return, any burst, a burst's own beats in order
    top->mesh_beat_valid = 0;
    if (!bursts.empty() && chance(beat_rate)) {
      size_t pick = size_t(range(0, int64_t(bursts.size()) - 1));
      Burst& burst = bursts[pick];
      uint64_t address = burst.address + 64 * uint64_t(burst.sent);
      auto found = memory.find(address);
      bool error = chance(error_rate);
      top->mesh_beat_valid = 1;
      top->mesh_beat_slot = uint32_t(burst.slot);
      top->mesh_beat_index = uint32_t(burst.first + burst.sent);
      top->mesh_beat_error = error ? 1 : 0;
      for (int word = 0; word < 16; ++word) top->mesh_beat_data[size_t(word)] = uint32_t(rng());
      if (found != memory.end()) {
        Frame* owner = found->second.first;
        int row = found->second.second / 1024;
        int beat = found->second.second % 1024;
        for (int slot = 0; slot < 4; ++slot) {
          int column = 4 * beat + slot;
          if (column >= owner->columns) continue;
          size_t index = size_t(row) * owner->columns + column;
          for (int comp = 0; comp < 6; ++comp) {
            put_bits(top->mesh_beat_data, slot * 128 + comp * 16, 16, owner->vertex[index][comp]);
          }
          if (error) owner->valid[index] = false;
        }
        ++owner->beats_back[size_t(row)];
      }
      ++beats;
      if (error) ++error_beats;
      if (++burst.sent == burst.beats) bursts.erase(bursts.begin() + long(pick));
    }
    top->mesh_req_ready = chance(ready_rate) ? 1 : 0;

    // Walker: read two present rows, then move on
    // ready_rows still shows the old frame in the frame start cycle
    if (frame != nullptr && frame->run && started_cycle != cycle) {
      int ready = int(top->ready_rows);
      int last_row = ragged_reads ? ready - 1 : ready - 2;
      if (last_row >= base_row && chance(0.5)) {
        read_row = int(range(base_row, last_row));
        read_rows_ready = (read_row + 1 < ready) ? 2 : 1;
        read_col = int(range(0, frame->columns - 2));
        top->rd_en = 1;
        top->rd_row = uint32_t(read_row);
        top->rd_col = uint32_t(read_col);
      }
      if (ready > base_row + 1 && chance(0.05) && base_row < frame->rows - 1) {
        ++base_row;
        ++rows_done;
        progress = cycle;
      }
    }
    top->base_row = uint32_t(base_row);
  }

  void check_read() {
    // Data of the read issued before this clock edge
    if (!read_pending) return;
    read_pending = false;
    ++reads;
    // A row that was not ready at the read has no defined data
    for (int row = 0; row < read_rows_ready; ++row) {
      for (int col = 0; col < 2; ++col) {
        size_t index = size_t(read_row + row) * frame->columns + (read_col + col);
        int lsb = (row * 2 + col) * kVertexBits;
        bool valid = (top->rd_vertex_valid >> (row * 2 + col)) & 1;
        if (valid != frame->valid[index]) {
          fail("vertex valid wrong at row " + std::to_string(read_row + row) + " column " +
               std::to_string(read_col + col));
        }
        if (!valid) ++invalid_reads;
        for (int comp = 0; comp < 6; ++comp) {
          uint16_t got = uint16_t(get_bits(top->rd_vertex, lsb + comp * 16, 16));
          if (got != frame->vertex[index][comp]) {
            fail("vertex data wrong at row " + std::to_string(read_row + row) + " column " +
                 std::to_string(read_col + col) + " component " + std::to_string(comp));
            return;
          }
        }
      }
    }
  }

  void observe() {
    if (request_due == cycle && top->rst_n) {
      ++requests_due;
      if (!top->mesh_req_valid) fail("no burst offered in the cycle after a taken one");
    }
    if (top->mesh_req_valid && request_frame == nullptr) {
      request_frame = started_cycle == cycle ? previous : frame;
    }
    if (top->mesh_req_valid && top->mesh_req_ready) {
      on_request();
      request_frame = nullptr;
    }
    // Rows reported ready have every beat back
    if (frame != nullptr && frame->run) {
      int ready = int(top->ready_rows);
      if (started_cycle != cycle) {
        for (int row = 0; row < std::min(ready, frame->rows); ++row) {
          if (frame->beats_back[size_t(row)] < frame->beats_per_row) {
            fail("row " + std::to_string(row) + " ready before all its beats");
            break;
          }
        }
        if (ready > frame->rows) fail("more rows ready than the mesh holds");
      }
    }
  }

  void on_request() {
    uint64_t address = top->mesh_req_addr;
    int beats_in = int(top->mesh_req_len) + 1;
    int slot = int(top->mesh_req_slot);
    int first = int(top->mesh_req_first_beat);
    Frame* owner = request_frame;
    if (owner == nullptr || !owner->run) {
      fail("mesh fetch without a running frame");
      return;
    }
    if (beats_in > 16) fail("burst over 16 beats");
    if ((address >> 12) != ((address + 64 * uint64_t(beats_in) - 1) >> 12)) {
      fail("burst crosses 4 KB");
    }
    for (int beat = 0; beat < beats_in; ++beat) {
      uint64_t beat_address = address + 64 * uint64_t(beat);
      auto found = memory.find(beat_address);
      if (found == memory.end() || found->second.first != owner) {
        fail("fetch outside the frame's mesh");
        return;
      }
      int row = found->second.second / 1024;
      if (row % 4 != slot || found->second.second % 1024 != first + beat) {
        fail("slot or beat number wrong");
      }
      if (owner == frame && row >= base_row + 4) fail("fetch more than four rows ahead");
      if (!owner->fetched.insert(beat_address).second) fail("beat fetched twice");
    }
    bursts.push_back({owner, address, beats_in, 0, slot, first});

    // Next burst due in the next cycle
    auto found = memory.find(address);
    if (owner != frame || started_cycle == cycle || found == memory.end()) return;
    int row = found->second.second / 1024;
    int next_row = (first + beats_in < owner->beats_per_row) ? row : row + 1;
    int ready = int(top->ready_rows);
    if (next_row < owner->rows && next_row < base_row + 4 && next_row < ready + 4) {
      request_due = cycle + 1;
    }
  }

  void frame_end_check() {
    if (frame == nullptr || !frame->run) return;
    size_t expected = size_t(frame->rows) * size_t(frame->beats_per_row);
    if (frame->fetched.size() != expected) {
      fail("frame " + std::to_string(frame->id) + " fetched " +
           std::to_string(frame->fetched.size()) + " of " + std::to_string(expected) + " beats");
    }
    ++frames_done;
  }
};

Bench bench;

void step() {
  bench.drive();
  bool read_now = top->rd_en;
  top->clk = 0;
  top->eval();
  bench.observe();
  top->clk = 1;
  top->eval();
  ++cycle;
  top->frame_start = 0;
  top->frame_run = 0;
  top->clk = 0;
  top->eval();
  bench.read_pending = read_now && top->rst_n;
  bench.check_read();
}

}  // namespace

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int frame_target = 20;
  bool resets = false;
  if (const char* arg = plus_arg("seed=")) seed = std::strtoull(arg + 6, nullptr, 10);
  if (const char* arg = plus_arg("frames=")) frame_target = std::atoi(arg + 8);
  if (plus_arg("resets")) resets = true;
  if (plus_arg("ragged_reads")) ragged_reads = true;
  if (const char* arg = plus_arg("errors=")) error_rate = std::atof(arg + 8);
  rng.seed(seed);
  top = std::make_unique<Vtb>();
  bench.ready_rate = chance(0.5) ? 1.0 : 0.5;
  bench.beat_rate = chance(0.5) ? 1.0 : 0.4;

  top->rst_n = 0;
  for (int index = 0; index < 3; ++index) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->rst_n = 1;

  int started = 0;
  uint64_t reset_at = resets ? uint64_t(range(2000, 8000)) : ~uint64_t(0);
  while (started < frame_target || !bench.frame_done()) {
    if (bench.frame_done()) {
      bench.frame_end_check();
      if (started == frame_target) break;
      bench.start(false);
      ++started;
    } else if (chance(0.0005)) {
      // Restart in the middle of a fetch, stale beats still return
      bench.start(true);
      ++started;
    }
    if (cycle == reset_at) {
      top->rst_n = 0;
      step();
      top->rst_n = 1;
      bench.bursts.clear();
      bench.read_pending = false;
      bench.request_frame = nullptr;
      bench.start(true);
      ++started;
    }
    step();
    if (cycle - bench.progress > kWatchdogCycles) {
      fail("watchdog: no row progress");
      break;
    }
    if (errors > 25) break;
  }
  top->final();
  top.reset();
  std::printf("mesh: %llu cycles, %llu frames checked, %llu restarts, %llu rows consumed, %llu "
              "beats (%llu errors), %llu ring reads (%llu invalid vertices), %llu bursts due "
              "in the cycle after a taken one\n",
              (unsigned long long)cycle, (unsigned long long)bench.frames_done,
              (unsigned long long)bench.restarts, (unsigned long long)bench.rows_done,
              (unsigned long long)bench.beats, (unsigned long long)bench.error_beats,
              (unsigned long long)bench.reads, (unsigned long long)bench.invalid_reads,
              (unsigned long long)bench.requests_due);
  if (bench.reads == 0 || bench.frames_done == 0 || bench.requests_due == 0) {
    fail("nothing checked");
  }
  if (error_rate > 0 && bench.invalid_reads == 0) fail("no invalid vertex read back");
  if (errors == 0) {
    std::printf("PASS mesh seed %llu\n", (unsigned long long)seed);
    return 0;
  }
  std::printf("FAIL mesh seed %llu: %d errors\n", (unsigned long long)seed, errors);
  return 1;
}
