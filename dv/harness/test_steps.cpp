// =============================================================================
// test_steps.cpp : waits shared by the top-level tests
// =============================================================================
#include "test_steps.h"

#include "regmap.h"
#include "tests.h"

namespace tb {

void service(Env& env) {
#if defined(SPB_BUILD_OFFLOAD)
  for (int r = 0; r < kRings; ++r) {
    Ring& g = env.ring[r];
    if (g.enabled && g.consume && g.cq_head != g.cq_next) {
      env.apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), g.cq_next);
      g.cq_head = g.cq_next;
    }
  }
#else
  (void)env;
#endif
}

void wait_for(Env& env, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = env.bench.cycle();
  while (!done()) {
    if (env.bench.cycle() - start > limit)
      fail("%s: not seen within %llu cycles", what.c_str(), (unsigned long long)limit);
    service(env);
    env.bench.step();
  }
}

bool completed(Env& env, int queue, int tag) {
  for (const auto& d : env.sb.done_log)
    if (d.queue == queue && d.tag == tag) return true;
  return false;
}

Expected& accepted_job(Env& env, int queue, int tag) {
  const uint64_t limit = 200000;
  wait_for(env, [&] { return env.sb.find(queue, tag) != nullptr || completed(env, queue, tag); }, limit,
           strf("acceptance of job tag 0x%04x", tag));
  Expected* e = env.sb.find(queue, tag);
  if (!e) fail("harness: job tag 0x%04x completed before its expected result was looked at", tag);
  return *e;
}

}  // namespace tb
