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
#include "spb_cn_tb.h"

namespace {

using namespace cntb;

constexpr uint64_t kCycleLimit = 4000000;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options : CnOptions {
  int steps = 2000;
  int min_fill = 0;               // percent of steps that must take the fill path
};

Options parse(int argc, char** argv) {
  Options opt;
  opt.test = "ecn";
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    std::string v;
    if (parse_common(arg, &opt)) continue;
    if (arg_value(arg, "+steps=", &v)) opt.steps = std::stoi(v);
    else if (arg_value(arg, "+min_fill=", &v)) opt.min_fill = std::stoi(v);
  }
  return opt;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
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

Step make_step(std::mt19937_64& rng, const spb::EngineCfg& cfg, const std::string& style_opt) {
  Step step;
  step.cfg = cfg;
  step.style = pick_style(rng, style_opt);
  const int q = 1 << cfg.m;
  step.a = make_msg(rng, cfg.nm, q, step.style);
  step.b = make_msg(rng, cfg.nm, q, step.style);
  step.expect = spb::ecn(step.a, step.b, cfg, &step.pops);
  return step;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench : public CnBench<Vtb_ecn> {
 public:
  Bench(VerilatedContext* context, const Options& opt) : CnBench(context, opt.test, opt.seed, 17) {}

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

 private:
  bool compare(const Step& step, const spb::Msg& seen, uint32_t tag) {
    if (tag == step.tag && same_msg(seen, step.expect, step.cfg.nm)) return true;
    printf("mismatch: step tag %u, style %s, m %d, nm %d, budget %d, offset %d, pops %d\n", step.tag,
           step.style.c_str(), step.cfg.m, step.cfg.nm, step.cfg.budget, step.cfg.offset, step.pops);
    printf("  a     %s\n", describe(step.a).c_str());
    printf("  b     %s\n", describe(step.b).c_str());
    printf("  model %s\n", describe(step.expect).c_str());
    printf("  rtl   %s (tag %u)\n", describe(seen).c_str(), tag);
    return fail("output differs from the model");
  }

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
