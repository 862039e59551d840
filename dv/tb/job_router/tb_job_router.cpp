// =============================================================================
// tb_job_router.cpp : job router between the I/O block and two stand-ins
// =============================================================================
// The testbench plays the Offload I/O block: it hands out jobs in acceptance
// order, sends one stream per job with a good copy in job order (LLRs, or
// information bytes with any garbage past K.m), raises aborts and takes the
// results under random backpressure. The stand-ins in the SystemVerilog top
// decode by echoing their stream and encode by repeating the information bits,
// so every expected record and output beat follows from what was sent.
#include <deque>
#include <string>
#include <vector>

#include "Vtb_job_router.h"
#include "../common/spb_io_tb.h"

namespace {

using tb::HdrImage;
using tb::JobRec;

std::string test_name = "job_router";
tb::Rng rng;

struct Options {
  int jobs    = 300;
  int encode  = 40;    // percent encode jobs
  int bad     = 10;    // percent jobs with a bad copy
  int noenc   = 5;     // percent encode jobs with a good copy that is not encodable
  int lone    = 8;     // percent streams that are a lone abort beat
  int mid     = 8;     // percent streams cut by an abort beat
  int aborts  = 10;    // percent jobs aborted by sequence number
  int bp      = 20;    // percent result and output beats held off
  int gap     = 20;    // percent cycles without a job or stream beat offered
  int large   = 10;    // percent shapes at the largest N
};
Options options;

enum Kind { NORMAL, LONE, MID };
enum AbortWhen { NO_ABORT, EARLY, LATE };

struct Job {
  int index = 0;
  JobRec rec;
  spb::Profile prof;
  int k = 0;
  bool encodable = true;
  HdrImage hdr;
  uint32_t derived = 0;
  Kind kind = NORMAL;
  int cut_cause = 0;
  int cut_at = 0;
  std::vector<uint64_t> beats;      // data beats of the stream
  std::vector<uint8_t> info;        // encode: information bits, one per byte

  AbortWhen abort_when = NO_ABORT;
  int abort_beat = 0;               // EARLY: beats sent before the abort
  int abort_delay = 0;              // LATE: cycles after the stream or job
  uint64_t ready_at = 0;
  bool abort_sent = false;
  bool abort_to_decoder = false;

  bool fired = false;
  size_t sent = 0;                  // stream beats taken
  bool stream_done = false;
  bool result_seen = false;

  bool has_stream() const { return rec.copy_ok; }
  bool encode() const { return rec.op == spb::OP_ENCODE; }
  bool refused() const { return encode() && (!rec.copy_ok || !encodable); }
  int km() const { return k * prof.m; }
  int sent_bits() const { return (prof.n - prof.punct[rec.rv]) * prof.m; }
  size_t stream_beats() const { return kind == NORMAL ? beats.size() : (kind == MID ? size_t(cut_at) + 1 : 1); }
};

std::vector<Job> jobs;

uint64_t rand64() { return rng(); }

std::string job_text(const Job& j) {
  return "job " + std::to_string(j.index) + " (seq " + std::to_string(j.rec.seq) + ", op " + std::to_string(j.rec.op) +
         ", copy_ok " + std::to_string(j.rec.copy_ok) + ", kind " + std::to_string(int(j.kind)) + ")";
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
Job make_job(int index) {
  Job j;
  j.index = index;
  JobRec& r = j.rec;
  r.seq = index & 0xFFFF;
  r.op = tb::chance(rng, options.encode) ? spb::OP_ENCODE : spb::OP_DECODE;
  r.ring = tb::pick(rng, 0, 3);
  r.tag = tb::pick(rng, 0, 0xFFFF);
  r.slot = tb::pick(rng, 0, 7);
  r.copy = tb::pick(rng, 0, 15);
  r.gen = tb::pick(rng, 0, 255);
  r.rv = tb::pick(rng, 0, 3);
  r.harq = tb::pick(rng, 0, 15);
  r.new_data = tb::chance(rng, 50);
  r.copy_ok = !tb::chance(rng, options.bad);
  if (r.copy_ok) {
    r.copy_cause = spb::CAUSE_NONE;
  } else {
    const int roll = tb::pick(rng, 0, r.op == spb::OP_ENCODE ? 2 : 1);
    r.copy_cause = roll == 0 ? spb::CAUSE_NOT_COMMITTED : (roll == 1 ? spb::CAUSE_PROFILE_BAD : spb::CAUSE_NOT_ENCODABLE);
  }

  j.prof = tb::random_shape(rng, tb::chance(rng, options.large) ? 4096 : 1024);
  if (tb::chance(rng, options.large)) {
    j.prof.n = std::min(682, 4096 / j.prof.m);
    j.prof.mrows = tb::pick(rng, 1, j.prof.n / 4);
    for (int rv = 0; rv < 4; ++rv) j.prof.punct[rv] = tb::chance(rng, 50) ? 0 : tb::pick(rng, 0, j.prof.mrows - 1);
  }
  j.k = j.prof.n - j.prof.mrows;
  j.encodable = !(r.op == spb::OP_ENCODE && r.copy_ok && tb::chance(rng, options.noenc));
  j.hdr = tb::pack_hdr(j.prof, rng);
  tb::put_bits(j.hdr.w, tb::hdr_f::kEncodable.lsb, 1, j.encodable);
  j.derived = tb::pack_derived(j.prof, tb::pick(rng, 1, 512));

  if (j.encode()) {
    j.info.resize(size_t(j.km()));
    for (auto& b : j.info) b = uint8_t(rng() & 1);
    const int bytes = (j.km() + 7) / 8;
    std::vector<uint8_t> packed(size_t((bytes + 7) / 8 * 8));
    for (auto& b : packed) b = uint8_t(rng());        // garbage past K.m
    for (int b = 0; b < j.km(); ++b) {
      const size_t at = size_t(b / 8);
      packed[at] = uint8_t((packed[at] & ~(1u << (b % 8))) | (unsigned(j.info[size_t(b)]) << (b % 8)));
    }
    for (size_t w = 0; w < packed.size() / 8; ++w) {
      uint64_t beat = 0;
      for (int i = 0; i < 8; ++i) beat |= uint64_t(packed[w * 8 + size_t(i)]) << (8 * i);
      j.beats.push_back(beat);
    }
  } else {
    const int count = tb::pick(rng, 1, 40);
    for (int i = 0; i < count; ++i) j.beats.push_back(rand64());
  }

  if (r.copy_ok) {
    const int roll = tb::pick(rng, 0, 99);
    if (roll < options.lone) {
      j.kind = LONE;
      j.cut_cause = tb::chance(rng, 50) ? spb::CAUSE_LENGTH : spb::CAUSE_SW_ABORT;
    } else if (roll < options.lone + options.mid) {
      j.kind = MID;
      j.cut_cause = tb::chance(rng, 50) ? spb::CAUSE_AXI_READ : spb::CAUSE_SW_ABORT;
      j.cut_at = tb::pick(rng, 0, int(j.beats.size()) - 1);
    }
  }

  // Aborts by sequence number only on whole streams or jobs without a stream
  if (j.kind == NORMAL && tb::chance(rng, options.aborts)) {
    if (j.has_stream() && tb::chance(rng, 60)) {
      j.abort_when = EARLY;
      j.abort_beat = tb::pick(rng, 0, int(j.beats.size()) - 1);
    } else {
      j.abort_when = LATE;
      j.abort_delay = tb::chance(rng, 50) ? tb::pick(rng, 0, 10) : tb::pick(rng, 10, 150);
    }
  }
  return j;
}

// -----------------------------------------------------------------------------
// Expected results
// -----------------------------------------------------------------------------
struct Expect {
  int status = 0;
  int cause = 0;
  int iters = 0;
  int bits = 0;
  std::vector<uint64_t> out;
};

Expect expected(const Job& j, bool sw_aborted) {
  Expect e;
  if (!j.rec.copy_ok) {
    e.status = spb::ST_BAD_PROFILE;
    e.cause = j.rec.copy_cause;
    return e;
  }
  if (j.encode() && !j.encodable) {
    e.status = spb::ST_BAD_PROFILE;
    e.cause = spb::CAUSE_NOT_ENCODABLE;
    return e;
  }
  if (j.kind != NORMAL) {
    e.status = spb::ST_ABORTED;
    e.cause = j.cut_cause;
    return e;
  }
  if (sw_aborted) {
    e.status = spb::ST_ABORTED;
    e.cause = spb::CAUSE_SW_ABORT;
    return e;
  }
  if (j.encode()) {
    e.status = spb::ST_CONVERGED;
    e.bits = j.sent_bits();
    const int words = (e.bits + 63) / 64;
    for (int w = 0; w < words; ++w) {
      uint64_t beat = 0;
      for (int t = 0; t < 64; ++t) {
        const int b = 64 * w + t;
        if (b < e.bits && j.info[size_t(b % j.km())]) beat |= uint64_t(1) << t;
      }
      e.out.push_back(beat);
    }
    return e;
  }
  const uint64_t seq = uint64_t(j.rec.seq);
  e.status = (j.rec.seq & 1) ? spb::ST_FAILED : spb::ST_CONVERGED;
  e.iters = j.rec.seq % 63 + 1;
  e.bits = int(j.beats.size()) * 64;
  for (uint64_t beat : j.beats) e.out.push_back(beat ^ (seq | seq << 16 | seq << 32 | seq << 48));
  return e;
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "job_router");
  rng.seed(tb::seed_arg(argc, argv));
  options.jobs = int(tb::plusarg(argc, argv, "jobs", options.jobs));
  options.encode = int(tb::plusarg(argc, argv, "encode", options.encode));
  options.bad = int(tb::plusarg(argc, argv, "bad", options.bad));
  options.noenc = int(tb::plusarg(argc, argv, "noenc", options.noenc));
  options.lone = int(tb::plusarg(argc, argv, "lone", options.lone));
  options.mid = int(tb::plusarg(argc, argv, "mid", options.mid));
  options.aborts = int(tb::plusarg(argc, argv, "aborts", options.aborts));
  options.bp = int(tb::plusarg(argc, argv, "bp", options.bp));
  options.gap = int(tb::plusarg(argc, argv, "gap", options.gap));
  options.large = int(tb::plusarg(argc, argv, "large", options.large));

  for (int i = 0; i < options.jobs; ++i) jobs.push_back(make_job(i));

  tb::Bench<Vtb_job_router> bench(argc, argv, test_name, 20000000);
  auto& top = *bench.operator->();
  top.core_job_valid = 0;
  top.core_llr_valid = 0;
  top.core_res_ready = 0;
  top.core_out_ready = 0;
  top.core_abort_valid = 0;
  bench.reset(5);

  size_t next_job = 0;
  bool job_on = false;
  std::deque<int> streams;          // fired jobs with a stream, in order
  bool beat_on = false;
  size_t next_res = 0;
  Expect want;
  bool out_phase = false;
  size_t out_at = 0;
  int results = 0;
  int by_status[4] = {0, 0, 0, 0};
  int sw_aborted_encodes = 0;
  int encode_aborts_passed = 0;
  uint64_t quiet = 0;

  while (next_res < jobs.size()) {
    const uint64_t now = bench.cycle();

    // Job offered in acceptance order
    if (!job_on && next_job < jobs.size() && !tb::chance(rng, options.gap)) {
      const Job& j = jobs[next_job];
      top.core_job = tb::pack_job(j.rec);
      for (int w = 0; w < tb::hdr_f::kWords; ++w) top.core_job_hdr[w] = j.hdr.w[w];
      top.core_job_derived = j.derived;
      job_on = true;
    }
    top.core_job_valid = job_on;

    // Stream beat of the oldest job with a stream
    if (!beat_on && !streams.empty() && !tb::chance(rng, options.gap)) {
      const Job& j = jobs[size_t(streams.front())];
      const bool cut = (j.kind == LONE) || (j.kind == MID && j.sent == size_t(j.cut_at));
      top.core_llr_data = cut ? rand64() : j.beats[j.sent];
      top.core_llr_abort = cut;
      top.core_llr_cause = uint8_t(cut ? j.cut_cause : tb::pick(rng, 0, 7));
      top.core_llr_last = cut || (j.kind == NORMAL && j.sent + 1 == j.beats.size());
      beat_on = true;
    }
    top.core_llr_valid = beat_on;

    // One abort by sequence number per cycle
    top.core_abort_valid = 0;
    int abort_job = -1;
    for (size_t i = next_res; i < next_job && abort_job < 0; ++i) {
      Job& j = jobs[i];
      // A late abort may follow the record while its beats are still moving
      if (!j.fired || j.abort_sent || j.abort_when == NO_ABORT) continue;
      if (j.result_seen && j.abort_when != LATE) continue;
      const bool early = j.abort_when == EARLY && j.sent == size_t(j.abort_beat);
      const bool late = j.abort_when == LATE && now >= j.ready_at + uint64_t(j.abort_delay)
                     && (!j.has_stream() || j.stream_done);
      if (early || late) abort_job = int(i);
    }
    if (abort_job >= 0) {
      top.core_abort_valid = 1;
      top.core_abort_seq = uint16_t(jobs[size_t(abort_job)].rec.seq);
    }

    top.core_res_ready = !tb::chance(rng, options.bp);
    top.core_out_ready = !tb::chance(rng, options.bp);
    bench.settle();

    if (top.dec_error) tb::fail(test_name, "decoder stand-in error " + std::to_string(int(top.dec_error)));
    if (top.enc_error) tb::fail(test_name, "encoder stand-in error " + std::to_string(int(top.enc_error)));

    // Aborts reach the decoder core only for jobs it holds. An abort that met a
    // decode job in the router's job register comes again while the job is offered.
    if (top.dec_abort_valid && abort_job < 0) {
      bool repeated = false;
      for (size_t i = next_res; i < next_job; ++i) {
        const Job& j = jobs[i];
        if (j.abort_sent && !j.encode() && uint16_t(j.rec.seq) == top.dec_abort_seq) repeated = true;
      }
      if (!repeated) tb::fail(test_name, "abort at the decoder core with none sent");
    }
    if (abort_job >= 0) {
      Job& j = jobs[size_t(abort_job)];
      j.abort_sent = true;
      const bool to_dec = top.dec_abort_valid;
      if (to_dec && top.dec_abort_seq != uint16_t(j.rec.seq))
        tb::fail(test_name, "abort of " + job_text(j) + " reaches the decoder core with another sequence number");
      if (!j.encode() && !to_dec) tb::fail(test_name, "abort of decode " + job_text(j) + " not passed on");
      if (j.encode() && !j.refused() && to_dec && j.abort_when == EARLY)
        tb::fail(test_name, "abort of encode " + job_text(j) + " during its stream reaches the decoder core");
      j.abort_to_decoder = to_dec;
      if (j.encode() && to_dec) ++encode_aborts_passed;
    }

    // Job handshake
    if (top.core_job_valid && top.core_job_ready) {
      Job& j = jobs[next_job];
      j.fired = true;
      j.ready_at = now;
      if (j.has_stream()) streams.push_back(int(next_job));
      ++next_job;
      job_on = false;
      quiet = 0;
    }

    // Stream handshake
    if (top.core_llr_valid && top.core_llr_ready) {
      Job& j = jobs[size_t(streams.front())];
      ++j.sent;
      if (top.core_llr_last) {
        if (j.sent != j.stream_beats()) tb::fail(test_name, "stream length of " + job_text(j));
        j.stream_done = true;
        j.ready_at = now;
        streams.pop_front();
      }
      beat_on = false;
      quiet = 0;
    }

    // Result records in acceptance order
    if (top.core_out_valid && !out_phase) tb::fail(test_name, "output beat without a result record");
    if (top.core_res_valid && out_phase) tb::fail(test_name, "result record during output beats");
    if (top.core_res_valid && top.core_res_ready) {
      Job& j = jobs[next_res];
      const JobRec got = tb::unpack_job(top.core_res_job);
      if (!j.fired) tb::fail(test_name, "result of " + job_text(j) + " before the job was handed over");
      if (!tb::same_job(got, j.rec))
        tb::fail(test_name, "result in order " + std::to_string(next_res) + " carries sequence number " +
                                std::to_string(got.seq) + " or other job fields, expected " + job_text(j));
      // An abort during the stream always wins, a later one may come too late
      bool sw = j.abort_sent && !j.refused();
      if (j.abort_when == LATE && j.abort_sent && !j.refused()) {
        sw = int(top.core_res_status) == spb::ST_ABORTED;
        if (j.encode() && sw && j.abort_to_decoder)
          tb::fail(test_name, "encode " + job_text(j) + " aborted although its abort went to the decoder core");
      }
      if (j.abort_when == EARLY && !j.abort_sent) sw = false;
      want = expected(j, sw);
      if (int(top.core_res_status) != want.status || int(top.core_res_cause) != want.cause ||
          int(top.core_res_iters) != want.iters || int(top.core_res_bits) != want.bits)
        tb::fail(test_name, "result of " + job_text(j) + ": status " + std::to_string(int(top.core_res_status)) +
                                " cause " + std::to_string(int(top.core_res_cause)) + " iters " +
                                std::to_string(int(top.core_res_iters)) + " bits " +
                                std::to_string(int(top.core_res_bits)) + ", expected " + std::to_string(want.status) +
                                " " + std::to_string(want.cause) + " " + std::to_string(want.iters) + " " +
                                std::to_string(want.bits));
      if (j.encode() && want.status == spb::ST_ABORTED && want.cause == spb::CAUSE_SW_ABORT) ++sw_aborted_encodes;
      j.result_seen = true;
      ++by_status[want.status & 3];
      ++results;
      if (!want.out.empty()) {
        out_phase = true;
        out_at = 0;
      } else {
        ++next_res;
      }
      quiet = 0;
    }

    // Output beats
    if (top.core_out_valid && top.core_out_ready) {
      const Job& j = jobs[next_res];
      if (top.core_out_data != want.out[out_at])
        tb::fail(test_name, "output beat " + std::to_string(out_at) + " of " + job_text(j));
      const bool last = out_at + 1 == want.out.size();
      if (bool(top.core_out_last) != last)
        tb::fail(test_name, "last flag on output beat " + std::to_string(out_at) + " of " + job_text(j));
      ++out_at;
      if (last) {
        out_phase = false;
        ++next_res;
      }
      quiet = 0;
    }

    if (++quiet > 50000) {
      tb::fail(test_name, "no progress for 50000 cycles: " + std::to_string(next_job) + " jobs handed over, " +
                              std::to_string(next_res) + " results, " + std::to_string(streams.size()) +
                              " streams waiting");
    }
    bench.tick();
  }

  for (int i = 0; i < 50; ++i) {
    top.core_job_valid = 0;
    top.core_llr_valid = 0;
    top.core_abort_valid = 0;
    bench.settle();
    if (top.core_res_valid || top.core_out_valid) tb::fail(test_name, "record or beat after the last job");
    bench.tick();
  }

  std::printf("%d results: converged %d failed %d aborted %d bad_profile %d, encode jobs aborted by software %d, "
              "encode aborts passed on after the record %d, %llu cycles\n",
              results, by_status[0], by_status[1], by_status[2], by_status[3], sw_aborted_encodes,
              encode_aborts_passed, (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
