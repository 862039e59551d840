// =============================================================================
// test_dma.cpp : DMA reads in flight, idle status and completion ring moves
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
#include "tests.h"

using namespace tb;

namespace {

constexpr int kSlot = 0;
constexpr uint64_t kWaitLimit = 400000;
constexpr int kReadsInFlight = 8;                 // requirement of the DMA
constexpr int kWritesInFlight = 8;                // limit of the DMA
constexpr double kCyclesPerCodeword = 3600.0;     // back-to-back target, test code

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
void quiet_memory(Bench& bench, int min_latency) {
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.min_latency = min_latency;
  mem.max_latency = 4;
  bench.apb().set_max_gap(0);
}

void wait_for(Env& env, const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = env.bench.cycle();
  while (!done()) {
    if (env.bench.cycle() - start > limit)
      fail("%s: not seen within %llu cycles", what.c_str(), (unsigned long long)limit);
    env.bench.step();
  }
}

void clean_job(Env& env, const spb::Profile& prof, int harq, int tag, int ring = 0) {
  Bench& bench = env.bench;
  const spb::Derived der = spb::validate(prof);
  const int rv = bench.range(0, 3);
  const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
  env.send(decode_job(prof, kSlot, rv, harq, true, tag, clean_llr(prof, der, rv, info, 40)), ring);
}

bool in_ring(const Ring& g, uint64_t addr) {
  return addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size();
}

// Read bursts between AR and their last beat, write bursts between AW and B
struct ReadCount {
  uint64_t finished = 0;
  int most = 0;
  uint64_t writes_finished = 0;
  int most_writes = 0;
};

void count_reads(Bench& bench, ReadCount& count) {
  auto& mem = bench.mem();
  auto prior = mem.on_read_done;
  mem.on_read_done = [&count, prior](uint64_t addr, int beats, int resp) {
    ++count.finished;
    if (prior) prior(addr, beats, resp);
  };
  auto prior_write = mem.on_write_done;
  mem.on_write_done = [&count, prior_write](uint64_t addr, int beats, int resp) {
    ++count.writes_finished;
    if (prior_write) prior_write(addr, beats, resp);
  };
  bench.add_monitor([&bench, &count] {
    const int open = int(bench.mem().read_bursts - count.finished);
    count.most = std::max(count.most, open);
    const int writes = int(bench.mem().write_bursts - count.writes_finished);
    count.most_writes = std::max(count.most_writes, writes);
  });
}

}  // namespace

// -----------------------------------------------------------------------------
// Eight reads in flight against a slow memory
// -----------------------------------------------------------------------------
// Every GF(256) N = 512 frame reads up to 4,096 LLR bytes, 16 bursts, so with
// 400 cycles of read latency only the read limit of the DMA bounds the bursts
// in flight. The memory takes up to 16 of each, so a ninth read or write is
// accepted and counted.
SPB_TEST(dma_reads_in_flight, 3000000) {
  Env env(bench);
  bench.reset(4);
  quiet_memory(bench, 400);
  ReadCount reads;
  count_reads(bench, reads);
  const spb::Profile& prof = case_profile("gf256_n512");
  env.load(kSlot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 4, 4, 0);

  const int jobs = 3;
  const uint64_t start = bench.cycle();
  for (int i = 0; i < jobs; ++i) clean_job(env, prof, i, 0x5000 + i);
  env.drain(kWaitLimit, "jobs with 400 cycles of read latency");
  env.check_counters();
  std::printf("%d jobs, %llu read bursts, %d reads and %d writes in flight at most, %llu cycles\n", jobs,
              (unsigned long long)bench.mem().read_bursts, reads.most, reads.most_writes,
              (unsigned long long)(bench.cycle() - start));
  if (reads.most > kReadsInFlight)
    fail("%d reads in flight, at most %d allowed", reads.most, kReadsInFlight);
  if (reads.most < kReadsInFlight)
    fail("at most %d reads in flight with 400 cycles of latency, %d required", reads.most, kReadsInFlight);
  if (reads.most_writes > kWritesInFlight)
    fail("%d writes in flight, at most %d allowed", reads.most_writes, kWritesInFlight);
}

// -----------------------------------------------------------------------------
// Back-to-back jobs with 200 cycles of memory latency
// -----------------------------------------------------------------------------
// Reports the job interval and the share of it that the completion record
// writes take, one record at a time.
SPB_TEST(dma_record_latency, 6000000) {
  const int jobs = 14;
  Env env(bench);
  bench.reset(4);
  quiet_memory(bench, 200);
  ReadCount reads;
  count_reads(bench, reads);
  const spb::Profile& prof = case_profile("testcode");
  env.load(kSlot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 5, 5, 0);

  // Record writes from AW to B, and the cycle of every record
  auto& mem = bench.mem();
  std::vector<uint64_t> record_at;
  uint64_t aw_at = 0;
  uint64_t busy = 0;
  int open = 0;
  auto prior_aw = mem.on_aw;
  auto prior_done = mem.on_write_done;
  mem.on_aw = [&](uint64_t addr, int beats) {
    if (prior_aw) prior_aw(addr, beats);
    if (!in_ring(env.ring[0], addr)) return;
    if (open++ == 0) aw_at = bench.cycle();
  };
  mem.on_write_done = [&](uint64_t addr, int beats, int resp) {
    if (prior_done) prior_done(addr, beats, resp);
    if (!in_ring(env.ring[0], addr)) return;
    if (--open == 0) busy += bench.cycle() - aw_at;
    record_at.push_back(bench.cycle());
  };

  for (int i = 0; i < jobs; ++i) clean_job(env, prof, i % 16, 0x6000 + i);
  env.drain(kWaitLimit, "back-to-back jobs with 200 cycles of latency");
  env.check_counters();
  if (int(record_at.size()) != jobs) fail("%zu records written for %d jobs", record_at.size(), jobs);

  // The first four jobs fill the pipeline
  const int skip = 4;
  const double interval = double(record_at.back() - record_at[skip - 1]) / double(jobs - skip);
  const double record = double(busy) / double(jobs);
  std::printf("test code, 200 cycles of latency: %.1f cycles per job, record write %.1f cycles from AW to B "
              "(%.1f%% of the job interval), %d reads in flight at most\n",
              interval, record, 100.0 * record / interval, reads.most);
  if (interval > kCyclesPerCodeword)
    fail("%.1f cycles per job with 200 cycles of latency, target %.0f", interval, kCyclesPerCodeword);
}

// -----------------------------------------------------------------------------
// Completion ring moved while its jobs complete
// -----------------------------------------------------------------------------
// Software disables the ring and writes the two halves of a new base with
// completions between them. No record may go to a base made of both.
SPB_TEST(ring_cq_rebase, 3000000) {
  const int jobs = 8;
  Env env(bench);
  bench.reset(4);
  quiet_memory(bench, 0);
  const spb::Profile& prof = case_profile("testcode");
  env.load(kSlot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 4, 4, 0);
  Ring& g = env.ring[0];
  auto& mem = bench.mem();

  // Record writes to either base
  int records_disabled = 0;
  bool disabled = false;
  uint64_t old_base = g.cq_base;
  const uint64_t new_base = ((old_base >> 32) + 1) << 32 | ((old_base + 0x40000) & 0xFFFFFFF0ull);
  const uint64_t ring_bytes = uint64_t(SPB_CPL_BYTES) * g.cq_size();
  mem.allow_write(new_base, new_base + ring_bytes, "moved completion ring");
  auto prior_aw = mem.on_aw;
  mem.on_aw = [&](uint64_t addr, int beats) {
    if (prior_aw) prior_aw(addr, beats);
    const bool old_ring = addr >= old_base && addr < old_base + ring_bytes;
    const bool new_ring = addr >= new_base && addr < new_base + ring_bytes;
    if (disabled && (old_ring || new_ring)) ++records_disabled;
  };

  // Write bursts done, to find when every job's output is in memory
  std::vector<std::pair<uint64_t, int>> writes_done;
  auto prior_write_done = mem.on_write_done;
  mem.on_write_done = [&writes_done, prior_write_done](uint64_t addr, int beats, int resp) {
    writes_done.emplace_back(addr, beats);
    if (prior_write_done) prior_write_done(addr, beats, resp);
  };

  for (int i = 0; i < jobs; ++i) clean_job(env, prof, i, 0x7000 + i);
  wait_for(env, [&] { return env.apb.rd(SPB_ACCEPTED) == uint32_t(jobs); }, kWaitLimit, "every job accepted");

  // Output of every job not yet completed
  struct Output {
    uint64_t lo = 0;
    uint64_t hi = 0;
    int beats = 0;
  };
  std::vector<Output> outputs;
  for (int i = 0; i < jobs; ++i) {
    const Expected* e = env.sb.find(0, 0x7000 + i);
    if (!e) continue;
    const int bytes = int(e->cpl.out.size());
    outputs.push_back({e->out_addr, e->out_addr + uint64_t(bytes), (bytes + kAxiBeatBytes - 1) / kAxiBeatBytes});
  }
  auto outputs_written = [&outputs, &writes_done] {
    int count = 0;
    for (const Output& o : outputs) {
      int beats = 0;
      for (const auto& [addr, length] : writes_done)
        if (addr >= o.lo && addr < o.hi) beats += length;
      count += beats >= o.beats;
    }
    return count;
  };
  const uint32_t written_before = env.apb.rd(SPB_COMPLETED);
  env.apb.wr(reg::ring(0, SPB_RING_CTRL), 0);
  bench.step(200);
  wait_for(env, [&] { return !mem.writes_pending(old_base, old_base + ring_bytes); }, kWaitLimit,
           "record write under way at the disable");
  disabled = true;

  // Low half, then completions, then the high half. COMPLETED stays put while
  // the ring is disabled, so the window ends 1,000 cycles after the last
  // output write, which leaves every record held.
  env.apb.wr(reg::ring(0, SPB_RING_CQ_BASE_LO), uint32_t(new_base));
  const uint64_t window = bench.cycle();
  uint64_t written_at = 0;
  while (bench.cycle() - window < 40000) {
    if (env.apb.rd(SPB_COMPLETED) == uint32_t(jobs)) break;
    if (!written_at && outputs_written() == int(outputs.size())) written_at = bench.cycle();
    if (written_at && bench.cycle() - written_at >= 1000) break;
    bench.step(64);
  }
  const uint32_t in_window = env.apb.rd(SPB_COMPLETED);
  env.apb.wr(reg::ring(0, SPB_RING_CQ_BASE_HI), uint32_t(new_base >> 32));
  std::printf("%u records before the disable, %u after the high half, %d record writes while disabled, "
              "window of %llu cycles, %d outputs written in it\n",
              written_before, in_window, records_disabled, (unsigned long long)(bench.cycle() - window),
              outputs_written());
  if (records_disabled != 0) fail("%d completion records written while the ring was disabled", records_disabled);
  if (written_before == uint32_t(jobs)) fail("harness: every job completed before the ring was disabled");

  // Held records go to the new base, in order, once the ring runs again
  g.cq_base = new_base;
  disabled = false;
  env.apb.wr(reg::ring(0, SPB_RING_CTRL), SPB_RING_CTRL_ENABLE);
  env.drain(kWaitLimit, "held records after the ring is enabled again");
  env.check_counters();
}

// -----------------------------------------------------------------------------
// Idle status with AXI transfers outstanding
// -----------------------------------------------------------------------------
// A descriptor read held by the memory keeps STATUS.IDLE clear, and after
// STATUS.IDLE is seen with CTRL.ENABLE clear nothing is left on AXI, so a
// block reset cuts no transfer.
SPB_TEST(dma_idle, 3000000) {
  Env env(bench);
  bench.reset(4);
  quiet_memory(bench, 20);
  const spb::Profile& prof = case_profile("small64");
  env.load(kSlot, prof);
  env.clear_w1c();
  env.enable();
  env.setup_ring(0, 4, 4, 0);
  auto& mem = bench.mem();
  if (!(env.apb.rd(SPB_STATUS) & SPB_STATUS_IDLE)) fail("STATUS.IDLE clear before any job");

  // Descriptor read held on R
  mem.hold_reads(true);
  clean_job(env, prof, 0, 0x7100);
  wait_for(env, [&] { return mem.read_bursts > 0; }, kWaitLimit, "descriptor read");
  bench.step(50);
  const uint32_t accepted = env.apb.rd(SPB_ACCEPTED);
  const uint32_t status = env.apb.rd(SPB_STATUS);
  std::printf("descriptor read outstanding: ACCEPTED %u, STATUS 0x%08x\n", accepted, status);
  if (accepted != 0) fail("harness: job accepted while its descriptor read is held");
  if (status & SPB_STATUS_IDLE) fail("STATUS.IDLE set while a descriptor read is outstanding on AXI");
  mem.hold_reads(false);
  env.drain(kWaitLimit, "job after the descriptor read");

  // Traffic, then software stops acceptance and waits for idle
  for (int round = 0; round < 3; ++round) {
    mem.min_latency = bench.range(0, 60);
    mem.max_latency = bench.range(0, 30);
    const int jobs = bench.range(2, 6);
    for (int i = 0; i < jobs; ++i) clean_job(env, prof, i, 0x7200 + round * 16 + i);
    bench.step(bench.range(0, 400));
    env.enable(false);
    uint32_t polls = 0;
    while (!(env.apb.rd(SPB_STATUS) & SPB_STATUS_IDLE)) {
      if (++polls > 100000) fail("round %d: STATUS.IDLE not set after CTRL.ENABLE was cleared", round);
      for (int r = 0; r < kRings; ++r) {
        Ring& g = env.ring[r];
        if (g.enabled && g.cq_head != g.cq_next) {
          env.apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), g.cq_next);
          g.cq_head = g.cq_next;
        }
      }
    }
    if (!mem.idle()) fail("round %d: STATUS.IDLE set with AXI transfers outstanding", round);
    env.enable(true);
    env.drain(kWaitLimit, "jobs after the idle check");
  }
  env.check_counters();
}

#endif
