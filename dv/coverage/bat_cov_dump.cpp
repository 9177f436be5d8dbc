// =============================================================================
// bat_cov_dump.cpp: writes the coverage counters named by BAT_COV_FILE
// =============================================================================

#include <cstdlib>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_syms.h"

// Two benches pass their arguments to the default context and build the model
// in a context of their own, so the file name comes from the environment and
// the counters from the context of the calling scope.
extern "C" void bat_cov_write() {
  const char* path = std::getenv("BAT_COV_FILE");
  if (path == nullptr || *path == '\0') return;
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  scope->symsp()->_vm_contextp__->coveragep()->write(path);
}
