// =============================================================================
// bat_spec_tests.cpp: top-level runs of specification rules
// =============================================================================

#include "bat_spec_tests.h"

#include <algorithm>
#include <cstdio>
#include <initializer_list>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bat_reg_map.h"
#include "bat_regs.h"
#include "bat_test_steps.h"

namespace bat {

namespace {

// ===========================================================================
// Common steps
// ===========================================================================
uint32_t pose_entries(Bench& bench) {
  return status_field(bench, BAT_STATUS_POSE_ENTRIES_MASK, BAT_STATUS_POSE_ENTRIES_SHIFT);
}

void step_serving(Bench& bench, bool serve) {
  if (serve) bench.service_poses();
  bench.step();
}

void advance_to(Bench& bench, uint64_t cycle, bool serve) {
  while (bench.cycle() < cycle) step_serving(bench, serve);
}

// The access phase of the write is the given cycle, without a wait state
void write_in_cycle(Bench& bench, uint64_t access, uint32_t addr, uint32_t value) {
  if (bench.cycle() + 1 > access) bench.fail("cycle " + std::to_string(access) + " already passed");
  advance_to(bench, access - 1, false);
  bench.check(bench.apb().write(addr, value), "write to " + hex(addr) + " failed");
  bench.check(bench.apb().last_wait_cycles() == 0 && bench.cycle() == access + 1,
              "write to " + hex(addr) + " missed cycle " + std::to_string(access));
}

bool frame_received(Bench& bench, uint32_t frames) {
  return bench.display().frames(0).size() >= frames && bench.display().frames(1).size() >= frames;
}

// Returns the cycle in which the time base is zero, the first after the
// synchronized reset is released on the third edge after rst_n rises
uint64_t start(Bench& bench, const Scenario& sc) {
  bench.build(sc);
  const uint64_t time_zero = bench.cycle() + 3;
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.start_display();
  bench.set_watchdog((sc.frames + 4) * bench.frame_cycles() + 20000);
  return time_zero;
}

uint32_t compare_frame(Bench& bench, uint32_t frame, int eye, const EyeResult& want) {
  std::string where = "frame " + std::to_string(frame) + " " + eye_name(eye);
  if (bench.display().frames(eye).size() <= frame) {
    bench.check(false, where + "not received");
    return 1;
  }
  const Frame& seen = bench.display().frames(eye)[frame];
  bench.check(seen.lines_received == want.height,
              where + "carried " + std::to_string(seen.lines_received) + " lines");
  uint32_t mismatches = 0;
  for (uint32_t y = 0; y < want.height; ++y) {
    for (uint32_t x = 0; x < want.width; ++x) {
      if (seen.at(x, y) == want.at(x, y)) continue;
      if (mismatches < 8) {
        std::printf("mismatch %spixel (%u, %u): expected 0x%08x seen 0x%08x\n", where.c_str(), x,
                    y, want.at(x, y), seen.at(x, y));
      }
      ++mismatches;
    }
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " pixel mismatches in " + where);
  return mismatches;
}

uint64_t read_pair(Bench& bench, uint32_t low, uint32_t high) {
  uint64_t value = bench.read_reg(low);
  return value | uint64_t(bench.read_reg(high)) << 32;
}


void push_pose(Bench& bench, const bat_pose_t& pose, uint64_t timestamp) {
  bench.stage_pose(pose, timestamp);
  bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
}

// One frame whose poses the test pushes itself
uint64_t start_pose_set(Bench& bench, Scenario& sc) {
  sc.pose_mode = PoseMode::POSE_SET;
  sc.frames = 1;
  return start(bench, sc);
}

uint64_t latch_cycle(Bench& bench, const Scenario& sc, uint32_t slice) {
  const PanelTiming& timing = sc.timing;
  return vsync_cycle(bench, 0) + latch_delay(timing.first_active_line, slice, sc.slice_lines,
                                             timing.line_cycles,
                                             slice == 0 ? sc.latch_lead0 : sc.latch_lead);
}

FrameResult compare_first_frame(Bench& bench) {
  FrameResult want = bench.model_frame(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) compare_frame(bench, 0, eye, want.eye[eye]);
  return want;
}

FrameResult run_latched_frame(Bench& bench, const std::vector<bat_pose_t>& latched) {
  bench.set_frame_poses({latched});
  bench.run_to_vsyncs(2);
  return compare_first_frame(bench);
}

// Slice poses that a wrong rule would latch must give other pixels, or the
// frame comparison could not tell them apart
void expect_other_frame(Bench& bench, const FrameResult& want,
                        const std::vector<bat_pose_t>& poses, const std::string& what) {
  FrameConfig config = bench.frame_config(0);
  config.slice_pose = poses;
  bench.check(bench.model().render(config).eye[0].pixels != want.eye[0].pixels, what);
}

void expect_latches(Bench& bench, uint32_t latches, uint32_t stale,
                    const std::string& when = "") {
  expect_reg(bench, BAT_LATCHES_OFFSET, latches, "LATCHES" + when);
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, stale, "STALE_LATCHES" + when);
}

// First band of each tile that the footprint rule reads, from the model's
// sample positions
std::map<uint64_t, uint32_t> first_bands(Bench& bench, const EyeResult& result,
                                         const EyeBuffer& buffer, int eye) {
  std::map<uint64_t, uint32_t> first;
  for (uint32_t y = 0; y < result.height; ++y) {
    for (uint32_t x = 0; x < result.width; ++x) {
      for (int channel = 0; channel < NUM_CHANNELS; ++channel) {
        const ChannelSample& sample =
            result.samples[(size_t(y) * result.width + x) * NUM_CHANNELS + channel];
        if (!sample.valid) continue;
        int32_t x0 = sample.u >> 8;
        int32_t y0 = sample.v >> 8;
        uint32_t fx = uint32_t(sample.u & 255);
        uint32_t fy = uint32_t(sample.v & 255);
        for (int dy = 0; dy < 2; ++dy) {
          for (int dx = 0; dx < 2; ++dx) {
            uint32_t weight = (dx ? fx : 256 - fx) * (dy ? fy : 256 - fy);
            int32_t tx = x0 + dx;
            int32_t ty = y0 + dy;
            if (weight == 0 || tx < 0 || ty < 0 || tx >= int32_t(buffer.width) ||
                ty >= int32_t(buffer.height)) {
              continue;
            }
            first.emplace(FrameModel::tile_address(buffer, eye, uint32_t(tx), uint32_t(ty)), y / 4);
          }
        }
      }
    }
  }
  std::set<uint64_t> tiles;
  for (const auto& entry : first) tiles.insert(entry.first);
  if (tiles != result.tiles) {
    bench.fail("footprint tiles of " + eye_name(eye) + "differ from the model's");
  }
  return first;
}

// ===========================================================================
// Register list
// ===========================================================================
// Every listed register that can be read, RETIRE_ID apart because its read pops
std::vector<MappedRegister> readable_registers() {
  std::vector<MappedRegister> list;
  for (const MappedRegister& reg : register_map()) {
    if (reg.access != Access::WO && reg.addr != BAT_RETIRE_ID_OFFSET) list.push_back(reg);
  }
  return list;
}

// ===========================================================================
// Reset in mid-traffic with every queue, status bit and counter in use
// ===========================================================================
// Interface Specification, section 4: a reset clears every register, queue,
// counter, cache line and band buffer, and section 5.1 gives zero as every
// reset value but ID. Section 8.4 gives the identity as the latched pose after
// reset. Before the reset the test also clears one IRQ_STATUS bit alone and
// moves IRQ_ENABLE, so that the other bits must stay and irq must follow
// (section 5.6).
constexpr uint32_t RESET_SUBMISSIONS = 13;    // 4 pending, 9 dropped, 1 of them lost
constexpr uint32_t RESET_FAR_POSES   = 9;     // 8 queued, 1 dropped
constexpr uint32_t RESET_FRAME_LEAD  = 7000;  // beyond the 6,400 cycles to the first active line
constexpr uint64_t RESET_HOLD_AHEAD  = 4000;  // cycles before the first active line
constexpr uint64_t RESET_HOLD_AFTER  = 1400;  // and after it
constexpr uint32_t RESET_SECOND_ID   = 0x1235;
constexpr uint32_t JUNK              = 0x5A5A5A5Bu;

void test_reset_state(Bench& bench, Scenario sc) {
  sc.frames = 2;
  const uint32_t slices = slices_of(sc);
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.write_reg(BAT_FRAME_LEAD_OFFSET, RESET_FRAME_LEAD);

  // A fill error per eye, and a mesh error on the last row of eye 1, in frame 0
  FrameResult model = bench.model_frame(0);
  const FrameConfig config = bench.frame_config(0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::vector<uint64_t> read(model.eye[eye].tiles.begin(), model.eye[eye].tiles.end());
    bench.mem().add_error(AxiErrorRange{read[read.size() / 2], 64, 2, -1, 1});
  }
  const uint64_t last_row = config.eye[1].mesh_base + uint64_t(4) * config.eye[1].mesh_stride;
  bench.mem().add_error(AxiErrorRange{last_row, 64, 3, -1, 1});
  const bat_pose_t last_pose = config.slice_pose.back();

  // Reads of band 0 held past its last line, so both eyes abandon bands
  const uint64_t first_line = vsync_cycle(bench, 0) +
                              uint64_t(sc.timing.first_active_line) * sc.timing.line_cycles;
  bench.mem().set_stall(first_line - RESET_HOLD_AHEAD, first_line + RESET_HOLD_AFTER);

  // Frame 0 and the start of frame 1, then no more scheduled poses. The
  // buffer is submitted again in frame 0, so frame 1 reads from a cleared cache
  // and has reads in flight at the reset.
  while (bench.display().vsync_count() < 1 ||
         bench.display().display_line() < sc.timing.first_active_line + 8) {
    step_serving(bench, true);
  }
  submit_buffer(bench, config.buffer, RESET_SECOND_ID);
  while (bench.display().vsync_count() < 2) step_serving(bench, true);
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  advance_to(bench, vsync1 + 300, false);

  // Queues full, drops and a lost retirement
  for (uint32_t i = 0; i < RESET_SUBMISSIONS; ++i) {
    bench.write_reg(BAT_SUB_ID_OFFSET, 0x3000 + i);
    bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  }
  for (uint32_t i = 0; i < RESET_FAR_POSES; ++i) {
    push_pose(bench, bench.pose_set()[1 + i], (uint64_t(1) << 40) + i);
  }
  bench.write_reg(BAT_EYE_REG(0, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK);

  // W1C of one bit and irq against IRQ_ENABLE
  const uint32_t before = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  const uint32_t must_be_set = BAT_IRQ_UNDERFLOW0 | BAT_IRQ_UNDERFLOW1 | BAT_IRQ_FILL_ERROR |
                               BAT_IRQ_MESH_ERROR | BAT_IRQ_TIMING_ERROR | BAT_IRQ_SUB_DROP |
                               BAT_IRQ_POSE_DROP | BAT_IRQ_FRAME_START | BAT_IRQ_BAND_ABANDON |
                               BAT_IRQ_SUB_RETIRE;
  bench.check((before & must_be_set) == must_be_set,
              "IRQ_STATUS " + hex(before) + " lacks bits of " + hex(must_be_set));
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, 0);
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_FILL_ERROR);
  const uint32_t after = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((after & BAT_IRQ_FILL_ERROR) == 0, "W1C left FILL_ERROR set");
  bench.check((after & before & ~BAT_IRQ_FILL_ERROR) == (before & ~BAT_IRQ_FILL_ERROR),
              "W1C of FILL_ERROR changed IRQ_STATUS from " + hex(before) + " to " + hex(after));
  bench.write_reg(BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_FILL_ERROR);
  bench.steps(2);
  bench.check(!bench.irq(), "irq high with only the cleared FILL_ERROR enabled");
  bench.write_reg(BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_FRAME_START);
  bench.steps(2);
  bench.check(bench.irq(), "irq low with the set FRAME_START enabled");
  bench.write_reg(BAT_IRQ_ENABLE_OFFSET, 0);
  bench.steps(2);
  bench.check(!bench.irq(), "irq high with IRQ_ENABLE zero");
  bench.write_reg(BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_ALL);

  // After the third latch of frame 1, far from the fourth, every read-write
  // register gets a value with bits in each byte
  const uint32_t latches_before = slices + 3;
  while (bench.read_reg(BAT_LATCHES_OFFSET) < latches_before) {
    if (bench.cycle() > vsync1 + bench.frame_cycles()) {
      bench.fail("third latch of frame 1 not seen");
    }
    bench.steps(40);
  }
  const std::vector<MappedRegister> registers = readable_registers();
  for (const MappedRegister& reg : registers) {
    if (reg.access != Access::RW || reg.addr == BAT_CTRL_OFFSET ||
        reg.addr == BAT_IRQ_ENABLE_OFFSET) {
      continue;
    }
    bench.write_reg(reg.addr, JUNK & reg.field);
  }

  // Registers before the reset
  std::map<uint32_t, uint32_t> old_values;
  for (const MappedRegister& reg : registers) old_values[reg.addr] = bench.read_reg(reg.addr);
  uint32_t zero_before = 0;
  for (const MappedRegister& reg : registers) {
    if (old_values[reg.addr] != 0) continue;
    ++zero_before;
    bench.check(reg.access != Access::RW,
                "read-write register " + hex(reg.addr) + " zero before reset");
    std::printf("register %s already zero before the reset\n", hex(reg.addr).c_str());
  }
  const uint32_t status = old_values[BAT_STATUS_OFFSET];
  bench.check(field(status, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT) == 4 &&
                  field(status, BAT_STATUS_POSE_ENTRIES_MASK, BAT_STATUS_POSE_ENTRIES_SHIFT) == 8 &&
                  field(status, BAT_STATUS_RETIRE_WAITING_MASK, BAT_STATUS_RETIRE_WAITING_SHIFT) ==
                      8 &&
                  (status & BAT_STATUS_MESH_SWAP_PENDING0_MASK) != 0,
              "queues not full before the reset, STATUS " + hex(status));
  std::vector<uint32_t> busy = {BAT_FRAMES_OFFSET,        BAT_POSE_DROPS_OFFSET,
                                BAT_SUB_DROPS_OFFSET,     BAT_STALE_LATCHES_OFFSET,
                                BAT_TIMING_ERRORS_OFFSET, BAT_LATCH_MAX_OFFSET,
                                BAT_MESH_BYTES_LO_OFFSET, BAT_FIRST_ERR_ADDR_HI_OFFSET,
                                BAT_MESH_ERRORS_OFFSET,   BAT_RETIRE_LOST_OFFSET,
                                BAT_LINE_PERIOD_OFFSET,   BAT_CURRENT_ID_OFFSET};
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t offset : {BAT_EYE_UNDERFLOW_LINES_OFFSET, BAT_EYE_ABANDONED_BANDS_OFFSET,
                            BAT_EYE_FRAME_BYTES_LO_OFFSET, BAT_EYE_FILL_ERRORS_OFFSET,
                            BAT_EYE_LINES_SENT_OFFSET}) {
      busy.push_back(BAT_EYE_CNT_REG(eye, offset));
    }
  }
  for (uint32_t addr : busy) {
    bench.check(old_values[addr] != 0, "register " + hex(addr) + " zero before reset");
  }
  expect_reg(bench, BAT_LATCHES_OFFSET, latches_before, "LATCHES when the registers were written");

  // Reset with reads in flight
  uint64_t wait_limit = bench.cycle() + 2000;
  while (bench.mem().outstanding() == 0 && bench.cycle() < wait_limit) bench.step();
  bench.check(bench.mem().outstanding() > 0, "no read in flight at the reset");
  std::printf("reset at cycle %llu, display line %u of frame 1, %u reads in flight, %u of %zu "
              "readable registers zero\n",
              (unsigned long long)bench.cycle(), bench.display().display_line(),
              bench.mem().outstanding(), zero_before, registers.size());
  bench.assert_reset();
  bench.steps(5);
  bench.release_reset();
  const uint64_t released = bench.cycle();
  bench.steps(4);

  // Reset values
  bench.check(!bench.irq(), "irq high after reset");
  for (const MappedRegister& reg : registers) {
    uint32_t value = bench.read_reg(reg.addr);
    if (reg.addr == BAT_ID_OFFSET) {
      bench.check(value == BAT_ID_VALUE, "ID is " + hex(value) + " after reset");
    } else if (reg.addr == BAT_TIME_LO_OFFSET) {
      bench.check(value < bench.cycle() - released,
                  "TIME_LO is " + std::to_string(value) + " " +
                      std::to_string(bench.cycle() - released) + " cycles after the release");
    } else {
      bench.check(value == 0, "register " + hex(reg.addr) + " is " + hex(value) +
                                  " after reset, was " + hex(old_values[reg.addr]));
    }
  }
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID after reset");

  // One frame without poses: every latch is stale and keeps the identity
  bench.display().clear_history();
  bench.mem().clear_counts();
  bench.mem().clear_errors();
  sc.frames = 1;
  bench.build(sc);
  bench.program();
  bench.start_display();
  bench.schedule_poses(0);
  const bat_pose_t identity{{1 << 30, 0, 0, 0}, {0, 0, 0}};
  bench.set_frame_poses({std::vector<bat_pose_t>(slices, identity)});
  bench.set_watchdog(4 * bench.frame_cycles() + 20000);
  bench.run_frames(1);

  FrameResult want = compare_first_frame(bench);
  expect_other_frame(bench, want, std::vector<bat_pose_t>(slices, last_pose),
                     "the pose latched before the reset gives the same frame as the identity");
  bench.check_protocol();
  expect_reg(bench, BAT_FRAMES_OFFSET, uint32_t(bench.display().vsync_count()), "FRAMES");
  expect_latches(bench, slices, slices);
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS");
  expect_reg(bench, BAT_RETIRE_LOST_OFFSET, 0, "RETIRE_LOST");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS");
  expect_reg(bench, BAT_FIRST_ERR_ADDR_HI_OFFSET, 0, "FIRST_ERR_ADDR_HI");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 0x1234, "CURRENT_ID");
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID");
  const uint32_t status_after = bench.read_reg(BAT_STATUS_OFFSET);
  bench.check((status_after & (BAT_STATUS_SUB_PENDING_MASK | BAT_STATUS_POSE_ENTRIES_MASK |
                               BAT_STATUS_RETIRE_WAITING_MASK |
                               BAT_STATUS_MESH_SWAP_PENDING0_MASK |
                               BAT_STATUS_MESH_SWAP_PENDING1_MASK)) == 0,
              "STATUS " + hex(status_after) + " shows queue entries or a swap after the frame");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 0,
               eye_name(eye) + "FILL_ERRORS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
               eye_name(eye) + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), sc.timing.active_height,
               eye_name(eye) + "LINES_SENT");
  }
}

// ===========================================================================
// Commands held through the end of reset
// ===========================================================================
// Interface Specification, sections 4 and 5.1: an access that starts in the
// first cycles after rst_n rises waits until the reset is released, plus one
// wait state, and then completes normally. A command held that way acts once.
struct HeldAccess {
  const char* name;
  uint32_t addr;
  uint32_t value;
};

void test_held_commands(Bench& bench, Scenario sc) {
  sc.frames = 1;
  bench.build(sc);
  const HeldAccess accesses[] = {
      {"POSE_PUSH", BAT_POSE_PUSH_OFFSET, 1},
      {"SUB_SUBMIT", BAT_SUB_SUBMIT_OFFSET, 1},
      {"MESH_SWAP of eye 1", BAT_EYE_REG(1, BAT_EYE_MESH_SWAP_OFFSET), BAT_MESH_SWAP_REQUEST_MASK},
      {"IRQ_ENABLE", BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_ALL},
  };
  bool first = true;
  for (uint32_t setup = 0; setup < 3; ++setup) {
    for (const HeldAccess& access : accesses) {
      if (!first) {
        bench.assert_reset();
        bench.steps(5);
      }
      first = false;
      bench.release_reset();
      bench.steps(setup);
      bool ok = bench.apb().write(access.addr, access.value);
      uint32_t waits = bench.apb().last_wait_cycles();
      std::string what = std::string(access.name) + " set up " + std::to_string(setup) +
                         " cycles after rst_n rose";
      std::printf("%s: %s, %u wait cycles\n", what.c_str(), ok ? "OKAY" : "PSLVERR or time-out",
                  waits);
      bench.check(ok, what + " failed");
      bench.check(waits == 3 - setup, what + " waited " + std::to_string(waits) +
                                          " cycles, expected " + std::to_string(3 - setup));
      bench.steps(4);

      const uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
      const uint32_t poses =
          field(status, BAT_STATUS_POSE_ENTRIES_MASK, BAT_STATUS_POSE_ENTRIES_SHIFT);
      const uint32_t pending =
          field(status, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT);
      const uint32_t swaps = field(status, BAT_STATUS_MESH_SWAP_PENDING0_MASK |
                                               BAT_STATUS_MESH_SWAP_PENDING1_MASK,
                                   BAT_STATUS_MESH_SWAP_PENDING0_SHIFT);
      const bool push = access.addr == BAT_POSE_PUSH_OFFSET;
      const bool submit = access.addr == BAT_SUB_SUBMIT_OFFSET;
      const bool swap = access.addr == BAT_EYE_REG(1, BAT_EYE_MESH_SWAP_OFFSET);
      bench.check(poses == (push ? 1u : 0u), what + ": " + std::to_string(poses) + " poses queued");
      bench.check(pending == (submit ? 1u : 0u),
                  what + ": " + std::to_string(pending) + " submissions pending");
      bench.check(swaps == (swap ? 2u : 0u),
                  what + ": mesh swap pending bits " + std::to_string(swaps));
      expect_reg(bench, BAT_IRQ_ENABLE_OFFSET,
                 access.addr == BAT_IRQ_ENABLE_OFFSET ? BAT_IRQ_ALL : 0, what + ": IRQ_ENABLE");
      expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, what + ": POSE_DROPS");
      expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, what + ": SUB_DROPS");
      expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, what + ": RETIRE_ID");
    }
  }
}

// ===========================================================================
// EXOKAY responses and the first fill error
// ===========================================================================
// Interface Specification, sections 3 and 10: only SLVERR and DECERR are
// errors, so an EXOKAY beat fills normally. FIRST_ERR_ADDR records the first
// failing fill only if none is recorded, and COUNTER_CLEAR clears it (section
// 5.7). The first error is on eye 1 in band 0 and the second on eye 0 in a
// late band, so their order is fixed.
constexpr uint32_t LATE_BAND = 8;

void test_error_responses(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);

  // Failing tiles by the band that first reads them
  FrameResult model = bench.model_frame(0);
  const EyeBuffer& buffer = bench.frame_config(0).buffer;
  std::map<uint64_t, uint32_t> bands[NUM_EYES];
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bands[eye] = first_bands(bench, model.eye[eye], buffer, eye);
  }
  std::vector<uint64_t> early;
  for (const auto& entry : bands[1]) {
    if (entry.second == 0) early.push_back(entry.first);
  }
  uint64_t late = 0;
  uint32_t late_band = 0;
  for (const auto& entry : bands[0]) {
    if (entry.second > late_band) {
      late = entry.first;
      late_band = entry.second;
    }
  }
  if (early.empty() || late_band < LATE_BAND) {
    bench.fail("no early tile on eye 1 or late tile on eye 0");
  }
  const uint64_t first_error = early[early.size() / 2];
  std::printf("SLVERR on eye 1 tile %s (band 0), DECERR on eye 0 tile %s (band %u), EXOKAY on "
              "every other beat\n",
              hex(first_error).c_str(), hex(late).c_str(), late_band);
  bench.mem().add_error(AxiErrorRange{first_error, 64, 2, -1, 1});
  bench.mem().add_error(AxiErrorRange{late, 64, 3, -1, 1});
  bench.mem().add_error(AxiErrorRange{0, uint64_t(1) << 40, 1, -1, -1});
  bench.model().set_error_tiles({first_error, late});

  // Frame 0 done: the first error is recorded
  while (!frame_received(bench, 1)) step_serving(bench, true);
  bench.check(bench.display().vsync_count() == 1, "frame 0 not complete before the next vsync");
  uint64_t recorded = read_pair(bench, BAT_FIRST_ERR_ADDR_LO_OFFSET, BAT_FIRST_ERR_ADDR_HI_OFFSET);
  bench.check(recorded == (uint64_t(BAT_FIRST_ERR_ADDR_HI_VALID_MASK) << 32 | first_error),
              "FIRST_ERR_ADDR is " + hex(recorded) + " after frame 0, expected valid " +
                  hex(first_error));
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 1,
               eye_name(eye) + "FILL_ERRORS after frame 0");
  }
  expect_reg(bench, BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS after frame 0");
  uint32_t irq_status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((irq_status & BAT_IRQ_FILL_ERROR) != 0, "FILL_ERROR not set");
  bench.check((irq_status & BAT_IRQ_MESH_ERROR) == 0, "MESH_ERROR set by EXOKAY mesh beats");
  bench.check(bench.irq(), "irq low with FILL_ERROR set and enabled");

  // Clear in frame 1, after the byte snapshot of frame 0
  advance_to(bench, vsync_cycle(bench, 1) + 20, true);
  bench.write_reg(BAT_COUNTER_CLEAR_OFFSET, BAT_COUNTER_CLEAR_CLEAR_MASK);
  recorded = read_pair(bench, BAT_FIRST_ERR_ADDR_LO_OFFSET, BAT_FIRST_ERR_ADDR_HI_OFFSET);
  bench.check(recorded == 0, "FIRST_ERR_ADDR is " + hex(recorded) + " after COUNTER_CLEAR");

  // The clear also empties the byte snapshots, so the bench's check of them is left out
  bench.stop_engine();
  while (!frame_received(bench, sc.frames) || bench.display().vsync_count() <= sc.frames) {
    step_serving(bench, true);
  }
  bench.steps(64);
  bench.compare_frames(0, 1, true);
  bench.model().set_error_tiles({first_error});
  EyeResult alternative = bench.model_frame(0).eye[1];
  const Frame& seen = bench.display().frames(1).at(0);
  uint32_t border_pixels = 0;
  for (size_t p = 0; p < alternative.pixels.size(); ++p) {
    if (alternative.pixels_alt[p] != alternative.pixels[p] &&
        seen.pixels[p] == alternative.pixels_alt[p]) {
      ++border_pixels;
    }
  }
  std::printf("%u pixels of eye 1 read the failed tile as border\n", border_pixels);
  bench.check(border_pixels > 0, "no pixel of eye 1 shows the failed fill");
  bench.model().set_error_tiles({});
  bench.compare_frames(1, 1, false);
  bench.check_protocol();
  bench.check(bench.mem().error_beats() == bench.mem().beats(),
              "some beat returned OKAY, so EXOKAY was not on every other beat");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FILL_ERRORS_OFFSET), 0,
               eye_name(eye) + "FILL_ERRORS after the clear");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), 0,
               eye_name(eye) + "UNDERFLOW_LINES");
  }
  recorded = read_pair(bench, BAT_FIRST_ERR_ADDR_LO_OFFSET, BAT_FIRST_ERR_ADDR_HI_OFFSET);
  bench.check(recorded == 0, "FIRST_ERR_ADDR is " + hex(recorded) + " at the end");
  expect_reg(bench, BAT_MESH_ERRORS_OFFSET, 0, "MESH_ERRORS");
  irq_status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((irq_status & BAT_IRQ_MESH_ERROR) == 0, "MESH_ERROR set at the end");
}

// ===========================================================================
// New buffer at the addresses of the one in use
// ===========================================================================
// Interface Specification, sections 8.2 and 10: a frame start that takes a
// new buffer clears every cache line, so its frame reads each tile again,
// even at the same addresses. Frame 1 takes the same addresses with new
// texels written after frame 0, and frame 2 the same bytes read as sRGB.
// Frame 1 finds the queue full, and the sRGB submission has its access phase
// in that frame-start cycle. The frame start acts first (section 12), so the
// submission waits for frame 2 and drops nothing.
constexpr uint32_t SECOND_ID = 0x2001;
constexpr uint32_t THIRD_ID  = 0x2002;
constexpr uint32_t FILLER_ID = 0x2101;
constexpr uint32_t FILLERS   = 3;
constexpr uint64_t NEW_SEED  = 977;

void test_same_base(Bench& bench, Scenario sc) {
  sc.frames = 3;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  const FrameResult old_texels = bench.model_frame(0);
  EyeBuffer buffer = bench.frame_config(0).buffer;

  // New texels once frame 0 is sent and its reads are done
  while (!frame_received(bench, 1)) step_serving(bench, true);
  bench.check(bench.display().vsync_count() == 1, "frame 0 not complete before the next vsync");
  bench.check(bench.mem().outstanding() == 0, "reads in flight after frame 0");
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    write_buffer(bench.mem(), buffer.base[eye], buffer.pitch, buffer.format, buffer.width,
                 buffer.height, sc.eye[eye].pattern, sc.eye[eye].seed + NEW_SEED);
  }
  for (uint32_t i = 0; i < FILLERS; ++i) submit_buffer(bench, buffer, FILLER_ID + i);
  submit_buffer(bench, buffer, SECOND_ID);
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS with four pending");

  // Same bytes read as sRGB from frame 2, submitted in frame 1's start cycle
  buffer.format = BAT_FMT_RGBA8_SRGB;
  stage_buffer(bench, buffer, THIRD_ID);
  const uint64_t frame_start = vsync_cycle(bench, 1) + 1;
  bench.check(bench.cycle() + 20 < frame_start, "submissions ran into the vsync of frame 1");
  write_in_cycle(bench, frame_start, BAT_SUB_SUBMIT_OFFSET, 1);
  bench.set_frame_adjust([](uint32_t frame, FrameConfig& config) {
    if (frame >= 2) config.buffer.format = BAT_FMT_RGBA8_SRGB;
  });
  bench.steps(20);
  const uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
  bench.check(field(status, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT) == 1,
              "STATUS " + hex(status) + " after frame 1 starts, expected one pending");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS after frame 1 starts");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | SECOND_ID,
             "CURRENT_ID in frame 1");

  // Byte snapshots of frames 0 to 2
  std::vector<uint64_t> bytes[NUM_EYES];
  bool stopped = false;
  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    const uint64_t snapshot = vsync_cycle(bench, frame + 1) + 20;
    while (bench.cycle() < snapshot) {
      if (!stopped && bench.display().vsync_count() >= sc.frames) {
        bench.stop_engine();
        stopped = true;
      }
      step_serving(bench, true);
    }
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      bytes[eye].push_back(read_pair(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET),
                                     BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET)));
    }
  }
  bench.steps(64);

  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    FrameResult want = frame == 0 ? old_texels : bench.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      compare_frame(bench, frame, eye, want.eye[eye]);
      const uint64_t unique = uint64_t(want.eye[eye].tiles.size()) * want.eye[eye].tile_bytes;
      std::printf("frame %u %sFRAME_BYTES %llu, unique tile bytes %llu\n", frame,
                  eye_name(eye).c_str(), (unsigned long long)bytes[eye][frame],
                  (unsigned long long)unique);
      bench.check(bytes[eye][frame] >= unique,
                  "frame " + std::to_string(frame) + " " + eye_name(eye) +
                      "read fewer bytes than its tiles after a new buffer");
    }
  }
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.model_frame(1).eye[eye].pixels != old_texels.eye[eye].pixels,
                eye_name(eye) + "new texels give the pixels of the old ones");
    bench.check(bench.model_frame(2).eye[eye].pixels != bench.model_frame(1).eye[eye].pixels,
                eye_name(eye) + "sRGB gives the pixels of RGBA8 UNORM");
  }
  bench.check_protocol();
  const uint32_t retired[] = {FILLER_ID, FILLER_ID + 1, FILLER_ID + 2, 0x1234, SECOND_ID};
  for (uint32_t id : retired) {
    expect_reg(bench, BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | id, "RETIRE_ID");
  }
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID after the last retired ID");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | THIRD_ID, "CURRENT_ID");
  expect_latches(bench, sc.frames * slices_of(sc), 0);
}

// ===========================================================================
// Newest pushed pose, not newest timestamp
// ===========================================================================
// Interface Specification, section 8.4: a latch at time base T takes the most
// recently pushed entry whose timestamp is at most T, and removes it and every
// entry pushed before it. Pushed in order A, B, C, D with B stamped before A,
// slice 0 must take B, and with C stamped one cycle after slice 0's latch and
// D stamped with slice 1's latch cycle, slice 1 must take D. The stamps count
// from the time base zero of section 4, not from a TIME_LO read.
void test_pose_newest(Bench& bench, Scenario sc) {
  const uint64_t time_zero = start_pose_set(bench, sc);
  const uint32_t slices = slices_of(sc);
  const std::vector<bat_pose_t>& set = bench.pose_set();
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  const uint64_t latch0 = latch_cycle(bench, sc, 0);
  const uint64_t latch1 = latch_cycle(bench, sc, 1);
  const uint64_t time0 = latch0 - time_zero;
  const uint64_t time1 = latch1 - time_zero;

  struct Queued {
    bat_pose_t pose;
    uint64_t timestamp;
  };
  const Queued a{set[5], time0 - 10};
  const Queued b{set[9], 3};
  const Queued c{set[13], time0 + 1};
  const Queued d{set[17], time1};
  for (const Queued& entry : {a, b, c, d}) push_pose(bench, entry.pose, entry.timestamp);
  bench.check(bench.cycle() + 20 < vsync0, "poses pushed too close to the first vsync");
  bench.check(pose_entries(bench) == 4, "four poses are not queued");
  std::printf("latches at time base %llu and %llu\n", (unsigned long long)time0,
              (unsigned long long)time1);

  advance_to(bench, latch0 + 50, false);
  expect_latches(bench, 1, 0, " after slice 0");
  bench.check(pose_entries(bench) == 2, "slice 0 did not leave C and D queued");
  advance_to(bench, latch1 + 50, false);
  expect_latches(bench, 2, 0, " after slice 1");
  bench.check(pose_entries(bench) == 0, "slice 1 left poses queued");

  std::vector<bat_pose_t> latched(slices, d.pose);
  latched[0] = b.pose;
  FrameResult want = run_latched_frame(bench, latched);

  // The poses a wrong rule would take
  std::vector<bat_pose_t> wrong = latched;
  wrong[0] = a.pose;
  expect_other_frame(bench, want, wrong, "pose A in slice 0 gives the frame of pose B");
  wrong = latched;
  std::fill(wrong.begin() + 1, wrong.end(), c.pose);
  expect_other_frame(bench, want, wrong, "pose C from slice 1 gives the frame of pose D");
  bench.check_protocol();
  expect_latches(bench, slices, slices - 2);
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 0, "POSE_DROPS");
}

// ===========================================================================
// Time base read through TIME_LO
// ===========================================================================
// Interface Specification, sections 4 and 5.2: the time base is zero in the
// first cycle after the synchronized reset is released, and TIME_LO reads it.
// A read may return the value of its setup or of its access cycle. A pose
// stamped from such a read with slice 0's latch time is then due at that
// latch, and one stamped two cycles later is not, so slice 1 takes it
// (section 8.4).
constexpr uint64_t TIME_READ_DELAY = 40;
constexpr uint32_t STAMP_AHEAD     = 2;

uint32_t read_time(Bench& bench, uint64_t time_zero, const std::string& when, uint64_t& access) {
  uint32_t value = 0;
  bench.check(bench.apb().read(BAT_TIME_LO_OFFSET, value), "TIME_LO read failed " + when);
  access = bench.cycle() - 1;
  const uint64_t base = access - time_zero;
  std::printf("TIME_LO %s: %u, time base %llu in the access cycle\n", when.c_str(), value,
              (unsigned long long)base);
  bench.check(value == base || uint64_t(value) + 1 == base,
              "TIME_LO " + when + " is " + std::to_string(value) + ", time base " +
                  std::to_string(base) + " in the access cycle and " + std::to_string(base - 1) +
                  " in the setup cycle");
  expect_reg(bench, BAT_TIME_HI_OFFSET, 0, "TIME_HI " + when);
  return value;
}

void test_time_lo(Bench& bench, Scenario sc) {
  const uint64_t time_zero = start_pose_set(bench, sc);
  const uint32_t slices = slices_of(sc);
  bench.steps(TIME_READ_DELAY);
  uint64_t access = 0;
  const uint32_t value = read_time(bench, time_zero, "after the first reset", access);

  // Poses stamped from the reading
  const uint64_t stamp = value + (latch_cycle(bench, sc, 0) - access);
  const bat_pose_t due = bench.pose_set()[7];
  const bat_pose_t later = bench.pose_set()[11];
  push_pose(bench, due, stamp);
  push_pose(bench, later, stamp + STAMP_AHEAD);
  bench.check(bench.cycle() + 20 < vsync_cycle(bench, 0), "poses pushed too close to the vsync");
  std::vector<bat_pose_t> latched(slices, later);
  latched[0] = due;
  FrameResult want = run_latched_frame(bench, latched);
  expect_other_frame(bench, want, std::vector<bat_pose_t>(slices, later),
                     "the later stamped pose in slice 0 gives the same frame");
  bench.check_protocol();
  expect_latches(bench, slices, slices - 2);
  bench.check(pose_entries(bench) == 0, "a pose is left in the queue");

  // Zero again after a second reset
  bench.assert_reset();
  bench.steps(5);
  const uint64_t second_zero = bench.cycle() + 3;
  bench.release_reset();
  bench.steps(4 + TIME_READ_DELAY);
  read_time(bench, second_zero, "after the second reset", access);
}

// ===========================================================================
// Full pose queue at a latch
// ===========================================================================
// Interface Specification, section 8.4: a pose pushed in the cycle of a latch
// is not seen by it, the latch removes its entries first, and the push drops
// the oldest entry only if the queue is still full after the latch. Slice 0
// finds eight entries, takes the third and makes room for the push of its
// cycle. Slice 2 finds eight entries of which none is due, so the push of its
// cycle drops the oldest. Both pushed poses are stamped due before their
// latch, so a latch that saw them would take them.
constexpr uint64_t FAR_STAMP = uint64_t(1) << 40;

void test_pose_full_latch(Bench& bench, Scenario sc) {
  const uint64_t time_zero = start_pose_set(bench, sc);
  const uint32_t slices = slices_of(sc);
  const std::vector<bat_pose_t>& set = bench.pose_set();
  auto latch = [&](uint32_t slice) { return latch_cycle(bench, sc, slice); };
  const uint64_t time0 = latch(0) - time_zero;
  const uint64_t time2 = latch(2) - time_zero;
  auto expect_entries = [&](uint32_t want, const std::string& when) {
    uint32_t got = pose_entries(bench);
    bench.check(got == want, std::to_string(got) + " poses queued " + when + ", expected " +
                                 std::to_string(want));
  };
  auto push_at_latch = [&](uint32_t slice, const bat_pose_t& pose, uint64_t timestamp,
                           uint32_t entries_after, uint32_t drops_after) {
    const std::string slice_name = "slice " + std::to_string(slice);
    expect_entries(8, "before " + slice_name);
    bench.stage_pose(pose, timestamp);
    write_in_cycle(bench, latch(slice), BAT_POSE_PUSH_OFFSET, 1);
    bench.steps(20);
    expect_entries(entries_after, "after " + slice_name);
    expect_reg(bench, BAT_POSE_DROPS_OFFSET, drops_after, "POSE_DROPS after " + slice_name);
  };

  // Slice 0: three due entries under five far ones, and a push in its cycle
  push_pose(bench, set[1], time0 - 100);
  push_pose(bench, set[2], time0 - 50);
  push_pose(bench, set[3], time0);
  for (uint32_t i = 0; i < 5; ++i) push_pose(bench, set[4 + i], FAR_STAMP + i);
  push_at_latch(0, set[10], time0 - 200, 6, 0);

  // Slice 1 takes the pose pushed at slice 0 and empties the queue
  advance_to(bench, latch(1) + 20, false);
  expect_entries(0, "after slice 1");

  // Slice 2: eight entries not due, and a push in its cycle
  for (uint32_t i = 0; i < 8; ++i) push_pose(bench, set[11 + i], FAR_STAMP + 10 + i);
  push_at_latch(2, set[20], time2 - 100, 8, 1);
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 1, "STALE_LATCHES after slice 2");

  // Slice 3 takes the pose pushed at slice 2 and leaves nothing
  advance_to(bench, latch(3) + 20, false);
  expect_entries(0, "after slice 3");

  std::vector<bat_pose_t> latched(slices, set[20]);
  latched[0] = set[3];
  latched[1] = set[10];
  latched[2] = set[10];
  FrameResult want = run_latched_frame(bench, latched);

  // Latches that saw the pushes of their own cycle
  std::vector<bat_pose_t> wrong = latched;
  wrong[0] = set[10];
  expect_other_frame(bench, want, wrong,
                     "the pose pushed at slice 0 gives the frame of the third entry");
  wrong = latched;
  wrong[2] = set[20];
  expect_other_frame(bench, want, wrong,
                     "the pose pushed at slice 2 gives the frame of the kept pose");
  bench.check_protocol();
  expect_latches(bench, slices, slices - 3);
  expect_reg(bench, BAT_POSE_DROPS_OFFSET, 1, "POSE_DROPS");
  const uint32_t irq_status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((irq_status & BAT_IRQ_POSE_DROP) != 0, "POSE_DROP not set");
}

// ===========================================================================
// Independent stream handshakes
// ===========================================================================
// Interface Specification, section 7: both streams send the same lines and
// are independent in their handshakes. The display stalls each stream at
// random on its own for up to 8 cycles, so each stream must at times take a
// beat while the other does not, and run at least LEAD_LEAST beats ahead of
// it, while the pixels stay exact.
constexpr int64_t LEAD_LEAST = 4;

void test_stream_handshakes(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);

  uint64_t alone[NUM_EYES] = {};
  uint64_t together = 0;
  int64_t lead[NUM_EYES] = {};
  bool stopped = false;
  while (!frame_received(bench, sc.frames) || bench.display().vsync_count() <= sc.frames) {
    if (!stopped && bench.display().vsync_count() >= sc.frames) {
      bench.stop_engine();
      stopped = true;
    }
    const uint64_t before[NUM_EYES] = {bench.display().beats(0), bench.display().beats(1)};
    step_serving(bench, true);
    const bool took[NUM_EYES] = {bench.display().beats(0) != before[0],
                                 bench.display().beats(1) != before[1]};
    if (took[0] && took[1]) ++together;
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      if (took[eye] && !took[1 - eye]) ++alone[eye];
      int64_t ahead = int64_t(bench.display().beats(eye)) - int64_t(bench.display().beats(1 - eye));
      lead[eye] = std::max(lead[eye], ahead);
    }
  }
  bench.steps(64);
  std::printf("beats taken on both streams in %llu cycles, on eye 0 alone in %llu, on eye 1 "
              "alone in %llu, largest lead %lld and %lld beats\n",
              (unsigned long long)together, (unsigned long long)alone[0],
              (unsigned long long)alone[1], (long long)lead[0], (long long)lead[1]);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(alone[eye] > 0, eye_name(eye) + "never took a beat while the other stream did not");
    bench.check(lead[eye] >= LEAD_LEAST, eye_name(eye) + "never ran " +
                                             std::to_string(LEAD_LEAST) + " beats ahead");
  }
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_spec_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                   int argc, char** argv) {
  (void)seed;
  (void)argc;
  (void)argv;
  if (test == "reset_state") {
    test_reset_state(bench, scenario);
  } else if (test == "held_commands") {
    test_held_commands(bench, scenario);
  } else if (test == "error_responses") {
    test_error_responses(bench, scenario);
  } else if (test == "same_base") {
    test_same_base(bench, scenario);
  } else if (test == "pose_newest") {
    test_pose_newest(bench, scenario);
  } else if (test == "time_lo") {
    test_time_lo(bench, scenario);
  } else if (test == "pose_full_latch") {
    test_pose_full_latch(bench, scenario);
  } else if (test == "stream_handshakes") {
    test_stream_handshakes(bench, scenario);
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
