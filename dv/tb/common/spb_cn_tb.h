// =============================================================================
// spb_cn_tb.h : helpers for the check node testbenches
// =============================================================================
#pragma once

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../model/spb_alg.h"

namespace cntb {

constexpr int kNmMax          = 32;
constexpr int kCostW          = 7;
constexpr int kSymW           = 8;
constexpr int kEntryW         = kSymW + kCostW;
constexpr int kCostMax        = 127;
constexpr uint64_t kIdleLimit = 20000;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct CnOptions {
  std::string test;
  uint64_t seed = 1;
  int nm = 0;                     // 0: drawn per step
  int gf = 0;                     // 64, 256 or 0: drawn per step
  std::string budget = "mix";     // nm, 2nm, rand, mix
  std::string style = "mix";      // random, ties, dup, sat, mix
  int stall = 0;                  // percent of cycles with the output stalled
  int gap = 0;                    // percent of cycles without a new input
  bool interval = false;
};

inline bool arg_value(const std::string& arg, const std::string& key, std::string* value) {
  if (arg.rfind(key, 0) != 0) return false;
  *value = arg.substr(key.size());
  return true;
}

// Returns false for an argument that is not a common option
inline bool parse_common(const std::string& arg, CnOptions* opt) {
  std::string v;
  if (arg_value(arg, "+verilator+seed+", &v)) opt->seed = std::stoull(v);
  else if (arg_value(arg, "+test=", &v)) opt->test = v;
  else if (arg_value(arg, "+nm=", &v)) opt->nm = std::stoi(v);
  else if (arg_value(arg, "+gf=", &v)) opt->gf = std::stoi(v);
  else if (arg_value(arg, "+budget=", &v)) opt->budget = v;
  else if (arg_value(arg, "+style=", &v)) opt->style = v;
  else if (arg_value(arg, "+stall=", &v)) opt->stall = std::stoi(v);
  else if (arg_value(arg, "+gap=", &v)) opt->gap = std::stoi(v);
  else if (arg == "+interval") opt->interval = true;
  else return false;
  return true;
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

// Entries above n_m carry noise, which the design must ignore.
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

inline uint32_t pack_cfg(const spb::EngineCfg& cfg) {
  return (uint32_t(cfg.m == 8) << 20) | (uint32_t(cfg.nm) << 14) | (uint32_t(cfg.budget) << 7) |
         uint32_t(cfg.offset);
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
inline int draw(std::mt19937_64& rng, int lo, int hi) {
  return lo + int(rng() % uint64_t(hi - lo + 1));
}

inline std::vector<int> sorted_costs(std::mt19937_64& rng, int nm, int lo, int hi) {
  std::vector<int> cost(nm);
  cost[0] = 0;
  for (int k = 1; k < nm; ++k) cost[k] = draw(rng, lo, hi);
  std::sort(cost.begin() + 1, cost.end());
  return cost;
}

// Styles: random symbols and costs; few cost values (ties); symbols i xor x
// with costs rising along i, so that many pairs repeat a symbol (dup); costs
// near the top, so sums and compensation values saturate (sat).
inline spb::Msg make_msg(std::mt19937_64& rng, int nm, int q, const std::string& style) {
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

inline spb::EngineCfg make_cfg(std::mt19937_64& rng, const CnOptions& opt) {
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

inline const char* pick_style(std::mt19937_64& rng, const std::string& style_opt) {
  static const char* kStyles[] = {"random", "ties", "dup", "sat"};
  return style_opt == "mix" ? kStyles[draw(rng, 0, 3)] : style_opt.c_str();
}

// -----------------------------------------------------------------------------
// Checking
// -----------------------------------------------------------------------------
inline std::string describe(const spb::Msg& msg) {
  std::string text;
  char buf[32];
  for (const spb::Entry& en : msg.e) {
    snprintf(buf, sizeof buf, " %u:%u", en.sym, en.cost);
    text += buf;
  }
  snprintf(buf, sizeof buf, " comp %u", msg.comp);
  return text + buf;
}

inline bool same_msg(const spb::Msg& seen, const spb::Msg& expect, int nm) {
  bool same = seen.comp == expect.comp;
  for (int k = 0; k < nm; ++k) {
    same = same && seen.e[k].sym == expect.e[k].sym && seen.e[k].cost == expect.e[k].cost;
  }
  return same;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
template <class Top>
class CnBench {
 public:
  CnBench(VerilatedContext* context, const std::string& test, uint64_t seed, uint64_t salt)
      : test_(test), top_(new Top(context)), rng_(seed * 0x9e3779b97f4a7c15ull + salt) {}

  ~CnBench() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    for (int i = 0; i < 4; ++i) clock();
    top_->rst_n = 1;
    clock();
  }

  bool fail(const std::string& reason) {
    printf("FAIL %s: %s (cycle %llu)\n", test_.c_str(), reason.c_str(), (unsigned long long)cycle_);
    return false;
  }

  // Clock without traffic
  void idle(int cycles) {
    top_->in_valid = 0;
    top_->out_ready = 1;
    for (int i = 0; i < cycles; ++i) clock();
  }

  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }

 protected:
  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  std::string test_;
  std::unique_ptr<Top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
};

}  // namespace cntb
