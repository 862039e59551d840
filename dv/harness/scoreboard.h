// =============================================================================
// scoreboard.h : expected completions per queue from the job model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "spb_model.h"

namespace tb {

class Bench;

struct Expected {
  spb::Job job;
  spb::Completion cpl;
  int copy = 0;
  int queue = 0;            // ring (Offload) or 0 (Inline)
  int seq = 0;
  uint64_t accept_cycle = 0;
  uint64_t order = 0;        // acceptance order, never wraps

  // Offload buffers
  uint64_t out_addr = 0;
  uint64_t harq_addr = 0;
  std::vector<uint8_t> harq_image;   // combined LLRs, whole beats, when written
  std::vector<uint8_t> out_before;   // output buffer before the job

  // Model codeword (N symbols) of a converged decode or an encode, for the H check
  std::vector<uint8_t> codeword;
  int h_profile = -1;
};

class Scoreboard {
 public:
  static constexpr int kQueues = 4;
  static constexpr int kHarq = 16;

  explicit Scoreboard(Bench& bench) : bench_(bench) {}

  // Expected result of a job accepted now on the given copy view
  Expected& accept(const spb::Job& job, const spb::CopyView& copy, int queue);

  // Results the design produced; both fail the test on any difference
  const Expected& check_packet(const std::vector<uint64_t>& packet, uint64_t cycle);
  const Expected& check_record(int ring, const std::array<uint32_t, 4>& words, int phase, uint64_t cycle);

  const Expected* at(int queue, size_t index) const {
    return index < queue_[queue].size() ? &queue_[queue][index] : nullptr;
  }
  Expected* find(int queue, int tag);
  bool later_job_on_harq(const Expected& e) const;
  bool empty() const;
  size_t outstanding() const;
  int accepted() const { return accepted_; }
  int completed() const { return completed_; }

  // Completed jobs give their copy reference back to the slot model
  std::function<void(const Expected&)> on_complete;

  // Outcome tally
  std::array<int, 4> by_status{};
  int harq_erased = 0;

  // Jobs of several rings are accepted in arbitration order, which tests
  // check from the log, so the sequence number is then left out of the record
  bool exact_seq = true;
  struct Done {
    int queue = 0;
    int tag = 0;
    int seq = 0;
  };
  std::vector<Done> done_log;

  void reset();
  spb::HarqProc harq[kHarq];

 private:
  Bench& bench_;
  std::deque<Expected> queue_[kQueues];
  int accepted_ = 0;
  int completed_ = 0;
  Expected done_;
};

std::string describe(const spb::Completion& cpl);

}  // namespace tb
