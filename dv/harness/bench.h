// =============================================================================
// bench.h : top-level testbench clock, reset and agents
// =============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include <verilated.h>

#if defined(SPB_BUILD_OFFLOAD)
#include "Vspb_offload.h"
using Top = Vspb_offload;
constexpr bool kOffload = true;
#elif defined(SPB_BUILD_INLINE)
#include "Vspb_inline.h"
using Top = Vspb_inline;
constexpr bool kOffload = false;
#else
#error "build with SPB_BUILD_OFFLOAD or SPB_BUILD_INLINE"
#endif

namespace tb {

// -----------------------------------------------------------------------------
// Failures
// -----------------------------------------------------------------------------
struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string strf(const char* format, ...) __attribute__((format(printf, 1, 2)));

// -----------------------------------------------------------------------------
// Agents
// -----------------------------------------------------------------------------
// drive() sets the inputs for the coming clock edge, sample() sees the settled
// outputs and inputs just before that edge and records the handshakes.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() = 0;
  virtual void sample() = 0;
  virtual void on_reset() {}
};

// Backpressure and gap probabilities, in percent
struct Traffic {
  int valid_gap = 30;
  int ready_stall = 30;
};

class Apb;
class AxiMem;
class AxisSource;
class AxisSink;

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, const std::map<std::string, std::string>& options);
  ~Bench();

  Top& top() { return *top_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  const std::string& test() const { return test_; }
  uint64_t seed() const { return seed_; }
  std::string option(const std::string& key, const std::string& fallback = "") const;

  // Random helpers
  uint64_t rand64() { return rng_(); }
  uint32_t rand32() { return uint32_t(rng_()); }
  int range(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }
  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // Cycle budget of the whole test; the watchdog fails the test on expiry
  void set_budget(uint64_t cycles) { budget_ = cycles; }

  // Figure printed on the PASS line
  void set_summary(const std::string& text) { summary_ = text; }
  const std::string& summary() const { return summary_; }

  void step(int cycles = 1);
  template <class Cond>
  uint64_t wait_until(Cond cond, uint64_t max_cycles, const std::string& what) {
    const uint64_t start = cycle_;
    while (!cond()) {
      if (cycle_ - start >= max_cycles) fail("%s within %llu cycles", what.c_str(), (unsigned long long)max_cycles);
      step();
    }
    return cycle_ - start;
  }

  // Reset: rst_n falls between clock edges, so asynchronously
  void assert_reset();
  void release_reset();
  void reset(int low_cycles = 5);          // full sequence, returns in the first cycle out of reset
  bool in_reset() const { return !rst_n_ || edges_since_release_ < kSyncEdges; }
  bool first_cycle_out_of_reset() const { return rst_n_ && edges_since_release_ == kSyncEdges; }
  bool second_cycle_out_of_reset() const { return rst_n_ && edges_since_release_ == kSyncEdges + 1; }

  // Random APB gaps and memory or stream stalls
  void random_traffic();

  // Agents and monitors in sample order
  void add_agent(Agent* agent) { agents_.push_back(agent); }
  void add_monitor(std::function<void()> monitor) { monitors_.push_back(std::move(monitor)); }

  // Runs once, after the samples of the next cycle and before its rising edge
  void before_next_edge(std::function<void()> action) { before_edge_ = std::move(action); }

  Apb& apb() { return *apb_; }
#if defined(SPB_BUILD_OFFLOAD)
  AxiMem& mem() { return *mem_; }
#else
  AxisSource& source() { return *source_; }
  AxisSink& sink() { return *sink_; }
#endif

  void finish();

  static constexpr int kSyncEdges = 2;

 private:
  void check_quiet();

  std::string test_;
  uint64_t seed_;
  std::map<std::string, std::string> options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t budget_ = 200000;
  std::string summary_;
  bool rst_n_ = false;
  bool powered_up_ = false;
  int edges_since_release_ = 0;
  std::vector<Agent*> agents_;
  std::vector<std::function<void()>> monitors_;
  std::function<void()> before_edge_;

  std::unique_ptr<Apb> apb_;
#if defined(SPB_BUILD_OFFLOAD)
  std::unique_ptr<AxiMem> mem_;
#else
  std::unique_ptr<AxisSource> source_;
  std::unique_ptr<AxisSink> sink_;
#endif
};

}  // namespace tb
