// =============================================================================
// tb_harq_mem.cpp : Inline I/O block with a decoder core stand-in
// =============================================================================
// Bursts go in on axis_in; the stand-in core checks every job record and the
// combined LLR stream against the reference model's depuncturing and HARQ
// combining, answers with results, and the packets on axis_out are checked
// against the model's output packets.
#include <deque>
#include <map>
#include <string>

#include "Vtb_harq_mem.h"
#include "../common/spb_io_tb.h"
#include "../common/spb_slots_tb.h"

namespace {

using tb::HdrImage;
using tb::JobRec;
using tb::Slot;
using tb::slot_cause;

std::string test_name;
tb::Rng rng;

struct Options {
  int jobs       = 200;
  int bp         = 0;      // percent of cycles a ready or valid is held low
  int llr_bp     = 0;      // extra hold-off of the core's LLR input
  int procs      = 4;      // HARQ processes in use, 1 to 16
  int new_data   = 30;     // percent of new-data jobs
  int commits    = 3;      // percent of jobs preceded by a commit on their slot
  int bad        = 0;      // percent of jobs on a bad slot
  int length     = 0;      // percent of bursts with a length disagreement
  int abort_pre  = 0;      // percent of good jobs aborted before their stream
  int abort_mid  = 0;      // percent of good jobs aborted during write-back
  int late       = 0;      // percent of cycles with a packet under way that write an abort
  int abort_failed = 0;    // percent of failed jobs aborted in the core
  int abort_core = 0;      // percent of good jobs aborted after their stream, as the next job is issued
  int max_bits   = 4096;
  int wrap       = 0;      // percent of jobs preceded by 256 commits on their slot, with nothing in flight
};

Slot slots[tb::kSlots];

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
enum Kind { GOOD, BAD_SLOT, LENGTH };
enum Plan { PLAN_NONE, PLAN_PRE, PLAN_MID, PLAN_CORE };

struct Job {
  Kind kind = GOOD;
  Plan plan = PLAN_NONE;
  int tag = 0;
  int slot = 0;
  int rv = 0;
  int harq = 0;
  bool new_data = false;
  int llr_count = 0;
  std::vector<int8_t> tx;
  std::vector<uint64_t> beats;

  // At acceptance
  JobRec rec;
  long commits = 0;
  HdrImage hdr;
  uint32_t derived = 0;
  spb::Profile prof;
  bool copy_ok = false;

  // In the core stand-in
  bool in_core = false;
  bool stream = false;
  int job_cause = 0;
  bool erased = false;
  std::vector<int8_t> combined;
  size_t llr_seen = 0;
  bool stream_done = false;
  bool stream_aborted = false;
  bool abort_sent = false;
  bool core_aborted = false;
  int core_abort_cause = 0;
  bool result_made = false;
  int core_wait = 0;
};

std::vector<Job> jobs;          // by sequence number
std::deque<Job> to_send;

// A buffer matches only the commit that wrote it, so a tag 256 commits old
// never combines
struct Proc {
  bool valid = false;
  int slot = 0;
  int gen = 0;
  long commits = 0;
  std::vector<int8_t> llr;
};
Proc procs[16];

Job make_job(const Options& options) {
  Job j;
  j.tag = int(rng() & 0xFFFF);
  j.rv = int(rng() & 3);
  j.harq = tb::pick(rng, 0, options.procs - 1);
  j.new_data = tb::chance(rng, options.new_data);
  if (tb::chance(rng, options.bad)) {
    j.kind = BAD_SLOT;
    j.slot = tb::chance(rng, 50) ? 6 : 7;
  } else {
    // Each process mostly stays on one slot, so retransmissions combine
    j.slot = tb::chance(rng, 85) ? j.harq % 6 : tb::pick(rng, 0, 5);
    j.kind = tb::chance(rng, options.length) ? LENGTH : GOOD;
  }
  return j;
}

// Burst contents are fixed when the burst starts, after any commit before it
void build_burst(Job& j) {
  const Slot& slot = slots[j.slot];
  const int expect = spb::expected_length(slot.prof, spb::OP_DECODE, j.rv);
  j.llr_count = expect;
  int beats = (expect + 7) / 8;
  if (j.kind == LENGTH) {
    switch (rng() % 3) {
      case 0: j.llr_count = expect + tb::pick(rng, 1, 30); beats = (j.llr_count + 7) / 8; break;
      case 1: j.llr_count = std::max(1, expect - tb::pick(rng, 1, 30)); beats = (j.llr_count + 7) / 8; break;
      default: beats = beats > 1 && tb::chance(rng, 50) ? beats - 1 : beats + 1; break;
    }
    if (j.llr_count == expect && beats == (expect + 7) / 8) beats += 1;
  }
  j.tx = tb::random_llrs(rng, std::max(j.llr_count, beats * 8));
  std::vector<int8_t> sent(j.tx.begin(), j.tx.begin() + std::min<size_t>(j.tx.size(), size_t(beats) * 8));
  sent.resize(size_t(beats) * 8);
  j.beats = tb::llr_beats(sent, rng);
  j.tx.resize(size_t(j.llr_count));
}

// -----------------------------------------------------------------------------
// Core stand-in
// -----------------------------------------------------------------------------
struct Result {
  int seq = 0;
  int status = 0;
  int iters = 0;
  int cause = 0;
  bool harq_erased = false;
  int bits = 0;
  std::vector<uint8_t> info;       // one bit per element
  std::vector<uint64_t> beats;     // information beats, garbage above K.m
};

std::deque<int> core_order;        // jobs in the core by sequence number
size_t next_result = 0;            // index into core_order
std::deque<Result> results;
std::deque<std::vector<uint64_t>> packets;   // expected output packets

Result make_result(Job& j) {
  Result r;
  r.seq = j.rec.seq;
  const int k_bits = (j.prof.n - j.prof.mrows) * j.prof.m;
  r.bits = k_bits;
  spb::Completion c;
  c.tag = j.tag;
  c.slot = j.slot;
  c.gen = j.rec.gen;
  c.op = 0;
  if (!j.copy_ok) {
    c.status = spb::ST_BAD_PROFILE;
    c.cause = j.rec.copy_cause;
  } else if (j.core_aborted) {
    c.status = spb::ST_ABORTED;
    c.cause = spb::CAUSE_SW_ABORT;
  } else if (j.stream_aborted) {
    c.status = spb::ST_ABORTED;
    c.cause = j.job_cause;
  } else {
    c.status = tb::chance(rng, 70) ? spb::ST_CONVERGED : spb::ST_FAILED;
    c.iters = tb::pick(rng, 1, 63);
    c.cause = spb::CAUSE_NONE;
    c.harq_erased = j.erased;
    r.info.resize(size_t(k_bits));
    for (uint8_t& bit : r.info) bit = uint8_t(rng() & 1);
    c.out_bits = k_bits;
    c.out = spb::pack_bits(r.info);
    const int words = (k_bits + 63) / 64;
    for (int w = 0; w < words; ++w) {
      uint64_t word = 0;
      for (int b = 0; b < 64; ++b) {
        const int at = w * 64 + b;
        const uint64_t bit = at < k_bits ? r.info[size_t(at)] : (rng() & 1);
        word |= bit << b;
      }
      r.beats.push_back(word);
    }
  }
  r.status = c.status;
  r.iters = c.iters;
  r.cause = c.cause;
  r.harq_erased = c.harq_erased;
  packets.push_back(spb::output_packet(c));
  return r;
}

// Expected combined stream from the model, at the job's issue
void combine(Job& j) {
  Proc& p = procs[j.harq];
  const std::vector<int8_t> stream = spb::depuncture(j.prof, j.rv, j.tx);
  const size_t bits = size_t(j.prof.n) * size_t(j.prof.m);
  const bool match = p.valid && p.slot == j.slot && p.gen == j.rec.gen && p.commits == j.commits &&
                     p.llr.size() == bits;
  std::vector<int8_t> buffer = p.llr;
  j.erased = false;
  if (j.new_data) {
    spb::harq_combine(buffer, stream, true);
  } else if (match) {
    spb::harq_combine(buffer, stream, false);
  } else {
    buffer.assign(bits, 0);
    spb::harq_combine(buffer, stream, false);
    j.erased = true;
  }
  j.combined = buffer;
}

void finish_stream(Job& j) {
  Proc& p = procs[j.harq];
  p.valid = true;
  p.slot = j.slot;
  p.gen = j.rec.gen;
  p.commits = j.commits;
  p.llr = j.combined;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
struct Counts {
  int accepted = 0;
  int packets = 0;
  int burst_errors = 0;
  int expected_burst_errors = 0;
  int res_taken = 0;
  int aborts_pre = 0;
  int aborts_mid = 0;
  int aborts_late = 0;
  int aborts_failed = 0;
  int aborts_core = 0;
  int erased = 0;
  int combined = 0;
  int wraps = 0;
};

void run(tb::Bench<Vtb_harq_mem>& bench, const Options& options) {
  Counts n;
  Job current;
  bool sending = false;
  int beat = 0;
  bool in_valid = false;
  int victim = -1;               // sequence number of the planned abort
  bool res_presenting = false;
  Result res;
  size_t out_beat = 0;
  bool out_phase = false;
  bool out_valid = false;
  std::vector<uint64_t> seen_packet;
  uint64_t quiet = 0;
  const int total = options.jobs;
  std::deque<std::pair<int, int>> commit_events;   // slot, new generation
  bool wrap_wait = false;
  bool acc_waited = false;   // ready follows a cycle of acc_valid, as in the profile manager

  // An abort with no job in the block does nothing
  bench->abort_valid = 1;
  bench.settle();
  bench.tick();
  bench->abort_valid = 0;

  while (n.packets < total) {
    // Burst source
    // Commits give the block their events one per cycle, and a burst waits
    // for them. A wrap of 256 commits waits until no job is in the block, as
    // a held copy refuses the second commit after it.
    if (!sending && !wrap_wait && !to_send.empty()) {
      current = to_send.front();
      to_send.pop_front();
      wrap_wait = current.kind != BAD_SLOT && tb::chance(rng, options.wrap);
      if (!wrap_wait) {
        if (tb::chance(rng, options.commits)) {
          const int s = current.slot < tb::kGoodSlots ? current.slot : 0;
          tb::commit_slot(slots, s, rng, options.max_bits, tb::chance(rng, 30));
          commit_events.emplace_back(s, slots[s].gen);
        }
        build_burst(current);
        sending = true;
        beat = 0;
      }
    }
    if (wrap_wait && n.packets == int(jobs.size())) {
      for (int i = 0; i < 256; ++i) {
        tb::commit_slot(slots, current.slot, rng, options.max_bits, false);
        commit_events.emplace_back(current.slot, slots[current.slot].gen);
      }
      ++n.wraps;
      wrap_wait = false;
      build_burst(current);
      sending = true;
      beat = 0;
    }
    bench->commit_evt = !commit_events.empty();
    bench->commit_evt_slot = commit_events.empty() ? 0 : uint8_t(commit_events.front().first);
    bench->commit_evt_gen = commit_events.empty() ? 0 : uint8_t(commit_events.front().second);
    if (sending && !in_valid && commit_events.empty() && !tb::chance(rng, options.bp)) in_valid = true;
    bench->axis_in_tvalid = in_valid;
    bench->axis_in_tdata = sending ? current.beats[size_t(beat)] : rng();
    bench->axis_in_tuser = sending && beat == 0 ? tb::burst_tuser(current) : rng() & 0xFFFFFFFFFFFFull;
    bench->axis_in_tlast = sending && beat == int(current.beats.size()) - 1;
    bench->enable = 1;

    const Slot& slot = slots[sending ? current.slot : 0];
    bench->acc_ready = acc_waited && !tb::chance(rng, options.bp / 2);
    tb::drive_acc(bench.operator->(), slot);

    // Abort plans: the victim must be the oldest job without a packet. A victim
    // in the core is aborted in the cycle in which the next job is issued, or
    // after a while if none comes.
    bench->abort_valid = 0;
    bool issue_now = false;
    if (victim >= 0 && victim < int(jobs.size()) && !jobs[size_t(victim)].abort_sent && n.res_taken == victim &&
        n.packets == victim) {
      Job& v = jobs[size_t(victim)];
      bool ready = v.plan == PLAN_PRE ? !v.in_core : (v.in_core && v.llr_seen >= 64);
      if (v.plan == PLAN_CORE) {
        ready = v.stream_done && (bench->core_job_valid || ++v.core_wait > 300);
        issue_now = ready && bench->core_job_valid;
      }
      if (ready) {
        bench->abort_valid = 1;
        v.abort_sent = true;
        if (v.plan == PLAN_PRE) ++n.aborts_pre;
        else if (v.plan == PLAN_MID) ++n.aborts_mid;
        else ++n.aborts_core;
      }
    }

    // An abort while a packet is under way names the job of that packet, so it does nothing
    if (!bench->abort_valid && !seen_packet.empty() && tb::chance(rng, options.late)) {
      bench->abort_valid = 1;
      ++n.aborts_late;
    }

    // An abort of a job that failed a check does nothing
    if (!bench->abort_valid && options.abort_failed > 0 && n.packets == n.res_taken && n.res_taken < int(jobs.size())) {
      Job& o = jobs[size_t(n.res_taken)];
      if (o.in_core && (!o.copy_ok || o.kind == LENGTH) && !o.abort_sent && tb::chance(rng, options.abort_failed)) {
        bench->abort_valid = 1;
        o.abort_sent = true;
        ++n.aborts_failed;
      }
    }

    // Core job port: a pre-stream victim is held back until its abort
    bool job_hold = false;
    if (bench->core_job_valid) {
      const int seq = int(tb::get(bench->core_job, tb::job_f::kSeq));
      if (seq < int(jobs.size()) && jobs[size_t(seq)].plan == PLAN_PRE && !jobs[size_t(seq)].abort_sent)
        job_hold = true;
    }
    if (victim >= 0 && victim < int(jobs.size()) && jobs[size_t(victim)].plan == PLAN_CORE &&
        jobs[size_t(victim)].stream_done && !jobs[size_t(victim)].abort_sent)
      job_hold = true;
    bench->core_job_ready = issue_now || (!job_hold && !tb::chance(rng, options.bp));

    // LLR port: a mid-stream victim stalls after eight beats until its abort
    int stream_seq = -1;
    for (size_t i = 0; i < core_order.size(); ++i) {
      const Job& j = jobs[size_t(core_order[i])];
      if (j.copy_ok && !j.stream_done) {
        stream_seq = core_order[i];
        break;
      }
    }
    bool llr_hold = false;
    if (stream_seq >= 0) {
      const Job& j = jobs[size_t(stream_seq)];
      if (j.plan == PLAN_MID && !j.abort_sent && j.llr_seen >= 64) llr_hold = true;
    }
    bench->core_llr_ready = !llr_hold && !tb::chance(rng, std::min(95, options.bp + options.llr_bp));

    // Results in order
    if (!res_presenting && !out_phase && next_result < core_order.size()) {
      Job& j = jobs[size_t(core_order[next_result])];
      const bool ready = (!j.copy_ok || j.stream_done) && !(j.plan == PLAN_CORE && !j.core_aborted);
      if (ready && !tb::chance(rng, options.bp)) {
        res = make_result(j);
        j.result_made = true;
        res_presenting = true;
        ++next_result;
      }
    }
    bench->core_res_valid = res_presenting;
    if (res_presenting) {
      const Job& j = jobs[size_t(res.seq)];
      bench->core_res_job = tb::pack_job(j.rec);
      bench->core_res_status = uint8_t(res.status);
      bench->core_res_iters = uint8_t(res.iters);
      bench->core_res_cause = uint8_t(res.cause);
      bench->core_res_bits = uint16_t(res.bits);
    }
    if (out_phase && !out_valid && !tb::chance(rng, options.bp)) out_valid = true;
    bench->core_out_valid = out_valid;
    bench->core_out_data = out_phase ? res.beats[out_beat] : 0;
    bench->core_out_last = out_phase && out_beat + 1 == res.beats.size();
    bench->axis_out_tready = !tb::chance(rng, options.bp);

    bench.settle();

    // Acceptance and burst beats
    const bool beat_fire = bench->axis_in_tvalid && bench->axis_in_tready;
    const bool acc_fire = bench->acc_valid && bench->acc_ready;
    acc_waited = bench->acc_valid && !acc_fire;
    if (acc_fire != (beat_fire && beat == 0)) tb::fail(test_name, "header beat and acceptance out of step");
    if (acc_fire) {
      current.rec.seq = int(jobs.size());
      current.rec.tag = current.tag;
      current.rec.slot = current.slot;
      current.rec.copy = slot.copy;
      current.rec.gen = slot.gen;
      current.commits = slot.commits;
      current.rec.copy_ok = slot_cause(slot) == spb::CAUSE_NONE;
      current.rec.copy_cause = slot_cause(slot);
      current.rec.rv = current.rv;
      current.rec.harq = current.harq;
      current.rec.new_data = current.new_data;
      current.hdr = slot.hdr;
      current.derived = slot.derived;
      current.prof = slot.prof;
      current.copy_ok = current.rec.copy_ok;
      if (current.kind == LENGTH) ++n.expected_burst_errors;
      if (current.kind == GOOD && current.copy_ok && victim < 0 && current.prof.n * current.prof.m >= 128) {
        if (tb::chance(rng, options.abort_pre)) current.plan = PLAN_PRE;
        else if (tb::chance(rng, options.abort_mid)) current.plan = PLAN_MID;
        else if (options.abort_core > 0 && tb::chance(rng, options.abort_core)) current.plan = PLAN_CORE;
        if (current.plan != PLAN_NONE) victim = current.rec.seq;
      }
      jobs.push_back(current);
      ++n.accepted;
    }
    if (bench->accepted_inc != acc_fire) tb::fail(test_name, "accepted_inc disagrees with the acceptance");
    if (beat_fire) {
      in_valid = false;
      ++beat;
      if (beat == int(current.beats.size())) sending = false;
    }

    // Jobs into the core
    if (bench->core_job_valid && bench->core_job_ready) {
      const JobRec got = tb::unpack_job(bench->core_job);
      if (got.seq >= int(jobs.size())) tb::fail(test_name, "core job for an unaccepted sequence number");
      if (!core_order.empty() && got.seq != core_order.back() + 1) tb::fail(test_name, "core jobs out of order");
      if (core_order.empty() && got.seq != 0) tb::fail(test_name, "first core job is not job 0");
      Job& j = jobs[size_t(got.seq)];
      if (!tb::same_job(got, j.rec)) tb::fail(test_name, "core job record of seq " + std::to_string(got.seq));
      if (!tb::same_hdr(j.hdr, bench->core_job_hdr.data())) tb::fail(test_name, "core job header differs");
      if (bench->core_job_derived != j.derived) tb::fail(test_name, "core job derived fields differ");
      j.in_core = true;
      j.stream = j.copy_ok;
      if (j.kind == GOOD && j.copy_ok) {
        combine(j);
        if (j.plan == PLAN_NONE) {
          if (j.erased) ++n.erased;
          else if (!j.new_data) ++n.combined;
        }
      }
      core_order.push_back(got.seq);
      quiet = 0;
    }

    // Combined LLR stream
    if (bench->core_llr_valid && bench->core_llr_ready) {
      if (stream_seq < 0) tb::fail(test_name, "LLR beat with no streaming job");
      Job& j = jobs[size_t(stream_seq)];
      if (bench->core_llr_abort) {
        if (!bench->core_llr_last) tb::fail(test_name, "abort beat without last");
        const int cause = bench->core_llr_cause;
        if (j.kind == LENGTH) {
          if (cause != spb::CAUSE_LENGTH || j.llr_seen != 0) tb::fail(test_name, "length job without a lone LENGTH beat");
        } else {
          if (!j.abort_sent)
            tb::fail(test_name, "stream of seq " + std::to_string(stream_seq) + " kind " + std::to_string(int(j.kind)) +
                                    " cause " + std::to_string(cause) + " aborted unasked");
          if (cause != spb::CAUSE_SW_ABORT) tb::fail(test_name, "abort beat cause not SW_ABORT");
          if (j.plan == PLAN_PRE && j.llr_seen != 0) tb::fail(test_name, "pre-stream abort after data beats");
          if (j.llr_seen != 0 && !j.core_aborted) tb::fail(test_name, "abort beat before the core abort");
        }
        j.job_cause = cause;
        j.stream_done = true;
        j.stream_aborted = true;
        if (j.plan == PLAN_MID) procs[j.harq].valid = false;
      } else {
        if (j.kind == LENGTH) tb::fail(test_name, "data beat of a length job");
        const size_t total_llrs = j.combined.size();
        for (int b = 0; b < 8; ++b) {
          const size_t at = j.llr_seen + size_t(b);
          if (at >= total_llrs) break;
          const int8_t got = int8_t(bench->core_llr_data >> (8 * b));
          if (got != j.combined[at])
            tb::fail(test_name, "seq " + std::to_string(stream_seq) + " LLR " + std::to_string(at) + " is " +
                                    std::to_string(got) + ", model " + std::to_string(j.combined[at]));
        }
        j.llr_seen += 8;
        const bool last = j.llr_seen >= total_llrs;
        if (bool(bench->core_llr_last) != last)
          tb::fail(test_name, "seq " + std::to_string(stream_seq) + " last flag at LLR " + std::to_string(j.llr_seen));
        if (last) {
          j.stream_done = true;
          if (j.plan == PLAN_PRE && j.abort_sent) tb::fail(test_name, "aborted stream ran to its end");
          if (j.plan == PLAN_MID && j.abort_sent) tb::fail(test_name, "aborted stream ran to its end");
          finish_stream(j);
        }
      }
      quiet = 0;
    }

    // Core aborts
    if (bench->core_abort_valid) {
      const int seq = int(bench->core_abort_seq);
      if (seq != victim || !jobs[size_t(seq)].abort_sent) tb::fail(test_name, "core abort of an unplanned job");
      Job& j = jobs[size_t(seq)];
      if (j.core_aborted) tb::fail(test_name, "second core abort for one job");
      if (!j.in_core) tb::fail(test_name, "core abort before the job reached the core");
      j.core_aborted = true;
    }

    // Result and information beats
    if (bench->core_res_valid && bench->core_res_ready) {
      res_presenting = false;
      ++n.res_taken;
      if (!res.beats.empty()) {
        out_phase = true;
        out_beat = 0;
      }
      Job& j = jobs[size_t(res.seq)];
      if (res.seq == victim) {
        if (!j.abort_sent) tb::fail(test_name, "victim finished before its abort");
        if (res.status != spb::ST_ABORTED) tb::fail(test_name, "victim not aborted");
        victim = -1;
      }
    }
    if (bench->core_out_valid && bench->core_out_ready) {
      out_valid = false;
      if (++out_beat == res.beats.size()) out_phase = false;
    }

    // Output packets
    if (bench->axis_out_tvalid && bench->axis_out_tready) {
      seen_packet.push_back(bench->axis_out_tdata);
      if (bench->axis_out_tlast) {
        if (packets.empty()) tb::fail(test_name, "packet without a result");
        const std::vector<uint64_t>& want = packets.front();
        if (seen_packet != want) {
          std::printf("packet %d: %zu beats, expected %zu\n", n.packets, seen_packet.size(), want.size());
          for (size_t i = 0; i < std::max(seen_packet.size(), want.size()); ++i)
            std::printf("  %2zu %016llx %016llx\n", i, i < seen_packet.size() ? (unsigned long long)seen_packet[i] : 0ull,
                        i < want.size() ? (unsigned long long)want[i] : 0ull);
          tb::fail(test_name, "packet " + std::to_string(n.packets) + " differs from the model");
        }
        packets.pop_front();
        seen_packet.clear();
        ++n.packets;
        quiet = 0;
      }
    }
    const bool packet_end = bench->axis_out_tvalid && bench->axis_out_tready && bench->axis_out_tlast;
    if (bench->completed_inc != packet_end) tb::fail(test_name, "completed_inc disagrees with the packet end");
    if (((bench->irq_evt >> 0) & 1) != packet_end) tb::fail(test_name, "COMPLETION event disagrees");
    if ((bench->irq_evt >> 5) & 1) ++n.burst_errors;
    if (bench->irq_evt & ~0x21u) tb::fail(test_name, "unexpected interrupt event");

    if (++quiet > 200000) {
      std::printf("victim %d accepted %d res_taken %d core jobs %zu next_result %zu packets %d\n", victim,
                  n.accepted, n.res_taken, core_order.size(), next_result, n.packets);
      if (victim >= 0 && victim < int(jobs.size())) {
        const Job& v = jobs[size_t(victim)];
        std::printf("victim plan %d sent %d in_core %d stream %d seen %zu done %d aborted %d core_aborted %d\n",
                    int(v.plan), v.abort_sent, v.in_core, v.stream, v.llr_seen, v.stream_done, v.stream_aborted,
                    v.core_aborted);
      }
      tb::fail(test_name, "no progress for 200000 cycles");
    }
    bench.tick();
    if (!commit_events.empty()) commit_events.pop_front();
  }

  if (options.wrap > 0 && n.wraps == 0) tb::fail(test_name, "no wrap of 256 commits");
  if (options.late > 0 && n.aborts_late == 0) tb::fail(test_name, "no abort written while a packet was under way");
  if (options.abort_failed > 0 && n.aborts_failed == 0) tb::fail(test_name, "no abort of a job that failed a check");
  if (options.abort_core > 0 && n.aborts_core == 0) tb::fail(test_name, "no abort of a job after its stream");
  if (n.burst_errors != n.expected_burst_errors)
    tb::fail(test_name, "BURST_ERROR events " + std::to_string(n.burst_errors) + ", expected " +
                            std::to_string(n.expected_burst_errors));
  for (int i = 0; i < 50; ++i) {
    bench->axis_in_tvalid = 0;
    bench->core_res_valid = 0;
    bench->core_out_valid = 0;
    bench.settle();
    if (bench->core_job_valid || bench->core_llr_valid || bench->axis_out_tvalid)
      tb::fail(test_name, "activity after the last packet");
    bench.tick();
  }
  std::printf("%d wraps of 256 commits\n", n.wraps);
  std::printf("%d jobs, %d retransmissions combined, %d erased, %d aborted before and %d during the stream, "
              "%d after it, %d aborts during a packet, %d of failed jobs, %d burst errors, %llu cycles\n",
              n.accepted, n.combined, n.erased, n.aborts_pre, n.aborts_mid, n.aborts_core, n.aborts_late, n.aborts_failed,
              n.burst_errors,
              (unsigned long long)bench.cycle());
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "harq_mem");
  rng.seed(tb::seed_arg(argc, argv));

  Options options;
  options.jobs = int(tb::plusarg(argc, argv, "jobs", 200));
  options.bp = int(tb::plusarg(argc, argv, "bp", 0));
  options.llr_bp = int(tb::plusarg(argc, argv, "llr_bp", 0));
  options.procs = int(tb::plusarg(argc, argv, "procs", 4));
  options.new_data = int(tb::plusarg(argc, argv, "new_data", 30));
  options.commits = int(tb::plusarg(argc, argv, "commits", 3));
  options.bad = int(tb::plusarg(argc, argv, "bad", 0));
  options.length = int(tb::plusarg(argc, argv, "length", 0));
  options.abort_pre = int(tb::plusarg(argc, argv, "abort_pre", 0));
  options.abort_mid = int(tb::plusarg(argc, argv, "abort_mid", 0));
  options.late = int(tb::plusarg(argc, argv, "late", 0));
  options.abort_failed = int(tb::plusarg(argc, argv, "abort_failed", 0));
  options.abort_core = int(tb::plusarg(argc, argv, "abort_core", 0));
  options.max_bits = int(tb::plusarg(argc, argv, "max_bits", 4096));
  options.wrap = int(tb::plusarg(argc, argv, "wrap", 0));
  if (options.procs < 1 || options.procs > 16) tb::fail(test_name, "procs out of range");

  tb::init_slots(slots, rng, options.max_bits);

  for (int i = 0; i < options.jobs; ++i) to_send.push_back(make_job(options));

  tb::Bench<Vtb_harq_mem> bench(argc, argv, test_name, 50000000);
  bench->axis_in_tvalid = 0;
  bench->acc_ready = 0;
  bench->core_job_ready = 0;
  bench->core_llr_ready = 0;
  bench->core_res_valid = 0;
  bench->core_out_valid = 0;
  bench->axis_out_tready = 0;
  bench->abort_valid = 0;
  bench->commit_evt = 0;
  bench->enable = 1;
  bench.reset(5);

  run(bench, options);
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
