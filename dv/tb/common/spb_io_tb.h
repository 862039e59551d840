// =============================================================================
// spb_io_tb.h : records and profiles for the I/O testbenches
// =============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "spb_engine_tb.h"
#include "../../model/spb_model.h"

namespace tb {

// -----------------------------------------------------------------------------
// Packed records, low bit first
// -----------------------------------------------------------------------------
struct Field {
  int lsb;
  int width;
};

// spb_job_t
namespace job_f {
constexpr Field kNewData   = {0, 1};
constexpr Field kHarq      = {1, 4};
constexpr Field kRv        = {5, 2};
constexpr Field kCopyCause = {7, 4};
constexpr Field kCopyOk    = {11, 1};
constexpr Field kGen       = {12, 8};
constexpr Field kCopy      = {20, 4};
constexpr Field kSlot      = {24, 3};
constexpr Field kTag       = {27, 16};
constexpr Field kRing      = {43, 2};
constexpr Field kOp        = {45, 1};
constexpr Field kSeq       = {46, 16};
constexpr int kWidth       = 62;
}  // namespace job_f

// spb_prof_hdr_t
namespace hdr_f {
constexpr Field kEncodable = {0, 1};
constexpr Field kEdges     = {1, 12};
constexpr int kPunctLsb    = 13;          // P(rv) at 13 + 10.rv
constexpr Field kIterLimit = {53, 6};
constexpr Field kOffset    = {59, 7};
constexpr Field kBudget    = {66, 7};
constexpr Field kNm        = {73, 6};
constexpr Field kMrows     = {79, 10};
constexpr Field kN         = {89, 10};
constexpr Field kPoly      = {99, 9};
constexpr Field kM         = {108, 4};
constexpr int kWidth       = 112;
constexpr int kWords       = 4;
}  // namespace hdr_f

// spb_prof_derived_t
namespace der_f {
constexpr Field kK      = {0, 10};
constexpr Field kLayers = {10, 10};
}  // namespace der_f

// spb_burst_hdr_t
namespace burst_f {
constexpr Field kTag      = {0, 16};
constexpr Field kSlot     = {16, 3};
constexpr Field kRv       = {19, 2};
constexpr Field kHarq     = {21, 4};
constexpr Field kNewData  = {25, 1};
constexpr Field kLlrCount = {26, 13};
}  // namespace burst_f

// spb_out_hdr_t
namespace out_f {
constexpr Field kTag        = {0, 16};
constexpr Field kStatus     = {16, 2};
constexpr Field kIters      = {18, 6};
constexpr Field kGen        = {24, 8};
constexpr Field kCause      = {32, 4};
constexpr Field kHarqErased = {36, 1};
constexpr Field kSlot       = {37, 3};
constexpr Field kInfoBits   = {40, 13};
}  // namespace out_f

inline uint64_t get(uint64_t word, Field f) { return (word >> f.lsb) & ((uint64_t(1) << f.width) - 1); }

inline void set(uint64_t& word, Field f, uint64_t value) {
  const uint64_t mask = ((uint64_t(1) << f.width) - 1) << f.lsb;
  word = (word & ~mask) | ((value << f.lsb) & mask);
}

// -----------------------------------------------------------------------------
// Job record
// -----------------------------------------------------------------------------
struct JobRec {
  int seq = 0;
  int op = 0;
  int ring = 0;
  int tag = 0;
  int slot = 0;
  int copy = 0;
  int gen = 0;
  bool copy_ok = false;
  int copy_cause = 0;
  int rv = 0;
  int harq = 0;
  bool new_data = false;
};

inline uint64_t pack_job(const JobRec& j) {
  uint64_t w = 0;
  set(w, job_f::kNewData, j.new_data);
  set(w, job_f::kHarq, uint64_t(j.harq));
  set(w, job_f::kRv, uint64_t(j.rv));
  set(w, job_f::kCopyCause, uint64_t(j.copy_cause));
  set(w, job_f::kCopyOk, j.copy_ok);
  set(w, job_f::kGen, uint64_t(j.gen));
  set(w, job_f::kCopy, uint64_t(j.copy));
  set(w, job_f::kSlot, uint64_t(j.slot));
  set(w, job_f::kTag, uint64_t(j.tag));
  set(w, job_f::kRing, uint64_t(j.ring));
  set(w, job_f::kOp, uint64_t(j.op));
  set(w, job_f::kSeq, uint64_t(j.seq));
  return w;
}

inline JobRec unpack_job(uint64_t w) {
  JobRec j;
  j.new_data = get(w, job_f::kNewData) != 0;
  j.harq = int(get(w, job_f::kHarq));
  j.rv = int(get(w, job_f::kRv));
  j.copy_cause = int(get(w, job_f::kCopyCause));
  j.copy_ok = get(w, job_f::kCopyOk) != 0;
  j.gen = int(get(w, job_f::kGen));
  j.copy = int(get(w, job_f::kCopy));
  j.slot = int(get(w, job_f::kSlot));
  j.tag = int(get(w, job_f::kTag));
  j.ring = int(get(w, job_f::kRing));
  j.op = int(get(w, job_f::kOp));
  j.seq = int(get(w, job_f::kSeq));
  return j;
}

inline bool same_job(const JobRec& a, const JobRec& b) { return pack_job(a) == pack_job(b); }

// -----------------------------------------------------------------------------
// Profile header
// -----------------------------------------------------------------------------
// Random fields fill the parts of the header that the I/O blocks only carry.
struct HdrImage {
  uint32_t w[hdr_f::kWords] = {0, 0, 0, 0};
};

inline HdrImage pack_hdr(const spb::Profile& p, Rng& rng) {
  HdrImage h;
  put_bits(h.w, 0, 32, rng());
  put_bits(h.w, 32, 32, rng());
  put_bits(h.w, 64, 32, rng());
  put_bits(h.w, 96, hdr_f::kWidth - 96, rng());
  put_bits(h.w, hdr_f::kM.lsb, hdr_f::kM.width, uint64_t(p.m));
  put_bits(h.w, hdr_f::kN.lsb, hdr_f::kN.width, uint64_t(p.n));
  put_bits(h.w, hdr_f::kMrows.lsb, hdr_f::kMrows.width, uint64_t(p.mrows));
  for (int rv = 0; rv < 4; ++rv) put_bits(h.w, hdr_f::kPunctLsb + 10 * rv, 10, uint64_t(p.punct[rv]));
  return h;
}

inline bool same_hdr(const HdrImage& a, const uint32_t* words) {
  for (int i = 0; i < hdr_f::kWords; ++i) {
    const uint32_t mask = i == hdr_f::kWords - 1 ? (1u << (hdr_f::kWidth - 96)) - 1 : 0xFFFFFFFFu;
    if ((a.w[i] & mask) != (words[i] & mask)) return false;
  }
  return true;
}

// Rate recovery needs only N, M, m and the punctured counts
inline spb::Profile random_shape(Rng& rng, int max_bits = 4096) {
  spb::Profile p;
  p.m = chance(rng, 50) ? 6 : 8;
  const int n_max = std::min(682, max_bits / p.m);
  if (chance(rng, 10))
    p.n = n_max;
  else
    p.n = pick(rng, 2, std::min(n_max, 120));
  p.mrows = pick(rng, 1, p.n - 1);
  for (int rv = 0; rv < 4; ++rv) {
    const int roll = int(rng() % 4);
    p.punct[rv] = roll == 0 ? 0 : (roll == 1 ? p.mrows - 1 : pick(rng, 0, p.mrows - 1));
  }
  return p;
}

inline uint32_t pack_derived(const spb::Profile& p, int layers) {
  return uint32_t(p.n - p.mrows) | uint32_t(layers & 0x3FF) << der_f::kLayers.lsb;
}

// -----------------------------------------------------------------------------
// Random LLRs, -128 included
// -----------------------------------------------------------------------------
inline std::vector<int8_t> random_llrs(Rng& rng, int count) {
  std::vector<int8_t> v(static_cast<size_t>(count));
  const int style = int(rng() % 3);
  for (int8_t& x : v) {
    if (style == 0)
      x = int8_t(rng());
    else if (style == 1)
      x = int8_t(chance(rng, 50) ? pick(rng, 100, 127) : -pick(rng, 100, 128));
    else
      x = int8_t(pick(rng, -20, 20));
  }
  return v;
}

inline std::vector<uint64_t> llr_beats(const std::vector<int8_t>& llr, Rng& rng) {
  std::vector<uint64_t> beats((llr.size() + 7) / 8, 0);
  for (size_t i = 0; i < llr.size(); ++i) beats[i / 8] |= uint64_t(uint8_t(llr[i])) << (8 * (i % 8));
  if (llr.size() % 8 && !beats.empty()) {
    const int used = int(llr.size() % 8);
    beats.back() |= rng() & ~((uint64_t(1) << (8 * used)) - 1);
  }
  return beats;
}

}  // namespace tb
