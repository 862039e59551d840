// =============================================================================
// test_jobpath.cpp : HARQ tags across commits, job path throughput
// =============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

using namespace tb;

namespace {

// Both copies of the slot hold the profile and are GOOD, so commits can
// follow each other without a validation in between
void load_both_copies(Env& env, int slot, const spb::Profile& prof) {
  env.load(slot, prof);
  env.write_profile(slot, prof);
  const int cause = env.validate(slot);
  if (cause != spb::PROF_OK) fail("slot %d: validation of the second copy reports cause %d", slot, cause);
}

std::vector<int8_t> random_llr(Bench& bench, const spb::Profile& prof, int rv) {
  std::vector<int8_t> llr(size_t(spb::tx_bit_count(prof, rv)));
  for (auto& x : llr) x = int8_t(bench.rand32());
  return llr;
}

}  // namespace

// -----------------------------------------------------------------------------
// HARQ tags across 256 commits
// -----------------------------------------------------------------------------
// After 256 commits the slot is back on the same copy and generation, yet the
// buffer was written under an older commit, so a retransmission must report
// it erased. A process written after the commits still combines.
SPB_TEST(harq_gen_wrap, 4000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  const int slot = 2;
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  load_both_copies(env, slot, prof);
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 4, 0);

  const int stale_proc = 3;
  const int fresh_proc = 9;
  const int tag_base = bench.range(0, 0xF000);
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(prof));

  // First transmissions, then 256 commits with nothing in flight
  env.send(decode_job(prof, slot, 0, stale_proc, true, tag_base, clean_llr(prof, der, 0, info, 12)), 0);
  env.drain(env.job_limit, "first transmission");
  const int gen_before = int(env.slot[slot].gen());
  for (int i = 0; i < 256; ++i) env.commit(slot);
  if (int(env.slot[slot].gen()) != gen_before) fail("harness: generation %d after 256 commits, %d before",
                                                    env.slot[slot].gen(), gen_before);
  env.check_slot(slot, "256 commits");
  env.send(decode_job(prof, slot, 1, fresh_proc, true, tag_base + 1, clean_llr(prof, der, 1, info, 12)), 0);
  env.drain(env.job_limit, "fresh transmission");

  // Retransmissions without new data
  env.send(decode_job(prof, slot, 2, stale_proc, false, tag_base + 2, clean_llr(prof, der, 2, info, 12)), 0);
  env.send(decode_job(prof, slot, 3, fresh_proc, false, tag_base + 3, clean_llr(prof, der, 3, info, 12)), 0);
  env.drain(env.job_limit, "retransmissions");
  env.check_counters();
  std::printf("4 jobs, harq_erased %d (1 expected)\n", env.sb.harq_erased);
  if (env.sb.harq_erased != 1) fail("harness: %d erased buffers in the model, 1 expected", env.sb.harq_erased);
}

#if defined(SPB_BUILD_OFFLOAD)
// -----------------------------------------------------------------------------
// Offload throughput with a slow memory
// -----------------------------------------------------------------------------
// Back-to-back test-code jobs, every frame failing after all 10 iterations,
// with 200 cycles of memory latency on every read and write. The interval is
// taken between completions, past the first few jobs.
SPB_TEST(offload_slow_memory, 12000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  const int slot = 1;
  const std::string jobs_option = bench.option("jobs", "32");
  const std::string latency_option = bench.option("latency", "200");
  const int jobs = std::stoi(jobs_option);
  const int warm = 4;
  const double target = 3600.0;
  const spb::Profile& prof = case_profile("testcode");
  env.load(slot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 6, 6, 0);
  bench.mem().min_latency = std::stoi(latency_option);
  bench.mem().max_latency = 0;
  bench.mem().traffic.valid_gap = 0;
  bench.mem().traffic.ready_stall = 0;
  bench.apb().set_max_gap(0);

  std::vector<uint64_t> done_cycle;
  auto complete = env.sb.on_complete;
  env.sb.on_complete = [&](const Expected& e) {
    done_cycle.push_back(bench.cycle());
    if (e.cpl.iters != 10) fail("job tag 0x%04x ran %d iterations, all 10 expected", e.cpl.tag, e.cpl.iters);
    if (complete) complete(e);
  };

  for (int i = 0; i < jobs; ++i) {
    const int rv = i & 3;
    env.send(decode_job(prof, slot, rv, i % 16, true, i, random_llr(bench, prof, rv)), 0);
  }
  env.drain(env.job_limit, "");
  env.check_counters();
  if (int(done_cycle.size()) != jobs) fail("%zu completions, %d expected", done_cycle.size(), jobs);

  const double per_job = double(done_cycle.back() - done_cycle[size_t(warm) - 1]) / double(jobs - warm);
  std::printf("memory latency %d cycles: %.0f cycles per codeword over %d jobs (target %.0f)\n",
              bench.mem().min_latency, per_job, jobs - warm, target);
  if (per_job > target) fail("%.0f cycles per codeword, target %.0f", per_job, target);
}
#endif
