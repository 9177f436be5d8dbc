// =============================================================================
// bat_reg_map.h: register map of the APB port for the tests
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace bat {

enum class Access { RW, RO, WO, W1C };

struct MappedRegister {
  uint32_t addr;
  Access access;
  uint32_t field;   // implemented bits of a read-write register
};

// Every register of the map, in the order of the register tables
std::vector<MappedRegister> register_map();

}  // namespace bat
