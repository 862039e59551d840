// =============================================================================
// test_core.cpp : decoder core cases at the top level
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "env.h"
#include "tests.h"

using namespace tb;

namespace {

// -----------------------------------------------------------------------------
// All-zero codeword over AWGN
// -----------------------------------------------------------------------------
// A profile without pivots cannot encode, but the all-zero word is a codeword
// of every linear code, so its noisy LLRs still decode to a known answer.
std::vector<int8_t> zero_word_llr(const spb::Profile& prof, double sigma, double scale, std::mt19937_64& rng) {
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int8_t> llr(size_t(prof.n) * size_t(prof.m));
  for (auto& x : llr) {
    const double y = 1.0 + noise(rng);
    x = int8_t(std::max(-127.0, std::min(127.0, std::round(2.0 * y / (sigma * sigma) * scale))));
  }
  return llr;
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// The largest frame (2,728 edges, 27 message pages), checked against the model
SPB_TEST(core_largest_frame, 6000000) {
  const int slot    = 3;
  const int frames  = 1;
  const double sigma = 0.55;

  Env env(bench);
  bench.reset(4);
  const spb::Profile& prof = case_profile("gf64_n682_w4full");
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK) fail("harness: gf64_n682_w4full fails validation with cause %d", der.cause);
  if (prof.edges != spb::kEMax) fail("harness: gf64_n682_w4full has %d edges, not %d", prof.edges, spb::kEMax);
  env.write_profile(slot, prof);
  env.validate(slot);
  env.commit(slot);
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 3, 3, 0);

  for (int i = 0; i < frames; ++i) {
    const std::vector<int8_t> llr = zero_word_llr(prof, sigma, 4.0, bench.rng());
    const spb::DecodeResult expect = spb::decode(prof, der, llr);
    std::printf("frame %d: model status %s after %d iterations\n", i, spb::status_name(expect.status), expect.iters);
    env.send(decode_job(prof, slot, 0, i, true, 0x100 + i, llr), 0);
  }

  env.drain(env.job_limit, "");
  env.check_counters();
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, %llu cycles\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], (unsigned long long)bench.cycle());
  if (env.sb.completed() != frames) fail("%d of %d jobs completed", env.sb.completed(), frames);
}
