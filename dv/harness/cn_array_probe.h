// =============================================================================
// cn_array_probe.h : check node array activity from its bound monitor
// =============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace tb {

// Jobs in the order their first layer reaches the array. Times count the
// cycles sampled out of reset.
struct CnArrayJob {
  uint64_t first_edge = 0;
  uint64_t last_edge = 0;
  bool gf256 = false;
  int nm = 0;
  int frame = 0;
};

// A frame taking a decoding slot, with the frame in the other slot if any
struct SlotStart {
  uint64_t cycle = 0;
  int slot = 0;
  int frame = 0;
  int other_frame = -1;
};

class CnArrayProbe {
 public:
  CnArrayProbe();
  ~CnArrayProbe();

  void sample(int valid, int fire, int frames, int first, uint64_t cfg);
  void sample_slots(int busy, int start, int frames);

  // Cycles strictly between from and to with no input valid on any lane
  uint64_t idle_between(uint64_t from, uint64_t to) const;

  const std::vector<CnArrayJob>& jobs() const { return jobs_; }
  const std::vector<SlotStart>& slot_starts() const { return starts_; }

  // No edge taken by any lane in the cycle, and a decoding slot held by no frame
  bool no_entry(uint64_t cycle) const { return cycle >= fired_.size() || !fired_[size_t(cycle)]; }
  bool slot_empty(uint64_t cycle) const { return cycle < slot_empty_.size() && slot_empty_[size_t(cycle)]; }
  uint64_t cycles() const { return busy_.size(); }

  static CnArrayProbe* active;

 private:
  std::vector<uint8_t> busy_;
  std::vector<uint8_t> fired_;
  std::vector<uint8_t> slot_empty_;
  std::vector<SlotStart> starts_;
  std::vector<CnArrayJob> jobs_;
  // Frame identifiers of the core and the bits of each in a lane's field
  static constexpr int kFrames = 8;
  static constexpr int kFrameBits = 3;

  // A new job on a frame identifier starts at the first edge after the frame
  // takes a decoding slot. Within a job, a first-layer edge on one lane can
  // follow later layers on another after a long pause of the frame (weight-12
  // rows of the N = 682 code), so an edge alone cannot tell a new job.
  int job_of_frame_[kFrames] = {-1, -1, -1, -1, -1, -1, -1, -1};
  bool slot_taken_[kFrames] = {};
};

}  // namespace tb
