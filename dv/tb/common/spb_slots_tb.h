// =============================================================================
// spb_slots_tb.h : profile slots and bursts for the Inline testbenches
// =============================================================================
#pragma once

#include <cstdint>

#include "spb_io_tb.h"

namespace tb {

// -----------------------------------------------------------------------------
// Profile manager stand-in
// -----------------------------------------------------------------------------
struct Slot {
  bool committed = false;
  bool good = false;
  int gen = 0;
  long commits = 0;   // without the wrap of gen
  int copy = 0;
  spb::Profile prof;
  HdrImage hdr;
  uint32_t derived = 0;
};

constexpr int kSlots     = 8;
constexpr int kGoodSlots = 6;

// A commit moves the slot to its other copy. The shape is kept unless a new
// one is asked for or the slot never had one.
inline void commit_slot(Slot* slots, int s, Rng& rng, int max_bits, bool new_shape) {
  Slot& slot = slots[s];
  slot.committed = true;
  slot.gen = (slot.gen + 1) & 0xFF;
  ++slot.commits;
  slot.copy = s * 2 + ((slot.copy & 1) ^ 1);
  slot.good = true;
  if (new_shape || slot.prof.n == 0) slot.prof = random_shape(rng, max_bits);
  slot.hdr = pack_hdr(slot.prof, rng);
  slot.derived = pack_derived(slot.prof, pick(rng, 1, 512));
}

// Slots 0 to 5 are committed, slot 6 holds a bad copy of slot 0 and slot 7
// was never committed.
inline void init_slots(Slot* slots, Rng& rng, int max_bits) {
  for (int s = 0; s < kGoodSlots; ++s) commit_slot(slots, s, rng, max_bits, true);
  slots[6] = slots[0];
  slots[6].copy = 12;
  slots[6].good = false;
  slots[7] = Slot();
  slots[7].copy = 14;
  slots[7].prof = random_shape(rng, max_bits);
  slots[7].hdr = pack_hdr(slots[7].prof, rng);
}

inline int slot_cause(const Slot& slot) {
  if (!slot.committed) return spb::CAUSE_NOT_COMMITTED;
  if (!slot.good) return spb::CAUSE_PROFILE_BAD;
  return spb::CAUSE_NONE;
}

// Acceptance answer for the slot named by the burst header
template <typename Top>
void drive_acc(Top* top, const Slot& slot) {
  top->acc_copy = uint8_t(slot.copy);
  top->acc_gen = uint8_t(slot.gen);
  for (int w = 0; w < hdr_f::kWords; ++w) top->acc_hdr[w] = slot.hdr.w[w];
  top->acc_derived = slot.derived;
  top->acc_ok = slot_cause(slot) == spb::CAUSE_NONE;
  top->acc_cause = uint8_t(slot_cause(slot));
}

// -----------------------------------------------------------------------------
// Burst header
// -----------------------------------------------------------------------------
template <typename Burst>
uint64_t burst_tuser(const Burst& b) {
  uint64_t u = 0;
  set(u, burst_f::kTag, uint64_t(b.tag));
  set(u, burst_f::kSlot, uint64_t(b.slot));
  set(u, burst_f::kRv, uint64_t(b.rv));
  set(u, burst_f::kHarq, uint64_t(b.harq));
  set(u, burst_f::kNewData, b.new_data);
  set(u, burst_f::kLlrCount, uint64_t(b.llr_count));
  return u;
}

}  // namespace tb
