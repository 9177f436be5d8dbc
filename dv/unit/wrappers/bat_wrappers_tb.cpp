// =============================================================================
// bat_wrappers_tb.cpp: wrapper unit test against C++ models
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

using Words = std::vector<uint32_t>;
using u128 = unsigned __int128;
using s128 = __int128;

// =============================================================================
// Run state
// =============================================================================
std::mt19937_64 rng;
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 20) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

uint64_t below(uint64_t limit) { return std::uniform_int_distribution<uint64_t>(0, limit - 1)(rng); }

Words random_words(int width) {
  Words words((width + 31) / 32);
  for (auto& word : words) word = static_cast<uint32_t>(rng());
  if (width % 32) words.back() &= (1u << (width % 32)) - 1u;
  return words;
}

std::string hex(const Words& words) {
  std::string text;
  char part[16];
  for (size_t index = words.size(); index-- > 0;) {
    std::snprintf(part, sizeof part, "%08x", words[index]);
    text += part;
  }
  return text;
}

// =============================================================================
// Port access
// =============================================================================
void put(CData& port, const Words& words) { port = static_cast<CData>(words[0]); }
template <std::size_t N>
void put(VlWide<N>& port, const Words& words) {
  for (std::size_t index = 0; index < N; ++index) port[index] = words[index];
}
Words get(CData port) { return Words{port}; }
template <std::size_t N>
Words get(const VlWide<N>& port) {
  Words words(N);
  for (std::size_t index = 0; index < N; ++index) words[index] = port[index];
  return words;
}

u128 get128(uint64_t port) { return port; }
template <std::size_t N>
u128 get128(const VlWide<N>& port) {
  u128 value = 0;
  for (std::size_t index = N; index-- > 0;) value = (value << 32) | port[index];
  return value;
}

// =============================================================================
// FIFO model
// =============================================================================
struct FifoPhase {
  double push;
  double pop;
  int cycles;
};

template <typename DataT>
struct FifoModel {
  const char* name;
  int width;
  unsigned depth;
  CData& push_valid;
  CData& push_ready;
  DataT& push_data;
  CData& pop_valid;
  CData& pop_ready;
  DataT& pop_data;
  std::function<unsigned()> count;

  std::deque<Words> queue;
  std::vector<FifoPhase> phases;
  FifoPhase phase{0.0, 0.0, 0};
  Words offered;
  uint64_t pops = 0;
  uint64_t full_seen = 0;
  uint64_t full_refused = 0;

  void start() {
    int span = static_cast<int>(depth) + 8;
    phases = {{1.0, 0.0, span}, {1.0, 1.0, 4}, {0.0, 1.0, span}, {1.0, 1.0, 200},
              {1.0, 0.0, span}, {0.0, 1.0, 3}, {1.0, 1.0, 50}, {0.0, 1.0, span}};
  }

  void drive(bool in_reset) {
    if (phase.cycles == 0) {
      if (!phases.empty()) {
        phase = phases.front();
        phases.erase(phases.begin());
      } else {
        static const double levels[] = {0.0, 0.1, 0.5, 0.9, 1.0};
        phase.push = levels[below(5)];
        phase.pop = levels[below(5)];
        phase.cycles = static_cast<int>(1 + below(3 * depth + 40));
      }
    }
    --phase.cycles;
    push_valid = !in_reset && chance(phase.push);
    pop_ready = chance(phase.pop);
    offered = random_words(width);
    put(push_data, offered);
  }

  // Outputs before the clock edge, then the model takes the edge
  void check_and_step() {
    std::string tag = std::string(name) + ": ";
    if (push_ready != (queue.size() < depth)) fail(tag + "push_ready does not match occupancy");
    if (pop_valid != !queue.empty()) fail(tag + "pop_valid does not match occupancy");
    if (count() != queue.size()) {
      fail(tag + "count " + std::to_string(count()) + " expected " + std::to_string(queue.size()));
    }
    if (!queue.empty() && get(pop_data) != queue.front()) {
      fail(tag + "pop_data " + hex(get(pop_data)) + " expected " + hex(queue.front()));
    }
    if (queue.size() == depth) {
      ++full_seen;
      if (push_valid && pop_ready) ++full_refused;
    }
    bool pop_fire = pop_ready && !queue.empty();
    bool push_fire = push_valid && queue.size() < depth;
    if (pop_fire) {
      queue.pop_front();
      ++pops;
    }
    if (push_fire) queue.push_back(offered);
  }

  void reset() { queue.clear(); }
};

// =============================================================================
// Multiplier reference
// =============================================================================
struct MulModel {
  int a_width;
  int b_width;
  bool a_signed;
  bool b_signed;
  u128 pipe[3] = {0, 0, 0};
  int filled = 0;

  static s128 extend(uint64_t value, int width, bool is_signed) {
    uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
    value &= mask;
    if (is_signed && ((value >> (width - 1)) & 1)) return static_cast<s128>(value) - (static_cast<s128>(1) << width);
    return static_cast<s128>(value);
  }

  u128 mask() const { return (static_cast<u128>(1) << (a_width + b_width)) - 1; }

  void step(uint64_t a, uint64_t b) {
    s128 product = extend(a, a_width, a_signed) * extend(b, b_width, b_signed);
    pipe[2] = pipe[1];
    pipe[1] = pipe[0];
    pipe[0] = static_cast<u128>(product) & mask();
    if (filled < 3) ++filled;
  }
};

uint64_t operand(int width_limit) {
  uint64_t all = (1ull << width_limit) - 1;
  switch (below(8)) {
    case 0: return 0;
    case 1: return all;
    case 2: return 1ull << (width_limit - 1);
    case 3: return all >> 1;
    case 4: return 1;
    default: return rng() & all;
  }
}

std::string hex128(u128 value) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", static_cast<unsigned long long>(value >> 64),
                static_cast<unsigned long long>(value));
  return text;
}

// =============================================================================
// Macro RAM models
// =============================================================================
// Word-level models up to 128 bits. A read returns the word before a write
// on the same edge. With a held output the word stays until the next read,
// otherwise it is checked only in the cycle after the read.
struct SinglePortModel {
  const char* name;
  int width;
  bool held;
  std::vector<u128> mem;
  std::vector<bool> known;
  u128 expected = 0;
  bool expected_known = false;
  bool read_last = false;
  uint64_t checks = 0;

  SinglePortModel(const char* model_name, unsigned depth, int model_width, bool model_held)
      : name(model_name), width(model_width), held(model_held), mem(depth, 0), known(depth, false) {}

  u128 mask() const { return (static_cast<u128>(1) << width) - 1; }

  void edge(bool en, bool wr_en, unsigned addr, u128 data) {
    read_last = en;
    if (!en) return;
    expected = mem[addr];
    expected_known = known[addr];
    if (wr_en) {
      mem[addr] = data & mask();
      known[addr] = true;
    }
  }

  void check(u128 seen) {
    if (!expected_known || (!held && !read_last)) return;
    ++checks;
    if (seen != expected) {
      fail(std::string(name) + " read " + hex128(seen) + " expected " + hex128(expected));
    }
  }
};

struct TwoPortModel {
  const char* name;
  int width;
  int segments;
  std::vector<u128> mem;
  std::vector<u128> known;
  u128 expected = 0;
  u128 expected_known = 0;
  uint64_t checks = 0;
  uint64_t collisions = 0;

  TwoPortModel(const char* model_name, unsigned depth, int model_width, int model_segments)
      : name(model_name), width(model_width), segments(model_segments), mem(depth, 0),
        known(depth, 0) {}

  void edge(bool wr_en, unsigned wr_addr, unsigned wr_mask, u128 data, bool rd_en,
            unsigned rd_addr) {
    if (rd_en) {
      expected = mem[rd_addr];
      expected_known = known[rd_addr];
      if (wr_en && wr_addr == rd_addr && wr_mask) ++collisions;
    }
    if (!wr_en) return;
    int segment_width = width / segments;
    for (int segment = 0; segment < segments; ++segment) {
      if (!((wr_mask >> segment) & 1)) continue;
      u128 field = ((static_cast<u128>(1) << segment_width) - 1) << (segment * segment_width);
      mem[wr_addr] = (mem[wr_addr] & ~field) | (data & field);
      known[wr_addr] |= field;
    }
  }

  void check(u128 seen) {
    if (!expected_known) return;
    ++checks;
    if ((seen & expected_known) != (expected & expected_known)) {
      fail(std::string(name) + " read " + hex128(seen) + " expected " + hex128(expected));
    }
  }
};

u128 random128(int width) {
  u128 value = (static_cast<u128>(rng()) << 64) | rng();
  return value & ((static_cast<u128>(1) << width) - 1);
}

void put128(uint64_t& port, u128 value) { port = static_cast<uint64_t>(value); }
template <std::size_t N>
void put128(VlWide<N>& port, u128 value) {
  for (std::size_t index = 0; index < N; ++index) {
    port[index] = static_cast<uint32_t>(value >> (32 * index));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  uint64_t seed = 1;
  uint64_t cycles = 100000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (*arg) cycles = std::strtoull(arg + 8, nullptr, 10);
  }
  rng.seed(seed);

  // ===========================================================================
  // Models
  // ===========================================================================
  FifoModel<CData> fifo_small{"fifo 5x8", 8, 5,
                              top->fs_push_valid, top->fs_push_ready, top->fs_push_data,
                              top->fs_pop_valid, top->fs_pop_ready, top->fs_pop_data,
                              [&] { return static_cast<unsigned>(top->fs_count); }};
  FifoModel<VlWide<3>> fifo_mid{"fifo 40x72", 72, 40,
                                top->fm_push_valid, top->fm_push_ready, top->fm_push_data,
                                top->fm_pop_valid, top->fm_pop_ready, top->fm_pop_data,
                                [&] { return static_cast<unsigned>(top->fm_count); }};
  FifoModel<VlWide<3>> fifo_odd{"fifo 37x72", 72, 37,
                                top->fo_push_valid, top->fo_push_ready, top->fo_push_data,
                                top->fo_pop_valid, top->fo_pop_ready, top->fo_pop_data,
                                [&] { return static_cast<unsigned>(top->fo_count); }};
  FifoModel<VlWide<10>> fifo_big{"fifo 1024x300", 300, 1024,
                                 top->fb_push_valid, top->fb_push_ready, top->fb_push_data,
                                 top->fb_pop_valid, top->fb_pop_ready, top->fb_pop_data,
                                 [&] { return static_cast<unsigned>(top->fb_count); }};
  fifo_small.start();
  fifo_mid.start();
  fifo_odd.start();
  fifo_big.start();

  MulModel muls[8] = {{16, 16, true, true},  {34, 34, true, true},  {34, 34, false, false},
                      {34, 20, true, false}, {17, 33, false, true}, {18, 17, true, true},
                      {5, 3, false, false},  {1, 33, true, false}};
  u128 mul_expected[8] = {};

  // One-read one-write RAM, three 8-bit segments
  const unsigned r2_depth = 37;
  std::vector<uint32_t> r2_mem(r2_depth, 0);
  std::vector<uint32_t> r2_known(r2_depth, 0);
  uint32_t r2_expected = 0;
  uint32_t r2_expected_known = 0;

  // Single-port RAM
  const unsigned r1_depth = 20;
  std::vector<uint32_t> r1_mem(r1_depth, 0);
  std::vector<bool> r1_known(r1_depth, false);
  uint32_t r1_expected = 0;
  bool r1_expected_known = false;

  // RAMs on macros
  SinglePortModel m1_model{"macro ram_1rw 600x40", 600, 40, true};
  SinglePortModel m2_model{"macro ram_1rw 300x70", 300, 70, false};
  TwoPortModel m3_model{"macro ram_1r1w 200x72", 200, 72, 3};
  u128 m1_data = 0;
  u128 m2_data = 0;
  u128 m3_data = 0;

  // Reset synchronizer
  unsigned sync_edges = 0;
  unsigned async_low_cycles = 0;
  uint64_t sync_releases = 0;

  unsigned reset_cycles = 4;
  uint64_t resets = 0;
  uint64_t collisions = 0;
  uint64_t bank_conflicts = 0;

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  // Both resets fall after the first evaluation, so the asynchronous branch sees an edge
  top->clk = 0;
  top->rst_n = 1;
  top->rs_rst_n_async = 1;
  top->eval();
  top->rst_n = 0;
  top->rs_rst_n_async = 0;
  top->eval();

  for (cycle = 0; cycle < cycles && !context->gotFinish(); ++cycle) {
    bool in_reset = reset_cycles > 0;
    top->rst_n = !in_reset;

    // Stimulus
    fifo_small.drive(in_reset);
    fifo_mid.drive(in_reset);
    fifo_odd.drive(in_reset);
    fifo_big.drive(in_reset);

    top->r2_wr_en = chance(0.5);
    top->r2_wr_addr = static_cast<CData>(below(r2_depth));
    top->r2_wr_mask = static_cast<CData>(below(8));
    top->r2_wr_data = static_cast<IData>(rng() & 0xffffff);
    top->r2_rd_en = chance(0.6);
    top->r2_rd_addr = chance(0.25) ? top->r2_wr_addr : static_cast<CData>(below(r2_depth));

    top->r1_en = chance(0.7);
    top->r1_wr_en = chance(0.4);
    top->r1_addr = static_cast<CData>(below(r1_depth));
    top->r1_wr_data = static_cast<IData>(rng() & 0xfffff);

    // Runs of one address make read-after-write cases common
    top->m1_en = chance(0.7);
    top->m1_wr_en = chance(0.4);
    top->m1_addr = chance(0.2) ? top->m1_addr : static_cast<SData>(below(600));
    m1_data = random128(40);
    top->m1_wr_data = static_cast<uint64_t>(m1_data);

    top->m2_en = chance(0.7);
    top->m2_wr_en = chance(0.4);
    top->m2_addr = chance(0.2) ? top->m2_addr : static_cast<SData>(below(300));
    m2_data = random128(70);
    put128(top->m2_wr_data, m2_data);

    top->m3_wr_en = chance(0.5);
    top->m3_wr_addr = static_cast<CData>(below(200));
    top->m3_wr_mask = static_cast<CData>(below(8));
    m3_data = random128(72);
    put128(top->m3_wr_data, m3_data);
    top->m3_rd_en = chance(0.6);
    top->m3_rd_addr = chance(0.25) ? top->m3_wr_addr : static_cast<CData>(below(200));

    if (async_low_cycles > 0) {
      --async_low_cycles;
    } else if (chance(0.01)) {
      async_low_cycles = static_cast<unsigned>(below(4));
    }
    bool async_high = async_low_cycles == 0;
    if (!top->rs_rst_n_async && async_high) ++sync_releases;
    top->rs_rst_n_async = async_high;

    top->mul_en = chance(0.7);
    top->mul_a = operand(34);
    top->mul_b = operand(34);

    top->eval();

    // Before the edge
    if (!in_reset) {
      fifo_small.check_and_step();
      fifo_mid.check_and_step();
      fifo_odd.check_and_step();
      fifo_big.check_and_step();
    }

    if (!async_high) sync_edges = 0;
    if (top->rs_rst_n_sync != (async_high && sync_edges >= 3)) fail("reset sync output before edge");

    if (!in_reset && top->fb_stage_load) ++bank_conflicts;

    // RAM models take the edge
    if (top->r2_rd_en) {
      r2_expected = r2_mem[top->r2_rd_addr];
      r2_expected_known = r2_known[top->r2_rd_addr];
      if (top->r2_wr_en && top->r2_wr_addr == top->r2_rd_addr && top->r2_wr_mask) ++collisions;
    }
    if (top->r2_wr_en) {
      for (int segment = 0; segment < 3; ++segment) {
        if ((top->r2_wr_mask >> segment) & 1) {
          uint32_t field = 0xffu << (8 * segment);
          r2_mem[top->r2_wr_addr] = (r2_mem[top->r2_wr_addr] & ~field) | (top->r2_wr_data & field);
          r2_known[top->r2_wr_addr] |= field;
        }
      }
    }
    if (top->r1_en) {
      r1_expected = r1_mem[top->r1_addr];
      r1_expected_known = r1_known[top->r1_addr];
      if (top->r1_wr_en) {
        r1_mem[top->r1_addr] = top->r1_wr_data;
        r1_known[top->r1_addr] = true;
      }
    }

    m1_model.edge(top->m1_en, top->m1_wr_en, top->m1_addr, m1_data);
    m2_model.edge(top->m2_en, top->m2_wr_en, top->m2_addr, m2_data);
    m3_model.edge(top->m3_wr_en, top->m3_wr_addr, top->m3_wr_mask, m3_data, top->m3_rd_en,
                  top->m3_rd_addr);

    if (top->mul_en) {
      for (auto& mul : muls) mul.step(top->mul_a, top->mul_b);
    }
    if (async_high) ++sync_edges;

    // Clock edge
    context->timeInc(1);
    top->clk = 1;
    top->eval();

    // After the edge
    uint32_t r2_seen = top->r2_rd_data;
    if ((r2_seen & r2_expected_known) != (r2_expected & r2_expected_known)) {
      char text[96];
      std::snprintf(text, sizeof text, "ram_1r1w read %06x expected %06x (mask %06x)", r2_seen,
                    r2_expected, r2_expected_known);
      fail(text);
    }
    if (r1_expected_known && top->r1_rd_data != r1_expected) fail("ram_1rw read mismatch");
    m1_model.check(top->m1_rd_data);
    m2_model.check(get128(top->m2_rd_data));
    m3_model.check(get128(top->m3_rd_data));

    u128 seen[8] = {top->mul0_product, get128(top->mul1_product), get128(top->mul2_product),
                    top->mul3_product, top->mul4_product, top->mul5_product,
                    top->mul6_product, top->mul7_product};
    for (int index = 0; index < 8; ++index) {
      if (muls[index].filled == 3) mul_expected[index] = muls[index].pipe[2];
      if (muls[index].filled == 3 && seen[index] != mul_expected[index]) {
        fail("mul" + std::to_string(index) + " product " + hex128(seen[index]) + " expected " +
             hex128(mul_expected[index]));
      }
    }

    if (top->rs_rst_n_sync != (async_high && sync_edges >= 3)) fail("reset sync output after edge");

    // Asynchronous assertion between edges
    if (async_high && chance(0.002)) {
      top->rs_rst_n_async = 0;
      top->eval();
      if (top->rs_rst_n_sync) fail("reset sync did not assert asynchronously");
      async_low_cycles = 1 + static_cast<unsigned>(below(3));
      sync_edges = 0;
    }

    context->timeInc(1);
    top->clk = 0;
    top->eval();

    // Mid-traffic FIFO reset
    if (reset_cycles > 0) {
      --reset_cycles;
    } else if (chance(0.0003)) {
      reset_cycles = 1 + static_cast<unsigned>(below(3));
      ++resets;
      fifo_small.reset();
      fifo_mid.reset();
      fifo_odd.reset();
      fifo_big.reset();
    }
  }

  top->final();

  // ===========================================================================
  // Coverage of the intended cases
  // ===========================================================================
  auto need = [](bool met, const char* what) {
    if (!met) fail(std::string("case not reached: ") + what);
  };
  need(fifo_small.full_refused > 0, "small FIFO full with push and pop");
  need(fifo_mid.full_refused > 0, "40-entry FIFO full with push and pop");
  need(fifo_odd.full_refused > 0 && fifo_odd.pops > 1000, "37-entry FIFO full, and wrapping");
  need(fifo_big.full_seen > 0, "1024-entry FIFO full");
  need(collisions > 0, "RAM read of the address being written");
  need(bank_conflicts > 100, "1024-entry FIFO push and RAM read on one bank");
  need(m1_model.checks > 1000, "macro single-port RAM reads with held output");
  need(m2_model.checks > 1000, "macro single-port RAM reads");
  need(m3_model.checks > 1000 && m3_model.collisions > 0,
       "register-file RAM reads and reads of the address being written");
  need(sync_releases > 10, "reset synchronizer releases");
  need(resets > 0 || cycles < 20000, "FIFO reset in mid-traffic");

  std::printf("wrappers: %llu FIFO bank conflicts, macro RAM checks %llu/%llu/%llu\n",
              static_cast<unsigned long long>(bank_conflicts),
              static_cast<unsigned long long>(m1_model.checks),
              static_cast<unsigned long long>(m2_model.checks),
              static_cast<unsigned long long>(m3_model.checks));
  std::printf("wrappers: seed %llu, %llu cycles, pops %llu/%llu/%llu, %llu resets\n",
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(fifo_small.pops),
              static_cast<unsigned long long>(fifo_mid.pops),
              static_cast<unsigned long long>(fifo_big.pops),
              static_cast<unsigned long long>(resets));
  if (errors || context->gotError()) {
    std::printf("FAIL wrappers: %d errors\n", errors);
    return 1;
  }
  std::printf("PASS wrappers\n");
  return 0;
}
