// =============================================================================
// tb_ecn.cpp : check engine testbench against the reference model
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

#include "Vtb_ecn.h"
#include "spb_alg.h"

namespace {

constexpr int kNmMax = 32;
constexpr int kCostW = 7;
constexpr int kSymW = 8;
constexpr int kEntryW = kSymW + kCostW;
constexpr int kCostMax = 127;
constexpr uint64_t kIdleLimit = 20000;
constexpr uint64_t kCycleLimit = 4000000;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options {
  std::string test = "ecn";
  uint64_t seed = 1;
  int nm = 0;                     // 0: drawn per step
  int gf = 0;                     // 64, 256 or 0: drawn per step
  std::string budget = "mix";     // nm, 2nm, rand, mix
  std::string style = "mix";      // random, ties, dup, sat, mix
  int steps = 2000;
  int stall = 0;                  // percent of cycles with the output stalled
  int gap = 0;                    // percent of cycles without a new input
  bool interval = false;
  int min_fill = 0;               // percent of steps that must take the fill path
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
    else if (arg_value(arg, "+steps=", &v)) opt.steps = std::stoi(v);
    else if (arg_value(arg, "+stall=", &v)) opt.stall = std::stoi(v);
    else if (arg_value(arg, "+gap=", &v)) opt.gap = std::stoi(v);
    else if (arg_value(arg, "+min_fill=", &v)) opt.min_fill = std::stoi(v);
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

// Entries above n_m carry noise, which the engine must ignore.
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

// Styles: random symbols and costs; few cost values (ties); symbols i xor x
// with costs rising along i, so that many pairs repeat a symbol (dup); costs
// near the top, so sums and compensation values saturate (sat).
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

struct Step {
  spb::Msg a;
  spb::Msg b;
  spb::EngineCfg cfg;
  spb::Msg expect;
  int pops = 0;
  uint32_t tag = 0;
  std::string style;
  uint64_t accepted = 0;
  int latency = 0;
};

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

Step make_step(std::mt19937_64& rng, const spb::EngineCfg& cfg, const std::string& style_opt) {
  static const char* kStyles[] = {"random", "ties", "dup", "sat"};
  Step step;
  step.cfg = cfg;
  step.style = style_opt == "mix" ? kStyles[draw(rng, 0, 3)] : style_opt;
  const int q = 1 << cfg.m;
  step.a = make_msg(rng, cfg.nm, q, step.style);
  step.b = make_msg(rng, cfg.nm, q, step.style);
  step.expect = spb::ecn(step.a, step.b, cfg, &step.pops);
  return step;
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
      : opt_(opt), top_(new Vtb_ecn(context)), rng_(opt.seed * 0x9e3779b97f4a7c15ull + 17) {}

  ~Bench() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    for (int i = 0; i < 4; ++i) clock();
    top_->rst_n = 1;
    clock();
  }

  // Runs the steps with random gaps and stalls; returns false on a mismatch
  bool run(std::deque<Step> steps, int gap, int stall, std::vector<Step>* done) {
    const size_t total = steps.size();
    std::deque<Step> pending;
    bool presenting = false;
    Step current;
    size_t received = 0;
    uint64_t idle = 0;

    while (received < total) {
      if (!presenting && !steps.empty() && draw(rng_, 0, 99) >= gap) {
        current = steps.front();
        steps.pop_front();
        current.tag = next_tag_++ & 0xffff;
        pack_msg(top_->in_a, current.a, rng_);
        pack_msg(top_->in_b, current.b, rng_);
        top_->in_cfg = pack_cfg(current.cfg);
        top_->in_tag = current.tag;
        presenting = true;
      }
      top_->in_valid = presenting;
      top_->out_ready = draw(rng_, 0, 99) >= stall;

      top_->clk = 0;
      top_->eval();
      const bool in_fire = top_->in_valid && top_->in_ready;
      const bool out_fire = top_->out_valid && top_->out_ready;
      spb::Msg seen;
      uint32_t seen_tag = 0;
      if (out_fire) {
        if (pending.empty()) return fail("output without a pending step");
        seen = unpack_msg(top_->out_msg, pending.front().cfg.nm);
        seen_tag = top_->out_tag;
      }
      top_->clk = 1;
      top_->eval();
      ++cycle_;

      if (in_fire) {
        current.accepted = cycle_;
        pending.push_back(current);
        presenting = false;
      }
      if (out_fire) {
        Step step = pending.front();
        pending.pop_front();
        if (!compare(step, seen, seen_tag)) return false;
        step.latency = int(cycle_ - step.accepted);
        if (done) done->push_back(step);
        ++received;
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

  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }

  // Clock without traffic
  void idle(int cycles) {
    top_->in_valid = 0;
    top_->out_ready = 1;
    for (int i = 0; i < cycles; ++i) clock();
  }

 private:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  bool compare(const Step& step, const spb::Msg& seen, uint32_t tag) {
    bool same = seen.comp == step.expect.comp && tag == step.tag;
    for (int k = 0; k < step.cfg.nm; ++k) {
      same = same && seen.e[k].sym == step.expect.e[k].sym && seen.e[k].cost == step.expect.e[k].cost;
    }
    if (same) return true;
    printf("mismatch: step tag %u, style %s, m %d, nm %d, budget %d, offset %d, pops %d\n", step.tag,
           step.style.c_str(), step.cfg.m, step.cfg.nm, step.cfg.budget, step.cfg.offset, step.pops);
    printf("  a     %s\n", describe(step.a).c_str());
    printf("  b     %s\n", describe(step.b).c_str());
    printf("  model %s\n", describe(step.expect).c_str());
    printf("  rtl   %s (tag %u)\n", describe(seen).c_str(), tag);
    return fail("output differs from the model");
  }

  Options opt_;
  std::unique_ptr<Vtb_ecn> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint32_t next_tag_ = 0;
};

// -----------------------------------------------------------------------------
// Step interval
// -----------------------------------------------------------------------------
// Steps that use their whole budget, back to back with no output stall. The
// interval is taken between input handshakes after the first few steps, over
// an even number of steps because the two contexts take turns.
bool measure_interval(Bench& bench, const Options& opt) {
  constexpr int kSteps = 48;
  constexpr int kWarm = 7;
  static const int kSizes[] = {8, 16, 32};
  for (int nm : kSizes) {
    for (int times : {1, 2}) {
      spb::EngineCfg cfg;
      cfg.m = opt.gf == 64 ? 6 : 8;
      cfg.nm = nm;
      cfg.budget = times * nm;
      std::deque<Step> steps;
      int tries = 0;
      while (int(steps.size()) < kSteps) {
        if (++tries > 200000) return bench.fail("no full-budget steps found");
        cfg.offset = draw(bench.rng(), 0, 15);
        Step step = make_step(bench.rng(), cfg, "dup");
        if (step.pops == cfg.budget) steps.push_back(step);
      }
      std::vector<Step> done;
      if (!bench.run(steps, 0, 0, &done)) return false;
      const double interval =
          double(done[kSteps - 1].accepted - done[kWarm].accepted) / double(kSteps - 1 - kWarm);
      int latency_min = 1 << 30;
      int latency_max = 0;
      for (const Step& step : done) {
        latency_min = std::min(latency_min, step.latency);
        latency_max = std::max(latency_max, step.latency);
      }
      printf("interval nm %2d budget %2d: %.2f cycles per step, latency %d to %d cycles\n", nm,
             cfg.budget, interval, latency_min, latency_max);
      if (interval > double(nm) + 1e-9) {
        return bench.fail("step interval " + std::to_string(interval) + " above n_m " + std::to_string(nm));
      }
      bench.idle(8);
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
    if (!measure_interval(bench, opt)) return 1;
    printf("PASS %s (%llu cycles)\n", opt.test.c_str(), (unsigned long long)bench.cycle());
    return 0;
  }

  // Random steps, each with its own settings unless fixed by the options. A
  // step took the fill path when the model needs more pops than its budget
  // to reach n_m distinct symbols.
  std::deque<Step> steps;
  int fill_steps = 0;
  int tie_steps = 0;
  for (int i = 0; i < opt.steps; ++i) {
    Step step = make_step(bench.rng(), make_cfg(bench.rng(), opt), opt.style);
    spb::EngineCfg open = step.cfg;
    open.budget = step.cfg.nm * step.cfg.nm - 1;
    int open_pops = 0;
    spb::ecn(step.a, step.b, open, &open_pops);
    fill_steps += open_pops > step.cfg.budget;
    tie_steps += step.style == "ties";
    steps.push_back(step);
  }
  if (opt.min_fill && fill_steps * 100 < opt.min_fill * opt.steps) {
    printf("FAIL %s: only %d of %d steps take the fill path\n", opt.test.c_str(), fill_steps, opt.steps);
    return 1;
  }

  std::vector<Step> done;
  if (!bench.run(steps, opt.gap, opt.stall, &done)) return 1;
  printf("%d steps, %d with fill, %d with many equal costs\n", int(done.size()), fill_steps, tie_steps);
  printf("PASS %s (%llu cycles)\n", opt.test.c_str(), (unsigned long long)bench.cycle());
  return 0;
}
