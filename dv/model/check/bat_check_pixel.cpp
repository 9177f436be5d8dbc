// =============================================================================
// bat_check_pixel.cpp: texel formats, filter, fade and footprint
// =============================================================================

#include <cmath>

#include "bat_frame_model.h"
#include "bat_model.h"
#include "bat_model_check.h"
#include "bat_spec_calc.h"

namespace check {

// =============================================================================
// Texel formats
// =============================================================================
void check_formats(Random& random, std::vector<Group>& groups) {
  Group unorm8("unpack RGBA8 UNORM"), srgb("unpack RGBA8 sRGB"), unorm10("unpack RGB10A2"),
      half("unpack RGBA16F"), texel("unpack texel bytes"), tile("unpack tile layout");

  // Each component value through the texel unpack
  for (uint32_t value = 0; value < 256; value++) {
    uint8_t bytes[4] = {uint8_t(value), uint8_t(255 - value), uint8_t(value ^ 0x5a), 0xff};
    uint32_t model[3];
    bat_unpack_texel(BAT_FMT_RGBA8_UNORM, bytes, model);
    for (int channel = 0; channel < 3; channel++)
      unorm8.expect(model[channel] == spec::unorm8(bytes[channel]),
                    format("UNORM byte %u channel %d: spec %u model %u", bytes[channel], channel,
                           spec::unorm8(bytes[channel]), model[channel]));
    uint32_t expected = spec::srgb(value);
    srgb.expect(bat_srgb_to_linear(value) == expected,
                format("sRGB %u: spec %u model %u", value, expected, bat_srgb_to_linear(value)));
    bat_unpack_texel(BAT_FMT_RGBA8_SRGB, bytes, model);
    for (int channel = 0; channel < 3; channel++)
      srgb.expect(model[channel] == spec::srgb(bytes[channel]),
                  format("sRGB texel byte %u channel %d: spec %u model %u", bytes[channel], channel,
                         spec::srgb(bytes[channel]), model[channel]));
  }

  for (uint32_t value = 0; value < 1024; value++) {
    uint32_t expected = spec::unorm10(value);
    unorm10.expect(bat_unorm10_to_linear(value) == expected,
                   format("10-bit %u: spec %u model %u", value, expected,
                          bat_unorm10_to_linear(value)));
    for (int channel = 0; channel < 3; channel++) {
      uint32_t word = uint32_t(pick(random, 0, 0xffffffff)) & ~(1023u << (10 * channel));
      word |= value << (10 * channel);
      uint8_t bytes[4] = {uint8_t(word), uint8_t(word >> 8), uint8_t(word >> 16),
                          uint8_t(word >> 24)};
      uint32_t model[3];
      bat_unpack_texel(BAT_FMT_RGB10A2, bytes, model);
      unorm10.expect(model[channel] == expected,
                     format("RGB10A2 word %08x channel %d: spec %u model %u", word, channel,
                            expected, model[channel]));
    }
  }

  // Every half-float code, also through each channel of the texel unpack
  for (uint32_t code = 0; code < 65536; code++) {
    uint32_t expected = spec::half(code);
    half.expect(bat_half_to_linear(code) == expected,
                format("half %04x: spec %u model %u", code, expected, bat_half_to_linear(code)));
    int channel = code % 3;
    uint8_t bytes[8];
    for (auto& byte : bytes) byte = uint8_t(pick(random, 0, 255));
    bytes[2 * channel] = uint8_t(code);
    bytes[2 * channel + 1] = uint8_t(code >> 8);
    uint32_t model[3];
    bat_unpack_texel(BAT_FMT_RGBA16F, bytes, model);
    half.expect(model[channel] == expected, format("RGBA16F texel half %04x channel %d: spec %u "
                                                   "model %u", code, channel, expected,
                                                   model[channel]));
  }

  // Random texels of every format
  for (int trial = 0; trial < 20000; trial++) {
    uint32_t fmt = uint32_t(trial % 4);
    uint8_t bytes[8];
    for (auto& byte : bytes) byte = uint8_t(pick(random, 0, 255));
    uint32_t model[3], expected[3];
    bat_unpack_texel(fmt, bytes, model);
    spec::texel(fmt, bytes, expected);
    for (int channel = 0; channel < 3; channel++)
      texel.expect(model[channel] == expected[channel],
                   format("format %u bytes %02x%02x%02x%02x%02x%02x channel %d: spec %u model %u",
                          fmt, bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5], channel,
                          expected[channel], model[channel]));
  }

  // Texel (x mod 4, y mod 4) of a tile at byte ((y mod 4) x 4 + x mod 4) x P
  for (int trial = 0; trial < 2000; trial++) {
    uint32_t fmt = uint32_t(trial % 4);
    uint32_t size = fmt == BAT_FMT_RGBA16F ? 8 : 4;
    uint8_t bytes[128];
    for (auto& byte : bytes) byte = uint8_t(pick(random, 0, 255));
    uint32_t model[16][3];
    bat_unpack_tile(fmt, bytes, model);
    for (uint32_t y = 0; y < 4; y++)
      for (uint32_t x = 0; x < 4; x++) {
        uint32_t index = y * 4 + x;
        uint32_t expected[3];
        spec::texel(fmt, bytes + index * size, expected);
        for (int channel = 0; channel < 3; channel++)
          tile.expect(model[index][channel] == expected[channel],
                      format("format %u texel (%u, %u) channel %d: spec %u model %u", fmt, x, y,
                             channel, expected[channel], model[index][channel]));
      }
  }

  // Tile addresses of Memory Formats, section 6.1
  Group addresses("tile addresses");
  for (int trial = 0; trial < 100000; trial++) {
    bat::EyeBuffer buffer;
    buffer.format = uint32_t(pick(random, 0, 3));
    uint64_t tile_bytes = buffer.format == BAT_FMT_RGBA16F ? 128 : 64;
    buffer.width = uint32_t(pick(random, 1, 8191));
    buffer.height = uint32_t(pick(random, 1, 8191));
    buffer.pitch = uint32_t(tile_bytes * uint64_t(pick(random, 1, (1 << 24) / tile_bytes - 1)));
    int eye = int(pick(random, 0, 1));
    buffer.base[eye] = uint64_t(pick(random, 0, (int64_t(1) << 40) / int64_t(tile_bytes) - 1)) *
                       tile_bytes;
    uint32_t x = uint32_t(pick(random, 0, buffer.width - 1));
    uint32_t y = uint32_t(pick(random, 0, buffer.height - 1));
    uint64_t expected = buffer.base[eye] + uint64_t(y / 4) * buffer.pitch + (x / 4) * tile_bytes;
    uint64_t model = bat::FrameModel::tile_address(buffer, eye, x, y);
    addresses.expect(model == expected,
                     format("format %u base %llx pitch %u texel (%u, %u): spec %llx model %llx",
                            buffer.format, (unsigned long long)buffer.base[eye], buffer.pitch, x, y,
                            (unsigned long long)expected, (unsigned long long)model));
  }
  groups.push_back(addresses);

  // Rounding primitives and the packing of an output pixel
  Group primitives("rounding primitives"), pack("output pixel packing");
  for (int trial = 0; trial < 300000; trial++) {
    int64_t value = pick(random, INT64_MIN / 4, INT64_MAX / 4);
    if (trial % 3 == 0) value = pick(random, -100000, 100000);
    int shift = int(pick(random, 1, 40));
    int bits = int(pick(random, 2, 62));
    primitives.expect(bat_rs(value, shift) == int64_t(spec::rs(value, shift)),
                      format("rs(%lld, %d): spec %lld model %lld", (long long)value, shift,
                             (long long)spec::rs(value, shift), (long long)bat_rs(value, shift)));
    primitives.expect(bat_fl(value, shift) == int64_t(spec::fl(value, shift)),
                      format("fl(%lld, %d): spec %lld model %lld", (long long)value, shift,
                             (long long)spec::fl(value, shift), (long long)bat_fl(value, shift)));
    primitives.expect(bat_sat(value, bits) == spec::sat(value, bits),
                      format("sat(%lld, %d): spec %lld model %lld", (long long)value, bits,
                             (long long)spec::sat(value, bits), (long long)bat_sat(value, bits)));
    uint32_t red = uint32_t(pick(random, 0, 1023)), green = uint32_t(pick(random, 0, 1023));
    uint32_t blue = uint32_t(pick(random, 0, 1023));
    uint32_t expected = red << 20 | green << 10 | blue;
    pack.expect(bat_pack_pixel(red, green, blue) == expected,
                format("pixel (%u, %u, %u): spec %08x model %08x", red, green, blue, expected,
                       bat_pack_pixel(red, green, blue)));
  }

  for (auto* group : {&unorm8, &srgb, &unorm10, &half, &texel, &tile, &primitives, &pack})
    groups.push_back(*group);
}

// =============================================================================
// Filter, fade, footprint and pair split
// =============================================================================
namespace {

uint32_t edge_texel(Random& random) {
  switch (pick(random, 0, 5)) {
    case 0: return 0;
    case 1: return 65535;
    case 2: return uint32_t(pick(random, 65500, 65535));
    default: return uint32_t(pick(random, 0, 65535));
  }
}

uint32_t edge_fraction(Random& random) {
  switch (pick(random, 0, 5)) {
    case 0: return 0;
    case 1: return 255;
    case 2: return 128;
    default: return uint32_t(pick(random, 0, 255));
  }
}

bool same_footprint(const bat_footprint_t& model, const spec::Footprint& expected) {
  bool equal = model.x0 == expected.x0 && model.y0 == expected.y0 && model.fx == expected.fx &&
               model.fy == expected.fy && model.outside == expected.outside &&
               model.fetch == expected.fetch;
  for (int texel = 0; texel < 4; texel++)
    equal = equal && model.weight[texel] == expected.weight[texel];
  return equal;
}

}  // namespace

void check_filter(Random& random, std::vector<Group>& groups) {
  Group linear("filter 16-bit result"), output("filter output"), border("border color"),
      rounding("output rounding claims"), fade("edge fade"), foot("footprint"),
      split("pair split");

  // Border color in 16 bits and its return through the output rounding
  for (uint32_t component = 0; component < 1024; component++) {
    uint32_t expected = spec::border16(component);
    border.expect(bat_border16(component) == expected,
                  format("border %u: spec %u model %u", component, expected,
                         bat_border16(component)));
    rounding.expect(spec::output10(expected) == component,
                    format("border %u returns %u", component, spec::output10(expected)));
  }

  // Output rounding within 0.52 of an output step of g x 1023 / 65535
  for (uint32_t g = 0; g < 65536; g++) {
    double error = std::fabs(double(spec::output10(g)) - double(g) * 1023.0 / 65535.0);
    rounding.expect(error <= 0.52, format("g %u gives %u, %.4f steps off", g, spec::output10(g),
                                          error));
  }

  // Random and edge texels, fractions, fades and borders
  for (int trial = 0; trial < 400000; trial++) {
    uint32_t texels[4];
    for (auto& value : texels) value = edge_texel(random);
    uint32_t fx = edge_fraction(random), fy = edge_fraction(random);
    uint32_t fade_value = pick(random, 0, 3) == 0 ? uint32_t(pick(random, 0, 1)) * 256
                                                   : uint32_t(pick(random, 0, 256));
    bool valid = pick(random, 0, 7) != 0;
    uint32_t border10 = uint32_t(pick(random, 0, 1023));
    uint32_t expected_linear = spec::filter_linear(texels, fx, fy);
    uint32_t model_linear = bat_bilinear_linear(texels, fx, fy);
    linear.expect(model_linear == expected_linear,
                  format("texels %u %u %u %u fx %u fy %u: spec %u model %u", texels[0], texels[1],
                         texels[2], texels[3], fx, fy, expected_linear, model_linear));
    uint32_t expected = spec::filter(texels, fx, fy, fade_value, valid, border10);
    uint32_t model = bat_bilinear(texels, fx, fy, fade_value, valid, border10);
    output.expect(model == expected,
                  format("texels %u %u %u %u fx %u fy %u fade %u valid %d border %u: spec %u "
                         "model %u", texels[0], texels[1], texels[2], texels[3], fx, fy,
                         fade_value, valid, border10, expected, model));
  }

  // Fade over buffers of 1 to 8,191 texels, positions inside and around
  for (int trial = 0; trial < 400000; trial++) {
    int64_t width = pick(random, 0, 3) == 0 ? pick(random, 1, 4) : pick(random, 1, 8191);
    int64_t height = pick(random, 0, 3) == 0 ? pick(random, 1, 4) : pick(random, 1, 8191);
    int32_t u = int32_t(pick(random, -2048, (width + 8) * 256));
    int32_t v = int32_t(pick(random, -2048, (height + 8) * 256));
    if (trial % 5 == 0) u = int32_t(pick(random, -(1 << 23), (1 << 23) - 1));
    if (trial % 7 == 0) v = int32_t(pick(random, -(1 << 23), (1 << 23) - 1));
    uint32_t gain = 0;
    switch (trial % 4) {
      case 0: gain = 0; break;
      case 1: gain = uint32_t(65536 / pick(random, 1, 64)); break;
      case 2: gain = 0xfffff; break;
      default: gain = uint32_t(pick(random, 1, 0xfffff));
    }
    uint32_t expected = spec::edge_fade(u, v, width, height, gain);
    uint32_t model = bat_edge_fade(u, v, uint32_t(width), uint32_t(height), gain);
    fade.expect(model == expected, format("u %d v %d buffer %lldx%lld gain %u: spec %u model %u",
                                          u, v, (long long)width, (long long)height, gain,
                                          expected, model));
  }

  // Footprints around the buffer edges, and pairs of them
  for (int trial = 0; trial < 300000; trial++) {
    int64_t width = pick(random, 1, 300), height = pick(random, 1, 300);
    int32_t u = int32_t(pick(random, -3 * 256, (width + 2) * 256));
    int32_t v = int32_t(pick(random, -3 * 256, (height + 2) * 256));
    if (trial % 9 == 0) u &= ~255;
    if (trial % 11 == 0) v &= ~255;
    bool valid = pick(random, 0, 5) != 0;
    bat_footprint_t model;
    bat_footprint(u, v, uint32_t(width), uint32_t(height), valid, &model);
    spec::Footprint expected = spec::footprint(u, v, width, height, valid);
    foot.expect(same_footprint(model, expected),
                format("u %d v %d buffer %lldx%lld valid %d: spec x0 %lld y0 %lld outside %x "
                       "fetch %x, model x0 %d y0 %d outside %x fetch %x", u, v, (long long)width,
                       (long long)height, valid, (long long)expected.x0, (long long)expected.y0,
                       expected.outside, expected.fetch, model.x0, model.y0, model.outside,
                       model.fetch));

    // Right pixel within a few texels of the left one
    int32_t step = int32_t(pick(random, 0, 3) == 0 ? 1024 : 768);
    int32_t u_right = u + int32_t(pick(random, -step, step));
    int32_t v_right = v + int32_t(pick(random, -step, step));
    if (trial % 13 == 0) u_right = (u & ~255) + 3 * 256 + int32_t(pick(random, 0, 1));
    bat_footprint_t model_right;
    bat_footprint(u_right, v_right, uint32_t(width), uint32_t(height), 1, &model_right);
    bat_footprint(u, v, uint32_t(width), uint32_t(height), 1, &model);
    bool split_expected = spec::pair_split(spec::footprint(u, v, width, height, true),
                                           spec::footprint(u_right, v_right, width, height, true));
    bool split_model = bat_pair_split(&model, &model_right) != 0;
    split.expect(split_model == split_expected,
                 format("left (%d, %d) right (%d, %d): spec %d model %d", u, v, u_right, v_right,
                        split_expected, split_model));
  }

  for (auto* group : {&linear, &output, &border, &rounding, &fade, &foot, &split})
    groups.push_back(*group);
}

}  // namespace check
