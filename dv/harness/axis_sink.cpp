// =============================================================================
// axis_sink.cpp : AXI4-Stream packet sink with random backpressure
// =============================================================================
#if defined(SPB_BUILD_INLINE)

#include "axis_sink.h"

namespace tb {

namespace {

constexpr size_t kMaxPacketBeats = 1 + 4096 / 64;

}  // namespace

AxisSink::AxisSink(Bench& bench) : bench_(bench) { bench_.add_agent(this); }

void AxisSink::drive() {
  ready_ = !stall_ && !bench_.chance(traffic.ready_stall);
  bench_.top().axis_out_tready = ready_;
}

void AxisSink::sample() {
  Top& t = bench_.top();
  if (bench_.in_reset()) return;
  const uint64_t data = t.axis_out_tdata;
  const bool last = t.axis_out_tlast;

  // Data holds under backpressure
  if (held_) {
    if (!t.axis_out_tvalid) fail("axis_out: TVALID dropped before TREADY");
    if (data != held_data_ || last != held_last_)
      fail("axis_out: beat changed under backpressure (0x%016llx last %d, then 0x%016llx last %d)",
           (unsigned long long)held_data_, int(held_last_), (unsigned long long)data, int(last));
  }
  held_ = t.axis_out_tvalid && !ready_;
  held_data_ = data;
  held_last_ = last;

  if (!(t.axis_out_tvalid && ready_)) return;
  beats_.push_back(data);
  if (!last && beats_.size() >= kMaxPacketBeats)
    fail("axis_out: packet of %zu beats without TLAST", beats_.size());
  if (last) {
    std::vector<uint64_t> packet;
    packet.swap(beats_);
    ++packets_;
    if (on_packet)
      on_packet(packet, bench_.cycle());
    else
      fail("axis_out: unexpected packet, header 0x%016llx", (unsigned long long)packet[0]);
  }
}

void AxisSink::on_reset() {
  beats_.clear();
  held_ = false;
}

}  // namespace tb

#endif
