// =============================================================================
// test_job_faults.cpp : held HARQ tags and idle status at a disable
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_mem.h"
#include "env.h"
#include "prof_monitor.h"
#include "regmap.h"
#include "test_steps.h"
#include "tests.h"

using namespace tb;

namespace {

constexpr uint64_t kWaitLimit = 400000;

}  // namespace

// -----------------------------------------------------------------------------
// HARQ hold tag across 256 commits
// -----------------------------------------------------------------------------
// The job's copy goes back when decoding ends, while the process stays held
// until the write-back response. 256 commits in that time bring the slot back
// to the job's generation, so the buffer must not combine with a later
// retransmission. The slot model follows the releases seen at the profile
// manager, because the commits come before the job's completion.
SPB_TEST(harq_hold_commits, 4000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  auto& mem = bench.mem();
  const int slot = 0;
  const int proc = 3;
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);

  // Both copies GOOD, so commits follow each other without a validation
  env.load(slot, prof);
  env.write_profile(slot, prof);
  if (env.validate(slot) != spb::PROF_OK) fail("slot %d: validation of the second copy failed", slot);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 4, 4, 0);

  int releases = 0;
  profile_monitor().on_release = [&](int copy) {
    spb::SlotModel& model = env.slot[copy >> 1];
    if (model.refcnt(copy & 1) <= 0) fail("slot %d copy %d released with no reference open", copy >> 1, copy & 1);
    model.release(copy & 1);
    if (model.take_shadow_free()) {
      env.shadow_free_expect |= 1u << (copy >> 1);
      env.irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
    }
    ++releases;
  };
  env.sb.on_complete = [&](const Expected&) { env.irq_expect |= 1u << SPB_IRQ_COMPLETION; };

  // First transmission with its write-back response held
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(prof));
  const int tag = bench.range(0, 0xF000);
  bool gate = true;
  uint64_t harq = 0;
  mem.write_gate = [&](uint64_t lo, uint64_t) { return gate && lo >= harq && lo < harq + 4096; };
  env.send(decode_job(prof, slot, 0, proc, true, tag, clean_llr(prof, der, 0, info, 40)), 0);
  harq = env.sb.find(0, tag)->harq_addr;
  wait_for(env, [&] { return releases == 1 && mem.writes_pending(harq, harq + 4096); }, kWaitLimit,
           "copy release with the write-back outstanding");
  const int gen_before = env.slot[slot].gen();

  for (int i = 0; i < 256; ++i) env.commit(slot);
  env.check_slot(slot, "256 commits");
  if (env.slot[slot].gen() != gen_before) fail("harness: generation %d after 256 commits, %d before",
                                               env.slot[slot].gen(), gen_before);
  if (!mem.writes_pending(harq, harq + 4096)) fail("harness: write-back response not held across the commits");
  gate = false;
  env.drain(kWaitLimit, "first transmission");

  // Retransmission under the same slot and generation
  env.send(decode_job(prof, slot, 1, proc, false, tag + 1, clean_llr(prof, der, 1, info, 12)), 0);
  env.drain(kWaitLimit, "retransmission");
  env.check_counters();
  std::printf("generation %d, %d releases, harq_erased %d (1 expected)\n", gen_before, releases,
              env.sb.harq_erased);
  if (env.sb.harq_erased != 1) fail("harness: %d erased buffers in the model, 1 expected", env.sb.harq_erased);
}

// -----------------------------------------------------------------------------
// STATUS.IDLE around a descriptor fetch
// -----------------------------------------------------------------------------
// Whenever STATUS.IDLE reads 1, nothing may be outstanding on AXI and no read
// may follow, because software would reset the block. The first rounds read
// STATUS right after a doorbell and right after CTRL.ENABLE is cleared. The
// later rounds make ring 1's descriptor fetch fail while ring 0 waits, so the
// fetcher picks ring 0 at once, and clear CTRL.ENABLE at a swept offset from
// the failed fetch's last beat, which puts the pick into the cycle of the
// CTRL write at one of the offsets.
SPB_TEST(status_idle_disable, 4000000) {
  Env env(bench);
  bench.reset(4);
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.min_latency = 20;
  mem.max_latency = 0;
  bench.apb().set_max_gap(0);
  const int slot = 0;
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  env.load(slot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 4, 4, 0);
  env.setup_ring(1, 4, 4, 0);
  env.sb.exact_seq = false;
  int tag = 0x4000;
  int proc = 0;
  auto send = [&](int ring) {
    const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
    const int rv = bench.range(0, 3);
    env.send(decode_job(prof, slot, rv, proc++ % 16, true, tag++, clean_llr(prof, der, rv, info, 40)), ring);
  };

  // IDLE read 1 at the given point: nothing on AXI now and no read later
  int idle_reads = 0;
  auto check_idle = [&](uint32_t status, const std::string& where) {
    if (!(status & SPB_STATUS_IDLE)) return false;
    ++idle_reads;
    const uint64_t bursts = mem.read_bursts;
    if (!mem.idle()) fail("%s: STATUS.IDLE read 1 with AXI transfers outstanding", where.c_str());
    bench.step(200);
    if (mem.read_bursts != bursts || !mem.idle())
      fail("%s: a read started after STATUS.IDLE read 1 (%llu read bursts at the read, %llu now)", where.c_str(),
           (unsigned long long)bursts, (unsigned long long)mem.read_bursts);
    return true;
  };
  auto wait_idle = [&](const std::string& where) {
    wait_for(env, [&] { return (env.apb.rd(SPB_STATUS) & SPB_STATUS_IDLE) != 0; }, kWaitLimit,
             where + ": STATUS.IDLE after CTRL.ENABLE was cleared");
    check_idle(SPB_STATUS_IDLE, where);
  };

  // Doorbell, then STATUS at once
  for (int round = 0; round < 4; ++round) {
    send(0);
    check_idle(env.apb.rd(SPB_STATUS), strf("doorbell round %d", round));
    env.drain(kWaitLimit, strf("doorbell round %d", round));
  }

  // Doorbell, CTRL.ENABLE cleared a few cycles later, then STATUS at once
  for (int round = 0; round < 16; ++round) {
    const std::string where = strf("disable round %d", round);
    send(0);
    bench.step(round % 8);
    env.enable(false);
    if (!check_idle(env.apb.rd(SPB_STATUS), where)) wait_idle(where);
    env.enable(true);
    env.drain(kWaitLimit, where);
  }

  // Failed fetch on ring 1, ring 0 picked next, CTRL.ENABLE cleared around the pick
  bool desc_done = false;
  uint64_t bad_lo = 0;
  auto prior = mem.on_read_done;
  mem.on_read_done = [&, prior](uint64_t addr, int beats, int resp) {
    if (prior) prior(addr, beats, resp);
    if (addr >= bad_lo && addr < bad_lo + SPB_DESC_BYTES) desc_done = true;
  };
  for (int offset = 0; offset < 16; ++offset) {
    const std::string where = strf("fetch error, offset %d", offset);
    Ring& bad = env.ring[1];
    bad_lo = bad.sq_base + uint64_t(SPB_DESC_BYTES) * bad.sq_tail;
    mem.add_error({false, bad_lo, bad_lo + SPB_DESC_BYTES, -1, kAxiRespSlverr, 1});
    desc_done = false;
    send(1);
    send(0);
    wait_for(env, [&] { return desc_done; }, kWaitLimit, where + ": failed descriptor read");
    bench.step(offset);
    env.enable(false);
    if (!check_idle(env.apb.rd(SPB_STATUS), where)) wait_idle(where);
    env.apb.wr(reg::ring(1, SPB_RING_STATUS), SPB_RING_STATUS_DESC_ERROR);
    env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_DESC_ERROR);
    env.enable(true);
    env.drain(kWaitLimit, where);
  }
  env.check_counters();
  std::printf("%d jobs, STATUS.IDLE read 1 and checked %d times\n", env.sb.completed(), idle_reads);
}

#endif
