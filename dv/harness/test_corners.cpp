// =============================================================================
// test_corners.cpp : corner cases of the requirements at the top level
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "prof_monitor.h"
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

constexpr uint64_t kWaitLimit = 400000;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
void service(Env& env) {
#if defined(SPB_BUILD_OFFLOAD)
  Ring& g = env.ring[0];
  if (g.enabled && g.cq_head != g.cq_next) {
    env.apb.wr(reg::ring(0, SPB_RING_CQ_HEAD), g.cq_next);
    g.cq_head = g.cq_next;
  }
#else
  (void)env;
#endif
}

template <class Cond>
void wait_for(Env& env, Cond cond, uint64_t limit, const std::string& what) {
  const uint64_t start = env.bench.cycle();
  while (!cond()) {
    if (env.bench.cycle() - start > limit) fail("%s: not seen within %llu cycles", what.c_str(), (unsigned long long)limit);
    service(env);
    env.bench.step();
  }
}

void start(Bench& bench, Env& env) {
  bench.reset(bench.range(2, 10));
  bench.random_traffic();
  (void)env;
}

void open_traffic(Bench& bench, Env& env) {
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 4, bench.range(0, 3));
}

void finish(Env& env, const char* what) {
  env.drain(env.job_limit, what);
  env.check_counters();
  const auto& n = env.sb.by_status;
  std::printf("%s: %d jobs, converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", what,
              env.sb.completed(), n[0], n[1], n[2], n[3], env.sb.harq_erased);
}

std::vector<int8_t> random_llr(Bench& bench, const spb::Profile& prof, int rv) {
  std::vector<int8_t> llr(size_t(spb::tx_bit_count(prof, rv)));
  for (auto& x : llr) x = int8_t(bench.rand32());
  return llr;
}

// -----------------------------------------------------------------------------
// Budget exhaustion in the reference check steps
// -----------------------------------------------------------------------------
// Distinct symbols that the pop loop of the check step (Decoding Algorithm,
// Section 5.2) produces within the step budget
int distinct_within_budget(const spb::Msg& a, const spb::Msg& b, int nm, int budget) {
  struct Candidate {
    int cost;
    int i;
    int p;
  };
  std::vector<Candidate> list;
  for (int i = 0; i < nm; ++i) list.push_back({a.e[size_t(i)].cost + b.e[0].cost, i, 0});
  bool used[256] = {};
  int out = 0;
  for (int pops = 0; out < nm && pops < budget; ++pops) {
    const Candidate head = list.front();
    list.erase(list.begin());
    const int sym = a.e[size_t(head.i)].sym ^ b.e[size_t(head.p)].sym;
    if (!used[sym]) {
      used[sym] = true;
      ++out;
    }
    if (head.p + 1 < nm) {
      const Candidate next = {a.e[size_t(head.i)].cost + b.e[size_t(head.p + 1)].cost, head.i, head.p + 1};
      auto at = std::find_if(list.begin(), list.end(), [&](const Candidate& c) { return c.cost > next.cost; });
      list.insert(at, next);
    }
  }
  return out;
}

struct FillCount {
  int steps = 0;
  int short_steps = 0;
};

// Runs the model on one frame and counts the check steps whose budget ran
// out with fewer than n_m distinct symbols
FillCount count_fills(const spb::Profile& prof, const spb::Derived& der, const std::vector<int8_t>& combined) {
  const spb::EngineCfg cfg = spb::engine_cfg(prof);
  const spb::Gf gf(prof.m, prof.poly);
  FillCount count;
  std::vector<spb::Msg> row;
  auto step = [&](const spb::Msg& a, const spb::Msg& b) {
    ++count.steps;
    if (distinct_within_budget(a, b, cfg.nm, cfg.budget) < cfg.nm) ++count.short_steps;
    return spb::ecn(a, b, cfg);
  };

  spb::DecodeHooks hooks;
  hooks.edge = [&](const spb::TraceEdge& t) {
    row.push_back(spb::permute(t.u, uint8_t(spb::edge_coef(der.entry[size_t(t.edge)])), gf, false));
  };
  hooks.row = [&](const spb::TraceRow&) {
    const int dc = int(row.size());
    if (dc >= 3) {
      std::vector<spb::Msg> forward(row.size());
      std::vector<spb::Msg> backward(row.size());
      forward[0] = row[0];
      for (int k = 1; k <= dc - 2; ++k) forward[size_t(k)] = step(forward[size_t(k - 1)], row[size_t(k)]);
      backward[size_t(dc - 1)] = row[size_t(dc - 1)];
      for (int k = dc - 2; k >= 1; --k) backward[size_t(k)] = step(row[size_t(k)], backward[size_t(k + 1)]);
      for (int k = 1; k <= dc - 2; ++k) step(forward[size_t(k - 1)], backward[size_t(k + 1)]);
    }
    row.clear();
  };
  spb::decode(prof, der, combined, &hooks);
  return count;
}

}  // namespace

// -----------------------------------------------------------------------------
// Commit over a frame in mid-iteration
// -----------------------------------------------------------------------------
// A long frame on the active copy is decoding when the slot is committed. It
// must finish on its old copy as the model predicts it, the shadow must refuse
// writes until it releases the copy, and the next job takes the new copy.
SPB_TEST(corner_commit_mid_frame, 6000000) {
  Env env(bench);
  start(bench, env);
  constexpr int kSlot = 3;

  spb::Profile long_code = case_profile("testcode");
  long_code.iter_limit = 20;
  spb::Profile short_code = case_profile("small64");
  short_code.iter_limit = 63;
  const spb::Derived long_der = spb::validate(long_code);
  const spb::Derived short_der = spb::validate(short_code);

  uint64_t release_cycle[2] = {0, 0};
  int releases[2] = {0, 0};
  profile_monitor().on_release = [&](int copy) {
    if ((copy >> 1) != kSlot) return;
    release_cycle[copy & 1] = bench.cycle();
    ++releases[copy & 1];
  };

  env.load(kSlot, long_code);
  open_traffic(bench, env);
  const int tag_base = bench.range(0, 0xFF00);

  for (int round = 0; round < 2; ++round) {
    spb::SlotModel& model = env.slot[kSlot];
    const spb::Profile& old_prof = round == 0 ? long_code : short_code;
    const spb::Profile& new_prof = round == 0 ? short_code : long_code;
    const spb::Derived& new_der = round == 0 ? short_der : long_der;

    // New code in the shadow
    env.write_profile(kSlot, new_prof);
    if (env.validate(kSlot) != spb::PROF_OK) fail("round %d: %s fails validation", round, new_prof.name.c_str());

    // Old frame that runs to its iteration limit
    const int old_copy = model.active();
    const int old_releases = releases[old_copy];
    const int old_tag = tag_base + 4 * round;
    env.send(decode_job(old_prof, kSlot, 0, 2 * round, true, old_tag, random_llr(bench, old_prof, 0)), 0);
    wait_for(env, [&] { return env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); }, kWaitLimit,
             strf("round %d: acceptance of the old frame", round));
#if defined(SPB_BUILD_INLINE)
    wait_for(env, [&] { return bench.source().idle(); }, kWaitLimit, strf("round %d: old frame input", round));
#endif
    const int decode_cycles = round == 0 ? bench.range(2000, 6000) : bench.range(100, 600);
    for (int i = 0; i < decode_cycles; ++i) {
      service(env);
      bench.step();
    }
    if (releases[old_copy] != old_releases || env.sb.completed() != env.sb.accepted() - 1)
      fail("harness: round %d: the old frame finished before the commit; it must still be decoding", round);

    // Commit over it
    const uint32_t refcnt_before = env.apb.rd(reg::slot(kSlot, SPB_SLOT_REFCNT));
    if (refcnt_before != SPB_SET(SPB_SLOT_REFCNT_ACTIVE, 1u))
      fail("round %d: REFCNT reads 0x%08x with one frame decoding on the active copy, 0x00000001 expected", round,
           refcnt_before);
    env.commit(kSlot);
    const uint64_t commit_cycle = bench.cycle();
    const uint32_t refcnt_after = env.apb.rd(reg::slot(kSlot, SPB_SLOT_REFCNT));
    if (refcnt_after != SPB_SET(SPB_SLOT_REFCNT_SHADOW, 1u))
      fail("round %d: REFCNT reads 0x%08x after the commit over a decoding frame, 0x00000100 expected", round,
           refcnt_after);
    if (!env.slot_write(kSlot, SPB_SLOT_DECODE, 0).error) fail("round %d: header write to the held shadow accepted", round);
    env.apb.wr(SPB_SHADOW_FREE, 1u << kSlot);
    env.shadow_free_expect &= ~(1u << kSlot);

    // New frames take the new copy while the old frame decodes
    for (int i = 1; i <= 2; ++i) {
      const auto info = random_bits(bench.rng(), spb::info_bit_count(new_prof));
      env.send(decode_job(new_prof, kSlot, 1, 2 * round + 1, true, old_tag + i,
                          clean_llr(new_prof, new_der, 1, info, 40)),
               0);
    }
    finish(env, strf("round %d", round).c_str());

    if (releases[old_copy] != old_releases + 1 || release_cycle[old_copy] <= commit_cycle)
      fail("round %d: the old copy was released at cycle %llu, before the commit at cycle %llu", round,
           (unsigned long long)release_cycle[old_copy], (unsigned long long)commit_cycle);
    if (!(env.apb.rd(SPB_SHADOW_FREE) >> kSlot & 1))
      fail("round %d: SHADOW_FREE bit %d not set after the old frame released its copy", round, kSlot);
    env.check_slot(kSlot, strf("round %d after the old frame", round));
    std::printf("round %d: commit at cycle %llu, old copy released at cycle %llu\n", round,
                (unsigned long long)commit_cycle, (unsigned long long)release_cycle[old_copy]);
  }
  profile_monitor().on_release = nullptr;
}

// -----------------------------------------------------------------------------
// Maximum puncturing
// -----------------------------------------------------------------------------
// P(RV) = M - 1 leaves one parity column in the transmission. A new-data job
// and a retransmission on an invalid buffer decode with every punctured symbol
// erased, and a retransmission on the same RV keeps them erased.
SPB_TEST(corner_max_punct, 3000000) {
  Env env(bench);
  start(bench, env);
  constexpr int kSlot = 5;
  constexpr int kRv = 3;

  spb::Profile prof = case_profile("small64");
  prof.punct[kRv] = prof.mrows - 1;
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK) fail("harness: small64 with P(%d) = M - 1 fails validation", kRv);
  env.load(kSlot, prof);
  open_traffic(bench, env);

  // Every punctured LLR of the stream is zero
  const int k = prof.n - prof.mrows;
  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  const std::vector<int8_t> tx = clean_llr(prof, der, kRv, info, 50);
  const std::vector<int8_t> stream = spb::depuncture(prof, kRv, tx);
  for (int col = k; col < k + prof.punct[kRv]; ++col)
    for (int b = 0; b < prof.m; ++b)
      if (stream[size_t(col * prof.m + b)] != 0) fail("harness: punctured column %d not erased by the model", col);

  const int tag = bench.range(0, 0xFF00);
  env.send(decode_job(prof, kSlot, kRv, 4, true, tag, tx), 0);
  env.send(decode_job(prof, kSlot, kRv, 4, false, tag + 1, clean_llr(prof, der, kRv, info, 30)), 0);
  env.send(decode_job(prof, kSlot, kRv, 9, false, tag + 2, tx), 0);
  env.send(decode_job(prof, kSlot, kRv, 10, true, tag + 3, random_llr(bench, prof, kRv)), 0);
  finish(env, "maximum puncturing");
  if (env.sb.harq_erased != 1) fail("harness: %d jobs combined with an erased buffer, 1 expected", env.sb.harq_erased);
}

// -----------------------------------------------------------------------------
// HARQ saturation
// -----------------------------------------------------------------------------
// Four transmissions of one frame at magnitude 100 saturate the buffer at
// 127. Two inverted retransmissions at 120 then flip the saturated LLRs, where
// a wider sum would keep their sign, so the last decisions show the limit.
SPB_TEST(corner_harq_saturation, 4000000) {
  Env env(bench);
  start(bench, env);
  constexpr int kSlot = 2;
  constexpr int kProcess = 11;

  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  env.load(kSlot, prof);
  open_traffic(bench, env);

  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  std::vector<int> wide(size_t(prof.n * prof.m), 0);
  const int tag = bench.range(0, 0xFF00);
  const struct {
    int rv;
    int magnitude;
  } sends[] = {{0, 100}, {1, 100}, {2, 100}, {3, 100}, {0, -120}, {0, -120}};
  int saturated = 0;
  for (int i = 0; i < 6; ++i) {
    const int rv = sends[i].rv;
    std::vector<int8_t> llr = clean_llr(prof, der, rv, info, std::abs(sends[i].magnitude));
    if (sends[i].magnitude < 0)
      for (auto& x : llr) x = int8_t(-x);
    const std::vector<int8_t> stream = spb::depuncture(prof, rv, llr);
    for (size_t b = 0; b < wide.size(); ++b) wide[b] += stream[b];
    env.send(decode_job(prof, kSlot, rv, kProcess, i == 0, tag + i, llr), 0);
    wait_for(env, [&] { return env.sb.accepted() == i + 1; }, kWaitLimit, strf("acceptance of transmission %d", i));

    // The model's buffer against the unsaturated sum
    const auto& buffer = env.sb.harq[kProcess].llr;
    int clipped = 0;
    for (size_t b = 0; b < wide.size(); ++b) {
      const int want = std::max(-127, std::min(127, wide[b]));
      if (i < 4 && buffer[b] != want) fail("harness: model HARQ byte %zu is %d, %d expected", b, buffer[b], want);
      if (std::abs(wide[b]) > 127) ++clipped;
    }
    if (i == 3) saturated = clipped;
  }
  if (saturated == 0) fail("harness: no LLR of the buffer saturated");
  finish(env, "HARQ saturation");
  std::printf("%d of %zu buffer LLRs saturated after four transmissions\n", saturated, wide.size());
}

// -----------------------------------------------------------------------------
// Step budget exhausted
// -----------------------------------------------------------------------------
// With B = n_m a repeated symbol among the pops leaves the check step short of
// n_m distinct symbols, and the rest are filled with the compensation value.
SPB_TEST(corner_budget_short, 4000000) {
  Env env(bench);
  start(bench, env);
  constexpr int kSlot = 6;

  spb::Profile prof = case_profile("small64");
  prof.budget = prof.nm;
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK) fail("harness: small64 with B = n_m fails validation");
  env.load(kSlot, prof);
  open_traffic(bench, env);

  FillCount total;
  const int tag = bench.range(0, 0xFF00);
  for (int i = 0; i < 6; ++i) {
    const int rv = bench.range(0, 3);
    const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
    const std::vector<int8_t> llr = awgn_llr(prof, der, rv, info, 0.75, 4.0, bench.rng());
    std::vector<int8_t> combined;
    spb::harq_combine(combined, spb::depuncture(prof, rv, llr), true);
    const FillCount count = count_fills(prof, der, combined);
    total.steps += count.steps;
    total.short_steps += count.short_steps;
    env.send(decode_job(prof, kSlot, rv, i, true, tag + i, llr), 0);
  }
  if (total.short_steps == 0) fail("harness: no check step ran out of budget short of n_m symbols");
  finish(env, "short budget");
  std::printf("%d of %d check steps ran out of budget with fewer than n_m distinct symbols\n", total.short_steps,
              total.steps);
}
