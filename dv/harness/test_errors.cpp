// =============================================================================
// test_errors.cpp : aborts, AXI error responses and burst length errors
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "test_steps.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

using namespace tb;

namespace {

constexpr int kSmallSlot = 0;
constexpr int kLongSlot  = 1;
constexpr uint64_t kWaitLimit = 200000;
constexpr uint64_t kQuietCycles = 2000;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// The job's record or packet is expected with an abort status
void expect_abort(Env& env, int queue, int tag, int cause) {
  Expected* e = env.sb.find(queue, tag);
  if (!e) fail("harness: job tag 0x%04x on queue %d is not outstanding", tag, queue);
  spb::CopyView view;
  view.gen = e->cpl.gen;
  e->cpl = spb::aborted_job(e->job, view, cause);
}

void abort_job(Env& env, int ring, int tag) {
  env.apb.wr(SPB_ABORT, SPB_ABORT_GO | SPB_SET(SPB_ABORT_RING, ring) | SPB_SET(SPB_ABORT_TAG, tag));
}

// Runs on with nothing outstanding, so a further record or packet fails the test
void check_quiet_end(Env& env) {
  for (uint64_t i = 0; i < kQuietCycles; ++i) {
    service(env);
    env.bench.step();
  }
  env.check_counters();
}

std::vector<int8_t> random_llr(Bench& bench, const spb::Profile& prof, int rv, int magnitude) {
  std::vector<int8_t> llr(spb::tx_bit_count(prof, rv));
  for (auto& x : llr) x = int8_t(bench.range(-magnitude, magnitude));
  return llr;
}

spb::Job clean_job(Bench& bench, int slot, int rv, int harq, bool new_data, int tag,
                   const std::vector<uint8_t>* info = nullptr) {
  const spb::Profile& prof = case_profile(slot == kLongSlot ? "testcode" : "small64");
  const spb::Derived der = spb::validate(prof);
  const auto bits = info ? *info : random_bits(bench.rng(), spb::info_bit_count(prof));
  return decode_job(prof, slot, rv, harq, new_data, tag, clean_llr(prof, der, rv, bits, 40));
}

// A pending cause drives irq when enabled and clears on W1C
void check_cause(Env& env, int bit, const char* what) {
  const uint32_t status = env.apb.rd(SPB_IRQ_STATUS);
  if (!(status >> bit & 1)) fail("%s: IRQ_STATUS reads 0x%08x, cause bit %d not set", what, status, bit);
  const uint32_t enabled = env.apb.rd(SPB_IRQ_ENABLE);
  if ((enabled >> bit & 1) && !env.bench.top().irq) fail("%s: irq low with cause %d pending and enabled", what, bit);
  env.apb.wr(SPB_IRQ_STATUS, 1u << bit);
  const uint32_t after = env.apb.rd(SPB_IRQ_STATUS);
  if (after >> bit & 1) fail("%s: cause bit %d still set after its W1C clear (IRQ_STATUS 0x%08x)", what, bit, after);
  if (!(after & enabled) && env.bench.top().irq)
    fail("%s: irq high with no enabled cause pending (IRQ_STATUS 0x%08x)", what, after);
}

void check_no_cause(Env& env, int bit, const char* what) {
  const uint32_t status = env.apb.rd(SPB_IRQ_STATUS);
  if (status >> bit & 1) fail("%s: IRQ_STATUS reads 0x%08x, cause bit %d set", what, status, bit);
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
  env.load(kSmallSlot, case_profile("small64"));
  env.load(kLongSlot, case_profile("testcode"));
  env.clear_w1c();
  env.enable();
}

}  // namespace

// -----------------------------------------------------------------------------
// Abort before, during and after decoding
// -----------------------------------------------------------------------------
SPB_TEST(abort_top, 3000000) {
  Env env(bench);
  setup(bench, env);
  env.apb.wr(SPB_IRQ_ENABLE, SPB_IRQ_MASK_ALL);
  const spb::Profile& longp = case_profile("testcode");
  const int ring = 0;
  const int long_proc = 3;
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(ring, 4, 6, 1);
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 10;
  mem.traffic.ready_stall = 10;
  mem.max_latency = 10;

  // HARQ write-back progress of one buffer
  uint64_t watch_lo = 0, watch_hi = 0, watch_bytes = 0, watch_cycle = 0;
  auto env_write_done = mem.on_write_done;
  mem.on_write_done = [&, env_write_done](uint64_t addr, int beats, int resp) {
    if (addr >= watch_lo && addr < watch_hi) {
      watch_bytes += uint64_t(beats) * kAxiBeatBytes;
      watch_cycle = bench.cycle();
    }
    env_write_done(addr, beats, resp);
  };
  auto watch = [&](int tag) {
    const Expected& e = accepted_job(env, ring, tag);
    watch_lo = e.harq_addr;
    watch_hi = e.harq_addr + 4096;
    watch_bytes = 0;
    watch_cycle = 0;
  };
  const uint64_t harq_bytes = uint64_t(longp.n) * longp.m;

  // Reads other than descriptor fetches held back on request
  bool gate = false;
  bool gated_seen = false;
  mem.read_gate = [&](uint64_t lo, uint64_t) {
    const Ring& g = env.ring[ring];
    const bool descriptor = lo >= g.sq_base && lo < g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_size();
    if (gate && !descriptor) gated_seen = true;
    return gate && !descriptor;
  };
#else
  auto& source = bench.source();
  source.traffic.valid_gap = 10;
  bench.sink().traffic.ready_stall = 10;
#endif

  // Reference run of a long failing decode
  const int tag_ref = 0x100;
  env.send(decode_job(longp, kLongSlot, 0, long_proc, true, tag_ref, random_llr(bench, longp, 0, 20)), ring);
  if (accepted_job(env, ring, tag_ref).cpl.status != spb::ST_FAILED)
    fail("harness: the random frame of tag 0x%04x does not fail in the model", tag_ref);
#if defined(SPB_BUILD_OFFLOAD)
  watch(tag_ref);
  wait_for(env, [&] { return watch_bytes >= harq_bytes; }, kWaitLimit, "HARQ write-back of the reference job");
  const uint64_t input_done = watch_cycle;
#else
  wait_for(env, [&] { return source.idle(); }, kWaitLimit, "burst of the reference job");
  const uint64_t input_done = bench.cycle();
#endif
  wait_for(env, [&] { return completed(env, ring, tag_ref); }, kWaitLimit, "completion of the reference job");
  const uint64_t decode_cycles = bench.cycle() - input_done;
  std::printf("reference job: %llu cycles from its last input to its completion\n",
              (unsigned long long)decode_cycles);
  if (decode_cycles < 2000) fail("harness: the reference decode took only %llu cycles", (unsigned long long)decode_cycles);

  // Abort before decoding
  const int tag_pre = 0x200;
#if defined(SPB_BUILD_OFFLOAD)
  // A retransmission whose input and HARQ reads are held has written
  // nothing back, so the process keeps the reference job's buffer
  const spb::HarqProc before = env.sb.harq[long_proc];
  gate = true;
  gated_seen = false;
  env.send(clean_job(bench, kLongSlot, 1, long_proc, false, tag_pre), ring);
  wait_for(env, [&] { return gated_seen && env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); }, kWaitLimit,
           "acceptance of the held job");
  bench.step(bench.range(0, 20));
  abort_job(env, ring, tag_pre);
  expect_abort(env, ring, tag_pre, spb::CAUSE_SW_ABORT);
  env.sb.harq[long_proc] = before;
  bench.step(bench.range(20, 200));
  if (completed(env, ring, tag_pre)) fail("held job completed before its reads were answered");
  gate = false;
  wait_for(env, [&] { return completed(env, ring, tag_pre); }, kWaitLimit, "completion of the job aborted early");

  // The process still holds the reference buffer
  const int tag_combine = 0x210;
  env.send(clean_job(bench, kLongSlot, 2, long_proc, false, tag_combine), ring);
  if (accepted_job(env, ring, tag_combine).cpl.harq_erased)
    fail("harness: the retransmission after the early abort combines with an erased buffer in the model");
  wait_for(env, [&] { return completed(env, ring, tag_combine); }, kWaitLimit, "retransmission after the early abort");
#else
  // The oldest job is held after its header beat
  const int fresh_proc = 6;
  const uint64_t taken = source.beats_taken();
  env.send(clean_job(bench, kLongSlot, 1, fresh_proc, true, tag_pre), ring);
  wait_for(env, [&] { return source.beats_taken() > taken; }, kWaitLimit, "header beat of the held job");
  source.stall(true);
  if (env.sb.accepted() != 2) fail("held job not accepted with its header beat");
  bench.step(bench.range(0, 20));
  abort_job(env, ring, tag_pre);
  expect_abort(env, ring, tag_pre, spb::CAUSE_SW_ABORT);
  env.sb.harq[fresh_proc] = spb::HarqProc();
  bench.step(bench.range(20, 200));
  source.stall(false);
  wait_for(env, [&] { return completed(env, ring, tag_pre) && source.idle(); }, kWaitLimit,
           "completion and drain of the job aborted early");

  // The process was never valid, so a retransmission combines with an erased buffer
  const int tag_combine = 0x210;
  env.send(clean_job(bench, kLongSlot, 0, fresh_proc, false, tag_combine), ring);
  wait_for(env, [&] { return completed(env, ring, tag_combine); }, kWaitLimit, "retransmission after the early abort");
#endif

  // Abort while decoding. The lock is gone once the write-back is done and
  // the buffer read, so the process keeps the aborted job's combined buffer.
  const int tag_mid = 0x300;
  env.send(decode_job(longp, kLongSlot, 0, long_proc, true, tag_mid, random_llr(bench, longp, 0, 20)), ring);
#if defined(SPB_BUILD_OFFLOAD)
  watch(tag_mid);
  wait_for(env, [&] { return watch_bytes >= harq_bytes; }, kWaitLimit, "HARQ write-back of the job to abort");
#else
  wait_for(env, [&] { return source.idle(); }, kWaitLimit, "burst of the job to abort");
#endif
  bench.step(int(decode_cycles / 2));
  if (completed(env, ring, tag_mid)) fail("job tag 0x%04x completed before its abort, half-way into decoding", tag_mid);
  abort_job(env, ring, tag_mid);
  expect_abort(env, ring, tag_mid, spb::CAUSE_SW_ABORT);
  wait_for(env, [&] { return completed(env, ring, tag_mid); }, decode_cycles, "completion of the job aborted in decoding");

  const int tag_kept = 0x310;
  env.send(clean_job(bench, kLongSlot, 3, long_proc, false, tag_kept), ring);
  if (accepted_job(env, ring, tag_kept).cpl.harq_erased)
    fail("harness: the retransmission after the abort in decoding sees an erased buffer in the model");
  wait_for(env, [&] { return completed(env, ring, tag_kept); }, kWaitLimit, "retransmission after the abort");

#if defined(SPB_BUILD_OFFLOAD)
  // Abort during the write-back. Reads and write responses are held from the
  // first HARQ write on, so the job still holds the lock and the buffer is
  // invalidated.
  const int tag_wb = 0x320;
  bool write_back_seen = false;
  auto env_aw_wb = mem.on_aw;
  mem.on_aw = [&, env_aw_wb](uint64_t addr, int beats) {
    if (!write_back_seen && addr >= watch_lo && addr < watch_hi) {
      write_back_seen = true;
      gate = true;
      mem.hold_writes(true);
    }
    env_aw_wb(addr, beats);
  };
  env.send(decode_job(longp, kLongSlot, 1, long_proc, true, tag_wb, random_llr(bench, longp, 1, 20)), ring);
  watch(tag_wb);
  wait_for(env, [&] { return write_back_seen; }, kWaitLimit, "first HARQ write of the job to abort");
  bench.step(bench.range(5, 50));
  abort_job(env, ring, tag_wb);
  expect_abort(env, ring, tag_wb, spb::CAUSE_SW_ABORT);
  env.sb.harq[long_proc].valid = false;
  bench.step(bench.range(20, 200));
  if (completed(env, ring, tag_wb)) fail("job aborted in its write-back completed with write responses outstanding");
  gate = false;
  mem.hold_writes(false);
  mem.on_aw = env_aw_wb;
  wait_for(env, [&] { return completed(env, ring, tag_wb); }, kWaitLimit, "completion of the job aborted in write-back");

  const int tag_erased = 0x330;
  env.send(clean_job(bench, kLongSlot, 2, long_proc, false, tag_erased), ring);
  if (!accepted_job(env, ring, tag_erased).cpl.harq_erased)
    fail("harness: the retransmission after the abort in write-back does not see an erased buffer in the model");
  wait_for(env, [&] { return completed(env, ring, tag_erased); }, kWaitLimit, "retransmission after the write-back abort");

  // A retransmission waits for the lock of a job aborted in its write-back,
  // then combines with an erased buffer. Its result is predicted at
  // submission, so the model takes the abort first.
  const int lock_proc = 5;
  const int tag_holder = 0x340;
  const int tag_waiter = 0x341;
  env.send(clean_job(bench, kSmallSlot, 0, lock_proc, true, tag_holder), ring);
  watch(tag_holder);
  write_back_seen = false;
  mem.on_aw = [&, env_aw_wb](uint64_t addr, int beats) {
    if (!write_back_seen && addr >= watch_lo && addr < watch_hi) {
      write_back_seen = true;
      mem.hold_writes(true);
    }
    env_aw_wb(addr, beats);
  };
  wait_for(env, [&] { return write_back_seen; }, kWaitLimit, "first HARQ write of the lock holder");
  expect_abort(env, ring, tag_holder, spb::CAUSE_SW_ABORT);
  env.sb.harq[lock_proc].valid = false;
  env.send(clean_job(bench, kSmallSlot, 1, lock_proc, false, tag_waiter), ring);
  if (!accepted_job(env, ring, tag_waiter).cpl.harq_erased)
    fail("harness: the waiting retransmission does not see an erased buffer in the model");
  wait_for(env, [&] { return env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); }, kWaitLimit,
           "acceptance of the waiting retransmission");
  bench.step(bench.range(20, 100));
  abort_job(env, ring, tag_holder);
  bench.step(bench.range(20, 200));
  mem.hold_writes(false);
  mem.on_aw = env_aw_wb;
  wait_for(env, [&] { return completed(env, ring, tag_waiter); }, kWaitLimit, "retransmission that waited for the lock");
#endif

  // Abort after completion does nothing
  const int small_proc = 7;
  const int tag_done = 0x400;
  env.send(clean_job(bench, kSmallSlot, 0, small_proc, true, tag_done), ring);
  wait_for(env, [&] { return completed(env, ring, tag_done); }, kWaitLimit, "small job");
  bench.step(bench.range(0, 50));
  abort_job(env, ring, tag_done);
  bench.step(bench.range(50, 300));
  env.send(clean_job(bench, kSmallSlot, 1, small_proc, false, tag_done + 1), ring);
  if (accepted_job(env, ring, tag_done + 1).cpl.harq_erased)
    fail("harness: the retransmission after a completed job sees an erased buffer in the model");
  wait_for(env, [&] { return completed(env, ring, tag_done + 1); }, kWaitLimit, "retransmission after a late abort");

  // Abort while the result is under way does nothing
  const int tag_late = 0x450;
#if defined(SPB_BUILD_OFFLOAD)
  bool record_seen = false;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    const Ring& g = env.ring[ring];
    if (!record_seen && addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size()) {
      record_seen = true;
      mem.hold_writes(true);
    }
    env_aw(addr, beats);
  };
  env.send(clean_job(bench, kSmallSlot, 1, small_proc, true, tag_late), ring);
  wait_for(env, [&] { return record_seen; }, kWaitLimit, "completion record address");
  abort_job(env, ring, tag_late);
  bench.step(bench.range(20, 200));
  mem.hold_writes(false);
  mem.on_aw = env_aw;
#else
  bench.sink().stall(true);
  env.send(clean_job(bench, kSmallSlot, 1, small_proc, true, tag_late), ring);
  wait_for(env, [&] { return bench.top().axis_out_tvalid != 0; }, kWaitLimit, "output packet");
  abort_job(env, ring, tag_late);
  bench.step(bench.range(20, 200));
  bench.sink().stall(false);
#endif
  wait_for(env, [&] { return completed(env, ring, tag_late); }, kWaitLimit, "job whose result was under way");

#if defined(SPB_BUILD_OFFLOAD)
  // An abort naming another ring matches no job
  const int tag_other = 0x500;
  env.send(clean_job(bench, kSmallSlot, 2, 8, true, tag_other), ring);
  abort_job(env, ring + 1, tag_other);
  wait_for(env, [&] { return completed(env, ring, tag_other); }, kWaitLimit, "job named by an abort of another ring");
#endif

  // Two jobs under one tag: the one accepted first is aborted
  const int tag_twin = 0x700;
  for (int i = 0; i < 2; ++i)
    env.send(decode_job(longp, kLongSlot, 0, 13 + i, true, tag_twin, random_llr(bench, longp, 0, 20)), ring);
#if defined(SPB_BUILD_OFFLOAD)
  wait_for(env, [&] { return env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); }, kWaitLimit,
           "acceptance of two jobs under one tag");
#else
  wait_for(env, [&] { return source.idle(); }, kWaitLimit, "bursts of two jobs under one tag");
#endif
  bench.step(int(decode_cycles / 2));
  if (completed(env, ring, tag_twin)) fail("first job under tag 0x%04x completed before its abort", tag_twin);
  abort_job(env, ring, tag_twin);
  expect_abort(env, ring, tag_twin, spb::CAUSE_SW_ABORT);
  auto twins_done = [&] {
    int count = 0;
    for (const auto& d : env.sb.done_log) count += d.queue == ring && d.tag == tag_twin;
    return count == 2;
  };
  wait_for(env, twins_done, kWaitLimit, "two jobs under one tag");

  // Later jobs run normally
  for (int i = 0; i < 4; ++i)
    env.send(clean_job(bench, i % 2 ? kLongSlot : kSmallSlot, bench.range(0, 3), 9 + i, true, 0x600 + i), ring);
  env.drain(kWaitLimit, "jobs after the aborts");
  check_quiet_end(env);
  if (kOffload && env.apb.rd(SPB_ERROR_INFO) != 0) fail("ERROR_INFO set with no AXI error");
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], env.sb.harq_erased);
  const int aborts = kOffload ? 5 : 3;
  if (n[spb::ST_ABORTED] != aborts) fail("%d jobs aborted, %d expected", n[spb::ST_ABORTED], aborts);
}

#if defined(SPB_BUILD_OFFLOAD)
// -----------------------------------------------------------------------------
// AXI error responses on every kind of transfer
// -----------------------------------------------------------------------------
SPB_TEST(axi_errors, 3000000) {
  Env env(bench);
  setup(bench, env);
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 15;
  mem.traffic.ready_stall = 15;
  mem.max_latency = 12;
  const uint32_t error_causes = 1u << SPB_IRQ_DESC_ERROR | 1u << SPB_IRQ_CPL_ERROR | 1u << SPB_IRQ_DATA_ERROR;
  env.apb.wr(SPB_IRQ_ENABLE, error_causes);
  for (int r = 0; r < kRings; ++r) env.setup_ring(r, 4, 4, 0);
  env.sb.exact_seq = false;

  // No record of a stopped ring may be written
  int stopped_ring = -1;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    if (stopped_ring >= 0) {
      const Ring& g = env.ring[stopped_ring];
      if (addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size())
        fail("ring %d: completion record written while the ring is stopped", stopped_ring);
    }
    env_aw(addr, beats);
  };

  auto ring_status = [&](int r) { return env.apb.rd(reg::ring(r, SPB_RING_STATUS)); };
  auto check_info = [&](uint32_t want, const char* what) {
    const uint32_t got = env.apb.rd(SPB_ERROR_INFO);
    if (got != want) fail("%s: ERROR_INFO reads 0x%08x, 0x%08x expected", what, got, want);
  };
  auto check_running = [&](int r, const char* what) {
    const uint32_t status = ring_status(r);
    if (status & (SPB_RING_STATUS_DESC_ERROR | SPB_RING_STATUS_CPL_ERROR | SPB_RING_STATUS_STOPPED))
      fail("%s: ring %d STATUS reads 0x%08x, no error and not stopped expected", what, r, status);
  };
  int tag = 0x1000;
  int proc = 0;
  auto next_proc = [&] { return proc++ % 16; };

  // LLR read error
  {
    const int r = 1;
    const uint64_t mark = env.alloc(0, 16);
    const int t = tag++;
    env.send(clean_job(bench, kSmallSlot, 0, next_proc(), true, t), r);
    mem.add_error({false, mark, env.sb.find(r, t)->out_addr, -1, kAxiRespSlverr, 1});
    expect_abort(env, r, t, spb::CAUSE_AXI_READ);
    const int other = tag++;
    env.send(clean_job(bench, kSmallSlot, 1, next_proc(), true, other), 0);
    wait_for(env, [&] { return completed(env, r, t) && completed(env, 0, other); }, kWaitLimit, "LLR read error");
    check_info(uint32_t(r), "LLR read error");
    check_cause(env, SPB_IRQ_DATA_ERROR, "LLR read error");
    check_running(r, "LLR read error");
    const int after = tag++;
    env.send(clean_job(bench, kSmallSlot, 2, next_proc(), true, after), r);
    wait_for(env, [&] { return completed(env, r, after); }, kWaitLimit, "job after the LLR read error");
  }

  // HARQ read error on a retransmission
  {
    const int r = 3;
    const int p = next_proc();
    const int first = tag++;
    env.send(clean_job(bench, kSmallSlot, 0, p, true, first), r);
    const uint64_t harq = env.sb.find(r, first)->harq_addr;
    wait_for(env, [&] { return completed(env, r, first); }, kWaitLimit, "job before the HARQ read error");
    mem.add_error({false, harq, harq + 4096, -1, kAxiRespDecerr, 1});
    const int t = tag++;
    env.send(clean_job(bench, kSmallSlot, 1, p, false, t), r);
    expect_abort(env, r, t, spb::CAUSE_AXI_READ);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "HARQ read error");
    check_info(uint32_t(r), "HARQ read error");
    check_cause(env, SPB_IRQ_DATA_ERROR, "HARQ read error");
    check_running(r, "HARQ read error");
  }

  // Output write error
  {
    const int r = 2;
    const int t = tag++;
    env.send(clean_job(bench, kSmallSlot, 3, next_proc(), true, t), r);
    const uint64_t out = env.sb.find(r, t)->out_addr;
    mem.add_error({true, out, out + 512, -1, kAxiRespSlverr, 1});
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    const int after = tag++;
    env.send(clean_job(bench, kSmallSlot, 0, next_proc(), true, after), r);
    wait_for(env, [&] { return completed(env, r, t) && completed(env, r, after); }, kWaitLimit, "output write error");
    check_info(uint32_t(r) | SPB_ERROR_INFO_WRITE, "output write error");
    check_cause(env, SPB_IRQ_DATA_ERROR, "output write error");
    check_running(r, "output write error");
  }

  // HARQ write-back error
  {
    const int r = 1;
    const int t = tag++;
    env.send(clean_job(bench, kSmallSlot, 2, next_proc(), true, t), r);
    const uint64_t harq = env.sb.find(r, t)->harq_addr;
    mem.add_error({true, harq, harq + 4096, -1, kAxiRespDecerr, 1});
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "HARQ write error");
    check_info(uint32_t(r) | SPB_ERROR_INFO_WRITE, "HARQ write error");
    check_cause(env, SPB_IRQ_DATA_ERROR, "HARQ write error");
    check_running(r, "HARQ write error");
  }
  check_no_cause(env, SPB_IRQ_DESC_ERROR, "data errors");
  check_no_cause(env, SPB_IRQ_CPL_ERROR, "data errors");

  // Completion write error stops only its ring
  {
    const int r = 1;
    const Ring& g = env.ring[r];
    mem.add_error({true, g.cq_base, g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size(), -1, kAxiRespSlverr, 1});
    bool failed = false;
    auto env_done = mem.on_write_done;
    mem.on_write_done = [&, env_done](uint64_t addr, int beats, int resp) {
      if (resp != kAxiRespOkay && addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size()) {
        failed = true;
        stopped_ring = r;
      }
      env_done(addr, beats, resp);
    };
    std::vector<int> held, others;
    for (int i = 0; i < 3; ++i) {
      held.push_back(tag);
      env.send(clean_job(bench, kSmallSlot, i, next_proc(), true, tag++), r);
    }
    for (int i = 0; i < 6; ++i) {
      others.push_back(tag);
      env.send(clean_job(bench, kSmallSlot, i & 3, next_proc(), true, tag++), i % 2 ? 3 : 0);
    }
    wait_for(env, [&] { return failed; }, kWaitLimit, "completion write error response");
    const uint32_t head = env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
    held.push_back(tag);
    env.send(clean_job(bench, kSmallSlot, 3, next_proc(), true, tag++), r);
    wait_for(env, [&] { return env.sb.find(0, others[4]) == nullptr && env.sb.find(3, others[5]) == nullptr; },
             kWaitLimit, "jobs of other rings while ring 1 is stopped");
    bench.step(1000);
    for (int t : held)
      if (completed(env, r, t)) fail("ring %d: job tag 0x%04x completed while its ring is stopped", r, t);
    const uint32_t status = ring_status(r);
    if (!(status & SPB_RING_STATUS_CPL_ERROR) || !(status & SPB_RING_STATUS_STOPPED) ||
        SPB_GET(status, SPB_RING_STATUS_HELD) == 0)
      fail("ring %d STATUS reads 0x%08x after a completion write error, CPL_ERROR, stopped and held records expected",
           r, status);
    if (env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD)) != head)
      fail("ring %d fetched a descriptor while stopped by a completion write error", r);
    check_info(uint32_t(r) | SPB_ERROR_INFO_WRITE | SPB_ERROR_INFO_CPL, "completion write error");
    check_cause(env, SPB_IRQ_CPL_ERROR, "completion write error");
    check_running(0, "completion write error on ring 1");
    check_running(3, "completion write error on ring 1");

    // Held records once each, in order, after the restart
    stopped_ring = -1;
    env.restart_ring(r, SPB_RING_STATUS_CPL_ERROR);
    wait_for(env, [&] {
      for (int t : held)
        if (!completed(env, r, t)) return false;
      return true;
    }, kWaitLimit, "held records after the restart");
    check_running(r, "restart after the completion write error");
    mem.on_write_done = env_done;
  }

  // Descriptor fetch error stops the ring after its accepted job
  {
    const int r = 2;
    Ring& g = env.ring[r];
    const int first = tag++;
    env.send(clean_job(bench, kSmallSlot, 0, next_proc(), true, first), r);
    const uint32_t bad_index = g.sq_tail;
    const uint64_t at = g.sq_base + uint64_t(SPB_DESC_BYTES) * bad_index;
    mem.add_error({false, at, at + SPB_DESC_BYTES, -1, kAxiRespDecerr, 1});
    std::vector<int> held;
    for (int i = 0; i < 2; ++i) {
      held.push_back(tag);
      env.send(clean_job(bench, kSmallSlot, 1 + i, next_proc(), true, tag++), r);
    }
    std::vector<int> others;
    for (int i = 0; i < 3; ++i) {
      others.push_back(tag);
      env.send(clean_job(bench, kSmallSlot, i, next_proc(), true, tag++), 0);
    }
    wait_for(env, [&] { return (ring_status(r) & SPB_RING_STATUS_DESC_ERROR) != 0; }, kWaitLimit,
             "DESC_ERROR after a descriptor fetch error");
    wait_for(env, [&] { return completed(env, r, first) && completed(env, 0, others.back()); }, kWaitLimit,
             "accepted job of the stopped ring and jobs of ring 0");
    bench.step(500);
    const uint32_t status = ring_status(r);
    if (!(status & SPB_RING_STATUS_STOPPED)) fail("ring %d STATUS reads 0x%08x after DESC_ERROR, stopped expected", r, status);
    const uint32_t head = env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
    if (head != bad_index)
      fail("ring %d SQ_HEAD reads %u after the failed fetch of descriptor %u, which is not consumed", r, head, bad_index);
    for (int t : held)
      if (completed(env, r, t)) fail("ring %d: job tag 0x%04x completed while its ring is stopped", r, t);
    check_info(uint32_t(r) | SPB_ERROR_INFO_DESC, "descriptor fetch error");
    check_cause(env, SPB_IRQ_DESC_ERROR, "descriptor fetch error");

    env.apb.wr(reg::ring(r, SPB_RING_STATUS), SPB_RING_STATUS_DESC_ERROR);
    wait_for(env, [&] { return completed(env, r, held[0]) && completed(env, r, held[1]); }, kWaitLimit,
             "jobs of the ring restarted after DESC_ERROR");
    check_running(r, "restart after the descriptor fetch error");
  }

  // Every ring still runs
  for (int i = 0; i < 8; ++i) env.send(clean_job(bench, kSmallSlot, i & 3, next_proc(), true, tag++), i % kRings);
  env.drain(kWaitLimit, "jobs after the errors");
  check_quiet_end(env);

  check_seqs(env);
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d\n", env.sb.completed(), n[0], n[1], n[2],
              n[3]);
  if (n[spb::ST_ABORTED] != 4) fail("%d jobs aborted, 4 expected", n[spb::ST_ABORTED]);
}
#endif

#if defined(SPB_BUILD_INLINE)
// -----------------------------------------------------------------------------
// Bursts whose length disagrees with the header
// -----------------------------------------------------------------------------
SPB_TEST(burst_length, 3000000) {
  Env env(bench);
  setup(bench, env);
  auto& source = bench.source();
  auto& sink = bench.sink();
  env.apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_BURST_ERROR);
  const spb::Profile& prof = case_profile("small64");
  int tag = 0x2000;

  // Every burst of a round carries the same frame, so retransmissions converge
  std::vector<uint8_t> info;
  auto good = [&](int proc, bool new_data) {
    const int t = tag++;
    env.send(clean_job(bench, kSmallSlot, bench.range(0, 3), proc, new_data, t, &info));
    return t;
  };
  auto finish = [&](int t, const char* what) {
    wait_for(env, [&] { return completed(env, 0, t) && source.idle(); }, kWaitLimit, what);
  };

  for (int round = 0; round < 3; ++round) {
    source.traffic.valid_gap = bench.range(10, 60);
    sink.traffic.ready_stall = bench.range(10, 60);
    info = random_bits(bench.rng(), spb::info_bit_count(prof));

    // A valid buffer on process 3, which no length error may touch
    finish(good(3, true), "job before the length errors");
    check_no_cause(env, SPB_IRQ_BURST_ERROR, "good burst");

    // TLAST early, on the header beat, late
    const int rv = bench.range(0, 3);
    const int beats = (spb::tx_bit_count(prof, rv) + kLlrsPerBeat - 1) / kLlrsPerBeat;
    const int wrong[3] = {beats - bench.range(1, beats - 2), 1, beats + bench.range(1, 5)};
    for (int beat_count : wrong) {
      const uint64_t before = sink.packets();
      const int t = tag++;
      env.send(clean_job(bench, kSmallSlot, rv, 3, bench.chance(50), t, &info), 0, beat_count);
      finish(t, "burst with TLAST on the wrong beat");
      if (sink.packets() != before + 1) fail("burst of %d beats for %d: %llu packets", beat_count, beats,
                                             (unsigned long long)(sink.packets() - before));
      check_cause(env, SPB_IRQ_BURST_ERROR, "TLAST on the wrong beat");

      // The next burst decodes, and combines with the untouched buffer
      finish(good(3, false), "retransmission after a length error");
    }

    // llr_count off by less than one beat, and by whole beats
    for (int delta : {-1, 3, -9}) {
      spb::Job job = clean_job(bench, kSmallSlot, rv, 3, false, tag++, &info);
      job.length += delta;
      job.input.resize(size_t(job.length));
      env.send(job);
      finish(job.tag, "burst with a wrong llr_count");
      const uint32_t status = env.apb.rd(SPB_IRQ_STATUS);
      std::printf("llr_count off by %d: BURST_ERROR %s\n", delta, status >> SPB_IRQ_BURST_ERROR & 1 ? "set" : "clear");
      env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_BURST_ERROR);
      finish(good(3, false), "retransmission after a wrong llr_count");
    }
  }
  env.drain(kWaitLimit, "");
  check_quiet_end(env);
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], env.sb.harq_erased);
  if (env.sb.harq_erased != 0) fail("harness: %d retransmissions combined with an erased buffer", env.sb.harq_erased);
  if (n[spb::ST_FAILED] != 0) fail("harness: %d retransmissions of clean frames failed to converge", n[spb::ST_FAILED]);
}
#endif

// -----------------------------------------------------------------------------
// Reset at a random point of mixed traffic
// -----------------------------------------------------------------------------
SPB_TEST(reset_traffic, 4000000) {
  Env env(bench);
  Apb& apb = env.apb;
  bench.reset(bench.range(2, 6));
  env.sb.exact_seq = false;

  auto start_traffic = [&](int jobs, int tag_base) {
    env.load(kSmallSlot, case_profile("small64"));
    env.load(kLongSlot, case_profile("testcode"));
    env.clear_w1c();
    env.enable();
    apb.set_max_gap(bench.range(0, 3));
#if defined(SPB_BUILD_OFFLOAD)
    auto& mem = bench.mem();
    mem.traffic.valid_gap = bench.range(0, 40);
    mem.traffic.ready_stall = bench.range(0, 40);
    mem.max_latency = bench.range(0, 20);
    env.setup_ring(0, 4, 4, bench.range(0, 3));
    env.setup_ring(1, 4, 4, bench.range(0, 3));
#else
    bench.source().traffic.valid_gap = bench.range(0, 40);
    bench.sink().traffic.ready_stall = bench.range(0, 60);
#endif
    // Rings keep to their own HARQ processes
    for (int i = 0; i < jobs; ++i) {
      const int ring = kOffload ? i % 2 : 0;
      const int slot = bench.chance(30) ? kLongSlot : kSmallSlot;
      const int harq = ring * 8 + i / (kOffload ? 2 : 1) % 8;
      env.send(clean_job(bench, slot, bench.range(0, 3), harq, true, tag_base + i), ring);
    }
  };

  for (int round = 0; round < 4; ++round) {
    start_traffic(6, 0x5000 + 0x100 * round);
#if defined(SPB_BUILD_INLINE)
    if (round == 1) bench.sink().stall(true);
#endif
    const uint64_t run = uint64_t(bench.range(50, 4000));
    for (uint64_t i = 0; i < run; ++i) {
      service(env);
      bench.step();
    }
    std::printf("round %d: reset after %llu cycles, %d of %d jobs completed\n", round, (unsigned long long)run,
                env.sb.completed(), env.sb.accepted());

    // rst_n falls between the samples of a cycle and its rising edge
    bench.before_next_edge([&bench] { bench.assert_reset(); });
    bench.step();
    bench.step(bench.range(1, 6));
    bench.release_reset();
    while (bench.in_reset()) bench.step();
    env.forget_state();
#if defined(SPB_BUILD_INLINE)
    bench.sink().stall(false);
#endif

    // Every register back at its reset value
    const struct {
      uint32_t addr;
      uint32_t value;
    } global[] = {{SPB_CTRL, SPB_CTRL_ENABLE}, {SPB_STATUS, SPB_STATUS_IDLE}, {SPB_IRQ_STATUS, 0},
                  {SPB_IRQ_ENABLE, 0},         {SPB_SHADOW_FREE, 0},         {SPB_VALIDATE_DONE, 0},
                  {SPB_ACCEPTED, 0},           {SPB_COMPLETED, 0},           {SPB_ERROR_INFO, 0}};
    for (const auto& g : global) {
      const uint32_t got = apb.rd(g.addr);
      if (got != g.value) fail("after reset: register 0x%03x reads 0x%08x, 0x%08x expected", g.addr, got, g.value);
    }
    for (int s = 0; s < kSlots; ++s) env.check_slot(s, strf("after reset, slot %d", s));
#if defined(SPB_BUILD_OFFLOAD)
    for (int r = 0; r < kRings; ++r)
      for (uint32_t offset = SPB_RING_SQ_BASE_LO; offset <= SPB_RING_STATUS; offset += 4) {
        const uint32_t got = apb.rd(reg::ring(r, offset));
        if (got != 0) fail("after reset: ring %d register 0x%02x reads 0x%08x, 0 expected", r, offset, got);
      }
#endif
    if (bench.top().irq) fail("irq high after reset");
  }

  // Normal operation afterwards
  start_traffic(8, 0x6000);
  env.drain(kWaitLimit, "jobs after the resets");
  check_quiet_end(env);
  check_seqs(env);
}
