#pragma once

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Writes the coverage data of the run in a coverage build, and nothing otherwise
inline void write_coverage([[maybe_unused]] VerilatedContext& context) {
#if VM_COVERAGE
  context.coveragep()->write();
#endif
}
