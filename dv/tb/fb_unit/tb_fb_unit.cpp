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

namespace {

constexpr int kNmMax = 32;
constexpr int kCostW = 7;
constexpr int kSymW = 8;
constexpr int kEntryW = kSymW + kCostW;
constexpr int kCostMax = 127;
constexpr int kDegMin = 2;
constexpr int kDegMax = 12;
constexpr uint64_t kIdleLimit = 20000;
constexpr uint64_t kCycleLimit = 20000000;

// Edge tag fields, bit 0 first: coef_inv 8, coef 8, col 10, edge_id 12,
// pos_last 1, pos 4, lane 3, iter 6, layer 10, frame 2
constexpr int kTagPosLast = 38;
constexpr int kTagPos = 39;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options {
  std::string test = "fb_unit";
  uint64_t seed = 1;
  int nm = 0;                     // 0: drawn per row
  int gf = 0;                     // 64, 256 or 0: drawn per row
  std::string budget = "mix";     // nm, 2nm, rand, mix
  std::string style = "mix";      // random, ties, dup, sat, mix
  int dmin = kDegMin;
  int dmax = kDegMax;
  int rows = 300;
  int stall = 0;                  // percent of cycles with the output stalled
  int gap = 0;                    // percent of cycles without a new edge
  bool interval = false;
};

bool arg_value(const std::string& arg, const std::string& key, std::string* value) {
  if (arg.rfind(key, 0) != 0) return false;
  *value = arg.substr(key.size());
  return true;
}

Options parse(int argc, char** argv) {
  Options opt;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string v;
    if (arg_value(arg, "+verilator+seed+", &v)) opt.seed = std::stoull(v);
    else if (arg_value(arg, "+test=", &v)) opt.test = v;
    else if (arg_value(arg, "+nm=", &v)) opt.nm = std::stoi(v);
    else if (arg_value(arg, "+gf=", &v)) opt.gf = std::stoi(v);
    else if (arg_value(arg, "+budget=", &v)) opt.budget = v;
    else if (arg_value(arg, "+style=", &v)) opt.style = v;
    else if (arg_value(arg, "+dmin=", &v)) opt.dmin = std::stoi(v);
    else if (arg_value(arg, "+dmax=", &v)) opt.dmax = std::stoi(v);
    else if (arg_value(arg, "+rows=", &v)) opt.rows = std::stoi(v);
    else if (arg_value(arg, "+stall=", &v)) opt.stall = std::stoi(v);
    else if (arg_value(arg, "+gap=", &v)) opt.gap = std::stoi(v);
    else if (arg == "+interval") opt.interval = true;
  }
  return opt;
}

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------
template <class Wide>
void put_bits(Wide& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) wide[bit / 32] |= mask;
    else wide[bit / 32] &= ~mask;
  }
}

template <class Wide>
uint32_t get_bits(const Wide& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    if ((wide[bit / 32] >> (bit % 32)) & 1u) value |= 1u << b;
  }
  return value;
}

// Entries above n_m carry noise, which the unit must ignore.
template <class Wide>
void pack_msg(Wide& wide, const spb::Msg& msg, std::mt19937_64& rng) {
  put_bits(wide, 0, kCostW, msg.comp);
  for (int k = 0; k < kNmMax; ++k) {
    const int lsb = kCostW + k * kEntryW;
    const bool live = k < int(msg.e.size());
    put_bits(wide, lsb, kCostW, live ? msg.e[k].cost : uint32_t(rng() & kCostMax));
    put_bits(wide, lsb + kCostW, kSymW, live ? msg.e[k].sym : uint32_t(rng() & 0xff));
  }
}

template <class Wide>
spb::Msg unpack_msg(const Wide& wide, int nm) {
  spb::Msg msg;
  msg.comp = uint8_t(get_bits(wide, 0, kCostW));
  msg.e.resize(nm);
  for (int k = 0; k < nm; ++k) {
    const int lsb = kCostW + k * kEntryW;
    msg.e[k].cost = uint8_t(get_bits(wide, lsb, kCostW));
    msg.e[k].sym = uint8_t(get_bits(wide, lsb + kCostW, kSymW));
  }
  return msg;
}

uint32_t pack_cfg(const spb::EngineCfg& cfg) {
  return (uint32_t(cfg.m == 8) << 20) | (uint32_t(cfg.nm) << 14) | (uint32_t(cfg.budget) << 7) |
         uint32_t(cfg.offset);
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
int draw(std::mt19937_64& rng, int lo, int hi) {
  return lo + int(rng() % uint64_t(hi - lo + 1));
}

std::vector<int> sorted_costs(std::mt19937_64& rng, int nm, int lo, int hi) {
  std::vector<int> cost(nm);
  cost[0] = 0;
  for (int k = 1; k < nm; ++k) cost[k] = draw(rng, lo, hi);
  std::sort(cost.begin() + 1, cost.end());
  return cost;
}

// Same styles as the check engine testbench: random, ties, dup (symbols
// i xor x with rising costs, many repeated pairs) and sat (costs near the top).
spb::Msg make_msg(std::mt19937_64& rng, int nm, int q, const std::string& style) {
  spb::Msg msg;
  msg.e.resize(nm);
  std::vector<int> sym(q);
  for (int s = 0; s < q; ++s) sym[s] = s;
  std::shuffle(sym.begin(), sym.end(), rng);
  std::vector<int> cost;

  if (style == "ties") {
    const int unit = draw(rng, 1, 6);
    cost.assign(nm, 0);
    for (int k = 1; k < nm; ++k) cost[k] = unit * draw(rng, 0, 3);
    std::sort(cost.begin(), cost.end());
  } else if (style == "dup") {
    const int base = draw(rng, 0, q - 1) & ~(kNmMax - 1) & (q - 1);
    const int mix = draw(rng, 0, kNmMax - 1);
    const int slope = draw(rng, 1, 9);
    for (int k = 0; k < nm; ++k) sym[k] = base | (k ^ mix);
    cost.assign(nm, 0);
    for (int k = 1; k < nm; ++k) cost[k] = std::min(kCostMax, cost[k - 1] + draw(rng, 0, slope));
  } else if (style == "sat") {
    cost = sorted_costs(rng, nm, 60, kCostMax);
  } else {
    cost = sorted_costs(rng, nm, 0, kCostMax);
  }

  for (int k = 0; k < nm; ++k) {
    msg.e[k].sym = uint8_t(sym[k]);
    msg.e[k].cost = uint8_t(cost[k]);
  }
  const int last = cost[nm - 1];
  msg.comp = uint8_t(draw(rng, 0, 3) == 0 ? last : draw(rng, last, kCostMax));
  return msg;
}

spb::EngineCfg make_cfg(std::mt19937_64& rng, const Options& opt) {
  spb::EngineCfg cfg;
  static const int kSizes[] = {8, 16, 32};
  if (opt.nm) cfg.nm = opt.nm;
  else cfg.nm = draw(rng, 0, 4) == 0 ? draw(rng, 8, 32) : kSizes[draw(rng, 0, 2)];
  const int gf = opt.gf ? opt.gf : (draw(rng, 0, 1) ? 256 : 64);
  cfg.m = gf == 256 ? 8 : 6;
  std::string budget = opt.budget;
  if (budget == "mix") budget = draw(rng, 0, 2) == 0 ? "rand" : (draw(rng, 0, 1) ? "nm" : "2nm");
  if (budget == "nm") cfg.budget = cfg.nm;
  else if (budget == "2nm") cfg.budget = 2 * cfg.nm;
  else cfg.budget = draw(rng, cfg.nm, 2 * cfg.nm);
  cfg.offset = draw(rng, 0, 1) ? draw(rng, 0, 15) : draw(rng, 0, kCostMax);
  return cfg;
}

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
  static const char* kStyles[] = {"random", "ties", "dup", "sat"};
  Row row;
  row.cfg = cfg;
  row.style = style_opt == "mix" ? kStyles[draw(rng, 0, 3)] : style_opt;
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

std::string describe(const spb::Msg& msg) {
  std::string text;
  char buf[32];
  for (const spb::Entry& en : msg.e) {
    snprintf(buf, sizeof buf, " %u:%u", en.sym, en.cost);
    text += buf;
  }
  snprintf(buf, sizeof buf, " comp %u", msg.comp);
  return text + buf;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* context, const Options& opt)
      : opt_(opt), top_(new Vtb_fb_unit(context)), rng_(opt.seed * 0x9e3779b97f4a7c15ull + 29) {}

  ~Bench() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    for (int i = 0; i < 4; ++i) clock();
    top_->rst_n = 1;
    clock();
  }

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

  bool fail(const std::string& reason) {
    printf("FAIL %s: %s (cycle %llu)\n", opt_.test.c_str(), reason.c_str(), (unsigned long long)cycle_);
    return false;
  }

  void idle(int cycles) {
    top_->in_valid = 0;
    top_->out_ready = 1;
    for (int i = 0; i < cycles; ++i) clock();
  }

  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }

 private:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  bool compare(const Row& row, size_t index, int edge, const spb::Msg& seen, uint64_t tag) {
    const spb::Msg& expect = row.out[edge];
    bool same = seen.comp == expect.comp && tag == row.tag[edge];
    for (int k = 0; k < row.cfg.nm; ++k) {
      same = same && seen.e[k].sym == expect.e[k].sym && seen.e[k].cost == expect.e[k].cost;
    }
    if (same) return true;
    printf("mismatch: row %zu edge %d of degree %zu, style %s, m %d, nm %d, budget %d, offset %d\n", index,
           edge, row.in.size(), row.style.c_str(), row.cfg.m, row.cfg.nm, row.cfg.budget, row.cfg.offset);
    for (size_t k = 0; k < row.in.size(); ++k) printf("  in %2zu %s\n", k, describe(row.in[k]).c_str());
    printf("  model %s tag %016llx\n", describe(expect).c_str(), (unsigned long long)row.tag[edge]);
    printf("  rtl   %s tag %016llx\n", describe(seen).c_str(), (unsigned long long)tag);
    return fail("output differs from the model");
  }

  Options opt_;
  std::unique_ptr<Vtb_fb_unit> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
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
