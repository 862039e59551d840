// =============================================================================
// test_probe.cpp : port-level rules not reached by other tests
// =============================================================================
#include <cstdio>
#include <functional>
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

constexpr int kGoodSlot = 0;
constexpr int kBadSlot = 1;
constexpr int kEmptySlot = 2;
constexpr int kPlainSlot = 3;
constexpr int kLongSlot = 5;
constexpr uint64_t kWaitLimit = 200000;
constexpr int kStreamBeatLlrs = 8;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
void wait_done(Env& env, int queue, int tag, const std::string& what) {
  wait_for(env, [&] { return completed(env, queue, tag); }, kWaitLimit, what);
}

// The model's outcome is the one the case is built for
void expect_model(Env& env, int queue, int tag, int status, int cause, int erased = -1) {
  const Expected& e = accepted_job(env, queue, tag);
  if (e.cpl.status != status || e.cpl.cause != cause)
    fail("harness: model gives %s for tag 0x%04x, status %d cause %d intended", describe(e.cpl).c_str(), tag, status,
         cause);
  if (erased >= 0 && int(e.cpl.harq_erased) != erased)
    fail("harness: model gives harq_erased %d for tag 0x%04x, %d intended", int(e.cpl.harq_erased), tag, erased);
}

void abort_write(Env& env, uint32_t value) { env.apb.wr(SPB_ABORT, value); }

uint32_t abort_word(int ring, int tag) {
  return SPB_ABORT_GO | SPB_SET(SPB_ABORT_RING, ring) | SPB_SET(SPB_ABORT_TAG, tag);
}

void print_tally(Env& env) {
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], env.sb.harq_erased);
}

void quiet_end(Env& env) {
  env.drain(kWaitLimit, "");
  for (int i = 0; i < 1000; ++i) {
    service(env);
    env.bench.step();
  }
  env.check_counters();
  print_tally(env);
}

spb::Job clean_frame(Bench& bench, const spb::Profile& prof, int slot, int rv, int harq, bool new_data, int tag,
                     const std::vector<uint8_t>& info) {
  const spb::Derived der = spb::validate(prof);
  return decode_job(prof, slot, rv, harq, new_data, tag, clean_llr(prof, der, rv, info, bench.range(20, 50)));
}

spb::Job random_frame(Bench& bench, const spb::Profile& prof, int slot, int rv, int harq, int tag) {
  std::vector<int8_t> llr(size_t(spb::tx_bit_count(prof, rv)));
  for (auto& x : llr) x = int8_t(bench.range(-20, 20));
  return decode_job(prof, slot, rv, harq, true, tag, llr);
}

// Input of another length than the profile asks for
spb::Job resized(spb::Job job, int length, Bench& bench) {
  const size_t old = job.input.size();
  job.input.resize(size_t(length));
  for (size_t i = old; i < job.input.size(); ++i) job.input[i] = uint8_t(bench.rand32());
  job.length = length;
  return job;
}

uint32_t irq_status(Env& env) { return env.apb.rd(SPB_IRQ_STATUS); }

}  // namespace

// -----------------------------------------------------------------------------
// Status precedence, and the HARQ process left alone by jobs that fail a check
// -----------------------------------------------------------------------------
SPB_TEST(probe_precedence, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& good = case_profile("small64");

  // Good, bad (and not encodable), never committed, good but not encodable
  spb::Profile bad = good;
  bad.entry[7] &= ~(0xFFu << 10);
  bad.encodable = false;
  if (spb::validate(bad).cause != spb::PROF_COEF) fail("harness: the bad profile is not bad by COEF");
  spb::Profile plain = good;
  plain.encodable = false;
  env.load(kGoodSlot, good);
  env.load(kBadSlot, bad);
  env.load(kPlainSlot, plain);
  env.clear_w1c();
  env.enable();
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(0, 4, 4, bench.range(0, 3));
#endif

  const int proc = 5;
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(good));
  const int full = spb::tx_bit_count(good, 0);
  int tag = 0x0100;

  // A valid buffer on the process
  const int first = tag++;
  env.send(clean_frame(bench, good, kGoodSlot, 0, proc, true, first, info));
#if defined(SPB_BUILD_OFFLOAD)
  const Expected& written = accepted_job(env, 0, first);
  const uint64_t harq_addr = written.harq_addr;
  const std::vector<uint8_t> harq_image = written.harq_image;
#endif
  wait_done(env, 0, first, "first frame");

  // Decode jobs that fail a check, every one new data on the same process
  struct Case {
    int slot;
    int length;
    int beats;   // Inline TLAST position, -1 for the announced one
    int status;
    int cause;
    const char* what;
  };
  const int beats = (full + kStreamBeatLlrs - 1) / kStreamBeatLlrs;
  const std::vector<Case> cases = {
      {kEmptySlot, full + 5, -1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED, "uncommitted, wrong length"},
      {kBadSlot, full - 3, -1, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, "bad copy, wrong length"},
      {kBadSlot, full, kOffload ? -1 : beats + 2, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD,
       "bad copy, TLAST late"},
      {kEmptySlot, full, kOffload ? -1 : 1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED,
       "uncommitted, TLAST on the header beat"},
      {kGoodSlot, full - 1, -1, spb::ST_ABORTED, spb::CAUSE_LENGTH, "one LLR short"},
      {kGoodSlot, full + 16, -1, spb::ST_ABORTED, spb::CAUSE_LENGTH, "two beats long"},
      {kPlainSlot, full - 8, -1, spb::ST_ABORTED, spb::CAUSE_LENGTH, "decode on a copy that is not encodable"},
  };
  for (const Case& c : cases) {
    const int t = tag++;
    const spb::Job job = resized(clean_frame(bench, good, c.slot, 0, proc, true, t, info), c.length, bench);
    env.send(job, 0, c.beats);
    expect_model(env, 0, t, c.status, c.cause);
    wait_done(env, 0, t, c.what);
    const bool tlast_wrong = c.beats >= 0;
    if (!kOffload && tlast_wrong) {
      const uint32_t status = irq_status(env);
      if (!(status >> SPB_IRQ_BURST_ERROR & 1))
        fail("%s: IRQ_STATUS reads 0x%08x, BURST_ERROR expected for TLAST on the wrong beat", c.what, status);
    }
    if (!kOffload && c.status == spb::ST_ABORTED && !(irq_status(env) >> SPB_IRQ_BURST_ERROR & 1))
      fail("%s: BURST_ERROR not raised for a length mismatch", c.what);
    if (!kOffload) env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_BURST_ERROR);
  }

#if defined(SPB_BUILD_OFFLOAD)
  // Encode jobs: the profile checks come before the length, and an encode job
  // carrying a HARQ field leaves the process alone
  struct EncodeCase {
    int slot;
    int delta;
    int status;
    int cause;
    const char* what;
  };
  const int info_bytes = spb::expected_length(good, spb::OP_ENCODE, 0);
  const std::vector<EncodeCase> encodes = {
      {kEmptySlot, 0, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED, "encode, uncommitted"},
      {kBadSlot, 3, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, "encode, bad copy not encodable, wrong length"},
      {kPlainSlot, -1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_ENCODABLE, "encode, not encodable, wrong length"},
      {kGoodSlot, 1, spb::ST_ABORTED, spb::CAUSE_LENGTH, "encode, one byte long"},
      {kGoodSlot, -info_bytes, spb::ST_ABORTED, spb::CAUSE_LENGTH, "encode, zero length"},
      {kGoodSlot, 0, spb::ST_CONVERGED, spb::CAUSE_NONE, "encode with a HARQ field"},
  };
  for (const EncodeCase& c : encodes) {
    spb::Job job;
    job.op = spb::OP_ENCODE;
    job.slot = c.slot;
    job.rv = bench.range(0, 3);
    job.harq = proc;
    job.new_data = true;
    job.tag = tag++;
    job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(good)));
    job.length = int(job.input.size());
    job = resized(job, info_bytes + c.delta, bench);
    env.send(job, 0);
    expect_model(env, 0, job.tag, c.status, c.cause);
    wait_done(env, 0, job.tag, c.what);
  }
#endif

#if defined(SPB_BUILD_OFFLOAD)
  const std::vector<uint8_t> harq_now = bench.mem().peek(harq_addr, harq_image.size());
  for (size_t b = 0; b < harq_now.size(); ++b)
    if (harq_now[b] != harq_image[b])
      fail("HARQ byte %zu of process %d is 0x%02x after jobs that failed a check, 0x%02x written by the first frame", b,
           proc, harq_now[b], harq_image[b]);
#endif

  // The retransmission combines with the first frame's buffer
  const int again = tag++;
  env.send(clean_frame(bench, good, kGoodSlot, 2, proc, false, again, info));
  expect_model(env, 0, again, spb::ST_CONVERGED, spb::CAUSE_NONE, 0);
  wait_done(env, 0, again, "retransmission after the failed checks");

  // Back to back on one process: a good frame, two that fail a check, and a
  // retransmission that must combine with the good frame's write-back
#if defined(SPB_BUILD_OFFLOAD)
  bench.mem().max_latency = bench.range(100, 300);
#endif
  const int next_good = tag++;
  const int next_again = tag + 2;
  env.send(clean_frame(bench, good, kGoodSlot, 1, proc, true, next_good, info));
  env.send(resized(clean_frame(bench, good, kGoodSlot, 3, proc, true, tag++, info), full - 9, bench));
  env.send(clean_frame(bench, good, kEmptySlot, 0, proc, true, tag++, info));
  env.send(clean_frame(bench, good, kGoodSlot, 3, proc, false, next_again, info));
  tag++;
  expect_model(env, 0, next_again, spb::ST_CONVERGED, spb::CAUSE_NONE, 0);
  wait_done(env, 0, next_again, "retransmission behind two failed jobs");
#if defined(SPB_BUILD_OFFLOAD)
  bench.mem().max_latency = bench.range(0, 20);
#else
  env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_BURST_ERROR);
#endif

  // A length mismatch is no AXI error
  const uint32_t status = irq_status(env);
  if (kOffload && (status >> SPB_IRQ_DATA_ERROR & 1))
    fail("IRQ_STATUS reads 0x%08x, DATA_ERROR set by no AXI error", status);
  if (kOffload && env.apb.rd(SPB_ERROR_INFO) != 0) fail("ERROR_INFO set with no AXI error");
  quiet_end(env);
}

// -----------------------------------------------------------------------------
// HARQ identity: another slot, a commit back to the old copy, another slot's commit
// -----------------------------------------------------------------------------
SPB_TEST(probe_harq_identity, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& small = case_profile("small64");
  const spb::Profile& other = case_profile("small256");
  const int slot_a = 0;
  const int slot_b = 4;
  env.load(slot_a, small);
  env.load(slot_b, small);
  env.clear_w1c();
  env.enable();
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(0, 4, 4, bench.range(0, 3));
#endif
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  int tag = 0x0200;

  auto run = [&](int slot, int proc, bool new_data, int erased, const char* what) {
    const int t = tag++;
    env.send(clean_frame(bench, small, slot, bench.range(0, 3), proc, new_data, t, info));
    expect_model(env, 0, t, spb::ST_CONVERGED, spb::CAUSE_NONE, erased);
    wait_done(env, 0, t, what);
  };

  // Process 7 passes from one slot to another
  run(slot_a, 7, true, 0, "new data on slot A");
  run(slot_b, 7, false, 1, "retransmission on slot B over a buffer of slot A");
  run(slot_b, 7, false, 0, "retransmission on slot B");
  run(slot_a, 7, false, 1, "retransmission on slot A over a buffer of slot B");

  // Buffers of both slots, then slot B commits another code and back again
  run(slot_a, 8, true, 0, "new data on slot A, process 8");
  run(slot_b, 9, true, 0, "new data on slot B, process 9");
  env.write_profile(slot_b, other);
  env.validate(slot_b);
  env.commit(slot_b);
  env.commit(slot_b);
  env.check_slot(slot_b, "slot B after the commit back to its first copy");
  if (env.slot[slot_b].gen() != 3) fail("harness: slot B at generation %d, 3 intended", env.slot[slot_b].gen());

  // The first copy is active again under a new generation
  run(slot_b, 9, false, 1, "retransmission on slot B after two commits");
  run(slot_a, 8, false, 0, "retransmission on slot A after commits of slot B");
  run(slot_b, 9, false, 0, "second retransmission on slot B");
  quiet_end(env);
}

// -----------------------------------------------------------------------------
// Abort writes that must do nothing
// -----------------------------------------------------------------------------
SPB_TEST(probe_abort_noop, 2000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& small = case_profile("small64");
  const spb::Profile& longp = case_profile("testcode");
  env.load(kGoodSlot, small);
  env.load(kLongSlot, longp);
  env.clear_w1c();
  env.enable();
  const int ring = kOffload ? bench.range(0, 3) : 0;
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(ring, 4, 4, bench.range(0, 3));
#endif
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  const int full = spb::tx_bit_count(small, 0);
  auto in_flight = [&] { return env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); };

  // ABORT without bit 31, naming a job that decodes
  const int tag_long = 0x300;
  env.send(random_frame(bench, longp, kLongSlot, 0, 1, tag_long), ring);
  expect_model(env, ring, tag_long, spb::ST_FAILED, spb::CAUSE_NONE);
  wait_for(env, in_flight, kWaitLimit, "acceptance of the long frame");
  bench.step(bench.range(200, 800));
  if (completed(env, ring, tag_long)) fail("harness: the long frame completed before the abort write");
  abort_write(env, abort_word(ring, tag_long) & ~SPB_ABORT_GO);
  wait_done(env, ring, tag_long, "long frame named by an ABORT write without bit 31");

  // ABORT with no job in flight, or naming a tag not yet posted
  const int tag_later = 0x310;
  abort_write(env, abort_word(ring, tag_later));
  bench.step(bench.range(10, 100));
  env.send(clean_frame(bench, small, kGoodSlot, 1, 2, true, tag_later, info), ring);
  wait_done(env, ring, tag_later, "frame posted after an ABORT write that matched no job");

#if defined(SPB_BUILD_OFFLOAD)
  // ABORT naming a descriptor that waits for CTRL.ENABLE, so it is not accepted
  const int tag_waiting = 0x318;
  env.enable(false);
  env.send(clean_frame(bench, small, kGoodSlot, 2, 2, false, tag_waiting, info), ring);
  bench.step(bench.range(300, 600));
  if (env.apb.rd(SPB_ACCEPTED) != uint32_t(env.sb.accepted() - 1)) fail("job accepted with CTRL.ENABLE clear");
  abort_write(env, abort_word(ring, tag_waiting));
  bench.step(bench.range(10, 100));
  env.enable(true);
  wait_done(env, ring, tag_waiting, "job whose descriptor waited for CTRL.ENABLE during an abort");
#endif

  // Jobs whose status is already fixed by a check, behind a decoding frame
  // (Offload) or as the oldest job with its packet held (Inline). The Inline
  // abort names the oldest job that has not completed, which is the failed one.
  const int tag_front = 0x320;
  const int tag_bad = 0x321;
  const int tag_length = 0x322;
  const spb::Job bad_job = clean_frame(bench, small, kEmptySlot, 0, 3, true, tag_bad, info);
  const spb::Job length_job = resized(clean_frame(bench, small, kGoodSlot, 0, 3, true, tag_length, info), full - 2,
                                      bench);
#if defined(SPB_BUILD_OFFLOAD)
  env.send(random_frame(bench, longp, kLongSlot, 0, 4, tag_front), ring);
  env.send(bad_job, ring);
  expect_model(env, ring, tag_bad, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED);
  env.send(length_job, ring);
  expect_model(env, ring, tag_length, spb::ST_ABORTED, spb::CAUSE_LENGTH);
  wait_for(env, in_flight, kWaitLimit, "acceptance of three jobs");
  bench.step(bench.range(0, 50));
  if (completed(env, ring, tag_front)) fail("harness: the front frame completed before the aborts");
  abort_write(env, abort_word(ring, tag_bad));
  abort_write(env, abort_word(ring, tag_length));
  if (completed(env, ring, tag_bad) || completed(env, ring, tag_length))
    fail("harness: a job behind the front frame completed before the aborts");
#else
  auto& sink = bench.sink();
  const int tag_behind = tag_front + 0x10;
  sink.stall(true);
  env.send(bad_job);
  expect_model(env, 0, tag_bad, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED);
  env.send(clean_frame(bench, small, kGoodSlot, 1, 4, true, tag_front, info));
  accepted_job(env, 0, tag_front);
  bench.step(bench.range(0, 50));
  if (completed(env, 0, tag_bad)) fail("packet of the bad profile job taken while axis_out is stalled");
  abort_write(env, abort_word(0, 0));
  bench.step(bench.range(100, 400));
  sink.stall(false);
  wait_done(env, 0, tag_front, "frame behind a bad profile job during an abort");

  sink.stall(true);
  env.send(length_job);
  expect_model(env, 0, tag_length, spb::ST_ABORTED, spb::CAUSE_LENGTH);
  env.send(clean_frame(bench, small, kGoodSlot, 2, 4, false, tag_behind, info));
  accepted_job(env, 0, tag_behind);
  bench.step(bench.range(0, 50));
  if (completed(env, 0, tag_length)) fail("packet of the length mismatch taken while axis_out is stalled");
  abort_write(env, abort_word(0, 0));
  bench.step(bench.range(100, 400));
  sink.stall(false);
#endif
  quiet_end(env);
  if (env.sb.by_status[spb::ST_ABORTED] != 1)
    fail("%d jobs aborted, only the length mismatch expected", env.sb.by_status[spb::ST_ABORTED]);
}

#if defined(SPB_BUILD_INLINE)
// -----------------------------------------------------------------------------
// CTRL.ENABLE: no burst taken while clear, an accepted burst still completes
// -----------------------------------------------------------------------------
SPB_TEST(probe_enable, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  auto& source = bench.source();
  const spb::Profile& small = case_profile("small64");
  const spb::Profile& longp = case_profile("testcode");
  env.load(kGoodSlot, small);
  env.load(kLongSlot, longp);
  env.clear_w1c();
  env.enable(false);
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  const std::vector<uint8_t> long_info = random_bits(bench.rng(), spb::info_bit_count(longp));

  // A burst offered while acceptance is off waits
  env.send(clean_frame(bench, small, kGoodSlot, 0, 0, true, 0x400, info));
  bench.step(bench.range(300, 600));
  if (source.beats_taken() != 0 || env.sb.accepted() != 0 || env.apb.rd(SPB_ACCEPTED) != 0)
    fail("burst taken with CTRL.ENABLE clear (%llu beats)", (unsigned long long)source.beats_taken());
  if (!(env.apb.rd(SPB_STATUS) & SPB_STATUS_IDLE)) fail("STATUS.IDLE clear with only a burst waiting for acceptance");
  env.enable(true);
  wait_done(env, 0, 0x400, "burst taken once CTRL.ENABLE is set");

  // CTRL.ENABLE cleared in the middle of an accepted burst
  source.traffic.valid_gap = 50;
  const uint64_t before = source.beats_taken();
  env.send(clean_frame(bench, longp, kLongSlot, 0, 1, true, 0x410, long_info));
  env.send(clean_frame(bench, small, kGoodSlot, 1, 0, false, 0x411, info));
  wait_for(env, [&] { return source.beats_taken() >= before + 4; }, kWaitLimit, "first beats of the long burst");
  env.enable(false);
  wait_done(env, 0, 0x410, "burst accepted before CTRL.ENABLE was cleared");
  bench.step(bench.range(300, 600));
  if (env.sb.accepted() != 2) fail("burst accepted with CTRL.ENABLE clear (%d jobs accepted)", env.sb.accepted());
  if (!(env.apb.rd(SPB_STATUS) & SPB_STATUS_IDLE))
    fail("STATUS.IDLE clear after the accepted job completed, with only a burst waiting");
  env.enable(true);
  wait_done(env, 0, 0x411, "burst behind the cleared CTRL.ENABLE");
  quiet_end(env);
}
#endif

#if defined(SPB_BUILD_OFFLOAD)
// -----------------------------------------------------------------------------
// Rings of the smallest and largest sizes
// -----------------------------------------------------------------------------
SPB_TEST(probe_ring_sizes, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& small = case_profile("small64");
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.enable();

  struct Sizes {
    int sq_log2;
    int cq_log2;
  };
  const Sizes sizes[kRings] = {{1, 1}, {12, 12}, {1, 3}, {3, 1}};
  for (int r = 0; r < kRings; ++r) env.setup_ring(r, sizes[r].sq_log2, sizes[r].cq_log2, bench.range(0, 3));

  // One ring at a time, so sequence numbers follow the submissions
  int tag = 0x500;
  for (int r = 0; r < kRings; ++r) {
    for (int i = 0; i < 5; ++i) {
      const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
      env.send(clean_frame(bench, small, kGoodSlot, bench.range(0, 3), i, true, tag++, info), r);
    }
    env.drain(kWaitLimit, strf("ring %d", r));
    const uint32_t head = env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
    const uint32_t tail = env.apb.rd(reg::ring(r, SPB_RING_CQ_TAIL));
    const uint32_t sq_want = 5u % (1u << sizes[r].sq_log2);
    const uint32_t cq_want = 5u % (1u << sizes[r].cq_log2);
    if (head != sq_want || tail != cq_want)
      fail("ring %d: SQ_HEAD %u and CQ_TAIL %u after five jobs, %u and %u expected", r, head, tail, sq_want, cq_want);
  }
  quiet_end(env);
}
#endif

// -----------------------------------------------------------------------------
// Inputs far longer or shorter than any frame
// -----------------------------------------------------------------------------
SPB_TEST(probe_long_input, 2000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& small = case_profile("small64");
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.enable();
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(0, 4, 4, bench.range(0, 3));
  const int longest = 0xFFFF;
#else
  const int longest = 0x1FFF;
#endif
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  const int proc = 6;
  int tag = 0x600;

  const int first = tag++;
  env.send(clean_frame(bench, small, kGoodSlot, 0, proc, true, first, info));
  wait_done(env, 0, first, "first frame");

  // Largest length field, and an empty input
  struct Case {
    int length;
    int beats;
    const char* what;
  };
  const int full = spb::tx_bit_count(small, 1);
  const std::vector<Case> cases = {
      {longest, -1, "largest length"},
      {0, 1, "zero length"},
      {kOffload ? full + 1 : full, kOffload ? -1 : 1000, kOffload ? "one byte long" : "TLAST 1,000 beats late"},
      {longest, -1, "largest length again"},
  };
  for (const Case& c : cases) {
    const int t = tag++;
    env.send(resized(clean_frame(bench, small, kGoodSlot, 1, proc, true, t, info), c.length, bench), 0, c.beats);
    expect_model(env, 0, t, spb::ST_ABORTED, spb::CAUSE_LENGTH);
    wait_done(env, 0, t, c.what);
    if (!kOffload && !(irq_status(env) >> SPB_IRQ_BURST_ERROR & 1))
      fail("%s: BURST_ERROR not raised for a length mismatch", c.what);
    if (!kOffload) env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_BURST_ERROR);
  }

#if defined(SPB_BUILD_OFFLOAD)
  spb::Job encode;
  encode.op = spb::OP_ENCODE;
  encode.slot = kGoodSlot;
  encode.tag = tag++;
  encode = resized(encode, longest, bench);
  env.send(encode, 0);
  expect_model(env, 0, encode.tag, spb::ST_ABORTED, spb::CAUSE_LENGTH);
  wait_done(env, 0, encode.tag, "encode of the largest length");
#endif

  // Later frames decode, and the process kept the first frame's buffer
  const int again = tag++;
  env.send(clean_frame(bench, small, kGoodSlot, 2, proc, false, again, info));
  expect_model(env, 0, again, spb::ST_CONVERGED, spb::CAUSE_NONE, 0);
  for (int i = 0; i < 3; ++i) env.send(clean_frame(bench, small, kGoodSlot, bench.range(0, 3), i, true, tag++, info));
  quiet_end(env);
}

#if defined(SPB_BUILD_OFFLOAD)
// -----------------------------------------------------------------------------
// An encode job held by its input keeps its copy referenced across a commit
// -----------------------------------------------------------------------------
SPB_TEST(probe_encode_reference, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  auto& mem = bench.mem();
  const spb::Profile& small = case_profile("small64");
  spb::Profile next = small;
  next.offset = (small.offset + 9) % 128;
  const int s = kGoodSlot;
  const int ring = bench.range(0, 3);
  env.load(s, small);
  env.clear_w1c();
  env.enable();
  env.setup_ring(ring, 4, 4, bench.range(0, 3));

  // Input reads wait while the gate is set; descriptor fetches pass
  bool gate = true;
  bool gated_seen = false;
  mem.read_gate = [&](uint64_t lo, uint64_t) {
    const Ring& g = env.ring[ring];
    const bool descriptor = lo >= g.sq_base && lo < g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_size();
    if (gate && !descriptor) gated_seen = true;
    return gate && !descriptor;
  };

  spb::Job job;
  job.op = spb::OP_ENCODE;
  job.slot = s;
  job.rv = bench.range(0, 3);
  job.tag = 0x800;
  job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(small)));
  job.length = int(job.input.size());
  env.send(job, ring);
  wait_for(env, [&] { return gated_seen && env.apb.rd(SPB_ACCEPTED) == 1; }, kWaitLimit, "held encode job");
  bench.step(bench.range(0, 100));
  env.check_slot(s, "slot with an encode job in flight");

  // The referenced copy becomes the shadow and refuses every change
  env.write_profile(s, next);
  env.validate(s);
  env.apb.wr(SPB_SHADOW_FREE, 1u << s);
  env.shadow_free_expect &= ~(1u << s);
  env.commit(s);
  env.check_slot(s, "slot committed over the held encode job");
  if (env.slot[s].refcnt(env.slot[s].shadow()) != 1) fail("harness: the model holds no reference on the shadow");
  const uint32_t decode = spb::header_regs(small)[spb::HDR_DECODE];
  if (!env.slot_write(s, SPB_SLOT_DECODE, decode ^ 1u).error) fail("header write accepted on a referenced shadow");
  env.slot_write(s, SPB_SLOT_EDGE_PTR, 0);
  if (!env.slot_write(s, SPB_SLOT_EDGE_DATA, small.entry[0]).error)
    fail("EDGE_DATA write accepted on a referenced shadow");
  env.slot_write(s, SPB_SLOT_EDGE_PTR, 0);
  env.apb.read(reg::slot(s, SPB_SLOT_EDGE_DATA), Resp::ERR);
  if (!env.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE).error) fail("VALIDATE accepted on a referenced shadow");
  if (!env.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT).error) fail("COMMIT accepted on a referenced shadow");
  bench.step(bench.range(100, 500));
  if (env.apb.rd(SPB_SHADOW_FREE) >> s & 1) fail("SHADOW_FREE set while the held encode job references the shadow");
  env.check_slot(s, "slot after the refused accesses");

  // The job encodes with the old copy and frees it
  gate = false;
  env.drain(kWaitLimit, "held encode job");
  bench.step(4);
  if (!(env.apb.rd(SPB_SHADOW_FREE) >> s & 1)) fail("SHADOW_FREE clear after the held encode job completed");
  env.check_slot(s, "slot after the held encode job");

  // Back to the first copy, which leaves an unreferenced shadow behind
  env.apb.wr(SPB_SHADOW_FREE, 1u << s);
  env.commit(s);
  bench.step(2);
  if (!(env.apb.rd(SPB_SHADOW_FREE) >> s & 1)) fail("SHADOW_FREE clear after a commit left an unreferenced shadow");
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  env.send(clean_frame(bench, small, s, 0, 1, true, 0x810, info), ring);
  job.tag = 0x811;
  env.send(job, ring);
  env.drain(kWaitLimit, "jobs after the commit back");

  // An encode job aborted while it holds the shadow gives its reference back once
  gate = true;
  gated_seen = false;
  job.tag = 0x820;
  env.send(job, ring);
  wait_for(env, [&] { return gated_seen && env.apb.rd(SPB_ACCEPTED) == uint32_t(env.sb.accepted()); }, kWaitLimit,
           "second held encode job");
  env.apb.wr(SPB_SHADOW_FREE, 1u << s);
  env.shadow_free_expect &= ~(1u << s);
  env.commit(s);
  if (!env.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT).error) fail("COMMIT accepted on a referenced shadow");
  abort_write(env, abort_word(ring, job.tag));
  Expected* held = env.sb.find(ring, job.tag);
  if (!held) fail("harness: the held encode job is not outstanding");
  spb::CopyView view;
  view.gen = held->cpl.gen;
  held->cpl = spb::aborted_job(held->job, view, spb::CAUSE_SW_ABORT);
  bench.step(bench.range(20, 200));
  if (completed(env, ring, job.tag)) fail("encode job aborted with its input read outstanding completed");
  gate = false;
  wait_done(env, ring, job.tag, "aborted encode job");
  bench.step(4);
  if (!(env.apb.rd(SPB_SHADOW_FREE) >> s & 1)) fail("SHADOW_FREE clear after the aborted encode job completed");
  env.check_slot(s, "slot after the aborted encode job");
  env.commit(s);
  job.tag = 0x821;
  env.send(job, ring);
  quiet_end(env);
  if (env.sb.by_status[spb::ST_ABORTED] != 1) fail("%d jobs aborted, 1 expected", env.sb.by_status[spb::ST_ABORTED]);
}
#endif

// -----------------------------------------------------------------------------
// Full 4,096-LLR buffers on the first and last HARQ processes
// -----------------------------------------------------------------------------
SPB_TEST(probe_harq_full_size, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& full = case_profile("gf256_n512");
  const spb::Profile& small = case_profile("small64");
  if (full.n * full.m != 4096) fail("harness: gf256_n512 does not fill a HARQ buffer");
  const int full_slot = 6;
  env.load(full_slot, full);
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.enable();
#if defined(SPB_BUILD_OFFLOAD)
  env.setup_ring(0, 4, 4, bench.range(0, 3));
#endif
  const std::vector<uint8_t> full_info = random_bits(bench.rng(), spb::info_bit_count(full));
  const std::vector<uint8_t> small_info = random_bits(bench.rng(), spb::info_bit_count(small));

  // Weak LLRs, so the combined values differ from either transmission
  auto frame = [&](const spb::Profile& prof, int slot, int rv, int proc, bool new_data, int tag,
                   const std::vector<uint8_t>& info) {
    const spb::Derived der = spb::validate(prof);
    return decode_job(prof, slot, rv, proc, new_data, tag, clean_llr(prof, der, rv, info, bench.range(3, 9)));
  };
  env.send(frame(full, full_slot, 0, 15, true, 0x900, full_info));
  env.send(frame(small, kGoodSlot, 0, 0, true, 0x901, small_info));
  env.send(frame(small, kGoodSlot, 1, 14, true, 0x902, small_info));
  env.send(frame(full, full_slot, 2, 15, false, 0x903, full_info));
  env.send(frame(small, kGoodSlot, 3, 0, false, 0x904, small_info));
  env.send(frame(small, kGoodSlot, 2, 14, false, 0x905, small_info));
  for (int tag : {0x903, 0x904, 0x905}) expect_model(env, 0, tag, spb::ST_CONVERGED, spb::CAUSE_NONE, 0);
  quiet_end(env);
}
