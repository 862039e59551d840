// =============================================================================
// tb_vn_unit.cpp : VN unit against the reference model
// =============================================================================
#include <deque>

#include "Vtb_vn_unit.h"
#include "../common/spb_engine_tb.h"

namespace {

constexpr int kSiblings = 3;

struct Edge {
  spb::Msg channel;
  spb::Msg sibling[kSiblings];
  int count = 0;
  spb::EngineCfg cfg;
  uint64_t tag = 0;
  spb::Msg expected;
};

struct Options {
  int nm           = 16;   // 0 draws n_m per edge
  int m            = 6;    // 0 draws the field per edge
  int edges        = 1000;
  int count        = -1;   // sibling count of every edge, -1 for a mix
  int backpressure = 0;
  int stall        = 0;    // cycles of each output stall
  int idle         = 0;
};

std::string test_name;
tb::Rng rng;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
spb::EngineCfg draw_cfg(const Options& options) { return tb::random_vn_cfg(rng, options.m, options.nm); }

int draw_count(const Options& options) {
  if (options.count >= 0) return options.count;
  const int roll = int(rng() % 100);
  if (roll < 10) return 0;
  if (roll < 55) return 1;
  if (roll < 80) return 2;
  return 3;
}

Edge random_edge(const Options& options) {
  Edge edge;
  edge.cfg = draw_cfg(options);
  edge.count = draw_count(options);
  edge.tag = rng();
  edge.channel = tb::random_msg(rng, edge.cfg.m, edge.cfg.nm, tb::random_style(rng));
  const int overlap[] = {0, 30, 60, 90, 100};
  for (int i = 0; i < kSiblings; ++i) {
    tb::MsgStyle style = tb::random_style(rng);
    edge.sibling[i] = tb::random_msg(rng, edge.cfg.m, edge.cfg.nm, style, tb::symbols_of(edge.channel),
                                     overlap[rng() % 5]);
  }

  edge.expected = edge.channel;
  for (int i = 0; i < edge.count; ++i) edge.expected = spb::vn(edge.expected, edge.sibling[i], edge.cfg);
  return edge;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
using Stats = tb::StreamStats;

Stats run(tb::Bench<Vtb_vn_unit>& bench, std::deque<Edge> edges, const Options& options) {
  tb::StreamTraffic traffic;
  traffic.idle = options.idle;
  traffic.backpressure = options.backpressure;
  traffic.stall = options.stall;
  traffic.item = "an edge";

  auto drive = [&](const Edge& edge) {
    tb::pack_msg(edge.channel, bench->in_channel.data(), rng);
    tb::pack_msg(edge.sibling[0], bench->in_sibling0.data(), rng);
    tb::pack_msg(edge.sibling[1], bench->in_sibling1.data(), rng);
    tb::pack_msg(edge.sibling[2], bench->in_sibling2.data(), rng);
    bench->in_count = uint8_t(edge.count);
    bench->in_cfg = uint32_t(tb::pack_cfg(edge.cfg));
    bench->in_tag = edge.tag;
  };

  auto check = [&](const Edge& edge, int index) {
    const spb::Msg seen = tb::unpack_msg(bench->out_msg.data(), edge.cfg.nm);
    if (tb::msg_equal(seen, edge.expected) && bench->out_tag == edge.tag) return;
    std::printf("edge %d, %d siblings, n_m %d, offset %d, GF(%d)\n", index, edge.count, edge.cfg.nm,
                edge.cfg.offset, 1 << edge.cfg.m);
    std::printf("  channel  %s\n", tb::msg_text(edge.channel).c_str());
    for (int i = 0; i < edge.count; ++i) std::printf("  sibling  %s\n", tb::msg_text(edge.sibling[i]).c_str());
    std::printf("  expected %s tag %016llx\n", tb::msg_text(edge.expected).c_str(), (unsigned long long)edge.tag);
    std::printf("  seen     %s tag %016llx\n", tb::msg_text(seen).c_str(), (unsigned long long)bench->out_tag);
    tb::fail(test_name, "output mismatch at edge " + std::to_string(index));
  };

  return tb::run_stream(bench, rng, std::move(edges), traffic, drive, check);
}

// Rows of four edges of one column weight, back to back
double measure(tb::Bench<Vtb_vn_unit>& bench, int nm, int count) {
  Options options;
  options.nm = nm;
  options.count = count;
  std::deque<Edge> edges;
  const int rows = 16;
  const int warmup = 4;
  for (int i = 0; i < 4 * rows; ++i) edges.push_back(random_edge(options));
  const Stats stats = run(bench, edges, options);
  const uint64_t span = stats.accept_cycle[4 * rows - 1 - 3] - stats.accept_cycle[4 * warmup];
  const double per_row = double(span) / double(rows - 1 - warmup);
  const uint64_t latency = stats.first_output - stats.accept_cycle[0];
  std::printf("VN unit n_m=%d column weight %d: %.2f cycles per row of four edges, latency %llu cycles\n", nm,
              count + 1, per_row, (unsigned long long)latency);
  return per_row;
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "vn_unit");
  rng.seed(tb::seed_arg(argc, argv));

  Options options;
  options.nm = int(tb::plusarg(argc, argv, "nm", 16));
  options.m = int(tb::plusarg(argc, argv, "m", 6));
  options.edges = int(tb::plusarg(argc, argv, "edges", 1000));
  options.count = int(tb::plusarg(argc, argv, "count", -1));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", 0));
  options.idle = int(tb::plusarg(argc, argv, "idle", 0));
  options.stall = int(tb::plusarg(argc, argv, "stall", 0));
  const bool rate = tb::plusarg(argc, argv, "rate", 1) != 0;

  if (options.nm && (options.nm < tb::kNmMin || options.nm > tb::kNmMax))
    tb::fail(test_name, "n_m out of range");
  if (options.count > kSiblings) tb::fail(test_name, "count above 3");

  tb::Bench<Vtb_vn_unit> bench(argc, argv, test_name, 5000000);
  bench->in_valid = 0;
  bench->out_ready = 0;
  bench.reset(5);

  // Row rate by column weight
  if (rate) {
    const std::vector<int> sizes = options.nm ? std::vector<int>{options.nm} : std::vector<int>{8, 16, 32};
    for (int nm : sizes) {
      for (int count : {1, 2, 3, 0}) {
        const double per_row = measure(bench, nm, count);
        if (count == 1 && per_row > double(nm))
          tb::fail(test_name, "weight-2 row interval above n_m");
      }
    }
  }

  std::deque<Edge> edges;
  for (int i = 0; i < options.edges; ++i) edges.push_back(random_edge(options));
  const Stats stats = run(bench, edges, options);
  std::printf("%d edges checked in %llu cycles, at most %d in flight\n", stats.checked,
              (unsigned long long)bench.cycle(), stats.max_in_flight);
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
