// =============================================================================
// bat_shadow_model.h: register values in effect per frame and slice
// =============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "bat_frame_model.h"
#include "bat_regs.h"

namespace bat {

// ===========================================================================
// Shadow copies
// ===========================================================================
// Writes are placed by the cycle of their APB access phase, and a copy in
// cycle t sees the writes of cycles before t. A mesh swap requested in the
// frame-start cycle waits for the next frame start. The specification gives
// no rule for any other write in the cycle of its copy, so such a write is
// reported as a conflict instead of being ordered.
class ShadowModel {
 public:
  struct Write {
    uint64_t cycle;
    uint32_t addr;
    uint32_t value;
  };

  // Frame-shadowed timing values of one frame
  struct FrameTiming {
    uint32_t first_active = 0;
    uint32_t slice_lines = 8;
    uint32_t latch_lead = 0;
    uint32_t latch_lead0 = 0;
  };

  // Register contents programmed before the first frame start, with a mesh
  // swap requested for both eyes
  ShadowModel(const FrameConfig& config, const FrameTiming& timing) {
    set(BAT_FIRST_ACTIVE_OFFSET, timing.first_active);
    set(BAT_SLICE_LINES_OFFSET, timing.slice_lines);
    set(BAT_LATCH_LEAD_OFFSET, timing.latch_lead);
    set(BAT_LATCH_LEAD0_OFFSET, timing.latch_lead0);
    const bat_eye_geom_t& plane = config.eye[0].geom;
    set(BAT_PLANE_NX_OFFSET, uint32_t(plane.plane_n[0]));
    set(BAT_PLANE_NY_OFFSET, uint32_t(plane.plane_n[1]));
    set(BAT_PLANE_NZ_OFFSET, uint32_t(plane.plane_n[2]));
    set(BAT_PLANE_INV_DIST_OFFSET, uint32_t(plane.plane_inv_dist));
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      const EyeConfig& ec = config.eye[eye];
      const bat_eye_geom_t& g = ec.geom;
      set(BAT_EYE_REG(eye, BAT_EYE_SRC_FX_OFFSET), uint32_t(g.src_fx));
      set(BAT_EYE_REG(eye, BAT_EYE_SRC_FY_OFFSET), uint32_t(g.src_fy));
      set(BAT_EYE_REG(eye, BAT_EYE_SRC_CX_OFFSET), uint32_t(g.src_cx));
      set(BAT_EYE_REG(eye, BAT_EYE_SRC_CY_OFFSET), uint32_t(g.src_cy));
      for (int i = 0; i < 3; ++i) {
        set(BAT_EYE_REG(eye, BAT_EYE_EYE_OFS_X_OFFSET + 4u * i), uint32_t(g.eye_ofs[i]));
      }
      for (int i = 0; i < 9; ++i) {
        set(BAT_EYE_REG(eye, BAT_EYE_KMESH_00_OFFSET + 4u * i), uint32_t(g.kmesh[i]));
      }
      set(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_LO_OFFSET), uint32_t(ec.mesh_base));
      set(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_HI_OFFSET), uint32_t(ec.mesh_base >> 32));
      set(BAT_EYE_REG(eye, BAT_EYE_MESH_STRIDE_OFFSET), ec.mesh_stride);
      set(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET), ec.mesh_cell_log2 - 4);
      set(BAT_EYE_REG(eye, BAT_EYE_BORDER_COLOR_OFFSET), ec.border_color);
      set(BAT_EYE_REG(eye, BAT_EYE_FADE_GAIN_OFFSET), ec.fade_gain);
      swap_pending_[eye] = true;
    }
    base_ = config;
    effect_ = config;
  }

  // Writes in any order, before the copies that may see them
  void write(uint64_t cycle, uint32_t addr, uint32_t value) {
    if (next_ != 0) conflicts_.push_back("write added after the first copy");
    writes_.push_back(Write{cycle, addr, value});
    std::stable_sort(writes_.begin(), writes_.end(),
                     [](const Write& a, const Write& b) { return a.cycle < b.cycle; });
  }
  const std::vector<Write>& writes() const { return writes_; }

  // Frame start: frame-shadowed copy, then the mesh copy of each eye with a
  // swap pending. Returns the timing values the frame's latches use.
  FrameTiming frame_start(uint64_t cycle) {
    apply_until(cycle, true);
    frames_.push_back(FrameCopy());
    FrameCopy& frame = frames_.back();
    frame.timing.first_active = get(BAT_FIRST_ACTIVE_OFFSET);
    frame.timing.slice_lines = get(BAT_SLICE_LINES_OFFSET);
    frame.timing.latch_lead = get(BAT_LATCH_LEAD_OFFSET);
    frame.timing.latch_lead0 = get(BAT_LATCH_LEAD0_OFFSET);
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      EyeConfig& ec = effect_.eye[eye];
      ec.border_color = get(BAT_EYE_REG(eye, BAT_EYE_BORDER_COLOR_OFFSET)) & 0x3FFFFFFFu;
      ec.fade_gain = get(BAT_EYE_REG(eye, BAT_EYE_FADE_GAIN_OFFSET)) & 0xFFFFFu;
      if (swap_pending_[eye]) {
        ec.mesh_base = uint64_t(get(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_HI_OFFSET)) & 0xFFu) << 32 |
                       get(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_LO_OFFSET));
        ec.mesh_stride = get(BAT_EYE_REG(eye, BAT_EYE_MESH_STRIDE_OFFSET)) & 0xFFFFFFu;
        ec.mesh_cell_log2 = 4 + std::min(2u, get(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET)) & 3u);
        ec.mesh_valid = true;
        swap_pending_[eye] = false;
      }
      frame.eye[eye] = ec;
    }
    // Swaps requested in the frame-start cycle wait for the next one
    apply_swaps_at(cycle);
    return frame.timing;
  }

  // Slice latch of the current frame: slice-shadowed copy
  void latch(uint64_t cycle) {
    apply_until(cycle, false);
    FrameCopy& frame = frames_.back();
    for (int eye = 0; eye < NUM_EYES; ++eye) frame.slice_geom[eye].push_back(geom(eye));
  }

  // Values in effect for one frame, on top of its poses
  void apply(uint32_t index, FrameConfig& config) const {
    if (index >= frames_.size()) return;
    const FrameCopy& frame = frames_[index];
    for (int eye = 0; eye < NUM_EYES; ++eye) {
      EyeConfig ec = frame.eye[eye];
      if (!frame.slice_geom[eye].empty()) ec.geom = frame.slice_geom[eye][0];
      config.eye[eye] = ec;
      config.slice_geom[eye] = frame.slice_geom[eye];
    }
    config.slice_lines = frame.timing.slice_lines;
  }

  const std::vector<std::string>& conflicts() const { return conflicts_; }

 private:
  struct FrameCopy {
    FrameTiming timing;
    EyeConfig eye[NUM_EYES];
    std::vector<bat_eye_geom_t> slice_geom[NUM_EYES];
  };

  void set(uint32_t addr, uint32_t value) { registers_[addr] = value; }
  uint32_t get(uint32_t addr) const {
    auto found = registers_.find(addr);
    return found == registers_.end() ? 0 : found->second;
  }

  static bool is_swap(uint32_t addr) {
    return addr == BAT_EYE_REG(0, BAT_EYE_MESH_SWAP_OFFSET) ||
           addr == BAT_EYE_REG(1, BAT_EYE_MESH_SWAP_OFFSET);
  }

  // Writes before the copy cycle go in. A write in that cycle is a conflict,
  // except a swap request at a frame start, which apply_swaps_at takes.
  void apply_until(uint64_t cycle, bool frame_start) {
    while (next_ < writes_.size() && writes_[next_].cycle <= cycle) {
      const Write& w = writes_[next_];
      if (w.cycle == cycle) {
        if (frame_start && is_swap(w.addr)) return;
        conflicts_.push_back("write of 0x" + hex(w.addr) + " in the copy cycle " +
                             std::to_string(cycle));
      }
      take(w);
      ++next_;
    }
  }

  void apply_swaps_at(uint64_t cycle) {
    while (next_ < writes_.size() && writes_[next_].cycle == cycle &&
           is_swap(writes_[next_].addr)) {
      take(writes_[next_++]);
    }
  }

  void take(const Write& w) {
    if (is_swap(w.addr)) {
      if (w.value & BAT_MESH_SWAP_REQUEST_MASK) {
        swap_pending_[w.addr == BAT_EYE_REG(1, BAT_EYE_MESH_SWAP_OFFSET) ? 1 : 0] = true;
      }
      return;
    }
    set(w.addr, w.value);
  }

  bat_eye_geom_t geom(int eye) const {
    bat_eye_geom_t g = base_.eye[eye].geom;
    g.src_fx = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_SRC_FX_OFFSET)));
    g.src_fy = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_SRC_FY_OFFSET)));
    g.src_cx = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_SRC_CX_OFFSET)));
    g.src_cy = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_SRC_CY_OFFSET)));
    for (int i = 0; i < 3; ++i) {
      g.eye_ofs[i] = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_EYE_OFS_X_OFFSET + 4u * i)));
    }
    for (int i = 0; i < 9; ++i) {
      g.kmesh[i] = int32_t(get(BAT_EYE_REG(eye, BAT_EYE_KMESH_00_OFFSET + 4u * i)));
    }
    g.plane_n[0] = int32_t(get(BAT_PLANE_NX_OFFSET));
    g.plane_n[1] = int32_t(get(BAT_PLANE_NY_OFFSET));
    g.plane_n[2] = int32_t(get(BAT_PLANE_NZ_OFFSET));
    g.plane_inv_dist = int32_t(get(BAT_PLANE_INV_DIST_OFFSET));
    return g;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%03x", value);
    return text;
  }

  std::map<uint32_t, uint32_t> registers_;
  std::vector<Write> writes_;
  size_t next_ = 0;
  bool swap_pending_[NUM_EYES] = {};
  FrameConfig base_;
  FrameConfig effect_;
  std::vector<FrameCopy> frames_;
  std::vector<std::string> conflicts_;
};

}  // namespace bat
