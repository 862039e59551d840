// =============================================================================
// apb_driver.h : APB4 manager with random idle gaps
// =============================================================================
#pragma once

#include <cstdint>

#include "bench.h"

namespace tb {

enum class Resp { OK, ERR, ANY };

struct ApbResult {
  bool error = false;
  uint32_t rdata = 0;
  int waits = 0;
  uint64_t done_cycle = 0;   // cycle whose closing edge completed the access
};

class Apb : public Agent {
 public:
  explicit Apb(Bench& bench);

  // Blocking accesses; the response is checked against the expectation
  ApbResult read(uint32_t addr, Resp expect = Resp::OK);
  ApbResult write(uint32_t addr, uint32_t data, Resp expect = Resp::OK);
  uint32_t rd(uint32_t addr) { return read(addr).rdata; }
  void wr(uint32_t addr, uint32_t data) { write(addr, data); }

  // Non-blocking access for tests that need exact cycles
  void start(bool write, uint32_t addr, uint32_t data, bool skip_gap = false);
  bool busy() const { return state_ != State::IDLE; }
  bool in_access_phase() const { return state_ == State::ACCESS; }
  const ApbResult& last() const { return last_; }

  // Idle cycles drawn from 0 to max_gap before every access
  void set_max_gap(int cycles) { max_gap_ = cycles; }
  bool held_across_reset() const;
  int allowed_waits(uint32_t addr) const;

  void drive() override;
  void sample() override;
  void on_reset() override;

 private:
  enum class State { IDLE, GAP, SETUP, ACCESS };
  ApbResult run(bool write, uint32_t addr, uint32_t data, Resp expect);

  Bench& bench_;
  State state_ = State::IDLE;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t wdata_ = 0;
  uint32_t strb_ = 0xF;
  uint32_t prot_ = 0;
  int gap_ = 0;
  int waits_ = 0;
  int max_gap_ = 3;
  ApbResult last_;
  bool done_ = false;
};

}  // namespace tb
