// =============================================================================
// spb_cov_dump.cpp : coverage data writer of the simulation models
// =============================================================================

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// The test runner names the file of each test in SPB_COV_FILE. The generated
// main of a --binary testbench writes again after the final blocks, so the
// context's file name is set to the same file.
extern "C" void spb_cov_write() {
  const char* name = std::getenv("SPB_COV_FILE");
  if (name == nullptr || *name == '\0') return;
  VerilatedContext* context = Verilated::threadContextp();
  context->coverageFilename(name);
  context->coveragep()->write(name);
}
