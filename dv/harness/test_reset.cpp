// =============================================================================
// test_reset.cpp : reset release, first-cycle accesses and reset under traffic
// =============================================================================
#include <cstdio>
#include <functional>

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

// Asserts rst_n between the samples of the next cycle and its rising edge.
// in_reset runs once rst_n is low.
void reset_mid_cycle(Bench& bench, Env& env, int low_cycles, const std::function<void()>& in_reset = nullptr) {
  bench.before_next_edge([&bench] { bench.assert_reset(); });
  bench.step();
  if (in_reset) in_reset();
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

// -----------------------------------------------------------------------------
// First access after a reset that cuts traffic
// -----------------------------------------------------------------------------
// Each round runs jobs of a short and a long code and resets the block at a
// chosen point of their transfers. In the first cycle after the reset an APB
// setup phase is driven, and it must complete in the second with no wait
// state. Inline offers a new burst's header beat from the first cycle, which
// must be taken in the second and complete as BAD_PROFILE with cause
// NOT_COMMITTED, with no packet or beat left from the cut jobs. Offload offers
// AR, AW and W ready from the first cycle. RREADY and BREADY must be high in
// every cycle with nothing outstanding, and no request may be issued before
// the next doorbell. Jobs then run normally.
namespace {

enum class Cut { READ_DATA, WRITE_RESPONSE, W_BEAT, MID_BURST, MID_PACKET, ANY };

const char* cut_name(Cut cut) {
  switch (cut) {
    case Cut::READ_DATA: return "reads waiting for data";
    case Cut::WRITE_RESPONSE: return "writes waiting for their responses";
    case Cut::W_BEAT: return "a W beat offered and not taken";
    case Cut::MID_BURST: return "a burst in the middle of its beats";
    case Cut::MID_PACKET: return "an output packet in the middle of its beats";
    case Cut::ANY: return "a random point";
  }
  return "";
}

void cut_jobs(Bench& bench, Env& env, int count, int tag_base) {
  for (int i = 0; i < count; ++i) {
    const int slot = i % 2;
    const spb::Profile& prof = case_profile(slot ? "testcode" : "small64");
    const spb::Derived der = spb::validate(prof);
    const int rv = bench.range(0, 3);
    const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
    env.send(decode_job(prof, slot, rv, i % 16, true, tag_base + i, clean_llr(prof, der, rv, info, 40)), 0);
  }
}

void start_cut_traffic(Bench& bench, Env& env) {
  env.load(0, case_profile("small64"));
  env.load(1, case_profile("testcode"));
  env.clear_w1c();
  env.enable();
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(0, 4, 5, bench.range(0, 3));
#else
  (void)bench;
#endif
}

}  // namespace

SPB_TEST(reset_cut_first_access, 6000000) {
  Env env(bench);
  Apb& apb = env.apb;
  Top& top = bench.top();
  bench.reset(bench.range(2, 8));

  // Transfers open at the design's ports, counted from its handshakes
  int reads_open = 0;
  int writes_open = 0;
  bool w_waiting = false;
  bool in_burst = false;
  bench.add_monitor([&] {
    if (bench.in_reset()) return;
#if defined(SPB_BUILD_OFFLOAD)
    if (top.axi_arvalid && top.axi_arready) ++reads_open;
    if (top.axi_rvalid && top.axi_rready && top.axi_rlast) --reads_open;
    if (top.axi_awvalid && top.axi_awready) ++writes_open;
    if (top.axi_bvalid && top.axi_bready) --writes_open;
    w_waiting = top.axi_wvalid && !top.axi_wready;
#else
    if (top.axis_in_tvalid && top.axis_in_tready) in_burst = !top.axis_in_tlast;
#endif
  });

  // First and second cycle after each reset, and the ports until the next
  // doorbell (Offload)
  const uint32_t irq_enable = 1u << SPB_IRQ_COMPLETION | 1u << SPB_IRQ_SHADOW_FREE;
  uint64_t first = ~0ull;
  bool write = false;
  bool seen_first = false;
  bool seen_second = false;
  bool quiet = false;
  bench.add_monitor([&] {
    if (bench.in_reset()) return;
    if (bench.cycle() == first) {
      seen_first = true;
      if (!top.apb_psel || top.apb_penable) fail("harness: APB setup phase not driven in the first cycle");
#if defined(SPB_BUILD_INLINE)
      if (!top.axis_in_tvalid) fail("harness: burst beat not offered in the first cycle after reset");
      if (top.axis_in_tready) fail("first cycle after a cut reset: TREADY high, the specification raises it in the second");
      if (top.axis_out_tvalid) fail("first cycle after a cut reset: output beat offered, no job has been accepted");
#endif
    } else if (bench.cycle() == first + 1) {
      seen_second = true;
      if (!top.apb_pready)
        fail("APB %s set up in the first cycle after a cut reset not completed in the second", write ? "write" : "read");
#if defined(SPB_BUILD_INLINE)
      if (!top.axis_in_tready) fail("burst beat offered since the first cycle after a cut reset: TREADY low in the second");
#endif
    }
#if defined(SPB_BUILD_OFFLOAD)
    if (!quiet) return;
    const uint64_t after = bench.cycle() - first + 1;
    if (!top.axi_rready)
      fail("cycle %llu after a cut reset: RREADY low with nothing outstanding", (unsigned long long)after);
    if (!top.axi_bready)
      fail("cycle %llu after a cut reset: BREADY low with nothing outstanding", (unsigned long long)after);
    if (top.axi_arvalid || top.axi_awvalid || top.axi_wvalid)
      fail("cycle %llu after a cut reset: AXI request before any doorbell (ARVALID %d AWVALID %d WVALID %d, address "
           "0x%010llx)",
           (unsigned long long)after, int(top.axi_arvalid), int(top.axi_awvalid), int(top.axi_wvalid),
           (unsigned long long)(top.axi_arvalid ? top.axi_araddr : top.axi_awaddr));
#endif
  });

#if defined(SPB_BUILD_OFFLOAD)
  const Cut cuts[] = {Cut::READ_DATA, Cut::WRITE_RESPONSE, Cut::W_BEAT, Cut::ANY};
  auto& mem = bench.mem();
#else
  const Cut cuts[] = {Cut::MID_BURST, Cut::MID_PACKET, Cut::MID_BURST, Cut::ANY};
#endif
  start_cut_traffic(bench, env);
  int round = 0;
  for (Cut cut : cuts) {
    write = round % 2 == 1;
#if defined(SPB_BUILD_OFFLOAD)
    mem.traffic.valid_gap = bench.range(0, 30);
    mem.traffic.ready_stall = cut == Cut::W_BEAT ? 80 : bench.range(0, 30);
    mem.max_latency = bench.range(0, 20);
#else
    bench.source().traffic.valid_gap = bench.range(0, 40);
    bench.sink().traffic.ready_stall = cut == Cut::MID_PACKET ? 80 : bench.range(0, 40);
#endif
    const int done_before = env.sb.completed();
    cut_jobs(bench, env, 8, 0x7000 + 0x100 * round);

    // Run until a job of this round has completed, then up to the chosen point
    auto jobs_left = [&] {
#if defined(SPB_BUILD_INLINE)
      return int(env.sb.outstanding() + bench.source().queued());
#else
      return int(env.sb.outstanding());
#endif
    };
    const uint64_t start = bench.cycle();
    auto run_until = [&](const std::function<bool()>& reached, const char* what) {
      while (!reached()) {
        if (bench.cycle() - start > env.job_limit)
          fail("harness: round %d did not reach %s within %llu cycles", round, what, (unsigned long long)env.job_limit);
        bench.step();
      }
    };
    run_until([&] { return env.sb.completed() > done_before; }, "a completed job");
#if defined(SPB_BUILD_OFFLOAD)
    if (cut == Cut::READ_DATA) mem.hold_reads(true);
    if (cut == Cut::WRITE_RESPONSE) mem.hold_writes(true);
#endif
    switch (cut) {
      case Cut::READ_DATA: run_until([&] { return reads_open > 0; }, cut_name(cut)); break;
      case Cut::WRITE_RESPONSE: run_until([&] { return writes_open > 0; }, cut_name(cut)); break;
      case Cut::W_BEAT: run_until([&] { return w_waiting; }, cut_name(cut)); break;
      case Cut::MID_BURST: run_until([&] { return in_burst; }, cut_name(cut)); break;
#if defined(SPB_BUILD_INLINE)
      case Cut::MID_PACKET: run_until([&] { return bench.sink().mid_packet(); }, cut_name(cut)); break;
#endif
      default:
        for (int i = bench.range(0, 2000); i > 0 && jobs_left() > 1; --i) bench.step();
        break;
    }
    if (jobs_left() == 0) fail("harness: round %d reached %s with no job in flight", round, cut_name(cut));
    std::printf("round %d: reset with %s, %d of the round's jobs completed", round, cut_name(cut),
                env.sb.completed() - done_before);
    if (kOffload) std::printf(", %d reads and %d writes open", reads_open, writes_open);
    std::printf("\n");

    reset_mid_cycle(bench, env, bench.range(1, 6), [&] {
#if defined(SPB_BUILD_OFFLOAD)
      mem.hold_reads(false);
      mem.hold_writes(false);
      mem.traffic.ready_stall = 0;
      mem.traffic.valid_gap = 0;
#else
      bench.source().traffic.valid_gap = 0;
      bench.sink().traffic = Traffic();
#endif
    });
    reads_open = writes_open = 0;
    w_waiting = in_burst = false;
    if (!bench.first_cycle_out_of_reset()) fail("harness: not in the first cycle after reset");
    first = bench.cycle();
    seen_first = seen_second = false;
    quiet = kOffload;
    apb.start(write, write ? SPB_IRQ_ENABLE : SPB_ID, irq_enable, true);
#if defined(SPB_BUILD_INLINE)
    const auto before = env.sb.by_status;
    spb::Job probe;
    probe.slot = bench.range(0, 7);
    probe.tag = 0x1F00 + round;
    probe.rv = bench.range(0, 3);
    probe.harq = bench.range(0, 15);
    probe.length = bench.range(1, 300);
    probe.input.resize(size_t(probe.length));
    for (auto& x : probe.input) x = uint8_t(bench.rand32());
    env.send(probe);
#endif

    bench.step(3);
    if (!seen_first || !seen_second) fail("harness: the first two cycles after reset were not observed");
    if (apb.busy() || apb.last().error || apb.last().waits != 0 || apb.last().done_cycle != first + 1)
      fail("APB %s of the first cycle after a cut reset: busy %d error %d waits %d, done at cycle %llu, cycle %llu "
           "expected",
           write ? "write" : "read", int(apb.busy()), int(apb.last().error), apb.last().waits,
           (unsigned long long)apb.last().done_cycle, (unsigned long long)(first + 1));
    if (!write && apb.last().rdata != SPB_ID_VALUE)
      fail("APB read of ID in the first cycle after a cut reset returned 0x%08x", apb.last().rdata);
    if (write && apb.rd(SPB_IRQ_ENABLE) != irq_enable)
      fail("IRQ_ENABLE written in the first cycle after a cut reset reads 0x%08x, 0x%08x expected",
           apb.rd(SPB_IRQ_ENABLE), irq_enable);
    if (write) apb.wr(SPB_IRQ_ENABLE, 0);

#if defined(SPB_BUILD_INLINE)
    // The probe is the only job after the reset
    env.drain(env.job_limit, "burst of the first cycle after a cut reset");
    const int bad = env.sb.by_status[spb::ST_BAD_PROFILE] - before[spb::ST_BAD_PROFILE];
    if (env.sb.completed() != 1 || bad != 1)
      fail("burst of the first cycle after a cut reset: %d jobs completed, %d BAD_PROFILE (converged %d failed %d "
           "aborted %d)",
           env.sb.completed(), bad, env.sb.by_status[0] - before[0], env.sb.by_status[1] - before[1],
           env.sb.by_status[2] - before[2]);
#else
    // Nothing moves on AXI while software sets up a ring
    bench.step(bench.range(0, 200));
    check_idle_registers(env, "after a cut reset");
#endif
    env.check_counters();

    // Jobs run normally afterwards
    start_cut_traffic(bench, env);
    quiet = false;
    cut_jobs(bench, env, 3, 0x7080 + 0x100 * round);
    env.drain(env.job_limit, strf("jobs after the reset with %s", cut_name(cut)));
    env.check_counters();
    ++round;
  }
}
