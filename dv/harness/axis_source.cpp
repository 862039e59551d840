// =============================================================================
// axis_source.cpp : AXI4-Stream burst source with random gaps
// =============================================================================
#if defined(SPB_BUILD_INLINE)

#include "axis_source.h"

namespace tb {

AxisSource::AxisSource(Bench& bench) : bench_(bench) { bench_.add_agent(this); }

void AxisSource::push(AxisBurst burst) {
  if (burst.beats < 0) burst.beats = int((burst.llr.size() + kLlrsPerBeat - 1) / kLlrsPerBeat);
  if (burst.beats < 1) fail("AXIS source: burst of no beats");
  bursts_.push_back(std::move(burst));
}

// Bytes past the burst's LLRs and TUSER after the first beat carry noise
void AxisSource::load_beat() {
  const AxisBurst& b = bursts_.front();
  data_ = 0;
  for (int i = 0; i < kLlrsPerBeat; ++i) {
    const size_t at = size_t(beat_) * kLlrsPerBeat + i;
    const uint8_t byte = at < b.llr.size() ? b.llr[at] : uint8_t(bench_.rand32());
    data_ |= uint64_t(byte) << (8 * i);
  }
  user_ = beat_ == 0 ? b.header : bench_.rand64() & 0xFFFFFFFFFFFFull;
  last_ = beat_ + 1 == b.beats;
}

void AxisSource::drive() {
  Top& t = bench_.top();
  if (!valid_ && !bursts_.empty() && !stall_ && (offer_in_reset || !bench_.in_reset()) && !bench_.chance(traffic.valid_gap)) {
    load_beat();
    valid_ = true;
    if (beat_ == 0 && bursts_.front().on_offer) bursts_.front().on_offer(bench_.cycle());
  }
  t.axis_in_tvalid = valid_;
  if (valid_) {
    t.axis_in_tdata = data_;
    t.axis_in_tuser = user_;
    t.axis_in_tlast = last_;
  } else {
    t.axis_in_tdata = bench_.rand64();
    t.axis_in_tuser = bench_.rand64() & 0xFFFFFFFFFFFFull;
    t.axis_in_tlast = bench_.rand32() & 1;
  }
}

void AxisSource::sample() {
  Top& t = bench_.top();
  if (!valid_ || !t.axis_in_tready || bench_.in_reset()) return;
  valid_ = false;
  ++beats_taken_;
  AxisBurst& b = bursts_.front();
  if (beat_ == 0 && b.on_accept) b.on_accept(bench_.cycle());
  if (++beat_ == b.beats) {
    auto done = b.on_done;
    bursts_.pop_front();
    beat_ = 0;
    if (done) done(bench_.cycle());
  }
}

void AxisSource::on_reset() {
  // Bursts not yet sent are lost with the design's state
  bursts_.clear();
  beat_ = 0;
  valid_ = false;
}

}  // namespace tb

#endif
