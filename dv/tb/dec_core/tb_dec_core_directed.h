// =============================================================================
// tb_dec_core_directed.h : directed decoder core cases
// =============================================================================
// tb_dec_core.cpp includes this file inside its unnamed namespace, after the
// bench, so the cases can use the bench and its model hooks directly.

// -----------------------------------------------------------------------------
// Probe records
// -----------------------------------------------------------------------------
constexpr uint64_t kNever = ~0ull;
constexpr int kLongLayer = 9;
constexpr int kShortLayer = 10;
constexpr int kSwitchIdleLimit = 64;
constexpr int kMessagePages = 32;
constexpr int kPageWords = 256;
constexpr int kFragmentCopy0 = 2;

// Frame events of the frame table probe, and the former's done
constexpr int kFrameC2vWait = 0;
constexpr int kFrameSlotGrant = 1;
constexpr int kFrameMapped = 2;
constexpr int kFrameLeave = 3;
constexpr int kFrameFormed = 4;
constexpr int kFrameGrantDue = 5;   // seen while the clock is low, before the grant edge
constexpr int kFrameEvents = 6;

struct EdgeEvent {
  uint64_t cycle = 0;
  int job = -1;
  int iter = 0;
  int layer = 0;
  int col = 0;
  int sym = 0;
};

struct RetireEvent {
  uint64_t cycle = 0;
  int kind = 0;
  int slot = 0;
  int seq = 0;
};

struct Probes {
  bool keep_edges = false;
  int frame_job[8] = {-1, -1, -1, -1, -1, -1, -1, -1};
  std::vector<uint64_t> accept;
  std::vector<uint64_t> stage_start;
  std::vector<uint64_t> stage_done;
  std::vector<uint64_t> first_edge;
  std::vector<uint64_t> last_edge;
  std::vector<uint8_t> busy;
  std::vector<uint8_t> fired;
  std::vector<uint8_t> slot_empty;
  std::vector<uint64_t> input_done;   // last LLR beat taken, per job in stream order
  std::vector<EdgeEvent> c2v;
  std::vector<EdgeEvent> dec;
  std::vector<RetireEvent> retire;
  std::map<int, std::array<uint64_t, kFrameEvents>> frame_event;   // first of each kind, per job
};

Probes g_probe;
Bench* g_bench = nullptr;

void probe_frame(int kind, int frame) {
  const int job = g_probe.frame_job[frame];
  if (job < 0) return;
  auto it = g_probe.frame_event.find(job);
  if (it == g_probe.frame_event.end()) {
    std::array<uint64_t, kFrameEvents> none;
    none.fill(kNever);
    it = g_probe.frame_event.emplace(job, none).first;
  }
  if (it->second[size_t(kind)] == kNever) it->second[size_t(kind)] = g_cycle;
  if (g_bench) g_bench->frame_event(kind, size_t(job));
}

uint64_t frame_event_at(int job, int kind) {
  auto it = g_probe.frame_event.find(job);
  return it == g_probe.frame_event.end() ? kNever : it->second[size_t(kind)];
}

void probe_set(std::vector<uint64_t>& v, int index, uint64_t value) {
  if (index < 0) return;
  if (int(v.size()) <= index) v.resize(size_t(index) + 1, kNever);
  v[size_t(index)] = value;
}

uint64_t probe_get(const std::vector<uint64_t>& v, int index) {
  return index >= 0 && index < int(v.size()) ? v[size_t(index)] : kNever;
}

void probe_cn(int valid, int fire, int frames) {
  Probes& p = g_probe;
  if (p.busy.size() <= g_cycle) p.busy.resize(size_t(g_cycle) + 1, 0);
  p.busy[size_t(g_cycle)] = valid != 0;
  if (p.fired.size() <= g_cycle) p.fired.resize(size_t(g_cycle) + 1, 0);
  p.fired[size_t(g_cycle)] = fire != 0;
  for (int l = 0; l < 8; ++l) {
    if (!((fire >> l) & 1)) continue;
    const int job = p.frame_job[(frames >> (3 * l)) & 7];
    if (probe_get(p.first_edge, job) == kNever) probe_set(p.first_edge, job, g_cycle);
    probe_set(p.last_edge, job, g_cycle);
  }
}

void probe_slots(int busy) {
  Probes& p = g_probe;
  if (p.slot_empty.size() <= g_cycle) p.slot_empty.resize(size_t(g_cycle) + 1, 1);
  p.slot_empty[size_t(g_cycle)] = (busy & 3) != 3;
}

void probe_stage(int kind, int frame) {
  Probes& p = g_probe;
  if (kind == 0) {
    p.accept.push_back(g_cycle);
  } else if (kind == 1) {
    p.frame_job[frame] = int(p.stage_start.size());
    p.stage_start.push_back(g_cycle);
  } else {
    probe_set(p.stage_done, p.frame_job[frame], g_cycle);
    probe_frame(kFrameFormed, frame);
  }
}

void probe_edge(int kind, int frame, int iter, int layer, int col, int sym) {
  if (!g_probe.keep_edges) return;
  EdgeEvent e;
  e.cycle = g_cycle;
  e.job = g_probe.frame_job[frame];
  e.iter = iter;
  e.layer = layer;
  e.col = col;
  e.sym = sym;
  (kind == 0 ? g_probe.c2v : g_probe.dec).push_back(e);
}

void probe_retire(int kind, const char* where, int seq) {
  RetireEvent r;
  r.cycle = g_cycle;
  r.kind = kind;
  r.slot = std::strstr(where, "g_slot[1]") ? 1 : 0;
  r.seq = seq;
  g_probe.retire.push_back(r);
}

}  // namespace

extern "C" void spb_tb_probe_cn(int valid, int fire, int frames) { probe_cn(valid, fire, frames); }
extern "C" void spb_tb_probe_stage(int kind, int frame) { probe_stage(kind, frame); }
extern "C" void spb_tb_probe_slots(int busy) { probe_slots(busy); }
extern "C" void spb_tb_probe_frame(int kind, int frame) { probe_frame(kind, frame); }
extern "C" void spb_tb_probe_edge(int kind, int frame, int iter, int layer, int col, int sym) {
  probe_edge(kind, frame, iter, layer, col, sym);
}
extern "C" void spb_tb_probe_retire(int kind, const char* where, int seq) { probe_retire(kind, where, seq); }

namespace {

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
// The all-zero word is a codeword of every linear code, so profiles without
// pivots still get noisy frames with a known answer.
std::vector<int8_t> zero_word_llr(const Code& c, double sigma, std::mt19937& rng, double scale = 4.0) {
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int8_t> llr(size_t(c.prof.n) * size_t(c.prof.m));
  for (auto& x : llr) {
    const double y = 1.0 + noise(rng);
    x = int8_t(std::max(-127.0, std::min(127.0, std::round(2.0 * y / (sigma * sigma) * scale))));
  }
  return llr;
}

// One LLR per line, codeword order
std::vector<int8_t> read_llr(const std::string& path, const Code& c) {
  FILE* f = std::fopen(path.c_str(), "r");
  if (!f) throw std::runtime_error(path + ": cannot open");
  std::vector<int8_t> llr;
  char line[256];
  while (std::fgets(line, sizeof line, f)) {
    if (line[0] == '#') continue;
    char* at = line;
    for (char* end = nullptr;; at = end) {
      const long x = std::strtol(at, &end, 10);
      if (end == at) break;
      llr.push_back(int8_t(x));
    }
  }
  std::fclose(f);
  if (llr.size() != size_t(c.prof.n) * size_t(c.prof.m))
    throw std::runtime_error(path + ": " + std::to_string(llr.size()) + " LLRs, expected N.m");
  return llr;
}

JobSpec given(const std::string& name, int copy, const std::vector<int8_t>& llr) {
  JobSpec s;
  s.code = name;
  s.copy = copy;
  s.llr = llr;
  return s;
}

// -----------------------------------------------------------------------------
// Reference decoder run one layer past convergence
// -----------------------------------------------------------------------------
// Same steps as spb::decode. After the converging layer it runs the next layer
// once more and records that layer's decisions without applying them, which is
// what the hardware computes for the layer it squashes.
struct PastResult {
  int margin = 1000;   // smallest lead of a squashed decision's stored symbol, -1 for a flip
  int status = spb::ST_FAILED;
  int iters = 0;
  int layer = -1;
  std::vector<uint8_t> decision;
  std::vector<std::pair<int, uint8_t>> next;
};

PastResult decode_past(const spb::Profile& prof, const spb::Derived& der, const std::vector<int8_t>& llr) {
  const spb::EngineCfg cfg = spb::engine_cfg(prof);
  const spb::Gf gf(prof.m, prof.poly);
  std::vector<spb::Msg> channel(size_t(prof.n));
  PastResult res;
  res.iters = prof.iter_limit;
  res.decision.resize(size_t(prof.n));
  for (int v = 0; v < prof.n; ++v) {
    channel[size_t(v)] = spb::former(&llr[size_t(v) * size_t(prof.m)], cfg);
    res.decision[size_t(v)] = channel[size_t(v)].e[0].sym;
  }
  std::vector<spb::Msg> c2v(der.entry.size());
  int counter = 0;
  bool converged = false;

  for (int iter = 1; iter <= prof.iter_limit + 1; ++iter) {
    for (int layer = 0; layer < der.layers; ++layer) {
      if (!converged && iter > prof.iter_limit) return res;
      const int row_end = der.layer_first_row[size_t(layer)] + der.layer_rows[size_t(layer)];
      for (int row = der.layer_first_row[size_t(layer)]; row < row_end; ++row) {
        const int first = der.row_first_edge[size_t(row)];
        const int dc = der.row_degree[size_t(row)];
        std::vector<spb::Msg> u(static_cast<size_t>(dc)), u_check(static_cast<size_t>(dc));
        for (int i = 0; i < dc; ++i) {
          const int e = first + i;
          const uint32_t x = der.entry[size_t(e)];
          spb::Msg msg = channel[size_t(spb::edge_col(x))];
          for (int s = spb::edge_link(x); s != e; s = spb::edge_link(der.entry[size_t(s)])) {
            if (iter == 1 && der.edge_layer[size_t(s)] > layer) continue;
            msg = spb::vn(msg, c2v[size_t(s)], cfg);
          }
          u[size_t(i)] = msg;
          u_check[size_t(i)] = spb::permute(msg, uint8_t(spb::edge_coef(x)), gf, false);
        }
        const std::vector<spb::Msg> v_check = spb::fb_row(u_check, cfg);
        uint8_t syndrome = 0;
        bool unchanged = true;
        std::vector<uint8_t> d(static_cast<size_t>(dc));
        for (int i = 0; i < dc; ++i) {
          const uint32_t x = der.entry[size_t(first + i)];
          const uint8_t coef = uint8_t(spb::edge_coef(x));
          c2v[size_t(first + i)] = spb::permute(v_check[size_t(i)], coef, gf, true);
          d[size_t(i)] = spb::decide(u[size_t(i)], c2v[size_t(first + i)], cfg);
          syndrome ^= gf.mul(coef, d[size_t(i)]);
          if (d[size_t(i)] != res.decision[size_t(spb::edge_col(x))]) unchanged = false;
        }
        for (int i = 0; i < dc; ++i) {
          const int col = spb::edge_col(der.entry[size_t(first + i)]);
          if (converged) {
            res.next.push_back({col, d[size_t(i)]});
            const spb::Msg total = spb::vn(u[size_t(i)], c2v[size_t(first + i)], cfg);
            const bool kept = total.e[0].sym == res.decision[size_t(col)];
            res.margin = std::min(res.margin, kept ? int(total.e[1].cost) : -1);
          } else {
            res.decision[size_t(col)] = d[size_t(i)];
          }
        }
        if (!converged) counter = syndrome == 0 && unchanged ? std::min(counter + 1, prof.mrows) : 0;
      }
      if (converged) return res;
      if (counter >= prof.mrows) {
        converged = true;
        res.status = spb::ST_CONVERGED;
        res.iters = iter;
        res.layer = layer;
      }
    }
  }
  return res;
}

std::vector<uint8_t> symbol_bits(const std::vector<uint8_t>& symbols, int m) {
  std::vector<uint8_t> bits;
  for (uint8_t s : symbols)
    for (int i = 0; i < m; ++i) bits.push_back(uint8_t((s >> i) & 1));
  return bits;
}

// -----------------------------------------------------------------------------
// Search for a squashed layer that flips a decision
// -----------------------------------------------------------------------------
// Random steps on the LLRs of the columns around layer 10 that keep the frame
// converging at layer 9 and never widen the smallest decision margin of the
// squashed layer, until that layer decides a symbol other than the stored one.
// Noisy frames alone practically never do this.
bool climb_to_flip(const Code& c, std::vector<int8_t>& llr, int steps, uint32_t seed) {
  const spb::Derived& d = c.der;
  std::vector<int> cols;
  const int row_end = d.layer_first_row[size_t(kShortLayer)] + d.layer_rows[size_t(kShortLayer)];
  for (int row = d.layer_first_row[size_t(kShortLayer)]; row < row_end; ++row) {
    for (int e = d.row_first_edge[size_t(row)]; e < d.row_first_edge[size_t(row)] + d.row_degree[size_t(row)]; ++e) {
      cols.push_back(spb::edge_col(d.entry[size_t(e)]));
      for (int s = spb::edge_link(d.entry[size_t(e)]); s != e; s = spb::edge_link(d.entry[size_t(s)])) {
        const int other = d.edge_row[size_t(s)];
        for (int x = d.row_first_edge[size_t(other)]; x < d.row_first_edge[size_t(other)] + d.row_degree[size_t(other)]; ++x)
          cols.push_back(spb::edge_col(d.entry[size_t(x)]));
      }
    }
  }
  std::sort(cols.begin(), cols.end());
  cols.erase(std::unique(cols.begin(), cols.end()), cols.end());
  auto score = [&](const std::vector<int8_t>& x) {
    const PastResult r = decode_past(c.prof, c.der, x);
    return r.status != spb::ST_CONVERGED || r.layer != kLongLayer || r.iters < 2 ? 1000 : r.margin;
  };

  const size_t m = size_t(c.prof.m);
  std::mt19937 pick(seed);
  int best = score(llr);
  for (int step = 0; step < steps && best >= 0; ++step) {
    std::vector<int8_t> trial = llr;
    const int changes = 1 + int(pick() % 4);
    for (int i = 0; i < changes; ++i) {
      const int col = cols[pick() % cols.size()];
      const size_t at = size_t(col) * m + pick() % m;
      const int value = trial[at] + int(pick() % 17) - 8;
      trial[at] = int8_t(std::max(-127, std::min(127, value)));
    }
    const int s = score(trial);
    if (s <= best) {
      best = s;
      llr = trial;
    }
  }
  return best < 0;
}

// -----------------------------------------------------------------------------
// Case state between setup and check
// -----------------------------------------------------------------------------
struct Directed {
  std::vector<std::string> codes;   // per job
  PastResult past;                  // squashed-layer case
  bool flip_case = false;
  int candidate = -1;
};

Directed g_directed;

uint64_t idle_between(uint64_t from, uint64_t to) {
  uint64_t idle = 0;
  for (uint64_t c = from + 1; c < to; ++c) idle += c >= g_probe.busy.size() || !g_probe.busy[size_t(c)];
  return idle;
}

// Cycles with no edge taken into the array and a decoding slot held by no
// frame, charged to the oldest job whose input is in and whose first edge is
// still to come (Verification, the code-change count)
std::vector<uint64_t> waiting_idle(size_t jobs) {
  const auto& p = g_probe;
  std::vector<uint64_t> idle(jobs, 0);
  std::vector<size_t> order;
  for (size_t i = 0; i < jobs; ++i)
    if (probe_get(p.first_edge, int(i)) != kNever && probe_get(p.input_done, int(i)) != kNever) order.push_back(i);
  size_t at = 0;
  const uint64_t end = order.empty() ? 0 : probe_get(p.first_edge, int(order.back()));
  for (uint64_t c = 0; c < end; ++c) {
    while (at < order.size() && probe_get(p.first_edge, int(order[at])) <= c) at++;
    if (at == order.size() || probe_get(p.input_done, int(order[at])) > c) continue;
    const bool fired = c < p.fired.size() && p.fired[size_t(c)];
    const bool empty = c < p.slot_empty.size() && p.slot_empty[size_t(c)];
    if (!fired && empty) idle[order[at]]++;
  }
  return idle;
}

std::string cycle_text(uint64_t c) { return c == kNever ? std::string("never") : std::to_string(c); }

// A committed profile at another n_m, budget 2.n_m
std::string nm_variant(const std::string& base, int nm) {
  const std::string name = base + "_nm" + std::to_string(nm);
  if (!g_codes.count(name)) {
    auto variant = std::make_shared<Code>(*code(base));
    variant->prof.nm = nm;
    variant->prof.budget = 2 * nm;
    variant->prof.name = name;
    variant->der = spb::validate(variant->prof);
    if (variant->der.cause != spb::PROF_OK) throw std::runtime_error(name + ": profile fails validation");
    g_codes[name] = variant;
  }
  return name;
}

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
// A committed profile with another iteration limit
std::string iter_variant(const std::string& base, int iters) {
  const std::string name = base + "_it" + std::to_string(iters);
  if (!g_codes.count(name)) {
    auto variant = std::make_shared<Code>(*code(base));
    variant->prof.iter_limit = iters;
    variant->prof.name = name;
    g_codes[name] = variant;
  }
  return name;
}

bool directed_setup(const std::string& test, Bench& b, uint32_t seed) {
  Directed& d = g_directed;

  if (test == "core_squash") {
    // A frame that converges at layer 9 (weight-12 rows) of iteration 2 or
    // later, chosen so that layer 10 (weight 3, no column shared with layer 9)
    // would flip a decision had it not been squashed
    auto c = code("squash_l9");
    // The search is slow, so the test list names the candidate it found
    const int from = std::stoi(plusarg("candidate", "0"));
    const int tries = std::stoi(plusarg("tries", "1"));
    const double sigma = std::stod(plusarg("sigma", "0.69"));
    const double scale = std::stod(plusarg("scale", "4"));
    std::vector<int8_t> fallback;
    PastResult fallback_past;
    int fallback_at = -1;
    std::vector<int8_t> chosen;
    const std::string file = plusarg("llr_file", "");
    for (int t = from; t < from + tries && d.candidate < 0; ++t) {
      std::mt19937 rng(seed * 7919u + uint32_t(t));
      std::vector<int8_t> llr = file.empty() ? zero_word_llr(*c, sigma, rng, scale) : read_llr(file, *c);
      PastResult r = decode_past(c->prof, c->der, llr);
      if (r.status != spb::ST_CONVERGED || r.layer != kLongLayer || r.iters < 2) continue;
      bool flips = false;
      for (const auto& e : r.next) flips = flips || e.second != r.decision[size_t(e.first)];
      if (flips) {
        d.candidate = t;
        d.past = r;
        d.flip_case = true;
        chosen = llr;
      } else if (fallback_at < 0) {
        fallback_at = t;
        fallback_past = r;
        fallback = llr;
      }
    }
    if (!file.empty() && !d.flip_case)
      throw std::runtime_error(file + ": layer 10 no longer flips a decision after convergence at layer 9");
    if (d.candidate < 0) {
      if (fallback_at < 0) throw std::runtime_error("no candidate frame converges at layer 9");
      d.candidate = fallback_at;
      d.past = fallback_past;
      chosen = fallback;
      std::printf("%s: no candidate from %d to %d has layer 10 flip a decision after convergence; candidate %d "
                  "converges at layer 9 and is used for the timing\n", test.c_str(), from, from + tries - 1, fallback_at);
    } else {
      std::printf("%s: %s converges at layer 9 of iteration %d and layer 10 would flip a decision\n", test.c_str(),
                  file.empty() ? ("candidate " + std::to_string(d.candidate)).c_str() : file.c_str(), d.past.iters);
    }
    const spb::DecodeResult check = spb::decode(c->prof, c->der, chosen);
    if (check.status != d.past.status || check.iters != d.past.iters || check.decision != d.past.decision)
      throw std::runtime_error("the past-convergence decoder disagrees with the model");
    g_probe.keep_edges = true;
    b.add(given("squash_l9", 2, chosen));
    d.codes = {"squash_l9"};
    return true;
  }

  if (test == "core_squash_search") {
    // Writes the LLR file of the squashed-layer case; runs no frame
    auto c = code("squash_l9");
    std::mt19937 rng(seed * 7919u + uint32_t(std::stoi(plusarg("candidate", "125"))));
    std::vector<int8_t> llr = zero_word_llr(*c, std::stod(plusarg("sigma", "0.69")), rng);
    if (!climb_to_flip(*c, llr, std::stoi(plusarg("steps", "20000")), uint32_t(std::stoul(plusarg("climb", "2")))))
      throw std::runtime_error("no flip found");
    const std::string out = plusarg("out", "squash_l9.llr");
    FILE* f = std::fopen(out.c_str(), "w");
    if (!f) throw std::runtime_error(out + ": cannot write");
    std::fprintf(f, "# LLRs of the squashed-layer case on squash_l9, one symbol per line\n");
    std::fprintf(f, "# dec_core testbench +test=core_squash_search +verilator+seed+%u\n", seed);
    for (int v = 0; v < c->prof.n; ++v)
      for (int i = 0; i < c->prof.m; ++i)
        std::fprintf(f, "%d%c", llr[size_t(v) * size_t(c->prof.m) + size_t(i)], i + 1 == c->prof.m ? '\n' : ' ');
    std::fclose(f);
    std::printf("%s: wrote %s\n", test.c_str(), out.c_str());
    return true;
  }

  if (test == "core_code_switch") {
    // Random LLRs never converge, so every frame runs its full ten iterations
    // and the array is the bottleneck, as in the throughput case
    const std::string order = plusarg("order", "TTGTGGTT");
    const std::string llr = plusarg("llr", "random");
    const LlrKind kind = llr == "clean" ? LLR_CLEAN : llr == "noisy" ? LLR_NOISY : LLR_RANDOM;
    for (char x : order) {
      const std::string name = x == 'G' ? "gf256_n512" : "testcode";
      b.add({name, x == 'G' ? 4 : 2, kind});
      d.codes.push_back(name);
    }
    return true;
  }

  if (test == "core_fragment") {
    // Jobs as code:kind[:iterations], kind C (clean), N (noisy) or R (random),
    // one copy per job so that releases name their job. The default puts a
    // short frame between two long ones in page order; its pages come back
    // first and leave the free pages in two runs, neither as long as the
    // last frame.
    const std::string spec =
        plusarg("frames", "gf256_n512:R:5,gf64_n682_nm32:C,testcode:R,gf64_n682_w4:C");
    size_t at = 0;
    while (at < spec.size()) {
      size_t end = spec.find(',', at);
      if (end == std::string::npos) end = spec.size();
      const std::string token = spec.substr(at, end - at);
      at = end + 1;
      const size_t colon = token.find(':');
      if (colon == std::string::npos) throw std::runtime_error("+frames: " + token + " has no kind");
      std::string name = token.substr(0, colon);
      const char kind = token[colon + 1];
      const size_t iters_at = token.find(':', colon + 1);
      if (iters_at != std::string::npos) {
        const int iters = std::stoi(token.substr(iters_at + 1));
        auto base = code(name);
        name += "_it" + std::to_string(iters);
        if (!g_codes.count(name)) {
          auto variant = std::make_shared<Code>(*base);
          variant->prof.iter_limit = iters;
          variant->prof.name = name;
          g_codes[name] = variant;
        }
      }
      const LlrKind llr = kind == 'C' ? LLR_CLEAN : kind == 'N' ? LLR_NOISY : LLR_RANDOM;
      const int copy = kFragmentCopy0 + 2 * int(d.codes.size());
      if (copy >= kCopies) throw std::runtime_error("+frames: more jobs than copies");
      b.add({name, copy, llr});
      d.codes.push_back(name);
    }
    if (d.codes.size() < 2) throw std::runtime_error("+frames: at least two jobs needed");
    return true;
  }

  if (test == "core_largest") {
    const double sigma = std::stod(plusarg("sigma", "0.55"));
    std::mt19937 rng(seed);
    b.add({"small64", 2, LLR_CLEAN});
    b.add(given("gf64_n682_w4full", 6, zero_word_llr(*code("gf64_n682_w4full"), sigma, rng)));
    b.add({"small64", 2, LLR_NOISY});
    d.codes = {"small64", "gf64_n682_w4full", "small64"};
    return true;
  }

  if (test == "core_large_pair") {
    // 27 + 16 pages cannot share the 32 pages, 16 + 1 can. Low noise keeps
    // the largest frame to one or two iterations.
    const double sigma = std::stod(plusarg("sigma", "0.3"));
    std::mt19937 rng(seed);
    d.codes = {"gf64_n682_w4full", "gf64_n682_nm32", "small64"};
    const int copies[] = {6, 4, 2};
    for (size_t i = 0; i < d.codes.size(); ++i)
      b.add(given(d.codes[i], copies[i], zero_word_llr(*code(d.codes[i]), sigma, rng)));

    // The 27-page frame behind a 16-page and a 12-page frame that run all
    // their iterations, a test-code frame behind it, then a 12-page frame
    // behind the test-code and 27-page pair
    const std::string g12 = nm_variant("gf256_n512", 32);
    b.add({"gf64_n682_nm32", 4, LLR_RANDOM});
    b.add({g12, 8, LLR_RANDOM});
    b.add(given("gf64_n682_w4full", 6, zero_word_llr(*code("gf64_n682_w4full"), sigma, rng)));
    b.add({"testcode", 10, LLR_CLEAN});
    b.add({g12, 8, LLR_CLEAN});
    for (const std::string& name : {std::string("gf64_n682_nm32"), g12, std::string("gf64_n682_w4full"), std::string("testcode"), g12})
      d.codes.push_back(name);
    return true;
  }

  if (test == "core_stage_abort") {
    const std::string g12 = nm_variant("gf256_n512", 32);
    // A 16-page and a 12-page frame run all their iterations and leave 4
    // pages free. The 12-page frames behind them stage on their 4 channel
    // pages and wait for their C2V pages, and each is aborted there: by
    // software during its stream once the C2V group waits, by an abort beat,
    // and by software once the former is done. The 27-page frame that
    // follows needs every page back.
    b.add({"gf64_n682_nm32", 4, LLR_RANDOM});
    b.add({g12, 8, LLR_RANDOM});
    JobSpec early{g12, 8, LLR_NOISY};
    early.abort_on = kFrameC2vWait;
    early.abort_offset = std::stoi(plusarg("wait_abort_offset", "20"));
    b.add(early);
    JobSpec cut{g12, 8, LLR_NOISY};
    cut.llr_abort = true;
    b.add(cut);
    JobSpec staged{g12, 8, LLR_NOISY};
    staged.abort_on = kFrameFormed;
    staged.abort_offset = std::stoi(plusarg("formed_abort_offset", "0"));
    b.add(staged);
    b.add({"testcode", 10, LLR_CLEAN});
    std::mt19937 rng(seed);
    const std::vector<int8_t> large = zero_word_llr(*code("gf64_n682_w4full"), 0.3, rng);
    b.add(given("gf64_n682_w4full", 6, large));

    // The 27-page frame takes the slot of a short test-code frame before
    // the 16-page frame beside it returns the pages it still needs, and is
    // aborted while it holds the slot unmapped
    b.add({"gf64_n682_nm32", 4, LLR_RANDOM});
    b.add({"testcode", 10, LLR_CLEAN});
    JobSpec in_slot = given("gf64_n682_w4full", 6, large);
    in_slot.abort_on = kFrameSlotGrant;
    in_slot.abort_offset = std::stoi(plusarg("slot_abort_offset", "20"));
    b.add(in_slot);
    b.add({"testcode", 10, LLR_NOISY});
    d.codes = {"gf64_n682_nm32", g12, g12, g12, g12, "testcode",
               "gf64_n682_w4full", "gf64_n682_nm32", "testcode", "gf64_n682_w4full", "testcode"};
    g_bench = &b;
    return true;
  }

  if (test == "core_stage_abort_sweep") {
    const std::string g12 = nm_variant("gf256_n512", 32);
    // A 16-page frame and a 12-page frame that stops after one iteration
    // leave 4 pages free. The third frame, 12 pages, stages on its 4 channel
    // pages, renews the slot of the 12-page frame once that frame is sealed
    // and is mapped only from that frame's returned pages.
    d.codes = {iter_variant("gf64_n682_nm32", 2), iter_variant(g12, 1), g12};
    b.add({d.codes[0], 4, LLR_RANDOM});
    b.add({d.codes[1], 8, LLR_RANDOM});
    b.add({d.codes[2], 6, LLR_NOISY});
    g_bench = &b;
    return true;
  }

  if (test == "core_stage_reset") {
    const std::string g12 = nm_variant("gf256_n512", 32);
    // The frames of the abort case without the aborts; the test list resets
    // the core at chosen cycles and sends the jobs again after each reset
    b.add({"gf64_n682_nm32", 4, LLR_RANDOM});
    b.add({g12, 8, LLR_RANDOM});
    b.add({g12, 8, LLR_NOISY});
    b.add({"testcode", 10, LLR_CLEAN});
    std::mt19937 rng(seed);
    b.add(given("gf64_n682_w4full", 6, zero_word_llr(*code("gf64_n682_w4full"), 0.3, rng)));
    d.codes = {"gf64_n682_nm32", g12, g12, "testcode", "gf64_n682_w4full"};
    return true;
  }

  if (test == "core_eight_frames") {
    const std::string g12 = nm_variant("gf256_n512", 32);
    // A GF(256) frame runs all its iterations while test-code frames decode
    // beside it and finish, so the core runs out of frame identifiers and
    // the last jobs reuse the identifiers of earlier test-code frames
    b.add({g12, 8, LLR_RANDOM});
    d.codes = {g12};
    const int behind = std::stoi(plusarg("behind", "9"));
    for (int i = 0; i < behind; ++i) {
      b.add({"testcode", 10, i % 2 ? LLR_NOISY : LLR_CLEAN});
      d.codes.push_back("testcode");
    }
    return true;
  }

  return false;
}

// -----------------------------------------------------------------------------
// Checks after the run
// -----------------------------------------------------------------------------
bool check_squash(const std::string& test) {
  const Directed& d = g_directed;
  const Code& c = *code("squash_l9");
  const int layers = c.der.layers;
  const int conv_iter = d.past.iters - 1;
  const int conv_seq = conv_iter * layers + kLongLayer;
  bool ok = true;
  auto fail_line = [&](const std::string& why) {
    std::printf("FAIL %s: %s\n", test.c_str(), why.c_str());
    ok = false;
  };

  // Retirement: the stop follows the retirement of layer 9
  uint64_t retire9 = kNever;
  uint64_t stop_at = kNever;
  int stop_seq = -1;
  int retired_after = 0;
  for (const RetireEvent& r : g_probe.retire) {
    if (r.kind == 1 && r.seq == conv_seq) retire9 = r.cycle;
    if (r.kind == 1 && r.seq > conv_seq) retired_after++;
    if (r.kind == 2 && stop_at == kNever) {
      stop_at = r.cycle;
      stop_seq = r.seq;
    }
  }
  if (retire9 == kNever) fail_line("layer 9 of iteration " + std::to_string(d.past.iters) + " never retired");
  if (stop_seq != conv_seq + 1)
    fail_line("the frame stopped after layer sequence " + std::to_string(stop_seq - 1) + ", the model converges at " +
              std::to_string(conv_seq));

  // The squashed layer: its C2V writes and decisions against retirement of layer 9
  uint64_t c2v_first = kNever, c2v_last = 0, dec_first = kNever, dec_last = 0;
  int c2v_count = 0;
  std::map<int, int> squashed;
  for (const EdgeEvent& e : g_probe.c2v)
    if (e.job == 0 && e.iter == conv_iter && e.layer == kShortLayer) {
      c2v_first = std::min(c2v_first, e.cycle);
      c2v_last = std::max(c2v_last, e.cycle);
      c2v_count++;
    }
  for (const EdgeEvent& e : g_probe.dec)
    if (e.job == 0 && e.iter == conv_iter && e.layer == kShortLayer) {
      dec_first = std::min(dec_first, e.cycle);
      dec_last = std::max(dec_last, e.cycle);
      squashed[e.col] = e.sym;
    }
  const int short_edges = 2 * 3;
  std::printf("%s: layer 9 of iteration %d retired at cycle %s and stopped the frame at %s; layer 10 of that "
              "iteration issued %d C2V writes (cycles %s to %s) and %zu decisions (cycles %s to %s); %d later layers "
              "retired\n",
              test.c_str(), d.past.iters, cycle_text(retire9).c_str(), cycle_text(stop_at).c_str(), c2v_count,
              cycle_text(c2v_first).c_str(), cycle_text(c2v_count ? c2v_last : kNever).c_str(), squashed.size(),
              cycle_text(dec_first).c_str(), cycle_text(squashed.empty() ? kNever : dec_last).c_str(), retired_after);
  if (c2v_count == short_edges && retire9 != kNever)
    std::printf("%s: layer 10 %s its C2V writes before layer 9 retired (%lld cycles)\n", test.c_str(),
                c2v_last < retire9 ? "finished" : "did not finish", (long long)retire9 - (long long)c2v_last);

  // Squashed decisions as the model computes them, and the flip they carry
  int flips = 0;
  for (const auto& e : d.past.next) {
    auto it = squashed.find(e.first);
    if (it == squashed.end()) continue;
    if (it->second != e.second)
      fail_line("squashed layer 10, column " + std::to_string(e.first) + ": decision " + std::to_string(it->second) +
                ", model past convergence " + std::to_string(e.second));
    if (it->second != d.past.decision[size_t(e.first)]) {
      flips++;
      std::printf("%s: squashed layer 10 decides column %d (%s) as %d, the converged decision is %d\n", test.c_str(),
                  e.first, e.first < c.der.k ? "info" : "parity", it->second, d.past.decision[size_t(e.first)]);
    }
  }
  if (d.flip_case && squashed.size() == size_t(short_edges) && flips == 0)
    fail_line("the model flips a decision in squashed layer 10 but the design's layer 10 does not");

  // Decisions of the retired layers form the model's codeword
  std::vector<int> best_seq(size_t(c.prof.n), -1);
  std::vector<uint8_t> decision(size_t(c.prof.n), 0);
  for (const EdgeEvent& e : g_probe.dec) {
    const int seq = e.iter * layers + e.layer;
    if (e.job != 0 || seq > conv_seq || seq < best_seq[size_t(e.col)]) continue;
    best_seq[size_t(e.col)] = seq;
    decision[size_t(e.col)] = uint8_t(e.sym);
  }
  int differ = 0;
  for (int v = 0; v < c.prof.n; ++v) differ += decision[size_t(v)] != d.past.decision[size_t(v)];
  const bool codeword = spb::codeword_ok(c.prof, c.der, symbol_bits(decision, c.prof.m));
  std::printf("%s: decisions of the retired layers differ from the model in %d of %d columns; %s a codeword\n",
              test.c_str(), differ, c.prof.n, codeword ? "they form" : "they do not form");
  if (differ) fail_line(std::to_string(differ) + " decisions of retired layers differ from the model");
  if (!codeword) fail_line("the decisions of the retired layers are not a codeword");
  return ok;
}

bool check_code_switch(const std::string& test) {
  const Directed& d = g_directed;
  const auto& p = g_probe;
  bool ok = true;
  uint64_t worst = 0;
  for (size_t i = 1; i < d.codes.size(); ++i) {
    const uint64_t last = probe_get(p.last_edge, int(i) - 1);
    const uint64_t first = probe_get(p.first_edge, int(i));
    if (last == kNever || first == kNever) {
      std::printf("FAIL %s: job %zu or %zu never reached the check node array\n", test.c_str(), i - 1, i);
      return false;
    }
    // Idle cycles between consecutive jobs, and between the job whose slot
    // the new job takes and the new job
    const uint64_t gap = first > last ? idle_between(last, first) : 0;
    uint64_t freed = 0;
    for (size_t j = 0; j < i; ++j) {
      const uint64_t l = probe_get(p.last_edge, int(j));
      if (l < first) freed = std::max(freed, l);
    }
    const uint64_t slot_gap = freed ? idle_between(freed, first) : 0;
    const bool change = d.codes[i] != d.codes[i - 1];
    std::printf("%s: %s -> %s: first edge %llu, previous job's last edge %llu, idle %llu cycles; "
                "idle since the last frame ended %llu cycles\n",
                test.c_str(), d.codes[i - 1].c_str(), d.codes[i].c_str(), (unsigned long long)first,
                (unsigned long long)last, (unsigned long long)gap, (unsigned long long)slot_gap);
    if (change) worst = std::max(worst, std::max(gap, slot_gap));
  }
  std::printf("%s: at most %llu idle cycles at the check node array input at a code change (limit %d)\n",
              test.c_str(), (unsigned long long)worst, kSwitchIdleLimit);
  if (worst > uint64_t(kSwitchIdleLimit)) {
    std::printf("FAIL %s: a code change idles the check node array for %llu cycles, limit %d\n", test.c_str(),
                (unsigned long long)worst, kSwitchIdleLimit);
    ok = false;
  }
  return ok;
}

// -----------------------------------------------------------------------------
// Frames waiting on split free pages
// -----------------------------------------------------------------------------
// Message pages of a frame (Microarchitecture, Section 2.1)
int frame_pages(const Code& c) {
  const int words = (c.prof.n + c.prof.edges) * (c.prof.nm > 16 ? 2 : 1);
  return (words + kPageWords - 1) / kPageWords;
}

// Longest run of free pages, counted cyclically
int longest_free_run(const std::vector<int>& owner) {
  int best = 0;
  for (int start = 0; start < kMessagePages; ++start) {
    int run = 0;
    while (run < kMessagePages && owner[size_t((start + run) % kMessagePages)] < 0) run++;
    best = std::max(best, run);
  }
  return best;
}

// A frame holds its pages from the start of its staging to the release of
// its copy at the end of decoding. Once the free total covers a job at the
// head of staging, the job could stage, so idle cycles at the array count
// against it while it waits and fewer than two earlier frames issue. For the
// split, every frame is placed on consecutive pages at the first start that
// fits from behind the previous frame, so a job that meets free pages in runs
// shorter than itself is one that a contiguous placement holds back.
bool check_fragment(const std::string& test) {
  const Directed& d = g_directed;
  const auto& p = g_probe;
  const size_t jobs = d.codes.size();
  std::vector<int> pages(jobs);
  for (size_t i = 0; i < jobs; ++i) pages[i] = frame_pages(*code(d.codes[i]));

  // Take and return events in cycle order, returns first within a cycle
  struct PageEvent {
    uint64_t cycle;
    int take;
    size_t job;
  };
  std::vector<PageEvent> events;
  std::vector<uint64_t> returned(jobs, kNever);
  for (size_t i = 0; i < jobs; ++i) {
    const uint64_t start = probe_get(p.stage_start, int(i));
    if (start == kNever) {
      std::printf("FAIL %s: job %zu never started staging\n", test.c_str(), i);
      return false;
    }
    events.push_back({start, 1, i});
  }
  for (const ReleaseEvent& r : g_releases) {
    const int job = (r.copy - kFragmentCopy0) / 2;
    if (r.copy < kFragmentCopy0 || r.copy % 2 || job >= int(jobs) || returned[size_t(job)] != kNever) {
      std::printf("FAIL %s: release of copy %d at cycle %llu belongs to no job\n", test.c_str(), r.copy,
                  (unsigned long long)r.cycle);
      return false;
    }
    returned[size_t(job)] = r.cycle;
    events.push_back({r.cycle, 0, size_t(job)});
  }
  std::stable_sort(events.begin(), events.end(), [](const PageEvent& a, const PageEvent& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.take < b.take;
  });

  bool ok = true;
  int split_cases = 0;
  uint64_t latest_end = 0;
  for (size_t i = 1; i < jobs; ++i) {
    latest_end = std::max(latest_end, probe_get(p.last_edge, int(i) - 1));
    const uint64_t first = probe_get(p.first_edge, int(i));
    if (first == kNever || latest_end == kNever) {
      std::printf("FAIL %s: job %zu or an earlier job never reached the check node array\n", test.c_str(), i);
      return false;
    }

    // Head of staging once accepted and the previous frame is staged
    const uint64_t head = std::max(i < p.accept.size() ? p.accept[i] : 0, probe_get(p.stage_done, int(i) - 1));

    // Free total and consecutive placement of the earlier frames
    std::vector<int> owner(kMessagePages, -1);
    std::vector<int> base(jobs, -1);
    int next_start = 0;
    int held = 0;
    uint64_t cover = kNever;
    int cover_free = 0;
    int cover_run = 0;
    auto settle = [&](uint64_t now) {
      if (cover != kNever || now < head || kMessagePages - held < pages[i]) return;
      cover = now;
      cover_free = kMessagePages - held;
      cover_run = longest_free_run(owner);
    };
    for (const PageEvent& e : events) {
      if (e.job >= i) continue;
      if (e.cycle > head) settle(head);
      if (e.take) {
        held += pages[e.job];
        for (int s = 0; s < kMessagePages && base[e.job] < 0; ++s) {
          const int from = (next_start + s) % kMessagePages;
          bool fits = true;
          for (int k = 0; k < pages[e.job]; ++k) fits = fits && owner[size_t((from + k) % kMessagePages)] < 0;
          if (fits) base[e.job] = from;
        }
        if (base[e.job] < 0) {
          // Placed only by total: the contiguous model has no run for it
          for (int k = 0, s = 0; k < pages[e.job] && s < kMessagePages; ++s)
            if (owner[size_t(s)] < 0) owner[size_t(s)] = int(e.job), ++k;
        } else {
          for (int k = 0; k < pages[e.job]; ++k) owner[size_t((base[e.job] + k) % kMessagePages)] = int(e.job);
          next_start = (base[e.job] + pages[e.job]) % kMessagePages;
        }
      } else {
        held -= pages[e.job];
        for (int& o : owner)
          if (o == int(e.job)) o = -1;
      }
      settle(e.cycle);
    }
    settle(head);

    // Idle while the job waits and a decoding slot holds no earlier frame
    uint64_t idle = 0;
    uint64_t short_since = kNever;
    if (cover != kNever) {
      for (uint64_t c = cover + 1; c < first; ++c) {
        int issuing = 0;
        for (size_t j = 0; j < i; ++j)
          issuing += probe_get(p.first_edge, int(j)) <= c && c <= probe_get(p.last_edge, int(j));
        if (issuing >= kSlots) continue;
        if (short_since == kNever) short_since = c;
        idle += c >= p.busy.size() || !p.busy[size_t(c)];
      }
    }
    const bool split = cover != kNever && cover_run < pages[i];
    std::printf("%s: job %zu (%s, %d pages): head of staging %s, free pages cover it at %s (%d free, longest run "
                "%d), staged %s, first edge %llu, %llu cycles after the cover; a slot holds no earlier frame from %s, "
                "earlier frames issue until %llu; %llu idle cycles while it waits with a slot empty\n",
                test.c_str(), i, d.codes[i].c_str(), pages[i], cycle_text(head).c_str(), cycle_text(cover).c_str(),
                cover_free, cover_run, cycle_text(probe_get(p.stage_start, int(i))).c_str(),
                (unsigned long long)first, (unsigned long long)(cover != kNever && first > cover ? first - cover : 0),
                cycle_text(short_since).c_str(), (unsigned long long)latest_end, (unsigned long long)idle);
    if (!split) continue;
    split_cases++;
    if (idle > uint64_t(kSwitchIdleLimit)) {
      std::printf("FAIL %s: the check node array idles %llu cycles while job %zu (%d pages) waits with %d free "
                  "pages in runs of at most %d (limit %d)\n",
                  test.c_str(), (unsigned long long)idle, i, pages[i], cover_free, cover_run, kSwitchIdleLimit);
      ok = false;
    }
  }
  if (split_cases == 0) {
    std::printf("FAIL %s: no job met free pages that cover it only in shorter runs\n", test.c_str());
    ok = false;
  }
  return ok;
}

void report_frames(const std::string& test, Bench& b) {
  const Directed& d = g_directed;
  const auto& p = g_probe;
  const std::vector<uint64_t>& results = b.result_cycles();
  for (size_t i = 0; i < d.codes.size(); ++i) {
    const uint64_t first = probe_get(p.first_edge, int(i));
    const uint64_t last = probe_get(p.last_edge, int(i));
    std::printf("%s: job %zu (%s) accepted %s, staged %s to %s, edges %s to %s, result %s\n", test.c_str(), i,
                d.codes[i].c_str(), cycle_text(i < p.accept.size() ? p.accept[i] : kNever).c_str(),
                cycle_text(probe_get(p.stage_start, int(i))).c_str(), cycle_text(probe_get(p.stage_done, int(i))).c_str(),
                cycle_text(first).c_str(), cycle_text(last).c_str(),
                cycle_text(i < results.size() ? results[i] : kNever).c_str());
  }
}

void report_pair_wait(const std::string& test, Bench& b) {
  const Directed& d = g_directed;
  const auto& p = g_probe;
  const std::vector<uint64_t>& results = b.result_cycles();
  const std::vector<uint64_t> idle = waiting_idle(d.codes.size());
  for (size_t i = 1; i < d.codes.size(); ++i) {
    // The former is free once the previous frame is staged and the job is in
    const uint64_t ready = std::max(i < p.accept.size() ? p.accept[i] : 0, probe_get(p.stage_done, int(i) - 1));
    const uint64_t start = probe_get(p.stage_start, int(i));
    const uint64_t first = probe_get(p.first_edge, int(i));
    const uint64_t prev_last = probe_get(p.last_edge, int(i) - 1);
    if (start == kNever || first == kNever || prev_last == kNever) continue;
    std::printf("%s: job %zu, %s after %s waits %llu cycles to stage (the previous result left at %s); the array "
                "idles %llu cycles between the two frames, %llu with a slot empty while the job waits\n",
                test.c_str(), i, d.codes[i].c_str(), d.codes[i - 1].c_str(),
                (unsigned long long)(start > ready ? start - ready : 0),
                cycle_text(i - 1 < results.size() ? results[i - 1] : kNever).c_str(),
                (unsigned long long)(first > prev_last ? idle_between(prev_last, first) : 0),
                (unsigned long long)idle[i]);
  }
}

// A frame that stages on its channel pages beside a 16-page and a 12-page
// frame does so before either ends
bool check_stage_beside(const std::string& test, size_t job) {
  const auto& p = g_probe;
  const uint64_t start = probe_get(p.stage_start, int(job));
  const uint64_t ends = std::min(probe_get(p.last_edge, 0), probe_get(p.last_edge, 1));
  std::printf("%s: job %zu staged at %s, the first of the two frames before it issued its last edge at %s\n",
              test.c_str(), job, cycle_text(start).c_str(), cycle_text(ends).c_str());
  if (start == kNever || start >= ends) {
    std::printf("FAIL %s: job %zu staged only after a frame of the pair before it had finished\n", test.c_str(), job);
    return false;
  }
  return true;
}

void report_waiting(const std::string& test) {
  const Directed& d = g_directed;
  const std::vector<uint64_t> idle = waiting_idle(d.codes.size());
  for (size_t i = 0; i < d.codes.size(); ++i)
    std::printf("%s: job %zu (%s), input in at %s, first edge %s, %llu idle cycles with a slot empty while it "
                "waits\n",
                test.c_str(), i, d.codes[i].c_str(), cycle_text(probe_get(g_probe.input_done, int(i))).c_str(),
                cycle_text(probe_get(g_probe.first_edge, int(i))).c_str(), (unsigned long long)idle[i]);
}

// Each abort placed on a frame event lands before the frame's mapped mark
bool check_event_aborts(const std::string& test, Bench& b) {
  bool ok = true;
  const char* names[kFrameEvents] = {"its C2V group waits", "it takes a slot", "it is mapped", "it leaves its slot",
                                     "its former is done", "its slot grant is due"};
  for (size_t i = 0; i < b.jobs().size(); ++i) {
    const JobSpec& spec = b.jobs()[i].spec;
    if (spec.abort_on < 0) continue;
    const uint64_t event = frame_event_at(int(i), spec.abort_on);
    const uint64_t wait = frame_event_at(int(i), kFrameC2vWait);
    const uint64_t mapped = frame_event_at(int(i), kFrameMapped);
    const uint64_t abort = event == kNever ? kNever : event + 1 + uint64_t(spec.abort_offset);
    std::printf("%s: job %zu aborted at %s, %d cycles after %s (cycle %s); C2V wait from %s, mapped %s\n",
                test.c_str(), i, cycle_text(abort).c_str(), spec.abort_offset + 1, names[spec.abort_on],
                cycle_text(event).c_str(), cycle_text(wait).c_str(), cycle_text(mapped).c_str());
    if (event == kNever) {
      std::printf("FAIL %s: job %zu never reached the event of its abort\n", test.c_str(), i);
      ok = false;
    } else if (wait == kNever || wait > abort || (mapped != kNever && mapped < abort)) {
      std::printf("FAIL %s: the abort of job %zu fell outside its C2V wait\n", test.c_str(), i);
      ok = false;
    }
  }
  return ok;
}

// Software aborts of the third frame at every cycle from its slot grant to
// the cycle after its mapped mark. The frames run once from reset up to the
// cycle of the grant; there the process forks, and each child places its
// abort that many cycles after the grant, runs the frames to the end against
// the model and reports its events. A first child runs without an abort and
// gives the mapped mark. The parent takes the first offset itself, so that
// its coverage holds an abort of an unmapped frame.
struct SweepRun {
  int ok = 0;
  uint64_t grant = kNever;
  uint64_t abort = kNever;
  uint64_t mapped = kNever;
  uint64_t leave = kNever;
};

SweepRun sweep_report(Bench& b, size_t target) {
  SweepRun r;
  r.ok = !b.failed();
  r.grant = frame_event_at(int(target), kFrameSlotGrant);
  r.abort = b.abort_driven(target);
  r.mapped = frame_event_at(int(target), kFrameMapped);
  r.leave = frame_event_at(int(target), kFrameLeave);
  return r;
}

bool run_abort_sweep(const std::string& test, Bench& b) {
  const size_t target = 2;
  const uint64_t from = std::stoull(plusarg("sweep_from", "0"));
  const uint64_t to = std::stoull(plusarg("sweep_to", "100000"));
  const uint64_t reference_cycles = 1024;
  bool child = false;
  bool forked = false;
  bool ok = true;
  uint64_t grant = kNever;
  uint64_t window = 0;
  uint64_t last = 0;
  int report_pipe = -1;
  std::vector<std::pair<uint64_t, SweepRun>> runs;
  auto fail_line = [&](const std::string& why) {
    std::printf("FAIL %s: %s\n", test.c_str(), why.c_str());
    ok = false;
  };

  // Child with one offset, or none; the parent gets its report
  auto fork_run = [&](bool abort, uint64_t offset, SweepRun& report) {
    int channel[2];
    if (pipe(channel) != 0) throw std::runtime_error("pipe failed");
    std::fflush(stdout);
    const pid_t pid = fork();
    if (pid < 0) throw std::runtime_error("fork failed");
    if (pid == 0) {
      close(channel[0]);
      child = true;
      report_pipe = channel[1];
      if (abort) {
        b.expect_abort(target);
        b.abort_in(target, offset);
      } else {
        b.stop_at = b.cycle() + reference_cycles;
      }
      return true;
    }
    close(channel[1]);
    const bool read = ::read(channel[0], &report, sizeof report) == ssize_t(sizeof report);
    close(channel[0]);
    int status = 0;
    waitpid(pid, &status, 0);
    if (!read || !WIFEXITED(status) || WEXITSTATUS(status) != 0) report.ok = 0;
    return false;
  };

  b.before_edge = [&](int kind, size_t job) {
    if (kind != kFrameGrantDue || job != target || forked) return;
    forked = true;
    grant = b.cycle();

    // Mapped mark without an abort
    SweepRun reference;
    if (fork_run(false, 0, reference)) return;
    if (!reference.ok) {
      fail_line("the run without an abort failed");
      return;
    }
    if (reference.grant != grant || reference.mapped == kNever || reference.mapped <= grant) {
      fail_line("without an abort job " + std::to_string(target) + " takes a slot at " + cycle_text(reference.grant) +
                " and is mapped at " + cycle_text(reference.mapped) + ", so it never holds a slot unmapped");
      return;
    }
    window = reference.mapped - grant;
    last = std::min(to, window + 1);
    std::printf("%s: without an abort job %zu takes a slot at cycle %llu and is mapped %llu cycles later; offsets "
                "%llu to %llu\n",
                test.c_str(), target, (unsigned long long)grant, (unsigned long long)window,
                (unsigned long long)from, (unsigned long long)last);
    if (from > last) {
      fail_line("offset " + std::to_string(from) + " lies beyond the cycle after the mapped mark");
      return;
    }

    // One child per offset after the first
    for (uint64_t offset = from + 1; offset <= last; ++offset) {
      SweepRun report;
      if (fork_run(true, offset, report)) return;
      runs.push_back({offset, report});
    }
    b.expect_abort(target);
    b.abort_in(target, from);
  };

  b.run();
  b.before_edge = nullptr;
  if (child) {
    const SweepRun report = sweep_report(b, target);
    const bool sent = write(report_pipe, &report, sizeof report) == ssize_t(sizeof report);
    std::fflush(stdout);
    _exit(sent && report.ok ? 0 : 1);
  }
  if (!forked) fail_line("job " + std::to_string(target) + " never took a slot");
  if (!ok || b.failed() || !forked) return false;
  runs.insert(runs.begin(), {from, sweep_report(b, target)});

  // Each run: the grant of the fork, the abort at its offset inside the
  // window, the frame out of its slot after the abort
  std::vector<bool> hit(size_t(last - from + 1), false);
  uint64_t longest = 0;
  uint64_t unmapped = 0;
  for (const auto& [offset, r] : runs) {
    const std::string at = "with the abort " + std::to_string(offset) + " cycles after the grant, ";
    if (!r.ok) {
      fail_line(at + "the run failed");
      continue;
    }
    if (r.grant != grant || r.abort == kNever) {
      fail_line(at + "job " + std::to_string(target) + " takes its slot at " + cycle_text(r.grant) +
                " and is aborted at " + cycle_text(r.abort) + ", expected a grant at " + cycle_text(grant));
      continue;
    }
    const uint64_t measured = r.abort - r.grant;
    const bool inside = measured <= window ? r.mapped == kNever || r.mapped >= r.abort : r.mapped == grant + window;
    if (measured != offset || !inside) {
      fail_line(at + "the abort falls " + std::to_string(measured) + " cycles after the grant, mapped at " +
                cycle_text(r.mapped));
      continue;
    }
    if (r.leave == kNever || r.leave < r.abort) {
      fail_line(at + "job " + std::to_string(target) + " leaves its slot at " + cycle_text(r.leave));
      continue;
    }
    hit[size_t(offset - from)] = true;
    longest = std::max(longest, r.leave - r.abort);
    if (r.mapped == kNever || r.mapped > r.leave) unmapped++;
  }
  for (uint64_t offset = from; offset <= last; ++offset)
    if (!hit[size_t(offset - from)]) fail_line("no run aborted the frame " + std::to_string(offset) + " cycles after its grant");
  std::printf("%s: %zu runs, abort 0 to %llu cycles after the grant wanted, %llu to %llu run; the frame left its "
              "slot at most %llu cycles after its abort, unmapped in %llu runs\n",
              test.c_str(), runs.size(), (unsigned long long)(window + 1), (unsigned long long)from,
              (unsigned long long)last, (unsigned long long)longest, (unsigned long long)unmapped);
  return ok;
}

// False when a check fails; prints its own FAIL lines
bool directed_check(const std::string& test, Bench& b) {
  if (test.rfind("core_", 0) != 0) return true;
  report_frames(test, b);
  if (test == "core_stage_abort") {
    const bool events = check_event_aborts(test, b);
    return check_stage_beside(test, 2) && events;
  }
  if (test == "core_stage_reset") return check_stage_beside(test, 2);
  if (test == "core_eight_frames") report_waiting(test);
  if (test == "core_squash") return check_squash(test);
  if (test == "core_code_switch") {
    report_waiting(test);
    return check_code_switch(test);
  }
  if (test == "core_fragment") return check_fragment(test);
  if (test == "core_large_pair") report_pair_wait(test, b);
  return true;
}
