// =============================================================================
// bat_reg_map.cpp: register map of the APB port for the tests
// =============================================================================

#include "bat_reg_map.h"

#include "bat_frame_model.h"
#include "bat_regs.h"

namespace bat {

std::vector<MappedRegister> register_map() {
  std::vector<MappedRegister> map;
  auto add = [&](uint32_t addr, Access access, uint32_t field = 0xFFFFFFFFu) {
    map.push_back(MappedRegister{addr, access, field});
  };

  // Global
  add(BAT_ID_OFFSET, Access::RO);
  add(BAT_CTRL_OFFSET, Access::RW, BAT_CTRL_ENABLE_MASK);
  add(BAT_STATUS_OFFSET, Access::RO);
  add(BAT_IRQ_STATUS_OFFSET, Access::W1C);
  add(BAT_IRQ_ENABLE_OFFSET, Access::RW, BAT_IRQ_ALL);
  add(BAT_TIME_LO_OFFSET, Access::RO);
  add(BAT_TIME_HI_OFFSET, Access::RO);
  add(BAT_COUNTER_CLEAR_OFFSET, Access::WO);
  add(BAT_ACTIVE_WIDTH_OFFSET, Access::RW, BAT_ACTIVE_WIDTH_PIXELS_MASK);
  add(BAT_ACTIVE_HEIGHT_OFFSET, Access::RW, BAT_ACTIVE_HEIGHT_LINES_MASK);
  add(BAT_FIRST_ACTIVE_OFFSET, Access::RW, BAT_FIRST_ACTIVE_LINE_MASK);
  add(BAT_FRAME_LEAD_OFFSET, Access::RW);
  add(BAT_SLICE_LINES_OFFSET, Access::RW, BAT_SLICE_LINES_LINES_MASK);
  add(BAT_LATCH_LEAD_OFFSET, Access::RW);
  add(BAT_LATCH_LEAD0_OFFSET, Access::RW);
  add(BAT_LINE_PERIOD_OFFSET, Access::RO);
  for (uint32_t addr = BAT_PLANE_NX_OFFSET; addr <= BAT_PLANE_INV_DIST_OFFSET; addr += 4) {
    add(addr, Access::RW);
  }

  // Pose and submission queues
  for (uint32_t addr = BAT_POSE_QW_OFFSET; addr <= BAT_POSE_TIME_HI_OFFSET; addr += 4) {
    add(addr, Access::RW);
  }
  add(BAT_POSE_PUSH_OFFSET, Access::WO);
  add(BAT_SUB_ID_OFFSET, Access::RW, BAT_SUB_ID_ID_MASK);
  add(BAT_SUB_FORMAT_OFFSET, Access::RW, BAT_SUB_FORMAT_FORMAT_MASK);
  add(BAT_SUB_WIDTH_OFFSET, Access::RW, BAT_SUB_WIDTH_TEXELS_MASK);
  add(BAT_SUB_HEIGHT_OFFSET, Access::RW, BAT_SUB_HEIGHT_TEXELS_MASK);
  add(BAT_SUB_PITCH_OFFSET, Access::RW, BAT_SUB_PITCH_BYTES_MASK);
  add(BAT_SUB_BASE0_LO_OFFSET, Access::RW);
  add(BAT_SUB_BASE0_HI_OFFSET, Access::RW, BAT_SUB_BASE_HI_ADDR_MASK);
  add(BAT_SUB_BASE1_LO_OFFSET, Access::RW);
  add(BAT_SUB_BASE1_HI_OFFSET, Access::RW, BAT_SUB_BASE_HI_ADDR_MASK);
  for (uint32_t addr = BAT_SUB_QW_OFFSET; addr <= BAT_SUB_TZ_OFFSET; addr += 4) {
    add(addr, Access::RW);
  }
  add(BAT_SUB_SUBMIT_OFFSET, Access::WO);
  add(BAT_RETIRE_ID_OFFSET, Access::RO);
  add(BAT_CURRENT_ID_OFFSET, Access::RO);

  // Per-eye registers
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t offset = 0; offset <= BAT_EYE_MESH_BASE_LO_OFFSET; offset += 4) {
      add(BAT_EYE_REG(eye, offset), Access::RW);
    }
    add(BAT_EYE_REG(eye, BAT_EYE_MESH_BASE_HI_OFFSET), Access::RW, BAT_MESH_BASE_HI_ADDR_MASK);
    add(BAT_EYE_REG(eye, BAT_EYE_MESH_STRIDE_OFFSET), Access::RW, BAT_MESH_STRIDE_BYTES_MASK);
    add(BAT_EYE_REG(eye, BAT_EYE_MESH_CELL_OFFSET), Access::RW, BAT_MESH_CELL_SIZE_MASK);
    add(BAT_EYE_REG(eye, BAT_EYE_MESH_SWAP_OFFSET), Access::WO);
    add(BAT_EYE_REG(eye, BAT_EYE_BORDER_COLOR_OFFSET), Access::RW,
        BAT_BORDER_COLOR_RED_MASK | BAT_BORDER_COLOR_GREEN_MASK | BAT_BORDER_COLOR_BLUE_MASK);
    add(BAT_EYE_REG(eye, BAT_EYE_FADE_GAIN_OFFSET), Access::RW, BAT_FADE_GAIN_GAIN_MASK);
  }

  // Counters
  for (uint32_t addr = BAT_FRAMES_OFFSET; addr <= BAT_RETIRE_LOST_OFFSET; addr += 4) {
    add(addr, Access::RO);
  }
  for (int eye = 0; eye < NUM_EYES; ++eye) {
    for (uint32_t offset = 0; offset <= BAT_EYE_LINES_SENT_OFFSET; offset += 4) {
      add(BAT_EYE_CNT_REG(eye, offset), Access::RO);
    }
  }
  return map;
}

}  // namespace bat
