// =============================================================================
// spb_cov_dump.cpp : coverage data writer for coverage builds
// =============================================================================

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// One file per process, named by process id and the time of its first write,
// so tests never share a file. The generated main of a --binary testbench
// writes again after the final blocks, so its file name is set to match.
extern "C" void spb_cov_write() {
  const char* folder = std::getenv("SPB_COV_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::printf("coverage: SPB_COV_DIR not set, no data written\n");
    return;
  }
  VerilatedContext* context = Verilated::threadContextp();
  static const std::string name =
      std::string(folder) + "/" + std::to_string(::getpid()) + "_"
      + std::to_string(std::chrono::system_clock::now().time_since_epoch().count()) + ".dat";
  context->coverageFilename(name);
  context->coveragep()->write(name);
  std::printf("coverage: wrote %s\n", name.c_str());
  std::fflush(stdout);
}
