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

  for (int lane = 0; lane < 8; ++lane) {
    if (!(fire >> lane & 1)) continue;
    const int frame = frames >> (kFrameBits * lane) & (kFrames - 1);
    const bool first_layer = first >> lane & 1;
    int& job = job_of_frame_[frame];

    // New job on this frame identifier
    if (first_layer && (job < 0 || (later_layer_[frame] && now > last_[frame] + kReuseGap))) {
      CnArrayJob j;
      j.first_edge = now;
      j.gf256 = cfg >> (8 * lane + 7) & 1;
      j.nm = int(cfg >> (8 * lane) & 0x3F);
      jobs_.push_back(j);
      job = int(jobs_.size() - 1);
      later_layer_[frame] = false;
    } else if (!first_layer) {
      later_layer_[frame] = true;
    }
    if (job >= 0) jobs_[size_t(job)].last_edge = now;
    last_[frame] = now;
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
extern "C" void spb_cn_array_sample(int valid, int fire, int frames, int first, int cfg_low, int cfg_high) {
  if (tb::CnArrayProbe::active)
    tb::CnArrayProbe::active->sample(valid, fire, frames, first,
                                     uint64_t(uint32_t(cfg_low)) | uint64_t(uint32_t(cfg_high)) << 32);
}
