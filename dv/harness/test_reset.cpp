// =============================================================================
// test_reset.cpp : reset release, first-cycle accesses and reset under traffic
// =============================================================================
#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_source.h"
#endif

using namespace tb;

namespace {

void check_idle_registers(Env& env, const char* when) {
  Apb& apb = env.apb;
  const struct {
    uint32_t addr;
    const char* name;
    uint32_t value;
  } regs[] = {{SPB_CTRL, "CTRL", SPB_CTRL_ENABLE},
              {SPB_STATUS, "STATUS", SPB_STATUS_IDLE},
              {SPB_IRQ_STATUS, "IRQ_STATUS", 0},
              {SPB_IRQ_ENABLE, "IRQ_ENABLE", 0},
              {SPB_SHADOW_FREE, "SHADOW_FREE", 0},
              {SPB_VALIDATE_DONE, "VALIDATE_DONE", 0},
              {SPB_ACCEPTED, "ACCEPTED", 0},
              {SPB_COMPLETED, "COMPLETED", 0},
              {SPB_ERROR_INFO, "ERROR_INFO", 0}};
  for (const auto& r : regs) {
    const uint32_t got = apb.rd(r.addr);
    if (got != r.value) fail("%s: %s reads 0x%08x, 0x%08x expected", when, r.name, got, r.value);
  }
  for (int s = 0; s < kSlots; ++s) env.check_slot(s, strf("%s, slot %d", when, s));
}

// Asserts rst_n between the samples of the next cycle and its rising edge
void reset_mid_cycle(Bench& bench, Env& env, int low_cycles) {
  bench.before_next_edge([&bench] { bench.assert_reset(); });
  bench.step();
  bench.step(low_cycles);
  bench.release_reset();
  while (bench.in_reset()) bench.step();
  env.forget_state();
}

void small_jobs(Bench& bench, Env& env, int count, int tag_base) {
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  for (int i = 0; i < count; ++i) {
    const int rv = bench.range(0, 3);
    const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
    env.send(decode_job(prof, 0, rv, bench.range(0, 15), true, tag_base + i, clean_llr(prof, der, rv, info, 40)), 0);
  }
}

}  // namespace

SPB_TEST(reset_first_cycle, 4000000) {
  Env env(bench);
  Apb& apb = env.apb;
  Top& top = bench.top();

  // Reset alone, with an APB access and a burst beat offered all along
  bench.step(bench.range(2, 6));
  apb.start(false, SPB_ID, 0, true);
#if defined(SPB_BUILD_INLINE)
  bench.source().offer_in_reset = true;
  bench.source().traffic.valid_gap = 0;
  spb::Job probe;
  probe.slot = 0;
  probe.tag = 0x5A5A;
  probe.length = 16;
  probe.input.assign(16, 0x11);
  env.send(probe);
#endif
  bench.step(bench.range(3, 8));
  bench.release_reset();

  // Every interface takes a transfer offered in the first cycle after the
  // synchronized reset ends: APB and the burst input by the second cycle
  bool checked = false;
  bool checked_second = false;
  bench.add_monitor([&] {
    if (bench.second_cycle_out_of_reset() && !checked_second) {
      checked_second = true;
      if (!top.apb_pready) fail("APB access held across reset not completed in the second cycle after reset");
#if defined(SPB_BUILD_INLINE)
      if (!top.axis_in_tvalid) fail("harness: burst beat not offered in the second cycle after reset");
      if (!top.axis_in_tready) fail("burst header beat offered since the first cycle after reset: TREADY low in the second");
#endif
    }
    if (!bench.first_cycle_out_of_reset() || checked) return;
    checked = true;
    // An access held across reset is sampled in this cycle and completes in the next
    if (top.apb_pready) fail("APB access held across reset completed before the design sampled its setup phase");
#if defined(SPB_BUILD_INLINE)
    if (!top.axis_in_tvalid) fail("harness: burst beat not offered in the first cycle after reset");
#else
    if (!top.axi_rready) fail("first cycle after reset: RREADY low, a read response would not be accepted");
    if (!top.axi_bready) fail("first cycle after reset: BREADY low, a write response would not be accepted");
#endif
  });
  bench.step();
  if (!bench.in_reset()) fail("harness: out of reset one edge after rst_n rose");
  while (bench.in_reset()) bench.step();
  bench.step(2);
  if (!checked || !checked_second) fail("harness: the first two cycles after reset were not observed");
  if (apb.busy() || apb.last().error || apb.last().rdata != SPB_ID_VALUE)
    fail("APB read of ID held across reset, not done in the second cycle: busy %d error %d data 0x%08x", int(apb.busy()),
         int(apb.last().error), apb.last().rdata);
#if defined(SPB_BUILD_INLINE)
  bench.source().offer_in_reset = false;
  bench.source().traffic = Traffic();
#endif

  // The probe job, if taken, is lost in this reset
  reset_mid_cycle(bench, env, 3);
  check_idle_registers(env, "after reset");

  // Reset in the access phase of a register write: the write is lost
  apb.start(true, SPB_IRQ_ENABLE, SPB_IRQ_MASK_ALL, true);
  bench.step();
  reset_mid_cycle(bench, env, bench.range(1, 4));
  check_idle_registers(env, "after reset in an APB write");

  // Reset in the wait states of an EDGE_DATA access
  env.slot_write(1, SPB_SLOT_EDGE_PTR, 5);
  apb.start(true, reg::slot(1, SPB_SLOT_EDGE_DATA), 0x12345, true);
  bench.step(2);
  reset_mid_cycle(bench, env, bench.range(1, 4));
  check_idle_registers(env, "after reset in an EDGE_DATA write");

  // Reset in a validation of the largest table
  env.write_profile(2, case_profile("gf64_n682_w4"));
  env.slot_write(2, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  bench.step(bench.range(5, 60));
  if (apb.rd(SPB_VALIDATE_DONE) & 4) fail("validation of 2,728 edges ended too early to be cut by reset");
  reset_mid_cycle(bench, env, bench.range(1, 4));
  check_idle_registers(env, "after reset in a validation");

  // Normal operation afterwards
  env.load(2, case_profile("small64"));
  env.clear_w1c();

  // Reset with jobs in flight; they are lost without completions
  env.load(0, case_profile("small64"));
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 5);
  small_jobs(bench, env, 6, 0x200);
  {
    const uint64_t start = bench.cycle();
    while (env.sb.accepted() < 2 || env.sb.completed() < 1) {
      if (bench.cycle() - start > env.job_limit)
        fail("reset under traffic: job not accepted and completed within %llu cycles",
             (unsigned long long)env.job_limit);
      bench.step();
    }
  }
  reset_mid_cycle(bench, env, bench.range(1, 6));
  check_idle_registers(env, "after reset with jobs in flight");

  // Jobs run normally after a reset under traffic
  env.load(0, case_profile("small64"));
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 5);
  small_jobs(bench, env, 4, 0x300);
  env.drain(env.job_limit, "jobs after reset under traffic");
  env.check_counters();
}

// An access on every input port in the first cycle after a reset alone: an
// APB setup phase completes in the second cycle with no wait state, a burst
// beat offered in the first cycle is taken in the second and its job ends as
// BAD_PROFILE with cause NOT_COMMITTED, and the AXI response channels are
// ready. Once with a read and once with a write.
SPB_TEST(reset_first_access, 3000000) {
  Env env(bench);
  Apb& apb = env.apb;
  Top& top = bench.top();
  bench.reset(bench.range(2, 8));

  // First and second cycle after each reset
  const uint32_t irq_enable = 1u << SPB_IRQ_COMPLETION | 1u << SPB_IRQ_VALIDATE_DONE;
  uint64_t first = ~0ull;
  bool write = false;
  bool seen_first = false;
  bool seen_second = false;
  bench.add_monitor([&] {
    if (bench.cycle() == first) {
      seen_first = true;
      if (!top.apb_psel || top.apb_penable) fail("harness: APB setup phase not driven in the first cycle");
#if defined(SPB_BUILD_OFFLOAD)
      if (!top.axi_rready) fail("first cycle after reset: RREADY low, a read response would not be taken");
      if (!top.axi_bready) fail("first cycle after reset: BREADY low, a write response would not be taken");
      if (top.axi_arvalid || top.axi_awvalid || top.axi_wvalid)
        fail("first cycle after reset: an AXI request is issued with no job");
#else
      if (!top.axis_in_tvalid) fail("harness: burst beat not offered in the first cycle after reset");
      if (top.axis_in_tready) fail("first cycle after reset: TREADY high, the specification raises it in the second");
      if (top.axis_out_tvalid) fail("first cycle after reset: an output packet with no job");
#endif
    } else if (bench.cycle() == first + 1) {
      seen_second = true;
      if (!top.apb_pready) fail("APB %s set up in the first cycle after reset not completed in the second",
                                write ? "write" : "read");
#if defined(SPB_BUILD_INLINE)
      if (!top.axis_in_tready) fail("burst beat offered since the first cycle after reset: TREADY low in the second");
#endif
    }
  });

  for (int round = 0; round < 2; ++round) {
    write = round == 1;
    reset_mid_cycle(bench, env, bench.range(1, 6));
    if (!bench.first_cycle_out_of_reset()) fail("harness: not in the first cycle after reset");
    first = bench.cycle();
    seen_first = false;
    seen_second = false;
    apb.start(write, write ? SPB_IRQ_ENABLE : SPB_ID, irq_enable, true);

#if defined(SPB_BUILD_INLINE)
    bench.source().traffic.valid_gap = 0;
    spb::Job probe;
    probe.slot = bench.range(0, 7);
    probe.tag = 0x1E00 + round;
    probe.rv = bench.range(0, 3);
    probe.harq = bench.range(0, 15);
    probe.length = bench.range(1, 40);
    probe.input.resize(size_t(probe.length));
    for (auto& x : probe.input) x = uint8_t(bench.rand32());
    env.send(probe);
#endif

    bench.step(3);
    if (!seen_first || !seen_second) fail("harness: the first two cycles after reset were not observed");
    if (apb.busy() || apb.last().error || apb.last().waits != 0 || apb.last().done_cycle != first + 1)
      fail("APB %s of the first cycle: busy %d error %d waits %d, done at cycle %llu, cycle %llu expected",
           write ? "write" : "read", int(apb.busy()), int(apb.last().error), apb.last().waits,
           (unsigned long long)apb.last().done_cycle, (unsigned long long)(first + 1));
    if (!write && apb.last().rdata != SPB_ID_VALUE)
      fail("APB read of ID in the first cycle after reset returned 0x%08x", apb.last().rdata);
    if (write && apb.rd(SPB_IRQ_ENABLE) != irq_enable)
      fail("IRQ_ENABLE written in the first cycle after reset reads 0x%08x, 0x%08x expected", apb.rd(SPB_IRQ_ENABLE),
           irq_enable);

    // The probe burst completes on its uncommitted slot
#if defined(SPB_BUILD_INLINE)
    const int bad_before = env.sb.by_status[spb::ST_BAD_PROFILE];
    env.drain(env.job_limit, "burst of the first cycle after reset");
    const int bad = env.sb.by_status[spb::ST_BAD_PROFILE] - bad_before;
    if (env.sb.completed() != 1 || bad != 1)
      fail("burst of the first cycle after reset: %d jobs completed, %d BAD_PROFILE", env.sb.completed(), bad);
    bench.source().traffic = Traffic();
#endif
    env.check_counters();
    if (write) apb.wr(SPB_IRQ_ENABLE, 0);
  }

  // Jobs run normally afterwards
  env.load(0, case_profile("small64"));
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 5);
  small_jobs(bench, env, 3, 0x400);
  env.drain(env.job_limit, "jobs after the first-cycle accesses");
  env.check_counters();
}
