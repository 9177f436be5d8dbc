// =============================================================================
// bat_regs_tb.cpp: register bank test against a cycle model
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "bat_regs.h"
#include "verilated.h"

namespace {

// =============================================================================
// Run state
// =============================================================================
std::mt19937_64 rng;
uint64_t cycle_count = 0;
int errors = 0;
int checks = 0;

void fail(const std::string& what) {
  ++errors;
  if (errors <= 30) {
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_count),
                what.c_str());
  }
}

void expect_eq(const char* what, uint64_t seen, uint64_t expected) {
  ++checks;
  if (seen != expected) {
    char text[256];
    std::snprintf(text, sizeof text, "%s: seen 0x%llx expected 0x%llx", what,
                  static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(expected));
    fail(text);
  }
}

bool chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

uint64_t below(uint64_t limit) { return std::uniform_int_distribution<uint64_t>(0, limit - 1)(rng); }

// =============================================================================
// Register map from the specification
// =============================================================================
constexpr int WORDS = 0x200 / 4;

uint32_t rw_mask(uint32_t addr) {
  if (addr < 0x100) {
    switch (addr) {
      case BAT_CTRL_OFFSET: return BAT_CTRL_ENABLE_MASK;
      case BAT_IRQ_ENABLE_OFFSET: return BAT_IRQ_ALL;
      case BAT_ACTIVE_WIDTH_OFFSET: return BAT_ACTIVE_WIDTH_PIXELS_MASK;
      case BAT_ACTIVE_HEIGHT_OFFSET: return BAT_ACTIVE_HEIGHT_LINES_MASK;
      case BAT_FIRST_ACTIVE_OFFSET: return BAT_FIRST_ACTIVE_LINE_MASK;
      case BAT_FRAME_LEAD_OFFSET:
      case BAT_LATCH_LEAD_OFFSET:
      case BAT_LATCH_LEAD0_OFFSET:
      case BAT_PLANE_NX_OFFSET:
      case BAT_PLANE_NY_OFFSET:
      case BAT_PLANE_NZ_OFFSET:
      case BAT_PLANE_INV_DIST_OFFSET: return 0xFFFFFFFFu;
      case BAT_SLICE_LINES_OFFSET: return BAT_SLICE_LINES_LINES_MASK;
      case BAT_SUB_ID_OFFSET: return BAT_SUB_ID_ID_MASK;
      case BAT_SUB_FORMAT_OFFSET: return BAT_SUB_FORMAT_FORMAT_MASK;
      case BAT_SUB_WIDTH_OFFSET: return BAT_SUB_WIDTH_TEXELS_MASK;
      case BAT_SUB_HEIGHT_OFFSET: return BAT_SUB_HEIGHT_TEXELS_MASK;
      case BAT_SUB_PITCH_OFFSET: return BAT_SUB_PITCH_BYTES_MASK;
      case BAT_SUB_BASE0_LO_OFFSET:
      case BAT_SUB_BASE1_LO_OFFSET: return 0xFFFFFFFFu;
      case BAT_SUB_BASE0_HI_OFFSET:
      case BAT_SUB_BASE1_HI_OFFSET: return BAT_SUB_BASE_HI_ADDR_MASK;
      default: break;
    }
    if (addr >= BAT_POSE_QW_OFFSET && addr <= BAT_POSE_TIME_HI_OFFSET) return 0xFFFFFFFFu;
    if (addr >= BAT_SUB_QW_OFFSET && addr <= BAT_SUB_TZ_OFFSET) return 0xFFFFFFFFu;
    return 0;
  }
  if (addr < 0x200) {
    uint32_t offset = addr & 0x7Fu;
    if (offset <= BAT_EYE_KMESH_22_OFFSET) return 0xFFFFFFFFu;
    switch (offset) {
      case BAT_EYE_MESH_BASE_LO_OFFSET: return 0xFFFFFFFFu;
      case BAT_EYE_MESH_BASE_HI_OFFSET: return BAT_MESH_BASE_HI_ADDR_MASK;
      case BAT_EYE_MESH_STRIDE_OFFSET: return BAT_MESH_STRIDE_BYTES_MASK;
      case BAT_EYE_MESH_CELL_OFFSET: return BAT_MESH_CELL_SIZE_MASK;
      case BAT_EYE_BORDER_COLOR_OFFSET:
        return BAT_BORDER_COLOR_RED_MASK | BAT_BORDER_COLOR_GREEN_MASK |
               BAT_BORDER_COLOR_BLUE_MASK;
      case BAT_EYE_FADE_GAIN_OFFSET: return BAT_FADE_GAIN_GAIN_MASK;
      default: return 0;
    }
  }
  return 0;
}

bool is_mapped(uint32_t addr) {
  if (addr & 3u) return false;
  if (rw_mask(addr)) return true;
  switch (addr) {
    case BAT_ID_OFFSET:
    case BAT_STATUS_OFFSET:
    case BAT_IRQ_STATUS_OFFSET:
    case BAT_TIME_LO_OFFSET:
    case BAT_TIME_HI_OFFSET:
    case BAT_COUNTER_CLEAR_OFFSET:
    case BAT_LINE_PERIOD_OFFSET:
    case BAT_POSE_PUSH_OFFSET:
    case BAT_SUB_SUBMIT_OFFSET:
    case BAT_RETIRE_ID_OFFSET:
    case BAT_CURRENT_ID_OFFSET:
    case BAT_EYE0_BASE + BAT_EYE_MESH_SWAP_OFFSET:
    case BAT_EYE1_BASE + BAT_EYE_MESH_SWAP_OFFSET: return true;
    default: break;
  }
  if (addr >= BAT_FRAMES_OFFSET && addr <= BAT_RETIRE_LOST_OFFSET) return true;
  for (uint32_t eye = 0; eye < 2; ++eye) {
    uint32_t base = BAT_EYE_CNT_BASE(eye);
    if (addr >= base && addr <= base + BAT_EYE_LINES_SENT_OFFSET) return true;
  }
  return false;
}

// Every listed address, for sweeps and random traffic
std::vector<uint32_t> mapped_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t addr = 0; addr < 0x400; addr += 4) {
    if (is_mapped(addr)) list.push_back(addr);
  }
  return list;
}

// =============================================================================
// Cycle inputs
// =============================================================================
enum EyeEventBit {
  EV_FILL_ERROR = 0,
  EV_TEXEL_BEAT = 1,
  EV_WALK_IDLE = 2,
  EV_TAG_STALL = 3,
  EV_STEP_STALL = 4,
  EV_LINE_SENT = 5,
  EV_BAND_ABANDONED = 6,
  EV_UNDERFLOW_LINE = 7
};

struct Events {
  bool frame_start = false;
  bool latch = false;
  bool seq_timing_error = false;
  bool frame_restart = false;
  bool latch_cycles_valid = false;
  uint32_t latch_cycles = 0;
  uint8_t eye[2] = {0, 0};
  bool rob_timing_error[2] = {false, false};
  bool mesh_beat = false;
  bool mesh_error = false;
  bool fill_error_valid = false;
  uint64_t fill_error_addr = 0;
};

struct Apb {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct ApbOut {
  bool ready = false;
  uint32_t rdata = 0;
  bool error = false;
};

// =============================================================================
// Reference model
// =============================================================================
struct PoseEntry {
  uint32_t word[7];
  uint64_t timestamp;
};

struct Submission {
  uint32_t id = 0, format = 0, width = 0, height = 0, pitch = 0;
  uint64_t base[2] = {0, 0};
  uint32_t pose[7] = {0, 0, 0, 0, 0, 0, 0};
};

constexpr uint32_t QUAT_ONE = 1u << 30;

struct Model {
  bool ready = false;
  uint32_t rdata = 0;
  bool error = false;
  uint32_t access_addr = 0;

  uint32_t rw[WORDS] = {};
  uint32_t frame_rw[WORDS] = {};
  uint32_t slice_rw[WORDS] = {};
  uint32_t mesh_rw[2][4] = {};
  bool mesh_valid[2] = {false, false};
  bool swap_pending[2] = {false, false};

  std::deque<PoseEntry> poses;
  uint32_t latched[7] = {QUAT_ONE, 0, 0, 0, 0, 0, 0};

  std::deque<Submission> pending;
  Submission current;
  bool current_valid = false;
  bool changed = false;
  std::deque<uint32_t> retired;

  uint32_t irq_status = 0;
  uint64_t time = 0;
  uint32_t time_hi = 0;

  uint32_t global_count[15] = {};
  uint32_t eye_count[2][9] = {};
  uint64_t mesh_run = 0, mesh_frame = 0;
  uint64_t texel_run[2] = {0, 0}, texel_frame[2] = {0, 0};
  bool first_err_valid = false;
  uint64_t first_err_addr = 0;

  uint32_t line_period = 0;

  void reset() { *this = Model(); }

  uint32_t word(uint32_t addr) const { return rw[addr >> 2]; }

  bool sub_aligned() const {
    uint64_t base0 = (uint64_t(word(BAT_SUB_BASE0_HI_OFFSET)) << 32) | word(BAT_SUB_BASE0_LO_OFFSET);
    uint64_t base1 = (uint64_t(word(BAT_SUB_BASE1_HI_OFFSET)) << 32) | word(BAT_SUB_BASE1_LO_OFFSET);
    uint64_t pitch = word(BAT_SUB_PITCH_OFFSET);
    uint64_t align = (word(BAT_SUB_FORMAT_OFFSET) == BAT_SUB_FORMAT_RGBA16F) ? 128 : 64;
    return base0 % align == 0 && base1 % align == 0 && pitch % align == 0;
  }

  uint32_t status() const {
    uint32_t value = 0;
    value |= (frame_rw[BAT_CTRL_OFFSET >> 2] & 1u) << BAT_STATUS_ACTIVE_SHIFT;
    value |= uint32_t(current_valid) << BAT_STATUS_BUFFER_VALID_SHIFT;
    value |= uint32_t(pending.size()) << BAT_STATUS_SUB_PENDING_SHIFT;
    value |= uint32_t(poses.size()) << BAT_STATUS_POSE_ENTRIES_SHIFT;
    value |= uint32_t(retired.size()) << BAT_STATUS_RETIRE_WAITING_SHIFT;
    value |= uint32_t(swap_pending[0]) << BAT_STATUS_MESH_SWAP_PENDING0_SHIFT;
    value |= uint32_t(swap_pending[1]) << BAT_STATUS_MESH_SWAP_PENDING1_SHIFT;
    value |= uint32_t(mesh_valid[0]) << BAT_STATUS_MESH_VALID0_SHIFT;
    value |= uint32_t(mesh_valid[1]) << BAT_STATUS_MESH_VALID1_SHIFT;
    return value;
  }

  uint32_t read(uint32_t addr) const {
    if (!is_mapped(addr)) return 0;
    switch (addr) {
      case BAT_ID_OFFSET: return BAT_ID_VALUE;
      case BAT_STATUS_OFFSET: return status();
      case BAT_IRQ_STATUS_OFFSET: return irq_status;
      case BAT_TIME_LO_OFFSET: return uint32_t(time);
      case BAT_TIME_HI_OFFSET: return time_hi;
      case BAT_LINE_PERIOD_OFFSET: return line_period;
      case BAT_RETIRE_ID_OFFSET:
        return retired.empty() ? 0 : (BAT_RETIRE_ID_VALID_MASK | retired.front());
      case BAT_CURRENT_ID_OFFSET:
        return current_valid ? (BAT_CURRENT_ID_VALID_MASK | current.id) : 0;
      default: break;
    }
    if (addr < 0x200) return rw[addr >> 2];
    if (addr < 0x300) {
      uint32_t index = (addr - BAT_FRAMES_OFFSET) >> 2;
      switch (addr) {
        case BAT_MESH_BYTES_LO_OFFSET: return uint32_t(mesh_frame * 64);
        case BAT_MESH_BYTES_HI_OFFSET: return uint32_t((mesh_frame * 64) >> 32);
        case BAT_FIRST_ERR_ADDR_LO_OFFSET: return uint32_t(first_err_addr);
        case BAT_FIRST_ERR_ADDR_HI_OFFSET:
          return (first_err_valid ? BAT_FIRST_ERR_ADDR_HI_VALID_MASK : 0) |
                 uint32_t(first_err_addr >> 32);
        default: return global_count[index];
      }
    }
    uint32_t eye = (addr >> 6) & 1u;
    uint32_t offset = addr & 0x3Fu;
    if (offset == BAT_EYE_FRAME_BYTES_LO_OFFSET) return uint32_t(texel_frame[eye] * 64);
    if (offset == BAT_EYE_FRAME_BYTES_HI_OFFSET) return uint32_t((texel_frame[eye] * 64) >> 32);
    return eye_count[eye][offset >> 2];
  }

  static uint32_t add_sat(uint32_t value, uint32_t increment) {
    uint64_t sum = uint64_t(value) + increment;
    return sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : uint32_t(sum);
  }

  // One clock: returns the completer outputs of this cycle, then advances
  ApbOut cycle(const Apb& apb, const Events& ev, uint32_t line_period_in) {
    const Model pre = *this;
    line_period = line_period_in;
    ApbOut out;
    bool complete = apb.psel && apb.penable && pre.ready;
    out.ready = complete;
    out.rdata = complete ? pre.rdata : 0;
    out.error = complete && pre.error;

    // Setup-phase capture
    bool capture = apb.psel && !(apb.penable && pre.ready);
    Model& next = *this;
    if (capture) {
      Model view = pre;
      view.line_period = line_period_in;
      next.rdata = apb.pwrite ? 0 : view.read(apb.paddr);
      next.error = !is_mapped(apb.paddr) ||
                   (apb.pwrite && apb.paddr == BAT_SUB_SUBMIT_OFFSET && !pre.sub_aligned());
      next.access_addr = apb.paddr;
      if (!apb.pwrite && apb.paddr == BAT_TIME_LO_OFFSET) next.time_hi = uint32_t(pre.time >> 32);
    }
    next.ready = true;

    bool write_fire = complete && apb.pwrite && is_mapped(pre.access_addr);
    bool read_fire = complete && !apb.pwrite && is_mapped(pre.access_addr);
    uint32_t addr = pre.access_addr;

    next.time = pre.time + 1;
    uint32_t irq_event = 0;
    std::vector<uint32_t> retire_ids;

    // Frame start: shadows, submission selection, mesh swap
    next.changed = false;
    if (ev.frame_start) {
      std::memcpy(next.frame_rw, pre.rw, sizeof pre.rw);
      if (!pre.pending.empty()) {
        for (size_t index = 0; index + 1 < pre.pending.size(); ++index) {
          retire_ids.push_back(pre.pending[index].id);
        }
        if (pre.current_valid) retire_ids.push_back(pre.current.id);
        next.current = pre.pending.back();
        next.current_valid = true;
        next.pending.clear();
        next.changed = true;
      }
      for (int eye = 0; eye < 2; ++eye) {
        if (pre.swap_pending[eye]) {
          uint32_t base = BAT_EYE_BASE(eye);
          next.mesh_rw[eye][0] = pre.rw[(base + BAT_EYE_MESH_BASE_LO_OFFSET) >> 2];
          next.mesh_rw[eye][1] = pre.rw[(base + BAT_EYE_MESH_BASE_HI_OFFSET) >> 2];
          next.mesh_rw[eye][2] = pre.rw[(base + BAT_EYE_MESH_STRIDE_OFFSET) >> 2];
          next.mesh_rw[eye][3] = pre.rw[(base + BAT_EYE_MESH_CELL_OFFSET) >> 2];
          next.mesh_valid[eye] = true;
          next.swap_pending[eye] = false;
        }
      }
      irq_event |= BAT_IRQ_FRAME_START;
    }

    // Latch: newest due entry and everything older leave the queue
    bool stale = false;
    if (ev.latch) {
      std::memcpy(next.slice_rw, pre.rw, sizeof pre.rw);
      int selected = -1;
      for (size_t index = 0; index < pre.poses.size(); ++index) {
        if (pre.poses[index].timestamp <= pre.time) selected = int(index);
      }
      if (selected < 0) {
        stale = true;
        irq_event |= BAT_IRQ_STALE_LATCH;
      } else {
        std::memcpy(next.latched, pre.poses[selected].word, sizeof next.latched);
        next.poses.erase(next.poses.begin(), next.poses.begin() + selected + 1);
      }
    }

    // Register writes and commands
    bool pose_drop = false, sub_drop = false, clear = false;
    if (write_fire) {
      uint32_t mask = rw_mask(addr);
      if (mask) {
        uint32_t byte_mask = 0;
        for (int lane = 0; lane < 4; ++lane) {
          if (apb.pstrb & (1u << lane)) byte_mask |= 0xFFu << (8 * lane);
        }
        uint32_t write_mask = mask & byte_mask;
        next.rw[addr >> 2] = (pre.rw[addr >> 2] & ~write_mask) | (apb.pwdata & write_mask);
      }
      if (addr == BAT_POSE_PUSH_OFFSET) {
        PoseEntry entry;
        for (int field = 0; field < 7; ++field) {
          entry.word[field] = pre.rw[(BAT_POSE_QW_OFFSET >> 2) + field];
        }
        entry.timestamp = (uint64_t(pre.word(BAT_POSE_TIME_HI_OFFSET)) << 32) |
                          pre.word(BAT_POSE_TIME_LO_OFFSET);
        if (next.poses.size() == BAT_POSE_QUEUE_DEPTH) {
          next.poses.pop_front();
          pose_drop = true;
          irq_event |= BAT_IRQ_POSE_DROP;
        }
        next.poses.push_back(entry);
      }
      if (addr == BAT_SUB_SUBMIT_OFFSET && !pre.error) {
        Submission sub;
        sub.id = pre.word(BAT_SUB_ID_OFFSET);
        sub.format = pre.word(BAT_SUB_FORMAT_OFFSET);
        sub.width = pre.word(BAT_SUB_WIDTH_OFFSET);
        sub.height = pre.word(BAT_SUB_HEIGHT_OFFSET);
        sub.pitch = pre.word(BAT_SUB_PITCH_OFFSET);
        sub.base[0] = (uint64_t(pre.word(BAT_SUB_BASE0_HI_OFFSET)) << 32) |
                      pre.word(BAT_SUB_BASE0_LO_OFFSET);
        sub.base[1] = (uint64_t(pre.word(BAT_SUB_BASE1_HI_OFFSET)) << 32) |
                      pre.word(BAT_SUB_BASE1_LO_OFFSET);
        for (int field = 0; field < 7; ++field) {
          sub.pose[field] = pre.rw[(BAT_SUB_QW_OFFSET >> 2) + field];
        }
        if (next.pending.size() == BAT_SUB_QUEUE_DEPTH) {
          retire_ids.push_back(next.pending.front().id);
          next.pending.pop_front();
          sub_drop = true;
          irq_event |= BAT_IRQ_SUB_DROP;
        }
        next.pending.push_back(sub);
      }
      for (int eye = 0; eye < 2; ++eye) {
        if (addr == BAT_EYE_BASE(eye) + BAT_EYE_MESH_SWAP_OFFSET && (apb.pwdata & 1u)) {
          next.swap_pending[eye] = true;
        }
      }
      if (addr == BAT_COUNTER_CLEAR_OFFSET && (apb.pwdata & 1u)) clear = true;
    }

    // Retire FIFO: a read pop frees its slot first
    if (read_fire && addr == BAT_RETIRE_ID_OFFSET && (pre.rdata & BAT_RETIRE_ID_VALID_MASK)) {
      next.retired.pop_front();
    }
    uint32_t lost = 0;
    for (uint32_t id : retire_ids) {
      if (next.retired.size() < BAT_RETIRE_FIFO_DEPTH) {
        next.retired.push_back(id);
      } else {
        ++lost;
      }
    }
    if (!retire_ids.empty()) irq_event |= BAT_IRQ_SUB_RETIRE;

    // Interrupt status
    bool timing_any = ev.seq_timing_error || ev.rob_timing_error[0] || ev.rob_timing_error[1];
    if (ev.eye[0] & (1u << EV_UNDERFLOW_LINE)) irq_event |= BAT_IRQ_UNDERFLOW0;
    if (ev.eye[1] & (1u << EV_UNDERFLOW_LINE)) irq_event |= BAT_IRQ_UNDERFLOW1;
    if ((ev.eye[0] | ev.eye[1]) & (1u << EV_FILL_ERROR) || ev.fill_error_valid) {
      irq_event |= BAT_IRQ_FILL_ERROR;
    }
    if (ev.mesh_error) irq_event |= BAT_IRQ_MESH_ERROR;
    if (timing_any) irq_event |= BAT_IRQ_TIMING_ERROR;
    if ((ev.eye[0] | ev.eye[1]) & (1u << EV_BAND_ABANDONED)) irq_event |= BAT_IRQ_BAND_ABANDON;
    uint32_t w1c = (write_fire && addr == BAT_IRQ_STATUS_OFFSET) ? (apb.pwdata & BAT_IRQ_ALL) : 0;
    next.irq_status = (pre.irq_status & ~w1c) | irq_event;

    // Counters; a clear wins over the events of its cycle
    if (clear) {
      std::memset(next.global_count, 0, sizeof next.global_count);
      std::memset(next.eye_count, 0, sizeof next.eye_count);
      next.mesh_run = next.mesh_frame = 0;
      next.texel_run[0] = next.texel_run[1] = next.texel_frame[0] = next.texel_frame[1] = 0;
      next.first_err_valid = false;
      next.first_err_addr = 0;
    } else {
      uint32_t* count = next.global_count;
      count[0] = add_sat(count[0], ev.frame_start);
      count[1] = add_sat(count[1], pose_drop);
      count[2] = add_sat(count[2], sub_drop);
      count[3] = add_sat(count[3], stale);
      count[4] = add_sat(count[4], uint32_t(ev.seq_timing_error) +
                                       uint32_t(ev.rob_timing_error[0] || ev.rob_timing_error[1]));
      count[5] = add_sat(count[5], ev.frame_restart);
      if (ev.latch_cycles_valid) {
        count[6] = ev.latch_cycles;
        if (ev.latch_cycles > count[7]) count[7] = ev.latch_cycles;
      }
      count[12] = add_sat(count[12], ev.mesh_error);
      count[13] = add_sat(count[13], ev.latch);
      count[14] = add_sat(count[14], lost);
      if (ev.fill_error_valid && !pre.first_err_valid) {
        next.first_err_valid = true;
        next.first_err_addr = ev.fill_error_addr;
      }
      if (ev.frame_start) {
        next.mesh_frame = pre.mesh_run;
        next.mesh_run = ev.mesh_beat;
      } else {
        next.mesh_run = pre.mesh_run + ev.mesh_beat;
      }
      for (int eye = 0; eye < 2; ++eye) {
        uint32_t* eye_count_row = next.eye_count[eye];
        uint8_t bits = ev.eye[eye];
        auto bit = [bits](int position) { return uint32_t((bits >> position) & 1u); };
        eye_count_row[0] = add_sat(eye_count_row[0], bit(EV_UNDERFLOW_LINE));
        eye_count_row[1] = add_sat(eye_count_row[1], bit(EV_BAND_ABANDONED));
        eye_count_row[2] = add_sat(eye_count_row[2], bit(EV_STEP_STALL));
        eye_count_row[3] = add_sat(eye_count_row[3], bit(EV_TAG_STALL));
        eye_count_row[4] = add_sat(eye_count_row[4], bit(EV_WALK_IDLE));
        eye_count_row[7] = add_sat(eye_count_row[7], bit(EV_FILL_ERROR));
        eye_count_row[8] = add_sat(eye_count_row[8], bit(EV_LINE_SENT));
        if (ev.frame_start) {
          next.texel_frame[eye] = pre.texel_run[eye];
          next.texel_run[eye] = bit(EV_TEXEL_BEAT);
        } else {
          next.texel_run[eye] = pre.texel_run[eye] + bit(EV_TEXEL_BEAT);
        }
      }
    }
    return out;
  }

  // Expected value of a probe, after the clock edge
  uint32_t probe(int select) const {
    auto frame = [this](uint32_t addr) { return frame_rw[addr >> 2]; };
    auto slice = [this](uint32_t addr) { return slice_rw[addr >> 2]; };
    switch (select) {
      case 0: return frame(BAT_CTRL_OFFSET) & 1u;
      case 1: return frame(BAT_ACTIVE_WIDTH_OFFSET);
      case 2: return frame(BAT_ACTIVE_HEIGHT_OFFSET);
      case 3: return frame(BAT_FIRST_ACTIVE_OFFSET);
      case 4: return frame(BAT_FRAME_LEAD_OFFSET);
      case 5: return frame(BAT_SLICE_LINES_OFFSET);
      case 6: return frame(BAT_LATCH_LEAD_OFFSET);
      case 7: return frame(BAT_LATCH_LEAD0_OFFSET);
      case 8: return frame(BAT_EYE_REG(0, BAT_EYE_BORDER_COLOR_OFFSET));
      case 9: return frame(BAT_EYE_REG(1, BAT_EYE_BORDER_COLOR_OFFSET));
      case 10: return frame(BAT_EYE_REG(0, BAT_EYE_FADE_GAIN_OFFSET));
      case 11: return frame(BAT_EYE_REG(1, BAT_EYE_FADE_GAIN_OFFSET));
      case 16: return slice(BAT_PLANE_NX_OFFSET);
      case 17: return slice(BAT_PLANE_NY_OFFSET);
      case 18: return slice(BAT_PLANE_NZ_OFFSET);
      case 19: return slice(BAT_PLANE_INV_DIST_OFFSET);
      default: break;
    }
    if (select >= 32 && select < 64) {
      int eye = (select >> 4) & 1;
      int field = select & 15;
      return slice(BAT_EYE_REG(eye, 4u * field));
    }
    if (select >= 64 && select < 72) {
      int eye = (select >> 2) & 1;
      int field = select & 3;
      uint32_t value = mesh_rw[eye][field];
      if (field == 3 && value == 3) value = 2;
      return value;
    }
    if (select == 72) return uint32_t(mesh_valid[0]) | uint32_t(mesh_valid[1]) << 1;
    if (select >= 80 && select < 96) {
      int eye = (select >> 3) & 1;
      switch (select & 7) {
        case 0: return current_valid;
        case 1: return uint32_t(current.base[eye]);
        case 2: return uint32_t(current.base[eye] >> 32);
        case 3: return current.pitch;
        case 4: return current.width;
        case 5: return current.height;
        case 6: return current.format;
        default: return 0;
      }
    }
    if (select >= 96 && select < 103) return latched[select - 96];
    if (select >= 104 && select < 111) return current.pose[select - 104];
    if (select == 112) return uint32_t(time);
    if (select == 113) return uint32_t(time >> 32);
    if (select == 114) return changed;
    return 0;
  }

  bool irq() const { return (irq_status & rw[BAT_IRQ_ENABLE_OFFSET >> 2]) != 0; }
};

const int PROBES[] = {0,  1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 16, 17, 18, 19, 32, 33,
                      34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51,
                      52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63, 64, 65, 66, 67, 68, 69,
                      70, 71, 72, 80, 81, 82, 83, 84, 85, 86, 88, 89, 90, 91, 92, 93, 94, 96,
                      97, 98, 99, 100, 101, 102, 104, 105, 106, 107, 108, 109, 110, 112, 113, 114};

// =============================================================================
// Bench
// =============================================================================
class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb(context)) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Events next_events;
  Apb apb;
  uint32_t line_period = 1700;
  bool in_reset = true;
  bool compare_probes = true;
  ApbOut last;

  // Asynchronous reset: the model restarts at once
  void set_reset(bool asserted) {
    in_reset = asserted;
    top_->rst_n = asserted ? 0 : 1;
    top_->eval();
    if (asserted) model_.reset();
  }

  void step() {
    drive();
    top_->clk = 0;
    top_->eval();
    ApbOut seen;
    seen.ready = top_->apb_pready;
    seen.rdata = top_->apb_prdata;
    seen.error = top_->apb_pslverr;
    ApbOut expected;
    if (!in_reset) {
      expected = model_.cycle(apb, next_events, line_period);
    }
    expect_eq("pready", seen.ready, expected.ready);
    if (expected.ready) {
      char what[64];
      std::snprintf(what, sizeof what, "prdata at 0x%03x", model_access_);
      expect_eq(what, seen.rdata, expected.rdata);
      std::snprintf(what, sizeof what, "pslverr at 0x%03x", model_access_);
      expect_eq(what, seen.error, expected.error);
    }
    last = seen;
    if (apb.psel && !apb.penable) model_access_ = apb.paddr;
    top_->clk = 1;
    top_->eval();
    ++cycle_count;
    if (Verilated::gotError()) fail("assertion or simulation error");
    if (!in_reset) check_outputs();
    next_events = Events();
  }

  void check_outputs() {
    expect_eq("irq", top_->irq, model_.irq());
    if (!compare_probes) return;
    for (int select : PROBES) {
      top_->probe_select = select;
      top_->eval();
      char what[32];
      std::snprintf(what, sizeof what, "probe %d", select);
      expect_eq(what, top_->probe_data, model_.probe(select));
    }
  }

  // Blocking transfer; events in *at_end are driven in the completing cycle
  ApbOut transfer(bool write, uint32_t addr, uint32_t data, uint32_t strobe,
                  const Events* at_end = nullptr) {
    apb.psel = true;
    apb.penable = false;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = write ? data : 0;
    apb.pstrb = write ? strobe : 0;
    step();
    apb.penable = true;
    for (int wait = 0; wait < 64; ++wait) {
      if (at_end && model_.ready && !in_reset) next_events = *at_end;
      step();
      if (last.ready) break;
    }
    if (!last.ready) fail("APB transfer did not complete");
    apb = Apb();
    return last;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF, const Events* at_end = nullptr) {
    transfer(true, addr, data, strobe, at_end);
  }
  uint32_t read(uint32_t addr) { return transfer(false, addr, 0, 0).rdata; }

  void idle(int cycles) {
    for (int index = 0; index < cycles; ++index) step();
  }

  void pulse(const Events& events) {
    next_events = events;
    step();
  }

  const Model& model() const { return model_; }

 private:
  void drive() {
    top_->apb_psel = apb.psel;
    top_->apb_penable = apb.penable;
    top_->apb_pwrite = apb.pwrite;
    top_->apb_paddr = apb.paddr;
    top_->apb_pwdata = apb.pwdata;
    top_->apb_pstrb = apb.pstrb;
    top_->apb_pprot = 0;
    const Events& ev = next_events;
    top_->seq_regs_frame_start = ev.frame_start;
    top_->seq_regs_latch = ev.latch;
    top_->seq_regs_timing_error = ev.seq_timing_error;
    top_->seq_regs_frame_restart = ev.frame_restart;
    top_->seq_regs_latch_cycles_valid = ev.latch_cycles_valid;
    top_->seq_regs_latch_cycles = ev.latch_cycles;
    top_->seq_regs_line_period = line_period;
    top_->eye_events = uint16_t(ev.eye[0]) | uint16_t(ev.eye[1]) << 8;
    top_->rob_regs_timing_error = uint8_t(ev.rob_timing_error[0]) |
                                  uint8_t(ev.rob_timing_error[1]) << 1;
    top_->axi_regs_mesh_beat = ev.mesh_beat;
    top_->axi_regs_mesh_error = ev.mesh_error;
    top_->axi_regs_fill_error_valid = ev.fill_error_valid;
    top_->axi_regs_fill_error_addr = ev.fill_error_addr;
  }

  std::unique_ptr<Vtb> top_;
  Model model_;
  uint32_t model_access_ = 0;
};

Events frame_start_event() {
  Events events;
  events.frame_start = true;
  return events;
}

Events latch_event() {
  Events events;
  events.latch = true;
  return events;
}

void stage_pose(Bench& bench, uint32_t seed, uint64_t timestamp) {
  for (int field = 0; field < 7; ++field) {
    bench.write(BAT_POSE_QW_OFFSET + 4u * field, seed * 16u + field);
  }
  bench.write(BAT_POSE_TIME_LO_OFFSET, uint32_t(timestamp));
  bench.write(BAT_POSE_TIME_HI_OFFSET, uint32_t(timestamp >> 32));
}

void stage_submission(Bench& bench, uint32_t id, uint32_t format, uint64_t base0, uint64_t base1,
                      uint32_t pitch) {
  bench.write(BAT_SUB_ID_OFFSET, id);
  bench.write(BAT_SUB_FORMAT_OFFSET, format);
  bench.write(BAT_SUB_WIDTH_OFFSET, 100 + id);
  bench.write(BAT_SUB_HEIGHT_OFFSET, 200 + id);
  bench.write(BAT_SUB_PITCH_OFFSET, pitch);
  bench.write(BAT_SUB_BASE0_LO_OFFSET, uint32_t(base0));
  bench.write(BAT_SUB_BASE0_HI_OFFSET, uint32_t(base0 >> 32));
  bench.write(BAT_SUB_BASE1_LO_OFFSET, uint32_t(base1));
  bench.write(BAT_SUB_BASE1_HI_OFFSET, uint32_t(base1 >> 32));
  for (int field = 0; field < 7; ++field) bench.write(BAT_SUB_QW_OFFSET + 4u * field, id + field);
}

void submit(Bench& bench, uint32_t id) {
  stage_submission(bench, id, BAT_SUB_FORMAT_RGBA8_UNORM, 0x1000ull * id, 0x2000ull * id + 0x40,
                   0x400);
  ApbOut result = bench.transfer(true, BAT_SUB_SUBMIT_OFFSET, 0, 0xF);
  expect_eq("aligned submit pslverr", result.error, 0);
}

void start_bench(Bench& bench) {
  bench.set_reset(true);
  bench.idle(3);
  bench.set_reset(false);
  bench.idle(2);
}

// =============================================================================
// Directed cases
// =============================================================================
void test_reset_values(Bench& bench) {
  bench.line_period = 0;
  start_bench(bench);
  for (uint32_t addr : mapped_addresses()) {
    uint32_t value = bench.read(addr);
    if (addr == BAT_TIME_LO_OFFSET) continue;
    char what[48];
    std::snprintf(what, sizeof what, "reset value 0x%03x", addr);
    expect_eq(what, value, addr == BAT_ID_OFFSET ? BAT_ID_VALUE : 0);
  }
  expect_eq("unmapped read error", bench.transfer(false, 0x050, 0, 0).error, 1);
  expect_eq("unmapped read data", bench.transfer(false, 0x3F0, 0, 0).rdata, 0);
  expect_eq("misaligned address error", bench.transfer(false, 0x006, 0, 0).error, 1);
  expect_eq("unmapped write error", bench.transfer(true, 0x16C, 1, 0xF).error, 1);
  bench.line_period = 1700;
}

void test_access_types(Bench& bench) {
  start_bench(bench);
  for (uint32_t addr : mapped_addresses()) {
    if (addr == BAT_POSE_PUSH_OFFSET || addr == BAT_SUB_SUBMIT_OFFSET ||
        addr == BAT_COUNTER_CLEAR_OFFSET || addr == BAT_IRQ_STATUS_OFFSET) {
      continue;
    }
    uint32_t mask = rw_mask(addr);
    ApbOut result = bench.transfer(true, addr, 0xFFFFFFFFu, 0xF);
    expect_eq("write error", result.error, 0);
    uint32_t value = bench.read(addr);
    if (mask) {
      char what[48];
      std::snprintf(what, sizeof what, "read back 0x%03x", addr);
      expect_eq(what, value, mask);
      // Byte strobes: clear byte 1 only
      bench.write(addr, 0, 0x2);
      std::snprintf(what, sizeof what, "strobe 0x%03x", addr);
      expect_eq(what, bench.read(addr), mask & 0xFFFF00FFu);
    } else if (addr == BAT_ID_OFFSET) {
      expect_eq("ID read only", value, BAT_ID_VALUE);
    }
  }
  // Write-only registers read as zero
  expect_eq("MESH_SWAP reads zero", bench.read(BAT_EYE_REG(1, BAT_EYE_MESH_SWAP_OFFSET)), 0);
  expect_eq("POSE_PUSH reads zero", bench.read(BAT_POSE_PUSH_OFFSET), 0);
}

void test_shadows(Bench& bench) {
  start_bench(bench);
  bench.write(BAT_CTRL_OFFSET, 1);
  bench.write(BAT_ACTIVE_WIDTH_OFFSET, 2880);
  bench.write(BAT_SLICE_LINES_OFFSET, 32);
  bench.write(BAT_PLANE_NX_OFFSET, 0x12345678);
  bench.write(BAT_EYE_REG(1, BAT_EYE_KMESH_22_OFFSET), 0xCAFE);
  bench.write(BAT_EYE_REG(0, BAT_EYE_MESH_STRIDE_OFFSET), 0x1C0);
  bench.write(BAT_EYE_REG(0, BAT_EYE_MESH_CELL_OFFSET), 3);
  bench.idle(5);
  expect_eq("STATUS before frame", bench.read(BAT_STATUS_OFFSET), 0);

  // A swap requested in the frame-start cycle waits for the next one
  Events start = frame_start_event();
  bench.write(BAT_EYE_REG(0, BAT_EYE_MESH_SWAP_OFFSET), 1, 0xF, &start);
  expect_eq("swap pending after frame start",
            bench.read(BAT_STATUS_OFFSET) & BAT_STATUS_MESH_SWAP_PENDING0_MASK,
            BAT_STATUS_MESH_SWAP_PENDING0_MASK);
  bench.pulse(frame_start_event());
  bench.idle(2);
  uint32_t status = bench.read(BAT_STATUS_OFFSET);
  expect_eq("mesh valid 0", status & BAT_STATUS_MESH_VALID0_MASK, BAT_STATUS_MESH_VALID0_MASK);
  expect_eq("active", status & BAT_STATUS_ACTIVE_MASK, 1);
  bench.pulse(latch_event());
  bench.write(BAT_PLANE_NX_OFFSET, 0x0BADF00D);
  bench.idle(3);
  bench.pulse(latch_event());
  bench.idle(2);
}

void test_pose_queue(Bench& bench) {
  start_bench(bench);
  bench.idle(20);
  uint64_t now = bench.model().time;
  // Nine pushes: the first one is dropped
  for (uint32_t index = 0; index < 9; ++index) {
    stage_pose(bench, index + 1, now + index);
    bench.write(BAT_POSE_PUSH_OFFSET, 0);
  }
  expect_eq("pose drop counted", bench.read(BAT_POSE_DROPS_OFFSET), 1);
  expect_eq("pose queue full", (bench.read(BAT_STATUS_OFFSET) >> BAT_STATUS_POSE_ENTRIES_SHIFT) & 15,
            8);
  expect_eq("POSE_DROP set", bench.read(BAT_IRQ_STATUS_OFFSET) & BAT_IRQ_POSE_DROP,
            BAT_IRQ_POSE_DROP);

  // Push in the latch cycle with a full queue of future poses: still full,
  // the latch is stale and the push drops one entry
  bench.pulse(latch_event());
  expect_eq("latch empties the due queue",
            (bench.read(BAT_STATUS_OFFSET) >> BAT_STATUS_POSE_ENTRIES_SHIFT) & 15, 0);
  uint64_t far = bench.model().time + 1000000;
  for (uint32_t index = 0; index < 8; ++index) {
    stage_pose(bench, 40 + index, far);
    bench.write(BAT_POSE_PUSH_OFFSET, 0);
  }
  Events latch = latch_event();
  stage_pose(bench, 50, far);
  bench.write(BAT_POSE_PUSH_OFFSET, 0, 0xF, &latch);
  expect_eq("drop when the latch frees nothing", bench.read(BAT_POSE_DROPS_OFFSET), 2);
  expect_eq("stale latch counted", bench.read(BAT_STALE_LATCHES_OFFSET), 1);

  // Fill with due poses, then push in the latch cycle: the latch frees every
  // entry and the push lands in an empty queue without a drop
  for (uint32_t index = 0; index < 8; ++index) {
    stage_pose(bench, 60 + index, index);
    bench.write(BAT_POSE_PUSH_OFFSET, 0);
  }
  uint32_t drops_before = bench.read(BAT_POSE_DROPS_OFFSET);
  stage_pose(bench, 70, 0);
  bench.write(BAT_POSE_PUSH_OFFSET, 0, 0xF, &latch);
  expect_eq("no drop when the latch frees space", bench.read(BAT_POSE_DROPS_OFFSET), drops_before);
  expect_eq("one entry after latch and push",
            (bench.read(BAT_STATUS_OFFSET) >> BAT_STATUS_POSE_ENTRIES_SHIFT) & 15, 1);
  bench.pulse(latch_event());
  bench.idle(2);
  expect_eq("latched pose of the pushed entry", bench.model().latched[0], 70u * 16u);
}

void test_w1c(Bench& bench) {
  start_bench(bench);
  bench.write(BAT_IRQ_ENABLE_OFFSET, BAT_IRQ_ALL);
  bench.pulse(frame_start_event());
  bench.idle(2);
  expect_eq("irq high", bench.model().irq(), 1);
  // Clear FRAME_START while a new frame start arrives: the bit stays set
  Events start = frame_start_event();
  bench.write(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_FRAME_START, 0xF, &start);
  expect_eq("bit stays set", bench.read(BAT_IRQ_STATUS_OFFSET) & BAT_IRQ_FRAME_START,
            BAT_IRQ_FRAME_START);
  bench.write(BAT_IRQ_STATUS_OFFSET, BAT_IRQ_FRAME_START, 0x0);
  expect_eq("bit cleared", bench.read(BAT_IRQ_STATUS_OFFSET) & BAT_IRQ_FRAME_START, 0);
  // Counter clear against an event of the same cycle
  Events timing;
  timing.seq_timing_error = true;
  timing.rob_timing_error[1] = true;
  bench.pulse(timing);
  expect_eq("two timing errors", bench.read(BAT_TIMING_ERRORS_OFFSET), 2);
  bench.write(BAT_COUNTER_CLEAR_OFFSET, 1, 0xF, &timing);
  expect_eq("clear wins", bench.read(BAT_TIMING_ERRORS_OFFSET), 0);
}

void test_reset_access(Bench& bench) {
  // Access started in the first cycle after rst_n rises, then held
  bench.set_reset(true);
  bench.idle(3);
  bench.set_reset(false);
  ApbOut result = bench.transfer(false, BAT_ID_OFFSET, 0, 0);
  expect_eq("ID after reset", result.rdata, BAT_ID_VALUE);
  // Access started while reset is asserted
  bench.set_reset(true);
  bench.apb.psel = true;
  bench.apb.paddr = BAT_ID_OFFSET;
  bench.step();
  bench.apb.penable = true;
  bench.step();
  expect_eq("held in reset", bench.last.ready, 0);
  bench.set_reset(false);
  int waits = 0;
  while (!bench.last.ready && waits < 16) {
    bench.step();
    ++waits;
  }
  expect_eq("completed after reset", bench.last.ready, 1);
  expect_eq("data after reset", bench.last.rdata, BAT_ID_VALUE);
  bench.apb = Apb();
  bench.idle(2);
}

void test_misaligned(Bench& bench) {
  start_bench(bench);
  stage_submission(bench, 5, BAT_SUB_FORMAT_RGBA8_UNORM, 0x1020, 0x2000, 0x400);
  expect_eq("base not 64-aligned", bench.transfer(true, BAT_SUB_SUBMIT_OFFSET, 0, 0xF).error, 1);
  stage_submission(bench, 6, BAT_SUB_FORMAT_RGBA16F, 0x1040, 0x2000, 0x400);
  expect_eq("RGBA16F base not 128-aligned", bench.transfer(true, BAT_SUB_SUBMIT_OFFSET, 0, 0xF).error,
            1);
  stage_submission(bench, 7, BAT_SUB_FORMAT_RGBA16F, 0x1080, 0x2000, 0x440);
  expect_eq("RGBA16F pitch not 128", bench.transfer(true, BAT_SUB_SUBMIT_OFFSET, 0, 0xF).error, 1);
  expect_eq("queue unchanged", (bench.read(BAT_STATUS_OFFSET) & BAT_STATUS_SUB_PENDING_MASK), 0);
  stage_submission(bench, 8, BAT_SUB_FORMAT_RGBA16F, 0x1080, 0x2000, 0x480);
  expect_eq("RGBA16F aligned", bench.transfer(true, BAT_SUB_SUBMIT_OFFSET, 0, 0xF).error, 0);
  expect_eq("one pending", (bench.read(BAT_STATUS_OFFSET) & BAT_STATUS_SUB_PENDING_MASK) >>
                               BAT_STATUS_SUB_PENDING_SHIFT,
            1);
}

void test_submissions(Bench& bench) {
  start_bench(bench);
  submit(bench, 0x10);
  bench.pulse(frame_start_event());
  bench.idle(2);
  expect_eq("current 0x10", bench.read(BAT_CURRENT_ID_OFFSET), BAT_CURRENT_ID_VALID_MASK | 0x10);
  // A then B within a frame: B is taken, A and the previous buffer retire
  submit(bench, 0xA);
  submit(bench, 0xB);
  bench.pulse(frame_start_event());
  bench.idle(2);
  expect_eq("current B", bench.read(BAT_CURRENT_ID_OFFSET), BAT_CURRENT_ID_VALID_MASK | 0xB);
  expect_eq("retire A first", bench.read(BAT_RETIRE_ID_OFFSET), BAT_RETIRE_ID_VALID_MASK | 0xA);
  expect_eq("retire previous next", bench.read(BAT_RETIRE_ID_OFFSET),
            BAT_RETIRE_ID_VALID_MASK | 0x10);
  expect_eq("retire empty", bench.read(BAT_RETIRE_ID_OFFSET), 0);
  bench.pulse(frame_start_event());
  bench.idle(2);
  expect_eq("next frame keeps B", bench.read(BAT_CURRENT_ID_OFFSET),
            BAT_CURRENT_ID_VALID_MASK | 0xB);

  // Full queue: the fifth submit drops the oldest pending entry
  for (uint32_t id = 0x20; id < 0x25; ++id) submit(bench, id);
  expect_eq("sub drop", bench.read(BAT_SUB_DROPS_OFFSET), 1);
  expect_eq("dropped ID retired", bench.read(BAT_RETIRE_ID_OFFSET),
            BAT_RETIRE_ID_VALID_MASK | 0x20);
  // Submission in the frame-start cycle stays pending
  Events start = frame_start_event();
  stage_submission(bench, 0x30, 0, 0x3000, 0x4000, 0x400);
  bench.write(BAT_SUB_SUBMIT_OFFSET, 0, 0xF, &start);
  expect_eq("current 0x24", bench.read(BAT_CURRENT_ID_OFFSET) & 0xFFFF, 0x24);
  expect_eq("0x30 pending", (bench.read(BAT_STATUS_OFFSET) & BAT_STATUS_SUB_PENDING_MASK) >>
                                BAT_STATUS_SUB_PENDING_SHIFT,
            1);
  // Retire FIFO overflow: IDs are lost and counted
  for (int round = 0; round < 4; ++round) {
    for (uint32_t id = 0x40; id < 0x44; ++id) submit(bench, id + 8 * round);
    bench.pulse(frame_start_event());
  }
  bench.idle(2);
  expect_eq("retire FIFO full", (bench.read(BAT_STATUS_OFFSET) >> BAT_STATUS_RETIRE_WAITING_SHIFT) & 15,
            8);
  if (bench.read(BAT_RETIRE_LOST_OFFSET) == 0) fail("no retired ID lost");
}

// =============================================================================
// Random traffic
// =============================================================================
void test_random(Bench& bench, int cycles) {
  start_bench(bench);
  std::vector<uint32_t> addresses = mapped_addresses();
  bench.write(BAT_IRQ_ENABLE_OFFSET, uint32_t(rng()) & BAT_IRQ_ALL);
  uint64_t end = cycle_count + cycles;
  while (cycle_count < end) {
    Events events;
    if (chance(0.01)) events.frame_start = true;
    if (chance(0.02)) events.latch = true;
    if (chance(0.01)) events.seq_timing_error = true;
    if (chance(0.005)) events.frame_restart = true;
    if (chance(0.02)) {
      events.latch_cycles_valid = true;
      events.latch_cycles = uint32_t(below(20000));
    }
    for (int eye = 0; eye < 2; ++eye) {
      events.eye[eye] = uint8_t(rng() & rng() & rng());
      events.rob_timing_error[eye] = chance(0.005);
    }
    events.mesh_beat = chance(0.2);
    events.mesh_error = chance(0.01);
    if (chance(0.01)) {
      events.fill_error_valid = true;
      events.fill_error_addr = rng() & 0xFFFFFFFFC0ull;
    }
    if (chance(0.001)) bench.line_period = uint32_t(below(5000));

    if (chance(0.0003)) {
      // Reset in mid-traffic
      bench.set_reset(true);
      bench.idle(1 + int(below(3)));
      bench.set_reset(false);
      bench.write(BAT_IRQ_ENABLE_OFFSET, uint32_t(rng()) & BAT_IRQ_ALL);
      continue;
    }

    if (chance(0.3)) {
      bench.next_events = events;
      bench.step();
      continue;
    }

    // One APB transfer with the events in its completing cycle
    uint32_t pick = uint32_t(below(100));
    if (pick < 10) {
      stage_pose(bench, uint32_t(rng()), bench.model().time + below(200) - 50);
      bench.write(BAT_POSE_PUSH_OFFSET, 0, 0xF, &events);
    } else if (pick < 16) {
      uint64_t base = (rng() & 0xFFFFFFFFFFull) & ~(chance(0.8) ? 0x7Full : 0x3Full);
      stage_submission(bench, uint32_t(below(0x10000)), uint32_t(below(4)), base, base + 0x80000,
                       uint32_t(below(0x10000)) & ~(chance(0.8) ? 0x7Fu : 0x3Fu));
      bench.write(BAT_SUB_SUBMIT_OFFSET, 0, 0xF, &events);
    } else if (pick < 24) {
      bench.transfer(false, BAT_RETIRE_ID_OFFSET, 0, 0, &events);
    } else if (pick < 27) {
      bench.write(BAT_IRQ_STATUS_OFFSET, uint32_t(rng()), uint32_t(below(16)), &events);
    } else if (pick < 28) {
      if (chance(0.1)) bench.write(BAT_COUNTER_CLEAR_OFFSET, uint32_t(rng()), 0xF, &events);
    } else if (pick < 31) {
      bench.write(BAT_EYE_REG(below(2), BAT_EYE_MESH_SWAP_OFFSET), 1, 0xF, &events);
    } else if (pick < 34) {
      bench.transfer(false, uint32_t(below(0x1000)) & ~(chance(0.5) ? 3u : 0u), 0, 0, &events);
    } else if (pick < 60) {
      uint32_t addr = addresses[below(addresses.size())];
      if (addr == BAT_COUNTER_CLEAR_OFFSET || addr == BAT_POSE_PUSH_OFFSET ||
          addr == BAT_SUB_SUBMIT_OFFSET) {
        continue;
      }
      bench.write(addr, uint32_t(rng()), uint32_t(below(16)), &events);
    } else {
      bench.transfer(false, addresses[below(addresses.size())], 0, 0, &events);
    }
    if (chance(0.3)) bench.idle(int(below(4)));
  }
  const Model& model = bench.model();
  std::printf("random: frames %u pose drops %u sub drops %u stale %u retire lost %u pending %zu "
              "poses %zu retired %zu\n",
              model.global_count[0], model.global_count[1], model.global_count[2],
              model.global_count[3], model.global_count[14], model.pending.size(),
              model.poses.size(), model.retired.size());
}

}  // namespace

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = 1;
  std::string test = "all";
  int cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(std::strchr(arg, '=') + 1, nullptr, 0);
  }
  if (const char* arg = context->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::strchr(arg, '=') + 1;
  }
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (*arg) cycles = std::atoi(std::strchr(arg, '=') + 1);
  }
  rng.seed(seed);

  Bench bench(context.get());
  struct Case {
    const char* name;
    void (*run)(Bench&);
  };
  const Case cases[] = {{"reset_values", test_reset_values}, {"access_types", test_access_types},
                        {"shadows", test_shadows},           {"pose_queue", test_pose_queue},
                        {"w1c", test_w1c},                   {"reset_access", test_reset_access},
                        {"misaligned", test_misaligned},     {"submissions", test_submissions}};
  int ran = 0;
  for (const Case& entry : cases) {
    if (test == "all" || test == "directed" || test == entry.name) {
      entry.run(bench);
      ++ran;
      std::printf("case %s done, %d errors so far\n", entry.name, errors);
    }
  }
  if (test == "all" || test == "random") {
    test_random(bench, cycles);
    ++ran;
  }
  if (ran == 0) fail("unknown test " + test);

  if (checks == 0) fail("no checks made");
  std::printf("%s regs seed=%llu test=%s cycles=%llu checks=%d errors=%d\n",
              errors ? "FAIL" : "PASS", static_cast<unsigned long long>(seed), test.c_str(),
              static_cast<unsigned long long>(cycle_count), checks, errors);
  return errors ? 1 : 0;
}
