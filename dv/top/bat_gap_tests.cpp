// =============================================================================
// bat_gap_tests.cpp: top-level corner cases of the register and frame rules
// =============================================================================

#include "bat_gap_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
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
// Pose pushes stop 64 cycles ahead of the target, so that an access can be
// placed in an exact cycle
constexpr uint64_t QUIET_CYCLES = 64;

void advance_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) {
    if (bench.cycle() + QUIET_CYCLES < cycle) bench.service_poses();
    bench.step();
  }
  if (bench.cycle() != cycle) {
    bench.fail("bench ran past cycle " + std::to_string(cycle) + " to " +
               std::to_string(bench.cycle()));
  }
}

// The access phase of the transfer is the cycle given, and it takes no wait state
bool write_in_cycle(Bench& bench, uint64_t access_cycle, uint32_t addr, uint32_t value) {
  advance_to(bench, access_cycle - 1);
  bool ok = bench.apb().write(addr, value);
  bench.check(bench.apb().last_wait_cycles() == 0,
              "write to " + hex(addr) + " in cycle " + std::to_string(access_cycle) +
                  " took a wait state");
  return ok;
}

uint32_t read_in_cycle(Bench& bench, uint64_t access_cycle, uint32_t addr) {
  advance_to(bench, access_cycle - 1);
  uint32_t value = 0;
  bench.check(bench.apb().read(addr, value), "read of " + hex(addr) + " failed");
  bench.check(bench.apb().last_wait_cycles() == 0,
              "read of " + hex(addr) + " in cycle " + std::to_string(access_cycle) +
                  " took a wait state");
  return value;
}

void start(Bench& bench, const Scenario& sc, bool submit = true, uint32_t mesh_eyes = 3) {
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program(submit, mesh_eyes);
  bench.start_display();
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
}

uint32_t compare_frame(Bench& bench, const Frame& seen, const EyeResult& want,
                       const std::string& where) {
  uint32_t mismatches = 0;
  if (seen.lines_received != want.height) {
    bench.check(false, where + " carried " + std::to_string(seen.lines_received) + " lines");
  }
  for (uint32_t y = 0; y < want.height; ++y) {
    for (uint32_t x = 0; x < want.width; ++x) {
      if (seen.at(x, y) == want.at(x, y)) continue;
      if (mismatches < 8) {
        std::printf("mismatch %s pixel (%u, %u): expected 0x%08x seen 0x%08x\n", where.c_str(),
                    x, y, want.at(x, y), seen.at(x, y));
      }
      ++mismatches;
    }
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " pixel mismatches in " + where);
  return mismatches;
}

void expect_eye_counts(Bench& bench, uint32_t lines_sent, uint32_t underflow_lines) {
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::string prefix = "eye " + std::to_string(eye) + " ";
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), underflow_lines,
               prefix + "UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_ABANDONED_BANDS_OFFSET), 0,
               prefix + "ABANDONED_BANDS");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET), lines_sent,
               prefix + "LINES_SENT");
  }
}

// ===========================================================================
// Register access rules through the APB port
// ===========================================================================
// Listed registers by address
std::map<uint32_t, MappedRegister> map_by_address() {
  std::map<uint32_t, MappedRegister> map;
  for (const MappedRegister& reg : register_map()) map[reg.addr] = reg;
  return map;
}

uint32_t strobe_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strobes >> lane & 1) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

class ApbRules {
 public:
  explicit ApbRules(Bench& bench) : bench_(bench), map_(map_by_address()) {}

  void run();

 private:
  struct Result {
    bool ok;
    bool error;
    uint32_t data;
  };

  Result access(bool is_write, uint32_t addr, uint32_t data, uint32_t strobes = 0xF);
  std::vector<uint32_t> snapshot();
  void compare_snapshot(const std::string& after);
  void setup_state();
  void sweep_unmapped();
  void sweep_misaligned();
  void read_write_only();
  void write_read_only();
  void check_strobes();
  void check_protection();
  void check_counter_clear();

  Bench& bench_;
  std::map<uint32_t, MappedRegister> map_;
  std::vector<uint32_t> snapshot_addrs_;
  std::vector<uint32_t> reference_;
  uint32_t wait_states_ = 0;
};

ApbRules::Result ApbRules::access(bool is_write, uint32_t addr, uint32_t data, uint32_t strobes) {
  ApbDriver& apb = bench_.apb();
  uint64_t timeouts = apb.timeouts();
  Result result{};
  if (is_write) {
    result.ok = apb.write(addr, data, strobes);
  } else {
    result.ok = apb.read(addr, result.data);
  }
  if (apb.timeouts() != timeouts) {
    bench_.fail(std::string(is_write ? "write to " : "read of ") + hex(addr) + " got no PREADY");
  }
  result.error = !result.ok;
  if (apb.last_wait_cycles() != 0 && wait_states_++ < 4) {
    bench_.check(false, "access to " + hex(addr) + " took " +
                            std::to_string(apb.last_wait_cycles()) + " wait states");
  }
  return result;
}

// Every listed register whose read has no effect and whose value holds still
std::vector<uint32_t> ApbRules::snapshot() {
  std::vector<uint32_t> values;
  for (uint32_t addr : snapshot_addrs_) {
    Result result = access(false, addr, 0);
    bench_.check(!result.error, "read of listed register " + hex(addr) + " gave PSLVERR");
    values.push_back(result.data);
  }
  return values;
}

void ApbRules::compare_snapshot(const std::string& after) {
  std::vector<uint32_t> now = snapshot();
  for (size_t i = 0; i < now.size(); ++i) {
    if (now[i] == reference_[i]) continue;
    bench_.check(false, "register " + hex(snapshot_addrs_[i]) + " changed from " +
                            hex(reference_[i]) + " to " + hex(now[i]) + " after " + after);
  }
  reference_ = now;
}

// Pending submissions, a retired ID, a drop count, a queued pose and status
// bits, so that a stray push, pop, clear or W1C shows in the snapshot
void ApbRules::setup_state() {
  auto pending = [&]() {
    return status_field(bench_, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT);
  };

  // Command registers act whatever their strobes
  bench_.write_reg(BAT_SUB_ID_OFFSET, 0x101);
  Result result = access(true, BAT_SUB_SUBMIT_OFFSET, 0, 0);
  bench_.check(!result.error, "SUB_SUBMIT with no strobes gave PSLVERR");
  bench_.check(pending() == 2, "SUB_SUBMIT with no strobes pushed nothing");
  result = access(true, BAT_POSE_PUSH_OFFSET, 0, 0);
  bench_.check(!result.error, "POSE_PUSH with no strobes gave PSLVERR");
  bench_.check(status_field(bench_, BAT_STATUS_POSE_ENTRIES_MASK, BAT_STATUS_POSE_ENTRIES_SHIFT) ==
                   1,
               "POSE_PUSH with no strobes pushed nothing");

  // Queue full, then one drop retires the first submission
  for (uint32_t id = 0x102; id <= 0x104; ++id) {
    bench_.write_reg(BAT_SUB_ID_OFFSET, id);
    bench_.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  }
  bench_.check(pending() == 4, "four submissions are not pending");
  expect_reg(bench_, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS");
  bench_.check(status_field(bench_, BAT_STATUS_RETIRE_WAITING_MASK,
                            BAT_STATUS_RETIRE_WAITING_SHIFT) == 1,
               "one retired ID is not waiting");
  uint32_t irq_status = bench_.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench_.check((irq_status & (BAT_IRQ_SUB_DROP | BAT_IRQ_SUB_RETIRE)) ==
                   (BAT_IRQ_SUB_DROP | BAT_IRQ_SUB_RETIRE),
               "SUB_DROP and SUB_RETIRE not set");
}

void ApbRules::sweep_unmapped() {
  uint32_t tried = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (map_.count(addr)) continue;
    Result read = access(false, addr, 0);
    bench_.check(read.error, "read of unmapped " + hex(addr) + " without PSLVERR");
    bench_.check(read.data == 0, "read of unmapped " + hex(addr) + " returned " + hex(read.data));
    Result write = access(true, addr, 0xFFFFFFFFu);
    bench_.check(write.error, "write to unmapped " + hex(addr) + " without PSLVERR");
    ++tried;
    if ((addr & 0xFF) == 0xFC) compare_snapshot("accesses to unmapped addresses up to " + hex(addr));
  }
  compare_snapshot("accesses to unmapped addresses");
  std::printf("unmapped addresses: %u read and written\n", tried);
}

void ApbRules::sweep_misaligned() {
  uint32_t tried = 0;
  for (const auto& entry : map_) {
    for (uint32_t offset = 1; offset < 4; ++offset) {
      uint32_t addr = entry.first + offset;
      Result write = access(true, addr, 0xFFFFFFFFu);
      bench_.check(write.error, "write to misaligned " + hex(addr) + " without PSLVERR");
      Result read = access(false, addr, 0);
      bench_.check(read.error, "read of misaligned " + hex(addr) + " without PSLVERR");
      bench_.check(read.data == 0,
                   "read of misaligned " + hex(addr) + " returned " + hex(read.data));
      ++tried;
    }
    compare_snapshot("misaligned accesses next to " + hex(entry.first));
  }
  std::printf("misaligned addresses: %u read and written\n", tried);
}

void ApbRules::read_write_only() {
  for (const auto& entry : map_) {
    if (entry.second.access != Access::WO) continue;
    Result read = access(false, entry.first, 0);
    bench_.check(!read.error, "read of write-only " + hex(entry.first) + " gave PSLVERR");
    bench_.check(read.data == 0,
                 "read of write-only " + hex(entry.first) + " returned " + hex(read.data));
    compare_snapshot("a read of write-only " + hex(entry.first));
  }
}

void ApbRules::write_read_only() {
  const uint32_t waiting_before =
      status_field(bench_, BAT_STATUS_RETIRE_WAITING_MASK, BAT_STATUS_RETIRE_WAITING_SHIFT);
  for (const auto& entry : map_) {
    if (entry.second.access != Access::RO) continue;
    const uint32_t addr = entry.first;
    Result write = access(true, addr, 0xFFFFFFFFu);
    bench_.check(!write.error, "write to read-only " + hex(addr) + " gave PSLVERR");
    write = access(true, addr, 0);
    bench_.check(!write.error, "write to read-only " + hex(addr) + " gave PSLVERR");
  }
  compare_snapshot("writes to read-only registers");
  expect_reg(bench_, BAT_ID_OFFSET, BAT_ID_VALUE, "ID after writes");
  expect_reg(bench_, BAT_TIME_HI_OFFSET, 0, "TIME_HI after writes");
  bench_.check(status_field(bench_, BAT_STATUS_RETIRE_WAITING_MASK,
                            BAT_STATUS_RETIRE_WAITING_SHIFT) == waiting_before,
               "a write to RETIRE_ID popped the retire FIFO");
}

// Each byte lane of a read-write register follows its own strobe
void ApbRules::check_strobes() {
  const uint32_t pattern_low = 0x11223344u;
  const uint32_t strobe_sets[4] = {0x5, 0xA, 0x0, 0x3};
  uint32_t tested = 0;
  for (const auto& entry : map_) {
    if (entry.second.access != Access::RW) continue;
    const uint32_t addr = entry.first;
    const uint32_t field = entry.second.field;
    const uint32_t original = access(false, addr, 0).data;
    access(true, addr, 0);
    uint32_t want = 0;
    for (uint32_t strobes : strobe_sets) {
      uint32_t data = strobes == 0xA ? 0xFFFFFFFFu : pattern_low + strobes;
      Result write = access(true, addr, data, strobes);
      bench_.check(!write.error, "strobed write to " + hex(addr) + " gave PSLVERR");
      want = (want & ~strobe_mask(strobes)) | (data & strobe_mask(strobes));
      uint32_t got = access(false, addr, 0).data & field;
      if (got != (want & field)) {
        bench_.check(false, "register " + hex(addr) + " reads " + hex(got) + " after strobes " +
                                hex(strobes) + ", expected " + hex(want & field));
      }
    }
    access(true, addr, original);
    ++tested;
  }
  compare_snapshot("strobed writes, with every value put back");
  std::printf("byte strobes: %u read-write registers\n", tested);
}

// Every PPROT value is ignored
void ApbRules::check_protection() {
  const uint32_t addr = BAT_POSE_QW_OFFSET;
  const uint32_t original = access(false, addr, 0).data;
  for (uint32_t prot = 1; prot < 8; ++prot) {
    bench_.apb().set_prot(prot);
    Result write = access(true, addr, 0x5A000000u | prot);
    Result read = access(false, addr, 0);
    bench_.check(!write.error && !read.error && read.data == (0x5A000000u | prot),
                 "POSE_QW write and read with PPROT " + std::to_string(prot) + " gave " +
                     hex(read.data));
    Result unmapped = access(false, 0xFFC, 0);
    bench_.check(unmapped.error && unmapped.data == 0,
                 "unmapped read with PPROT " + std::to_string(prot) + " without PSLVERR");
  }
  bench_.apb().set_prot(7);
  access(true, addr, original);
  compare_snapshot("reads with PPROT 7");
  bench_.apb().set_prot(0);
}

void ApbRules::check_counter_clear() {
  access(true, BAT_COUNTER_CLEAR_OFFSET, 0);
  expect_reg(bench_, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS after COUNTER_CLEAR with bit 0 clear");
  access(true, BAT_COUNTER_CLEAR_OFFSET, 0xFFFFFFFEu);
  expect_reg(bench_, BAT_SUB_DROPS_OFFSET, 1, "SUB_DROPS after COUNTER_CLEAR of 0xfffffffe");
  Result clear = access(true, BAT_COUNTER_CLEAR_OFFSET, 1, 0);
  bench_.check(!clear.error, "COUNTER_CLEAR with no strobes gave PSLVERR");
  expect_reg(bench_, BAT_SUB_DROPS_OFFSET, 0, "SUB_DROPS after COUNTER_CLEAR with no strobes");
}

void ApbRules::run() {
  setup_state();
  for (const auto& entry : map_) {
    uint32_t addr = entry.first;
    if (addr == BAT_RETIRE_ID_OFFSET || addr == BAT_TIME_LO_OFFSET || addr == BAT_TIME_HI_OFFSET) {
      continue;
    }
    snapshot_addrs_.push_back(addr);
  }
  reference_ = snapshot();

  sweep_unmapped();
  sweep_misaligned();
  read_write_only();
  write_read_only();
  check_strobes();
  check_protection();
  check_counter_clear();

  // The retired ID is still the first one, and the FIFO then reads empty
  expect_reg(bench_, BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | 0x1234, "RETIRE_ID");
  expect_reg(bench_, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");
}

void test_apb_rules(Bench& bench, Scenario sc) {
  sc.frames = 1;
  bench.build(sc);
  bench.release_reset();
  bench.steps(4);
  bench.program();
  bench.set_watchdog(2000000);
  ApbRules rules(bench);
  rules.run();

  // The engine still renders the newest submission after all of it
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_ALL);
  bench.start_display();
  bench.schedule_poses(sc.frames);
  bench.set_watchdog((sc.frames + 3) * bench.frame_cycles() + 20000);
  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 0x104, "CURRENT_ID");
  expect_eye_counts(bench, sc.frames * sc.timing.active_height, 0);
}

// ===========================================================================
// Retire FIFO overflow and a pop in the cycle of a retirement
// ===========================================================================
// Eight drops fill the retire FIFO and a ninth loses its ID. At frame 0 the
// newest of four pending submissions is taken and the three older ones are
// retired in the frame-start cycle, so with the FIFO full a RETIRE_ID read
// whose access phase is that cycle or earlier lets the first of them in, and
// one after it lets none in.
void test_retire_lost(Bench& bench, Scenario sc, int pop_offset) {
  sc.frames = 1;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  const uint32_t first_id = 0x1234;

  // IDs 1 to 3 fill the queue, IDs 4 to 12 drop first_id and IDs 1 to 8
  for (uint32_t id = 1; id <= 12; ++id) {
    bench.write_reg(BAT_SUB_ID_OFFSET, id);
    bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  }
  bench.check(bench.display().vsync_count() == 0, "submissions ran past the first vsync");
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 9, "SUB_DROPS");
  expect_reg(bench, BAT_RETIRE_LOST_OFFSET, 1, "RETIRE_LOST after nine drops");
  bench.check(status_field(bench, BAT_STATUS_RETIRE_WAITING_MASK,
                           BAT_STATUS_RETIRE_WAITING_SHIFT) == 8,
              "STATUS does not show eight retired IDs");
  bench.check(status_field(bench, BAT_STATUS_SUB_PENDING_MASK, BAT_STATUS_SUB_PENDING_SHIFT) == 4,
              "STATUS does not show four pending submissions");

  // One pop placed around the frame-start cycle
  const uint64_t vsync = vsync_cycle(bench, 0);
  const uint64_t access_cycle = vsync + 1 + pop_offset;
  uint32_t popped = read_in_cycle(bench, access_cycle, BAT_RETIRE_ID_OFFSET);
  std::printf("RETIRE_ID popped with its access phase in frame-start cycle %+d\n", pop_offset);
  bench.check(popped == (BAT_RETIRE_ID_VALID_MASK | first_id),
              "RETIRE_ID popped " + hex(popped) + ", expected the first ID");
  bench.check(bench.display().vsync_count() == 1, "vsync not in cycle " + std::to_string(vsync));
  bench.steps(20);

  // IDs 9 to 11 retire, oldest first, into the one free place or none
  std::vector<uint32_t> want;
  for (uint32_t id = 1; id <= 7; ++id) want.push_back(id);
  uint32_t lost = 1 + 3;
  if (pop_offset <= 0) {
    want.push_back(9);
    lost -= 1;
  }
  expect_reg(bench, BAT_RETIRE_LOST_OFFSET, lost, "RETIRE_LOST after the frame start");
  expect_reg(bench, BAT_CURRENT_ID_OFFSET, BAT_CURRENT_ID_VALID_MASK | 12, "CURRENT_ID");
  bench.check(status_field(bench, BAT_STATUS_RETIRE_WAITING_MASK,
                           BAT_STATUS_RETIRE_WAITING_SHIFT) == want.size(),
              "STATUS retired count differs from " + std::to_string(want.size()));
  for (size_t i = 0; i < want.size(); ++i) {
    expect_reg(bench, BAT_RETIRE_ID_OFFSET, BAT_RETIRE_ID_VALID_MASK | want[i],
               "RETIRE_ID read " + std::to_string(i));
  }
  expect_reg(bench, BAT_RETIRE_ID_OFFSET, 0, "RETIRE_ID of the empty FIFO");

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_protocol();
  expect_reg(bench, BAT_SUB_DROPS_OFFSET, 9, "SUB_DROPS at the end");
  expect_eye_counts(bench, sc.frames * sc.timing.active_height, 0);
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & BAT_IRQ_SUB_RETIRE) != 0, "SUB_RETIRE not set");
}

// ===========================================================================
// Short frame lead
// ===========================================================================
// The first active line starts FIRST_ACTIVE line periods after the vsync.
// Frame 0 has exactly that as FRAME_LEAD, which is no error; frame 1 asks for
// one cycle more, which counts one timing error when its first active line
// starts; frame 2 is back at the exact value.
void test_frame_lead(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const uint32_t first_line_delay = timing.first_active_line * timing.line_cycles;
  sc.frame_lead = first_line_delay;
  sc.frames = 3;
  start(bench, sc);
  bench.schedule_poses(sc.frames);

  const uint64_t vsync0 = vsync_cycle(bench, 0);
  write_in_cycle(bench, vsync0 + 200, BAT_FRAME_LEAD_OFFSET, first_line_delay + 1);
  advance_to(bench, vsync0 + first_line_delay + 100);
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS with an exact lead");

  // Counted when the line starts, seen three cycles after its pulse
  const uint64_t vsync1 = vsync_cycle(bench, 1);
  write_in_cycle(bench, vsync1 + 200, BAT_FRAME_LEAD_OFFSET, first_line_delay);
  advance_to(bench, vsync1 + first_line_delay - 40);
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS before the first line starts");
  bench.check(!bench.irq(), "irq high before the first active line of frame 1");
  advance_to(bench, vsync1 + first_line_delay + 100);
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS with a lead one cycle short");
  uint32_t status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & BAT_IRQ_TIMING_ERROR) != 0, "TIMING_ERROR not set");
  bench.check(bench.irq(), "irq low with TIMING_ERROR enabled and set");
  bench.write_reg(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_TIMING_ERROR);
  bench.steps(2);
  bench.check(!bench.irq(), "irq high after TIMING_ERROR was cleared");

  bench.run_frames(sc.frames);
  bench.check_protocol();
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS at the end");
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 0, "FRAME_RESTARTS");
  status = bench.read_reg(BAT_IRQ_STATUS_OFFSET);
  bench.check((status & BAT_IRQ_TIMING_ERROR) == 0, "TIMING_ERROR set again in frame 2");

  // The short lead may send top lines of frame 1 black, counted as
  // underflows, and changes nothing else
  uint32_t black_lines[NUM_EYES] = {};
  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    FrameResult model = bench.model_frame(frame);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const Frame& seen = bench.display().frames(eye).at(frame);
      uint32_t wrong = 0;
      for (uint32_t y = 0; y < timing.active_height; ++y) {
        bool exact = true, black = true;
        for (uint32_t x = 0; x < timing.active_width; ++x) {
          exact = exact && seen.at(x, y) == model.eye[eye].at(x, y);
          black = black && seen.at(x, y) == 0;
        }
        if (exact) continue;
        if (black && frame == 1) {
          ++black_lines[eye];
        } else {
          ++wrong;
        }
      }
      bench.check(wrong == 0, std::to_string(wrong) + " lines differ in frame " +
                                  std::to_string(frame) + " eye " + std::to_string(eye));
    }
  }
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    std::printf("eye %d: %u black lines in frame 1\n", eye, black_lines[eye]);
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_UNDERFLOW_LINES_OFFSET), black_lines[eye],
               "eye " + std::to_string(eye) + " UNDERFLOW_LINES");
    expect_reg(bench, BAT_EYE_CNT_REG(eye, BAT_EYE_LINES_SENT_OFFSET),
               sc.frames * timing.active_height, "eye " + std::to_string(eye) + " LINES_SENT");
  }
  expect_reg(bench, BAT_LATCHES_OFFSET, sc.frames * slices_of(sc), "LATCHES");
}

// ===========================================================================
// Byte counts at the frame boundary
// ===========================================================================
// Frame 1 takes a new submission, so it starts with a cold cache. Reads
// issued during the 300 cycles after its first texel beat are held in memory
// and then return back to back, and an early vsync is forced a set number of
// cycles after the first texel beat among them. The snapshot of each frame start must hold
// the beats accepted from three cycles before the previous frame-start cycle
// up to four cycles before its own, which the bench counts from the cycle and
// address of every beat it hands over.
constexpr uint64_t STALL_BEYOND_LATENCY = 300;

struct ByteWindow {
  uint64_t eye[NUM_EYES] = {};
  uint64_t mesh = 0;
};

ByteWindow count_beats(const std::vector<AxiMem::BeatRecord>& log, uint64_t from, uint64_t to) {
  ByteWindow window;
  for (const AxiMem::BeatRecord& beat : log) {
    if (beat.cycle < from || beat.cycle >= to) continue;
    uint64_t region = beat.addr >> 36;
    if (region == 1) window.eye[0] += AxiMem::BEAT_BYTES;
    if (region == 2) window.eye[1] += AxiMem::BEAT_BYTES;
    if (region == 3) window.mesh += AxiMem::BEAT_BYTES;
  }
  return window;
}

void test_byte_boundary(Bench& bench, Scenario sc, int offset) {
  const PanelTiming& timing = sc.timing;
  sc.pose_mode = PoseMode::RENDER;
  sc.frames = 4;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.mem().set_beat_log(true);

  // Frame start cycles seen so far, and the snapshot read after each
  std::vector<uint64_t> frame_starts;
  uint32_t checked = 0;
  auto check_snapshot = [&]() {
    const uint64_t previous = frame_starts.size() >= 2 ? frame_starts[frame_starts.size() - 2] : 0;
    const uint64_t current = frame_starts.back();
    ByteWindow want = count_beats(bench.mem().beat_log(), previous == 0 ? 0 : previous - 3,
                                  current - 3);
    std::string frame = "frame start " + std::to_string(frame_starts.size());
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      uint64_t low = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_LO_OFFSET));
      uint64_t high = bench.read_reg(BAT_EYE_CNT_REG(eye, BAT_EYE_FRAME_BYTES_HI_OFFSET));
      uint64_t got = high << 32 | low;
      bench.check(got == want.eye[eye], frame + " eye " + std::to_string(eye) + " FRAME_BYTES " +
                                            std::to_string(got) + ", expected " +
                                            std::to_string(want.eye[eye]));
    }
    uint64_t low = bench.read_reg(BAT_MESH_BYTES_LO_OFFSET);
    uint64_t high = bench.read_reg(BAT_MESH_BYTES_HI_OFFSET);
    uint64_t got = high << 32 | low;
    bench.check(got == want.mesh, frame + " MESH_BYTES " + std::to_string(got) + ", expected " +
                                      std::to_string(want.mesh));
    ++checked;
  };

  // Steps that record each frame start and read its snapshot 20 cycles later
  uint64_t read_at = 0;
  auto step_watch = [&](bool service) {
    uint64_t vsyncs = bench.display().vsync_count();
    if (service && (read_at == 0 || bench.cycle() + QUIET_CYCLES < read_at)) bench.service_poses();
    if (bench.display().vsync_count() != vsyncs) bench.fail("vsync during a pose push");
    bench.step();
    if (bench.display().vsync_count() != vsyncs) {
      frame_starts.push_back(bench.cycle());
      read_at = bench.cycle() + 20;
    }
    if (read_at != 0 && bench.cycle() >= read_at) {
      read_at = 0;
      check_snapshot();
    }
  };

  auto first_texel = [&](uint64_t from) -> uint64_t {
    for (const AxiMem::BeatRecord& beat : bench.mem().beat_log()) {
      uint64_t region = beat.addr >> 36;
      if (beat.cycle >= from && (region == 1 || region == 2)) return beat.cycle;
    }
    return 0;
  };

  // A second submission of the same buffer, so frame 1 starts with a cold
  // cache and reads texels from its first band on
  while (!(bench.display().vsync_count() == 1 &&
           bench.display().display_line() >= timing.first_active_line + 10)) {
    step_watch(true);
  }
  bench.write_reg(BAT_SUB_ID_OFFSET, 0x55);
  bench.write_reg(BAT_SUB_SUBMIT_OFFSET, 1);
  while (bench.display().vsync_count() < 2) step_watch(true);
  while (first_texel(frame_starts.back()) == 0) step_watch(false);
  const uint64_t stall_from = bench.cycle();
  const uint64_t released = stall_from + sc.memory.latency_max + STALL_BEYOND_LATENCY;
  bench.mem().set_stall(stall_from, released);
  while (first_texel(released) == 0 && bench.cycle() < released + 200) step_watch(false);
  const uint64_t texel_from = first_texel(released);
  if (texel_from == 0) bench.fail("no texel beat returned after the held reads");
  while (bench.cycle() < texel_from + offset) step_watch(false);
  bench.display().expect_restart();
  bench.display().force_vsync();
  step_watch(false);
  const uint64_t restart = frame_starts.back() - 1;
  bench.check(restart == texel_from + offset, "forced vsync not in the planned cycle");
  bench.schedule_poses(3, restart);

  // Beats on both sides of the boundary
  const auto& log = bench.mem().beat_log();
  ByteWindow old_side = count_beats(log, restart - 5, restart - 2);
  ByteWindow new_side = count_beats(log, restart - 2, restart + 2);
  std::printf("held reads return from cycle %llu, first texel beat %llu, forced vsync %llu\n",
              (unsigned long long)released, (unsigned long long)texel_from,
              (unsigned long long)restart);
  for (uint64_t cycle = restart - 6; cycle <= restart + 2; ++cycle) {
    ByteWindow one = count_beats(log, cycle, cycle + 1);
    std::printf("  vsync %+lld: beats eye 0 %llu, eye 1 %llu, mesh %llu\n",
                (long long)(cycle - restart), (unsigned long long)(one.eye[0] / 64),
                (unsigned long long)(one.eye[1] / 64), (unsigned long long)(one.mesh / 64));
  }
  bench.check(count_beats(log, restart - 3, restart - 2).eye[0] +
                      count_beats(log, restart - 3, restart - 2).eye[1] !=
                  0,
              "no texel beat accepted four cycles before the frame-start cycle");
  bench.check(count_beats(log, restart - 2, restart - 1).eye[0] +
                      count_beats(log, restart - 2, restart - 1).eye[1] !=
                  0,
              "no texel beat accepted three cycles before the frame-start cycle");
  bench.check(old_side.eye[0] + old_side.eye[1] != 0 && new_side.eye[0] + new_side.eye[1] != 0,
              "the held reads do not straddle the boundary");

  // Two whole frames after the restart, then the disabling frame start
  bool stopped = false;
  while (bench.display().frames(0).size() < 3 || bench.display().frames(1).size() < 3) {
    if (!stopped && bench.display().vsync_count() >= 4) {
      bench.stop_engine();
      stopped = true;
    }
    step_watch(true);
  }
  while (bench.display().vsync_count() < 5 || read_at != 0) step_watch(false);
  bench.steps(64);
  bench.check(checked == 5, "snapshots read at " + std::to_string(checked) + " of 5 frame starts");
  bench.compare_frames(0, 3, false);
  bench.check_protocol();
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
}

// ===========================================================================
// An eye that renders nothing
// ===========================================================================
// Eye 1 never gets a mesh, so it renders nothing and holds no slice, and the
// latch of slice k + 2 waits for eye 0 alone to leave slice k. Eye 0 must be
// exact and eye 1 black, counted as sent and never as underflow, and only eye
// 0's mesh is read.
void test_idle_eye(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  sc.frames = 2;
  start(bench, sc, true, 1);
  bench.schedule_poses(sc.frames);
  bench.check(!bench.frame_config(0).eye[1].mesh_valid, "eye 1 has a mesh in the model");

  advance_to(bench, vsync_cycle(bench, 0) + 100);
  uint32_t status = bench.read_reg(BAT_STATUS_OFFSET);
  bench.check((status & BAT_STATUS_MESH_VALID0_MASK) != 0, "STATUS mesh valid eye 0 clear");
  bench.check((status & BAT_STATUS_MESH_VALID1_MASK) == 0, "STATUS mesh valid eye 1 set");

  bench.run_frames(sc.frames);
  bench.compare_frames(0, sc.frames, false);
  bench.check_counters(sc.frames);
  bench.check_protocol();
  for (uint32_t frame = 0; frame < sc.frames; ++frame) {
    const Frame& seen = bench.display().frames(1).at(frame);
    bool black = std::all_of(seen.pixels.begin(), seen.pixels.end(),
                             [](uint32_t pixel) { return pixel == 0; });
    bench.check(black, "eye 1 is not black in frame " + std::to_string(frame));
  }

  // Snapshot of the last active frame, taken at the disabling frame start
  expect_reg(bench, BAT_EYE_CNT_REG(1, BAT_EYE_FRAME_BYTES_LO_OFFSET), 0, "eye 1 FRAME_BYTES_LO");
  const MeshParams& mesh = bench.mesh_set().at(sc.eye[0].mesh);
  const uint32_t cell = 1u << mesh.cell_log2;
  const uint32_t columns = (timing.active_width + cell - 1) / cell + 1;
  const uint32_t rows = (timing.active_height + cell - 1) / cell + 1;
  const uint32_t row_bytes = (columns * 16 + 63) / 64 * 64;
  expect_reg(bench, BAT_MESH_BYTES_LO_OFFSET, rows * row_bytes, "MESH_BYTES_LO of eye 0 alone");
}

// ===========================================================================
// A frame without active lines
// ===========================================================================
// Frame 0 has an ACTIVE_HEIGHT of 0, so it has no slice, renders nothing and
// sends nothing. Frame 1 is back at the panel height and must be exact.
void test_no_height(Bench& bench, Scenario sc) {
  sc.frames = 2;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  bench.write_reg(BAT_ACTIVE_HEIGHT_OFFSET, 0);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  bench.check(bench.cycle() < vsync0, "ACTIVE_HEIGHT written after the first vsync");
  write_in_cycle(bench, vsync0 + 200, BAT_ACTIVE_HEIGHT_OFFSET, sc.timing.active_height);

  advance_to(bench, vsync_cycle(bench, 1) - 100);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().beats(eye) == 0,
                "eye " + std::to_string(eye) + " sent " +
                    std::to_string(bench.display().beats(eye)) + " beats in frame 0");
  }
  expect_reg(bench, BAT_LATCHES_OFFSET, 0, "LATCHES in frame 0");
  expect_eye_counts(bench, 0, 0);

  // Frame 1 arrives as the display's first frame
  bench.run_to_vsyncs(3);
  FrameResult model = bench.model_frame(1);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 1,
                "eye " + std::to_string(eye) + " received " +
                    std::to_string(bench.display().frames(eye).size()) + " frames, expected 1");
    if (!bench.display().frames(eye).empty()) {
      compare_frame(bench, bench.display().frames(eye)[0], model.eye[eye],
                    "frame 1 eye " + std::to_string(eye));
    }
  }
  bench.check_protocol();
  expect_reg(bench, BAT_LATCHES_OFFSET, slices_of(sc), "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, 0, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_reg(bench, BAT_FRAMES_OFFSET, 3, "FRAMES");
  expect_eye_counts(bench, sc.timing.active_height, 0);
}

// ===========================================================================
// More than four latches waiting for their first pixel
// ===========================================================================
// No buffer is submitted, so no eye renders, every line is sent black and no
// slice is held. Slices 0 to 5 latch back to back from cycle 9 of the frame,
// and slices 6 and 7 before slice 0's first line, so slices 0 to 3 take the
// four measurement places and the rest go unmeasured. LATCH_LAST is read after
// the first beat of each slice.
void test_latch_slots(Bench& bench, Scenario sc) {
  const PanelTiming& timing = sc.timing;
  const uint32_t chained = 6;
  const uint32_t measured = 4;
  sc.latch_lead0 = timing.first_active_line * timing.line_cycles;
  sc.latch_lead = (timing.first_active_line + (chained - 1) * sc.slice_lines) * timing.line_cycles;
  sc.frames = 1;
  start(bench, sc, false);
  const uint32_t slices = slices_of(sc);
  const uint32_t line_beats = timing.active_width / BAT_PIX_PER_CLK;
  const uint64_t vsync = vsync_cycle(bench, 0);

  auto latch_cycle = [&](uint32_t slice) -> uint64_t {
    if (slice < chained) return vsync + FIRST_LATCH_CYCLE + 105 * slice;
    return vsync + latch_delay(timing.first_active_line, slice, sc.slice_lines,
                               timing.line_cycles, sc.latch_lead);
  };
  bench.check(latch_cycle(slices - 1) < vsync + timing.first_active_line * timing.line_cycles + 4,
              "the last latch is not due before the first beat");

  // First beat of each slice on the left eye, then LATCH_LAST read at once
  uint32_t expected_last = 0, expected_max = 0;
  for (uint32_t slice = 0; slice < slices; ++slice) {
    const uint64_t first_beat = uint64_t(slice) * sc.slice_lines * line_beats;
    while (bench.display().beats(0) <= first_beat) bench.step();
    const uint64_t beat_cycle = bench.cycle() - 1;
    if (slice < measured) {
      expected_last = uint32_t(beat_cycle - latch_cycle(slice) + 1);
      expected_max = std::max(expected_max, expected_last);
    }
    bench.steps(4);
    uint32_t got = bench.read_reg(BAT_LATCH_LAST_OFFSET);
    std::printf("slice %u: latch cycle %llu, first beat cycle %llu, LATCH_LAST %u, expected %u\n",
                slice, (unsigned long long)(latch_cycle(slice) - vsync),
                (unsigned long long)(beat_cycle - vsync), got, expected_last);
    bench.check(got == expected_last, "LATCH_LAST after the first beat of slice " +
                                          std::to_string(slice) + " is " + std::to_string(got) +
                                          ", expected " + std::to_string(expected_last));
  }
  bench.run_to_vsyncs(2);
  for (const auto& text : bench.mem().violations()) bench.check(false, text);
  for (const auto& text : bench.display().violations()) bench.check(false, text);
  bench.check(bench.mem().bursts() == 0, "a read was issued without a buffer in use");
  expect_reg(bench, BAT_LATCH_LAST_OFFSET, expected_last, "LATCH_LAST at the end");
  expect_reg(bench, BAT_LATCH_MAX_OFFSET, expected_max, "LATCH_MAX");
  expect_reg(bench, BAT_LATCHES_OFFSET, slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, slices, "STALE_LATCHES");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 0, "TIMING_ERRORS");
  expect_eye_counts(bench, timing.active_height, 0);
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 1, "frame 0 not received whole");
    if (bench.display().frames(eye).empty()) continue;
    const Frame& seen = bench.display().frames(eye)[0];
    bench.check(std::all_of(seen.pixels.begin(), seen.pixels.end(),
                            [](uint32_t pixel) { return pixel == 0; }),
                "eye " + std::to_string(eye) + " is not black without a buffer");
  }
}

// ===========================================================================
// Early vsync while a homography is computed
// ===========================================================================
// Slice 3 of frame 0 latches at its due cycle and the vsync is forced a set
// number of cycles later, so the frame start abandons its homography. The new
// frame's slices 0 and 1 latch at once (cycles 9 and 114) and slice 2 as soon
// as the eyes let it, on poses pushed before the cut with timestamps that
// slice 3 of the old frame cannot take. Its later slices find no pose due and
// keep slice 2's. Every pixel of the new frame must be exact.
void test_vsync_homography(Bench& bench, Scenario sc, int offset) {
  const PanelTiming& timing = sc.timing;
  const uint32_t cut_slice = 3;
  sc.pose_mode = PoseMode::POSE_SET;
  sc.latch_lead += timing.line_cycles / 2;
  sc.frames = 1;
  start(bench, sc);
  bench.schedule_poses(sc.frames);
  const uint32_t slices = slices_of(sc);
  const uint64_t vsync0 = vsync_cycle(bench, 0);
  const uint64_t latch = vsync0 + latch_delay(timing.first_active_line, cut_slice,
                                              sc.slice_lines, timing.line_cycles, sc.latch_lead);
  const uint64_t cut = latch + uint64_t(offset);
  const uint64_t time_offset = bench.cycle() - bench.time_base();
  const std::vector<bat_pose_t>& set = bench.pose_set();
  const bat_pose_t new_poses[3] = {set[set.size() - 1], set[set.size() - 2], set[set.size() - 3]};
  const uint64_t new_latch[3] = {cut + 9, cut + 114, cut + 219};
  bench.check(bench.frame_config(0).slice_pose[cut_slice].q[0] != new_poses[1].q[0] ||
                  bench.frame_config(0).slice_pose[cut_slice].q[3] != new_poses[1].q[3],
              "the new frame's slice 1 pose equals the abandoned one");

  // New frame leads, in effect from the forced frame start
  advance_to(bench, latch - 400);
  bench.write_reg(BAT_LATCH_LEAD0_OFFSET, timing.first_active_line * timing.line_cycles);
  bench.write_reg(BAT_LATCH_LEAD_OFFSET,
                  (timing.first_active_line + 2 * sc.slice_lines) * timing.line_cycles);
  for (int i = 0; i < 3; ++i) {
    bench.stage_pose(new_poses[i], new_latch[i] - 4 - time_offset);
    bench.write_reg(BAT_POSE_PUSH_OFFSET, 1);
  }
  bench.check(bench.cycle() + 100 < latch, "new poses pushed too close to the old latch");
  expect_reg(bench, BAT_LATCHES_OFFSET, cut_slice, "LATCHES before slice 3");

  if (offset >= 4) {
    uint32_t latches = read_in_cycle(bench, cut - 1, BAT_LATCHES_OFFSET);
    bench.check(latches == cut_slice + 1, "LATCHES is " + std::to_string(latches) +
                                              " just before the cut, expected 4");
  }
  advance_to(bench, cut);
  bench.display().expect_restart();
  bench.display().force_vsync();
  bench.step();
  bench.check(bench.display().vsync_count() == 2, "forced vsync not seen");
  std::printf("vsync forced %d cycles after the latch of slice %u (cycle %llu)\n", offset,
              cut_slice, (unsigned long long)(cut - vsync0));

  std::vector<bat_pose_t> poses(slices, new_poses[2]);
  poses[0] = new_poses[0];
  poses[1] = new_poses[1];
  bench.schedule_poses(0);
  bench.set_frame_poses({poses});
  bench.run_to_vsyncs(3);

  for (int eye = 0; eye < NUM_EYES; ++eye) {
    bench.check(bench.display().frames(eye).size() == 1,
                "eye " + std::to_string(eye) + " received " +
                    std::to_string(bench.display().frames(eye).size()) + " whole frames");
  }
  bench.compare_frames(0, 1, false);
  bench.check_protocol();
  // Lines of the old frame whose pulse came before the cut
  const uint32_t cut_lines =
      uint32_t((cut - vsync0 - 1) / timing.line_cycles) - timing.first_active_line + 1;
  expect_reg(bench, BAT_FRAME_RESTARTS_OFFSET, 1, "FRAME_RESTARTS");
  expect_reg(bench, BAT_TIMING_ERRORS_OFFSET, 1, "TIMING_ERRORS");
  expect_reg(bench, BAT_LATCHES_OFFSET, cut_slice + 1 + slices, "LATCHES");
  expect_reg(bench, BAT_STALE_LATCHES_OFFSET, slices - 3, "STALE_LATCHES");
  expect_eye_counts(bench, cut_lines + timing.active_height, 0);
}

int plus_int(int argc, char** argv, const char* name, int fallback) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, length) == 0) return std::atoi(argv[i] + length);
  }
  return fallback;
}

}  // namespace

// ===========================================================================
// Entry
// ===========================================================================
bool run_gap_test(const std::string& test, Bench& bench, Scenario scenario, uint64_t seed,
                  int argc, char** argv) {
  (void)seed;
  const int offset = plus_int(argc, argv, "+offset=", 0);
  if (test == "apb_rules") {
    test_apb_rules(bench, scenario);
  } else if (test == "retire_lost") {
    test_retire_lost(bench, scenario, offset);
  } else if (test == "frame_lead") {
    test_frame_lead(bench, scenario);
  } else if (test == "byte_boundary") {
    test_byte_boundary(bench, scenario, offset);
  } else if (test == "idle_eye") {
    test_idle_eye(bench, scenario);
  } else if (test == "no_height") {
    test_no_height(bench, scenario);
  } else if (test == "latch_slots") {
    test_latch_slots(bench, scenario);
  } else if (test == "vsync_homography") {
    test_vsync_homography(bench, scenario, offset);
  } else {
    return false;
  }
  return true;
}

}  // namespace bat
