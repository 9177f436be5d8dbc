// =============================================================================
// bat_stimulus.h: eye buffers, meshes and pose sets
// =============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bat_axi_mem.h"
#include "bat_frame_model.h"

namespace bat {

struct MeshParams {
  std::string name;
  uint32_t cell_log2 = 4;
  double k1 = 0.0;
  double k2 = 0.0;
  double red_scale = 1.0;
  double blue_scale = 1.0;
};

enum class Pattern { TILE_EDGES, RANDOM, GRADIENT };

// Test inputs written by dv/tests/gen/bat_gen_cases.py
bool load_poses(const std::string& path, std::vector<bat_pose_t>& poses);
bool load_meshes(const std::string& path, std::map<std::string, MeshParams>& meshes);

// Mesh of an active area, tangent directions in units of 2^-14
uint32_t mesh_stride(uint32_t width, uint32_t cell_log2);
void write_mesh(AxiMem& mem, uint64_t base, uint32_t stride, uint32_t width, uint32_t height,
                const MeshParams& params, double focal, double centre_x, double centre_y);

// Eye buffer in the tiled layout of the given format
uint32_t buffer_pitch(uint32_t width, uint32_t format, uint32_t pad_tiles);
void write_buffer(AxiMem& mem, uint64_t base, uint32_t pitch, uint32_t format, uint32_t width,
                  uint32_t height, Pattern pattern, uint64_t seed);

// IEEE half from a double, round to nearest even
uint16_t to_half(double value);

}  // namespace bat
