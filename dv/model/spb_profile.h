// =============================================================================
// spb_profile.h : profiles, validation and derived tables
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "spb_alg.h"

namespace spb {

// -----------------------------------------------------------------------------
// Limits and codes
// -----------------------------------------------------------------------------
constexpr int kNMax        = 682;
constexpr int kCodeBitsMax = 4096;
constexpr int kMMax        = 512;
constexpr int kLMax        = 512;
constexpr int kEMax        = 2728;
constexpr int kRowDegMin   = 2;
constexpr int kRowDegMax   = 12;
constexpr int kColDegMax   = 4;
constexpr int kRowsPerLayer = 8;
constexpr int kDepDepth    = 4;

constexpr uint32_t kEdgeSwMask = 0x000FFFFFu;   // entry bits written by software

constexpr int kEtabDepth    = 384;
constexpr int kEtabCwtBase  = 344;
constexpr int kEtabMaskBase = 352;

enum ProfCause {
  PROF_OK         = 0,
  PROF_FIELD      = 1,
  PROF_POLY       = 2,
  PROF_LENGTH     = 3,
  PROF_HEADER     = 4,
  PROF_EDGE_COUNT = 5,
  PROF_COL_INDEX  = 6,
  PROF_COEF       = 7,
  PROF_ROW_WEIGHT = 8,
  PROF_ROW_COUNT  = 9,
  PROF_LAYER      = 10,
  PROF_SHARED_COL = 11,
  PROF_COL_WEIGHT = 12,
  PROF_PIVOT      = 13
};

const char* prof_cause_name(int cause);

// -----------------------------------------------------------------------------
// Edge entry fields
// -----------------------------------------------------------------------------
inline int edge_col(uint32_t x) { return int(x & 0x3FF); }
inline int edge_coef(uint32_t x) { return int((x >> 10) & 0xFF); }
inline bool edge_row_last(uint32_t x) { return (x >> 18) & 1; }
inline bool edge_layer_last(uint32_t x) { return (x >> 19) & 1; }
inline int edge_link(uint32_t x) { return int((x >> 20) & 0xFFF); }
inline uint32_t make_edge(int col, int coef, bool row_last, bool layer_last, int link = 0) {
  return (uint32_t(col) & 0x3FF) | ((uint32_t(coef) & 0xFF) << 10) | (uint32_t(row_last) << 18) |
         (uint32_t(layer_last) << 19) | ((uint32_t(link) & 0xFFF) << 20);
}

// -----------------------------------------------------------------------------
// Profile as software writes it
// -----------------------------------------------------------------------------
struct Profile {
  std::string name;
  int m          = 6;
  int poly       = 0x43;
  int n          = 0;
  int mrows      = 0;
  int nm         = 16;
  int budget     = 32;
  int offset     = 0;
  int iter_limit = 10;
  int punct[4]   = {0, 0, 0, 0};
  int edges      = 0;     // header field E
  bool encodable = false;
  std::vector<uint32_t> entry;   // bits 19:0 of each edge
};

// .prof text format; throws std::runtime_error naming the file and line
Profile read_prof(const std::string& path);
void write_prof(const std::string& path, const Profile& prof);

// Header registers FIELD, SIZE, DECODE, PUNCT01, PUNCT23, EDGES of a slot
enum HeaderReg { HDR_FIELD = 0, HDR_SIZE, HDR_DECODE, HDR_PUNCT01, HDR_PUNCT23, HDR_EDGES, HDR_COUNT };
std::array<uint32_t, HDR_COUNT> header_regs(const Profile& prof);
uint32_t header_reg_mask(int reg);
void apply_header_reg(Profile& prof, int reg, uint32_t value);

EngineCfg engine_cfg(const Profile& prof);

// -----------------------------------------------------------------------------
// Validation results
// -----------------------------------------------------------------------------
using EtabWord = std::array<uint32_t, 8>;   // 256 bits, element 0 holds bits 31:0

struct Derived {
  int cause  = PROF_OK;
  int layers = 0;
  int k      = 0;

  // Filled only for a good profile
  std::vector<uint32_t> entry;            // bits 31:20 hold the link
  std::vector<int> col_weight;            // per column
  std::vector<uint8_t> hazard;            // per layer, bit d-1 for distance d
  std::vector<int> layer_first_row;
  std::vector<int> layer_rows;
  std::vector<int> row_first_edge;
  std::vector<int> row_degree;
  std::vector<int> edge_row;
  std::vector<int> edge_layer;
  std::vector<EtabWord> image;            // kEtabDepth words

  // Pivot structure, filled whenever rules 1 to 12 pass
  bool pivots_ok = false;
  std::vector<int> pivot_row;             // per parity column j - K, row index
};

Derived validate(const Profile& prof);

// Pivot structure of an otherwise good profile (Decoding Algorithm, Section 8)
bool find_pivots(const Profile& prof, const Derived& der, std::vector<int>* pivot_row);

}  // namespace spb
