// =============================================================================
// test_cpl.cpp : completion ring errors, resizing and job-path races
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include <algorithm>
#include <array>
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
constexpr int kLongSlot = 1;
constexpr int kEncodeSlot = 2;
constexpr uint64_t kWaitLimit = 200000;
constexpr uint64_t kStallLimit = 20000;
constexpr uint64_t kOutBytes = 512;
constexpr uint64_t kHarqBytes = 4096;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
spb::Job clean_job(Bench& bench, const spb::Profile& prof, int slot, int harq, bool new_data, int tag,
                   const std::vector<uint8_t>* info = nullptr) {
  const spb::Derived der = spb::validate(prof);
  const int rv = bench.range(0, 3);
  const auto bits = info ? *info : random_bits(bench.rng(), spb::info_bit_count(prof));
  return decode_job(prof, slot, rv, harq, new_data, tag, clean_llr(prof, der, rv, bits, 40));
}

spb::Job encode_job(Bench& bench, const spb::Profile& prof, int slot, int rv, int tag) {
  spb::Job job;
  job.op = spb::OP_ENCODE;
  job.slot = slot;
  job.rv = rv;
  job.tag = tag;
  job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(prof)));
  job.length = int(job.input.size());
  return job;
}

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

uint32_t ring_reg(Env& env, int r, uint32_t offset) { return env.apb.rd(reg::ring(r, offset)); }

void set_ring_enable(Env& env, int r, bool on) {
  env.apb.wr(reg::ring(r, SPB_RING_CTRL),
             (on ? SPB_RING_CTRL_ENABLE : 0) | SPB_SET(SPB_RING_CTRL_PRIORITY, env.ring[r].priority));
}

void setup(Bench& bench, Env& env) {
  bench.reset(bench.range(2, 6));
  bench.apb().set_max_gap(bench.range(0, 3));
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 10;
  mem.traffic.ready_stall = 10;
  mem.max_latency = 10;
  env.load(kSlot, case_profile("small64"));
  env.clear_w1c();
  env.enable();
}

// Software that follows the phase of the records in memory and moves CQ_HEAD
// itself, one record at a time
struct PhaseReader {
  Env& env;
  int ring = 0;
  uint32_t next = 0;
  int phase = 1;
  bool active = true;
  std::vector<std::array<uint32_t, 4>> seen;

  PhaseReader(Env& e, int r) : env(e), ring(r) {}

  // Every entry with the phase that software does not expect there next, so
  // that no stale record looks new. Entries below the next index are read
  // after the wrap.
  void clear_area() {
    const Ring& g = env.ring[ring];
    std::vector<uint8_t> area(size_t(SPB_CPL_BYTES) * g.cq_size(), 0);
    for (uint32_t i = 0; i < g.cq_size(); ++i) area[SPB_CPL_BYTES * i + 12] = uint8_t(i >= next ? phase ^ 1 : phase);
    env.bench.mem().poke(g.cq_base, area);
  }

  void poll() {
    if (!active) return;
    const Ring& g = env.ring[ring];
    auto& mem = env.bench.mem();
    for (;;) {
      const uint64_t at = g.cq_base + uint64_t(SPB_CPL_BYTES) * next;
      std::array<uint32_t, 4> words;
      for (int w = 0; w < 4; ++w) words[w] = mem.peek32(at + 4 * w);
      if (int(words[3] & 1) != phase) return;
      seen.push_back(words);
      next = (next + 1) % g.cq_size();
      if (next == 0) phase ^= 1;
      env.apb.wr(reg::ring(ring, SPB_RING_CQ_HEAD), next);
    }
  }

  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    const uint64_t start = env.bench.cycle();
    while (!done()) {
      if (env.bench.cycle() - start > limit) {
        const uint32_t tail = env.apb.rd(reg::ring(ring, SPB_RING_CQ_TAIL));
        const uint32_t head = env.apb.rd(reg::ring(ring, SPB_RING_CQ_HEAD));
        const uint32_t status = env.apb.rd(reg::ring(ring, SPB_RING_STATUS));
        fail("%s: not seen within %llu cycles (CQ_TAIL %u, CQ_HEAD %u, ring STATUS 0x%08x, %d of %d jobs completed)",
             what.c_str(), (unsigned long long)limit, tail, head, status, env.sb.completed(), env.sb.accepted());
      }
      poll();
      env.bench.step();
    }
  }

  // Every completion the scoreboard counted, read once, in order
  void check(const char* what) const {
    std::vector<Scoreboard::Done> done;
    for (const auto& d : env.sb.done_log)
      if (d.queue == ring) done.push_back(d);
    for (size_t i = 0; i < seen.size() && i < done.size(); ++i) {
      const int tag = int(SPB_GET(seen[i][0], SPB_CPL_TAG));
      const int seq = int(SPB_GET(seen[i][2], SPB_CPL_SEQ));
      if (tag != done[i].tag || seq != (done[i].seq & 0xFFFF))
        fail("%s: record %zu read by software is tag 0x%04x seq %d, the completion counted is tag 0x%04x seq %d",
             what, i, tag, seq, done[i].tag, done[i].seq);
    }
    if (seen.size() != done.size())
      fail("%s: software read %zu records by their phase, %zu completions counted", what, seen.size(), done.size());
  }
};

}  // namespace

// -----------------------------------------------------------------------------
// Failed record writes that reach memory
// -----------------------------------------------------------------------------
// Software follows the phase and moves CQ_HEAD past every record it reads,
// also past a record whose write got an error response but reached memory
// (Interface Specification, Section 4.4). The ring must go on after CPL_ERROR
// is cleared, and software must read each completion once. An 8-entry ring
// gets an SLVERR on a lone record, read before the restart, then OKAY with a
// wrong BID, read after it, then an SLVERR on the first of four records in
// flight, which span the wrap.
SPB_TEST(cpl_error_phase, 3000000) {
  Env env(bench);
  setup(bench, env);
  const spb::Profile& longp = case_profile("testcode");
  env.load(kLongSlot, longp);
  env.clear_w1c();
  const int r = 0;
  env.setup_ring(r, 4, 3, 0);
  Ring& g = env.ring[r];
  g.consume = false;
  PhaseReader reader(env, r);
  reader.clear_area();
  auto& mem = bench.mem();
  env.apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_CPL_ERROR);
  const spb::Profile& prof = case_profile("small64");
  int tag = 0x5000;
  int proc = 0;
  auto job = [&] { env.send(clean_job(bench, prof, kSlot, proc++ % 16, true, tag++), r); };
  auto record_range = [&](uint32_t index, uint64_t* lo, uint64_t* hi) {
    *lo = g.cq_base + uint64_t(SPB_CPL_BYTES) * index;
    *hi = *lo + SPB_CPL_BYTES;
  };

  // Record write errors and record writes in flight
  int errors = 0;
  int records_in_flight = 0;
  auto in_ring = [&](uint64_t addr) {
    return addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size();
  };
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    if (in_ring(addr)) records_in_flight += beats;
    env_aw(addr, beats);
  };
  auto env_done = mem.on_write_done;
  mem.on_write_done = [&, env_done](uint64_t addr, int beats, int resp) {
    if (in_ring(addr)) {
      records_in_flight -= beats;
      if (resp != kAxiRespOkay || bench.top().axi_bid != 0) ++errors;
    }
    env_done(addr, beats, resp);
  };

  auto check_stopped = [&](uint32_t tail, const char* what) {
    const uint32_t status = ring_reg(env, r, SPB_RING_STATUS);
    if (!(status & SPB_RING_STATUS_CPL_ERROR) || !(status & SPB_RING_STATUS_STOPPED))
      fail("%s: ring STATUS reads 0x%08x, CPL_ERROR and stopped expected", what, status);
    const uint32_t got = ring_reg(env, r, SPB_RING_CQ_TAIL);
    if (got != tail) fail("%s: CQ_TAIL reads %u, %u expected while CPL_ERROR is set", what, got, tail);
  };
  auto drain = [&](const char* what) {
    reader.run_until([&] { return env.sb.empty() && reader.seen.size() == env.sb.done_log.size(); }, kStallLimit,
                     what);
    reader.check(what);
  };

  // Records before the errors
  for (int i = 0; i < 3; ++i) job();
  drain("records before the errors");

  // SLVERR that lands; software reads it and moves CQ_HEAD before the restart
  {
    const char* what = "landed SLVERR record";
    const uint32_t t = g.cq_next;
    uint64_t lo, hi;
    record_range(t, &lo, &hi);
    AxiErrorRule rule{true, lo, hi, -1, kAxiRespSlverr, 1};
    rule.land = true;
    mem.add_error(rule);
    const int before = errors;
    const size_t read_before = reader.seen.size();
    job();
    reader.run_until([&] { return errors > before && reader.seen.size() > read_before; }, kWaitLimit, what);
    bench.step(200);
    reader.poll();
    check_stopped(t, what);
    const uint32_t head = ring_reg(env, r, SPB_RING_CQ_HEAD);
    std::printf("%s at index %u: software read it, CQ_HEAD %u\n", what, t, head);
    if (head != (t + 1) % g.cq_size()) fail("harness: CQ_HEAD %u after software read index %u", head, t);
    env.restart_ring(r, SPB_RING_STATUS_CPL_ERROR);
    for (int i = 0; i < 3; ++i) job();
    drain(what);
  }

  // Wrong BID with OKAY; software reads the record only after the restart
  {
    const char* what = "record with a wrong BID";
    const uint32_t t = g.cq_next;
    uint64_t lo, hi;
    record_range(t, &lo, &hi);
    mem.add_error({true, lo, hi, -1, kAxiRespOkay, 1, 7});
    const int before = errors;
    reader.active = false;
    job();
    wait_for(env, [&] { return errors > before; }, kWaitLimit, what);
    bench.step(200);
    check_stopped(t, what);
    env.restart_ring(r, SPB_RING_STATUS_CPL_ERROR);
    reader.active = true;
    for (int i = 0; i < 2; ++i) job();
    drain(what);
  }

  // Four records in flight, from index 6 across the wrap. A long failing
  // decode goes first, so the four jobs are accepted before any completes.
  // Their records are then held by a disabled ring, and the four record
  // responses are held until every AW is in.
  {
    const char* what = "four records in flight";
    while (g.cq_next != 6) {
      job();
      drain("records up to index 6");
    }
    const uint32_t accepted = env.apb.rd(SPB_ACCEPTED);
    const int completed_before = env.sb.completed();
    std::vector<uint64_t> outputs;
    const int rv = bench.range(0, 3);
    std::vector<int8_t> noise(spb::tx_bit_count(longp, rv));
    for (auto& x : noise) x = int8_t(bench.range(-20, 20));
    env.send(decode_job(longp, kLongSlot, rv, proc++ % 16, true, tag++, noise), r);
    outputs.push_back(env.sb.find(r, tag - 1)->out_addr);
    for (int i = 1; i < 4; ++i) {
      job();
      outputs.push_back(env.sb.find(r, tag - 1)->out_addr);
    }
    wait_for(env, [&] { return env.apb.rd(SPB_ACCEPTED) == accepted + 4; }, kWaitLimit, "acceptance of four jobs");
    set_ring_enable(env, r, false);
    int outputs_done = 0;
    auto count_outputs = mem.on_write_done;
    mem.on_write_done = [&, count_outputs](uint64_t addr, int beats, int resp) {
      for (uint64_t out : outputs)
        if (addr >= out && addr < out + kOutBytes) ++outputs_done;
      count_outputs(addr, beats, resp);
    };
    wait_for(env, [&] { return outputs_done >= 4 && mem.idle(); }, kWaitLimit, "outputs of four jobs");
    mem.on_write_done = count_outputs;
    bench.step(200);
    if (records_in_flight != 0 || env.sb.completed() != completed_before)
      fail("harness: records written while the ring is disabled");

    uint64_t lo, hi;
    record_range(g.cq_next, &lo, &hi);
    AxiErrorRule rule{true, lo, hi, -1, kAxiRespSlverr, 1};
    rule.land = true;
    mem.add_error(rule);
    bool hold_records = true;
    mem.write_gate = [&](uint64_t lo_addr, uint64_t) { return hold_records && in_ring(lo_addr); };
    const int before = errors;
    const size_t read_before = reader.seen.size();
    set_ring_enable(env, r, true);
    reader.run_until([&] { return records_in_flight >= 4; }, 5000,
                     "four record writes issued with their responses held");
    hold_records = false;
    reader.run_until([&] { return errors > before && records_in_flight == 0; }, kWaitLimit, what);
    reader.poll();
    const size_t read = reader.seen.size() - read_before;
    std::printf("%s: software read %zu records with the new phase before the restart, CQ_HEAD %u\n", what, read,
                reader.next);
    if (read != 4) fail("harness: software read %zu of the four records that reached memory", read);
    check_stopped(6, what);
    env.restart_ring(r, SPB_RING_STATUS_CPL_ERROR);
    for (int i = 0; i < 4; ++i) job();
    drain(what);
    mem.write_gate = nullptr;
  }

  // Once more around the ring
  for (int i = 0; i < 9; ++i) job();
  drain("records after the errors");
  env.check_counters();
  std::printf("jobs %d, %zu records read by their phase, CQ_TAIL %u phase %d\n", env.sb.completed(),
              reader.seen.size(), g.cq_next, g.phase);
}

// -----------------------------------------------------------------------------
// CQ_SIZE shrink and grow
// -----------------------------------------------------------------------------
// A CQ_SIZE write reduces CQ_TAIL modulo the new size at once and never
// changes the phase (Interface Specification, Section 3.3). From CQ_TAIL 7
// of 8 entries a change to 4 reads 3, and back to 8 still 3. From CQ_TAIL 4
// a change to 4 entries gives CQ_TAIL 0 with the phase kept. Software clears
// the record area before it enables the ring again.
SPB_TEST(cq_resize, 3000000) {
  Env env(bench);
  setup(bench, env);
  const int r = 0;
  env.setup_ring(r, 4, 3, 0);
  Ring& g = env.ring[r];
  g.consume = false;
  PhaseReader reader(env, r);
  reader.clear_area();
  const spb::Profile& prof = case_profile("small64");
  int tag = 0x6000;
  int proc = 0;
  auto run_jobs = [&](int count, const char* what) {
    for (int i = 0; i < count; ++i) env.send(clean_job(bench, prof, kSlot, proc++ % 16, true, tag++), r);
    reader.run_until([&] { return env.sb.empty() && reader.seen.size() == env.sb.done_log.size(); }, kWaitLimit,
                     what);
    reader.check(what);
  };
  auto tail = [&] { return ring_reg(env, r, SPB_RING_CQ_TAIL); };
  auto write_size = [&](int log2, const char* what) {
    if (env.apb.write(reg::ring(r, SPB_RING_CQ_SIZE), uint32_t(log2), Resp::ANY).error)
      fail("%s: CQ_SIZE write refused on a disabled ring", what);
  };
  // Software's side of a resize: CQ_TAIL reduced, phase kept, records cleared
  auto follow = [&](int log2) {
    g.cq_log2 = log2;
    g.cq_next %= g.cq_size();
    g.cq_aw = g.cq_next;
    reader.next = g.cq_next;
    reader.phase = g.phase;
  };
  auto restart = [&](const char* what) {
    reader.clear_area();
    env.apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), g.cq_next);
    g.cq_head = g.cq_next;
    const uint32_t got = tail();
    if (got != g.cq_next) fail("%s: CQ_TAIL reads %u before the ring is enabled, %u expected", what, got, g.cq_next);
    set_ring_enable(env, r, true);
  };

  // Shrink from CQ_TAIL 7 of 8, then grow back
  run_jobs(7, "seven records");
  if (tail() != 7) fail("CQ_TAIL reads %u after seven records, 7 expected", tail());
  set_ring_enable(env, r, false);
  write_size(2, "shrink to 4 entries");
  follow(2);
  uint32_t got = tail();
  std::printf("CQ_TAIL 7 of 8 entries reads %u after a change to 4 entries\n", got);
  if (got != 3) fail("CQ_TAIL 7 of 8 entries reads %u after a change to 4 entries, 3 expected", got);
  write_size(3, "grow to 8 entries");
  follow(3);
  got = tail();
  std::printf("and reads %u after the change back to 8 entries\n", got);
  if (got != 3) fail("CQ_TAIL reads %u after a shrink from 7 to 3 and a change back to 8 entries, 3 expected", got);
  restart("shrink and grow");
  const int phase_before = g.phase;
  run_jobs(4, "records after the shrink and grow");
  if (g.cq_next != 7 || g.phase != phase_before) fail("harness: ring model at %u phase %d", g.cq_next, g.phase);
  run_jobs(2, "records across the wrap");
  if (g.phase == phase_before) fail("harness: ring model did not wrap");

  // Shrink that reduces CQ_TAIL to 0 keeps the phase
  while (g.cq_next != 4) run_jobs(1, "records up to index 4");
  const int phase_kept = g.phase;
  set_ring_enable(env, r, false);
  write_size(2, "shrink to CQ_TAIL 0");
  follow(2);
  got = tail();
  if (got != 0) fail("CQ_TAIL 4 of 8 entries reads %u after a change to 4 entries, 0 expected", got);
  write_size(3, "grow after CQ_TAIL 0");
  follow(3);
  restart("shrink to CQ_TAIL 0");
  if (g.phase != phase_kept) fail("harness: phase changed by a resize in the ring model");
  run_jobs(3, "records after a shrink to CQ_TAIL 0");
  env.check_counters();
  std::printf("jobs %d, CQ_TAIL %u phase %d\n", env.sb.completed(), g.cq_next, g.phase);
}

// -----------------------------------------------------------------------------
// Abort and an error response on the output write
// -----------------------------------------------------------------------------
// Both orders end the job as ABORTED with cause AXI_WRITE and raise
// DATA_ERROR (Interface Specification, Section 8). The error comes second on
// a decode job, whose output is one burst held at its response. It comes first
// on an encode job with two output bursts, where the abort meets the second
// response still owed.
SPB_TEST(abort_write_error, 3000000) {
  Env env(bench);
  setup(bench, env);
  const spb::Profile& big = case_profile("gf64_n682_nm32");
  env.load(kEncodeSlot, big);
  env.clear_w1c();
  const int r = 0;
  env.setup_ring(r, 4, 4, 0);
  auto& mem = bench.mem();
  env.apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_DATA_ERROR);
  const spb::Profile& prof = case_profile("small64");
  int tag = 0x7000;

  uint64_t gate_lo = 0, gate_hi = 0;
  bool gate = false;
  mem.write_gate = [&](uint64_t lo, uint64_t) { return gate && lo >= gate_lo && lo < gate_hi; };
  int output_aw = 0;
  int output_errors = 0;
  uint64_t out_lo = 0, out_hi = 0;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    if (addr >= out_lo && addr < out_hi) ++output_aw;
    env_aw(addr, beats);
  };
  auto env_done = mem.on_write_done;
  mem.on_write_done = [&, env_done](uint64_t addr, int beats, int resp) {
    if (addr >= out_lo && addr < out_hi && resp != kAxiRespOkay) ++output_errors;
    env_done(addr, beats, resp);
  };
  auto check_outcome = [&](int t, const char* what) {
    wait_for(env, [&] { return completed(env, r, t); }, kWaitLimit, what);
    const uint32_t info = env.apb.rd(SPB_ERROR_INFO);
    if (info != (uint32_t(r) | SPB_ERROR_INFO_WRITE)) fail("%s: ERROR_INFO reads 0x%08x", what, info);
    const uint32_t irq = env.apb.rd(SPB_IRQ_STATUS);
    if (!(irq >> SPB_IRQ_DATA_ERROR & 1)) fail("%s: IRQ_STATUS reads 0x%08x, DATA_ERROR expected", what, irq);
    if (!bench.top().irq) fail("%s: irq low with DATA_ERROR pending and enabled", what);
    env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_DATA_ERROR);
  };

  // Abort first, then the error response
  for (int round = 0; round < 2; ++round) {
    const int t = tag++;
    env.send(clean_job(bench, prof, kSlot, 1 + round, true, t), r);
    Expected& e = accepted_job(env, r, t);
    out_lo = e.out_addr;
    out_hi = e.out_addr + kOutBytes;
    mem.add_error({true, out_lo, out_hi, -1, kAxiRespSlverr, 1});
    output_aw = 0;
    output_errors = 0;
    gate_lo = out_lo;
    gate_hi = out_hi;
    gate = true;
    wait_for(env, [&] { return output_aw > 0; }, kWaitLimit, "output write of the decode job");
    bench.step(bench.range(0, 40));
    abort_job(env, r, t);
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    bench.step(bench.range(10, 100));
    if (completed(env, r, t)) fail("decode job completed with its output write response held");
    gate = false;
    check_outcome(t, "abort, then an output write error");
    if (output_errors != 1) fail("harness: %d output write errors", output_errors);
  }

  // Error response on the first output burst, abort while the second is owed
  for (int round = 0; round < 2; ++round) {
    const int t = tag++;
    env.send(encode_job(bench, big, kEncodeSlot, 0, t), r);
    Expected& e = accepted_job(env, r, t);
    const int bytes = int(e.cpl.out.size());
    if (bytes <= 16 * kAxiBeatBytes) fail("harness: encode output of %d bytes fits one burst", bytes);
    out_lo = e.out_addr;
    out_hi = e.out_addr + kOutBytes;
    mem.add_error({true, out_lo, out_lo + kAxiBeatBytes, -1, kAxiRespSlverr, 1});
    output_aw = 0;
    output_errors = 0;
    gate_lo = out_lo + kAxiBeatBytes;
    gate_hi = out_hi;
    gate = true;
    wait_for(env, [&] { return output_errors > 0 && output_aw >= 2; }, kWaitLimit,
             "error response on the first output burst of the encode job");
    bench.step(bench.range(0, 20));
    abort_job(env, r, t);
    expect_abort(env, r, t, spb::CAUSE_AXI_WRITE);
    bench.step(bench.range(10, 100));
    if (completed(env, r, t)) fail("encode job completed with its second output write response held");
    gate = false;
    check_outcome(t, "output write error, then abort");
  }

  // Later jobs run normally
  for (int i = 0; i < 3; ++i) env.send(clean_job(bench, prof, kSlot, 4 + i, true, tag++), r);
  env.drain(kWaitLimit, "jobs after the aborts");
  env.check_counters();
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d aborted %d\n", env.sb.completed(), n[0], n[2]);
  if (n[spb::ST_ABORTED] != 4) fail("%d jobs aborted, 4 expected", n[spb::ST_ABORTED]);
}

// -----------------------------------------------------------------------------
// Abort with several output writes owed
// -----------------------------------------------------------------------------
// A long failing decode is followed by two short jobs, whose streams end while
// it decodes. The memory holds every write response from the long job's output
// write on, so the short jobs' outputs are written behind it, and the first
// short job is aborted with at least two output writes owed. An encode job
// with two output bursts is then aborted with both responses owed. Only the
// aborted jobs end as ABORTED with cause SW_ABORT (Interface Specification,
// Section 5.4), and the aborted decode job's process keeps its buffer.
SPB_TEST(abort_wb_data_multi, 3000000) {
  Env env(bench);
  setup(bench, env);
  const spb::Profile& longp = case_profile("testcode");
  const spb::Profile& big = case_profile("gf64_n682_nm32");
  env.load(kLongSlot, longp);
  env.load(kEncodeSlot, big);
  env.clear_w1c();
  const int r = 0;
  env.setup_ring(r, 4, 4, 0);
  auto& mem = bench.mem();
  const spb::Profile& prof = case_profile("small64");
  int tag = 0x7400;

  std::vector<std::pair<uint64_t, uint64_t>> outputs;
  int output_aw = 0;
  auto env_aw = mem.on_aw;
  mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
    for (const auto& o : outputs)
      if (addr >= o.first && addr < o.second) ++output_aw;
    env_aw(addr, beats);
  };
  bool gate = false;
  uint64_t gate_lo = 0, gate_hi = 0;
  mem.write_gate = [&](uint64_t lo, uint64_t) { return gate && lo >= gate_lo && lo < gate_hi; };

  for (int round = 0; round < 2; ++round) {
    outputs.clear();
    output_aw = 0;
    std::vector<int> tags;
    const int rv = bench.range(0, 3);
    std::vector<int8_t> noise(spb::tx_bit_count(longp, rv));
    for (auto& x : noise) x = int8_t(bench.range(-20, 20));
    tags.push_back(tag);
    env.send(decode_job(longp, kLongSlot, rv, 4 * round, true, tag++, noise), r);
    for (int i = 1; i < 3; ++i) {
      tags.push_back(tag);
      env.send(clean_job(bench, prof, kSlot, 4 * round + i, true, tag++), r);
    }
    for (int t : tags) {
      const Expected& e = accepted_job(env, r, t);
      outputs.push_back({e.out_addr, e.out_addr + kOutBytes});
    }
    gate_lo = outputs[0].first;
    gate_hi = outputs[0].second;
    gate = true;
    wait_for(env, [&] { return output_aw >= 2; }, kWaitLimit, "output writes of the long job and the next");
    for (int i = 0; i < 2000 && output_aw < 3; ++i) {
      service(env);
      bench.step();
    }
    const int owed = output_aw;
    bench.step(bench.range(0, 60));
    const uint32_t status = env.apb.rd(SPB_STATUS);
    if (status & SPB_STATUS_IDLE) fail("STATUS.IDLE set with output write responses owed");
    abort_job(env, r, tags[1]);
    expect_abort(env, r, tags[1], spb::CAUSE_SW_ABORT);
    bench.step(bench.range(20, 200));
    for (int t : tags)
      if (completed(env, r, t)) fail("job tag 0x%04x completed with output write responses held", t);
    gate = false;
    env.drain(kWaitLimit, "jobs with their output writes held");
    std::printf("round %d: second of three jobs aborted with %d output writes owed\n", round, owed);

    // The aborted job's process keeps its buffer
    const int retx = tag++;
    env.send(clean_job(bench, prof, kSlot, 4 * round + 1, false, retx), r);
    if (accepted_job(env, r, retx).cpl.harq_erased)
      fail("harness: the retransmission after the abort sees an erased buffer in the model");
    env.drain(kWaitLimit, "retransmission after the abort");
  }

  // Encode job with both output bursts owed
  {
    outputs.clear();
    output_aw = 0;
    const int t = tag++;
    env.send(encode_job(bench, big, kEncodeSlot, 0, t), r);
    const Expected& e = accepted_job(env, r, t);
    if (e.cpl.out.size() <= size_t(16 * kAxiBeatBytes)) fail("harness: encode output fits one burst");
    outputs.push_back({e.out_addr, e.out_addr + kOutBytes});
    gate_lo = e.out_addr;
    gate_hi = e.out_addr + kOutBytes;
    gate = true;
    wait_for(env, [&] { return output_aw >= 2; }, kWaitLimit, "both output bursts of the encode job");
    bench.step(bench.range(0, 40));
    abort_job(env, r, t);
    expect_abort(env, r, t, spb::CAUSE_SW_ABORT);
    bench.step(bench.range(20, 200));
    if (completed(env, r, t)) fail("encode job completed with its output write responses held");
    gate = false;
    env.drain(kWaitLimit, "encode job aborted with two output writes owed");
  }

  env.check_counters();
  const uint32_t info = env.apb.rd(SPB_ERROR_INFO);
  if (info != 0) fail("ERROR_INFO reads 0x%08x after aborts alone", info);
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d aborted %d\n", env.sb.completed(), n[0], n[2]);
  if (n[spb::ST_ABORTED] != 3) fail("%d jobs aborted, 3 expected", n[spb::ST_ABORTED]);
}

// -----------------------------------------------------------------------------
// Two Offload jobs holding different HARQ processes
// -----------------------------------------------------------------------------
// The memory holds the response of the first job's HARQ write-back. The next
// job, a retransmission on another process, must read its old buffer and
// write its own buffer back meanwhile, and the first job still completes
// first (Interface Specification, Sections 5.3 and 8).
SPB_TEST(harq_two_holders, 3000000) {
  Env env(bench);
  setup(bench, env);
  const spb::Profile& longp = case_profile("testcode");
  env.load(kLongSlot, longp);
  env.clear_w1c();
  const int r = 0;
  env.setup_ring(r, 4, 4, 0);
  auto& mem = bench.mem();
  int tag = 0x7800;

  for (int round = 0; round < 3; ++round) {
    const int first_proc = 2 * round;
    const int second_proc = 2 * round + 1;

    // A valid buffer on the second process
    std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(longp));
    const int setup_tag = tag++;
    env.send(clean_job(bench, longp, kLongSlot, second_proc, true, setup_tag, &info), r);
    env.drain(kWaitLimit, "job that fills the second process");

    uint64_t first_harq = 0, second_harq = 0;
    bool hold = false;
    bool second_read = false, second_write = false;
    mem.write_gate = [&](uint64_t lo, uint64_t) { return hold && lo >= first_harq && lo < first_harq + kHarqBytes; };
    auto env_aw = mem.on_aw;
    mem.on_aw = [&, env_aw](uint64_t addr, int beats) {
      if (hold && addr >= second_harq && addr < second_harq + kHarqBytes) second_write = true;
      env_aw(addr, beats);
    };
    mem.on_read_done = [&](uint64_t addr, int, int) {
      if (hold && addr >= second_harq && addr < second_harq + kHarqBytes) second_read = true;
    };

    const int first = tag++;
    const int second = tag++;
    env.send(clean_job(bench, longp, kLongSlot, first_proc, true, first), r);
    first_harq = accepted_job(env, r, first).harq_addr;
    hold = true;
    env.send(clean_job(bench, longp, kLongSlot, second_proc, false, second, &info), r);
    const Expected& e = accepted_job(env, r, second);
    second_harq = e.harq_addr;
    if (e.cpl.harq_erased) fail("harness: the retransmission sees an erased buffer in the model");
    wait_for(env, [&] { return second_read && second_write; }, kWaitLimit,
             "old-buffer read and write-back of the second process while the first write-back response is owed");
    bench.step(bench.range(0, 200));
    if (completed(env, r, first) || completed(env, r, second))
      fail("a job completed with the first HARQ write-back response held");
    hold = false;
    env.drain(kWaitLimit, "two jobs on different processes");
    const auto& log = env.sb.done_log;
    if (log.size() < 2 || log[log.size() - 2].tag != first || log.back().tag != second)
      fail("the jobs on different processes did not complete in acceptance order");
    mem.on_aw = env_aw;
    mem.on_read_done = nullptr;
    mem.write_gate = nullptr;
    std::printf("round %d: processes %d and %d held at once\n", round, first_proc, second_proc);
  }
  env.check_counters();
}

#endif
