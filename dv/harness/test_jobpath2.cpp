// =============================================================================
// test_jobpath2.cpp : HARQ tags under held writes, aborts in write-back
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_mem.h"
#include "env.h"
#include "regmap.h"
#include "test_steps.h"
#include "tests.h"

using namespace tb;

namespace {

constexpr int kRing = 0;
constexpr uint64_t kWaitLimit = 400000;
constexpr uint64_t kHarqBytes = 4096;
constexpr uint64_t kOutBytes = 512;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
bool completed(Env& env, int tag) {
  for (const auto& d : env.sb.done_log)
    if (d.queue == kRing && d.tag == tag) return true;
  return false;
}

Expected& outstanding(Env& env, int tag) {
  Expected* e = env.sb.find(kRing, tag);
  if (!e) fail("harness: job tag 0x%04x is not outstanding", tag);
  return *e;
}

spb::Job clean_job(Bench& bench, const spb::Profile& prof, int slot, int rv, int harq, bool new_data, int tag) {
  const spb::Derived der = spb::validate(prof);
  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  return decode_job(prof, slot, rv, harq, new_data, tag, clean_llr(prof, der, rv, info, 40));
}

// Write responses of bursts on one buffer held on request
struct WriteHold {
  bool on = false;
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool held = false;   // a response was held
};

void install(Bench& bench, WriteHold& hold) {
  bench.mem().write_gate = [&hold](uint64_t lo, uint64_t hi) {
    const bool gated = hold.on && lo < hold.hi && hi > hold.lo;
    hold.held = hold.held || gated;
    return gated;
  };
}

}  // namespace

// -----------------------------------------------------------------------------
// HARQ tag wraps while the write-back response is held
// -----------------------------------------------------------------------------
// A job on slot 0 at generation 5 converges in one iteration and gives its
// copy back at the end of decoding, while the memory holds the response of
// its HARQ write-back. Software then commits the slot 256 times, so the slot
// is back at generation 5 under a later commit. The buffer was written under
// the earlier commit, so a retransmission after the release must combine with
// an erased buffer (Interface Specification, Section 5.3). A process written
// after the commits still combines.
SPB_TEST(harq_tag_commits, 4000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  const int slot = 0;
  const int proc = 3;
  const int fresh_proc = 9;
  const int start_gen = 5;
  const spb::Profile& prof = case_profile("small64");
  WriteHold hold;
  install(bench, hold);

  // Both copies good, the slot at generation 5
  env.load(slot, prof);
  env.write_profile(slot, prof);
  const int cause = env.validate(slot);
  if (cause != spb::PROF_OK) fail("slot %d: validation of the second copy reports cause %d", slot, cause);
  while (env.slot[slot].gen() != start_gen) env.commit(slot);
  env.clear_w1c();
  env.enable();
  env.setup_ring(kRing, 4, 4, 0);

  // Job with its HARQ write responses held. RV 3 punctures nothing, so a
  // clean frame converges in the first iteration.
  const int tag = 0x3500;
  hold.on = true;
  env.send(clean_job(bench, prof, slot, 3, proc, true, tag), kRing);
  const Expected& e = outstanding(env, tag);
  if (e.cpl.status != spb::ST_CONVERGED || e.cpl.iters != 1)
    fail("harness: the model gives %s after %d iterations, convergence in one expected",
         spb::status_name(e.cpl.status), e.cpl.iters);
  if (e.cpl.gen != start_gen) fail("harness: job accepted at generation %d, %d expected", e.cpl.gen, start_gen);
  const int copy = e.copy;
  hold.lo = e.harq_addr;
  hold.hi = e.harq_addr + kHarqBytes;

  // The copy comes back at the end of decoding
  const uint64_t sent = bench.cycle();
  wait_for(env,
           [&] { return hold.held && (env.apb.rd(reg::slot(slot, SPB_SLOT_REFCNT)) & 0xFFFFu) == 0; },
           kWaitLimit, "copy reference returned with the HARQ write response held");
  if (completed(env, tag)) fail("job tag 0x%04x completed while its HARQ write response was held", tag);
  std::printf("copy reference back %llu cycles after submission, HARQ write response held\n",
              (unsigned long long)(bench.cycle() - sent));

  // The model gives the reference back now, not at the completion
  env.slot[slot].release(copy);
  if (env.slot[slot].take_shadow_free()) {
    env.shadow_free_expect |= 1u << slot;
    env.irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
  }
  auto prior = env.sb.on_complete;
  env.sb.on_complete = [&env, prior, tag](const Expected& done) {
    if (done.queue == kRing && done.job.tag == tag) {
      env.irq_expect |= 1u << SPB_IRQ_COMPLETION;
      return;
    }
    if (prior) prior(done);
  };

  // 256 commits back to the job's generation
  const uint64_t commits_start = bench.cycle();
  for (int i = 0; i < 256; ++i) env.commit(slot);
  if (int(env.slot[slot].gen()) != start_gen)
    fail("harness: generation %d after 256 commits, %d expected", env.slot[slot].gen(), start_gen);
  env.check_slot(slot, "256 commits");
  if (completed(env, tag)) fail("job tag 0x%04x completed while its HARQ write response was held", tag);
  std::printf("256 commits in %llu cycles with the response held\n",
              (unsigned long long)(bench.cycle() - commits_start));

  // Release, then a fresh process and the two retransmissions
  hold.on = false;
  wait_for(env, [&] { return completed(env, tag); }, kWaitLimit, "completion after the write response is released");
  env.send(clean_job(bench, prof, slot, 3, fresh_proc, true, tag + 1), kRing);
  env.drain(env.job_limit, "fresh transmission");
  env.send(clean_job(bench, prof, slot, 2, proc, false, tag + 2), kRing);
  if (!outstanding(env, tag + 2).cpl.harq_erased)
    fail("harness: the retransmission under the wrapped tag combines with a valid buffer in the model");
  env.send(clean_job(bench, prof, slot, 1, fresh_proc, false, tag + 3), kRing);
  if (outstanding(env, tag + 3).cpl.harq_erased)
    fail("harness: the retransmission on the fresh process sees an erased buffer in the model");
  env.drain(env.job_limit, "retransmissions");
  env.check_counters();
  std::printf("4 jobs, harq_erased %d (1 expected)\n", env.sb.harq_erased);
}

// -----------------------------------------------------------------------------
// Abort while the output writes wait for their responses
// -----------------------------------------------------------------------------
// The record of a job is written only after its data writes have their
// responses, so its status is not yet fixed and an abort in that window
// completes it as ABORTED with cause SW_ABORT and no iterations. The HARQ
// write-back is done and the lock gone by then, so the process keeps the
// job's combined buffer and a retransmission combines with it (Interface
// Specification, Sections 4.2 and 5.4). Each round aborts at another point
// of the window.
SPB_TEST(abort_wb_data, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.apb().set_max_gap(bench.range(0, 3));
  const int slot = 0;
  const spb::Profile& prof = case_profile("small64");
  env.load(slot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(kRing, 4, 4, 0);
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 10;
  mem.traffic.ready_stall = 10;
  mem.max_latency = 10;
  WriteHold hold;
  install(bench, hold);

  bool output_aw = false;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&](uint64_t addr, int beats) {
    if (hold.on && addr >= hold.lo && addr < hold.hi) output_aw = true;
    env_aw(addr, beats);
  };

  const int rounds = 4;
  for (int round = 0; round < rounds; ++round) {
    const int proc = 4 + round;
    const int tag = 0x4100 + 0x10 * round;
    output_aw = false;
    hold.held = false;
    hold.on = true;
    env.send(clean_job(bench, prof, slot, bench.range(0, 3), proc, true, tag), kRing);
    const Expected& e = outstanding(env, tag);
    if (e.cpl.status != spb::ST_CONVERGED) fail("harness: job tag 0x%04x does not converge in the model", tag);
    hold.lo = e.out_addr;
    hold.hi = e.out_addr + kOutBytes;

    // Abort at the output AW, a few cycles on, or once the beats are written
    wait_for(env, [&] { return output_aw; }, kWaitLimit, strf("output write of job tag 0x%04x", tag));
    static const int delay_lo[rounds] = {0, 1, 20, 100};
    static const int delay_hi[rounds] = {0, 8, 60, 300};
    bench.step(bench.range(delay_lo[round], delay_hi[round]));
    if (completed(env, tag)) fail("job tag 0x%04x completed with its output write response held", tag);
    env.apb.wr(SPB_ABORT, SPB_ABORT_GO | SPB_SET(SPB_ABORT_RING, kRing) | SPB_SET(SPB_ABORT_TAG, tag));
    Expected& aborted = outstanding(env, tag);
    spb::CopyView view;
    view.gen = aborted.cpl.gen;
    aborted.cpl = spb::aborted_job(aborted.job, view, spb::CAUSE_SW_ABORT);

    bench.step(bench.range(20, 200));
    const uint32_t status = env.apb.rd(SPB_STATUS);
    if (status & SPB_STATUS_IDLE) fail("round %d: STATUS.IDLE set with an output write response owed", round);
    if (completed(env, tag)) fail("job tag 0x%04x aborted in its output write completed before the response", tag);
    if (!hold.held) fail("harness: no output write response of job tag 0x%04x was held", tag);
    hold.on = false;
    wait_for(env, [&] { return completed(env, tag); }, kWaitLimit,
             strf("completion of job tag 0x%04x aborted in its output write", tag));

    // The process keeps the aborted job's buffer
    env.send(clean_job(bench, prof, slot, bench.range(0, 3), proc, false, tag + 1), kRing);
    if (outstanding(env, tag + 1).cpl.harq_erased)
      fail("harness: the retransmission after the abort sees an erased buffer in the model");
    env.drain(env.job_limit, strf("retransmission after round %d", round));
    std::printf("round %d: job tag 0x%04x aborted with its output write response held\n", round, tag);
  }

  const uint32_t error_info = env.apb.rd(SPB_ERROR_INFO);
  if (error_info != 0) fail("ERROR_INFO reads 0x%08x after aborts alone", error_info);
  env.check_counters();
  const uint32_t irq = env.apb.rd(SPB_IRQ_STATUS);
  if (irq >> SPB_IRQ_DATA_ERROR & 1) fail("IRQ_STATUS reads 0x%08x, DATA_ERROR set after aborts alone", irq);
}

// -----------------------------------------------------------------------------
// STATUS.IDLE around descriptor fetches
// -----------------------------------------------------------------------------
// STATUS.IDLE reads 1 only when, one cycle before the read, no job was in
// flight and no transfer was under way or owed on AXI, a descriptor fetch
// waiting to be issued included (Interface Specification, Section 3.1). So a
// read of IDLE = 1 must find no AXI channel busy in the cycle before it, no
// job accepted and not completed, and no AR or AW after it until software
// writes a register again. STATUS is read back to back after each doorbell,
// first with CTRL.ENABLE cleared a few cycles after the doorbell, where the
// fetch may or may not start, then with it cleared while several descriptors
// wait, then with acceptance on.
SPB_TEST(status_idle_fetch, 4000000) {
  Env env(bench);
  bench.reset(4);
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.max_latency = 4;
  bench.apb().set_max_gap(0);
  const int slot = 0;
  const spb::Profile& prof = case_profile("small64");
  env.load(slot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(kRing, 4, 4, 0);

  // AXI activity per cycle: a valid address or beat, or a transfer owed
  uint64_t last_busy = 0;
  std::vector<uint64_t> ar_cycles;
  bench.add_monitor([&] {
    Top& t = bench.top();
    if (!mem.idle() || t.axi_arvalid || t.axi_awvalid || t.axi_wvalid) last_busy = bench.cycle();
    if (t.axi_arvalid && t.axi_arready) ar_cycles.push_back(bench.cycle());
  });
  // For the failure message, runs on until the next AR from the given cycle
  auto first_ar_from = [&](uint64_t cycle) {
    for (int i = 0; i < 100; ++i) {
      for (uint64_t c : ar_cycles)
        if (c >= cycle) return strf(", next AR at cycle %llu", (unsigned long long)c);
      bench.step();
    }
    return std::string(", no AR within 100 cycles");
  };

  const uint64_t window = 300;
  int idle_reads = 0;
  auto poll_idle = [&](bool enabled, int round, uint64_t wrote, const char* phase) {
    const uint64_t start = bench.cycle();
    uint64_t at = 0;
    while (!at) {
      const ApbResult r = env.apb.read(SPB_STATUS);
      if (r.rdata & SPB_STATUS_IDLE) at = r.done_cycle;
      if (bench.cycle() - start > kWaitLimit) fail("%s, round %d: STATUS.IDLE not read 1", phase, round);
    }
    ++idle_reads;
    if (last_busy + 1 >= at)
      fail("%s, round %d: STATUS.IDLE read 1 at cycle %llu (%llu after the last register write), AXI busy at cycle "
           "%llu%s",
           phase, round, (unsigned long long)at, (unsigned long long)(at - wrote), (unsigned long long)last_busy,
           first_ar_from(at - 1).c_str());
    if (enabled && !env.sb.empty())
      fail("%s, round %d: STATUS.IDLE read 1 at cycle %llu (%llu after the doorbell) with a job submitted and not "
           "completed%s",
           phase, round, (unsigned long long)at, (unsigned long long)(at - wrote), first_ar_from(at - 1).c_str());
    const uint32_t accepted = env.apb.rd(SPB_ACCEPTED);
    if (accepted != uint32_t(env.sb.completed()))
      fail("%s, round %d: STATUS.IDLE read 1 at cycle %llu, ACCEPTED %u with %d jobs completed", phase, round,
           (unsigned long long)at, accepted, env.sb.completed());

    // Nothing starts on AXI until software writes again
    while (bench.cycle() < at + window) env.apb.read(SPB_STATUS);
    if (last_busy + 1 >= at)
      fail("%s, round %d: STATUS.IDLE read 1 at cycle %llu (%llu after the last register write), then AXI busy at "
           "cycle %llu with no register write between%s",
           phase, round, (unsigned long long)at, (unsigned long long)(at - wrote), (unsigned long long)last_busy,
           first_ar_from(at - 1).c_str());
  };

  // CTRL.ENABLE cleared 0 to 15 cycles after the doorbell
  const int rounds = std::stoi(bench.option("rounds", "32"));
  const std::string phases = bench.option("phases", "both");
  int held = 0;
  for (int round = 0; round < rounds && phases != "on"; ++round) {
    mem.min_latency = bench.range(0, 40);
    const int completed = env.sb.completed();
    env.send(clean_job(bench, prof, slot, bench.range(0, 3), round % 16, true, 0x5100 + round), kRing);
    bench.step(round % 16);
    env.enable(false);
    const uint64_t wrote = env.apb.last().done_cycle;
    poll_idle(false, round, wrote, "CTRL.ENABLE cleared");
    if (env.sb.completed() == completed) ++held;
    env.enable(true);
    env.drain(env.job_limit, "");
  }

  // CTRL.ENABLE cleared while several descriptors wait, so it may land as the
  // fetcher moves on to the next one. The delays spread over 700 cycles
  // whatever the round count.
  const int batch = 4;
  for (int round = 0; round < rounds && phases != "on"; ++round) {
    mem.min_latency = bench.range(0, 40);
    const int completed = env.sb.completed();
    for (int i = 0; i < batch; ++i)
      env.send(clean_job(bench, prof, slot, bench.range(0, 3), (round + i) % 16, true, 0x5200 + batch * round + i),
               kRing);
    bench.step(round * 700 / rounds);
    env.enable(false);
    const uint64_t wrote = env.apb.last().done_cycle;
    poll_idle(false, round, wrote, "CTRL.ENABLE cleared with several descriptors");
    held += batch - (env.sb.completed() - completed);
    env.enable(true);
    env.drain(env.job_limit, "");
  }

  // Acceptance on: IDLE only after the job's record
  for (int round = 0; round < rounds && phases != "off"; ++round) {
    mem.min_latency = bench.range(0, 40);
    env.send(clean_job(bench, prof, slot, bench.range(0, 3), round % 16, true, 0x5000 + round), kRing);
    const uint64_t wrote = env.apb.last().done_cycle;
    bench.step(round % 4);
    poll_idle(true, round, wrote, "acceptance on");
    env.drain(env.job_limit, "");
  }

  env.check_counters();
  std::printf("%d reads of STATUS.IDLE = 1 checked, %d of %d jobs held by the cleared CTRL.ENABLE\n", idle_reads,
              held, rounds * (1 + batch));
}

#endif
