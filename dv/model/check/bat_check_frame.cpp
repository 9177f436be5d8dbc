// =============================================================================
// bat_check_frame.cpp: whole frames recomputed from memory and registers
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>

#include "bat_frame_model.h"
#include "bat_geom_ref.h"
#include "bat_model.h"
#include "bat_model_check.h"
#include "bat_spec_calc.h"

namespace check {

namespace {

constexpr double Q30 = 1073741824.0;
constexpr double Q24 = 16777216.0;
constexpr double PI = 3.14159265358979323846;

// =============================================================================
// Memory image
// =============================================================================
struct Memory {
  std::map<uint64_t, std::vector<uint8_t>> regions;
  mutable uint64_t stray_reads = 0;

  void add(uint64_t base, size_t size, Random& random) {
    std::vector<uint8_t>& bytes = regions[base];
    bytes.resize(size);
    for (auto& byte : bytes) byte = uint8_t(pick(random, 0, 255));
  }

  uint8_t read(uint64_t address) const {
    auto region = regions.upper_bound(address);
    if (region != regions.begin()) {
      --region;
      if (address - region->first < region->second.size())
        return region->second[address - region->first];
    }
    stray_reads++;
    return 0;
  }

  void write16(uint64_t address, int32_t value) {
    auto region = --regions.upper_bound(address);
    region->second[address - region->first] = uint8_t(value);
    region->second[address - region->first + 1] = uint8_t(value >> 8);
  }
};

// =============================================================================
// Scenario
// =============================================================================
struct Scenario {
  bool small_scale = false;
  double output_focal = 0;
  bat::FrameConfig config;
  Memory memory;
  std::set<uint64_t> invalid_vertices;
  std::set<uint64_t> error_tiles;
};

int32_t to_fixed(double value, double scale) { return int32_t(std::llround(value * scale)); }

void rotation_quaternion(Random& random, double degrees, int32_t q[4]) {
  double axis[3] = {double(pick(random, -100, 100)), double(pick(random, -100, 100)),
                    double(pick(random, -100, 100))};
  double length = std::sqrt(axis[0] * axis[0] + axis[1] * axis[1] + axis[2] * axis[2]);
  if (length == 0) axis[2] = length = 1;
  double half = degrees * PI / 360.0;
  q[0] = to_fixed(std::cos(half), Q30);
  for (int i = 0; i < 3; i++) q[i + 1] = to_fixed(std::sin(half) * axis[i] / length, Q30);
}

Scenario make_scenario(Random& random, int index) {
  Scenario scenario;
  bat::FrameConfig& config = scenario.config;
  config.active_width = uint32_t(16 * pick(random, 3, 8));
  config.active_height = uint32_t(4 * pick(random, 4, 12));
  config.slice_lines = uint32_t(4 * pick(random, 2, 4));
  const uint32_t pix_per_clk[] = {1, 2, 4};
  config.pix_per_clk = pix_per_clk[index % 3];

  // Eye buffers
  bat::EyeBuffer& buffer = config.buffer;
  buffer.valid = true;
  buffer.format = uint32_t(index % 4);
  buffer.width = uint32_t(pick(random, 1, 6) == 1 ? pick(random, 1, 9) : pick(random, 30, 140));
  buffer.height = uint32_t(pick(random, 1, 6) == 1 ? pick(random, 1, 9) : pick(random, 20, 100));
  uint32_t tile_bytes = buffer.format == BAT_FMT_RGBA16F ? 128 : 64;
  buffer.pitch = ((buffer.width + 3) / 4 + uint32_t(pick(random, 0, 3))) * tile_bytes;
  buffer.base[0] = 0x10000000ull + uint64_t(pick(random, 0, 1000)) * tile_bytes;
  buffer.base[1] = 0xA0000000ull + uint64_t(pick(random, 0, 1000)) * tile_bytes;
  size_t buffer_bytes = size_t(buffer.pitch) * ((buffer.height + 3) / 4);
  for (int eye = 0; eye < 2; eye++) scenario.memory.add(buffer.base[eye], buffer_bytes, random);

  // Render pose and one head pose per slice
  double render_angle = double(pick(random, 0, 360));
  rotation_quaternion(random, render_angle, buffer.render_pose.q);
  for (auto& value : buffer.render_pose.t) value = int32_t(pick(random, -(1 << 24), 1 << 24));
  uint32_t slices = (config.active_height + config.slice_lines - 1) / config.slice_lines;
  double motion = index % 6 == 5 ? double(pick(random, 600, 1200)) / 10.0
                                 : double(pick(random, 0, 80)) / 10.0;
  for (uint32_t slice = 0; slice < slices; slice++) {
    int32_t delta[4];
    rotation_quaternion(random, motion, delta);
    const int32_t* r = buffer.render_pose.q;
    double rw = r[0] / Q30, rx = r[1] / Q30, ry = r[2] / Q30, rz = r[3] / Q30;
    double dw = delta[0] / Q30, dx = delta[1] / Q30, dy = delta[2] / Q30, dz = delta[3] / Q30;
    bat_pose_t pose{};
    pose.q[0] = to_fixed(rw * dw - rx * dx - ry * dy - rz * dz, Q30);
    pose.q[1] = to_fixed(rw * dx + rx * dw + ry * dz - rz * dy, Q30);
    pose.q[2] = to_fixed(rw * dy - rx * dz + ry * dw + rz * dx, Q30);
    pose.q[3] = to_fixed(rw * dz + rx * dy - ry * dx + rz * dw, Q30);
    for (int i = 0; i < 3; i++)
      pose.t[i] = buffer.render_pose.t[i] + int32_t(pick(random, -(1 << 19), 1 << 19));
    config.slice_pose.push_back(pose);
  }

  // Pinhole eyes with chromatic spread in the mesh
  double output_focal = double(pick(random, 40, 120));
  scenario.output_focal = output_focal;
  scenario.small_scale = index % 12 != 11 && index % 6 != 5;
  for (int eye = 0; eye < 2; eye++) {
    bat::EyeConfig& eye_config = config.eye[eye];
    bat_eye_geom_t& geom = eye_config.geom;
    double source_focal = output_focal * double(pick(random, 80, 125)) / 100.0;
    if (index % 12 == 11) source_focal = double(pick(random, 20000, 32000));
    geom.src_fx = to_fixed(source_focal, 65536.0);
    geom.src_fy = geom.src_fx + int32_t(pick(random, -4096, 4096));
    geom.src_cx = to_fixed(buffer.width / 2.0, 65536.0) + int32_t(pick(random, -65536, 65536));
    geom.src_cy = to_fixed(buffer.height / 2.0, 65536.0) + int32_t(pick(random, -65536, 65536));
    geom.eye_ofs[0] = to_fixed(eye ? 0.032 : -0.032, Q24);
    geom.eye_ofs[1] = int32_t(pick(random, -(1 << 16), 1 << 16));
    geom.eye_ofs[2] = int32_t(pick(random, -(1 << 16), 1 << 16));
    for (int i = 0; i < 9; i++)
      geom.kmesh[i] = (i % 4 == 0 ? 1 << 28 : 0) + int32_t(pick(random, -(1 << 20), 1 << 20));
    geom.plane_n[0] = to_fixed(0.1, Q30);
    geom.plane_n[1] = to_fixed(-0.2, Q30);
    geom.plane_n[2] = to_fixed(std::sqrt(1 - 0.05), Q30);
    geom.plane_inv_dist = to_fixed(1.0 / double(pick(random, 5, 50)) * 10.0, Q24);
    eye_config.border_color = uint32_t(pick(random, 0, (1 << 30) - 1));
    eye_config.fade_gain = pick(random, 0, 2) == 0 ? 0 : uint32_t(65536 / pick(random, 1, 8));
    if (index % 7 == 6) eye_config.fade_gain = uint32_t(pick(random, 1, 0xfffff));

    // Mesh of ceil(W/C) + 1 by ceil(H/C) + 1 vertices
    int cell_log2 = int(pick(random, 4, 6));
    eye_config.mesh_cell_log2 = uint32_t(cell_log2);
    uint32_t cell = 1u << cell_log2;
    uint32_t columns = (config.active_width + cell - 1) / cell + 1;
    uint32_t rows = (config.active_height + cell - 1) / cell + 1;
    eye_config.mesh_stride = ((columns * 16 + 63) / 64 + uint32_t(pick(random, 0, 2))) * 64;
    eye_config.mesh_base =
        0x40000000ull + uint64_t(eye) * 0x1000000 + uint64_t(pick(random, 0, 99)) * 64;
    eye_config.mesh_valid = true;
    scenario.memory.add(eye_config.mesh_base, size_t(eye_config.mesh_stride) * rows, random);
    double barrel = double(pick(random, 0, 30)) / 100.0;
    for (uint32_t row = 0; row < rows; row++)
      for (uint32_t column = 0; column < columns; column++) {
        double x = (double(column * cell) - config.active_width / 2.0) / output_focal;
        double y = (double(row * cell) - config.active_height / 2.0) / output_focal;
        double radius2 = x * x + y * y;
        uint64_t vertex =
            eye_config.mesh_base + uint64_t(row) * eye_config.mesh_stride + 16 * column;
        for (int channel = 0; channel < 3; channel++) {
          double scale = (1 + barrel * radius2) * (1 + 0.01 * (channel - 1));
          auto unit = [&random](double tangent) {
            double value = std::round(tangent * 4096.0) + double(pick(random, -3, 3));
            return int32_t(std::fmax(-32768.0, std::fmin(32767.0, value)));
          };
          scenario.memory.write16(vertex + 4 * channel, unit(x * scale));
          scenario.memory.write16(vertex + 4 * channel + 2, unit(y * scale));
        }
        if (pick(random, 0, 40) == 0)
          scenario.invalid_vertices.insert(bat::FrameModel::vertex_key(eye, row, column));
      }

    // Slice-shadowed values that move from slice to slice
    if (index % 5 == 4) {
      for (uint32_t slice = 0; slice < slices; slice++) {
        bat_eye_geom_t changed = geom;
        changed.src_cx += int32_t(slice) * 65536;
        changed.plane_inv_dist += int32_t(slice) * (1 << 20);
        config.slice_geom[eye].push_back(changed);
      }
    }
  }
  if (index % 11 == 10) config.eye[1].mesh_valid = false;
  if (index % 17 == 16) buffer.valid = false;

  // Tiles whose fill fails, for every third frame
  if (index % 3 == 0)
    for (int eye = 0; eye < 2; eye++)
      for (uint32_t y = 0; y < buffer.height; y += 4)
        for (uint32_t x = 0; x < buffer.width; x += 4)
          if (pick(random, 0, 9) == 0)
            scenario.error_tiles.insert(buffer.base[eye] + uint64_t(y / 4) * buffer.pitch +
                                        uint64_t(x / 4) * tile_bytes);
  return scenario;
}

// =============================================================================
// Expected frame of one eye, from the Arithmetic section
// =============================================================================
struct Tally {
  uint64_t valid = 0, invalid = 0, reading = 0, border_only = 0, faded = 0, clamped = 0,
           split = 0;
};

struct Expected {
  Tally tally;
  std::vector<uint32_t> pixels;
  std::vector<uint32_t> pixels_alt;
  std::vector<bat::ChannelSample> samples;
  uint64_t split_pairs = 0;
  std::set<uint64_t> tiles;
};

spec::Geom from_model(const bat_eye_geom_t& geom) {
  spec::Geom out{};
  out.fx = geom.src_fx, out.fy = geom.src_fy, out.cx = geom.src_cx, out.cy = geom.src_cy;
  std::memcpy(out.eye, geom.eye_ofs, sizeof out.eye);
  std::memcpy(out.k, geom.kmesh, sizeof out.k);
  std::memcpy(out.n, geom.plane_n, sizeof out.n);
  out.g = geom.plane_inv_dist;
  return out;
}

spec::Pose from_model(const bat_pose_t& pose) {
  spec::Pose out{};
  std::memcpy(out.q, pose.q, sizeof out.q);
  std::memcpy(out.t, pose.t, sizeof out.t);
  return out;
}

Expected expected_eye(const Scenario& scenario, int eye) {
  const bat::FrameConfig& config = scenario.config;
  const bat::EyeConfig& eye_config = config.eye[eye];
  const bat::EyeBuffer& buffer = config.buffer;
  const Memory& memory = scenario.memory;
  uint32_t width = config.active_width, height = config.active_height;
  Expected out;
  out.pixels.assign(size_t(width) * height, 0);
  out.pixels_alt.assign(size_t(width) * height, 0);
  out.samples.assign(size_t(width) * height * 3, bat::ChannelSample{});
  if (!eye_config.mesh_valid || !buffer.valid) return out;

  int k = int(eye_config.mesh_cell_log2);
  int64_t cell = int64_t(1) << k;
  bool half_float = buffer.format == BAT_FMT_RGBA16F;
  uint32_t tile_bytes = half_float ? 128 : 64, texel_bytes = half_float ? 8 : 4;
  auto tile_address = [&](int64_t x, int64_t y) {
    return buffer.base[eye] + uint64_t(y / 4) * buffer.pitch + uint64_t(x / 4) * tile_bytes;
  };
  auto texel = [&](int64_t x, int64_t y, uint32_t rgb[3]) {
    uint8_t bytes[8];
    uint64_t address = tile_address(x, y) + uint64_t((y % 4) * 4 + x % 4) * texel_bytes;
    for (uint32_t i = 0; i < texel_bytes; i++) bytes[i] = memory.read(address + i);
    spec::texel(buffer.format, bytes, rgb);
  };
  auto vertex = [&](int64_t column, int64_t row, int channel, int axis) {
    uint64_t address = eye_config.mesh_base + uint64_t(row) * eye_config.mesh_stride +
                       16 * uint64_t(column) + 4 * channel + 2 * axis;
    return int32_t(int16_t(uint16_t(memory.read(address) | memory.read(address + 1) << 8)));
  };
  auto vertex_valid = [&](int64_t column, int64_t row) {
    return scenario.invalid_vertices.count(
               bat::FrameModel::vertex_key(eye, uint32_t(row), uint32_t(column))) == 0;
  };
  uint32_t border[3] = {(eye_config.border_color >> 20) & 1023,
                        (eye_config.border_color >> 10) & 1023, eye_config.border_color & 1023};

  for (uint32_t band = 0; band < height / 4; band++) {
    uint32_t slice = band * 4 / config.slice_lines;
    const bat_eye_geom_t& geom = config.slice_geom[eye].empty() ? eye_config.geom
                                                                : config.slice_geom[eye][slice];
    spec::Trace trace;
    spec::homography(from_model(buffer.render_pose), from_model(config.slice_pose[slice]),
                     from_model(geom), trace);

    // Corners of the band's top and bottom edges, per channel
    uint32_t corner_count = width / 16 + 1;
    std::vector<int32_t> corner_u(corner_count * 2 * 3), corner_v(corner_count * 2 * 3);
    std::vector<bool> corner_valid(corner_count * 2 * 3);
    for (uint32_t i = 0; i < corner_count; i++)
      for (int edge = 0; edge < 2; edge++) {
        int64_t x = 16 * i, y = 4 * band + 4 * edge;
        int64_t cx = x >> k, cy = y >> k, fx = x & (cell - 1), fy = y & (cell - 1);
        bool valid = true;
        const int64_t weights[4] = {(cell - fx) * (cell - fy), fx * (cell - fy), (cell - fx) * fy,
                                    fx * fy};
        for (int corner = 0; corner < 4; corner++)
          if (weights[corner] != 0 && !vertex_valid(cx + (corner & 1), cy + (corner >> 1)))
            valid = false;
        for (int channel = 0; channel < 3; channel++) {
          int32_t d[2];
          for (int axis = 0; axis < 2; axis++) {
            auto value = [&](int corner) {
              return weights[corner] == 0
                         ? 0
                         : vertex(cx + (corner & 1), cy + (corner >> 1), channel, axis);
            };
            d[axis] = spec::corner_direction(value(0), value(1), value(2), value(3), fx, fy, k);
          }
          size_t slot = (size_t(i) * 2 + edge) * 3 + channel;
          int32_t u, v;
          corner_valid[slot] = spec::corner_project(trace.h, d[0], d[1], valid, u, v);
          corner_u[slot] = u;
          corner_v[slot] = v;
        }
      }

    // Pixels of the band
    for (uint32_t j = 0; j < 4; j++)
      for (uint32_t x = 0; x < width; x++) {
        uint32_t y = band * 4 + j, i = x / 16, a = x % 16;
        uint32_t output[3], output_alt[3];
        for (int channel = 0; channel < 3; channel++) {
          size_t c00 = (size_t(i) * 2 + 0) * 3 + channel;
          size_t c01 = (size_t(i) * 2 + 1) * 3 + channel;
          size_t c10 = (size_t(i + 1) * 2 + 0) * 3 + channel;
          size_t c11 = (size_t(i + 1) * 2 + 1) * 3 + channel;
          bool valid =
              corner_valid[c00] && corner_valid[c10] && corner_valid[c01] && corner_valid[c11];
          bat::ChannelSample& sample = out.samples[(size_t(y) * width + x) * 3 + channel];
          sample.valid = valid;
          sample.u =
              spec::pixel_coord(corner_u[c00], corner_u[c10], corner_u[c01], corner_u[c11], a, j);
          sample.v =
              spec::pixel_coord(corner_v[c00], corner_v[c10], corner_v[c01], corner_v[c11], a, j);
          spec::Footprint foot =
              spec::footprint(sample.u, sample.v, buffer.width, buffer.height, valid);
          uint32_t texels[4] = {}, texels_alt[4] = {};
          for (int t = 0; t < 4; t++) {
            int64_t tx = foot.x0 + (t & 1), ty = foot.y0 + (t >> 1);
            if (foot.outside & (1u << t)) {
              texels[t] = spec::border16(border[channel]);
            } else if (foot.fetch & (1u << t)) {
              uint32_t rgb[3];
              texel(tx, ty, rgb);
              texels[t] = rgb[channel];
              out.tiles.insert(tile_address(tx, ty));
            }
            texels_alt[t] = scenario.error_tiles.count(tile_address(tx, ty)) &&
                                    (foot.fetch & (1u << t))
                                ? spec::border16(border[channel])
                                : texels[t];
          }
          uint32_t fade = spec::edge_fade(sample.u, sample.v, buffer.width, buffer.height,
                                          eye_config.fade_gain);
          output[channel] = spec::filter(texels, foot.fx, foot.fy, fade, valid, border[channel]);
          output_alt[channel] =
              spec::filter(texels_alt, foot.fx, foot.fy, fade, valid, border[channel]);
          Tally& tally = out.tally;
          tally.valid += valid;
          tally.invalid += !valid;
          tally.reading += valid && foot.fetch != 0;
          tally.border_only += valid && foot.fetch == 0;
          tally.faded += valid && fade < 256;
          tally.clamped += valid && (std::abs(sample.u) >= (1 << 23) - 1 ||
                                     std::abs(sample.v) >= (1 << 23) - 1);
        }
        out.pixels[size_t(y) * width + x] = output[0] << 20 | output[1] << 10 | output[2];
        out.pixels_alt[size_t(y) * width + x] =
            output_alt[0] << 20 | output_alt[1] << 10 | output_alt[2];
      }
  }

  // Pair split over the channels valid in both pixels
  for (uint32_t y = 0; y < height; y++)
    for (uint32_t x = 0; x < width; x += 2) {
      bool split = false;
      for (int channel = 0; channel < 3; channel++) {
        const bat::ChannelSample& left = out.samples[(size_t(y) * width + x) * 3 + channel];
        const bat::ChannelSample& right = out.samples[(size_t(y) * width + x + 1) * 3 + channel];
        if (!left.valid || !right.valid) continue;
        split = split || spec::pair_split(
                             spec::footprint(left.u, left.v, buffer.width, buffer.height, true),
                             spec::footprint(right.u, right.v, buffer.width, buffer.height, true));
      }
      out.split_pairs += split;
      out.tally.split += split;
    }
  return out;
}

// Exact position of the Geometric Accuracy section, false when w is not positive
bool exact_position(const Scenario& scenario, int eye, uint32_t x, uint32_t y, int channel,
                    double& u, double& v) {
  const bat::FrameConfig& config = scenario.config;
  const bat::EyeConfig& eye_config = config.eye[eye];
  uint32_t slice = y / config.slice_lines;
  const bat_eye_geom_t& geom = config.slice_geom[eye].empty() ? eye_config.geom
                                                              : config.slice_geom[eye][slice];
  double h[9];
  spec::homography_exact(from_model(config.buffer.render_pose),
                         from_model(config.slice_pose[slice]), from_model(geom), h);
  int k = int(eye_config.mesh_cell_log2);
  double cell = double(1 << k);
  uint32_t column = x >> k, row = y >> k;
  double fx = (x & ((1u << k) - 1)) / cell, fy = (y & ((1u << k) - 1)) / cell;
  double direction[2];
  for (int axis = 0; axis < 2; axis++) {
    auto vertex = [&](uint32_t c, uint32_t r) {
      uint64_t address = eye_config.mesh_base + uint64_t(r) * eye_config.mesh_stride + 16 * c +
                         4 * channel + 2 * axis;
      const Memory& memory = scenario.memory;
      return double(int16_t(uint16_t(memory.read(address) | memory.read(address + 1) << 8)));
    };
    direction[axis] = vertex(column, row) * (1 - fx) * (1 - fy) +
                      vertex(column + 1, row) * fx * (1 - fy) +
                      vertex(column, row + 1) * (1 - fx) * fy +
                      vertex(column + 1, row + 1) * fx * fy;
  }
  double w = h[6] * direction[0] + h[7] * direction[1] + h[8];
  if (!(w > 0)) return false;
  u = (h[0] * direction[0] + h[1] * direction[1] + h[2]) / w;
  v = (h[3] * direction[0] + h[4] * direction[1] + h[5]) / w;
  return true;
}

std::string pixel_text(uint32_t pixel) {
  return format("(%u, %u, %u)", pixel >> 20 & 1023, pixel >> 10 & 1023, pixel & 1023);
}

void expect_pixels(Group& group, const std::string& label, const std::vector<uint32_t>& got,
                   const std::vector<uint32_t>& expected, uint32_t width) {
  for (size_t p = 0; p < expected.size(); p++)
    group.expect(got[p] == expected[p],
                 format("%s pixel (%zu, %zu): spec %s model %s", label.c_str(), p % width,
                        p / width, pixel_text(expected[p]).c_str(), pixel_text(got[p]).c_str()));
}

}  // namespace

// =============================================================================
// Frames
// =============================================================================
void check_frames(Random& random, std::vector<Group>& groups, bool exact_slices,
                  bool accuracy_limit) {
  Group pixels("frame pixels"), failed_fills("frame pixels with failed fills"),
      samples("frame sample positions"), exact("exact sample positions"),
      accuracy("accuracy limit, small panels"), stalls("frame pair splits"),
      tiles("frame tiles read"), reads("frame memory reads");
  Tally total;
  double worst_accuracy = 0;

  for (int index = 0; index < 66; index++) {
    Scenario scenario = make_scenario(random, index);
    const Memory& memory = scenario.memory;
    bat::ByteReader reader = [&memory](uint64_t address) { return memory.read(address); };
    bat::FrameModel model(reader);
    model.set_invalid_vertices(scenario.invalid_vertices);
    model.set_error_tiles(scenario.error_tiles);
    bat::FrameResult result = model.render(scenario.config);
    reads.expect(memory.stray_reads == 0,
                 format("frame %d: model read %llu bytes outside the buffers and meshes", index,
                        (unsigned long long)memory.stray_reads));
    memory.stray_reads = 0;
    for (int eye = 0; eye < 2; eye++) {
      Expected expected = expected_eye(scenario, eye);
      total.valid += expected.tally.valid, total.invalid += expected.tally.invalid;
      total.reading += expected.tally.reading, total.border_only += expected.tally.border_only;
      total.faded += expected.tally.faded, total.clamped += expected.tally.clamped;
      total.split += expected.tally.split;
      const bat::EyeResult& got = result.eye[eye];
      const bat::FrameConfig& config = scenario.config;
      std::string label =
          format("frame %d eye %d (%ux%u, format %u, buffer %ux%u, cell %u, %u per clock, "
                 "focal %.0f and %.1f)", index, eye, config.active_width, config.active_height,
                 config.buffer.format, config.buffer.width, config.buffer.height,
                 1u << config.eye[eye].mesh_cell_log2, config.pix_per_clk, scenario.output_focal,
                 config.eye[eye].geom.src_fx / 65536.0);
      if (!pixels.expect(got.pixels.size() == expected.pixels.size(),
                         format("%s: %zu pixels, expected %zu", label.c_str(), got.pixels.size(),
                                expected.pixels.size())))
        continue;
      expect_pixels(pixels, label, got.pixels, expected.pixels, config.active_width);
      if (!scenario.error_tiles.empty() &&
          failed_fills.expect(got.pixels_alt.size() == expected.pixels_alt.size(),
                              format("%s: %zu pixels with failed fills", label.c_str(),
                                     got.pixels_alt.size())))
        expect_pixels(failed_fills, label, got.pixels_alt, expected.pixels_alt,
                      config.active_width);
      if (!config.eye[eye].mesh_valid || !config.buffer.valid) continue;
      if (!samples.expect(got.samples.size() == expected.samples.size(),
                          format("%s: %zu samples", label.c_str(), got.samples.size())))
        continue;
      for (size_t s = 0; s < expected.samples.size(); s++) {
        const bat::ChannelSample& want = expected.samples[s];
        const bat::ChannelSample& have = got.samples[s];
        bool equal = want.valid == have.valid &&
                     (!want.valid || (want.u == have.u && want.v == have.v));
        samples.expect(equal, format("%s pixel (%zu, %zu) channel %zu: spec %d (%d, %d) model %d "
                                     "(%d, %d)", label.c_str(), s / 3 % config.active_width,
                                     s / 3 / config.active_width, s % 3, want.valid, want.u,
                                     want.v, have.valid, have.u, have.v));
      }

      // Double-precision path of the model and the 0.25-texel limit
      bool accuracy_case = accuracy_limit && scenario.small_scale &&
                           config.buffer.width >= 16 && config.buffer.height >= 16;
      for (size_t s = 0; s < expected.samples.size(); s++) {
        uint32_t x = uint32_t(s / 3 % config.active_width);
        uint32_t y = uint32_t(s / 3 / config.active_width);
        int channel = int(s % 3);
        double want_u = 0, want_v = 0, have_u = 0, have_v = 0;
        bool want_ok = exact_position(scenario, eye, x, y, channel, want_u, want_v);
        if (exact_slices || config.slice_geom[eye].empty()) {
          bool have_ok = bat::exact_position(config, eye, x, y, channel, reader, have_u, have_v);
          double distance = std::hypot(want_u - have_u, want_v - have_v);
          double scale = std::max(1.0, std::fabs(want_u) + std::fabs(want_v));
          exact.expect(want_ok == have_ok && (!want_ok || distance < 1e-9 * scale),
                       format("%s pixel (%u, %u) channel %d: spec %d (%.6f, %.6f) model %d "
                              "(%.6f, %.6f)", label.c_str(), x, y, channel, want_ok, want_u,
                              want_v, have_ok, have_u, have_v));
        }
        const bat::ChannelSample& sample = expected.samples[s];
        bool reads = sample.valid && spec::footprint(sample.u, sample.v, config.buffer.width,
                                                     config.buffer.height, true).fetch != 0;
        if (sample.valid)
          exact.expect(bat::reads_buffer(sample.u, sample.v, config.buffer.width,
                                         config.buffer.height) == reads,
                       format("%s pixel (%u, %u) channel %d: (%d, %d) reads the buffer: spec %d",
                              label.c_str(), x, y, channel, sample.u, sample.v, reads));
        if (accuracy_case && reads && want_ok) {
          double error = std::hypot(sample.u / 256.0 - want_u, sample.v / 256.0 - want_v);
          worst_accuracy = std::max(worst_accuracy, error);
          accuracy.expect(error <= 0.25,
                          format("%s pixel (%u, %u) channel %d: sample (%.3f, %.3f), exact "
                                 "(%.3f, %.3f), %.3f texel apart", label.c_str(), x, y, channel,
                                 sample.u / 256.0, sample.v / 256.0, want_u, want_v, error));
        }
      }

      uint64_t want_stalls = config.pix_per_clk == 1 ? 0 : expected.split_pairs;
      stalls.expect(got.split_pairs == expected.split_pairs,
                    format("%s: split pairs spec %llu model %llu", label.c_str(),
                           (unsigned long long)expected.split_pairs,
                           (unsigned long long)got.split_pairs));
      stalls.expect(got.step_stalls == want_stalls,
                    format("%s: step stalls spec %llu model %llu", label.c_str(),
                           (unsigned long long)want_stalls, (unsigned long long)got.step_stalls));
      tiles.expect(got.tiles == expected.tiles,
                   format("%s: %zu tiles read, expected %zu", label.c_str(), got.tiles.size(),
                          expected.tiles.size()));
    }
  }
  std::printf("frames: %llu valid and %llu invalid pixel channels, %llu reading the buffer, %llu "
              "border only, %llu faded, %llu at the coordinate limit, %llu split pairs\n",
              (unsigned long long)total.valid, (unsigned long long)total.invalid,
              (unsigned long long)total.reading, (unsigned long long)total.border_only,
              (unsigned long long)total.faded, (unsigned long long)total.clamped,
              (unsigned long long)total.split);
  if (!exact_slices)
    std::printf("frames: the model's exact positions of frames whose slice-shadowed registers "
                "change are compared by +exact_slices\n");
  if (accuracy_limit)
    std::printf("frames: worst sample of the small panels %.4f texel from its exact position\n",
                worst_accuracy);
  for (auto* group : {&pixels, &failed_fills, &samples, &exact, &stalls, &tiles, &reads})
    groups.push_back(*group);
  if (accuracy_limit) groups.push_back(accuracy);
}

}  // namespace check
