// =============================================================================
// cn_array_probe.cpp : check node array activity from its bound monitor
// =============================================================================
#include "cn_array_probe.h"

#include <cstddef>

namespace tb {

CnArrayProbe* CnArrayProbe::active = nullptr;

CnArrayProbe::CnArrayProbe() { active = this; }

CnArrayProbe::~CnArrayProbe() {
  if (active == this) active = nullptr;
}

void CnArrayProbe::sample(int valid, int fire, int frames, int first, uint64_t cfg) {
  const uint64_t now = busy_.size();
  busy_.push_back(valid != 0);
  fired_.push_back(fire != 0);

  for (int lane = 0; lane < 8; ++lane) {
    if (!(fire >> lane & 1)) continue;
    const int frame = frames >> (kFrameBits * lane) & (kFrames - 1);
    const bool first_layer = first >> lane & 1;
    int& job = job_of_frame_[frame];

    // New job on this frame identifier
    if (first_layer && slot_taken_[frame]) {
      CnArrayJob j;
      j.first_edge = now;
      j.gf256 = cfg >> (8 * lane + 7) & 1;
      j.nm = int(cfg >> (8 * lane) & 0x3F);
      j.frame = frame;
      jobs_.push_back(j);
      job = int(jobs_.size() - 1);
      slot_taken_[frame] = false;
    }
    if (job >= 0) jobs_[size_t(job)].last_edge = now;
  }
}

void CnArrayProbe::sample_slots(int busy, int start, int frames) {
  const uint64_t now = slot_empty_.size();
  slot_empty_.push_back((busy & 3) != 3);
  for (int s = 0; s < 2; ++s) {
    if (!(start >> s & 1)) continue;
    SlotStart e;
    e.cycle = now;
    e.slot = s;
    e.frame = frames >> (kFrameBits * s) & (kFrames - 1);
    if (busy >> (1 - s) & 1) e.other_frame = frames >> (kFrameBits * (1 - s)) & (kFrames - 1);
    starts_.push_back(e);
    slot_taken_[e.frame] = true;
  }
}

uint64_t CnArrayProbe::idle_between(uint64_t from, uint64_t to) const {
  uint64_t idle = 0;
  for (uint64_t c = from + 1; c < to; ++c) idle += c >= busy_.size() || !busy_[size_t(c)];
  return idle;
}

}  // namespace tb

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
extern "C" void spb_slot_sample(int busy, int start, int frames) {
  if (tb::CnArrayProbe::active) tb::CnArrayProbe::active->sample_slots(busy, start, frames);
}

extern "C" void spb_cn_array_sample(int valid, int fire, int frames, int first, int cfg_low, int cfg_high) {
  if (tb::CnArrayProbe::active)
    tb::CnArrayProbe::active->sample(valid, fire, frames, first,
                                     uint64_t(uint32_t(cfg_low)) | uint64_t(uint32_t(cfg_high)) << 32);
}
