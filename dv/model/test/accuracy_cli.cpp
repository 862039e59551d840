// =============================================================================
// accuracy_cli.cpp : batch decoding for the accuracy run
// =============================================================================
// Usage: accuracy_cli <prof> <offset or -1> ; stdin holds frames of N.m int8 LLRs, stdout gets one
//        record per frame: status byte, iterations byte, then N decided symbols.
#include <cstdio>
#include <cstdlib>
#include <stdexcept>
#include <string>
#include <vector>

#include "spb_model.h"

using namespace spb;

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: accuracy_cli <prof> <offset or -1>\n");
    return 2;
  }
  try {
    Profile prof = read_prof(argv[1]);
    const int offset = std::atoi(argv[2]);
    if (offset > 127) throw std::runtime_error("offset above 127");
    if (offset >= 0) prof.offset = offset;
    const Derived der = validate(prof);
    if (der.cause != PROF_OK) throw std::runtime_error(prof.name + ": profile is bad (" + prof_cause_name(der.cause) + ")");

    const size_t frame_bytes = size_t(prof.n) * prof.m;
    std::vector<int8_t> llr(frame_bytes);
    std::vector<uint8_t> record(size_t(prof.n) + 2);
    long frames = 0;
    for (;;) {
      const size_t got = std::fread(llr.data(), 1, frame_bytes, stdin);
      if (got == 0 && std::feof(stdin)) break;
      if (got != frame_bytes) throw std::runtime_error("input ends inside a frame");

      const DecodeResult res = decode(prof, der, llr);
      record[0] = uint8_t(res.status);
      record[1] = uint8_t(res.iters);
      for (int v = 0; v < prof.n; ++v) record[size_t(v) + 2] = res.decision[size_t(v)];
      if (std::fwrite(record.data(), 1, record.size(), stdout) != record.size())
        throw std::runtime_error("output write failed");
      ++frames;
    }
    if (std::fflush(stdout) != 0) throw std::runtime_error("output write failed");
    std::fprintf(stderr, "frames %ld\n", frames);
    return 0;
  } catch (const std::exception& error) {
    std::fprintf(stderr, "error: %s\n", error.what());
    return 1;
  }
}
