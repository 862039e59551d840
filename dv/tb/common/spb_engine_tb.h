// =============================================================================
// spb_engine_tb.h : helpers for the engine testbenches
// =============================================================================
#pragma once

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../../model/spb_alg.h"

namespace tb {

// -----------------------------------------------------------------------------
// Package layout
// -----------------------------------------------------------------------------
constexpr int kSymW     = 8;
constexpr int kCostW    = 7;
constexpr int kEntryW   = kSymW + kCostW;
constexpr int kNmMax    = 32;
constexpr int kNmMin    = 8;
constexpr int kCostMax  = 127;
constexpr int kMsgW     = kNmMax * kEntryW + kCostW;
constexpr int kMsgWords = (kMsgW + 31) / 32;

// spb_engine_cfg_t, low bit first
constexpr int kCfgOffsetLsb = 0;
constexpr int kCfgBudgetLsb = 7;
constexpr int kCfgNmLsb     = 14;
constexpr int kCfgGf256Lsb  = 20;

// spb_edge_tag_t, low bit first
constexpr int kTagCoefLsb    = 8;
constexpr int kTagPosLastLsb = 38;
constexpr int kTagPosLsb     = 39;
constexpr int kTagLaneLsb    = 43;
constexpr int kTagIterLsb    = 46;
constexpr int kTagLayerLsb   = 52;
constexpr int kTagFrameLsb   = 61;
constexpr int kTagLayerBits  = 9;
constexpr int kTagFrameBits  = 3;

using Rng = std::mt19937_64;

// -----------------------------------------------------------------------------
// Run control
// -----------------------------------------------------------------------------
inline long plusarg(int argc, char** argv, const char* name, long fallback) {
  const std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], key.c_str(), key.size()) == 0)
      return std::strtol(argv[i] + key.size(), nullptr, 0);
  }
  return fallback;
}

inline std::string plusarg_text(int argc, char** argv, const char* name, const char* fallback) {
  const std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], key.c_str(), key.size()) == 0) return argv[i] + key.size();
  }
  return fallback;
}

inline uint64_t seed_arg(int argc, char** argv) {
  const char* key = "+verilator+seed+";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], key, std::strlen(key)) == 0)
      return std::strtoull(argv[i] + std::strlen(key), nullptr, 0);
  }
  return 1;
}

[[noreturn]] inline void fail(const std::string& test, const std::string& reason) {
  std::printf("FAIL %s: %s\n", test.c_str(), reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

inline bool chance(Rng& rng, int percent) {
  return int(rng() % 100) < percent;
}

inline int pick(Rng& rng, int low, int high) {
  return low + int(rng() % uint64_t(high - low + 1));
}

// -----------------------------------------------------------------------------
// Bit fields of wide ports
// -----------------------------------------------------------------------------
inline void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int at = lsb + b;
    const uint32_t mask = 1u << (at % 32);
    if ((value >> b) & 1)
      words[at / 32] |= mask;
    else
      words[at / 32] &= ~mask;
  }
}

inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int at = lsb + b;
    value |= uint64_t((words[at / 32] >> (at % 32)) & 1) << b;
  }
  return value;
}

inline uint64_t field(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((uint64_t(1) << width) - 1);
}

// -----------------------------------------------------------------------------
// Messages
// -----------------------------------------------------------------------------
// Entries above n_m are don't-care and get random contents
inline void pack_msg(const spb::Msg& msg, uint32_t* words, Rng& rng) {
  for (int w = 0; w < kMsgWords; ++w) words[w] = 0;
  put_bits(words, 0, kCostW, msg.comp);
  for (int k = 0; k < kNmMax; ++k) {
    const int lsb = kCostW + k * kEntryW;
    if (k < int(msg.e.size())) {
      put_bits(words, lsb, kCostW, msg.e[k].cost);
      put_bits(words, lsb + kCostW, kSymW, msg.e[k].sym);
    } else {
      put_bits(words, lsb, kEntryW, rng());
    }
  }
}

inline spb::Msg unpack_msg(const uint32_t* words, int nm) {
  spb::Msg msg;
  msg.comp = uint8_t(get_bits(words, 0, kCostW));
  msg.e.resize(nm);
  for (int k = 0; k < nm; ++k) {
    const int lsb = kCostW + k * kEntryW;
    msg.e[k].cost = uint8_t(get_bits(words, lsb, kCostW));
    msg.e[k].sym = uint8_t(get_bits(words, lsb + kCostW, kSymW));
  }
  return msg;
}

inline std::string msg_text(const spb::Msg& msg) {
  std::string text = "[";
  char item[32];
  for (size_t k = 0; k < msg.e.size(); ++k) {
    std::snprintf(item, sizeof item, "%s%d:%d", k ? " " : "", msg.e[k].sym, msg.e[k].cost);
    text += item;
  }
  std::snprintf(item, sizeof item, "] comp %d", msg.comp);
  return text + item;
}

inline bool msg_equal(const spb::Msg& x, const spb::Msg& y) {
  if (x.comp != y.comp || x.e.size() != y.e.size()) return false;
  for (size_t k = 0; k < x.e.size(); ++k)
    if (x.e[k].sym != y.e[k].sym || x.e[k].cost != y.e[k].cost) return false;
  return true;
}

inline uint64_t pack_cfg(const spb::EngineCfg& cfg) {
  return (uint64_t(cfg.offset) << kCfgOffsetLsb) | (uint64_t(cfg.budget) << kCfgBudgetLsb)
       | (uint64_t(cfg.nm) << kCfgNmLsb) | (uint64_t(cfg.m == 8) << kCfgGf256Lsb);
}

// Shape of a random message
struct MsgStyle {
  int cost_max   = 127;   // spread of the entry costs
  int zero_first = 70;    // percent of messages with entry 0 at cost 0
  int comp_extra = 20;    // compensation above the last cost, at most
};

inline MsgStyle random_style(Rng& rng) {
  MsgStyle style;
  switch (rng() % 6) {
    case 0: style.cost_max = 2; style.comp_extra = 2; break;     // many ties
    case 1: style.cost_max = 8; style.comp_extra = 4; break;
    case 2: style.cost_max = 40; break;
    case 3: style.cost_max = 127; style.comp_extra = 127; break;
    case 4: style.cost_max = 127; style.zero_first = 0; style.comp_extra = 0; break;
    default: style.cost_max = 20; style.comp_extra = 0; break;
  }
  return style;
}

// Valid message with n_m distinct symbols below q. A share of the symbols
// comes from the pool, so that two operands overlap as much as wanted.
inline spb::Msg random_msg(Rng& rng, int m, int nm, const MsgStyle& style,
                           const std::vector<uint8_t>& pool = {}, int pool_percent = 0) {
  const int q = 1 << m;
  std::vector<bool> used(256, false);
  std::vector<uint8_t> syms;
  std::vector<uint8_t> shuffled = pool;
  std::shuffle(shuffled.begin(), shuffled.end(), rng);
  size_t next_pool = 0;
  while (int(syms.size()) < nm) {
    int sym;
    if (next_pool < shuffled.size() && chance(rng, pool_percent))
      sym = shuffled[next_pool++];
    else
      sym = int(rng() % uint64_t(q));
    if (used[sym]) continue;
    used[sym] = true;
    syms.push_back(uint8_t(sym));
  }

  std::vector<int> costs(nm);
  for (int& cost : costs) cost = pick(rng, 0, style.cost_max);
  std::sort(costs.begin(), costs.end());
  if (chance(rng, style.zero_first)) {
    const int base = costs[0];
    for (int& cost : costs) cost -= base;
  }

  spb::Msg msg;
  msg.e.resize(nm);
  for (int k = 0; k < nm; ++k) {
    msg.e[k].sym = syms[k];
    msg.e[k].cost = uint8_t(costs[k]);
  }
  msg.comp = uint8_t(std::min(kCostMax, costs[nm - 1] + pick(rng, 0, style.comp_extra)));
  return msg;
}

inline std::vector<uint8_t> symbols_of(const spb::Msg& msg) {
  std::vector<uint8_t> syms;
  for (const spb::Entry& entry : msg.e) syms.push_back(entry.sym);
  return syms;
}

// VN step settings, m and n_m drawn where zero
inline spb::EngineCfg random_vn_cfg(Rng& rng, int m, int nm) {
  spb::EngineCfg cfg;
  cfg.m = m ? m : (chance(rng, 50) ? 6 : 8);
  cfg.nm = nm ? nm : pick(rng, kNmMin, kNmMax);
  cfg.budget = pick(rng, cfg.nm, 2 * cfg.nm);
  switch (rng() % 4) {
    case 0: cfg.offset = 0; break;
    case 1: cfg.offset = kCostMax; break;
    default: cfg.offset = pick(rng, 0, 40); break;
  }
  return cfg;
}

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
// Primitive polynomials used by the tests, checked against the model
const std::vector<int> kPolys64  = {0x43, 0x61, 0x67, 0x6D};
const std::vector<int> kPolys256 = {0x11D, 0x12B, 0x15F, 0x187};

inline void check_polys(const std::string& test) {
  for (int poly : kPolys64)
    if (!spb::Gf(6, poly).primitive()) fail(test, "test polynomial not primitive");
  for (int poly : kPolys256)
    if (!spb::Gf(8, poly).primitive()) fail(test, "test polynomial not primitive");
}

// -----------------------------------------------------------------------------
// Clock and reset
// -----------------------------------------------------------------------------
// Inputs are driven with the clock low, settle() evaluates them, and tick()
// gives one rising edge. An assertion failure or $stop ends the test.
template <typename Top>
class Bench {
 public:
  Bench(int argc, char** argv, const std::string& test, uint64_t watchdog)
      : test_(test), watchdog_(watchdog) {
    context_.commandArgs(argc, argv);
    context_.fatalOnError(false);
    top_ = new Top(&context_);
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Top* operator->() { return top_; }
  uint64_t cycle() const { return cycle_; }
  const std::string& test() const { return test_; }

  void settle() {
    top_->eval();
    check();
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    check();
    top_->clk = 0;
    top_->eval();
    check();
    if (++cycle_ > watchdog_) fail(test_, "watchdog after " + std::to_string(cycle_) + " cycles");
  }

  void reset(int cycles) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; ++i) tick();
    top_->rst_n = 1;
    settle();
  }

 private:
  void check() {
    if (context_.gotError() || context_.gotFinish())
      fail(test_, "assertion or $stop at cycle " + std::to_string(cycle_));
  }

  VerilatedContext context_;
  Top* top_ = nullptr;
  std::string test_;
  uint64_t watchdog_;
  uint64_t cycle_ = 0;
};

// -----------------------------------------------------------------------------
// Stream run
// -----------------------------------------------------------------------------
struct StreamStats {
  std::vector<uint64_t> accept_cycle;
  uint64_t first_accept = 0;
  uint64_t last_accept = 0;
  uint64_t max_gap = 0;
  uint64_t first_output = 0;
  int accepted = 0;
  int checked = 0;
  int max_in_flight = 0;
};

struct StreamTraffic {
  int idle = 0;                   // percent of cycles without a new input
  int backpressure = 0;           // percent of cycles with the output stalled
  int stall = 0;                  // a stall holds the output for this many cycles
  uint64_t quiet_limit = 2000;
  const char* item = "an item";
};

// Feeds the items through one in/out handshake pair and hands each output to
// check() with the oldest accepted item. drive() sets the input fields.
template <typename Top, typename Item, typename Drive, typename Check>
StreamStats run_stream(Bench<Top>& bench, Rng& rng, std::deque<Item> items, const StreamTraffic& traffic,
                       Drive drive, Check check) {
  StreamStats stats;
  std::deque<Item> expected;
  bool driving = false;
  Item current;
  const size_t total = items.size();
  uint64_t quiet = 0;
  int stall_left = 0;

  while (stats.checked < int(total)) {
    if (!driving && !items.empty() && !chance(rng, traffic.idle)) {
      current = items.front();
      items.pop_front();
      driving = true;
      drive(current);
    }
    bench->in_valid = driving;
    bool stalled = chance(rng, traffic.backpressure);
    if (stall_left > 0) {
      --stall_left;
      stalled = true;
    } else if (stalled && traffic.stall > 1) {
      stall_left = traffic.stall - 1;
    }
    bench->out_ready = !stalled;
    bench.settle();

    const bool in_fire = bench->in_valid && bench->in_ready;
    const bool out_fire = bench->out_valid && bench->out_ready;

    if (out_fire) {
      if (expected.empty()) fail(bench.test(), std::string("output without ") + traffic.item);
      check(expected.front(), stats.checked);
      if (stats.checked == 0) stats.first_output = bench.cycle();
      expected.pop_front();
      ++stats.checked;
      quiet = 0;
    } else if (++quiet > traffic.quiet_limit) {
      fail(bench.test(), "no output for " + std::to_string(traffic.quiet_limit) + " cycles");
    }

    if (in_fire) {
      if (stats.accepted == 0) {
        stats.first_accept = bench.cycle();
      } else {
        stats.max_gap = std::max(stats.max_gap, bench.cycle() - stats.last_accept);
      }
      stats.last_accept = bench.cycle();
      stats.accept_cycle.push_back(bench.cycle());
      ++stats.accepted;
      expected.push_back(current);
      stats.max_in_flight = std::max(stats.max_in_flight, int(expected.size()));
      driving = false;
    }
    bench.tick();
  }
  return stats;
}

}  // namespace tb
