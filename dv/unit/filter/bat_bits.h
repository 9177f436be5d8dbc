// =============================================================================
// bat_bits.h: packed-structure field access for Verilator ports
// =============================================================================

#ifndef BAT_BITS_H
#define BAT_BITS_H

#include <cstdint>
#include <string>
#include <vector>

// Field list of a packed structure, declared MSB first as in SystemVerilog
class BatLayout {
 public:
  struct Field {
    std::string name;
    int lsb;
    int width;
  };

  void add(const std::string& name, int width) { pending_.push_back({name, 0, width}); }

  void close() {
    int total = 0;
    for (const Field& field : pending_) total += field.width;
    width_ = total;
    int position = total;
    for (Field& field : pending_) {
      position -= field.width;
      field.lsb = position;
      fields_.push_back(field);
    }
    pending_.clear();
  }

  int width() const { return width_; }

  const Field& at(const std::string& name) const {
    for (const Field& field : fields_) {
      if (field.name == name) return field;
    }
    static Field missing{"", -1, 0};
    return missing;
  }

 private:
  std::vector<Field> pending_;
  std::vector<Field> fields_;
  int width_ = 0;
};

inline void bat_put(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

inline uint64_t bat_get(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

#endif
