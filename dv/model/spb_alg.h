// =============================================================================
// spb_alg.h : elementary operations of the reference model
// =============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace spb {

// -----------------------------------------------------------------------------
// Messages
// -----------------------------------------------------------------------------
struct Entry {
  uint8_t sym  = 0;
  uint8_t cost = 0;   // 0 is the most reliable, at most 127
};

struct Msg {
  std::vector<Entry> e;   // exactly n_m entries, entry 0 the most reliable
  uint8_t comp = 0;
};

struct EngineCfg {
  int m      = 6;     // 6 or 8
  int nm     = 16;
  int budget = 32;
  int offset = 0;
};

bool msg_valid(const Msg& msg, const EngineCfg& cfg, std::string* why = nullptr);

// -----------------------------------------------------------------------------
// Galois field in polynomial form
// -----------------------------------------------------------------------------
class Gf {
 public:
  Gf(int m, int poly);
  int m() const { return m_; }
  int q() const { return 1 << m_; }
  uint8_t mul(uint8_t a, uint8_t b) const;
  uint8_t inv(uint8_t a) const;   // a != 0
  bool primitive() const;         // x has order q - 1 modulo poly

 private:
  int m_;
  int poly_;
  std::vector<uint8_t> log_;
  std::vector<uint8_t> exp_;
  bool primitive_ = false;
};

// -----------------------------------------------------------------------------
// Engine steps, as defined in the decoding algorithm document
// -----------------------------------------------------------------------------
Msg former(const int8_t* llr, const EngineCfg& cfg);        // m bit LLRs of one symbol
Msg vn(const Msg& a, const Msg& b, const EngineCfg& cfg);
Msg ecn(const Msg& a, const Msg& b, const EngineCfg& cfg, int* pops = nullptr);
uint8_t decide(const Msg& u, const Msg& c, const EngineCfg& cfg);
Msg permute(const Msg& msg, uint8_t coef, const Gf& gf, bool divide);

// Forward-backward outputs of one row, check domain in and out
std::vector<Msg> fb_row(const std::vector<Msg>& in, const EngineCfg& cfg);

}  // namespace spb
