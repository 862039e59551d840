// =============================================================================
// test_rings.cpp : ring arbitration and full completion rings
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "apb_driver.h"
#include "axi_mem.h"
#include "env.h"
#include "regmap.h"
#include "test_steps.h"
#include "tests.h"

using namespace tb;

namespace {

constexpr int kSlot = 0;
constexpr uint64_t kWaitLimit = 200000;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
bool ring_idle(Env& env, int r) { return env.sb.at(r, 0) == nullptr; }

int small_job(Env& env, int r, int tag) {
  Bench& bench = env.bench;
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  const int rv = bench.range(0, 3);
  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  // Rings use their own HARQ processes, as jobs of different rings are
  // accepted in arbitration order rather than in the order they are sent
  const int harq = r * (Scoreboard::kHarq / kRings) + bench.range(0, Scoreboard::kHarq / kRings - 1);
  env.send(decode_job(prof, kSlot, rv, harq, true, tag, clean_llr(prof, der, rv, info, 40)), r);
  return tag;
}

void set_priority(Env& env, int r, int priority) {
  env.apb.wr(reg::ring(r, SPB_RING_CTRL), SPB_RING_CTRL_ENABLE | SPB_SET(SPB_RING_CTRL_PRIORITY, priority));
  env.ring[r].priority = priority;
}

// Each acceptance once, in order within a ring
void check_seqs(Env& env) {
  std::set<int> seqs;
  int last[kRings] = {-1, -1, -1, -1};
  for (const auto& d : env.sb.done_log) {
    if (!seqs.insert(d.seq).second) fail("sequence number %d reported twice", d.seq);
    if (d.seq <= last[d.queue]) fail("ring %d: sequence number %d after %d", d.queue, d.seq, last[d.queue]);
    last[d.queue] = d.seq;
  }
  if (!seqs.empty() && (*seqs.begin() != 0 || *seqs.rbegin() != int(seqs.size()) - 1))
    fail("sequence numbers %d to %d for %zu jobs", *seqs.begin(), *seqs.rbegin(), seqs.size());
}

void setup(Bench& bench, Env& env) {
  bench.reset(bench.range(2, 6));
  bench.apb().set_max_gap(bench.range(0, 3));
  auto& mem = bench.mem();
  mem.traffic.valid_gap = bench.range(0, 30);
  mem.traffic.ready_stall = bench.range(0, 30);
  mem.max_latency = bench.range(0, 20);
  env.load(kSlot, case_profile("small64"));
  env.clear_w1c();
  env.sb.exact_seq = false;
}

}  // namespace

// -----------------------------------------------------------------------------
// Strict priority, then round robin within a priority
// -----------------------------------------------------------------------------
SPB_TEST(rings_priority, 3000000) {
  Env env(bench);
  setup(bench, env);
  env.enable(false);
  const int first[kRings] = {1, 3, 0, 2};
  for (int r = 0; r < kRings; ++r) env.setup_ring(r, 4, 4, first[r]);

  // Descriptor fetches in the order of their read data
  std::vector<std::pair<int, uint32_t>> fetches;
  bench.mem().on_read_done = [&](uint64_t addr, int beats, int) {
    for (int r = 0; r < kRings; ++r) {
      const Ring& g = env.ring[r];
      const uint64_t end = g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_size();
      if (addr < g.sq_base || addr >= end) continue;
      const int count = beats * kAxiBeatBytes / SPB_DESC_BYTES;
      for (int i = 0; i < count; ++i)
        fetches.push_back({r, uint32_t((addr - g.sq_base) / SPB_DESC_BYTES + i) % g.sq_size()});
    }
  };
  std::map<std::pair<int, uint32_t>, int> tag_at;
  int tag = 0x3000;

  // Fills every ring with the block disabled, then lets it fetch
  auto phase = [&](const int priority[kRings], int per_ring, const char* name) {
    env.enable(false);
    for (int r = 0; r < kRings; ++r) set_priority(env, r, priority[r]);
    const size_t start = fetches.size();
    for (int i = 0; i < per_ring; ++i)
      for (int r = 0; r < kRings; ++r) {
        tag_at[{r, env.ring[r].sq_tail}] = tag;
        small_job(env, r, tag++);
      }
    bench.step(300);
    if (fetches.size() != start) fail("%s: descriptor fetched while CTRL.ENABLE is clear", name);
    env.enable(true);
    env.drain(kWaitLimit, name);
    if (fetches.size() != start + size_t(per_ring * kRings))
      fail("%s: %zu descriptor fetches for %d jobs", name, fetches.size() - start, per_ring * kRings);

    std::string order;
    for (size_t i = start; i < fetches.size(); ++i) order += char('0' + fetches[i].first);
    std::printf("%s: fetch order of rings %s\n", name, order.c_str());

    // A ring is fetched only when no ring of higher priority has a job left,
    // and rings of equal priority take turns
    int left[kRings];
    for (int r = 0; r < kRings; ++r) left[r] = per_ring;
    int previous = -1;
    for (size_t i = start; i < fetches.size(); ++i) {
      const int r = fetches[i].first;
      for (int o = 0; o < kRings; ++o)
        if (left[o] > 0 && priority[o] > priority[r])
          fail("%s: fetch %zu from ring %d (priority %d) while ring %d (priority %d) has %d jobs", name, i - start, r,
               priority[r], o, priority[o], left[o]);
      if (previous >= 0 && priority[previous] == priority[r]) {
        int expect = previous;
        do expect = (expect + 1) % kRings;
        while (!(left[expect] > 0 && priority[expect] == priority[r]) && expect != previous);
        if (expect != r)
          fail("%s: fetch %zu from ring %d after ring %d, round robin gives ring %d", name, i - start, r, previous,
               expect);
      }
      --left[r];
      previous = r;
    }
  };

  phase(first, 4, "distinct priorities");
  const int equal[kRings] = {2, 2, 2, 2};
  phase(equal, 3, "equal priorities");
  const int pairs[kRings] = {0, 2, 0, 2};
  phase(pairs, 3, "two priorities");
  env.check_counters();

  // Sequence numbers follow the fetch order
  std::map<int, int> seq_of;
  for (const auto& d : env.sb.done_log) seq_of[d.tag] = d.seq;
  for (size_t i = 0; i < fetches.size(); ++i) {
    auto it = tag_at.find(fetches[i]);
    if (it == tag_at.end()) fail("fetch %zu of ring %d index %u names no job", i, fetches[i].first, fetches[i].second);
    if (seq_of[it->second] != int(i))
      fail("job tag 0x%04x, fetch %zu, reports sequence number %d", it->second, i, seq_of[it->second]);
  }
  check_seqs(env);
}

// -----------------------------------------------------------------------------
// One completion ring full while the others run (design review R3)
// -----------------------------------------------------------------------------
SPB_TEST(rings_cq_full, 3000000) {
  Env env(bench);
  setup(bench, env);
  env.enable();
  const int full = 0;
  const int full_jobs = 20;
  const int other_jobs = 8;
  env.setup_ring(full, 5, 2, 3);
  for (int r = 1; r < kRings; ++r) env.setup_ring(r, 4, 4, r - 1);
  env.ring[full].consume = false;

  int tag = 0x4000;
  for (int i = 0; i < full_jobs; ++i) {
    small_job(env, full, tag++);
    if (i < other_jobs)
      for (int r = 1; r < kRings; ++r) small_job(env, r, tag++);
  }
  wait_for(env, [&] { return ring_idle(env, 1) && ring_idle(env, 2) && ring_idle(env, 3); }, kWaitLimit,
           "jobs of the other rings while ring 0 is full");

  // Ring 0 writes until its ring is full and then holds 16 jobs
  const uint32_t written = env.ring[full].cq_size() - 1;
  const uint32_t held = SPB_RING_JOBS_MAX;
  auto head = [&] { return env.apb.rd(reg::ring(full, SPB_RING_SQ_HEAD)); };
  wait_for(env, [&] { return head() == written + held; }, kWaitLimit, "ring 0 fetching up to 16 held jobs");

  // More traffic on the other rings
  for (int i = 0; i < 4; ++i)
    for (int r = 1; r < kRings; ++r) small_job(env, r, tag++);
  wait_for(env, [&] { return ring_idle(env, 1) && ring_idle(env, 2) && ring_idle(env, 3); }, kWaitLimit,
           "second jobs of the other rings");
  bench.step(2000);

  const uint32_t sq_head = head();
  const uint32_t cq_tail = env.apb.rd(reg::ring(full, SPB_RING_CQ_TAIL));
  const uint32_t status = env.apb.rd(reg::ring(full, SPB_RING_STATUS));
  const uint32_t accepted = env.apb.rd(SPB_ACCEPTED);
  const uint32_t completed = env.apb.rd(SPB_COMPLETED);
  const uint32_t in_flight = SPB_GET(env.apb.rd(SPB_STATUS), SPB_STATUS_IN_FLIGHT);
  std::printf("full ring: SQ_HEAD %u CQ_TAIL %u STATUS 0x%08x, ACCEPTED %u COMPLETED %u in flight %u\n", sq_head,
              cq_tail, status, accepted, completed, in_flight);
  const uint32_t others = uint32_t((other_jobs + 4) * (kRings - 1));
  if (sq_head != written + held) fail("full ring fetched %u descriptors, %u expected", sq_head, written + held);
  if (cq_tail != written) fail("full ring CQ_TAIL reads %u, %u records fit", cq_tail, written);
  if (env.sb.completed() != int(others + written))
    fail("%d records written, %u expected", env.sb.completed(), others + written);
  if (accepted != others + written + held) fail("ACCEPTED reads %u, %u expected", accepted, others + written + held);
  if (completed != others + written) fail("COMPLETED reads %u, %u expected", completed, others + written);
  if (in_flight != held) fail("STATUS reports %u jobs in flight, %u held by the full ring", in_flight, held);
  if (SPB_GET(status, SPB_RING_STATUS_HELD) != held)
    fail("full ring STATUS reads 0x%08x, %u held completions expected", status, held);
  if (status & (SPB_RING_STATUS_DESC_ERROR | SPB_RING_STATUS_CPL_ERROR | SPB_RING_STATUS_STOPPED))
    fail("full ring STATUS reads 0x%08x, no error expected", status);

  // Held records once each, in order, when software consumes again
  env.ring[full].consume = true;
  env.drain(kWaitLimit, "full ring after software consumes");
  for (int i = 0; i < 1000; ++i) {
    service(env);
    bench.step();
  }
  env.check_counters();
  check_seqs(env);
  std::printf("jobs %d, %llu cycles\n", env.sb.completed(), (unsigned long long)bench.cycle());
}

#endif
