// =============================================================================
// tb_decision.cpp : decision engine against the reference model
// =============================================================================
#include <deque>

#include "Vtb_decision.h"
#include "../common/spb_engine_tb.h"

namespace {

struct Edge {
  spb::Msg u;
  spb::Msg c2v;
  spb::EngineCfg cfg;
  uint64_t tag = 0;
  uint8_t expected = 0;
  std::string what;
};

struct Options {
  int nm           = 16;   // 0 draws n_m per edge
  int m            = 6;    // 0 draws the field per edge
  int edges        = 4000;
  int backpressure = 0;
  int idle         = 0;
};

std::string test_name;
tb::Rng rng;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
spb::EngineCfg draw_cfg(const Options& options) {
  spb::EngineCfg cfg;
  cfg.m = options.m ? options.m : (tb::chance(rng, 50) ? 6 : 8);
  cfg.nm = options.nm ? options.nm : tb::pick(rng, tb::kNmMin, tb::kNmMax);
  cfg.budget = tb::pick(rng, cfg.nm, 2 * cfg.nm);
  cfg.offset = tb::pick(rng, 0, 127);
  return cfg;
}

Edge make_edge(const spb::EngineCfg& cfg, const spb::Msg& u, const spb::Msg& c2v, const std::string& what) {
  Edge edge;
  edge.u = u;
  edge.c2v = c2v;
  edge.cfg = cfg;
  edge.tag = rng();
  edge.what = what;
  edge.expected = spb::decide(u, c2v, cfg);
  return edge;
}

Edge random_edge(const Options& options) {
  const spb::EngineCfg cfg = draw_cfg(options);
  const spb::Msg u = tb::random_msg(rng, cfg.m, cfg.nm, tb::random_style(rng));
  const int overlap[] = {0, 25, 50, 90, 100};
  const spb::Msg c2v =
      tb::random_msg(rng, cfg.m, cfg.nm, tb::random_style(rng), tb::symbols_of(u), overlap[rng() % 5]);
  return make_edge(cfg, u, c2v, "random");
}

std::vector<Edge> directed_edges(const spb::EngineCfg& cfg) {
  std::vector<Edge> edges;
  const tb::MsgStyle style;
  const int nm = cfg.nm;

  // Every cost zero: the first U entry wins
  spb::Msg u = tb::random_msg(rng, cfg.m, nm, style);
  spb::Msg c2v = tb::random_msg(rng, cfg.m, nm, style, tb::symbols_of(u), 50);
  for (auto& entry : u.e) entry.cost = 0;
  for (auto& entry : c2v.e) entry.cost = 0;
  u.comp = 0;
  c2v.comp = 0;
  edges.push_back(make_edge(cfg, u, c2v, "all costs zero"));

  // Disjoint lists where every U candidate costs C2V.comp and every C2V
  // candidate costs U.comp: a tie goes to U, a lower U.comp to C2V
  u = tb::random_msg(rng, cfg.m, nm, style);
  std::vector<uint8_t> rest;
  for (int s = 0; s < (1 << cfg.m); ++s) {
    bool listed = false;
    for (const auto& entry : u.e) listed = listed || entry.sym == s;
    if (!listed) rest.push_back(uint8_t(s));
  }
  c2v = tb::random_msg(rng, cfg.m, nm, style, rest, 100);
  for (auto& entry : u.e) entry.cost = 0;
  for (auto& entry : c2v.e) entry.cost = 0;
  u.comp = 20;
  c2v.comp = 20;
  edges.push_back(make_edge(cfg, u, c2v, "C2V ties with U"));
  u.comp = 19;
  edges.push_back(make_edge(cfg, u, c2v, "C2V better than U"));
  for (int k = 0; k < nm; ++k) c2v.e[k].cost = uint8_t(k == 0 ? 0 : 1);
  u.comp = 21;
  edges.push_back(make_edge(cfg, u, c2v, "U better than C2V"));

  // The same symbols in both, costs reversed
  u = tb::random_msg(rng, cfg.m, nm, style);
  c2v = u;
  std::reverse(c2v.e.begin(), c2v.e.end());
  for (int k = 0; k < nm; ++k) c2v.e[k].cost = u.e[k].cost;
  edges.push_back(make_edge(cfg, u, c2v, "same symbols"));

  // Saturated costs
  u = tb::random_msg(rng, cfg.m, nm, style);
  c2v = tb::random_msg(rng, cfg.m, nm, style, tb::symbols_of(u), 50);
  for (auto& entry : u.e) entry.cost = 127;
  for (auto& entry : c2v.e) entry.cost = 127;
  u.comp = 127;
  c2v.comp = 127;
  edges.push_back(make_edge(cfg, u, c2v, "saturated"));

  // Ties everywhere
  tb::MsgStyle ties;
  ties.cost_max = 1;
  ties.comp_extra = 1;
  for (int i = 0; i < 8; ++i) {
    u = tb::random_msg(rng, cfg.m, nm, ties);
    c2v = tb::random_msg(rng, cfg.m, nm, ties, tb::symbols_of(u), 50);
    edges.push_back(make_edge(cfg, u, c2v, "ties"));
  }
  return edges;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
using Stats = tb::StreamStats;

Stats run(tb::Bench<Vtb_decision>& bench, std::deque<Edge> edges, const Options& options) {
  tb::StreamTraffic traffic;
  traffic.idle = options.idle;
  traffic.backpressure = options.backpressure;
  traffic.quiet_limit = 1000;
  traffic.item = "an edge";

  auto drive = [&](const Edge& edge) {
    tb::pack_msg(edge.u, bench->in_u.data(), rng);
    tb::pack_msg(edge.c2v, bench->in_c2v.data(), rng);
    bench->in_cfg = uint32_t(tb::pack_cfg(edge.cfg));
    bench->in_tag = edge.tag;
  };

  auto check = [&](const Edge& edge, int index) {
    if (bench->out_sym == edge.expected && bench->out_tag == edge.tag) return;
    std::printf("edge %d (%s), n_m %d, GF(%d)\n", index, edge.what.c_str(), edge.cfg.nm, 1 << edge.cfg.m);
    std::printf("  U        %s\n", tb::msg_text(edge.u).c_str());
    std::printf("  C2V      %s\n", tb::msg_text(edge.c2v).c_str());
    std::printf("  expected %d tag %016llx\n", edge.expected, (unsigned long long)edge.tag);
    std::printf("  seen     %d tag %016llx\n", bench->out_sym, (unsigned long long)bench->out_tag);
    tb::fail(test_name, "decision mismatch at edge " + std::to_string(index));
  };

  return tb::run_stream(bench, rng, std::move(edges), traffic, drive, check);
}

// Back-to-back edges of one n_m without backpressure
void measure(tb::Bench<Vtb_decision>& bench, int nm, int m) {
  Options options;
  options.nm = nm;
  options.m = m;
  std::deque<Edge> edges;
  const int count = 32;
  for (int i = 0; i < count; ++i) edges.push_back(random_edge(options));
  const Stats stats = run(bench, edges, options);
  const double interval = double(stats.last_accept - stats.first_accept) / (count - 1);
  const int chunks = (nm + 7) / 8;
  std::printf("decision n_m=%d: one edge per %.2f cycles (longest %llu), latency %llu cycles\n", nm, interval,
              (unsigned long long)stats.max_gap, (unsigned long long)(stats.first_output - stats.first_accept));
  if (stats.max_gap > uint64_t(chunks)) tb::fail(test_name, "decision interval above ceil(n_m / 8)");
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "decision");
  rng.seed(tb::seed_arg(argc, argv));

  Options options;
  options.nm = int(tb::plusarg(argc, argv, "nm", 16));
  options.m = int(tb::plusarg(argc, argv, "m", 6));
  options.edges = int(tb::plusarg(argc, argv, "edges", 4000));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", 0));
  options.idle = int(tb::plusarg(argc, argv, "idle", 0));
  const bool rate = tb::plusarg(argc, argv, "rate", 1) != 0;

  if (options.nm && (options.nm < tb::kNmMin || options.nm > tb::kNmMax))
    tb::fail(test_name, "n_m out of range");
  if (options.m != 0 && options.m != 6 && options.m != 8) tb::fail(test_name, "m must be 6 or 8");

  tb::Bench<Vtb_decision> bench(argc, argv, test_name, 5000000);
  bench->in_valid = 0;
  bench->out_ready = 0;
  bench.reset(5);

  if (rate) {
    const std::vector<int> sizes = options.nm ? std::vector<int>{options.nm} : std::vector<int>{8, 9, 16, 17, 32};
    for (int nm : sizes) measure(bench, nm, options.m ? options.m : 8);
  }

  std::deque<Edge> edges;
  std::vector<int> sizes = options.nm ? std::vector<int>{options.nm} : std::vector<int>{8, 9, 16, 24, 31, 32};
  for (int nm : sizes) {
    Options fixed = options;
    fixed.nm = nm;
    for (const Edge& edge : directed_edges(draw_cfg(fixed))) edges.push_back(edge);
  }
  for (int i = 0; i < options.edges; ++i) edges.push_back(random_edge(options));

  const Stats stats = run(bench, edges, options);
  std::printf("%d edges checked in %llu cycles\n", stats.checked, (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
