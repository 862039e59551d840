// =============================================================================
// test_probe2.cpp : requests that meet in one cycle at the ports
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "h_check.h"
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
constexpr uint64_t kWaitLimit = 200000;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
void wait_done(Env& env, int queue, int tag, const std::string& what) {
  wait_for(env, [&] { return completed(env, queue, tag); }, kWaitLimit, what);
}

spb::Job clean_frame(Bench& bench, const spb::Profile& prof, int slot, int rv, int harq, bool new_data, int tag,
                     const std::vector<uint8_t>& info) {
  const spb::Derived der = spb::validate(prof);
  return decode_job(prof, slot, rv, harq, new_data, tag, clean_llr(prof, der, rv, info, bench.range(20, 50)));
}

spb::Job random_frame(Bench& bench, const spb::Profile& prof, int slot, int rv, int harq, bool new_data, int tag) {
  std::vector<int8_t> llr(size_t(spb::tx_bit_count(prof, rv)));
  for (auto& x : llr) x = int8_t(bench.range(-30, 30));
  return decode_job(prof, slot, rv, harq, new_data, tag, llr);
}

spb::Job resized(spb::Job job, int length, Bench& bench) {
  const size_t old = job.input.size();
  job.input.resize(size_t(length));
  for (size_t i = old; i < job.input.size(); ++i) job.input[i] = uint8_t(bench.rand32());
  job.length = length;
  return job;
}

bool cause_set(Env& env, int cause) { return env.apb.rd(SPB_IRQ_STATUS) >> cause & 1; }

// The slot's active copy as a job would take it, without a reference
spb::CopyView active_view(Env& env, int slot) {
  const spb::CopyView view = env.slot[slot].accept();
  env.slot[slot].release(view.copy);
  return view;
}

// Steps from relative cycle first to last, running each action before the
// step of its cycle
void timeline(Bench& bench, int first, int last, const std::multimap<int, std::function<void()>>& actions) {
  for (int c = first; c <= last; ++c) {
    auto range = actions.equal_range(c);
    for (auto it = range.first; it != range.second; ++it) it->second();
    bench.step();
  }
}

void settle(Env& env, int cycles) {
  for (int i = 0; i < cycles; ++i) {
    service(env);
    env.bench.step();
  }
}

void print_tally(Env& env) {
  const auto& n = env.sb.by_status;
  std::printf("jobs %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env.sb.completed(), n[0],
              n[1], n[2], n[3], env.sb.harq_erased);
}

}  // namespace

#if defined(SPB_BUILD_INLINE)
// -----------------------------------------------------------------------------
// BURST_ERROR on slots whose copy is bad or uncommitted, and llr_count 0
// -----------------------------------------------------------------------------
SPB_TEST(probe_burst_header, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  bench.random_traffic();
  const spb::Profile& good = case_profile("small64");
  spb::Profile bad = good;
  bad.entry[5] &= ~(0xFFu << 10);
  if (spb::validate(bad).cause != spb::PROF_COEF) fail("harness: the bad profile is not bad by COEF");
  env.load(kGoodSlot, good);
  env.load(kBadSlot, bad);
  env.clear_w1c();
  env.apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_BURST_ERROR);
  env.enable();

  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(good));
  const int full = spb::tx_bit_count(good, 0);
  struct Case {
    int slot;
    int length;
    int beats;   // TLAST position, -1 for the announced one
    int status;
    int cause;
    bool burst_error;
    const char* what;
  };
  const std::vector<Case> cases = {
      {kEmptySlot, full + 5, -1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED, false, "uncommitted, llr_count long"},
      {kBadSlot, full - 3, -1, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, false, "bad copy, llr_count short"},
      {kBadSlot, full + 64, -1, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, false, "bad copy, llr_count 8 beats long"},
      {kEmptySlot, 0, 1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED, true, "uncommitted, llr_count 0, one beat"},
      {kBadSlot, 0, 1, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, true, "bad copy, llr_count 0, one beat"},
      {kBadSlot, 0, 2, spb::ST_BAD_PROFILE, spb::CAUSE_PROFILE_BAD, true, "bad copy, llr_count 0, two beats"},
      {kEmptySlot, 5, 1, spb::ST_BAD_PROFILE, spb::CAUSE_NOT_COMMITTED, false, "uncommitted, llr_count 5, one beat"},
      {kGoodSlot, 0, 1, spb::ST_ABORTED, spb::CAUSE_LENGTH, true, "good copy, llr_count 0, one beat"},
      {kGoodSlot, 0, 3, spb::ST_ABORTED, spb::CAUSE_LENGTH, true, "good copy, llr_count 0, three beats"},
      {kGoodSlot, full, -1, spb::ST_CONVERGED, spb::CAUSE_NONE, false, "good copy, right length"},
  };
  int tag = 0x0A00;
  std::vector<std::string> wrong;
  for (const Case& c : cases) {
    const int t = tag++;
    const spb::Job job = resized(clean_frame(bench, good, c.slot, 0, 3, true, t, info), c.length, bench);
    env.send(job, 0, c.beats);
    const Expected& e = accepted_job(env, 0, t);
    if (e.cpl.status != c.status || e.cpl.cause != c.cause)
      fail("harness: model gives %s for %s", describe(e.cpl).c_str(), c.what);
    wait_done(env, 0, t, c.what);
    bench.step(4);
    const bool seen = cause_set(env, SPB_IRQ_BURST_ERROR);
    const bool pin = bench.top().irq;
    std::printf("%-40s BURST_ERROR %d irq %d\n", c.what, int(seen), int(pin));
    if (seen != c.burst_error || pin != c.burst_error)
      wrong.push_back(strf("%s: BURST_ERROR %d and irq %d, %d expected", c.what, int(seen), int(pin), int(c.burst_error)));
    env.apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_BURST_ERROR);
  }
  env.drain(kWaitLimit, "");
  env.check_counters();
  print_tally(env);
  if (!wrong.empty()) fail("%s (and %zu more)", wrong[0].c_str(), wrong.size() - 1);
}

// -----------------------------------------------------------------------------
// CTRL.ENABLE written in the cycle of a header beat
// -----------------------------------------------------------------------------
// The write completes in relative cycle 1, the header beat is offered from
// cycle 1 + offset on and the source holds it until taken.
SPB_TEST(probe_enable_header, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  auto& source = bench.source();
  auto& sink = bench.sink();
  source.traffic.valid_gap = 0;
  sink.traffic.ready_stall = 0;
  env.apb.set_max_gap(0);
  const spb::Profile& small = case_profile("small64");
  env.load(kGoodSlot, small);
  env.clear_w1c();
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));

  Top& top = bench.top();
  uint64_t header_cycle = 0;
  bool watching = false;
  bench.add_monitor([&] {
    if (watching && top.axis_in_tvalid && top.axis_in_tready) {
      header_cycle = bench.cycle();
      watching = false;
    }
  });

  int tag = 0x0B00;
  int same_cycle = 0;
  std::vector<std::string> wrong;
  for (int set = 0; set < 2; ++set) {
    for (int offset = -3; offset <= 3; ++offset) {
      env.enable(!set);
      settle(env, 20);
      source.stall(true);
      const int t = tag++;
      env.send(clean_frame(bench, small, kGoodSlot, bench.range(0, 3), offset & 3, true, t, info));
      const int first = std::min(0, 1 + offset);
      const uint64_t base = bench.cycle() + uint64_t(-first);
      const uint64_t done = base + 1;
      watching = true;
      header_cycle = 0;
      std::multimap<int, std::function<void()>> actions;
      actions.emplace(0, [&] { env.apb.start(true, SPB_CTRL, set ? SPB_CTRL_ENABLE : 0u, true); });
      actions.emplace(1 + offset, [&] { source.stall(false); });
      timeline(bench, first, 12, actions);
      if (env.apb.busy() || env.apb.last().done_cycle != done)
        fail("harness: CTRL write did not complete in its second cycle");
      const char* what = set ? "set" : "cleared";
      const std::string taken =
          header_cycle ? strf("taken at %+d", int(int64_t(header_cycle) - int64_t(done))) : std::string("waiting");
      std::printf("CTRL.ENABLE %s, header offered at %+d: %s\n", what, offset, taken.c_str());

      // Never taken while acceptance is off, and a beat taken is a job
      const bool early = header_cycle && header_cycle <= done;
      const bool late = header_cycle && header_cycle > done;
      if (!set && late)
        wrong.push_back(strf("CTRL.ENABLE cleared, header offered at %+d: %s, after the write", offset, taken.c_str()));
      if (set && early)
        wrong.push_back(strf("CTRL.ENABLE set, header offered at %+d: %s, before the write", offset, taken.c_str()));
      if (set && !header_cycle)
        wrong.push_back(strf("CTRL.ENABLE set, header offered at %+d: still waiting 11 cycles after the write", offset));
      if (!set && header_cycle == done) ++same_cycle;
      if (!set && !header_cycle) env.enable(true);
      wait_done(env, 0, t, strf("burst offered at %+d with CTRL.ENABLE %s", offset, what));
    }
  }
  env.drain(kWaitLimit, "");
  settle(env, 200);
  env.check_counters();
  print_tally(env);
  if (!wrong.empty()) fail("%s (and %zu more)", wrong[0].c_str(), wrong.size() - 1);
  if (!same_cycle) fail("no header beat was taken in the cycle of the write that cleared CTRL.ENABLE");
}

// -----------------------------------------------------------------------------
// Abort around the HARQ write-back
// -----------------------------------------------------------------------------
// A frame of random LLRs is sent as new data on a process that holds a known
// buffer and is aborted a chosen number of cycles after its header beat. A
// weak retransmission then shows what the process kept. The abort can find
// the job before its write-back (old buffer kept), after the write-back began
// with the lock held (buffer erased), after the lock was released (the
// aborted frame's buffer kept) or after its status was fixed (frame completes).
// The four must follow in that order as the abort moves later. The cycles are
// swept coarsely, then each change of outcome is narrowed to one cycle.
SPB_TEST(probe_abort_writeback, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  auto& source = bench.source();
  auto& sink = bench.sink();
  source.traffic.valid_gap = 0;
  sink.traffic.ready_stall = 0;
  env.apb.set_max_gap(0);
  const spb::Profile& small = case_profile("small64");
  const spb::Derived der = spb::validate(small);
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.enable();
  const int proc = 9;
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  static const char* names[4] = {"old buffer kept", "buffer erased", "aborted frame's buffer kept", "completed"};

  // The retransmission's packet picks one of the buffers, each predicted by
  // the model, and the aborted frame's packet one of the two abort outcomes
  struct Branch {
    spb::Completion cpl;
    spb::HarqProc after;
  };
  int abort_tag = -1;
  int retx_tag = -1;
  bool aborted = false;
  int found = -1;
  Branch branches[3];
  auto inner = sink.on_packet;
  sink.on_packet = [&](const std::vector<uint64_t>& packet, uint64_t cycle) {
    const int t = int(SPB_GET(packet[0], SPB_OUT_TAG));
    Expected* e = env.sb.find(0, t);
    if (e && t == abort_tag && SPB_GET(packet[0], SPB_OUT_STATUS) == spb::ST_ABORTED) {
      spb::CopyView view;
      view.gen = e->cpl.gen;
      e->cpl = spb::aborted_job(e->job, view, spb::CAUSE_SW_ABORT);
      aborted = true;
    }
    if (e && t == retx_tag) {
      std::vector<int> match;
      for (int b = 0; b < 3; ++b)
        if (spb::output_packet(branches[b].cpl) == packet) match.push_back(b);
      found = match.size() == 1 ? match[0] : match.empty() ? -1 : -2;
      if (match.size() >= 1) {
        e->cpl = branches[match[0]].cpl;
        env.sb.harq[proc] = branches[match[0]].after;
        e->codeword.clear();
        h_check_prepare(*e, active_view(env, kGoodSlot), &env.sb.harq[proc]);
      }
    }
    inner(packet, cycle);
  };

  // A strong first frame leaves a known buffer
  int tag = 0x1000;
  env.send(decode_job(small, kGoodSlot, 0, proc, true, tag, clean_llr(small, der, 0, info, 40)));
  wait_done(env, 0, tag++, "first frame");

  std::map<int, int> outcome;
  std::map<int, int> abort_cycle;
  auto round = [&](int delay) {
    const spb::HarqProc before = env.sb.harq[proc];
    abort_tag = tag++;
    aborted = false;
    env.send(random_frame(bench, small, kGoodSlot, 1, proc, true, abort_tag));
    const uint64_t accepted = accepted_job(env, 0, abort_tag).accept_cycle;
    const spb::HarqProc after_abort = env.sb.harq[proc];
    while (bench.cycle() < accepted + uint64_t(delay)) bench.step();
    env.apb.wr(SPB_ABORT, SPB_ABORT_GO);
    abort_cycle[delay] = int(env.apb.last().done_cycle - accepted);
    wait_done(env, 0, abort_tag, strf("frame aborted %d cycles after its header beat", delay));

    // Weak retransmission on each buffer the process can hold
    retx_tag = tag++;
    const spb::Job retx =
        decode_job(small, kGoodSlot, 2, proc, false, retx_tag, clean_llr(small, der, 2, info, bench.range(2, 4)));
    const spb::CopyView view = active_view(env, kGoodSlot);
    const spb::HarqProc start[3] = {before, spb::HarqProc(), after_abort};
    for (int b = 0; b < 3; ++b) {
      branches[b].after = start[b];
      branches[b].cpl = spb::run_job(retx, view, &branches[b].after);
    }
    env.sb.harq[proc] = aborted ? before : after_abort;
    found = -1;
    env.send(retx);
    wait_done(env, 0, retx_tag, "retransmission");
    if (found == -1) fail("harness: retransmission packet matched no buffer and was not checked");
    const int state = !aborted ? 3 : found;
    outcome[delay] = state;
    std::printf("abort %3d cycles after the header beat: %s\n", abort_cycle[delay],
                state == -2 ? "old or aborted frame's buffer, alike" : names[state]);
  };

  // Coarse sweep, then the cycle of each change
  for (int delay = 0; delay <= 144; delay += 24) round(delay);
  for (int pass = 0; pass < 5; ++pass) {
    std::vector<int> split;
    int last = -1;
    int last_state = -9;
    for (const auto& o : outcome) {
      if (o.second < 0) continue;
      if (last >= 0 && o.second != last_state && o.first - last > 1) split.push_back(last + (o.first - last) / 2);
      last = o.first;
      last_state = o.second;
    }
    for (int d : split) round(d);
  }

  int previous = -1;
  std::vector<int> changes;
  for (const auto& o : outcome) {
    if (o.second < 0) continue;
    if (o.second < previous)
      fail("abort %d cycles after the header beat: %s, after an earlier abort found %s", abort_cycle[o.first],
           names[o.second], names[previous]);
    if (o.second != previous) changes.push_back(abort_cycle[o.first]);
    previous = o.second;
  }
  std::printf("%zu aborts; outcome changes at", outcome.size());
  for (int c : changes) std::printf(" %d", c);
  std::printf(" cycles after the header beat\n");
  env.drain(kWaitLimit, "");
  settle(env, 100);
  env.check_counters();
  print_tally(env);
  bool erased = false;
  for (const auto& o : outcome) erased |= o.second == 1;
  if (!erased) fail("no abort found the buffer erased, so none fell in the write-back");
}
#endif

// -----------------------------------------------------------------------------
// COMPLETION raised in the cycle of its W1C clear
// -----------------------------------------------------------------------------
// The clear completes in relative cycle 1 and the event (last beat of the
// output packet, or write response of the completion record) is released to
// land in cycle 1 + offset. The cause is set in the cycle of its event, so it
// must stay set from offset 0 on and be cleared before.
SPB_TEST(probe_w1c_event, 1500000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  env.apb.set_max_gap(0);
  const spb::Profile& small = case_profile("small64");
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_COMPLETION);
  env.enable();
  const std::vector<uint8_t> info = random_bits(bench.rng(), spb::info_bit_count(small));
  Top& top = bench.top();

  uint64_t event_cycle = 0;
  bool watching = false;
#if defined(SPB_BUILD_OFFLOAD)
  bool hold = false;
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.max_latency = 0;
  env.setup_ring(0, 4, 4, 0);
  const Ring& ring = env.ring[0];
  bool record_held = false;
  mem.write_gate = [&](uint64_t lo, uint64_t) {
    const bool record = lo >= ring.cq_base && lo < ring.cq_base + uint64_t(SPB_CPL_BYTES) * ring.cq_size();
    if (record && hold) record_held = true;
    return record && hold;
  };
  bench.add_monitor([&] {
    if (watching && top.axi_bvalid && top.axi_bready) {
      event_cycle = bench.cycle();
      watching = false;
    }
  });
  auto hold_event = [&](int tag) {
    hold = true;
    record_held = false;
    env.send(clean_frame(bench, small, kGoodSlot, bench.range(0, 3), 1, true, tag, info));
    wait_for(env, [&] { return record_held; }, kWaitLimit, "record write response held");
    bench.step(5);
  };
  auto release = [&] { hold = false; };
#else
  auto& source = bench.source();
  auto& sink = bench.sink();
  source.traffic.valid_gap = 0;
  sink.traffic.ready_stall = 0;
  bench.add_monitor([&] {
    if (watching && top.axis_out_tvalid && top.axis_out_tready && top.axis_out_tlast) {
      event_cycle = bench.cycle();
      watching = false;
    }
  });

  // Takes the packet up to its last beat, which is then held
  auto hold_event = [&](int tag) {
    sink.stall(true);
    env.send(clean_frame(bench, small, kGoodSlot, bench.range(0, 3), 1, true, tag, info));
    wait_for(env, [&] { return bool(top.axis_out_tvalid); }, kWaitLimit, "output packet");
    while (!(top.axis_out_tvalid && top.axis_out_tlast)) {
      sink.stall(!top.axis_out_tvalid);
      bench.step();
      sink.stall(true);
    }
    bench.step(5);
  };
  auto release = [&] { sink.stall(false); };
#endif

  int tag = 0x0C00;
  std::vector<std::string> wrong;
  for (int offset = -8; offset <= 3; ++offset) {
    const int t = tag++;
    hold_event(t);
    env.apb.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
    if (cause_set(env, SPB_IRQ_COMPLETION)) fail("harness: COMPLETION set with the event held");
    const int first = std::min(0, 1 + offset);
    const uint64_t base = bench.cycle() + uint64_t(-first);
    const uint64_t done = base + 1;
    watching = true;
    event_cycle = 0;
    std::multimap<int, std::function<void()>> actions;
    actions.emplace(0, [&] { env.apb.start(true, SPB_IRQ_STATUS, 1u << SPB_IRQ_COMPLETION, true); });
    actions.emplace(1 + offset, release);
    timeline(bench, first, 6, actions);
    if (env.apb.busy() || env.apb.last().done_cycle != done)
      fail("harness: IRQ_STATUS write did not complete in its second cycle");
    if (!event_cycle) fail("harness: the held event was not released");
    const int at = int(int64_t(event_cycle) - int64_t(done));
    const bool pin = top.irq;
    const bool seen = cause_set(env, SPB_IRQ_COMPLETION);
    std::printf("event at %+d of the clear: COMPLETION %d irq %d\n", at, int(seen), int(pin));
    if (at >= 0 && (!seen || !pin))
      wrong.push_back(strf("event at %+d of its clear: COMPLETION %d irq %d, set expected", at, int(seen), int(pin)));
    if (at < 0 && (seen || pin))
      wrong.push_back(strf("event at %+d of its clear: COMPLETION %d irq %d, clear expected", at, int(seen), int(pin)));
    wait_done(env, 0, t, "held job");
    settle(env, 20);
  }
  env.drain(kWaitLimit, "");
  settle(env, 200);
  env.check_counters();
  print_tally(env);
  if (!wrong.empty()) fail("%s (and %zu more)", wrong[0].c_str(), wrong.size() - 1);
}

#if defined(SPB_BUILD_OFFLOAD)
namespace {

spb::Job encode_job(Bench& bench, const spb::Profile& prof, int tag) {
  spb::Job job;
  job.op = spb::OP_ENCODE;
  job.slot = kGoodSlot;
  job.rv = bench.range(0, 3);
  job.tag = tag;
  job.input = spb::pack_bits(random_bits(bench.rng(), spb::info_bit_count(prof)));
  job.length = int(job.input.size());
  return job;
}

// Descriptor of an encode job in the next free entry, without the doorbell
Env::Posted write_encode(Env& env, const spb::Job& job, int r) {
  const Ring& g = env.ring[r];
  auto& mem = env.bench.mem();
  Env::Posted posted;
  posted.job = job;
  posted.ring = r;
  const uint64_t in_bytes = std::max<uint64_t>(job.input.size(), 1);
  posted.buf.in = env.alloc(in_bytes, 16, uint64_t(env.bench.range(0, 15)));
  mem.poke(posted.buf.in, job.input);
  mem.allow_read(posted.buf.in & ~15ull, (posted.buf.in + in_bytes + 15) & ~15ull, "input");
  posted.buf.out = env.alloc(512, 16);
  mem.allow_write(posted.buf.out, posted.buf.out + 512, "output");

  uint32_t words[SPB_DESC_WORDS] = {};
  words[SPB_DESC_W_CTRL] = SPB_DESC_OP_ENCODE | SPB_SET(SPB_DESC_SLOT, job.slot) | SPB_SET(SPB_DESC_RV, job.rv) |
                           SPB_SET(SPB_DESC_TAG, job.tag);
  words[SPB_DESC_W_IN_ADDR_LO] = uint32_t(posted.buf.in);
  words[SPB_DESC_W_IN_ADDR_HI] = SPB_SET(SPB_DESC_ADDR_HI, posted.buf.in >> 32);
  words[SPB_DESC_W_LENGTH] = SPB_SET(SPB_DESC_LENGTH, job.length);
  words[SPB_DESC_W_OUT_ADDR_LO] = uint32_t(posted.buf.out);
  words[SPB_DESC_W_OUT_ADDR_HI] = SPB_SET(SPB_DESC_ADDR_HI, posted.buf.out >> 32);
  const uint64_t at = g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_tail;
  for (int w = 0; w < SPB_DESC_WORDS; ++w) mem.poke32(at + 4 * w, words[w]);
  return posted;
}

}  // namespace

// -----------------------------------------------------------------------------
// SQ_TAIL written in the cycle of a descriptor fetch, CQ_HEAD in that of a
// record write
// -----------------------------------------------------------------------------
// The SQ_TAIL write that posts a third descriptor is swept across the fetch
// of the second, and the CQ_HEAD write that frees a full completion ring across
// the cycle in which the held record becomes ready. Each descriptor must be
// fetched once, after the write that posted it, and no record may be written
// before the write that makes room for it.
SPB_TEST(probe_doorbell_race, 3000000) {
  Env env(bench);
  bench.reset(bench.range(2, 6));
  auto& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.max_latency = 0;
  env.apb.set_max_gap(0);
  const spb::Profile& small = case_profile("small64");
  env.load(kGoodSlot, small);
  env.clear_w1c();
  env.enable();
  const int r = bench.range(0, 3);
  env.setup_ring(r, 2, 1, bench.range(0, 3));
  Ring& g = env.ring[r];
  Top& top = bench.top();
  const uint32_t tail_addr = reg::ring(r, SPB_RING_SQ_TAIL);
  const uint32_t head_addr = reg::ring(r, SPB_RING_CQ_HEAD);

  // Descriptor fetches and record writes at the ports
  std::vector<std::pair<uint64_t, uint32_t>> fetches;
  std::vector<std::pair<uint64_t, uint32_t>> records;
  bool aw_open = false;
  bench.add_monitor([&] {
    if (top.axi_arvalid && top.axi_arready) {
      const uint64_t addr = top.axi_araddr;
      const int count = (int(top.axi_arlen) + 1) * kAxiBeatBytes / SPB_DESC_BYTES;
      if (addr >= g.sq_base && addr < g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_size())
        for (int i = 0; i < count; ++i)
          fetches.push_back({bench.cycle(), uint32_t((addr - g.sq_base) / SPB_DESC_BYTES + i) % g.sq_size()});
    }
    const uint64_t addr = top.axi_awaddr;
    const bool record = top.axi_awvalid && addr >= g.cq_base && addr < g.cq_base + uint64_t(SPB_CPL_BYTES) * g.cq_size();
    if (record && !aw_open) records.push_back({bench.cycle(), uint32_t((addr - g.cq_base) / SPB_CPL_BYTES)});
    aw_open = record && !top.axi_awready;
  });

  int tag = 0x0D00;
  std::vector<std::string> wrong;

  // ---------------------------------------------------------------------------
  // SQ_TAIL
  // ---------------------------------------------------------------------------
  // Two descriptors are posted back to back, and the doorbell of a third is
  // swept across the fetch of the second, which waits for the first
  int fetch_latency = -1;
  std::map<int, int> sq_hits;
  auto post_one = [&](std::vector<uint32_t>& indices, std::vector<int>& tags) {
    const spb::Job job = encode_job(bench, small, tag++);
    const Env::Posted posted = write_encode(env, job, r);
    env.accept_posted(posted, env.slot[kGoodSlot].accept());
    indices.push_back(g.sq_tail);
    tags.push_back(job.tag);
    g.sq_tail = (g.sq_tail + 1) % g.sq_size();
  };
  for (int offset = -10; offset <= 3; ++offset) {
    fetches.clear();
    std::vector<uint32_t> indices;
    std::vector<int> tags;
    post_one(indices, tags);
    post_one(indices, tags);
    env.apb.wr(tail_addr, g.sq_tail);
    const uint64_t posted_at = env.apb.last().done_cycle;
    post_one(indices, tags);

    // The first round finds the fetch of the second descriptor
    if (fetch_latency < 0) {
      wait_for(env, [&] { return fetches.size() >= 2; }, kWaitLimit, "fetch of the second descriptor");
      fetch_latency = int(fetches[1].first - posted_at);
      env.apb.wr(tail_addr, g.sq_tail);
    } else {
      const uint64_t write_at = posted_at + uint64_t(std::max(fetch_latency + offset, 2));
      while (bench.cycle() + 1 < write_at) bench.step();
      env.apb.start(true, tail_addr, g.sq_tail, true);
      while (env.apb.busy()) bench.step();
    }
    const uint64_t write_done = env.apb.last().done_cycle;
    wait_for(env, [&] { return completed(env, r, tags[0]) && completed(env, r, tags[1]) && completed(env, r, tags[2]); },
             kWaitLimit, "three encode jobs");
    bool once = fetches.size() == 3;
    for (size_t i = 0; once && i < 3; ++i) once = fetches[i].second == indices[i];
    if (!once)
      wrong.push_back(strf("SQ_TAIL at %+d: %zu descriptor fetches, indices %u, %u and %u expected once each", offset,
                           fetches.size(), indices[0], indices[1], indices[2]));
    else if (fetches[2].first <= write_done)
      wrong.push_back(strf("SQ_TAIL at %+d: descriptor %u fetched in cycle %+d of the write that posted it", offset,
                           indices[2], int(int64_t(fetches[2].first) - int64_t(write_done))));
    if (fetches.size() >= 2) ++sq_hits[int(int64_t(write_done) - int64_t(fetches[1].first))];
    const uint32_t head = env.apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
    if (head != g.sq_tail) wrong.push_back(strf("SQ_TAIL at %+d: SQ_HEAD reads %u, %u expected", offset, head, g.sq_tail));
  }
  std::printf("second descriptor fetched %d cycles after the doorbell; SQ_TAIL writes at", fetch_latency);
  for (const auto& h : sq_hits) std::printf(" %+d", h.first);
  std::printf(" cycles of the second fetch\n");

  // ---------------------------------------------------------------------------
  // CQ_HEAD
  // ---------------------------------------------------------------------------
  env.drain(kWaitLimit, "jobs before the completion ring test");
  settle(env, 50);
  g.consume = false;
  bool hold = false;
  bool held = false;
  uint64_t hold_lo = 0;
  uint64_t hold_hi = 0;
  mem.write_gate = [&](uint64_t lo, uint64_t) {
    const bool out = hold && lo >= hold_lo && lo < hold_hi;
    if (out) held = true;
    return out;
  };
  auto free_ring = [&] {
    env.apb.wr(head_addr, g.cq_next);
    g.cq_head = g.cq_next;
  };
  int record_latency = -1;
  std::map<int, int> cq_hits;
  for (int offset = -6; offset <= 4; ++offset) {
    // One record fills the two-entry ring
    const int first = tag++;
    env.send(encode_job(bench, small, first), r);
    wait_done(env, r, first, "job that fills the completion ring");
    const int second = tag++;
    held = false;
    hold = true;
    env.send(encode_job(bench, small, second), r);
    const Expected& e = accepted_job(env, r, second);
    hold_lo = e.out_addr;
    hold_hi = e.out_addr + 512;
    wait_for(env, [&] { return held; }, kWaitLimit, "output write response held");
    bench.step(5);
    records.clear();

    // The first round finds the record's delay with room in the ring
    if (record_latency < 0) {
      free_ring();
      const uint64_t release_at = bench.cycle();
      hold = false;
      wait_for(env, [&] { return !records.empty(); }, kWaitLimit, "record write");
      record_latency = int(records[0].first - release_at);
      wait_done(env, r, second, "job released with room in the ring");
      free_ring();
      continue;
    }
    const uint64_t release_at = bench.cycle();
    hold = false;
    const uint64_t write_at = release_at + uint64_t(std::max(record_latency + offset, 1));
    while (bench.cycle() + 1 < write_at) bench.step();
    env.apb.start(true, head_addr, g.cq_next, true);
    while (env.apb.busy()) bench.step();
    g.cq_head = g.cq_next;
    const uint64_t write_done = env.apb.last().done_cycle;
    wait_done(env, r, second, "job whose record waited for room");
    if (records.size() != 1)
      wrong.push_back(strf("CQ_HEAD at %+d: %zu record writes, one expected", offset, records.size()));
    else if (records[0].first <= write_done)
      wrong.push_back(strf("CQ_HEAD at %+d: record written in cycle %+d of the write that made room for it", offset,
                           int(int64_t(records[0].first) - int64_t(write_done))));
    ++cq_hits[int(int64_t(write_done) - int64_t(release_at)) - record_latency];
    free_ring();
  }
  std::printf("record %d cycles after its last data response; CQ_HEAD writes at", record_latency);
  for (const auto& h : cq_hits) std::printf(" %+d", h.first);
  std::printf(" cycles of the record's readiness\n");

  mem.write_gate = nullptr;
  env.drain(kWaitLimit, "");
  settle(env, 200);
  env.check_counters();
  print_tally(env);
  if (!wrong.empty()) fail("%s (and %zu more)", wrong[0].c_str(), wrong.size() - 1);
}
#endif
