// =============================================================================
// bat_check_shadow.cpp: register values copied at frame starts and latches
// =============================================================================

#include <algorithm>
#include <cstring>
#include <map>

#include "bat_model_check.h"
#include "bat_shadow_model.h"

namespace check {

namespace {

// =============================================================================
// Register map of the Interface Specification, sections 5.2 and 5.5
// =============================================================================
constexpr uint32_t FIRST_ACTIVE = 0x028, SLICE_LINES = 0x030, LATCH_LEAD = 0x034,
                   LATCH_LEAD0 = 0x038, PLANE_NX = 0x040, PLANE_INV_DIST = 0x04C;
constexpr uint32_t SRC_FX = 0x00, EYE_OFS_X = 0x10, KMESH_00 = 0x1C, MESH_BASE_LO = 0x40,
                   MESH_BASE_HI = 0x44, MESH_STRIDE = 0x48, MESH_CELL = 0x4C, MESH_SWAP = 0x50,
                   BORDER_COLOR = 0x54, FADE_GAIN = 0x58;

uint32_t eye_register(int eye, uint32_t offset) { return 0x100 + 0x80 * uint32_t(eye) + offset; }

// Slice-shadowed registers of one eye and the shared plane registers
std::vector<uint32_t> slice_registers(int eye) {
  std::vector<uint32_t> addresses;
  for (uint32_t offset = SRC_FX; offset <= KMESH_00 + 8 * 4; offset += 4)
    addresses.push_back(eye_register(eye, offset));
  for (uint32_t address = PLANE_NX; address <= PLANE_INV_DIST; address += 4)
    addresses.push_back(address);
  return addresses;
}

struct EyeValues {
  uint32_t border = 0, fade = 0, mesh_stride = 0, mesh_cell_log2 = 4;
  uint64_t mesh_base = 0;
  bool mesh_valid = false;
};

bat_eye_geom_t geom_of(const std::map<uint32_t, uint32_t>& registers, int eye) {
  auto value = [&registers](uint32_t address) {
    auto found = registers.find(address);
    return found == registers.end() ? int32_t(0) : int32_t(found->second);
  };
  bat_eye_geom_t geom{};
  geom.src_fx = value(eye_register(eye, SRC_FX));
  geom.src_fy = value(eye_register(eye, SRC_FX + 4));
  geom.src_cx = value(eye_register(eye, SRC_FX + 8));
  geom.src_cy = value(eye_register(eye, SRC_FX + 12));
  for (int i = 0; i < 3; i++) geom.eye_ofs[i] = value(eye_register(eye, EYE_OFS_X + 4 * i));
  for (int i = 0; i < 9; i++) geom.kmesh[i] = value(eye_register(eye, KMESH_00 + 4 * i));
  for (int i = 0; i < 3; i++) geom.plane_n[i] = value(PLANE_NX + 4 * i);
  geom.plane_inv_dist = value(PLANE_INV_DIST);
  return geom;
}

bool same_geom(const bat_eye_geom_t& a, const bat_eye_geom_t& b) {
  return std::memcmp(&a, &b, sizeof a) == 0;
}

// Names of the fields in which two register sets differ
std::string geom_difference(const bat_eye_geom_t& want, const bat_eye_geom_t& have) {
  const int32_t* a = &want.src_fx;
  const int32_t* b = &have.src_fx;
  const char* names[] = {"SRC_FX",   "SRC_FY",   "SRC_CX",   "SRC_CY",   "EYE_OFS_X",
                         "EYE_OFS_Y", "EYE_OFS_Z", "KMESH_00", "KMESH_01", "KMESH_02",
                         "KMESH_10", "KMESH_11", "KMESH_12", "KMESH_20", "KMESH_21",
                         "KMESH_22", "PLANE_NX", "PLANE_NY", "PLANE_NZ", "PLANE_INV_DIST"};
  std::string text;
  for (int i = 0; i < 20; i++)
    if (a[i] != b[i]) text += format(" %s spec %08x model %08x", names[i], a[i], b[i]);
  return text;
}

}  // namespace

// =============================================================================
// Random writes between the copies of a few frames
// =============================================================================
void check_shadows(Random& random, std::vector<Group>& groups) {
  Group frame_copies("frame and mesh copies"), slice_copies("slice copies");
  for (int trial = 0; trial < 200; trial++) {
    // Registers programmed before the first frame start
    std::map<uint32_t, uint32_t> registers;
    bat::FrameConfig initial;
    bat::ShadowModel::FrameTiming initial_timing;
    initial_timing.first_active = uint32_t(pick(random, 0, 65535));
    initial_timing.slice_lines = uint32_t(4 * pick(random, 2, 32));
    initial_timing.latch_lead = uint32_t(pick(random, 0, 0xffffffff));
    initial_timing.latch_lead0 = uint32_t(pick(random, 0, 0xffffffff));
    registers[FIRST_ACTIVE] = initial_timing.first_active;
    registers[SLICE_LINES] = initial_timing.slice_lines;
    registers[LATCH_LEAD] = initial_timing.latch_lead;
    registers[LATCH_LEAD0] = initial_timing.latch_lead0;
    for (int eye = 0; eye < 2; eye++) {
      bat::EyeConfig& eye_config = initial.eye[eye];
      for (uint32_t address : slice_registers(eye))
        registers[address] = uint32_t(pick(random, 0, 0xffffffff));
      eye_config.border_color = uint32_t(pick(random, 0, (1 << 30) - 1));
      eye_config.fade_gain = uint32_t(pick(random, 0, (1 << 20) - 1));
      eye_config.mesh_base = uint64_t(pick(random, 0, (int64_t(1) << 34) - 1)) * 64;
      eye_config.mesh_stride = uint32_t(pick(random, 0, (1 << 18) - 1)) * 64;
      eye_config.mesh_cell_log2 = uint32_t(pick(random, 4, 6));
      registers[eye_register(eye, BORDER_COLOR)] = eye_config.border_color;
      registers[eye_register(eye, FADE_GAIN)] = eye_config.fade_gain;
      registers[eye_register(eye, MESH_BASE_LO)] = uint32_t(eye_config.mesh_base);
      registers[eye_register(eye, MESH_BASE_HI)] = uint32_t(eye_config.mesh_base >> 32);
      registers[eye_register(eye, MESH_STRIDE)] = eye_config.mesh_stride;
      registers[eye_register(eye, MESH_CELL)] = eye_config.mesh_cell_log2 - 4;
    }
    for (int eye = 0; eye < 2; eye++) initial.eye[eye].geom = geom_of(registers, eye);
    bat::ShadowModel model(initial, initial_timing);

    // Frame starts 1,000 cycles apart, latches inside each frame
    const int frames = 4;
    std::vector<uint64_t> frame_cycles, latch_cycles[frames];
    for (int frame = 0; frame < frames; frame++) {
      uint64_t start = 1000 * uint64_t(frame + 1);
      frame_cycles.push_back(start);
      int latches = int(pick(random, 1, 4));
      for (int latch = 0; latch < latches; latch++)
        latch_cycles[frame].push_back(start + 100 + 200 * uint64_t(latch) +
                                      uint64_t(pick(random, 0, 99)));
    }
    auto is_copy_cycle = [&](uint64_t cycle) {
      for (int frame = 0; frame < frames; frame++) {
        if (cycle == frame_cycles[frame]) return true;
        for (uint64_t latch : latch_cycles[frame])
          if (cycle == latch) return true;
      }
      return false;
    };

    // Writes at cycles other than the copies, and swaps also in a frame-start cycle
    struct Write {
      uint64_t cycle;
      uint32_t address, value;
    };
    std::vector<Write> writes;
    for (int count = 0; count < 60; count++) {
      uint64_t cycle;
      do cycle = uint64_t(pick(random, 1, 1000 * frames + 900));
      while (is_copy_cycle(cycle));
      int eye = int(pick(random, 0, 1));
      uint32_t address = 0, value = uint32_t(pick(random, 0, 0xffffffff));
      switch (pick(random, 0, 5)) {
        case 0: {
          const uint32_t timing[] = {FIRST_ACTIVE, SLICE_LINES, LATCH_LEAD, LATCH_LEAD0};
          address = timing[pick(random, 0, 3)];
          if (address == FIRST_ACTIVE) value &= 0xffff;
          if (address == SLICE_LINES) value = uint32_t(4 * pick(random, 2, 32));
          break;
        }
        case 1: {
          std::vector<uint32_t> addresses = slice_registers(eye);
          address = addresses[size_t(pick(random, 0, int64_t(addresses.size()) - 1))];
          break;
        }
        case 2:
          address = eye_register(eye, pick(random, 0, 1) ? BORDER_COLOR : FADE_GAIN);
          value &= address == eye_register(eye, BORDER_COLOR) ? (1u << 30) - 1 : (1u << 20) - 1;
          break;
        case 3: {
          const uint32_t mesh[] = {MESH_BASE_LO, MESH_BASE_HI, MESH_STRIDE, MESH_CELL};
          uint32_t offset = mesh[pick(random, 0, 3)];
          address = eye_register(eye, offset);
          if (offset == MESH_BASE_LO) value &= ~63u;
          if (offset == MESH_BASE_HI) value &= 255;
          if (offset == MESH_STRIDE) value &= 0xffffc0;
          if (offset == MESH_CELL) value &= 3;
          break;
        }
        default:
          address = eye_register(eye, MESH_SWAP);
          value = 1;
          if (pick(random, 0, 2) == 0) cycle = frame_cycles[size_t(pick(random, 0, frames - 1))];
      }
      writes.push_back({cycle, address, value});
      model.write(cycle, address, value);
    }
    std::stable_sort(writes.begin(), writes.end(),
                     [](const Write& a, const Write& b) { return a.cycle < b.cycle; });

    // Expected copies, each seeing the writes of earlier cycles
    EyeValues pending_mesh[2], in_effect[2];
    bool swap_pending[2] = {true, true};
    for (int eye = 0; eye < 2; eye++) {
      const bat::EyeConfig& eye_config = initial.eye[eye];
      pending_mesh[eye].mesh_base = eye_config.mesh_base;
      pending_mesh[eye].mesh_stride = eye_config.mesh_stride;
      pending_mesh[eye].mesh_cell_log2 = eye_config.mesh_cell_log2;
    }
    size_t next_write = 0;
    auto apply_before = [&](uint64_t cycle) {
      for (; next_write < writes.size() && writes[next_write].cycle < cycle; next_write++) {
        const Write& write = writes[next_write];
        for (int eye = 0; eye < 2; eye++)
          if (write.address == eye_register(eye, MESH_SWAP)) swap_pending[eye] = true;
        registers[write.address] = write.value;
      }
    };
    for (int frame = 0; frame < frames; frame++) {
      apply_before(frame_cycles[frame]);
      bat::ShadowModel::FrameTiming timing = model.frame_start(frame_cycles[frame]);
      bool timing_equal = timing.first_active == registers[FIRST_ACTIVE] &&
                          timing.slice_lines == registers[SLICE_LINES] &&
                          timing.latch_lead == registers[LATCH_LEAD] &&
                          timing.latch_lead0 == registers[LATCH_LEAD0];
      frame_copies.expect(timing_equal,
                          format("trial %d frame %d timing: spec %u %u %u %u model %u %u %u %u",
                                 trial, frame, registers[FIRST_ACTIVE], registers[SLICE_LINES],
                                 registers[LATCH_LEAD], registers[LATCH_LEAD0],
                                 timing.first_active, timing.slice_lines, timing.latch_lead,
                                 timing.latch_lead0));
      uint32_t slice_lines = registers[SLICE_LINES];
      for (int eye = 0; eye < 2; eye++) {
        in_effect[eye].border = registers[eye_register(eye, BORDER_COLOR)];
        in_effect[eye].fade = registers[eye_register(eye, FADE_GAIN)];
        if (swap_pending[eye]) {
          uint32_t cell = registers[eye_register(eye, MESH_CELL)] & 3;
          in_effect[eye].mesh_base = uint64_t(registers[eye_register(eye, MESH_BASE_HI)] & 255)
                                         << 32 |
                                     registers[eye_register(eye, MESH_BASE_LO)];
          in_effect[eye].mesh_stride = registers[eye_register(eye, MESH_STRIDE)];
          in_effect[eye].mesh_cell_log2 = 4 + (cell == 3 ? 2 : cell);
          in_effect[eye].mesh_valid = true;
          swap_pending[eye] = false;
        }
      }
      std::vector<bat_eye_geom_t> expected_slices[2];
      for (uint64_t latch : latch_cycles[frame]) {
        apply_before(latch);
        model.latch(latch);
        for (int eye = 0; eye < 2; eye++) expected_slices[eye].push_back(geom_of(registers, eye));
      }

      bat::FrameConfig config;
      model.apply(uint32_t(frame), config);
      frame_copies.expect(config.slice_lines == slice_lines,
                          format("trial %d frame %d SLICE_LINES: spec %u model %u", trial, frame,
                                 slice_lines, config.slice_lines));
      for (int eye = 0; eye < 2; eye++) {
        const bat::EyeConfig& got = config.eye[eye];
        const EyeValues& want = in_effect[eye];
        frame_copies.expect(
            got.border_color == want.border && got.fade_gain == want.fade &&
                got.mesh_base == want.mesh_base && got.mesh_stride == want.mesh_stride &&
                got.mesh_cell_log2 == want.mesh_cell_log2 && got.mesh_valid == want.mesh_valid,
            format("trial %d frame %d eye %d: spec border %08x fade %u mesh %llx stride %u cell "
                   "%u valid %d, model border %08x fade %u mesh %llx stride %u cell %u valid %d",
                   trial, frame, eye, want.border, want.fade, (unsigned long long)want.mesh_base,
                   want.mesh_stride, want.mesh_cell_log2, want.mesh_valid, got.border_color,
                   got.fade_gain, (unsigned long long)got.mesh_base, got.mesh_stride,
                   got.mesh_cell_log2, got.mesh_valid));
        slice_copies.expect(config.slice_geom[eye].size() == expected_slices[eye].size(),
                            format("trial %d frame %d eye %d: %zu slices copied, %zu expected",
                                   trial, frame, eye, config.slice_geom[eye].size(),
                                   expected_slices[eye].size()));
        for (size_t k = 0; k < expected_slices[eye].size() && k < config.slice_geom[eye].size();
             k++)
          slice_copies.expect(same_geom(config.slice_geom[eye][k], expected_slices[eye][k]),
                              format("trial %d frame %d eye %d slice %zu:%s", trial, frame, eye,
                                     k, geom_difference(expected_slices[eye][k],
                                                        config.slice_geom[eye][k]).c_str()));
      }
    }
    frame_copies.expect(model.conflicts().empty(),
                        format("trial %d: %zu conflicts reported, first %s", trial,
                               model.conflicts().size(),
                               model.conflicts().empty() ? "" : model.conflicts()[0].c_str()));
  }
  groups.push_back(frame_copies);
  groups.push_back(slice_copies);
}

}  // namespace check
