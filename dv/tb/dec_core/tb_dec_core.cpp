// =============================================================================
// tb_dec_core.cpp : decoder core testbench against the reference model
// =============================================================================
#if VM_COVERAGE
#include "spb_cov_dump.h"
#endif
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "Vtb_dec_core.h"
#include "svdpi.h"
#include "verilated.h"

#include "../../model/spb_model.h"

namespace {

// -----------------------------------------------------------------------------
// Constants of the package
// -----------------------------------------------------------------------------
constexpr int kSlots        = 2;
constexpr int kCopies       = 16;
constexpr int kEtabWords    = 384;
constexpr int kEtLatency    = 2;
constexpr int kStatusConv   = 0;
constexpr int kStatusFail   = 1;
constexpr int kStatusAbort  = 2;
constexpr int kStatusBad    = 3;
constexpr int kCauseNone    = 0;
constexpr int kCauseProfBad = 1;
constexpr int kCauseLength  = 3;
constexpr int kCauseSwAbort = 4;

// -----------------------------------------------------------------------------
// Packed structures, fields in declaration order (first field at the MSB)
// -----------------------------------------------------------------------------
struct Field {
  const char* name;
  int width;
};

const std::vector<Field> kJobFields = {
    {"seq", 16}, {"op", 1},      {"ring", 2},       {"tag", 16}, {"slot", 3},  {"copy", 4},
    {"gen", 8},  {"copy_ok", 1}, {"copy_cause", 4}, {"rv", 2},   {"harq", 4}, {"new_data", 1}};

const std::vector<Field> kHdrFields = {
    {"m", 4},       {"poly", 9},   {"n", 10},      {"mrows", 10},  {"nm", 6},     {"budget", 7},
    {"offset", 7},  {"iter", 6},   {"punct3", 10}, {"punct2", 10}, {"punct1", 10}, {"punct0", 10},
    {"edges", 12},  {"encodable", 1}};

const std::vector<Field> kDerFields = {{"layers", 10}, {"k", 10}};

class Packed {
 public:
  explicit Packed(const std::vector<Field>& fields) : fields_(fields) {
    for (const Field& f : fields_) total_ += f.width;
    words_.assign(size_t((total_ + 31) / 32), 0u);
  }

  void set(const std::string& name, uint64_t value) {
    int lsb = total_;
    for (const Field& f : fields_) {
      lsb -= f.width;
      if (name == f.name) {
        for (int b = 0; b < f.width; ++b) {
          const int bit = lsb + b;
          const uint32_t mask = 1u << (bit % 32);
          if ((value >> b) & 1) words_[size_t(bit / 32)] |= mask;
          else words_[size_t(bit / 32)] &= ~mask;
        }
        return;
      }
    }
    throw std::runtime_error("no field " + name);
  }

  uint64_t get(const std::string& name) const {
    int lsb = total_;
    for (const Field& f : fields_) {
      lsb -= f.width;
      if (name == f.name) {
        uint64_t value = 0;
        for (int b = 0; b < f.width; ++b) {
          const int bit = lsb + b;
          value |= uint64_t((words_[size_t(bit / 32)] >> (bit % 32)) & 1) << b;
        }
        return value;
      }
    }
    throw std::runtime_error("no field " + name);
  }

  void load(uint64_t value) {
    for (size_t w = 0; w < words_.size(); ++w) words_[w] = uint32_t(value >> (32 * w));
  }

  uint64_t value64() const {
    uint64_t v = 0;
    for (size_t w = 0; w < words_.size() && w < 2; ++w) v |= uint64_t(words_[w]) << (32 * w);
    return v;
  }

  const std::vector<uint32_t>& words() const { return words_; }

 private:
  std::vector<Field> fields_;
  int total_ = 0;
  std::vector<uint32_t> words_;
};

// -----------------------------------------------------------------------------
// Message unpacking
// -----------------------------------------------------------------------------
constexpr int kNmMax = 32;
constexpr int kMsgBits = kNmMax * 15 + 7;

spb::Msg unpack_msg(const svBitVecVal* v, int nm) {
  auto bit = [&](int i) { return (v[i / 32] >> (i % 32)) & 1u; };
  auto field = [&](int lsb, int width) {
    uint32_t x = 0;
    for (int b = 0; b < width; ++b) x |= bit(lsb + b) << b;
    return x;
  };
  spb::Msg msg;
  msg.comp = uint8_t(field(0, 7));
  msg.e.resize(size_t(nm));
  for (int k = 0; k < nm; ++k) {
    msg.e[size_t(k)].cost = uint8_t(field(7 + 15 * k, 7));
    msg.e[size_t(k)].sym = uint8_t(field(7 + 15 * k + 7, 8));
  }
  return msg;
}

}  // namespace

extern "C" void spb_tb_frame_start(int frame);
extern "C" void spb_tb_layer(int kind, const char* where, int seq);
uint64_t g_cycle = 0;

// Copy releases at the core's port, in the order they occur
struct ReleaseEvent {
  uint64_t cycle = 0;
  int copy = 0;
};
std::vector<ReleaseEvent> g_releases;
extern "C" void spb_tb_edge(int kind, int frame, int iter, int layer, int edge, int sym, const svBitVecVal* msg);

namespace {

// -----------------------------------------------------------------------------
// Profiles and expected results
// -----------------------------------------------------------------------------
struct Code {
  spb::Profile prof;
  spb::Derived der;
};

std::map<std::string, std::shared_ptr<Code>> g_codes;

std::shared_ptr<Code> code(const std::string& name) {
  auto it = g_codes.find(name);
  if (it != g_codes.end()) return it->second;
  auto c = std::make_shared<Code>();
  c->prof = spb::read_prof("dv/tests/cases/" + name + ".prof");
  c->der = spb::validate(c->prof);
  if (c->der.cause != spb::PROF_OK)
    throw std::runtime_error(name + ": profile fails validation, cause " + std::to_string(c->der.cause));
  g_codes[name] = c;
  return c;
}

enum LlrKind { LLR_CLEAN, LLR_NOISY, LLR_RANDOM, LLR_ZERO };

struct JobSpec {
  std::string code;
  int copy = 0;
  LlrKind kind = LLR_CLEAN;
  bool copy_ok = true;
  int copy_cause = kCauseNone;
  double snr_db = 3.0;
  int abort_at = -1;        // abort after this many LLR beats of the job
  bool abort_late = false;  // abort once the stream is in, while earlier jobs decode
  int abort_delay = 200;    // cycles from the end of the stream to a late abort
  bool llr_abort = false;   // end the stream with an abort beat
  int abort_on = -1;        // frame event that places the abort (kFrame*)
  int abort_offset = 0;     // cycles from the cycle after that event
  uint64_t abort_cycle = 0; // abort in this cycle of the run, when not 0
  std::vector<int8_t> llr;   // given LLRs in place of generated ones
};

struct Expect {
  int seq = 0;
  int status = 0;
  int iters = 0;
  int cause = 0;
  int info_bits = 0;
  std::vector<uint8_t> bits;
  std::string name;
};

struct Job {
  JobSpec spec;
  int seq = 0;
  std::vector<int8_t> llr;
  Expect expect;
  std::map<std::pair<int, int>, spb::TraceEdge> trace;   // (iteration, edge)
  std::vector<spb::Msg> channel;
};

// Per-edge comparison with the model trace, frame identifiers in staging order
struct EdgeCheck {
  std::vector<Job*> staged;
  Job* frame_job[8] = {};
  int mismatches = 0;
  bool enabled = false;
};

EdgeCheck g_edge;

// Layer timing per slot: issue, completion (every result in) and retirement
struct LayerTimes {
  std::deque<uint64_t> issued[2];
  std::deque<uint64_t> open[2];
  uint64_t n = 0, sum_retire = 0, max_retire = 0;
  uint64_t nc = 0, sum_complete = 0, max_complete = 0;
};
LayerTimes g_layers;

// Per-layer edge times: VN input accepted and C2V accepted for writing
struct EdgeTimes {
  std::map<std::tuple<int, int, int>, std::array<uint64_t, 4>> layer;   // min vn, max vn, min c2v, max c2v
  std::map<std::tuple<int, int, int>, uint64_t> vn_time;
  uint64_t edges = 0, sum_edge = 0;
  std::vector<std::array<uint64_t, 4>> done;
};
EdgeTimes g_times;

bool same_msg(const spb::Msg& a, const spb::Msg& b) {
  if (a.comp != b.comp || a.e.size() != b.e.size()) return false;
  for (size_t k = 0; k < a.e.size(); ++k)
    if (a.e[k].sym != b.e[k].sym || a.e[k].cost != b.e[k].cost) return false;
  return true;
}

std::string msg_text(const spb::Msg& m) {
  std::string s = "comp " + std::to_string(m.comp) + " [";
  for (size_t k = 0; k < m.e.size() && k < 6; ++k)
    s += " " + std::to_string(m.e[k].sym) + ":" + std::to_string(m.e[k].cost);
  return s + " ...]";
}

std::vector<int8_t> make_llr(const Code& c, LlrKind kind, double snr_db, std::mt19937& rng) {
  const int n = c.prof.n;
  const int m = c.prof.m;
  std::vector<int8_t> llr(size_t(n) * m, 0);
  if (kind == LLR_ZERO) return llr;
  if (kind == LLR_RANDOM) {
    std::uniform_int_distribution<int> d(-60, 60);
    for (auto& x : llr) x = int8_t(d(rng));
    return llr;
  }
  const int k = c.der.k;
  std::vector<uint8_t> info(size_t(k) * m);
  std::uniform_int_distribution<int> bit(0, 1);
  for (auto& b : info) b = uint8_t(bit(rng));
  std::vector<uint8_t> tx;
  std::vector<uint8_t> cw;
  if (!spb::encode(c.prof, c.der, info, 3, &tx, &cw))
    throw std::runtime_error(c.prof.name + ": profile is not encodable");
  if (kind == LLR_CLEAN) {
    for (size_t i = 0; i < cw.size(); ++i) llr[i] = cw[i] ? -24 : 24;
    return llr;
  }
  const double rate = double(k) / n;
  const double ebn0 = std::pow(10.0, snr_db / 10.0);
  const double sigma = std::sqrt(1.0 / (2.0 * rate * ebn0));
  std::normal_distribution<double> noise(0.0, sigma);
  for (size_t i = 0; i < cw.size(); ++i) {
    const double y = (cw[i] ? -1.0 : 1.0) + noise(rng);
    const double l = 2.0 * y / (sigma * sigma) * 4.0;
    llr[i] = int8_t(std::max(-127.0, std::min(127.0, std::round(l))));
  }
  return llr;
}

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* ctx, const std::string& test, uint32_t seed)
      : ctx_(ctx), top_(new Vtb_dec_core(ctx)), test_(test), rng_(seed) {}

  // Coverage is written before the final blocks, because the final blocks of
  // a hierarchical model free the shared units and their coverage counters.
  ~Bench() {
#if VM_COVERAGE
    spb_cov_write();
#endif
    top_->final();
  }

  void fail(const std::string& why) {
    if (!failed_) std::printf("FAIL %s: %s (cycle %llu)\n", test_.c_str(), why.c_str(), (unsigned long long)cycle_);
    failed_ = true;
  }

  bool failed() const { return failed_; }

  // Options
  int res_ready_pct = 100;
  int bits_ready_pct = 100;
  int llr_valid_pct = 100;
  int et_ready_pct = 100;
  bool one_port_per_copy = true;
  uint64_t watchdog = 2000000;
  uint64_t stop_at = 0;     // leave the run at this cycle, as a reset would
  bool debug_ = false;

  void add(const JobSpec& spec) {
    for (const Job& other : jobs_)
      if (other.spec.copy_ok && spec.copy_ok && other.spec.copy == spec.copy && other.spec.code != spec.code)
        throw std::runtime_error("copy " + std::to_string(spec.copy) + " holds two codes");
    Job j;
    j.spec = spec;
    j.seq = int(jobs_.size()) + 100;
    auto c = code(spec.code);
    j.expect.seq = j.seq;
    j.expect.name = spec.code;
    if (!spec.copy_ok) {
      j.expect.status = kStatusBad;
      j.expect.cause = spec.copy_cause;
    } else {
      j.llr = spec.llr.empty() ? make_llr(*c, spec.kind, spec.snr_db, rng_) : spec.llr;
      if (spec.abort_at >= 0 || spec.abort_late || spec.abort_on >= 0 || spec.abort_cycle != 0) {
        j.expect.status = kStatusAbort;
        j.expect.cause = kCauseSwAbort;
      } else if (spec.llr_abort) {
        j.expect.status = kStatusAbort;
        j.expect.cause = kCauseLength;
      } else {
        spb::DecodeHooks hooks;
        Job* jp = &j;
        hooks.edge = [jp](const spb::TraceEdge& t) { jp->trace[{t.iter, t.edge}] = t; };
        spb::DecodeResult r = spb::decode(c->prof, c->der, j.llr, &hooks);
        const spb::EngineCfg cfg = spb::engine_cfg(c->prof);
        for (int v = 0; v < c->prof.n; ++v) j.channel.push_back(spb::former(&j.llr[size_t(v) * c->prof.m], cfg));
        j.expect.status = r.status;
        j.expect.iters = r.iters;
        j.expect.cause = kCauseNone;
        j.expect.info_bits = int(r.info_bits.size());
        j.expect.bits = r.info_bits;
      }
    }
    if (j.expect.status == kStatusConv) converged_++;
    if (j.expect.status == kStatusFail) failed_frames_++;
    jobs_.push_back(j);
  }

  void arm_edge_check() {
    g_edge.staged.clear();
    for (Job& j : jobs_)
      if (j.spec.copy_ok) g_edge.staged.push_back(&j);
    g_edge.enabled = true;
  }

  // Returns the cycle count of the run
  uint64_t run() {
    reset();
    run_start_ = cycle_;
    size_t next_job = 0;
    size_t next_result = 0;
    size_t llr_job = 0;       // job whose stream is being sent
    size_t llr_beat = 0;
    std::vector<size_t>& stream_order = stream_order_;
    stream_order.clear();
    for (size_t i = 0; i < jobs_.size(); ++i)
      if (jobs_[i].spec.copy_ok) stream_order.push_back(i);
    size_t bits_beat = 0;
    bool in_bits = false;
    std::vector<uint64_t> bit_words;
    std::deque<std::pair<uint64_t, int>>& late_aborts = late_aborts_;
    late_aborts.clear();
    low_events_.clear();
    driven_aborts_.clear();
    event_armed_.assign(jobs_.size(), false);
    for (const Job& j : jobs_)
      if (j.spec.abort_cycle != 0) schedule_abort(run_start_ + j.spec.abort_cycle, j.seq);

    while (next_result < jobs_.size() && !failed_) {
      if (stop_at && cycle_ >= stop_at) return cycle_;
      if (cycle_ > watchdog) {
        fail("watchdog: " + std::to_string(next_result) + " of " + std::to_string(jobs_.size()) + " results");
        break;
      }

      // ---- inputs for this cycle
      top_->clk = 0;

      // Job
      if (next_job < jobs_.size()) {
        const Job& j = jobs_[next_job];
        auto c = code(j.spec.code);
        Packed job(kJobFields);
        job.set("seq", uint64_t(j.seq));
        job.set("tag", uint64_t(j.seq * 7) & 0xFFFF);
        job.set("slot", uint64_t(j.spec.copy >> 1));
        job.set("copy", uint64_t(j.spec.copy));
        job.set("gen", 3);
        job.set("copy_ok", j.spec.copy_ok);
        job.set("copy_cause", uint64_t(j.spec.copy_cause));
        Packed hdr(kHdrFields);
        hdr.set("m", uint64_t(c->prof.m));
        hdr.set("poly", uint64_t(c->prof.poly));
        hdr.set("n", uint64_t(c->prof.n));
        hdr.set("mrows", uint64_t(c->prof.mrows));
        hdr.set("nm", uint64_t(c->prof.nm));
        hdr.set("budget", uint64_t(c->prof.budget));
        hdr.set("offset", uint64_t(c->prof.offset));
        hdr.set("iter", uint64_t(c->prof.iter_limit));
        hdr.set("punct0", uint64_t(c->prof.punct[0]));
        hdr.set("punct1", uint64_t(c->prof.punct[1]));
        hdr.set("punct2", uint64_t(c->prof.punct[2]));
        hdr.set("punct3", uint64_t(c->prof.punct[3]));
        hdr.set("edges", uint64_t(c->prof.edges));
        hdr.set("encodable", c->prof.encodable);
        Packed der(kDerFields);
        der.set("layers", uint64_t(c->der.layers));
        der.set("k", uint64_t(c->der.k));
        top_->job_valid = 1;
        top_->job = job.value64();
        for (size_t w = 0; w < hdr.words().size(); ++w) top_->job_hdr[w] = hdr.words()[w];
        top_->job_der = uint32_t(der.value64());
      } else {
        top_->job_valid = 0;
      }

      // LLR stream
      bool llr_on = false;
      if (llr_job < stream_order.size() && llr_job < next_job) {
        const Job& j = jobs_[stream_order[llr_job]];
        const size_t beats = (j.llr.size() + 7) / 8;
        if (llr_hold_ || pct(llr_valid_pct)) {
          uint64_t data = 0;
          for (int i = 0; i < 8; ++i) {
            const size_t at = llr_beat * 8 + size_t(i);
            if (at < j.llr.size()) data |= uint64_t(uint8_t(j.llr[at])) << (8 * i);
          }
          const bool abort_beat = j.spec.llr_abort && llr_beat == beats / 2;
          top_->llr_valid = 1;
          top_->llr_data = data;
          top_->llr_last = (llr_beat + 1 == beats) || abort_beat;
          top_->llr_abort = abort_beat;
          top_->llr_cause = kCauseLength;
          llr_on = true;
        }
      }
      if (!llr_on) {
        top_->llr_valid = 0;
        top_->llr_last = 0;
        top_->llr_abort = 0;
      }

      // Aborts
      top_->abort_valid = 0;
      drive_abort();

      // Edge-table ports
      drive_et();

      // Output
      top_->res_ready = pct(res_ready_pct);
      top_->bits_ready = pct(bits_ready_pct);

      top_->eval();

      // Frame events of the low phase, and an abort they place on this edge
      for (const auto& e : std::exchange(low_events_, {}))
        if (before_edge) before_edge(e.first, e.second);
      if (!top_->abort_valid && drive_abort()) top_->eval();

      // ---- handshakes seen at this edge
      const bool job_fire = top_->job_valid && top_->job_ready;
      const bool llr_fire = top_->llr_valid && top_->llr_ready;
      const bool res_fire = top_->res_valid && top_->res_ready;
      const bool bits_fire = top_->bits_valid && top_->bits_ready;
      sample_et();
      if (top_->rel_valid) release(top_->rel_copy);

      // Every accepted job holds a reference, also one on a bad or
      // uncommitted profile, until its result leaves the core
      if (job_fire) {
        const Job& j = jobs_[next_job];
        refcount_[j.spec.copy]++;
        accepted_copy_.push_back(j.spec.copy);
        next_job++;
      }

      llr_hold_ = top_->llr_valid && !top_->llr_ready;
      if (llr_fire) {
        const Job& j = jobs_[stream_order[llr_job]];
        const size_t beats = (j.llr.size() + 7) / 8;
        if (j.spec.abort_at >= 0 && llr_beat == size_t(j.spec.abort_at))
          schedule_abort(cycle_ + 1, j.seq);
        if (top_->llr_last || top_->llr_abort) {
          on_input_done(llr_job, cycle_);
          if (j.spec.abort_late) schedule_abort(cycle_ + uint64_t(j.spec.abort_delay), j.seq);
          llr_job++;
          llr_beat = 0;
        } else {
          llr_beat++;
          if (llr_beat >= beats) fail("LLR stream of job " + std::to_string(j.seq) + " overran");
        }
      }

      if (res_fire) {
        if (in_bits) fail("result header while info bits are due");
        check_result(jobs_[next_result].expect);
        result_cycle_.push_back(cycle_);
        const Expect& e = jobs_[next_result].expect;
        if (e.info_bits > 0) {
          in_bits = true;
          bits_beat = 0;
          bit_words.clear();
        } else {
          next_result++;
        }
      }
      if (bits_fire) {
        if (!in_bits) {
          fail("info bits without a result header");
        } else {
          const Expect& e = jobs_[next_result].expect;
          const size_t beats = size_t((e.info_bits + 63) / 64);
          bit_words.push_back(top_->bits_data);
          const bool last = bits_beat + 1 == beats;
          if (bool(top_->bits_last) != last) fail("bits_last on beat " + std::to_string(bits_beat));
          bits_beat++;
          if (last) {
            check_bits(e, bit_words);
            in_bits = false;
            next_result++;
          }
        }
      }

      if (debug_ && (cycle_ % 5000 == 0 || job_fire || (llr_fire && (top_->llr_last || top_->llr_abort)) || res_fire))
        std::printf("[%llu] jobs %zu llr_job %zu beat %zu results %zu et %llu job_ready %d llr_ready %d\n",
                    (unsigned long long)cycle_, next_job, llr_job, llr_beat, next_result,
                    (unsigned long long)et_requests_, int(top_->job_ready), int(top_->llr_ready));

      top_->clk = 1;
      top_->eval();
      cycle_++;
      g_cycle = cycle_;
      ctx_->timeInc(1);
    }

    // Drain: every reference released, no request outstanding
    for (int i = 0; i < 50 && !failed_; ++i) step_idle();
    for (int c = 0; c < kCopies; ++c)
      if (refcount_[c] != 0) fail("copy " + std::to_string(c) + " still holds " + std::to_string(refcount_[c]) + " references");
    return cycle_;
  }

  // A reset drops every job in the core with its references and the
  // edge-table reads in flight. The next run sends the job list again.
  void forget_run() {
    for (int c = 0; c < kCopies; ++c) refcount_[c] = 0;
    for (int s = 0; s < kSlots; ++s) et_pend_[s].clear();
    accepted_copy_.clear();
    result_cycle_.clear();
    llr_hold_ = false;
  }

  std::function<void(size_t, uint64_t)> on_input_done = [](size_t, uint64_t) {};

  // A frame event of the job at this place of the stream order, seen at the
  // clock edge that ends the current cycle
  void frame_event(int kind, size_t stream_index) {
    if (stream_index >= stream_order_.size()) return;
    const size_t i = stream_order_[stream_index];
    if (before_edge) low_events_.push_back({kind, i});
    const Job& j = jobs_[i];
    if (j.spec.abort_on != kind || event_armed_[i]) return;
    event_armed_[i] = true;
    schedule_abort(cycle_ + 1 + uint64_t(j.spec.abort_offset), j.seq);
  }

  // Called once the inputs of a cycle are set, for each frame event seen
  // since the previous call; an abort it places in this cycle is driven
  std::function<void(int, size_t)> before_edge;

  // Software abort of a job in this many cycles from the current one
  void abort_in(size_t index, uint64_t cycles) { schedule_abort(cycle_ + cycles, jobs_[index].seq); }

  // Cycle in which the software abort of a job was driven
  uint64_t abort_driven(size_t index) const {
    for (const auto& a : driven_aborts_)
      if (a.second == jobs_[index].seq) return a.first;
    return ~0ull;
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t run_start() const { return run_start_; }
  const std::vector<Job>& jobs() const { return jobs_; }

  // The job completes as aborted by software
  void expect_abort(size_t index) {
    Expect& e = jobs_[index].expect;
    e.status = kStatusAbort;
    e.cause = kCauseSwAbort;
    e.iters = 0;
    e.info_bits = 0;
    e.bits.clear();
  }

  const std::vector<uint64_t>& result_cycles() const { return result_cycle_; }
  uint64_t et_stall_cycles() const { return et_stall_; }
  uint64_t et_requests() const { return et_requests_; }
  int converged() const { return converged_; }
  int failed_frames() const { return failed_frames_; }

 private:
  bool pct(int p) { return p >= 100 || int(rng_() % 100) < p; }

  // Drives the first abort due by this cycle; false when none is due
  bool drive_abort() {
    if (late_aborts_.empty() || late_aborts_.front().first > cycle_) return false;
    top_->abort_valid = 1;
    top_->abort_seq = uint16_t(late_aborts_.front().second);
    driven_aborts_.push_back({cycle_, late_aborts_.front().second});
    late_aborts_.pop_front();
    return true;
  }

  void schedule_abort(uint64_t at, int seq) {
    auto it = late_aborts_.begin();
    while (it != late_aborts_.end() && it->first <= at) ++it;
    late_aborts_.insert(it, {at, seq});
  }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->job_valid = 0;
    top_->llr_valid = 0;
    top_->abort_valid = 0;
    top_->et_req_ready = 0;
    top_->et_rsp_valid = 0;
    top_->res_ready = 0;
    top_->bits_ready = 0;
    for (int i = 0; i < 4; ++i) {
      top_->clk = !top_->clk;
      top_->eval();
    }
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  void step_idle() {
    top_->clk = 0;
    top_->job_valid = 0;
    top_->llr_valid = 0;
    top_->abort_valid = 0;
    drive_et();
    top_->eval();
    sample_et();
    if (top_->rel_valid) release(top_->rel_copy);
    if (top_->res_valid) fail("result beyond the job list");
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  void release(int copy) {
    g_releases.push_back({cycle_, copy});
    if (refcount_[copy] <= 0) fail("release of copy " + std::to_string(copy) + " without a reference");
    refcount_[copy]--;
  }

  // Copy images are served from the model's validation result
  const spb::Derived* image_of(int copy) {
    for (const Job& j : jobs_)
      if (j.spec.copy_ok && j.spec.copy == copy) return &code(j.spec.code)->der;
    return nullptr;
  }

  void drive_et() {
    // Responses due at this edge
    uint32_t valid = 0;
    for (int s = 0; s < kSlots; ++s) {
      if (!et_pend_[s].empty() && et_pend_[s].front().due == cycle_) {
        valid |= 1u << s;
        const auto& p = et_pend_[s].front();
        for (int w = 0; w < 8; ++w) top_->et_rsp_data[size_t(8 * s + w)] = p.data[size_t(w)];
      }
    }
    top_->et_rsp_valid = valid;

    // Ready: one access per copy and cycle when both slots read one copy
    uint32_t ready = 0;
    const int copy0 = top_->et_req_copy & 0xF;
    const int copy1 = (top_->et_req_copy >> 4) & 0xF;
    for (int s = 0; s < kSlots; ++s)
      if (pct(et_ready_pct)) ready |= 1u << s;
    if (one_port_per_copy && (top_->et_req_valid & 3) == 3 && copy0 == copy1 && (ready & 3) == 3) {
      ready &= ~(1u << et_turn_);
      et_turn_ ^= 1;
    }
    top_->et_req_ready = ready;
  }

  void sample_et() {
    for (int s = 0; s < kSlots; ++s) {
      if ((top_->et_rsp_valid >> s) & 1) et_pend_[s].pop_front();
      const bool valid = (top_->et_req_valid >> s) & 1;
      const bool ready = (top_->et_req_ready >> s) & 1;
      if (valid && !ready) et_stall_++;
      if (valid && ready) {
        et_requests_++;
        const int copy = (top_->et_req_copy >> (4 * s)) & 0xF;
        const int addr = (top_->et_req_addr >> (9 * s)) & 0x1FF;
        if (refcount_[copy] <= 0) fail("edge-table read of copy " + std::to_string(copy) + " without a reference");
        const spb::Derived* der = image_of(copy);
        Pending p;
        p.due = cycle_ + kEtLatency;
        if (der && addr < kEtabWords) {
          for (int w = 0; w < 8; ++w) p.data[size_t(w)] = der->image[size_t(addr)][size_t(w)];
        } else {
          fail("edge-table read of copy " + std::to_string(copy) + " word " + std::to_string(addr));
        }
        et_pend_[s].push_back(p);
      }
    }
  }

  void check_result(const Expect& e) {
    Packed job(kJobFields);
    job.load(top_->res_job);
    const int seq = int(job.get("seq"));
    const std::string who = "job " + std::to_string(e.seq) + " (" + e.name + ")";
    if (seq != e.seq) {
      fail("result order: got seq " + std::to_string(seq) + ", expected " + std::to_string(e.seq));
      return;
    }
    if (int(top_->res_status) != e.status || int(top_->res_cause) != e.cause)
      fail(who + ": status " + std::to_string(top_->res_status) + " cause " + std::to_string(top_->res_cause) +
           ", expected " + std::to_string(e.status) + " cause " + std::to_string(e.cause));
    if (int(top_->res_iters) != e.iters)
      fail(who + ": iterations " + std::to_string(top_->res_iters) + ", expected " + std::to_string(e.iters));
    if (int(top_->res_info_bits) != e.info_bits)
      fail(who + ": info bits " + std::to_string(top_->res_info_bits) + ", expected " + std::to_string(e.info_bits));
  }

  void check_bits(const Expect& e, const std::vector<uint64_t>& words) {
    for (int b = 0; b < int(words.size()) * 64; ++b) {
      const int got = int((words[size_t(b / 64)] >> (b % 64)) & 1);
      const int want = b < e.info_bits ? e.bits[size_t(b)] : 0;
      if (got != want) {
        fail("job " + std::to_string(e.seq) + " (" + e.name + "): info bit " + std::to_string(b) + " is " +
             std::to_string(got) + ", expected " + std::to_string(want));
        return;
      }
    }
  }

  struct Pending {
    uint64_t due = 0;
    std::array<uint32_t, 8> data{};
  };

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_dec_core> top_;
  std::string test_;
  std::mt19937 rng_;
  std::vector<Job> jobs_;
  std::vector<size_t> stream_order_;
  uint64_t run_start_ = 0;
  std::deque<std::pair<uint64_t, int>> late_aborts_;
  std::vector<std::pair<uint64_t, int>> driven_aborts_;
  std::vector<std::pair<int, size_t>> low_events_;
  std::vector<bool> event_armed_;
  std::deque<Pending> et_pend_[kSlots];
  int refcount_[kCopies] = {};
  std::vector<int> accepted_copy_;
  std::vector<uint64_t> result_cycle_;
  uint64_t cycle_ = 0;
  uint64_t et_stall_ = 0;
  uint64_t et_requests_ = 0;
  int et_turn_ = 0;
  bool llr_hold_ = false;
  bool failed_ = false;
  int converged_ = 0;
  int failed_frames_ = 0;
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
std::string plusarg(const char* name, const std::string& fallback) {
  const char* v = Verilated::commandArgsPlusMatch(name);
  std::string s = v ? v : "";
  const std::string key = std::string("+") + name;
  if (s.rfind(key, 0) != 0) return fallback;
  s = s.substr(key.size());
  if (!s.empty() && s[0] == '=') s = s.substr(1);
  return s;
}

double average_interval(const std::vector<uint64_t>& t, size_t skip) {
  if (t.size() < skip + 2) return 0.0;
  return double(t.back() - t[skip]) / double(t.size() - 1 - skip);
}

#include "tb_dec_core_directed.h"

int run_test(VerilatedContext* ctx, const std::string& test, uint32_t seed) {
  Bench b(ctx, test, seed);
  b.debug_ = plusarg("debug", "0") != "0";
  b.watchdog = std::stoull(plusarg("watchdog", "2000000"));
  std::mt19937 pick(seed);
  auto kind = [&](int i) { return LlrKind(i % 3); };
  std::string note;

  if (test == "sched_small64") {
    for (int i = 0; i < 12; ++i) b.add({"small64", 2, kind(i)});
  } else if (test == "sched_fields") {
    const char* codes[] = {"small64", "small256", "short256", "rate56", "testcode", "small256"};
    for (int i = 0; i < 12; ++i) b.add({codes[i % 6], 2 + (i % 6), kind(i / 2)});
  } else if (test == "sched_r5") {
    for (int i = 0; i < 6; ++i) b.add({"irregular_r5", 4, kind(i)});
    b.add({"small64", 2, LLR_NOISY});
  } else if (test == "sched_r6") {
    // Two- and three-page-range frames between one-page frames
    b.add({"small64", 2, LLR_CLEAN});
    b.add({"gf64_n682_nm32", 4, LLR_NOISY});
    b.add({"small64", 2, LLR_RANDOM});
    b.add({"gf64_n682_w4", 6, LLR_CLEAN});
    b.add({"small64", 2, LLR_NOISY});
    b.add({"gf64_n682_nm32", 4, LLR_CLEAN});
    b.add({"small64", 2, LLR_CLEAN});
  } else if (test == "sched_gf256") {
    b.add({"gf256_n512", 8, LLR_NOISY});
    b.add({"testcode", 2, LLR_NOISY});
    b.add({"gf256_n512", 8, LLR_CLEAN});
    b.add({"small256", 3, LLR_RANDOM});
  } else if (test == "sched_backpressure") {
    b.res_ready_pct = 40;
    b.bits_ready_pct = 30;
    b.llr_valid_pct = 60;
    b.et_ready_pct = 70;
    const char* codes[] = {"small64", "small256", "testcode", "short256"};
    for (int i = 0; i < 16; ++i) {
      const int c = int(pick() % 4);
      b.add({codes[c], 2 + c, LlrKind(pick() % 4)});
    }
  } else if (test == "sched_et_backpressure") {
    // Frames that converge early end while edge words and links are still in
    // flight on a slow edge-table port
    b.et_ready_pct = 35;
    const char* codes[] = {"small64", "short256", "small256", "irregular_r5"};
    for (int i = 0; i < 16; ++i) {
      const int c = int(pick() % 4);
      b.add({codes[c], 2 + c, (i % 4) ? LLR_CLEAN : LLR_NOISY});
    }
  } else if (test == "sched_abort") {
    b.add({"testcode", 2, LLR_RANDOM});
    JobSpec late{"small64", 3, LLR_NOISY};
    late.abort_late = true;
    b.add(late);
    JobSpec early{"testcode", 2, LLR_NOISY};
    early.abort_at = 20;
    b.add(early);
    JobSpec bad{"small64", 5, LLR_CLEAN, false, kCauseProfBad};
    b.add(bad);
    JobSpec cut{"small256", 7, LLR_CLEAN};
    cut.llr_abort = true;
    b.add(cut);
    b.add({"small64", 3, LLR_CLEAN});
    // Aborted while it decodes, with frames of both slots around it
    JobSpec mid{"testcode", 2, LLR_RANDOM};
    mid.abort_late = true;
    mid.abort_delay = 1500;
    b.add(mid);
    b.add({"small64", 3, LLR_NOISY});
    b.add({"testcode", 2, LLR_CLEAN});
  } else if (test == "sched_bad_profile") {
    for (int i = 0; i < 10; ++i) {
      if (i % 3 == 1) b.add({"small64", 5, LLR_CLEAN, false, 1 + int(pick() % 2)});
      else b.add({"small64", 2, kind(i)});
    }
  } else if (test == "sched_throughput") {
    // Random LLRs never converge, so every frame runs all 10 iterations
    for (int i = 0; i < 12; ++i) b.add({"testcode", 2 + (i % 2), LLR_RANDOM});
  } else if (test == "sched_r9") {
    const std::string mode = plusarg("copies", "one");
    const int other = mode == "one" ? 6 : 7;
    b.one_port_per_copy = true;
    // Two frames of a weight-4 code must fit beside each other, so the small
    // hazard code stands in for the full-length weight-4 code (27 pages).
    for (int i = 0; i < 8; ++i) b.add({"irregular_r5", (i % 2) ? other : 6, LLR_RANDOM});
    note = "copies " + mode;
  } else if (directed_setup(test, b, seed)) {
  } else {
    std::printf("FAIL %s: unknown test\n", test.c_str());
    return 1;
  }

  if (plusarg("edges", "0") != "0") b.arm_edge_check();
  b.llr_valid_pct = std::stoi(plusarg("llr_pct", std::to_string(b.llr_valid_pct)));
  b.res_ready_pct = std::stoi(plusarg("res_pct", std::to_string(b.res_ready_pct)));
  b.bits_ready_pct = std::stoi(plusarg("bits_pct", std::to_string(b.bits_ready_pct)));
  b.et_ready_pct = std::stoi(plusarg("et_pct", std::to_string(b.et_ready_pct)));
  b.on_input_done = [](size_t job, uint64_t cycle) { probe_set(g_probe.input_done, int(job), cycle); };

  // Resets in mid-run, each followed by the whole job list again
  const std::string reset_at = plusarg("reset_at", "");
  for (size_t at = 0; at < reset_at.size();) {
    size_t end = reset_at.find(',', at);
    if (end == std::string::npos) end = reset_at.size();
    const uint64_t offset = std::stoull(reset_at.substr(at, end - at));
    at = end + 1;
    b.stop_at = g_cycle + offset;
    b.run();
    if (b.failed()) return 1;
    std::printf("%s: reset %llu cycles into the run, %zu results out\n", test.c_str(), (unsigned long long)offset,
                b.result_cycles().size());
    b.forget_run();
    g_probe = Probes();
    g_releases.clear();
  }
  b.stop_at = 0;

  if (test == "core_stage_abort_sweep") {
    if (!run_abort_sweep(test, b)) return 1;
    std::printf("PASS %s\n", test.c_str());
    return 0;
  }

  const uint64_t cycles = b.run();
  if (b.failed()) return 1;
  if (g_edge.mismatches != 0) {
    std::printf("FAIL %s: %d edge values differ from the model\n", test.c_str(), g_edge.mismatches);
    return 1;
  }

  std::printf("%s: %llu cycles, %d converged, %d failed frames expected\n", test.c_str(),
              (unsigned long long)cycles, b.converged(), b.failed_frames());
  if (!directed_check(test, b)) return 1;
  if (test == "sched_throughput") {
    // The two slots finish their frames in pairs about 600 cycles apart, so the
    // average starts where it spans whole pairs and not a pair and a half.
    const size_t results = b.result_cycles().size();
    const size_t skip = results > 3 ? 2 + (results - 3) % 2 : 2;
    const double avg = average_interval(b.result_cycles(), skip);
    std::printf("%s: %.1f cycles per codeword over results %zu to %zu (target 3600)\n", test.c_str(), avg, skip,
                results - 1);

    // Frame timeline at the check node array
    const std::vector<uint64_t>& out = b.result_cycles();
    double span = 0, turn = 0, tail = 0;
    int counted = 0;
    for (size_t i = 2; i + 2 < out.size(); ++i) {
      const uint64_t first = probe_get(g_probe.first_edge, int(i));
      const uint64_t last = probe_get(g_probe.last_edge, int(i));
      const uint64_t next = probe_get(g_probe.first_edge, int(i + 2));
      if (first == kNever || last == kNever || next == kNever) {
        std::printf("FAIL %s: no edges seen for job %zu or %zu\n", test.c_str(), i, i + 2);
        return 1;
      }
      span += double(last - first);
      turn += double(next - last);
      tail += double(out[i] - last);
      counted++;
    }
    if (counted > 0)
      std::printf("%s: per frame %.1f cycles from first to last edge, %.1f from its last edge to the first edge of the "
                  "frame two jobs on, %.1f from its last edge to its result\n",
                  test.c_str(), span / counted, turn / counted, tail / counted);
    if (avg > 3600.0) {
      std::printf("FAIL %s: %.1f cycles per codeword exceeds 3600\n", test.c_str(), avg);
      return 1;
    }
  }
  if (test == "sched_r9") {
    std::printf("%s: %s, %llu cycles, edge-table stall %llu of %llu requests, %.1f cycles per frame\n",
                test.c_str(), note.c_str(), (unsigned long long)cycles, (unsigned long long)b.et_stall_cycles(),
                (unsigned long long)b.et_requests(), average_interval(b.result_cycles(), 0));
  }
  if (g_layers.n && g_layers.nc)
    std::printf("%s: layer issue to last result %.1f cycles on average (%llu at most), to retirement %.1f (%llu at most), %llu layers\n",
                test.c_str(), double(g_layers.sum_complete) / double(g_layers.nc), (unsigned long long)g_layers.max_complete,
                double(g_layers.sum_retire) / double(g_layers.n), (unsigned long long)g_layers.max_retire,
                (unsigned long long)g_layers.n);
  const int latency_limit = std::stoi(plusarg("latency_limit", "0"));
  if (latency_limit > 0 && g_layers.max_complete >= uint64_t(latency_limit)) {
    std::printf("FAIL %s: a layer took %llu cycles from issue to its last result, limit %d\n", test.c_str(),
                (unsigned long long)g_layers.max_complete, latency_limit);
    return 1;
  }
  if (g_times.edges && plusarg("times", "0") != "0") {
    double spread = 0, span = 0;
    int n = 0;
    for (auto& kv : g_times.layer) g_times.done.push_back(kv.second);
    for (const auto& a : g_times.done) {
      if (a[3] == 0) continue;
      spread += double(a[1] - a[0]);
      span += double(a[3] - a[0]);
      n++;
    }
    std::printf("%s: VN input spread %.1f, first VN input to last C2V %.1f, VN input to C2V per edge %.1f cycles\n",
                test.c_str(), spread / n, span / n, double(g_times.sum_edge) / double(g_times.edges));
  }
  std::printf("PASS %s\n", test.c_str());
  return 0;
}

}  // namespace

extern "C" void spb_tb_frame_start(int frame) {
  if (!g_edge.enabled) return;
  static size_t next = 0;
  if (next < g_edge.staged.size()) g_edge.frame_job[frame] = g_edge.staged[next++];
}

extern "C" void spb_tb_edge(int kind, int frame, int iter, int layer, int edge, int sym, const svBitVecVal* msg) {
  if (kind == 0 || kind == 1) {
    auto key = std::make_tuple(frame, iter, layer);
    auto it = g_times.layer.find(key);
    if (it == g_times.layer.end()) it = g_times.layer.emplace(key, std::array<uint64_t, 4>{~0ull, 0, ~0ull, 0}).first;
    auto& a = it->second;
    if (a[0] != ~0ull && g_cycle > a[0] + 3000) {
      // frame identifier reused by a later job: keep the finished layer apart
      g_times.done.push_back(a);
      a = {~0ull, 0, ~0ull, 0};
    }
    if (kind == 0) {
      a[0] = std::min(a[0], g_cycle);
      a[1] = std::max(a[1], g_cycle);
      g_times.vn_time[std::make_tuple(frame, iter, edge)] = g_cycle;
    } else {
      a[2] = std::min(a[2], g_cycle);
      a[3] = std::max(a[3], g_cycle);
      auto v = g_times.vn_time.find(std::make_tuple(frame, iter, edge));
      if (v != g_times.vn_time.end()) {
        g_times.edges++;
        g_times.sum_edge += g_cycle - v->second;
      }
    }
  }
  if (!g_edge.enabled || g_edge.mismatches > 5) return;
  Job* j = g_edge.frame_job[frame];
  if (!j) return;
  auto it = j->trace.find({iter + 1, edge});
  if (it == j->trace.end()) return;   // squashed layer or aborted frame
  const spb::TraceEdge& t = it->second;
  const int nm = code(j->spec.code)->prof.nm;
  const char* what[] = {"channel", "C2V", "decision", "U at decision"};
  bool bad = false;
  std::string got, want;
  if (kind == 0) {
    spb::Msg m = unpack_msg(msg, nm);
    bad = !same_msg(m, j->channel[size_t(t.col)]);
    got = msg_text(m);
    want = msg_text(j->channel[size_t(t.col)]);
  } else if (kind == 1) {
    spb::Msg m = unpack_msg(msg, nm);
    bad = !same_msg(m, t.c2v);
    got = msg_text(m);
    want = msg_text(t.c2v);
  } else if (kind == 3) {
    spb::Msg m = unpack_msg(msg, nm);
    bad = !same_msg(m, t.u);
    got = msg_text(m);
    want = msg_text(t.u);
  } else {
    bad = sym != t.decision;
    got = std::to_string(sym);
    want = std::to_string(t.decision);
  }
  if (bad) {
    g_edge.mismatches++;
    std::printf("EDGE job %d (%s) iter %d layer %d edge %d col %d: %s %s, model %s\n", j->seq, j->spec.code.c_str(),
                iter + 1, layer, edge, t.col, what[kind], got.c_str(), want.c_str());
  }
}


extern "C" void spb_tb_layer(int kind, const char* where, int seq) {
  (void)seq;
  const int slot = std::strstr(where, "g_slot[1]") ? 1 : 0;
  if (kind == 0) {
    g_layers.issued[slot].push_back(g_cycle);
    g_layers.open[slot].push_back(g_cycle);
  } else if (kind == 1) {
    // Layers of a slot complete nearly in order; take the oldest open one
    if (g_layers.open[slot].empty()) return;
    const uint64_t lat = g_cycle - g_layers.open[slot].front();
    g_layers.open[slot].pop_front();
    g_layers.nc++;
    g_layers.sum_complete += lat;
    g_layers.max_complete = std::max(g_layers.max_complete, lat);
  } else {
    if (g_layers.issued[slot].empty()) return;
    const uint64_t lat = g_cycle - g_layers.issued[slot].front();
    g_layers.issued[slot].pop_front();
    g_layers.n++;
    g_layers.sum_retire += lat;
    g_layers.max_retire = std::max(g_layers.max_retire, lat);
  }
}

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  const std::string test = plusarg("test", "");
  const uint32_t seed = uint32_t(std::stoul(plusarg("verilator+seed+", "1")));
  if (test.empty()) {
    std::printf("FAIL dec_core: no +test given\n");
    return 1;
  }
  try {
    return run_test(ctx.get(), test, seed);
  } catch (const std::exception& e) {
    std::printf("FAIL %s: %s\n", test.c_str(), e.what());
    return 1;
  }
}
