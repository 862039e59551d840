// =============================================================================
// regmap.h : register addresses and fields for the testbench
// =============================================================================
#pragma once

#include <cstdint>

#include "spb_regs.h"

namespace tb {
namespace reg {

constexpr int kSlots = SPB_SLOT_COUNT;
constexpr int kRings = SPB_RING_COUNT;
constexpr int kEMax = SPB_E_MAX;
constexpr int kEdgeDataWaits = 4;

inline uint32_t slot(int s, uint32_t offset) { return SPB_SLOT_ADDR(s, offset); }
inline uint32_t ring(int r, uint32_t offset) { return SPB_RING_ADDR(r, offset); }

inline bool is_edge_data(uint32_t addr) {
  return addr >= SPB_SLOT_BASE && addr < SPB_SLOT_BASE + SPB_SLOT_STRIDE * kSlots &&
         (addr - SPB_SLOT_BASE) % SPB_SLOT_STRIDE == SPB_SLOT_EDGE_DATA;
}

// Mapped addresses of the build under test (Interface Specification, Section 3)
inline bool is_mapped(uint32_t addr, bool offload) {
  if (addr & 3) return false;
  if (addr <= SPB_ERROR_INFO) return true;
  if (addr >= SPB_SLOT_BASE && addr < SPB_SLOT_BASE + SPB_SLOT_STRIDE * kSlots)
    return (addr - SPB_SLOT_BASE) % SPB_SLOT_STRIDE <= SPB_SLOT_LAYERS;
  if (offload && addr >= SPB_RING_BASE && addr < SPB_RING_BASE + SPB_RING_STRIDE * kRings)
    return (addr - SPB_RING_BASE) % SPB_RING_STRIDE <= SPB_RING_STATUS;
  return false;
}

#if defined(SPB_BUILD_OFFLOAD)
inline bool is_mapped(uint32_t addr) { return is_mapped(addr, true); }
#else
inline bool is_mapped(uint32_t addr) { return is_mapped(addr, false); }
#endif

}  // namespace reg
}  // namespace tb
