// Coverage counters of one run, written for make coverage
#pragma once

#include <cstdlib>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Call before the model is freed, because the counters live inside it. The
// runner names the file in CSL_COVERAGE_FILE; a binary that builds several
// models in turn writes one numbered file for each.
inline void csl_coverage_write(VerilatedContext *context = Verilated::threadContextp()) {
#if VM_COVERAGE
  static int written = 0;
  const char *path = std::getenv("CSL_COVERAGE_FILE");
  if (!path || !*path) return;
  std::string name = path;
  if (written > 0) name += "." + std::to_string(written);
  ++written;
  context->coveragep()->write(name);
#else
  (void)context;
#endif
}
