// =============================================================================
// axis_sink.h : AXI4-Stream packet sink with random backpressure
// =============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "bench.h"

namespace tb {

class AxisSink : public Agent {
 public:
  explicit AxisSink(Bench& bench);

  std::function<void(const std::vector<uint64_t>& packet, uint64_t cycle)> on_packet;
  void stall(bool on) { stall_ = on; }
  bool mid_packet() const { return !beats_.empty(); }
  uint64_t packets() const { return packets_; }
  Traffic traffic;

  void drive() override;
  void sample() override;
  void on_reset() override;

 private:
  Bench& bench_;
  std::vector<uint64_t> beats_;
  bool ready_ = false;
  bool stall_ = false;
  bool held_ = false;
  uint64_t held_data_ = 0;
  bool held_last_ = false;
  uint64_t packets_ = 0;
};

}  // namespace tb
