// =============================================================================
// spb_profile.cpp : profiles, validation and derived tables
// =============================================================================
#include "spb_profile.h"

#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

namespace spb {

const char* prof_cause_name(int cause) {
  static const char* const names[] = {"OK",        "FIELD",     "POLY",       "LENGTH",    "HEADER",
                                      "EDGE_COUNT", "COL_INDEX", "COEF",       "ROW_WEIGHT", "ROW_COUNT",
                                      "LAYER",     "SHARED_COL", "COL_WEIGHT", "PIVOT"};
  if (cause < 0 || cause > PROF_PIVOT) return "?";
  return names[cause];
}

// -----------------------------------------------------------------------------
// Text format
// -----------------------------------------------------------------------------
namespace {

long parse_number(const std::string& text, const std::string& where) {
  if (text.empty()) throw std::runtime_error(where + ": missing value");
  char* end = nullptr;
  long value = std::strtol(text.c_str(), &end, 0);
  if (*end != '\0' || value < 0) throw std::runtime_error(where + ": bad number '" + text + "'");
  return value;
}

}  // namespace

Profile read_prof(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error(path + ": cannot open");

  Profile prof;
  std::map<std::string, bool> seen;
  bool have_edges = false;
  std::string raw;
  int number = 0;
  while (std::getline(in, raw)) {
    ++number;
    const std::string where = path + ":" + std::to_string(number);
    std::string text = raw.substr(0, raw.find('#'));
    std::istringstream line(text);
    std::vector<std::string> tok;
    for (std::string word; line >> word;) tok.push_back(word);
    if (tok.empty()) continue;

    const std::string& key = tok[0];
    auto args = [&](size_t count) {
      if (tok.size() != count + 1)
        throw std::runtime_error(where + ": '" + key + "' takes " + std::to_string(count) + " value(s)");
    };
    auto value = [&](size_t i) { return parse_number(tok[i], where); };

    if (key == "e") {
      if (!have_edges) throw std::runtime_error(where + ": edge line before 'edges'");
      args(4);
      long col = value(1), coef = value(2), row_last = value(3), layer_last = value(4);
      if (col > 0x3FF || coef > 0xFF || row_last > 1 || layer_last > 1)
        throw std::runtime_error(where + ": edge field out of its bit width");
      prof.entry.push_back(make_edge(int(col), int(coef), row_last, layer_last));
      continue;
    }
    if (seen[key]) throw std::runtime_error(where + ": '" + key + "' given twice");
    seen[key] = true;

    if (key == "name") {
      if (tok.size() < 2) throw std::runtime_error(where + ": 'name' needs a value");
      prof.name = tok[1];
      for (size_t i = 2; i < tok.size(); ++i) prof.name += " " + tok[i];
    } else if (key == "m") {
      args(1), prof.m = int(value(1));
    } else if (key == "poly") {
      args(1), prof.poly = int(value(1));
    } else if (key == "n") {
      args(1), prof.n = int(value(1));
    } else if (key == "mrows") {
      args(1), prof.mrows = int(value(1));
    } else if (key == "nm") {
      args(1), prof.nm = int(value(1));
    } else if (key == "budget") {
      args(1), prof.budget = int(value(1));
    } else if (key == "offset") {
      args(1), prof.offset = int(value(1));
    } else if (key == "iters") {
      args(1), prof.iter_limit = int(value(1));
    } else if (key == "punct") {
      args(4);
      for (int rv = 0; rv < 4; ++rv) prof.punct[rv] = int(value(1 + rv));
    } else if (key == "encodable") {
      args(1);
      long flag = value(1);
      if (flag > 1) throw std::runtime_error(where + ": encodable must be 0 or 1");
      prof.encodable = flag == 1;
    } else if (key == "edges") {
      args(1), prof.edges = int(value(1));
      have_edges = true;
    } else {
      throw std::runtime_error(where + ": unknown key '" + key + "'");
    }
  }

  for (const char* key : {"m", "poly", "n", "mrows", "nm", "budget", "offset", "iters", "punct", "edges"})
    if (!seen[key]) throw std::runtime_error(path + ": missing '" + key + "'");

  // A table of an out-of-range length can only be partial
  const bool count_legal = prof.edges >= 1 && prof.edges <= kEMax;
  if (count_legal && int(prof.entry.size()) != prof.edges)
    throw std::runtime_error(path + ": " + std::to_string(prof.entry.size()) + " edge lines, header says " +
                             std::to_string(prof.edges));
  if (int(prof.entry.size()) > kEMax) throw std::runtime_error(path + ": more than 2,728 edge lines");
  if (prof.name.empty()) prof.name = path;
  return prof;
}

void write_prof(const std::string& path, const Profile& prof) {
  std::ofstream out(path);
  if (!out) throw std::runtime_error(path + ": cannot write");
  char poly[16];
  std::snprintf(poly, sizeof poly, "0x%X", prof.poly);
  out << "name " << prof.name << "\n"
      << "m " << prof.m << "\n"
      << "poly " << poly << "\n"
      << "n " << prof.n << "\n"
      << "mrows " << prof.mrows << "\n"
      << "nm " << prof.nm << "\n"
      << "budget " << prof.budget << "\n"
      << "offset " << prof.offset << "\n"
      << "iters " << prof.iter_limit << "\n"
      << "punct " << prof.punct[0] << " " << prof.punct[1] << " " << prof.punct[2] << " " << prof.punct[3] << "\n"
      << "encodable " << (prof.encodable ? 1 : 0) << "\n"
      << "edges " << prof.edges << "\n";
  for (uint32_t x : prof.entry)
    out << "e " << edge_col(x) << " " << edge_coef(x) << " " << edge_row_last(x) << " " << edge_layer_last(x) << "\n";
}

// -----------------------------------------------------------------------------
// Header registers
// -----------------------------------------------------------------------------
uint32_t header_reg_mask(int reg) {
  switch (reg) {
    case HDR_FIELD:   return 0x01FF000Fu;
    case HDR_SIZE:    return 0x03FF03FFu;
    case HDR_DECODE:  return 0x3F7F7F3Fu;
    case HDR_PUNCT01: return 0x03FF03FFu;
    case HDR_PUNCT23: return 0x03FF03FFu;
    case HDR_EDGES:   return 0x00010FFFu;
    default:          return 0;
  }
}

std::array<uint32_t, HDR_COUNT> header_regs(const Profile& p) {
  std::array<uint32_t, HDR_COUNT> r{};
  r[HDR_FIELD]   = uint32_t(p.m) | uint32_t(p.poly) << 16;
  r[HDR_SIZE]    = uint32_t(p.n) | uint32_t(p.mrows) << 16;
  r[HDR_DECODE]  = uint32_t(p.nm) | uint32_t(p.budget) << 8 | uint32_t(p.offset) << 16 | uint32_t(p.iter_limit) << 24;
  r[HDR_PUNCT01] = uint32_t(p.punct[0]) | uint32_t(p.punct[1]) << 16;
  r[HDR_PUNCT23] = uint32_t(p.punct[2]) | uint32_t(p.punct[3]) << 16;
  r[HDR_EDGES]   = uint32_t(p.edges) | uint32_t(p.encodable) << 16;
  for (int i = 0; i < HDR_COUNT; ++i) r[i] &= header_reg_mask(i);
  return r;
}

void apply_header_reg(Profile& p, int reg, uint32_t v) {
  v &= header_reg_mask(reg);
  switch (reg) {
    case HDR_FIELD:
      p.m = int(v & 0xF), p.poly = int(v >> 16 & 0x1FF);
      break;
    case HDR_SIZE:
      p.n = int(v & 0x3FF), p.mrows = int(v >> 16 & 0x3FF);
      break;
    case HDR_DECODE:
      p.nm = int(v & 0x3F), p.budget = int(v >> 8 & 0x7F), p.offset = int(v >> 16 & 0x7F);
      p.iter_limit = int(v >> 24 & 0x3F);
      break;
    case HDR_PUNCT01:
      p.punct[0] = int(v & 0x3FF), p.punct[1] = int(v >> 16 & 0x3FF);
      break;
    case HDR_PUNCT23:
      p.punct[2] = int(v & 0x3FF), p.punct[3] = int(v >> 16 & 0x3FF);
      break;
    case HDR_EDGES:
      p.edges = int(v & 0xFFF), p.encodable = (v >> 16) & 1;
      break;
    default:
      break;
  }
}

EngineCfg engine_cfg(const Profile& prof) {
  EngineCfg cfg;
  cfg.m = prof.m;
  cfg.nm = prof.nm;
  cfg.budget = prof.budget;
  cfg.offset = prof.offset;
  return cfg;
}

// -----------------------------------------------------------------------------
// Validation
// -----------------------------------------------------------------------------
bool find_pivots(const Profile& prof, const Derived& der, std::vector<int>* pivot_row) {
  const int k = prof.n - prof.mrows;
  std::vector<int> owner(prof.mrows, -1);
  std::vector<int> count(prof.mrows, 0);
  for (int r = 0; r < int(der.row_first_edge.size()); ++r) {
    int largest = -1;
    for (int i = 0; i < der.row_degree[r]; ++i) {
      int col = edge_col(prof.entry[der.row_first_edge[r] + i]);
      if (col >= k && col > largest) largest = col;
    }
    if (largest < 0) return false;
    owner[largest - k] = r;
    ++count[largest - k];
  }
  for (int j = 0; j < prof.mrows; ++j)
    if (count[j] != 1) return false;
  if (pivot_row) *pivot_row = owner;
  return true;
}

Derived validate(const Profile& prof) {
  Derived d;
  auto bad = [&](int cause) {
    d.cause = cause;
    d.layers = 0;
    return d;
  };

  // Header
  if (prof.m != 6 && prof.m != 8) return bad(PROF_FIELD);
  const int q = 1 << prof.m;
  if (!Gf(prof.m, prof.poly).primitive()) return bad(PROF_POLY);
  if (prof.n < 1 || prof.n > kNMax || prof.n * prof.m > kCodeBitsMax) return bad(PROF_LENGTH);
  bool header_ok = prof.mrows >= 1 && prof.mrows < prof.n && prof.mrows <= kMMax && prof.nm >= 8 &&
                   prof.nm <= 32 && prof.budget >= prof.nm && prof.budget <= 2 * prof.nm &&
                   prof.iter_limit >= 1 && prof.iter_limit <= 63;
  for (int rv = 0; rv < 4; ++rv) header_ok = header_ok && prof.punct[rv] <= prof.mrows - 1;
  if (!header_ok) return bad(PROF_HEADER);
  if (prof.edges < 1 || prof.edges > kEMax) return bad(PROF_EDGE_COUNT);

  const int e_count = prof.edges;
  std::vector<uint32_t> ent(e_count, 0);
  for (int e = 0; e < e_count && e < int(prof.entry.size()); ++e) ent[e] = prof.entry[e] & 0xFFFFFu;

  // Edge fields
  for (uint32_t x : ent)
    if (edge_col(x) >= prof.n) return bad(PROF_COL_INDEX);
  for (uint32_t x : ent)
    if (edge_coef(x) == 0 || edge_coef(x) >= q) return bad(PROF_COEF);

  // Rows, counting only runs closed by a row_last flag
  int run = 0;
  for (uint32_t x : ent) {
    ++run;
    if (edge_row_last(x)) {
      if (run < kRowDegMin || run > kRowDegMax) return bad(PROF_ROW_WEIGHT);
      run = 0;
    }
  }
  int rows = 0;
  for (uint32_t x : ent) rows += edge_row_last(x);
  if (rows != prof.mrows || !edge_row_last(ent.back())) return bad(PROF_ROW_COUNT);

  // Layers
  int layers = 0;
  int rows_in_layer = 0;
  for (uint32_t x : ent) {
    if (edge_layer_last(x) && !edge_row_last(x)) return bad(PROF_LAYER);
    if (edge_row_last(x)) ++rows_in_layer;
    if (edge_layer_last(x)) {
      if (rows_in_layer < 1 || rows_in_layer > kRowsPerLayer) return bad(PROF_LAYER);
      ++layers;
      rows_in_layer = 0;
    }
  }
  if (!edge_layer_last(ent.back()) || layers > kLMax) return bad(PROF_LAYER);

  // Row and layer maps
  d.edge_row.assign(e_count, 0);
  d.edge_layer.assign(e_count, 0);
  {
    int row = 0, layer = 0, first = 0;
    d.layer_first_row.push_back(0);
    for (int e = 0; e < e_count; ++e) {
      d.edge_row[e] = row;
      d.edge_layer[e] = layer;
      if (edge_row_last(ent[e])) {
        d.row_first_edge.push_back(first);
        d.row_degree.push_back(e + 1 - first);
        first = e + 1;
        ++row;
      }
      if (edge_layer_last(ent[e])) {
        d.layer_rows.push_back(row - d.layer_first_row.back());
        ++layer;
        if (e + 1 < e_count) d.layer_first_row.push_back(row);
      }
    }
  }

  std::vector<int> layer_of_col_mark(prof.n, -1);
  for (int e = 0; e < e_count; ++e) {
    int col = edge_col(ent[e]);
    if (layer_of_col_mark[col] == d.edge_layer[e]) return bad(PROF_SHARED_COL);
    layer_of_col_mark[col] = d.edge_layer[e];
  }

  d.col_weight.assign(prof.n, 0);
  for (uint32_t x : ent) ++d.col_weight[edge_col(x)];
  for (int w : d.col_weight)
    if (w < 1 || w > kColDegMax) return bad(PROF_COL_WEIGHT);

  d.k = prof.n - prof.mrows;
  d.layers = layers;
  Profile masked = prof;
  masked.entry = ent;
  d.pivots_ok = find_pivots(masked, d, &d.pivot_row);
  if (!d.pivots_ok) d.pivot_row.clear();
  if (prof.encodable && !d.pivots_ok) return bad(PROF_PIVOT);

  // Links
  std::vector<std::vector<int>> col_edges(prof.n);
  for (int e = 0; e < e_count; ++e) col_edges[edge_col(ent[e])].push_back(e);
  d.entry = ent;
  for (const auto& list : col_edges)
    for (size_t i = 0; i < list.size(); ++i) d.entry[list[i]] |= uint32_t(list[(i + 1) % list.size()]) << 20;

  // Hazard masks
  std::vector<std::vector<bool>> layer_cols(layers, std::vector<bool>(prof.n, false));
  for (int e = 0; e < e_count; ++e) layer_cols[d.edge_layer[e]][edge_col(ent[e])] = true;
  d.hazard.assign(layers, 0);
  for (int l = 0; l < layers; ++l) {
    for (int dist = 1; dist <= kDepDepth; ++dist) {
      int other = ((l - dist) % layers + layers) % layers;
      bool shared = false;
      for (int c = 0; c < prof.n && !shared; ++c) shared = layer_cols[l][c] && layer_cols[other][c];
      if (shared) d.hazard[l] |= uint8_t(1u << (dist - 1));
    }
  }

  // Edge-table RAM image
  d.image.assign(kEtabDepth, EtabWord{});
  for (int e = 0; e < e_count; ++e) d.image[e / 8][e % 8] = d.entry[e];
  for (int c = 0; c < prof.n; ++c) {
    int bit = 2 * (c % 128);
    d.image[kEtabCwtBase + c / 128][bit / 32] |= uint32_t(d.col_weight[c] - 1) << (bit % 32);
  }
  for (int l = 0; l < layers; ++l) {
    int bit = 4 * (l % 64);
    d.image[kEtabMaskBase + l / 64][bit / 32] |= uint32_t(d.hazard[l]) << (bit % 32);
  }

  d.cause = PROF_OK;
  return d;
}

}  // namespace spb
