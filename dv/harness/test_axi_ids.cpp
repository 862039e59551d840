// =============================================================================
// test_axi_ids.cpp : response IDs and completion ring resizing
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include <algorithm>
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

constexpr int kSlot = 0;
constexpr uint64_t kWaitLimit = 200000;
constexpr int kWrongId = 5;

void expect_abort(Env& env, int queue, int tag, int cause) {
  Expected* e = env.sb.find(queue, tag);
  if (!e) fail("harness: job tag 0x%04x on queue %d is not outstanding", tag, queue);
  spb::CopyView view;
  view.gen = e->cpl.gen;
  e->cpl = spb::aborted_job(e->job, view, cause);
}

void clean_job(Env& env, int harq, int tag, int ring, bool new_data = true) {
  Bench& bench = env.bench;
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);
  const int rv = bench.range(0, 3);
  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  env.send(decode_job(prof, kSlot, rv, harq, new_data, tag, clean_llr(prof, der, rv, info, 40)), ring);
}

void check_cause(Env& env, int bit, const char* what) {
  const uint32_t status = env.apb.rd(SPB_IRQ_STATUS);
  if (!(status >> bit & 1)) fail("%s: IRQ_STATUS reads 0x%08x, cause bit %d not set", what, status, bit);
  env.apb.wr(SPB_IRQ_STATUS, 1u << bit);
}

void check_info(Env& env, uint32_t want, const char* what) {
  const uint32_t got = env.apb.rd(SPB_ERROR_INFO);
  if (got != want) fail("%s: ERROR_INFO reads 0x%08x, 0x%08x expected", what, got, want);
}

uint32_t ring_status(Env& env, int r) { return env.apb.rd(reg::ring(r, SPB_RING_STATUS)); }

void check_running(Env& env, int r, const char* what) {
  const uint32_t status = ring_status(env, r);
  if (status & (SPB_RING_STATUS_DESC_ERROR | SPB_RING_STATUS_CPL_ERROR | SPB_RING_STATUS_STOPPED))
    fail("%s: ring %d STATUS reads 0x%08x, no error and not stopped expected", what, r, status);
}

}  // namespace

// -----------------------------------------------------------------------------
// Non-zero RID and BID
// -----------------------------------------------------------------------------
// A response with an ID other than 0 carries OKAY here and still counts as an
// error response on the transfer it completes in request order. Every kind of
// transfer is hit once: LLR, HARQ, encode information and descriptor reads,
// output, HARQ and completion writes.
SPB_TEST(axi_ids, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 15;
  mem.traffic.ready_stall = 15;
  mem.max_latency = 12;
  env.load(kSlot, case_profile("small64"));
  env.clear_w1c();
  env.enable();
  for (int r = 0; r < 2; ++r) env.setup_ring(r, 4, 4, 0);
  env.sb.exact_seq = false;
  int tag = 0x2000;
  int proc = 0;
  auto next_proc = [&] { return proc++ % 16; };

  // First record write response of a ring with a wrong BID
  uint64_t bad_record_lo = 0;
  uint64_t bad_record_hi = 0;
  bool bad_record_seen = false;
  auto env_done = mem.on_write_done;
  mem.on_write_done = [&, env_done](uint64_t addr, int beats, int resp) {
    if (addr >= bad_record_lo && addr < bad_record_hi && bench.top().axi_bid != 0) bad_record_seen = true;
    env_done(addr, beats, resp);
  };

  // Data read
  {
    const int r = 0;
    const uint64_t mark = env.alloc(0, 16);
    const int t = tag++;
    clean_job(env, next_proc(), t, r);
    mem.add_error({false, mark, env.sb.find(r, t)->out_addr, -1, kAxiRespOkay, 1, kWrongId});
    expect_abort(env, r, t, spb::CAUSE_AXI_READ);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "LLR read with a wrong RID");
    check_info(env, uint32_t(r), "LLR read with a wrong RID");
    check_cause(env, SPB_IRQ_DATA_ERROR, "LLR read with a wrong RID");
    check_running(env, r, "LLR read with a wrong RID");
  }

  // Data write
  {
    const int r = 1;
    const int t = tag++;
    clean_job(env, next_proc(), t, r);
    const uint64_t out = env.sb.find(r, t)->out_addr;
    mem.add_error({true, out, out + 512, -1, kAxiRespOkay, 1, kWrongId});
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "output write with a wrong BID");
    check_info(env, uint32_t(r) | SPB_ERROR_INFO_WRITE, "output write with a wrong BID");
    check_cause(env, SPB_IRQ_DATA_ERROR, "output write with a wrong BID");
    check_running(env, r, "output write with a wrong BID");
  }

  // HARQ old-buffer read of a retransmission
  {
    const int r = 0;
    const int p = next_proc();
    const int first = tag++;
    clean_job(env, p, first, r);
    const uint64_t harq = env.sb.find(r, first)->harq_addr;
    wait_for(env, [&] { return completed(env, r, first); }, kWaitLimit, "job before the HARQ read");
    mem.add_error({false, harq, harq + 4096, -1, kAxiRespOkay, 1, kWrongId});
    const int t = tag++;
    clean_job(env, p, t, r, false);
    expect_abort(env, r, t, spb::CAUSE_AXI_READ);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "HARQ read with a wrong RID");
    check_info(env, uint32_t(r), "HARQ read with a wrong RID");
    check_cause(env, SPB_IRQ_DATA_ERROR, "HARQ read with a wrong RID");
    check_running(env, r, "HARQ read with a wrong RID");
  }

  // HARQ write-back
  {
    const int r = 1;
    const int t = tag++;
    clean_job(env, next_proc(), t, r);
    const uint64_t harq = env.sb.find(r, t)->harq_addr;
    mem.add_error({true, harq, harq + 4096, -1, kAxiRespOkay, 1, kWrongId});
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "HARQ write-back with a wrong BID");
    check_info(env, uint32_t(r) | SPB_ERROR_INFO_WRITE, "HARQ write-back with a wrong BID");
    check_cause(env, SPB_IRQ_DATA_ERROR, "HARQ write-back with a wrong BID");
    check_running(env, r, "HARQ write-back with a wrong BID");
  }

  // Information read of an encode job
  {
    const int r = 0;
    const uint64_t mark = env.alloc(0, 16);
    const spb::Profile& prof = case_profile("small64");
    spb::Job job;
    job.op = spb::OP_ENCODE;
    job.slot = kSlot;
    job.rv = bench.range(0, 3);
    job.tag = tag++;
    job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(prof)));
    job.length = int(job.input.size());
    env.send(job, r);
    mem.add_error({false, mark, env.sb.find(r, job.tag)->out_addr, -1, kAxiRespOkay, 1, kWrongId});
    expect_abort(env, r, job.tag, spb::CAUSE_AXI_READ);
    wait_for(env, [&] { return completed(env, r, job.tag); }, kWaitLimit, "encode information read with a wrong RID");
    check_info(env, uint32_t(r), "encode information read with a wrong RID");
    check_cause(env, SPB_IRQ_DATA_ERROR, "encode information read with a wrong RID");
    check_running(env, r, "encode information read with a wrong RID");
  }

  // Descriptor read stops the ring and leaves the descriptor unconsumed
  {
    const int r = 0;
    Ring& g = env.ring[r];
    const uint32_t index = g.sq_tail;
    const uint64_t at = g.sq_base + uint64_t(SPB_DESC_BYTES) * index;
    mem.add_error({false, at, at + SPB_DESC_BYTES, -1, kAxiRespOkay, 1, kWrongId});
    const int t = tag++;
    clean_job(env, next_proc(), t, r);
    wait_for(env, [&] { return (ring_status(env, r) & SPB_RING_STATUS_DESC_ERROR) != 0; }, kWaitLimit,
             "DESC_ERROR after a descriptor read with a wrong RID");
    const uint32_t head = env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
    if (head != index) fail("ring %d SQ_HEAD reads %u after the failed fetch of descriptor %u", r, head, index);
    if (completed(env, r, t)) fail("job tag 0x%04x completed while its ring is stopped", t);
    check_info(env, uint32_t(r) | SPB_ERROR_INFO_DESC, "descriptor read with a wrong RID");
    check_cause(env, SPB_IRQ_DESC_ERROR, "descriptor read with a wrong RID");
    env.apb.wr(reg::ring(r, SPB_RING_STATUS), SPB_RING_STATUS_DESC_ERROR);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "job after the descriptor fetch restart");
    check_running(env, r, "restart after the descriptor read");
  }

  // Completion write stops the ring and keeps the record
  {
    const int r = 1;
    const Ring& g = env.ring[r];
    bad_record_lo = g.cq_base;
    bad_record_hi = g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size();
    mem.add_error({true, bad_record_lo, bad_record_hi, -1, kAxiRespOkay, 1, kWrongId});
    const int t = tag++;
    clean_job(env, next_proc(), t, r);
    wait_for(env, [&] { return bad_record_seen; }, kWaitLimit, "completion write with a wrong BID");
    bench.step(500);
    const uint32_t status = ring_status(env, r);
    if (!(status & SPB_RING_STATUS_CPL_ERROR) || !(status & SPB_RING_STATUS_STOPPED))
      fail("ring %d STATUS reads 0x%08x after a completion write with a wrong BID, CPL_ERROR and stopped expected",
           r, status);
    if (completed(env, r, t)) fail("job tag 0x%04x completed although its record write failed", t);
    check_info(env, uint32_t(r) | SPB_ERROR_INFO_WRITE | SPB_ERROR_INFO_CPL, "completion write with a wrong BID");
    check_cause(env, SPB_IRQ_CPL_ERROR, "completion write with a wrong BID");
    env.restart_ring(r, SPB_RING_STATUS_CPL_ERROR);
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, "held record after the restart");
    check_running(env, r, "restart after the completion write");
  }

  for (int i = 0; i < 6; ++i) clean_job(env, next_proc(), tag++, i % 2);
  env.drain(kWaitLimit, "jobs after the wrong IDs");
  env.check_counters();
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d\n", env.sb.completed(), n[0], n[1], n[2]);
  if (n[spb::ST_ABORTED] != 5) fail("%d jobs aborted, 5 expected", n[spb::ST_ABORTED]);
}

// -----------------------------------------------------------------------------
// CQ_SIZE written while the ring is disabled
// -----------------------------------------------------------------------------
// CQ_TAIL advances modulo the CQ_SIZE in effect when a record write gets its
// response, and a record goes to index CQ_TAIL modulo CQ_SIZE. The ring is
// resized between 4 and 16 entries inside one 16-entry buffer.
SPB_TEST(cq_size_in_flight, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 10));
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 10;
  mem.traffic.ready_stall = 10;
  mem.max_latency = 8;
  env.load(kSlot, case_profile("small64"));
  env.clear_w1c();
  env.enable();
  const int r = 0;
  env.setup_ring(r, 4, 4, 0);
  Ring& g = env.ring[r];
  const uint64_t buffer_end = g.cq_base + uint64_t(SPB_CPL_BYTES) * 16;
  int tag = 0x3000;
  int proc = 0;

  // Records in flight, and every record inside the ring's current size
  int records_in_flight = 0;
  bool gate = false;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    if (addr >= g.cq_base && addr < buffer_end) {
      const uint64_t index = (addr - g.cq_base) / SPB_CPL_BYTES;
      if (index >= g.cq_size())
        fail("completion record written at index %llu, outside the ring of %u entries", (unsigned long long)index,
             g.cq_size());
      ++records_in_flight;
    }
    env_aw(addr, beats);
  };
  auto env_done = mem.on_write_done;
  mem.on_write_done = [&, env_done](uint64_t addr, int beats, int resp) {
    if (addr >= g.cq_base && addr < buffer_end) --records_in_flight;
    env_done(addr, beats, resp);
  };
  mem.write_gate = [&](uint64_t lo, uint64_t) { return gate && lo >= g.cq_base && lo < buffer_end; };

  auto run_jobs = [&](int count, const char* what) {
    for (int i = 0; i < count; ++i) clean_job(env, proc++ % 16, tag++, r);
    env.drain(kWaitLimit, what);
  };
  auto set_enable = [&](bool on) { env.apb.wr(reg::ring(r, SPB_RING_CTRL), on ? SPB_RING_CTRL_ENABLE : 0); };

  // Resize with the ring disabled and nothing in flight
  auto write_size = [&](int log2, const char* what) {
    if (env.apb.write(reg::ring(r, SPB_RING_CQ_SIZE), uint32_t(log2), Resp::ANY).error)
      fail("%s: CQ_SIZE write refused on a disabled ring", what);
  };
  auto follow_size = [&](int log2) {
    g.cq_log2 = log2;
    g.cq_next %= g.cq_size();
    g.cq_aw = g.cq_next;
    env.apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), g.cq_next);
    g.cq_head = g.cq_next;
  };
  auto resize = [&](int log2, const char* what) {
    write_size(log2, what);
    follow_size(log2);
  };
  auto check_tail = [&](const char* what) {
    const uint32_t tail = env.apb.rd(reg::ring(r, SPB_RING_CQ_TAIL));
    if (tail != g.cq_next)
      fail("%s: CQ_TAIL reads %u, %u expected with %u entries", what, tail, g.cq_next, g.cq_size());
  };

  // One record in flight across the resize, at the given index. Sizes are
  // powers of two, so the ring model may count the record in the larger of
  // the two sizes and reduce the index afterwards.
  auto resize_in_flight = [&](uint32_t index, int log2, const char* what) {
    if (g.cq_next > index) fail("harness: CQ_TAIL %u is past index %u", g.cq_next, index);
    run_jobs(int(index - g.cq_next), what);
    gate = true;
    clean_job(env, proc++ % 16, tag++, r);
    wait_for(env, [&] { return records_in_flight == 1; }, kWaitLimit, strf("%s: record write", what));
    bench.step(bench.range(0, 20));
    set_enable(false);
    write_size(log2, what);
    g.cq_log2 = std::max(g.cq_log2, log2);
    gate = false;
    wait_for(env, [&] { return records_in_flight == 0; }, kWaitLimit, strf("%s: record response", what));
    follow_size(log2);
    check_tail(what);
    set_enable(true);
  };

  // Start at 4 entries
  set_enable(false);
  resize(2, "start");
  set_enable(true);
  run_jobs(2, "first records");

  // Grow while the record at the last index is in flight: no wrap
  resize_in_flight(3, 4, "grow in flight");
  const int phase_before = g.phase;
  run_jobs(3, "records after growing");
  if (g.phase != phase_before) fail("harness: phase changed without a wrap");
  check_tail("after growing");

  // Shrink with nothing in flight and CQ_TAIL past the new size
  if (g.cq_next < 4) fail("harness: CQ_TAIL %u not past 4 entries", g.cq_next);
  set_enable(false);
  resize(2, "shrink idle");
  check_tail("shrink idle");
  set_enable(true);
  run_jobs(5, "records after shrinking");

  // Grow, then shrink while a record past the new size is in flight
  set_enable(false);
  resize(4, "grow idle");
  set_enable(true);
  resize_in_flight(5, 2, "shrink in flight");
  run_jobs(6, "records after the second shrink");
  env.check_counters();
  std::printf("%d jobs, CQ_TAIL %u of %u entries, phase %d\n", env.sb.completed(), g.cq_next, g.cq_size(), g.phase);
}

#endif
