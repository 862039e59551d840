// =============================================================================
// test_e2e.cpp : end-to-end jobs against the reference model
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

enum class Llr { CLEAN, NOISY, RANDOM };

struct SlotLoad {
  int slot;
  std::string prof;     // case name, or empty for a slot left alone
  int bad_cause = 0;    // nonzero: a defect of this cause is committed instead
  bool commit = true;
  int offset = -1;      // compensation offset, or -1 for the profile's own
};

struct Plan {
  std::vector<SlotLoad> loads;
  std::vector<int> frames;       // slot of each frame
  Llr llr = Llr::CLEAN;
  double sigma = 0.7;
  double scale = 4.0;
  int retransmit_percent = 0;    // a frame repeated with another RV and combined
  int encode_percent = 0;        // Offload encode jobs
  bool need_both_outcomes = false;
};

// Random traffic shape on every interface
void shape_traffic(Bench& bench) {
  auto pick = [&] { return bench.chance(20) ? 0 : bench.range(5, 60); };
  bench.apb().set_max_gap(bench.range(0, 4));
#if defined(SPB_BUILD_OFFLOAD)
  bench.mem().traffic.valid_gap = pick();
  bench.mem().traffic.ready_stall = pick();
  bench.mem().max_latency = bench.range(0, 30);
#else
  bench.source().traffic.valid_gap = pick();
  bench.sink().traffic.ready_stall = pick();
#endif
}

// Good profile of a slot, or the profile of a bad copy
spb::Profile slot_profile(const SlotLoad& load) {
  spb::Profile prof = case_profile(load.prof);
  if (load.bad_cause == spb::PROF_COEF) prof.entry[7] &= ~(0xFFu << 10);
  if (load.bad_cause == spb::PROF_COL_INDEX) prof.entry[5] = (prof.entry[5] & ~0x3FFu) | uint32_t(prof.n);
  if (load.bad_cause == -1) prof.encodable = false;   // good, not encodable
  if (load.offset >= 0) prof.offset = load.offset;
  return prof;
}

void run(Bench& bench, const Plan& plan) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  shape_traffic(bench);

  // Profiles
  std::vector<spb::Profile> prof(kSlots);
  std::vector<spb::Derived> der(kSlots);
  std::vector<bool> good(kSlots, false);
  for (const SlotLoad& load : plan.loads) {
    if (load.prof.empty()) continue;
    prof[load.slot] = slot_profile(load);
    der[load.slot] = spb::validate(prof[load.slot]);
    good[load.slot] = der[load.slot].cause == spb::PROF_OK;
    if (load.bad_cause > 0 && der[load.slot].cause != load.bad_cause)
      fail("harness: bad profile for slot %d has cause %d, not %d", load.slot, der[load.slot].cause, load.bad_cause);
    env.write_profile(load.slot, prof[load.slot]);
    env.validate(load.slot);
    if (load.commit) env.commit(load.slot);
  }
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, bench.range(3, 6), bench.range(2, 6), bench.range(0, 3));

  // Frames
  struct Sent {
    int slot;
    int harq;
    int rv;
    std::vector<uint8_t> info;
  };
  std::vector<Sent> sent;
  const int tag_base = bench.range(0, 0xFFFF);
  for (size_t i = 0; i < plan.frames.size(); ++i) {
    const int s = plan.frames[i];
    const int tag = (tag_base + int(i)) & 0xFFFF;
    // Jobs on bad or uncommitted slots carry small64 frames
    const spb::Profile& p = good[s] ? prof[s] : case_profile("small64");
    const spb::Derived d = good[s] ? der[s] : spb::validate(p);

    if (kOffload && good[s] && bench.chance(plan.encode_percent)) {
      spb::Job job;
      job.op = spb::OP_ENCODE;
      job.slot = s;
      job.rv = bench.range(0, 3);
      job.tag = tag;
      job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(p)));
      job.length = int(job.input.size());
      env.send(job, 0);
      continue;
    }

    Sent f;
    f.slot = s;
    bool new_data = true;
    if (!sent.empty() && sent.back().slot == s && bench.chance(plan.retransmit_percent)) {
      f = sent.back();
      f.rv = (f.rv + bench.range(1, 3)) & 3;
      new_data = false;
    } else {
      f.harq = int(i % 16);
      f.rv = bench.range(0, 3);
      f.info = random_bits(bench.rng(), spb::info_bit_count(p));
    }

    std::vector<int8_t> llr;
    switch (plan.llr) {
      case Llr::CLEAN:
        llr = clean_llr(p, d, f.rv, f.info, 40);
        break;
      case Llr::NOISY:
        llr = awgn_llr(p, d, f.rv, f.info, plan.sigma, plan.scale, bench.rng());
        break;
      case Llr::RANDOM:
        llr.resize(spb::tx_bit_count(p, f.rv));
        for (auto& x : llr) x = int8_t(bench.rand32());
        break;
    }
    env.send(decode_job(p, s, f.rv, f.harq, new_data, tag, llr), 0);
    sent.push_back(f);
  }

  env.drain(env.job_limit, "");
  env.check_counters();
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], env.sb.harq_erased);
  if (plan.need_both_outcomes && (n[spb::ST_CONVERGED] == 0 || n[spb::ST_FAILED] == 0))
    fail("harness: the noise level gave only one outcome, converged %d failed %d", n[0], n[1]);
}

std::vector<int> repeat(std::initializer_list<int> pattern, int count) {
  std::vector<int> out;
  while (int(out.size()) < count)
    for (int s : pattern)
      if (int(out.size()) < count) out.push_back(s);
  return out;
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
SPB_TEST(e2e_small64, 3000000) {
  Plan plan;
  plan.loads = {{0, "small64"}};
  plan.frames = repeat({0}, 10);
  plan.retransmit_percent = 20;
  run(bench, plan);
}

SPB_TEST(e2e_testcode, 6000000) {
  Plan plan;
  plan.loads = {{1, "testcode"}};
  plan.frames = repeat({1}, 5);
  plan.retransmit_percent = 20;
  run(bench, plan);
}

SPB_TEST(e2e_gf256, 8000000) {
  Plan plan;
  plan.loads = {{0, "small256"}, {4, "gf256_n512"}};
  plan.frames = {0, 4, 0, 0, 4, 0};
  run(bench, plan);
}

SPB_TEST(e2e_noisy, 8000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {2, "testcode"}};
  plan.frames = repeat({0, 0, 2}, 12);
  plan.llr = Llr::NOISY;
  plan.sigma = 0.72;
  plan.scale = 4.0;
  plan.retransmit_percent = 30;
  plan.need_both_outcomes = true;
  run(bench, plan);
}

SPB_TEST(e2e_random_llr, 4000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {6, "small256"}};
  plan.frames = repeat({0, 6}, 8);
  plan.llr = Llr::RANDOM;
  plan.retransmit_percent = 30;
  run(bench, plan);
}

SPB_TEST(e2e_large_frames, 12000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {1, "gf64_n682_nm32"}, {2, "gf64_n682_w4"}};
  plan.frames = {0, 1, 0, 2, 0, 0, 1, 2, 0};
  run(bench, plan);
}

// Compensation offsets across their range on noisy frames of both fields
SPB_TEST(e2e_offsets, 8000000) {
  Plan plan;
  plan.loads = {{0, "small64", 0, true, 0},
                {1, "small64", 0, true, 37},
                {2, "small256", 0, true, 90},
                {3, "small256", 0, true, 127}};
  plan.frames = repeat({0, 1, 2, 3}, 16);
  plan.llr = Llr::NOISY;
  plan.sigma = 0.55;
  plan.scale = 4.0;
  plan.retransmit_percent = 30;
  run(bench, plan);
}

SPB_TEST(e2e_bad_profile, 3000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {2, "small64", spb::PROF_COEF}, {5, "small64", spb::PROF_COL_INDEX}};
  plan.frames = {2, 0, 2, 5, 0, 5, 2, 0};
  run(bench, plan);
}

SPB_TEST(e2e_uncommitted, 3000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {6, "small64", 0, false}};
  plan.frames = {3, 0, 6, 3, 0, 7, 6, 0};
  run(bench, plan);
}

#if defined(SPB_BUILD_OFFLOAD)
SPB_TEST(e2e_encode, 4000000) {
  Plan plan;
  plan.loads = {{0, "small64"}, {3, "testcode"}, {5, "small64", -1}};
  plan.frames = {0, 3, 0, 5, 3, 0, 5, 0};
  plan.encode_percent = 100;
  run(bench, plan);
}
#endif
