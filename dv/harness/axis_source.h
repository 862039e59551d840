// =============================================================================
// axis_source.h : AXI4-Stream burst source with random gaps
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "bench.h"

namespace tb {

constexpr int kLlrsPerBeat = 8;

struct AxisBurst {
  uint64_t header = 0;                      // TUSER of the first beat
  std::vector<uint8_t> llr;                 // LLR bytes in burst order
  int beats = -1;                           // TLAST position, ceil(llr / 8) when negative
  std::function<void(uint64_t cycle)> on_offer;    // header beat first driven
  std::function<void(uint64_t cycle)> on_accept;   // header beat taken
  std::function<void(uint64_t cycle)> on_done;     // last beat taken
};

class AxisSource : public Agent {
 public:
  explicit AxisSource(Bench& bench);

  void push(AxisBurst burst);
  bool idle() const { return bursts_.empty() && !valid_; }
  size_t queued() const { return bursts_.size(); }
  uint64_t beats_taken() const { return beats_taken_; }

  // A stall takes effect once the beat on the bus has been taken
  void stall(bool on) { stall_ = on; }
  Traffic traffic;
  bool offer_in_reset = false;   // present beats while the design is in reset

  void drive() override;
  void sample() override;
  void on_reset() override;

 private:
  void load_beat();

  Bench& bench_;
  std::deque<AxisBurst> bursts_;
  int beat_ = 0;
  bool valid_ = false;
  uint64_t data_ = 0;
  uint64_t user_ = 0;
  bool last_ = false;
  bool stall_ = false;
  uint64_t beats_taken_ = 0;
};

}  // namespace tb
