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

// Every register of the map, global ones first, then the queues, the per-eye
// registers and the counters
std::vector<MappedRegister> register_map();

}  // namespace bat
