// =============================================================================
// tb_fb_unit.cpp : forward-backward unit testbench against the reference model
// =============================================================================
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_fb_unit.h"
#include "spb_alg.h"
#include "spb_cn_tb.h"

namespace {

using namespace cntb;

constexpr int kDegMin = 2;
constexpr int kDegMax = 12;
constexpr uint64_t kCycleLimit = 20000000;

// Edge tag fields, bit 0 first: coef_inv 8, coef 8, col 10, edge_id 12,
// pos_last 1, pos 4, lane 3, iter 6, layer 10, frame 2
constexpr int kTagPosLast = 38;
constexpr int kTagPos = 39;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options : CnOptions {
  int dmin = kDegMin;
  int dmax = kDegMax;
  int rows = 300;
};

Options parse(int argc, char** argv) {
  Options opt;
  opt.test = "fb_unit";
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string v;
    if (parse_common(arg, &opt)) continue;
    if (arg_value(arg, "+dmin=", &v)) opt.dmin = std::stoi(v);
    else if (arg_value(arg, "+dmax=", &v)) opt.dmax = std::stoi(v);
    else if (arg_value(arg, "+rows=", &v)) opt.rows = std::stoi(v);
  }
  return opt;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
struct Row {
  spb::EngineCfg cfg;
  std::vector<spb::Msg> in;
  std::vector<spb::Msg> out;
  std::vector<uint64_t> tag;
  std::string style;
  uint64_t first_in = 0;
  uint64_t last_out = 0;
};

Row make_row(std::mt19937_64& rng, const spb::EngineCfg& cfg, int degree, const std::string& style_opt,
             uint64_t* next_edge) {
  Row row;
  row.cfg = cfg;
  row.style = pick_style(rng, style_opt);
  const int q = 1 << cfg.m;
  for (int k = 0; k < degree; ++k) {
    row.in.push_back(make_msg(rng, cfg.nm, q, row.style));
    uint64_t tag = rng();
    tag &= ~(uint64_t(0x1f) << kTagPosLast);
    tag |= uint64_t(k == degree - 1) << kTagPosLast;
    tag |= uint64_t(k) << kTagPos;
    tag = (tag & ~(uint64_t(0xfff) << 26)) | ((*next_edge & 0xfff) << 26);
    ++*next_edge;
    row.tag.push_back(tag);
  }
  row.out = spb::fb_row(row.in, cfg);
  return row;
}

// Pops of every step of a row of degree 4 in the order of the decoding
// algorithm, from the model's check step
bool full_budget_row4(const Row& row) {
  const spb::EngineCfg& cfg = row.cfg;
  const auto& u = row.in;
  int pops[6];
  spb::Msg f1 = spb::ecn(u[0], u[1], cfg, &pops[0]);
  spb::Msg b2 = spb::ecn(u[2], u[3], cfg, &pops[1]);
  spb::ecn(f1, u[2], cfg, &pops[2]);
  spb::ecn(u[1], b2, cfg, &pops[3]);
  spb::ecn(u[0], b2, cfg, &pops[4]);
  spb::ecn(f1, u[3], cfg, &pops[5]);
  for (int p : pops)
    if (p != cfg.budget) return false;
  return true;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench : public CnBench<Vtb_fb_unit> {
 public:
  Bench(VerilatedContext* context, const Options& opt) : CnBench(context, opt.test, opt.seed, 29) {}

  // Streams the rows edge by edge with random gaps and output stalls; returns
  // false on a mismatch. Rows come back with their first input and last output
  // cycles filled in.
  bool run(std::vector<Row>& rows, int gap, int stall) {
    size_t in_row = 0;
    int in_edge = 0;
    size_t out_row = 0;
    int out_edge = 0;
    bool presenting = false;
    uint64_t idle = 0;

    while (out_row < rows.size()) {
      if (!presenting && in_row < rows.size() && draw(rng_, 0, 99) >= gap) {
        const Row& row = rows[in_row];
        pack_msg(top_->in_msg, row.in[in_edge], rng_);
        top_->in_cfg = pack_cfg(row.cfg);
        top_->in_tag = row.tag[in_edge];
        presenting = true;
      }
      top_->in_valid = presenting;
      top_->out_ready = draw(rng_, 0, 99) >= stall;

      top_->clk = 0;
      top_->eval();
      const bool in_fire = top_->in_valid && top_->in_ready;
      const bool out_fire = top_->out_valid && top_->out_ready;
      spb::Msg seen;
      uint64_t seen_tag = 0;
      if (out_fire) {
        if (out_row >= in_row && !(out_row == in_row && out_edge < in_edge)) {
          return fail("output ahead of the input");
        }
        seen = unpack_msg(top_->out_msg, rows[out_row].cfg.nm);
        seen_tag = top_->out_tag;
      }
      top_->clk = 1;
      top_->eval();
      ++cycle_;

      if (in_fire) {
        if (in_edge == 0) rows[in_row].first_in = cycle_;
        presenting = false;
        if (++in_edge == int(rows[in_row].in.size())) {
          in_edge = 0;
          ++in_row;
        }
      }
      if (out_fire) {
        Row& row = rows[out_row];
        if (!compare(row, out_row, out_edge, seen, seen_tag)) return false;
        if (++out_edge == int(row.out.size())) {
          row.last_out = cycle_;
          out_edge = 0;
          ++out_row;
        }
        idle = 0;
      } else if (++idle > kIdleLimit) {
        return fail("no output for " + std::to_string(kIdleLimit) + " cycles");
      }
      if (cycle_ > kCycleLimit) return fail("cycle limit reached");
    }
    top_->in_valid = 0;
    return true;
  }

 private:
  bool compare(const Row& row, size_t index, int edge, const spb::Msg& seen, uint64_t tag) {
    const spb::Msg& expect = row.out[edge];
    if (tag == row.tag[edge] && same_msg(seen, expect, row.cfg.nm)) return true;
    printf("mismatch: row %zu edge %d of degree %zu, style %s, m %d, nm %d, budget %d, offset %d\n", index,
           edge, row.in.size(), row.style.c_str(), row.cfg.m, row.cfg.nm, row.cfg.budget, row.cfg.offset);
    for (size_t k = 0; k < row.in.size(); ++k) printf("  in %2zu %s\n", k, describe(row.in[k]).c_str());
    printf("  model %s tag %016llx\n", describe(expect).c_str(), (unsigned long long)row.tag[edge]);
    printf("  rtl   %s tag %016llx\n", describe(seen).c_str(), (unsigned long long)tag);
    return fail("output differs from the model");
  }
};

// -----------------------------------------------------------------------------
// Row interval and latency
// -----------------------------------------------------------------------------
// Rows of one degree back to back, no output stall. Degree 4 rows are drawn
// so that all six steps use their whole budget. The interval is taken between
// the first edges of rows once the unit is full, over an even number of rows.
// The latency is that of a lone row, first edge in to last edge out.
bool measure(Bench& bench, const Options& opt) {
  static const int kSizes[] = {8, 16, 32};
  uint64_t next_edge = 0;
  for (int nm : kSizes) {
    for (int times : {1, 2}) {
      spb::EngineCfg cfg;
      cfg.m = opt.gf == 64 ? 6 : 8;
      cfg.nm = nm;
      cfg.budget = times * nm;
      for (int degree = opt.dmin; degree <= opt.dmax; ++degree) {
        const int kRows = degree <= 4 ? 96 : 14;
        const int kWarm = degree <= 4 ? 47 : 5;
        std::vector<Row> rows;
        int tries = 0;
        while (int(rows.size()) < kRows) {
          cfg.offset = draw(bench.rng(), 0, 15);
          Row row = make_row(bench.rng(), cfg, degree, "dup", &next_edge);
          if (degree == 4 && !full_budget_row4(row)) {
            if (++tries > 100000) return bench.fail("no full-budget rows of degree 4 found");
            continue;
          }
          rows.push_back(row);
        }
        std::vector<Row> lone(rows.begin(), rows.begin() + 1);
        if (!bench.run(lone, 0, 0)) return false;
        bench.idle(4);
        if (!bench.run(rows, 0, 0)) return false;
        bench.idle(4);
        const double interval =
            double(rows[kRows - 1].first_in - rows[kWarm].first_in) / double(kRows - 1 - kWarm);
        const uint64_t latency = lone[0].last_out - lone[0].first_in + 1;
        printf("degree %2d nm %2d budget %2d: %6.2f cycles per row, lone row latency %4llu cycles\n", degree,
               nm, cfg.budget, interval, (unsigned long long)latency);
        if (degree <= 4 && interval > double(nm) + 1e-9) {
          return bench.fail("row interval " + std::to_string(interval) + " above n_m " + std::to_string(nm) +
                            " for degree " + std::to_string(degree));
        }
      }
    }
  }
  return true;
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const Options opt = parse(argc, argv);
  Bench bench(context.get(), opt);
  bench.reset();

  if (opt.interval) {
    if (!measure(bench, opt)) return 1;
    printf("PASS %s (%llu cycles)\n", opt.test.c_str(), (unsigned long long)bench.cycle());
    return 0;
  }

  // Rows of random degree, each with its own settings unless fixed
  std::vector<Row> rows;
  std::vector<int> by_degree(kDegMax + 1, 0);
  uint64_t next_edge = 0;
  for (int i = 0; i < opt.rows; ++i) {
    const int degree = draw(bench.rng(), opt.dmin, opt.dmax);
    rows.push_back(make_row(bench.rng(), make_cfg(bench.rng(), opt), degree, opt.style, &next_edge));
    ++by_degree[degree];
  }
  if (!bench.run(rows, opt.gap, opt.stall)) return 1;

  std::string counts;
  for (int d = kDegMin; d <= kDegMax; ++d)
    if (by_degree[d]) counts += " " + std::to_string(d) + ":" + std::to_string(by_degree[d]);
  printf("%d rows, degree:count%s\n", opt.rows, counts.c_str());
  printf("PASS %s (%llu cycles)\n", opt.test.c_str(), (unsigned long long)bench.cycle());
  return 0;
}
