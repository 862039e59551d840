// =============================================================================
// tb_encoder.cpp : encoder against the reference model
// =============================================================================
#include <array>
#include <deque>
#include <numeric>

#include "Vtb_encoder.h"
#include "../common/spb_engine_tb.h"
#include "../../model/spb_model.h"

namespace {

std::string test_name = "encoder";
tb::Rng rng;

constexpr int kBeatBits   = 128;
constexpr int kBeatWords  = kBeatBits / 32;
constexpr int kEtabWords  = 8;
constexpr int kCopies     = 16;
constexpr int kStatusConverged  = 0;
constexpr int kStatusBadProfile = 3;
constexpr int kCauseNone          = 0;
constexpr int kCauseProfileBad    = 1;
constexpr int kCauseNotCommitted  = 2;
constexpr int kCauseNotEncodable  = 7;

const char* const kCaseNames[] = {"small64",  "testcode",       "small256",     "gf256_n512", "gf64_n682_nm32",
                                  "gf64_n682_w4", "short256",   "rate56",       "irregular_r5"};

using Beat = std::array<uint32_t, kBeatWords>;

struct Code {
  std::string name;
  spb::Profile prof;
  spb::Derived der;
};

struct Options {
  int cases        = 1;
  int random       = 0;
  int refused      = 0;
  int large        = 0;
  int repeat       = 1;
  int backpressure = 0;
  int etdelay      = 0;
  int gaps         = 0;
  int measure      = 0;
  std::string dir  = "dv/tests/cases";
};

// -----------------------------------------------------------------------------
// Independent check against H
// -----------------------------------------------------------------------------
int gf_mul_ref(int a, int b, int m, int poly) {
  int product = 0;
  for (int i = 0; i < m; ++i)
    if ((b >> i) & 1) product ^= a << i;
  for (int i = 2 * m - 2; i >= m; --i)
    if ((product >> i) & 1) product ^= poly << (i - m);
  return product;
}

std::vector<int> symbols_of(const std::vector<uint8_t>& bits, int m) {
  std::vector<int> sym(bits.size() / size_t(m), 0);
  for (size_t v = 0; v < sym.size(); ++v)
    for (int i = 0; i < m; ++i) sym[v] |= (bits[v * size_t(m) + size_t(i)] & 1) << i;
  return sym;
}

bool satisfies_h(const spb::Profile& prof, const std::vector<int>& sym) {
  int sum = 0;
  for (int e = 0; e < prof.edges; ++e) {
    const uint32_t x = prof.entry[size_t(e)];
    sum ^= gf_mul_ref(spb::edge_coef(x), sym[size_t(spb::edge_col(x))], prof.m, prof.poly);
    if (spb::edge_row_last(x)) {
      if (sum) return false;
      sum = 0;
    }
  }
  return true;
}

// -----------------------------------------------------------------------------
// Random encodable profiles
// -----------------------------------------------------------------------------
// Parity columns of weight 1 to 4, rows of up to twelve edges with the pivot
// anywhere in the row, rows without information edges, rows stored in random
// order and grouped greedily into layers.
bool random_code(Code* code, int m, int n, int mrows, bool heavy) {
  const int q = 1 << m;
  const int k = n - mrows;
  spb::Profile p;
  p.name = "random";
  p.m = m;
  p.poly = m == 6 ? tb::kPolys64[rng() % tb::kPolys64.size()] : tb::kPolys256[rng() % tb::kPolys256.size()];
  p.n = n;
  p.mrows = mrows;
  p.nm = 16;
  p.budget = 32;
  p.offset = 2;
  p.iter_limit = 10;
  for (int& punct : p.punct) punct = tb::chance(rng, 30) ? 0 : tb::pick(rng, 0, mrows - 1);
  p.encodable = true;

  std::vector<int> pivot(static_cast<size_t>(mrows));
  std::iota(pivot.begin(), pivot.end(), k);
  std::shuffle(pivot.begin(), pivot.end(), rng);
  std::vector<int> row_of_pivot(static_cast<size_t>(mrows));
  for (int r = 0; r < mrows; ++r) row_of_pivot[size_t(pivot[size_t(r)] - k)] = r;

  std::vector<std::vector<int>> rows(static_cast<size_t>(mrows));
  std::vector<int> weight(static_cast<size_t>(n), 0);
  auto has = [&](int r, int col) {
    return std::find(rows[size_t(r)].begin(), rows[size_t(r)].end(), col) != rows[size_t(r)].end();
  };
  auto add = [&](int r, int col) {
    rows[size_t(r)].push_back(col);
    ++weight[size_t(col)];
  };
  for (int r = 0; r < mrows; ++r) add(r, pivot[size_t(r)]);

  // Parity columns below each row's pivot
  for (int j = k; j < n - 1; ++j) {
    const int roll = tb::pick(rng, 0, 99);
    const int extra = heavy ? (roll < 10 ? 2 : 3) : roll < 10 ? 0 : roll < 70 ? 1 : roll < 90 ? 2 : 3;
    std::vector<int> owners;
    for (int jj = j + 1; jj < n; ++jj) owners.push_back(row_of_pivot[size_t(jj - k)]);
    std::shuffle(owners.begin(), owners.end(), rng);
    int placed = 0;
    for (int r : owners) {
      if (placed == extra) break;
      if (rows[size_t(r)].size() >= 10) continue;
      add(r, j);
      ++placed;
    }
  }

  // Information columns
  std::vector<int> order(static_cast<size_t>(mrows));
  std::iota(order.begin(), order.end(), 0);
  auto info_into = [&](int r) {
    for (int tries = 0; tries < 64; ++tries) {
      const int v = tb::pick(rng, 0, k - 1);
      if (weight[size_t(v)] < 4 && !has(r, v)) {
        add(r, v);
        return true;
      }
    }
    return false;
  };
  for (int r = 0; r < mrows; ++r) {
    if (rows[size_t(r)].size() < 2 && !info_into(r)) return false;
  }
  for (int v = 0; v < k; ++v) {
    if (weight[size_t(v)] > 0) continue;
    std::shuffle(order.begin(), order.end(), rng);
    bool done = false;
    for (int r : order) {
      if (rows[size_t(r)].size() < 12 && !has(r, v)) {
        add(r, v);
        done = true;
        break;
      }
    }
    if (!done) return false;
  }
  for (int v = 0; v < k; ++v) {
    const int target = heavy ? 4 : tb::pick(rng, 1, 4);
    for (int tries = 0; tries < 8 && weight[size_t(v)] < target; ++tries) {
      const int r = tb::pick(rng, 0, mrows - 1);
      if (rows[size_t(r)].size() < 12 && !has(r, v)) add(r, v);
    }
  }

  // Stored order, layers
  std::shuffle(order.begin(), order.end(), rng);
  std::vector<bool> in_layer(static_cast<size_t>(n), false);
  std::vector<int> layer_cols;
  int layer_rows = 0;
  for (size_t i = 0; i < order.size(); ++i) {
    std::vector<int>& cols = rows[size_t(order[i])];
    std::shuffle(cols.begin(), cols.end(), rng);
    bool clash = layer_rows == spb::kRowsPerLayer;
    for (int col : cols) clash = clash || in_layer[size_t(col)];
    if (clash) {
      for (int col : layer_cols) in_layer[size_t(col)] = false;
      layer_cols.clear();
      layer_rows = 0;
      p.entry.back() |= 1u << 19;
    }
    for (size_t e = 0; e < cols.size(); ++e) {
      const bool row_last = e + 1 == cols.size();
      p.entry.push_back(spb::make_edge(cols[e], tb::pick(rng, 1, q - 1), row_last, false));
      in_layer[size_t(cols[e])] = true;
      layer_cols.push_back(cols[e]);
    }
    ++layer_rows;
  }
  p.entry.back() |= 1u << 19;
  p.edges = int(p.entry.size());

  code->name = "random";
  code->prof = p;
  code->der = spb::validate(p);
  return code->der.cause == spb::PROF_OK && code->der.pivots_ok;
}

// Shapes the random profiles reach
struct Shapes {
  long parity_heavy = 0;   // parity columns of weight 3 or 4
  long parity_rows = 0;    // rows without information edges
  long pivot_inside = 0;   // rows whose pivot is not their last edge
  int largest_n = 0;
  int largest_m = 0;
  int largest_e = 0;

  void add(const spb::Profile& p) {
    const int k = p.n - p.mrows;
    std::vector<int> weight(static_cast<size_t>(p.n), 0);
    int info = 0;
    int pivot_at = -1;
    int largest = -1;
    int position = 0;
    for (int e = 0; e < p.edges; ++e) {
      const uint32_t x = p.entry[size_t(e)];
      const int col = spb::edge_col(x);
      ++weight[size_t(col)];
      if (col < k) ++info;
      if (col >= k && col > largest) {
        largest = col;
        pivot_at = position;
      }
      ++position;
      if (spb::edge_row_last(x)) {
        if (info == 0) ++parity_rows;
        if (pivot_at != position - 1) ++pivot_inside;
        info = 0;
        largest = -1;
        position = 0;
      }
    }
    for (int j = k; j < p.n; ++j) parity_heavy += weight[size_t(j)] >= 3;
    largest_n = std::max(largest_n, p.n);
    largest_m = std::max(largest_m, p.mrows);
    largest_e = std::max(largest_e, p.edges);
  }
};

Code make_random_code() {
  for (int attempt = 0; attempt < 200; ++attempt) {
    const int m = tb::chance(rng, 50) ? 6 : 8;
    const int n_max = m == 6 ? spb::kNMax : spb::kCodeBitsMax / 8;
    const int n = tb::chance(rng, 80) ? tb::pick(rng, 3, 60) : tb::pick(rng, 61, n_max);
    const int mrows = std::min(spb::kMMax, tb::pick(rng, 1, n - 1));
    Code code;
    if (random_code(&code, m, n, mrows, false)) return code;
  }
  tb::fail(test_name, "no random encodable profile in 200 attempts");
}

// Longest codes, up to M_MAX rows and E_MAX edges
Code make_large_code() {
  for (int attempt = 0; attempt < 200; ++attempt) {
    const int m = tb::chance(rng, 60) ? 6 : 8;
    const int n = m == 6 ? spb::kNMax : spb::kCodeBitsMax / 8;
    const int mrows = tb::chance(rng, 50) ? std::min(spb::kMMax, n - 1) : tb::pick(rng, n / 4, n / 2);
    Code code;
    if (random_code(&code, m, n, mrows, true)) return code;
  }
  tb::fail(test_name, "no large encodable profile in 200 attempts");
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
struct Job {
  const Code* code = nullptr;
  int rv = 0;
  int seq = 0;
  int ring = 0;
  int tag = 0;
  int slot = 0;
  int copy = 0;
  int gen = 0;
  int harq = 0;
  bool new_data = false;
  bool copy_ok = true;
  int copy_cause = kCauseNone;
  bool encodable = true;
  std::vector<Beat> info;
  std::vector<Beat> expected;
  int words = 0;
  int cw_seen = 0;
  int req_seen = 0;
  int rsp_seen = 0;
  bool released = false;
  uint64_t accepted = 0;

  bool refused() const { return !copy_ok || !encodable; }
  std::string name() const {
    const spb::Profile& p = code->prof;
    char text[200];
    std::snprintf(text, sizeof text, "job %d (%s, GF(%d) N=%d M=%d, rv %d, P %d%s)", seq, code->name.c_str(),
                  1 << p.m, p.n, p.mrows, rv, p.punct[rv], refused() ? ", refused" : "");
    return text;
  }
};

std::vector<Beat> pack_beats(const std::vector<uint8_t>& bits, bool garbage) {
  const size_t count = (bits.size() + kBeatBits - 1) / kBeatBits;
  std::vector<Beat> beats(count);
  for (size_t b = 0; b < count; ++b) {
    for (int w = 0; w < kBeatWords; ++w) beats[b][size_t(w)] = garbage ? uint32_t(rng()) : 0;
    for (int i = 0; i < kBeatBits; ++i) {
      const size_t at = b * kBeatBits + size_t(i);
      if (at >= bits.size()) break;
      uint32_t& word = beats[b][size_t(i / 32)];
      word = (word & ~(1u << (i % 32))) | (uint32_t(bits[at] & 1) << (i % 32));
    }
  }
  return beats;
}

int job_seq = 0;

Job make_job(const Code& code, int rv) {
  Job job;
  job.code = &code;
  job.rv = rv;
  job.seq = job_seq++ & 0xFFFF;
  job.ring = tb::pick(rng, 0, 3);
  job.tag = int(rng() & 0xFFFF);
  job.slot = tb::pick(rng, 0, 7);
  job.copy = tb::pick(rng, 0, kCopies - 1);
  job.gen = int(rng() & 0xFF);
  job.harq = int(rng() & 0xF);
  job.new_data = rng() & 1;
  job.encodable = code.prof.encodable;

  const spb::Profile& p = code.prof;
  const int k = p.n - p.mrows;
  std::vector<uint8_t> info(static_cast<size_t>(k * p.m));
  for (uint8_t& bit : info) bit = uint8_t(rng() & 1);
  job.words = (p.edges + kEtabWords - 1) / kEtabWords;
  if (job.refused()) return job;

  std::vector<uint8_t> tx;
  std::vector<uint8_t> codeword;
  if (!spb::encode(p, code.der, info, rv, &tx, &codeword))
    tb::fail(test_name, code.name + ": the model finds no pivot structure");
  if (!satisfies_h(p, symbols_of(codeword, p.m)))
    tb::fail(test_name, code.name + ": the model codeword does not satisfy H");
  if (int(tx.size()) != spb::tx_bit_count(p, rv)) tb::fail(test_name, code.name + ": model transmitted length");
  job.info = pack_beats(info, true);
  job.expected = pack_beats(tx, false);
  return job;
}

Job make_refused_job(const Code& code) {
  Job job = make_job(code, tb::pick(rng, 0, 3));
  switch (tb::pick(rng, 0, 2)) {
    case 0: job.copy_ok = false; job.copy_cause = kCauseProfileBad; break;
    case 1: job.copy_ok = false; job.copy_cause = kCauseNotCommitted; break;
    default: job.encodable = false; break;
  }
  job.info.clear();
  job.expected.clear();
  return job;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
class Run {
 public:
  Run(tb::Bench<Vtb_encoder>& bench, const Options& options) : bench_(bench), options_(options) {}

  void queue(const Job& job) {
    pending_.push_back(job);
    for (size_t b = 0; b < job.info.size(); ++b) info_.push_back({job.info[b], b + 1 == job.info.size()});
  }

  void finish() {
    while (!pending_.empty() || !started_.empty()) step();
  }

  long jobs() const { return jobs_; }
  long beats() const { return beats_; }
  const std::vector<uint64_t>& latency() const { return latency_; }
  const std::vector<uint64_t>& accepts() const { return accepts_; }

 private:
  struct InfoBeat {
    Beat data;
    bool last;
  };

  void drive_job(Vtb_encoder* top, const Job& job) {
    const spb::Profile& p = job.code->prof;
    top->job_seq = job.seq;
    top->job_ring = job.ring;
    top->job_tag = job.tag;
    top->job_slot = job.slot;
    top->job_copy = job.copy;
    top->job_gen = job.gen;
    top->job_copy_ok = job.copy_ok;
    top->job_copy_cause = job.copy_cause;
    top->job_rv = job.rv;
    top->job_harq = job.harq;
    top->job_new_data = job.new_data;
    top->hdr_m = p.m;
    top->hdr_poly = p.poly;
    top->hdr_n = p.n;
    top->hdr_mrows = p.mrows;
    top->hdr_nm = p.nm;
    top->hdr_budget = p.budget;
    top->hdr_offset = p.offset;
    top->hdr_iter_limit = p.iter_limit;
    uint64_t punct = 0;
    for (int rv = 0; rv < 4; ++rv) punct |= uint64_t(p.punct[rv] & 0x3FF) << (10 * rv);
    top->hdr_punct = punct;
    top->hdr_edges = p.edges;
    top->hdr_encodable = job.encodable;
    top->der_k = job.code->der.k;
    top->der_layers = job.code->der.layers;
  }

  void step() {
    Vtb_encoder* top = bench_.operator->();
    const uint64_t now = bench_.cycle();

    if (!job_offered_ && !pending_.empty() && !tb::chance(rng, options_.gaps)) job_offered_ = true;
    top->job_valid = job_offered_;
    if (job_offered_) drive_job(top, pending_.front());

    if (!info_offered_ && !info_.empty() && !tb::chance(rng, options_.gaps)) info_offered_ = true;
    top->info_valid = info_offered_;
    if (info_offered_) {
      for (int w = 0; w < kBeatWords; ++w) top->info_data[w] = info_.front().data[size_t(w)];
      top->info_last = info_.front().last;
    }

    const bool rsp_now = !rsp_due_.empty() && rsp_due_.front().first == now;
    top->et_rsp_valid = rsp_now;
    if (rsp_now) {
      if (started_.empty()) tb::fail(test_name, "edge-table response without a job");
      const spb::EtabWord& word = started_.front().code->der.image[size_t(rsp_due_.front().second)];
      for (int w = 0; w < kEtabWords; ++w) top->et_rsp_data[w] = word[size_t(w)];
      rsp_due_.pop_front();
      ++started_.front().rsp_seen;
    } else {
      for (int w = 0; w < kEtabWords; ++w) top->et_rsp_data[w] = uint32_t(rng());
    }

    top->et_req_ready = !tb::chance(rng, options_.etdelay);
    top->cw_ready = !tb::chance(rng, options_.backpressure);
    top->done_ready = !tb::chance(rng, options_.backpressure);
    bench_.settle();

    if (top->et_req_valid && top->et_req_ready) take_request(top, now);
    if (top->rel_valid) take_release(top);
    if (top->cw_valid && top->cw_ready) take_beat(top);
    if (top->done_valid && top->done_ready) take_done(top, now);
    if (job_offered_ && top->job_ready) {
      Job job = pending_.front();
      pending_.pop_front();
      job.accepted = now;
      accepts_.push_back(now);
      started_.push_back(job);
      job_offered_ = false;
    }
    if (info_offered_ && top->info_ready) {
      info_.pop_front();
      info_offered_ = false;
    }
    bench_.tick();
  }

  Job& current(const char* what) {
    if (started_.empty()) tb::fail(test_name, std::string(what) + " without a job");
    return started_.front();
  }

  void take_request(Vtb_encoder* top, uint64_t now) {
    Job& job = current("edge-table request");
    if (job.refused()) tb::fail(test_name, job.name() + ": edge-table request");
    if (int(top->et_req_copy) != job.copy)
      tb::fail(test_name, job.name() + ": request names copy " + std::to_string(top->et_req_copy));
    if (int(top->et_req_addr) != job.req_seen || job.req_seen >= job.words)
      tb::fail(test_name, job.name() + ": request for word " + std::to_string(top->et_req_addr) + ", expected " +
                              std::to_string(job.req_seen) + " of " + std::to_string(job.words));
    rsp_due_.push_back({now + 2, int(top->et_req_addr)});
    ++job.req_seen;
  }

  void take_release(Vtb_encoder* top) {
    Job& job = current("release");
    if (job.released) tb::fail(test_name, job.name() + ": second release");
    if (int(top->rel_copy) != job.copy) tb::fail(test_name, job.name() + ": release of the wrong copy");
    if (!job.refused() && job.rsp_seen != job.words)
      tb::fail(test_name, job.name() + ": release before the last edge-table word");
    job.released = true;
  }

  void take_beat(Vtb_encoder* top) {
    Job& job = current("codeword beat");
    if (job.cw_seen >= int(job.expected.size())) tb::fail(test_name, job.name() + ": extra codeword beat");
    const Beat& want = job.expected[size_t(job.cw_seen)];
    for (int w = 0; w < kBeatWords; ++w) {
      if (top->cw_data[w] != want[size_t(w)]) {
        char text[200];
        std::snprintf(text, sizeof text, ": beat %d of %zu, word %d is %08x, expected %08x", job.cw_seen,
                      job.expected.size(), w, top->cw_data[w], want[size_t(w)]);
        tb::fail(test_name, job.name() + text);
      }
    }
    if (bool(top->cw_last) != (job.cw_seen + 1 == int(job.expected.size())))
      tb::fail(test_name, job.name() + ": last flag on beat " + std::to_string(job.cw_seen));
    ++job.cw_seen;
    ++beats_;
  }

  void take_done(Vtb_encoder* top, uint64_t now) {
    Job& job = current("completion");
    const int status = job.refused() ? kStatusBadProfile : kStatusConverged;
    const int cause = job.refused() ? (job.copy_ok ? kCauseNotEncodable : job.copy_cause) : kCauseNone;
    if (job.cw_seen != int(job.expected.size())) tb::fail(test_name, job.name() + ": done before the last beat");
    if (!job.released) tb::fail(test_name, job.name() + ": done without a release");
    if (!job.refused() && job.req_seen != job.words) tb::fail(test_name, job.name() + ": edge table not read whole");
    if (int(top->done_status) != status || int(top->done_cause) != cause)
      tb::fail(test_name, job.name() + ": status " + std::to_string(top->done_status) + " cause " +
                              std::to_string(top->done_cause));
    if (int(top->done_seq) != job.seq || int(top->done_tag) != job.tag || int(top->done_ring) != job.ring ||
        int(top->done_slot) != job.slot || int(top->done_gen) != job.gen || top->done_op != 1 ||
        top->done_iters != 0 || top->done_harq_erased != 0)
      tb::fail(test_name, job.name() + ": completion fields");
    latency_.push_back(now - job.accepted);
    started_.pop_front();
    ++jobs_;
  }

  tb::Bench<Vtb_encoder>& bench_;
  Options options_;
  std::deque<Job> pending_;
  std::deque<Job> started_;
  std::deque<InfoBeat> info_;
  std::deque<std::pair<uint64_t, int>> rsp_due_;
  bool job_offered_ = false;
  bool info_offered_ = false;
  long jobs_ = 0;
  long beats_ = 0;
  std::vector<uint64_t> latency_;
  std::vector<uint64_t> accepts_;
};

Code load_case(const Options& options, const std::string& name) {
  Code code;
  code.name = name;
  try {
    code.prof = spb::read_prof(options.dir + "/" + name + ".prof");
  } catch (const std::exception& error) {
    tb::fail(test_name, error.what());
  }
  code.der = spb::validate(code.prof);
  if (code.der.cause != spb::PROF_OK || !code.der.pivots_ok || !code.prof.encodable)
    tb::fail(test_name, name + ": not a good encodable profile");
  return code;
}

}  // namespace

int main(int argc, char** argv) {
  rng.seed(tb::seed_arg(argc, argv));
  test_name = tb::plusarg_text(argc, argv, "test", "encoder");
  Options options;
  options.cases = int(tb::plusarg(argc, argv, "cases", options.cases));
  options.random = int(tb::plusarg(argc, argv, "random", options.random));
  options.refused = int(tb::plusarg(argc, argv, "refused", options.refused));
  options.large = int(tb::plusarg(argc, argv, "large", options.large));
  options.repeat = int(tb::plusarg(argc, argv, "repeat", options.repeat));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", options.backpressure));
  options.etdelay = int(tb::plusarg(argc, argv, "etdelay", options.etdelay));
  options.gaps = int(tb::plusarg(argc, argv, "gaps", options.gaps));
  options.measure = int(tb::plusarg(argc, argv, "measure", options.measure));
  options.dir = tb::plusarg_text(argc, argv, "cases_dir", options.dir.c_str());
  tb::check_polys(test_name);

  std::deque<Code> codes;
  for (const char* name : kCaseNames) codes.push_back(load_case(options, name));

  tb::Bench<Vtb_encoder> bench(argc, argv, test_name, 20000000);
  bench->job_valid = 0;
  bench->info_valid = 0;
  bench->et_req_ready = 1;
  bench->et_rsp_valid = 0;
  bench->cw_ready = 1;
  bench->done_ready = 1;
  bench.reset(4);

  if (options.measure) {
    // Back to back on the test code, no stalls from outside
    options.backpressure = 0;
    options.etdelay = 0;
    options.gaps = 0;
    const Code& testcode = codes[1];
    Run run(bench, options);
    const int count = 12;
    for (int i = 0; i < count; ++i) run.queue(make_job(testcode, i % 4));
    const Code& gf256 = codes[3];
    for (int i = 0; i < 2; ++i) run.queue(make_job(gf256, 3));
    run.finish();
    const std::vector<uint64_t>& latency = run.latency();
    const std::vector<uint64_t>& accepts = run.accepts();
    uint64_t worst = 0;
    for (size_t i = 1; i < size_t(count); ++i) worst = std::max(worst, latency[i]);
    const double interval = double(accepts[size_t(count) - 1] - accepts[1]) / double(count - 2);
    const spb::Profile& p = testcode.prof;
    std::printf("encoder: test code (N=%d, M=%d, E=%d), first job %llu cycles with the GF(64) table build\n", p.n,
                p.mrows, p.edges, (unsigned long long)latency[0]);
    std::printf("encoder: later jobs at most %llu cycles from acceptance to completion, %.1f cycles per job\n",
                (unsigned long long)worst, interval);
    const size_t last = latency.size() - 1;
    std::printf("encoder: %s (N=%d, M=%d, E=%d), %llu cycles with the GF(256) table build, %llu without\n",
                gf256.name.c_str(), gf256.prof.n, gf256.prof.mrows, gf256.prof.edges,
                (unsigned long long)latency[last - 1], (unsigned long long)latency[last]);
    const uint64_t limit = uint64_t(p.edges + p.mrows + 100);
    if (worst > limit)
      tb::fail(test_name, "test code job took " + std::to_string(worst) + " cycles, limit " + std::to_string(limit));
    std::printf("PASS %s\n", test_name.c_str());
    return 0;
  }

  Run run(bench, options);
  std::vector<const Code*> pool;
  if (options.cases) {
    // Every profile and every redundancy version, in shuffled order
    for (int pass = 0; pass < options.repeat; ++pass) {
      std::vector<std::pair<int, int>> order;
      for (size_t c = 0; c < codes.size(); ++c)
        for (int rv = 0; rv < 4; ++rv) order.push_back({int(c), rv});
      std::shuffle(order.begin(), order.end(), rng);
      for (const auto& item : order) run.queue(make_job(codes[size_t(item.first)], item.second));
    }
  }
  Shapes shapes;
  for (int i = 0; i < options.random; ++i) {
    codes.push_back(make_random_code());
    shapes.add(codes.back().prof);
    run.queue(make_job(codes.back(), tb::pick(rng, 0, 3)));
    if (tb::chance(rng, 30)) run.queue(make_job(codes[size_t(tb::pick(rng, 0, 8))], tb::pick(rng, 0, 3)));
  }
  for (int i = 0; i < options.large; ++i) {
    codes.push_back(make_large_code());
    shapes.add(codes.back().prof);
    run.queue(make_job(codes.back(), tb::pick(rng, 0, 3)));
  }
  for (int i = 0; i < options.refused; ++i) {
    run.queue(make_refused_job(codes[size_t(tb::pick(rng, 0, 8))]));
    run.queue(make_job(codes[size_t(tb::pick(rng, 0, int(codes.size()) - 1))], tb::pick(rng, 0, 3)));
  }
  run.finish();

  std::printf("encoder: %ld jobs, %ld codeword beats, %llu cycles\n", run.jobs(), run.beats(),
              (unsigned long long)bench.cycle());
  if (options.random || options.large)
    std::printf("encoder: random profiles up to N=%d, M=%d, E=%d, %ld parity columns of weight 3 or 4, %ld rows "
                "without information edges, %ld rows with the pivot before their last edge\n",
                shapes.largest_n, shapes.largest_m, shapes.largest_e, shapes.parity_heavy, shapes.parity_rows,
                shapes.pivot_inside);
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
