// =============================================================================
// tb_vn_engine.cpp : VN engine against the reference model
// =============================================================================
#include <deque>

#include "Vtb_vn_engine.h"
#include "../common/spb_engine_tb.h"

namespace {

struct Step {
  spb::Msg a;
  spb::Msg b;
  spb::EngineCfg cfg;
  uint64_t tag = 0;
  spb::Msg expected;
  std::string what;
};

struct Options {
  int nm         = 16;    // 0 draws n_m per step
  int m          = 6;     // 0 draws the field per step
  int steps      = 2000;
  int backpressure = 0;   // percent of cycles with out_ready low
  int idle       = 0;     // percent of cycles without a new step
};

std::string test_name;
tb::Rng rng;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
spb::EngineCfg draw_cfg(const Options& options) { return tb::random_vn_cfg(rng, options.m, options.nm); }

Step make_step(const spb::EngineCfg& cfg, const spb::Msg& a, const spb::Msg& b, const std::string& what) {
  Step step;
  step.a = a;
  step.b = b;
  step.cfg = cfg;
  step.tag = rng();
  step.what = what;
  step.expected = spb::vn(a, b, cfg);
  return step;
}

Step random_step(const spb::EngineCfg& cfg) {
  const tb::MsgStyle style_a = tb::random_style(rng);
  const tb::MsgStyle style_b = tb::chance(rng, 50) ? style_a : tb::random_style(rng);
  spb::Msg a = tb::random_msg(rng, cfg.m, cfg.nm, style_a);
  const int overlap[] = {0, 25, 50, 90, 100};
  spb::Msg b = tb::random_msg(rng, cfg.m, cfg.nm, style_b, tb::symbols_of(a), overlap[rng() % 5]);
  return make_step(cfg, a, b, "random");
}

// Messages with a chosen structure for one configuration
std::vector<Step> directed_steps(spb::EngineCfg cfg) {
  std::vector<Step> steps;
  const tb::MsgStyle style;
  const int nm = cfg.nm;

  // Same symbols in the same order: exactly n_m candidates
  spb::Msg a = tb::random_msg(rng, cfg.m, nm, style);
  spb::Msg b = a;
  for (auto& entry : b.e) entry.cost = uint8_t(std::min(127, entry.cost + 1));
  b.comp = uint8_t(std::min(127, b.comp + 1));
  steps.push_back(make_step(cfg, a, b, "same symbols"));

  // Same symbols reversed, so every lookup lands elsewhere
  b = a;
  std::reverse(b.e.begin(), b.e.end());
  for (int k = 0; k < nm; ++k) b.e[k].cost = a.e[k].cost;
  steps.push_back(make_step(cfg, a, b, "same symbols reversed"));

  // Disjoint symbols: 2.n_m candidates
  tb::MsgStyle wide;
  wide.cost_max = 60;
  a = tb::random_msg(rng, cfg.m, nm, wide);
  std::vector<uint8_t> rest;
  for (int s = 0; s < (1 << cfg.m); ++s) {
    bool listed = false;
    for (const auto& entry : a.e) listed = listed || entry.sym == s;
    if (!listed) rest.push_back(uint8_t(s));
  }
  b = tb::random_msg(rng, cfg.m, nm, wide, rest, 100);
  steps.push_back(make_step(cfg, a, b, "disjoint"));

  // Every cost equal: the order is the listed order
  spb::EngineCfg flat = cfg;
  flat.offset = 0;
  a = tb::random_msg(rng, cfg.m, nm, style, {}, 0);
  b = tb::random_msg(rng, cfg.m, nm, style, tb::symbols_of(a), 50);
  for (auto& entry : a.e) entry.cost = 0;
  for (auto& entry : b.e) entry.cost = 0;
  a.comp = 0;
  b.comp = 0;
  steps.push_back(make_step(flat, a, b, "all costs zero"));

  // Saturation of costs and compensation
  spb::EngineCfg high = cfg;
  high.offset = 127;
  a = tb::random_msg(rng, cfg.m, nm, style);
  b = tb::random_msg(rng, cfg.m, nm, style, tb::symbols_of(a), 50);
  for (int k = 0; k < nm; ++k) {
    a.e[k].cost = uint8_t(k == 0 ? 0 : 127);
    b.e[k].cost = uint8_t(k == 0 ? 0 : 127);
  }
  a.comp = 127;
  b.comp = 127;
  steps.push_back(make_step(high, a, b, "saturation"));

  // Minimum above zero, so every output cost is shifted
  a = tb::random_msg(rng, cfg.m, nm, style);
  b = tb::random_msg(rng, cfg.m, nm, style, tb::symbols_of(a), 30);
  for (auto& entry : a.e) entry.cost = uint8_t(std::min(127, entry.cost + 50));
  for (auto& entry : b.e) entry.cost = uint8_t(std::min(127, entry.cost + 50));
  a.comp = 127;
  b.comp = 127;
  steps.push_back(make_step(cfg, a, b, "raised minimum"));

  // First B symbol equal to the last A symbol, which shares a pair with odd n_m
  a = tb::random_msg(rng, cfg.m, nm, style);
  b = tb::random_msg(rng, cfg.m, nm, style);
  for (auto& entry : b.e)
    if (entry.sym == a.e[nm - 1].sym) entry.sym = b.e[0].sym;
  b.e[0].sym = a.e[nm - 1].sym;
  std::vector<bool> seen(256, false);
  bool distinct = true;
  for (const auto& entry : b.e) {
    distinct = distinct && !seen[entry.sym];
    seen[entry.sym] = true;
  }
  if (distinct) steps.push_back(make_step(cfg, a, b, "last A symbol first in B"));

  // Last B symbol equal to the first A symbol
  a = tb::random_msg(rng, cfg.m, nm, style);
  b = tb::random_msg(rng, cfg.m, nm, style);
  for (auto& entry : b.e)
    if (entry.sym == a.e[0].sym) entry.sym = b.e[nm - 1].sym;
  b.e[nm - 1].sym = a.e[0].sym;
  std::fill(seen.begin(), seen.end(), false);
  distinct = true;
  for (const auto& entry : b.e) {
    distinct = distinct && !seen[entry.sym];
    seen[entry.sym] = true;
  }
  if (distinct) steps.push_back(make_step(cfg, a, b, "first A symbol last in B"));

  // Ties between A and B candidates
  tb::MsgStyle ties;
  ties.cost_max = 1;
  ties.comp_extra = 1;
  for (int i = 0; i < 4; ++i) {
    a = tb::random_msg(rng, cfg.m, nm, ties);
    b = tb::random_msg(rng, cfg.m, nm, ties, tb::symbols_of(a), 40);
    steps.push_back(make_step(cfg, a, b, "ties"));
  }
  return steps;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
using Stats = tb::StreamStats;

Stats run(tb::Bench<Vtb_vn_engine>& bench, std::deque<Step> steps, const Options& options) {
  tb::StreamTraffic traffic;
  traffic.idle = options.idle;
  traffic.backpressure = options.backpressure;
  traffic.item = "a step";

  auto drive = [&](const Step& step) {
    tb::pack_msg(step.a, bench->in_a.data(), rng);
    tb::pack_msg(step.b, bench->in_b.data(), rng);
    bench->in_cfg = uint32_t(tb::pack_cfg(step.cfg));
    bench->in_tag = step.tag;
  };

  auto check = [&](const Step& step, int index) {
    const spb::Msg seen = tb::unpack_msg(bench->out_msg.data(), step.cfg.nm);
    if (tb::msg_equal(seen, step.expected) && bench->out_tag == step.tag) return;
    std::printf("step %d (%s), n_m %d, offset %d, GF(%d)\n", index, step.what.c_str(), step.cfg.nm,
                step.cfg.offset, 1 << step.cfg.m);
    std::printf("  A        %s\n", tb::msg_text(step.a).c_str());
    std::printf("  B        %s\n", tb::msg_text(step.b).c_str());
    std::printf("  expected %s tag %016llx\n", tb::msg_text(step.expected).c_str(), (unsigned long long)step.tag);
    std::printf("  seen     %s tag %016llx\n", tb::msg_text(seen).c_str(), (unsigned long long)bench->out_tag);
    tb::fail(test_name, "output mismatch at step " + std::to_string(index));
  };

  return tb::run_stream(bench, rng, std::move(steps), traffic, drive, check);
}

// Back-to-back steps of one n_m without backpressure
void measure(tb::Bench<Vtb_vn_engine>& bench, int nm, int m) {
  Options options;
  options.nm = nm;
  options.m = m;
  std::deque<Step> steps;
  const int count = 24;
  for (int i = 0; i < count; ++i) steps.push_back(random_step(draw_cfg(options)));
  const Stats stats = run(bench, steps, options);
  const double interval = double(stats.last_accept - stats.first_accept) / (count - 1);
  const uint64_t latency = stats.first_output - stats.first_accept;
  std::printf("VN step interval n_m=%d: %.2f cycles (longest %llu), latency %llu cycles\n", nm, interval,
              (unsigned long long)stats.max_gap, (unsigned long long)latency);
  if (stats.max_gap > uint64_t(nm))
    tb::fail(test_name, "step interval " + std::to_string(stats.max_gap) + " above n_m " + std::to_string(nm));
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "vn_engine");
  rng.seed(tb::seed_arg(argc, argv));

  Options options;
  options.nm = int(tb::plusarg(argc, argv, "nm", 16));
  options.m = int(tb::plusarg(argc, argv, "m", 6));
  options.steps = int(tb::plusarg(argc, argv, "steps", 2000));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", 0));
  options.idle = int(tb::plusarg(argc, argv, "idle", 0));
  const bool rate = tb::plusarg(argc, argv, "rate", 1) != 0;

  if (options.nm && (options.nm < tb::kNmMin || options.nm > tb::kNmMax))
    tb::fail(test_name, "n_m out of range");
  if (options.m != 0 && options.m != 6 && options.m != 8) tb::fail(test_name, "m must be 6 or 8");

  tb::Bench<Vtb_vn_engine> bench(argc, argv, test_name, 5000000);
  bench->in_valid = 0;
  bench->out_ready = 0;
  bench.reset(5);

  // Step interval
  if (rate) {
    if (options.nm) {
      measure(bench, options.nm, options.m ? options.m : 6);
    } else {
      for (int nm : {8, 9, 16, 31, 32}) measure(bench, nm, options.m ? options.m : 8);
    }
  }

  // Directed steps, then random ones
  std::deque<Step> steps;
  std::vector<spb::EngineCfg> directed_cfgs;
  if (options.nm) {
    directed_cfgs.push_back(draw_cfg(options));
  } else {
    for (int nm : {8, 9, 15, 16, 17, 31, 32}) {
      Options fixed = options;
      fixed.nm = nm;
      directed_cfgs.push_back(draw_cfg(fixed));
    }
  }
  for (const auto& cfg : directed_cfgs)
    for (const Step& step : directed_steps(cfg)) steps.push_back(step);
  for (int i = 0; i < options.steps; ++i) steps.push_back(random_step(draw_cfg(options)));

  const Stats stats = run(bench, steps, options);
  std::printf("%d steps checked in %llu cycles\n", stats.checked, (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
