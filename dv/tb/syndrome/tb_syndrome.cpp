// =============================================================================
// tb_syndrome.cpp : row check against the reference model field
// =============================================================================
#include <deque>

#include "Vtb_syndrome.h"
#include "../common/spb_engine_tb.h"

namespace {

struct EdgeIn {
  uint8_t decision = 0;
  uint8_t coef = 1;
  int m = 6;
  int poly = 0x43;
  uint64_t tag = 0;
};

struct Row {
  std::vector<EdgeIn> edges;
  bool satisfied = false;
  uint64_t tag = 0;   // tag of the last edge
};

struct Options {
  int m            = 0;   // 0 draws the field per row
  int rows         = 3000;
  int backpressure = 0;
  int idle         = 0;
};

std::string test_name;
tb::Rng rng;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
uint64_t edge_tag(uint64_t row_bits, int pos, bool last, int coef) {
  uint64_t tag = row_bits;
  tag |= uint64_t(pos) << tb::kTagPosLsb;
  tag |= uint64_t(last) << tb::kTagPosLastLsb;
  tag |= uint64_t(coef) << tb::kTagCoefLsb;
  tag |= rng() & ((uint64_t(1) << tb::kTagCoefLsb) - 1);
  tag |= (rng() & ((uint64_t(1) << (tb::kTagPosLastLsb - 16)) - 1)) << 16;
  return tag;
}

// About half of the rows are solved for a zero sum through the last edge
Row random_row(const Options& options) {
  Row row;
  const int m = options.m ? options.m : (tb::chance(rng, 50) ? 6 : 8);
  const int q = 1 << m;
  const std::vector<int>& polys = m == 8 ? tb::kPolys256 : tb::kPolys64;
  const int poly = polys[rng() % polys.size()];
  const spb::Gf gf(m, poly);
  const int degree = tb::pick(rng, 2, 12);
  const bool solve = tb::chance(rng, 50);

  uint64_t row_bits = 0;
  row_bits |= (rng() & ((1u << tb::kTagFrameBits) - 1)) << tb::kTagFrameLsb;
  row_bits |= (rng() & ((1u << tb::kTagLayerBits) - 1)) << tb::kTagLayerLsb;
  row_bits |= (rng() & 0x3F) << tb::kTagIterLsb;
  row_bits |= (rng() & 0x7) << tb::kTagLaneLsb;

  uint8_t sum = 0;
  for (int pos = 0; pos < degree; ++pos) {
    EdgeIn edge;
    edge.m = m;
    edge.poly = poly;
    edge.coef = uint8_t(tb::pick(rng, 1, q - 1));
    edge.decision = uint8_t(tb::chance(rng, 10) ? 0 : rng() % uint64_t(q));
    if (pos == degree - 1 && solve) edge.decision = gf.mul(gf.inv(edge.coef), sum);
    sum ^= gf.mul(edge.coef, edge.decision);
    edge.tag = edge_tag(row_bits, pos, pos == degree - 1, edge.coef);
    row.edges.push_back(edge);
  }
  row.satisfied = sum == 0;
  row.tag = row.edges.back().tag;
  return row;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
struct Stats {
  uint64_t first_accept = 0;
  uint64_t last_accept = 0;
  uint64_t last_edge_accept = 0;
  uint64_t latency = 0;
  int accepted = 0;
  int checked = 0;
  int satisfied = 0;
};

Stats run(tb::Bench<Vtb_syndrome>& bench, const std::vector<Row>& rows, const Options& options) {
  Stats stats;
  std::deque<EdgeIn> edges;
  for (const Row& row : rows)
    for (const EdgeIn& edge : row.edges) edges.push_back(edge);
  std::deque<uint64_t> row_end_cycles;
  bool driving = false;
  EdgeIn current;
  uint64_t quiet = 0;

  while (stats.checked < int(rows.size())) {
    if (!driving && !edges.empty() && !tb::chance(rng, options.idle)) {
      current = edges.front();
      edges.pop_front();
      driving = true;
      bench->in_decision = current.decision;
      bench->in_coef = current.coef;
      bench->in_gf256 = current.m == 8;
      bench->in_poly = uint16_t(current.poly);
      bench->in_tag = current.tag;
    }
    bench->in_valid = driving;
    bench->out_ready = !tb::chance(rng, options.backpressure);
    bench.settle();

    const bool in_fire = bench->in_valid && bench->in_ready;
    const bool out_fire = bench->out_valid && bench->out_ready;

    if (out_fire) {
      const Row& row = rows[stats.checked];
      const bool fields_ok = bench->out_frame == tb::field(row.tag, tb::kTagFrameLsb, tb::kTagFrameBits)
                          && bench->out_layer == tb::field(row.tag, tb::kTagLayerLsb, tb::kTagLayerBits)
                          && bench->out_iter == tb::field(row.tag, tb::kTagIterLsb, 6)
                          && bench->out_lane == tb::field(row.tag, tb::kTagLaneLsb, 3);
      if (bench->out_satisfied != row.satisfied || !fields_ok) {
        std::printf("row %d, degree %zu, GF(%d) poly 0x%x\n", stats.checked, row.edges.size(),
                    1 << row.edges[0].m, row.edges[0].poly);
        for (const EdgeIn& edge : row.edges) std::printf("  h %3d d %3d\n", edge.coef, edge.decision);
        std::printf("  expected satisfied %d, seen %d, fields %s\n", row.satisfied, bench->out_satisfied,
                    fields_ok ? "match" : "differ");
        tb::fail(test_name, "row result mismatch at row " + std::to_string(stats.checked));
      }
      if (!row_end_cycles.empty()) {
        stats.latency = std::max(stats.latency, bench.cycle() - row_end_cycles.front());
        row_end_cycles.pop_front();
      }
      stats.satisfied += row.satisfied;
      ++stats.checked;
      quiet = 0;
    } else if (++quiet > 1000) {
      tb::fail(test_name, "no row result for 1000 cycles");
    }

    if (in_fire) {
      if (stats.accepted == 0) stats.first_accept = bench.cycle();
      stats.last_accept = bench.cycle();
      ++stats.accepted;
      if (tb::field(current.tag, tb::kTagPosLastLsb, 1)) row_end_cycles.push_back(bench.cycle());
      driving = false;
    }
    bench.tick();
  }
  return stats;
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "syndrome");
  rng.seed(tb::seed_arg(argc, argv));
  tb::check_polys(test_name);

  Options options;
  options.m = int(tb::plusarg(argc, argv, "m", 0));
  options.rows = int(tb::plusarg(argc, argv, "rows", 3000));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", 0));
  options.idle = int(tb::plusarg(argc, argv, "idle", 0));
  if (options.m != 0 && options.m != 6 && options.m != 8) tb::fail(test_name, "m must be 6 or 8");

  tb::Bench<Vtb_syndrome> bench(argc, argv, test_name, 5000000);
  bench->in_valid = 0;
  bench->out_ready = 0;
  bench.reset(5);

  // Throughput and latency without backpressure
  {
    Options plain = options;
    plain.backpressure = 0;
    plain.idle = 0;
    std::vector<Row> rows;
    for (int i = 0; i < 32; ++i) rows.push_back(random_row(plain));
    int edges = 0;
    for (const Row& row : rows) edges += int(row.edges.size());
    const Stats stats = run(bench, rows, plain);
    std::printf("row check: %d edges accepted in %llu cycles, row result %llu cycles after the last edge\n", edges,
                (unsigned long long)(stats.last_accept - stats.first_accept + 1),
                (unsigned long long)stats.latency);
    if (stats.last_accept - stats.first_accept + 1 != uint64_t(edges)) tb::fail(test_name, "not one edge per cycle");
  }

  std::vector<Row> rows;
  for (int i = 0; i < options.rows; ++i) rows.push_back(random_row(options));
  const Stats stats = run(bench, rows, options);
  std::printf("%d rows checked (%d satisfied) in %llu cycles\n", stats.checked, stats.satisfied,
              (unsigned long long)bench.cycle());
  if (stats.satisfied == 0 || stats.satisfied == stats.checked) tb::fail(test_name, "rows of one kind only");
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
