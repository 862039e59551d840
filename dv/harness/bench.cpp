// =============================================================================
// bench.cpp : top-level testbench clock, reset and agents
// =============================================================================
#include "bench.h"

#include <cstdio>

#include "apb_driver.h"
#if VM_COVERAGE
#include "spb_cov_dump.h"
#endif
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

namespace tb {

// -----------------------------------------------------------------------------
// Failures
// -----------------------------------------------------------------------------
std::string strf(const char* format, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

void fail(const char* format, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  throw TestFailure(buffer);
}

// -----------------------------------------------------------------------------
// Construction
// -----------------------------------------------------------------------------
Bench::Bench(const std::string& test, uint64_t seed, const std::map<std::string, std::string>& options)
    : test_(test), seed_(seed), options_(options), rng_(seed * 0x9E3779B97F4A7C15ull + 1) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed % 0x7FFFFFFEull) + 1);   // 0 would ask for a time-based seed
  context_->fatalOnError(false);
  top_ = std::make_unique<Top>(context_.get(), "top");

  // Jobs are sampled before APB, so a job accepted in the cycle of a COMMIT
  // completion takes the old copy, as the design must do
#if defined(SPB_BUILD_OFFLOAD)
  mem_ = std::make_unique<AxiMem>(*this);
#else
  source_ = std::make_unique<AxisSource>(*this);
  sink_ = std::make_unique<AxisSink>(*this);
#endif
  apb_ = std::make_unique<Apb>(*this);

  // Power up with random state, then assert reset with a falling edge
  top_->clk = 0;
  top_->rst_n = 1;
  for (Agent* agent : agents_) agent->drive();
  top_->eval();
  assert_reset();
}

// Coverage is written before the final blocks, because the final blocks of a
// hierarchical model free the shared units and their coverage counters.
Bench::~Bench() {
#if VM_COVERAGE
  spb_cov_write();
#endif
  if (top_) top_->final();
}

std::string Bench::option(const std::string& key, const std::string& fallback) const {
  auto it = options_.find(key);
  return it == options_.end() ? fallback : it->second;
}

void Bench::finish() { top_->final(); }

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
void Bench::step(int cycles) {
  for (int i = 0; i < cycles; ++i) {
    if (cycle_ >= budget_)
      fail("watchdog: cycle budget of %llu cycles expired", (unsigned long long)budget_);

    // Inputs for the coming edge
    for (Agent* agent : agents_) agent->drive();
    top_->eval();

    // Settled values just before the edge. Until the first edge after power-up
    // the check waits: a synchronized reset that powers up low gives the
    // simulator no falling edge, so flops behind it keep random values until a
    // clock edge, where silicon would hold them in reset at once.
    if (in_reset() && powered_up_) check_quiet();
    for (auto& monitor : monitors_) monitor();
    for (Agent* agent : agents_) agent->sample();
    if (before_edge_) {
      auto action = std::move(before_edge_);
      before_edge_ = nullptr;
      action();
    }

    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    powered_up_ = true;
    if (rst_n_ && edges_since_release_ < 1000) ++edges_since_release_;

    top_->clk = 0;
    context_->timeInc(1);
    top_->eval();
    ++cycle_;
    if (context_->gotError()) fail("the design stopped with an error (assertion or $stop, see the %%Error line above)");
  }
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
void Bench::assert_reset() {
  rst_n_ = false;
  edges_since_release_ = 0;
  top_->rst_n = 0;
  top_->eval();
  for (Agent* agent : agents_) agent->on_reset();
}

void Bench::release_reset() {
  rst_n_ = true;
  edges_since_release_ = 0;
  top_->rst_n = 1;
  top_->eval();
}

void Bench::random_traffic() {
  apb().set_max_gap(range(0, 3));
#if defined(SPB_BUILD_OFFLOAD)
  mem().traffic.valid_gap = range(0, 30);
  mem().traffic.ready_stall = range(0, 30);
  mem().max_latency = range(0, 20);
#else
  source().traffic.valid_gap = range(0, 30);
  sink().traffic.ready_stall = range(0, 30);
#endif
}

void Bench::reset(int low_cycles) {
  assert_reset();
  step(low_cycles);
  release_reset();
  while (in_reset()) step();
}

void Bench::check_quiet() {
  Top& t = *top_;
  std::string busy;
  if (t.apb_pready) busy += " apb_pready";
  if (t.irq) busy += " irq";
#if defined(SPB_BUILD_OFFLOAD)
  if (t.axi_arvalid) busy += " axi_arvalid";
  if (t.axi_awvalid) busy += " axi_awvalid";
  if (t.axi_wvalid) busy += " axi_wvalid";
  if (t.axi_rready) busy += " axi_rready";
  if (t.axi_bready) busy += " axi_bready";
#else
  if (t.axis_in_tready) busy += " axis_in_tready";
  if (t.axis_out_tvalid) busy += " axis_out_tvalid";
#endif
  if (!busy.empty())
    fail("cycle %llu: high during reset (rst_n %d, %d edges since release):%s", (unsigned long long)cycle_,
         int(rst_n_), edges_since_release_, busy.c_str());
}

}  // namespace tb
