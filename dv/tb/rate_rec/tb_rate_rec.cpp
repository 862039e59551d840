// =============================================================================
// tb_rate_rec.cpp : rate recovery against the reference model
// =============================================================================
#include <deque>

#include "Vtb_rate_rec.h"
#include "../common/spb_engine_tb.h"
#include "../../model/spb_model.h"

namespace {

std::string test_name = "rate_rec";
tb::Rng rng;

constexpr int kLlrsPerBeat = 8;
constexpr int kProcs = 4;

enum LengthCase { LENGTH_OK, DECLARED_WRONG, STREAM_SHORT, STREAM_LONG, DECLARED_SAME_BEATS, LENGTH_CASES };
const char* kLengthName[LENGTH_CASES] = {"ok", "declared length wrong", "stream short", "stream long",
                                         "declared length wrong in the last beat"};

enum LlrStyle { LLR_RANDOM, LLR_STRONG, LLR_SMALL };

struct Job {
  spb::Profile prof;
  int rv = 0;
  int punct = 0;
  bool new_data = true;
  bool erase = false;
  int length_case = LENGTH_OK;
  int declared = 0;
  std::vector<int8_t> tx;         // delivered LLRs
  std::vector<int8_t> old;        // stored buffer, N.m, for a plain retransmission
  std::vector<int8_t> expected;   // combined buffer, N.m
  int beats = 0;                  // output beats
  int llr_seen = 0;
  int wb_seen = 0;
  std::string name() const {
    char text[200];
    std::snprintf(text, sizeof text, "job GF(%d) N=%d M=%d P=%d rv %d %s%s, %s", 1 << prof.m, prof.n, prof.mrows,
                  punct, rv, new_data ? "new data" : "retransmission", erase ? " on an erased buffer" : "",
                  kLengthName[length_case]);
    return text;
  }
};

struct Beat {
  uint64_t data = 0;
  bool last = false;
};

struct Proc {
  bool valid = false;
  spb::Profile prof;
  std::vector<int8_t> buffer;
};

struct Options {
  int jobs = 60;
  int backpressure = 30;
  int gaps = 20;
  int throughput = 0;
};

Proc procs[kProcs];

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
spb::Profile make_profile(int m, int n, int mrows) {
  spb::Profile prof;
  prof.name = "rate";
  prof.m = m;
  prof.n = n;
  prof.mrows = mrows;
  for (int& p : prof.punct) p = tb::pick(rng, 0, mrows - 1);
  return prof;
}

spb::Profile random_profile() {
  const int m = tb::chance(rng, 50) ? 6 : 8;
  const int n_max = (m == 6 ? 682 : 512);
  const int n = tb::chance(rng, 30) ? tb::pick(rng, 2, 24) : tb::pick(rng, 25, tb::chance(rng, 20) ? n_max : 160);
  const int mrows = tb::pick(rng, 1, std::min(n - 1, 512));
  return make_profile(m, n, mrows);
}

int8_t draw_llr(int style) {
  switch (style) {
    case LLR_STRONG: return int8_t(tb::chance(rng, 50) ? tb::pick(rng, 90, 127) : -tb::pick(rng, 90, 128));
    case LLR_SMALL: return int8_t(tb::pick(rng, -4, 4));
    default: return int8_t(rng() & 0xFF);
  }
}

std::vector<uint64_t> pack(const std::vector<int8_t>& llr) {
  std::vector<uint64_t> words((llr.size() + kLlrsPerBeat - 1) / kLlrsPerBeat);
  for (size_t w = 0; w < words.size(); ++w) {
    uint64_t word = rng();   // bytes past the end stay random
    for (int byte = 0; byte < kLlrsPerBeat; ++byte) {
      const size_t at = w * kLlrsPerBeat + byte;
      if (at >= llr.size()) break;
      word &= ~(uint64_t(0xFF) << (8 * byte));
      word |= uint64_t(uint8_t(llr[at])) << (8 * byte);
    }
    words[w] = word;
  }
  return words;
}

// Builds a job on a process and advances the process buffer as the model does
Job make_job(int proc, const spb::Profile* fresh, int punct, bool new_data, bool erase, int length_case,
             int style) {
  Proc& p = procs[proc];
  Job job;
  if (new_data || !p.valid) {
    new_data = true;
    erase = false;
    p.prof = fresh ? *fresh : random_profile();
  }
  job.prof = p.prof;
  job.rv = tb::pick(rng, 0, 3);
  if (punct >= 0) job.prof.punct[job.rv] = punct;
  job.punct = job.prof.punct[job.rv];
  job.new_data = new_data;
  job.erase = erase;
  job.length_case = length_case;

  const int expect = spb::tx_bit_count(job.prof, job.rv);
  std::vector<int8_t> tx(expect);
  for (int8_t& llr : tx) llr = draw_llr(style);
  const int bits = job.prof.n * job.prof.m;
  job.beats = (bits + kLlrsPerBeat - 1) / kLlrsPerBeat;

  if (!new_data && !erase) job.old = p.buffer;
  if (length_case == LENGTH_OK) {
    job.declared = expect;
    job.tx = tx;
    std::vector<int8_t> stream = spb::depuncture(job.prof, job.rv, tx);
    std::vector<int8_t> buffer = (new_data || erase) ? std::vector<int8_t>(bits, 0) : p.buffer;
    spb::harq_combine(buffer, stream, new_data);
    job.expected = buffer;
    p.buffer = buffer;
    p.valid = true;
    return job;
  }

  // Length errors: only the framing of the outputs is defined
  job.tx = tx;
  job.declared = expect;
  switch (length_case) {
    case DECLARED_WRONG:
      job.declared = expect + (tb::chance(rng, 50) ? tb::pick(rng, 1, 40) : -tb::pick(rng, 1, std::min(expect - 1, 40)));
      job.tx.resize(job.declared);
      for (int8_t& llr : job.tx) llr = draw_llr(style);
      break;
    case STREAM_SHORT: {
      const int beats = (expect + kLlrsPerBeat - 1) / kLlrsPerBeat - 1;
      job.tx.resize(std::max(1, beats * kLlrsPerBeat - tb::pick(rng, 0, kLlrsPerBeat - 1)));
      break;
    }
    case STREAM_LONG: {
      const int beats = (expect + kLlrsPerBeat - 1) / kLlrsPerBeat;
      while (int(job.tx.size()) < beats * kLlrsPerBeat + 1) job.tx.push_back(draw_llr(style));
      for (int i = tb::pick(rng, 0, 30); i > 0; --i) job.tx.push_back(draw_llr(style));
      break;
    }
    default:
      // Same beat count, one LLR fewer or more announced
      job.declared = expect % kLlrsPerBeat == 1 ? expect + 1 : expect - 1;
      break;
  }
  p.valid = false;
  return job;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
class Run {
 public:
  Run(tb::Bench<Vtb_rate_rec>& bench, const Options& options) : bench_(bench), options_(options) {}

  void queue(const Job& job) { pending_.push_back(job); }

  void finish() {
    first_ = 0;
    while (!pending_.empty() || !started_.empty()) step();
    last_ = bench_.cycle();
  }

  uint64_t cycles() const { return last_ - first_; }
  long jobs() const { return jobs_; }
  long beats() const { return beats_; }
  long length_errors() const { return length_errors_; }

 private:
  void step() {
    Vtb_rate_rec* top = bench_.operator->();

    bool offer_job = !pending_.empty();
    if (offer_job) {
      const Job& job = pending_.front();
      top->job_n = job.prof.n;
      top->job_m = job.prof.m;
      top->job_k = job.prof.n - job.prof.mrows;
      top->job_punct = job.punct;
      top->job_llrs = job.declared;
      top->job_new_data = job.new_data;
      top->job_erase = job.erase;
    }
    top->job_valid = offer_job;

    if (!tx_offered_ && !tx_.empty() && !tb::chance(rng, options_.gaps)) tx_offered_ = true;
    top->tx_valid = tx_offered_;
    if (tx_offered_) {
      top->tx_data = tx_.front().data;
      top->tx_last = tx_.front().last;
    }
    if (!old_offered_ && !old_.empty() && !tb::chance(rng, options_.gaps)) old_offered_ = true;
    top->old_valid = old_offered_;
    if (old_offered_) top->old_data = old_.front();

    top->llr_ready = !tb::chance(rng, options_.backpressure);
    top->wb_ready = !tb::chance(rng, options_.backpressure);
    top->done_ready = !tb::chance(rng, options_.backpressure);
    bench_.settle();

    if (top->llr_valid && top->llr_ready) take_beat(true, top->llr_data, top->llr_last);
    if (top->wb_valid && top->wb_ready) take_beat(false, top->wb_data, top->wb_last);
    if (top->done_valid && top->done_ready) take_done();
    if (offer_job && top->job_ready) {
      Job job = pending_.front();
      pending_.pop_front();
      if (first_ == 0) first_ = bench_.cycle();
      std::vector<uint64_t> words = pack(job.tx);
      for (size_t w = 0; w < words.size(); ++w) tx_.push_back({words[w], w + 1 == words.size()});
      if (!job.new_data && !job.erase) {
        std::vector<uint64_t> stored = pack(job.old);
        for (uint64_t word : stored) old_.push_back(word);
      }
      started_.push_back(job);
    }
    if (tx_offered_ && top->tx_ready) {
      tx_.pop_front();
      tx_offered_ = false;
    }
    if (old_offered_ && top->old_ready) {
      old_.pop_front();
      old_offered_ = false;
    }
    bench_.tick();
  }

  void take_beat(bool former, uint64_t data, bool last) {
    const char* port = former ? "former stream" : "write-back stream";
    Job* job = nullptr;
    for (Job& j : started_) {
      if ((former ? j.llr_seen : j.wb_seen) < j.beats) {
        job = &j;
        break;
      }
    }
    if (!job) tb::fail(test_name, std::string(port) + " beat without a job");
    int& seen = former ? job->llr_seen : job->wb_seen;
    if (last != (seen + 1 == job->beats))
      tb::fail(test_name, job->name() + ": " + port + " last flag on beat " + std::to_string(seen) + " of " +
                          std::to_string(job->beats));
    if (job->length_case == LENGTH_OK) {
      for (int byte = 0; byte < kLlrsPerBeat; ++byte) {
        const size_t at = size_t(seen) * kLlrsPerBeat + byte;
        const int got = int8_t(data >> (8 * byte));
        const int want = at < job->expected.size() ? job->expected[at] : 0;
        if (got != want) {
          char text[160];
          std::snprintf(text, sizeof text, ": %s LLR %zu is %d, expected %d (K.m %d, P.m %d)", port, at, got, want,
                        (job->prof.n - job->prof.mrows) * job->prof.m, job->punct * job->prof.m);
          tb::fail(test_name, job->name() + text);
        }
      }
    }
    ++seen;
    ++beats_;
  }

  void take_done() {
    Vtb_rate_rec* top = bench_.operator->();
    if (started_.empty()) tb::fail(test_name, "done without a job");
    const Job& job = started_.front();
    if (job.llr_seen != job.beats || job.wb_seen != job.beats)
      tb::fail(test_name, job.name() + ": done before every beat was taken");
    if (bool(top->done_length_error) != (job.length_case != LENGTH_OK))
      tb::fail(test_name, job.name() + ": length error flag " + std::to_string(top->done_length_error));
    if (job.length_case != LENGTH_OK) ++length_errors_;
    started_.pop_front();
    ++jobs_;
  }

  tb::Bench<Vtb_rate_rec>& bench_;
  Options options_;
  std::deque<Job> pending_;
  std::deque<Job> started_;
  std::deque<Beat> tx_;
  std::deque<uint64_t> old_;
  bool tx_offered_ = false;
  bool old_offered_ = false;
  uint64_t first_ = 0;
  uint64_t last_ = 0;
  long jobs_ = 0;
  long beats_ = 0;
  long length_errors_ = 0;
};

// Every puncturing count of a profile, alternating new data and retransmissions
void sweep(Run& run, int m, int n, int mrows) {
  const spb::Profile prof = make_profile(m, n, mrows);
  for (int punct = 0; punct < mrows; ++punct) {
    const bool new_data = punct % 3 == 0;
    run.queue(make_job(0, &prof, punct, new_data, punct % 5 == 4, LENGTH_OK, LLR_RANDOM));
  }
}

}  // namespace

int main(int argc, char** argv) {
  rng.seed(tb::seed_arg(argc, argv));
  test_name = tb::plusarg_text(argc, argv, "test", "rate_rec");
  Options options;
  options.jobs = int(tb::plusarg(argc, argv, "jobs", options.jobs));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", options.backpressure));
  options.gaps = int(tb::plusarg(argc, argv, "gaps", options.gaps));
  options.throughput = int(tb::plusarg(argc, argv, "throughput", 0));

  tb::Bench<Vtb_rate_rec> bench(argc, argv, test_name, 5000000);
  bench->job_valid = 0;
  bench->tx_valid = 0;
  bench->old_valid = 0;
  bench->llr_ready = 1;
  bench->wb_ready = 1;
  bench->done_ready = 1;
  bench.reset(4);

  if (options.throughput) {
    // Back to back at full rate, every gap alignment of both fields
    options.backpressure = 0;
    options.gaps = 0;
    Run run(bench, options);
    const spb::Profile large64 = make_profile(6, 682, 341);
    const spb::Profile large256 = make_profile(8, 512, 256);
    long jobs = 0;
    for (int punct = 0; punct < 12; ++punct) {
      run.queue(make_job(0, &large64, punct == 11 ? 340 : punct, punct % 2 == 0, false, LENGTH_OK, LLR_RANDOM));
      run.queue(make_job(1, &large256, punct == 11 ? 255 : punct, punct % 2 == 0, false, LENGTH_OK, LLR_RANDOM));
      jobs += 2;
    }
    run.finish();
    const double rate = double(run.beats()) / 2 / double(run.cycles());
    std::printf("rate_rec: %ld jobs, %ld output beats in %llu cycles, %.3f beats per cycle\n", jobs,
                run.beats() / 2, (unsigned long long)run.cycles(), rate);
    const long limit = run.beats() / 2 + 4 * jobs + 16;
    if (long(run.cycles()) > limit)
      tb::fail(test_name, "throughput: " + std::to_string(run.cycles()) + " cycles, limit " + std::to_string(limit));
    std::printf("PASS %s\n", test_name.c_str());
    return 0;
  }

  Run run(bench, options);

  // Every puncturing count, both fields, small and largest codes
  sweep(run, 6, 48, 24);
  sweep(run, 8, 40, 21);
  sweep(run, 6, 11, 10);
  {
    const spb::Profile large64 = make_profile(6, 682, 341);
    const spb::Profile large256 = make_profile(8, 512, 256);
    for (int punct : {0, 1, 2, 3, 5, 340}) run.queue(make_job(1, &large64, punct, true, false, LENGTH_OK, LLR_RANDOM));
    run.queue(make_job(1, nullptr, 340, false, false, LENGTH_OK, LLR_RANDOM));
    for (int punct : {0, 1, 255}) run.queue(make_job(2, &large256, punct, true, false, LENGTH_OK, LLR_RANDOM));
    run.queue(make_job(2, nullptr, 255, false, true, LENGTH_OK, LLR_RANDOM));
  }

  // Saturation over repeated retransmissions
  {
    const spb::Profile prof = make_profile(6, 60, 30);
    run.queue(make_job(3, &prof, 4, true, false, LENGTH_OK, LLR_STRONG));
    for (int i = 0; i < 6; ++i) run.queue(make_job(3, nullptr, tb::pick(rng, 0, 29), false, false, LENGTH_OK, LLR_STRONG));
  }

  // Length errors of every kind, new data and retransmissions
  for (int length_case = DECLARED_WRONG; length_case < LENGTH_CASES; ++length_case) {
    for (int m : {6, 8}) {
      const spb::Profile prof = make_profile(m, 37, 18);
      run.queue(make_job(0, &prof, tb::pick(rng, 0, 17), true, false, LENGTH_OK, LLR_RANDOM));
      run.queue(make_job(0, nullptr, -1, false, false, length_case, LLR_RANDOM));
      run.queue(make_job(0, &prof, -1, true, false, length_case, LLR_RANDOM));
    }
  }

  // Random mix over the processes
  for (int i = 0; i < options.jobs; ++i) {
    const int proc = tb::pick(rng, 0, kProcs - 1);
    const bool new_data = tb::chance(rng, 30);
    const bool erase = tb::chance(rng, 15);
    const int length_case = tb::chance(rng, 8) ? tb::pick(rng, DECLARED_WRONG, LENGTH_CASES - 1) : LENGTH_OK;
    const int style = tb::chance(rng, 30) ? LLR_STRONG : (tb::chance(rng, 20) ? LLR_SMALL : LLR_RANDOM);
    run.queue(make_job(proc, nullptr, -1, new_data, erase, length_case, style));
  }
  run.finish();

  std::printf("rate_rec: %ld jobs (%ld length errors), %ld beats, %llu cycles\n", run.jobs(), run.length_errors(),
              run.beats(), (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
