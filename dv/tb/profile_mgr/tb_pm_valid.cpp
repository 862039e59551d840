// =============================================================================
// tb_pm_valid.cpp : validation, derived tables, reset and traffic tests
// =============================================================================
#include "tb_pm.h"

namespace pm {

std::unique_ptr<Score> start(Bench& b);
int validate(Bench& b, int slot);
void commit(Bench& b, int slot);
int install(Bench& b, int slot, const spb::Profile& prof);
int shadow_state(uint32_t status);
int shadow_cause(uint32_t status);
int active_copy(uint32_t status);
bool writable(uint32_t status);

void test_reset_values(Bench& b);
void test_unmapped(Bench& b);
void test_global(Bench& b);
void test_w1c(Bench& b);
void test_commit_race(Bench& b);
void test_refuse(Bench& b);
void test_r2(Bench& b);
void test_refcount(Bench& b);
void test_ready_registered(Bench& b);
void test_shadow_free(Bench& b);
void test_release_race(Bench& b);
void test_generation(Bench& b);
void test_shadow_derived(Bench& b);

namespace {

// -----------------------------------------------------------------------------
// Profile edits
// -----------------------------------------------------------------------------
uint32_t with_col(uint32_t x, int col) {
  return spb::make_edge(col, spb::edge_coef(x), spb::edge_row_last(x), spb::edge_layer_last(x));
}
uint32_t with_coef(uint32_t x, int coef) {
  return spb::make_edge(spb::edge_col(x), coef, spb::edge_row_last(x), spb::edge_layer_last(x));
}
uint32_t with_flags(uint32_t x, bool row_last, bool layer_last) {
  return spb::make_edge(spb::edge_col(x), spb::edge_coef(x), row_last, layer_last);
}

// Layer of every edge, counting layer_last flags
std::vector<int> edge_layers(const spb::Profile& p) {
  std::vector<int> layer(p.entry.size());
  int l = 0;
  for (size_t e = 0; e < p.entry.size(); ++e) {
    layer[e] = l;
    if (spb::edge_layer_last(p.entry[e])) ++l;
  }
  return layer;
}

struct Variant {
  std::string name;
  spb::Profile prof;
  int intended;
};

// -----------------------------------------------------------------------------
// Validates a profile on a slot and checks the outcome against the model
// -----------------------------------------------------------------------------
struct Outcome {
  int cause = 0;
  int cycles = 0;
};

Outcome run_validation(Bench& b, int slot, const spb::Profile& prof) {
  const spb::Derived der = spb::validate(prof);
  b.load(slot, prof);
  b.slot_wr(slot, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  const uint64_t start_cycle = b.cycle;
  b.wait_validate(slot);
  Outcome out;
  out.cycles = int(b.last_validate_done - start_cycle);
  const uint32_t st = b.slot_status(slot);
  const int want_state = der.cause == spb::PROF_OK ? SPB_SHADOW_GOOD : SPB_SHADOW_BAD;
  if (shadow_state(st) != want_state || shadow_cause(st) != (der.cause == spb::PROF_OK ? 0 : der.cause))
    fail("%s on slot %d: state %d cause %s, model state %d cause %s", prof.name.c_str(), slot, shadow_state(st),
         spb::prof_cause_name(shadow_cause(st)), want_state, spb::prof_cause_name(der.cause));
  if (int(b.slot_rd(slot, SPB_SLOT_LAYERS)) != der.layers) fail("%s: LAYERS differs from the model", prof.name.c_str());
  out.cause = der.cause;
  return out;
}

// Commits the validated shadow, takes a job on it and compares the table
void check_tables(Bench& b, int slot, const spb::Profile& prof, int port) {
  const spb::Derived der = spb::validate(prof);
  commit(b, slot);
  const Bench::Accept job = b.accept(slot, prof.encodable ? SPB_OP_ENCODE : SPB_OP_DECODE);
  if (!job.ok) fail("%s: job on the good copy not ok (cause %d)", prof.name.c_str(), job.cause);
  compare_image(prof.name, b.read_copy(job.copy, port), der, prof.edges);
  b.release(job.copy);
}

// Random single edit that ends in the wanted cause, from a fixed seed
bool find_edit(const spb::Profile& base, int want, uint64_t seed, spb::Profile* out) {
  std::mt19937_64 rng(seed);
  for (int tries = 0; tries < 20000; ++tries) {
    spb::Profile p = base;
    const size_t e = rng() % p.entry.size();
    p.entry[e] = with_col(p.entry[e], int(rng() % uint64_t(p.n)));
    if (spb::validate(p).cause == want) {
      *out = p;
      return true;
    }
  }
  return false;
}

std::vector<Variant> rule_variants() {
  const spb::Profile base = load_case("small64.prof");
  const spb::Profile tall = load_case("testcode.prof");
  std::vector<Variant> v;
  auto add = [&v](const std::string& name, spb::Profile p, int intended) {
    p.name = name;
    v.push_back({name, p, intended});
  };
  auto edit = [&base](const std::function<void(spb::Profile&)>& fn) {
    spb::Profile p = base;
    fn(p);
    return p;
  };

  add("ok", base, spb::PROF_OK);
  add("ok_bounds_low", edit([](spb::Profile& p) {
        p.nm = 8, p.budget = 8, p.iter_limit = 1, p.offset = 0;
        for (int& x : p.punct) x = p.mrows - 1;
      }), spb::PROF_OK);
  add("ok_bounds_high", edit([](spb::Profile& p) { p.nm = 32, p.budget = 64, p.iter_limit = 63, p.offset = 127; }),
      spb::PROF_OK);
  add("ok_gf256", edit([](spb::Profile& p) { p.m = 8, p.poly = 0x11D; }), spb::PROF_OK);
  add("ok_not_encodable", edit([](spb::Profile& p) { p.encodable = false; }), spb::PROF_OK);

  // 1 FIELD
  for (int m : {0, 5, 7, 15}) add("field_m" + std::to_string(m), edit([m](spb::Profile& p) { p.m = m; }), spb::PROF_FIELD);

  // 2 POLY
  add("poly_degree8_in_gf64", edit([](spb::Profile& p) { p.poly = 0x11D; }), spb::PROF_POLY);
  add("poly_degree6_in_gf256", edit([](spb::Profile& p) { p.m = 8, p.poly = 0x43; }), spb::PROF_POLY);
  add("poly_even", edit([](spb::Profile& p) { p.poly = 0x42; }), spb::PROF_POLY);
  add("poly_reducible_gf256", edit([](spb::Profile& p) { p.m = 8, p.poly = 0x11B; }), spb::PROF_POLY);
  int other_primitive = 0, not_primitive = 0;
  for (int poly = 0x41; poly < 0x80; poly += 2) {
    if (poly == 0x43) continue;
    const bool prim = spb::Gf(6, poly).primitive();
    if (prim && !other_primitive) other_primitive = poly;
    if (!prim && !not_primitive) not_primitive = poly;
  }
  add("poly_not_primitive", edit([=](spb::Profile& p) { p.poly = not_primitive; }), spb::PROF_POLY);
  add("ok_poly_other", edit([=](spb::Profile& p) { p.poly = other_primitive; }), spb::PROF_OK);

  // 3 LENGTH
  add("length_n0", edit([](spb::Profile& p) { p.n = 0; }), spb::PROF_LENGTH);
  add("length_n683", edit([](spb::Profile& p) { p.n = 683; }), spb::PROF_LENGTH);
  add("length_gf256_n513", edit([](spb::Profile& p) { p.m = 8, p.poly = 0x11D, p.n = 513; }), spb::PROF_LENGTH);
  add("length_ok_n682", edit([](spb::Profile& p) { p.n = 682; }), spb::PROF_COL_WEIGHT);
  add("length_ok_gf256_n512", edit([](spb::Profile& p) { p.m = 8, p.poly = 0x11D, p.n = 512; }), spb::PROF_COL_WEIGHT);

  // 4 HEADER
  add("header_m0", edit([](spb::Profile& p) { p.mrows = 0; }), spb::PROF_HEADER);
  add("header_m_eq_n", edit([](spb::Profile& p) { p.mrows = p.n; }), spb::PROF_HEADER);
  add("header_m513", edit([](spb::Profile& p) { p.n = 600, p.mrows = 513; }), spb::PROF_HEADER);
  add("header_ok_m512", edit([](spb::Profile& p) { p.n = 600, p.mrows = 512; }), spb::PROF_ROW_COUNT);
  add("header_nm7", edit([](spb::Profile& p) { p.nm = 7, p.budget = 14; }), spb::PROF_HEADER);
  add("header_nm33", edit([](spb::Profile& p) { p.nm = 33, p.budget = 40; }), spb::PROF_HEADER);
  add("header_budget_low", edit([](spb::Profile& p) { p.budget = p.nm - 1; }), spb::PROF_HEADER);
  add("header_budget_high", edit([](spb::Profile& p) { p.budget = 2 * p.nm + 1; }), spb::PROF_HEADER);
  add("header_iter0", edit([](spb::Profile& p) { p.iter_limit = 0; }), spb::PROF_HEADER);
  for (int rv = 0; rv < 4; ++rv)
    add("header_punct" + std::to_string(rv), edit([rv](spb::Profile& p) { p.punct[rv] = p.mrows; }), spb::PROF_HEADER);

  // 5 EDGE_COUNT
  add("count_0", edit([](spb::Profile& p) { p.edges = 0; }), spb::PROF_EDGE_COUNT);
  add("count_2729", edit([](spb::Profile& p) { p.edges = 2729; }), spb::PROF_EDGE_COUNT);
  add("count_4095", edit([](spb::Profile& p) { p.edges = 4095; }), spb::PROF_EDGE_COUNT);
  add("count_ok_2728", edit([](spb::Profile& p) {
        p.edges = 2728;
        p.entry.resize(2728, 0);
      }), spb::PROF_COEF);

  // 6 COL_INDEX
  add("col_n", edit([](spb::Profile& p) { p.entry[17] = with_col(p.entry[17], p.n); }), spb::PROF_COL_INDEX);
  add("col_1023", edit([](spb::Profile& p) { p.entry[62] = with_col(p.entry[62], 1023); }), spb::PROF_COL_INDEX);

  // 7 COEF
  add("coef_zero", edit([](spb::Profile& p) { p.entry[3] = with_coef(p.entry[3], 0); }), spb::PROF_COEF);
  add("coef_64", edit([](spb::Profile& p) { p.entry[40] = with_coef(p.entry[40], 64); }), spb::PROF_COEF);
  add("coef_255", edit([](spb::Profile& p) { p.entry[0] = with_coef(p.entry[0], 255); }), spb::PROF_COEF);
  add("ok_coef_255_gf256", edit([](spb::Profile& p) {
        p.m = 8, p.poly = 0x11D;
        p.entry[0] = with_coef(p.entry[0], 255);
      }), spb::PROF_OK);

  // 8 ROW_WEIGHT
  add("row_weight_1", edit([](spb::Profile& p) {
        size_t e = 0;
        while (!spb::edge_row_last(p.entry[e])) ++e;
        p.entry[e + 1] = with_flags(p.entry[e + 1], true, false);
      }), spb::PROF_ROW_WEIGHT);
  add("row_weight_16", edit([](spb::Profile& p) {
        int rows = 0;
        for (size_t e = 0; e < p.entry.size() && rows < 3; ++e)
          if (spb::edge_row_last(p.entry[e])) p.entry[e] = with_flags(p.entry[e], false, false), ++rows;
      }), spb::PROF_ROW_WEIGHT);
  add("row_weight_ok_12", edit([](spb::Profile& p) {
        int rows = 0;
        for (size_t e = 0; e < p.entry.size() && rows < 2; ++e)
          if (spb::edge_row_last(p.entry[e])) p.entry[e] = with_flags(p.entry[e], false, false), ++rows;
      }), spb::PROF_ROW_COUNT);

  // 9 ROW_COUNT
  add("row_count_m17", edit([](spb::Profile& p) { p.mrows = 17; }), spb::PROF_ROW_COUNT);
  add("row_count_m15", edit([](spb::Profile& p) { p.mrows = 15; }), spb::PROF_ROW_COUNT);
  add("row_count_open", edit([](spb::Profile& p) { p.entry.back() = with_flags(p.entry.back(), false, true); }),
      spb::PROF_ROW_COUNT);

  // 10 LAYER
  add("layer_flag_mid_row", edit([](spb::Profile& p) { p.entry[0] = with_flags(p.entry[0], false, true); }),
      spb::PROF_LAYER);
  add("layer_16_rows", edit([](spb::Profile& p) {
        for (size_t e = 0; e + 1 < p.entry.size(); ++e)
          if (spb::edge_layer_last(p.entry[e])) p.entry[e] = with_flags(p.entry[e], true, false);
      }), spb::PROF_LAYER);
  add("layer_open", edit([](spb::Profile& p) { p.entry.back() = with_flags(p.entry.back(), true, false); }),
      spb::PROF_LAYER);
  add("ok_layer_split", edit([](spb::Profile& p) {
        int rows = 0;
        for (size_t e = 0; e < p.entry.size(); ++e) {
          if (!spb::edge_row_last(p.entry[e])) continue;
          if (++rows == 4) p.entry[e] = with_flags(p.entry[e], true, true);
        }
      }), spb::PROF_OK);

  // 11 SHARED_COL
  add("shared_col", edit([](spb::Profile& p) {
        const std::vector<int> layer = edge_layers(p);
        for (size_t e = 5; e < p.entry.size(); ++e)
          if (layer[e] == layer[0]) {
            p.entry[e] = with_col(p.entry[e], spb::edge_col(p.entry[0]));
            break;
          }
      }), spb::PROF_SHARED_COL);
  add("shared_col_in_row", edit([](spb::Profile& p) { p.entry[1] = with_col(p.entry[1], spb::edge_col(p.entry[0])); }),
      spb::PROF_SHARED_COL);

  // 12 COL_WEIGHT
  add("col_weight_0", edit([](spb::Profile& p) { p.n = 33; }), spb::PROF_COL_WEIGHT);
  {
    spb::Profile p = tall;
    const std::vector<int> layer = edge_layers(p);
    const int target = spb::edge_col(p.entry[0]);
    std::vector<bool> has(64, false);
    for (size_t e = 0; e < p.entry.size(); ++e)
      if (spb::edge_col(p.entry[e]) == target) has[layer[e]] = true;
    int moved = 0;
    for (size_t e = 0; e < p.entry.size() && moved < 3; ++e) {
      if (has[layer[e]]) continue;
      p.entry[e] = with_col(p.entry[e], target);
      has[layer[e]] = true;
      ++moved;
    }
    add("col_weight_5", p, spb::PROF_COL_WEIGHT);
  }

  // 13 PIVOT
  spb::Profile pivot;
  if (!find_edit(base, spb::PROF_PIVOT, 13, &pivot)) fail("no single edit of small64 breaks only the pivots");
  add("pivot", pivot, spb::PROF_PIVOT);
  pivot.encodable = false;
  add("ok_pivot_not_encodable", pivot, spb::PROF_OK);
  return v;
}

}  // namespace

// -----------------------------------------------------------------------------
// Every rule with passing and failing profiles
// -----------------------------------------------------------------------------
void test_rules(Bench& b) {
  auto score = start(b);
  const std::vector<Variant> variants = rule_variants();
  int count[14] = {};
  int slot = 0;
  int longest = 0;
  for (const Variant& v : variants) {
    const int model = spb::validate(v.prof).cause;
    if (model != v.intended)
      fail("variant %s: model cause %s, the variant was built for %s", v.name.c_str(), spb::prof_cause_name(model),
           spb::prof_cause_name(v.intended));
    const Outcome out = run_validation(b, slot, v.prof);
    longest = std::max(longest, out.cycles);
    ++count[out.cause];
    if (out.cause == spb::PROF_OK && v.prof.edges == int(v.prof.entry.size())) check_tables(b, slot, v.prof, slot % kEtPorts);
    slot = (slot + 1) % kSlots;
  }
  for (int c = 1; c <= spb::PROF_PIVOT; ++c)
    if (!count[c]) fail("no profile failed rule %s", spb::prof_cause_name(c));
  std::string text;
  for (int c = 0; c <= spb::PROF_PIVOT; ++c) text += std::string(" ") + spb::prof_cause_name(c) + "=" + std::to_string(count[c]);
  note("%zu profiles:%s, longest validation %d cycles", variants.size(), text.c_str(), longest);
}

// -----------------------------------------------------------------------------
// Random edits of the generated codes
// -----------------------------------------------------------------------------
void test_rules_random(Bench& b) {
  auto score = start(b);
  const char* names[] = {"small64.prof", "small256.prof", "short256.prof", "rate56.prof", "irregular_r5.prof",
                         "testcode.prof"};
  std::vector<spb::Profile> bases;
  for (const char* n : names) bases.push_back(load_case(n));
  int count[14] = {};
  const int profiles = g_count ? int(g_count) : 48;
  for (int i = 0; i < profiles; ++i) {
    const size_t which = b.rng() % bases.size();
    spb::Profile p = bases[which];
    const int edits = 1 + int(b.rng() % 3);
    for (int k = 0; k < edits; ++k) {
      const size_t e = b.rng() % p.entry.size();
      switch (b.rng() % 10) {
        case 0: p.entry[e] = with_col(p.entry[e], int(b.rng() % uint64_t(p.n + 2))); break;
        case 1: p.entry[e] = with_coef(p.entry[e], int(b.rng() % 256)); break;
        case 2: p.entry[e] = with_flags(p.entry[e], !spb::edge_row_last(p.entry[e]), spb::edge_layer_last(p.entry[e])); break;
        case 3: p.entry[e] = with_flags(p.entry[e], spb::edge_row_last(p.entry[e]), !spb::edge_layer_last(p.entry[e])); break;
        case 4: std::swap(p.entry[e], p.entry[b.rng() % p.entry.size()]); break;
        case 5: p.mrows += int(b.rng() % 3) - 1; break;
        case 6: p.n += int(b.rng() % 3) - 1; break;
        case 7: p.encodable = !p.encodable; break;
        case 8:
          if (b.rng() & 1) {
            p.entry.push_back(p.entry[e]);
          } else if (p.entry.size() > 2) {
            p.entry.pop_back();
          }
          p.edges = int(p.entry.size());
          break;
        default: break;   // unchanged
      }
    }
    p.name = std::string(names[which]) + " edit " + std::to_string(i);
    const int slot = int(b.rng() % kSlots);
    const Outcome out = run_validation(b, slot, p);
    ++count[out.cause];
    if (out.cause == spb::PROF_OK) check_tables(b, slot, p, int(b.rng() % kEtPorts));
  }
  std::string text;
  for (int c = 0; c <= spb::PROF_PIVOT; ++c)
    if (count[c]) text += std::string(" ") + spb::prof_cause_name(c) + "=" + std::to_string(count[c]);
  note("%d profiles:%s", profiles, text.c_str());
}

// -----------------------------------------------------------------------------
// Random valid codes with sparse sharing between layers
// -----------------------------------------------------------------------------
// Every mask bit then hangs on few edges. Now and then a layer starts on the
// column the layer before ended on, which exercises the forwarding of the
// scan between back-to-back edges.
bool random_code(std::mt19937_64& rng, int layers, spb::Profile* out) {
  spb::Profile p;
  const bool gf256 = rng() & 1;
  p.m = gf256 ? 8 : 6;
  p.poly = gf256 ? 0x11D : 0x43;
  p.nm = 16;
  p.budget = 32;
  p.iter_limit = 10;
  p.encodable = false;

  std::vector<int> rows_in_layer(layers);
  std::vector<int> degree;
  int edges = 0;
  for (int l = 0; l < layers; ++l) {
    rows_in_layer[l] = 1 + int(rng() % 8);
    for (int r = 0; r < rows_in_layer[l]; ++r) {
      degree.push_back(2 + int(rng() % ((rng() % 4) ? 3 : 11)));
      edges += degree.back();
    }
  }
  p.mrows = int(degree.size());
  const int n_max = gf256 ? 512 : 682;
  const int n_low = std::max(p.mrows + 1, (edges + 3) / 4);
  const int n_high = std::min(n_max, edges);
  if (n_low > n_high || edges > spb::kEMax || p.mrows > spb::kMMax) return false;
  p.n = n_low + int(rng() % uint64_t(n_high - n_low + 1));
  for (int& x : p.punct) x = int(rng() % uint64_t(p.mrows));

  std::vector<int> weight(p.n, 0);
  std::vector<int> unused;
  for (int c = 0; c < p.n; ++c) unused.push_back(c);
  std::shuffle(unused.begin(), unused.end(), rng);
  int row = 0;
  int prev_last = -1;
  for (int l = 0; l < layers; ++l) {
    std::vector<bool> in_layer(p.n, false);
    for (int r = 0; r < rows_in_layer[l]; ++r, ++row) {
      for (int i = 0; i < degree[row]; ++i) {
        int col = -1;
        const bool first_of_layer = r == 0 && i == 0;
        if (first_of_layer && prev_last >= 0 && weight[prev_last] < 4 && rng() % 3 == 0) col = prev_last;
        const int remaining = edges - int(p.entry.size());
        if (col < 0 && !unused.empty() && (int(unused.size()) >= remaining || rng() % 3)) {
          for (size_t k = 0; k < unused.size(); ++k) {
            if (!in_layer[unused[k]]) {
              col = unused[k];
              unused.erase(unused.begin() + long(k));
              break;
            }
          }
        }
        for (int tries = 0; col < 0 && tries < 64; ++tries) {
          const int c = int(rng() % uint64_t(p.n));
          if (!in_layer[c] && weight[c] < 4) col = c;
        }
        if (col < 0) return false;
        if (weight[col] == 0) unused.erase(std::remove(unused.begin(), unused.end(), col), unused.end());
        in_layer[col] = true;
        ++weight[col];
        const bool row_last = i + 1 == degree[row];
        const bool layer_last = row_last && r + 1 == rows_in_layer[l];
        p.entry.push_back(spb::make_edge(col, 1 + int(rng() % uint64_t((1 << p.m) - 1)), row_last, layer_last));
        prev_last = col;
      }
    }
  }
  p.edges = int(p.entry.size());
  if (!unused.empty()) return false;
  *out = p;
  return spb::validate(p).cause == spb::PROF_OK;
}

void test_codes_random(Bench& b) {
  auto score = start(b);
  const int layer_counts[] = {1, 2, 3, 4, 5, 6, 7, 9, 13, 33, 64, 65, 100};
  int done = 0;
  int longest = 0;
  const int codes = g_count ? int(g_count) : 26;
  for (int i = 0; i < codes; ++i) {
    const int layers = layer_counts[i % 13];
    spb::Profile p;
    int tries = 0;
    while (!random_code(b.rng, layers, &p))
      if (++tries > 1000) fail("no random code with %d layers", layers);
    p.name = "random code " + std::to_string(i) + " (" + std::to_string(layers) + " layers)";
    const int slot = i % kSlots;
    const Outcome out = run_validation(b, slot, p);
    if (out.cause != spb::PROF_OK) fail("%s: model finds it bad", p.name.c_str());
    longest = std::max(longest, out.cycles);
    check_tables(b, slot, p, i % kEtPorts);
    ++done;
  }
  note("%d codes, longest validation %d cycles", done, longest);
}

// -----------------------------------------------------------------------------
// Encodable codes with layers, rows and edges in a new order
// -----------------------------------------------------------------------------
// The generated codes list their rows in pivot order. Reordering keeps every
// rule, so each variant must still be good, and a pivot of one row must not
// leak into the next.
spb::Profile reordered(const spb::Profile& base, int style, std::mt19937_64& rng) {
  using Row = std::vector<uint32_t>;
  std::vector<std::vector<Row>> layers(1);
  Row row;
  for (uint32_t x : base.entry) {
    row.push_back(x);
    if (!spb::edge_row_last(x)) continue;
    layers.back().push_back(row);
    row.clear();
    if (spb::edge_layer_last(x)) layers.emplace_back();
  }
  layers.pop_back();

  if (style == 0) {
    std::reverse(layers.begin(), layers.end());
    for (auto& rows : layers) std::reverse(rows.begin(), rows.end());
  } else {
    std::shuffle(layers.begin(), layers.end(), rng);
    for (auto& rows : layers) {
      std::shuffle(rows.begin(), rows.end(), rng);
      for (Row& r : rows) std::shuffle(r.begin(), r.end(), rng);
    }
  }

  spb::Profile p = base;
  p.entry.clear();
  for (const auto& rows : layers) {
    for (size_t r = 0; r < rows.size(); ++r) {
      for (size_t i = 0; i < rows[r].size(); ++i) {
        const bool row_last = i + 1 == rows[r].size();
        const bool layer_last = row_last && r + 1 == rows.size();
        p.entry.push_back(spb::make_edge(spb::edge_col(rows[r][i]), spb::edge_coef(rows[r][i]), row_last, layer_last));
      }
    }
  }
  p.name = base.name + (style == 0 ? " reversed" : " shuffled");
  return p;
}

void test_row_order(Bench& b) {
  auto score = start(b);
  const char* names[] = {"small64.prof", "small256.prof", "short256.prof", "rate56.prof", "irregular_r5.prof",
                         "testcode.prof", "gf256_n512.prof"};
  int done = 0;
  for (const char* name : names) {
    const spb::Profile base = load_case(name);
    if (!base.encodable) fail("%s is not encodable", name);
    for (int style = 0; style < 3; ++style) {
      const spb::Profile p = reordered(base, style, b.rng);
      if (spb::validate(p).cause != spb::PROF_OK) fail("%s: model finds it bad", p.name.c_str());
      const int slot = done % kSlots;
      run_validation(b, slot, p);
      check_tables(b, slot, p, done % kEtPorts);
      ++done;
    }
  }
  note("%d reordered codes", done);
}

// -----------------------------------------------------------------------------
// Derived links, weights and masks of one generated code
// -----------------------------------------------------------------------------
void test_derived(Bench& b) {
  auto score = start(b);
  if (g_case.empty()) fail("no +case= given");
  const spb::Profile prof = load_case(g_case);
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK) fail("model finds %s bad: %s", g_case.c_str(), spb::prof_cause_name(der.cause));

  const int slot = 3;
  const Outcome out = run_validation(b, slot, prof);

  // Entries with their links read back through EDGE_DATA, checked by the scoreboard
  b.slot_wr(slot, SPB_SLOT_EDGE_PTR, 0);
  for (int e = 0; e < prof.edges; ++e) b.slot_rd(slot, SPB_SLOT_EDGE_DATA);

  commit(b, slot);
  const Bench::Accept dec = b.accept(slot, SPB_OP_DECODE);
  const Bench::Accept enc = b.accept(slot, SPB_OP_ENCODE);
  if (!dec.ok || (enc.ok != prof.encodable)) fail("job causes %d %d", dec.cause, enc.cause);
  compare_image(g_case, b.read_copy(dec.copy, 0), der, prof.edges);
  compare_image(g_case, b.read_copy(enc.copy, 2), der, prof.edges);
  b.release_two(dec.copy, enc.copy);
  note("%s: E %d, %d layers, validation %d cycles", g_case.c_str(), prof.edges, der.layers, out.cycles);
}

// -----------------------------------------------------------------------------
// Largest table: 2,728 edges, 682 columns of weight 4
// -----------------------------------------------------------------------------
// Rows of eight edges, eight rows a layer, edge t on column t mod 682, so no
// column repeats inside a layer of 64 edges.
void test_derived_max(Bench& b) {
  auto score = start(b);
  spb::Profile p;
  p.name = "largest table";
  p.m = 6;
  p.poly = 0x43;
  p.n = spb::kNMax;
  p.mrows = spb::kEMax / 8;
  p.nm = 32;
  p.budget = 64;
  p.iter_limit = 63;
  p.offset = 3;
  p.encodable = false;
  for (int& x : p.punct) x = int(b.rng() % uint64_t(p.mrows));
  for (int t = 0; t < spb::kEMax; ++t) {
    const int row = t / 8;
    const bool row_last = t % 8 == 7;
    const bool layer_last = row_last && (row % 8 == 7 || t == spb::kEMax - 1);
    p.entry.push_back(spb::make_edge(t % spb::kNMax, 1 + int(b.rng() % 63), row_last, layer_last));
  }
  p.edges = spb::kEMax;
  const spb::Derived der = spb::validate(p);
  if (der.cause != spb::PROF_OK) fail("model finds the largest table bad: %s", spb::prof_cause_name(der.cause));
  const Outcome out = run_validation(b, 4, p);
  check_tables(b, 4, p, 1);
  note("E %d, %d layers, validation %d cycles, EDGE_DATA %d wait states", p.edges, der.layers, out.cycles,
       b.edge_data_waits);
}

// -----------------------------------------------------------------------------
// Reset in the middle of a validation
// -----------------------------------------------------------------------------
void test_reset_mid(Bench& b) {
  auto score = start(b);
  const spb::Profile big = load_case("gf64_n682_w4.prof");
  const spb::Profile small = load_case("small64.prof");
  const spb::Derived big_der = spb::validate(big);

  install(b, 1, small);
  b.load(0, big);
  b.slot_wr(0, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  b.wr(SPB_IRQ_ENABLE, SPB_IRQ_MASK_ALL);
  b.top->irq_evt = 1;
  b.idle(1);
  b.top->irq_evt = 0;
  b.idle(3000);
  if (shadow_state(b.slot_status(0)) != SPB_SHADOW_VALIDATING) fail("validation ended before the reset");

  // Everything quiet in reset, with a manager mid access and requests pending
  b.assert_reset();
  b.top->apb_psel = 1;
  b.top->apb_penable = 1;
  b.top->apb_paddr = SPB_SLOT_ADDR(0, SPB_SLOT_STATUS);
  b.top->acc_valid = 1;
  b.top->acc_slot = 1;
  b.top->et_req_valid = 1;
  b.top->et_req_copy = 3;
  for (int i = 0; i < 6; ++i) {
    b.top->clk = 0;
    b.top->eval();
    if (b.top->apb_pready || b.top->acc_ready || b.top->et_req_ready || b.top->irq)
      fail("a port accepted a transfer in reset");
    b.step();
  }
  b.top->apb_psel = 0;
  b.top->apb_penable = 0;
  b.top->acc_valid = 0;
  b.top->et_req_valid = 0;
  b.release_reset();
  int cycles = 0;
  for (;;) {
    b.top->clk = 0;
    b.top->eval();
    if (b.top->rst_sync_n) break;
    if (b.top->apb_pready || b.top->acc_ready) fail("a port accepted a transfer before reset ended");
    b.step();
    ++cycles;
  }
  if (cycles != 2) fail("reset ended %d cycles after rst_n rose", cycles);

  // First cycle out of reset: setup phase now, access completes in the next
  const ApbResult first = b.apb(SPB_SLOT_ADDR(0, SPB_SLOT_STATUS), false, 0);
  if (first.err || first.waits != 0) fail("first access after reset: error %d, %d wait states", first.err, first.waits);
  if (shadow_state(first.rdata) != SPB_SHADOW_DIRTY) fail("slot 0 not DIRTY after reset");
  if (!(b.rd(SPB_STATUS) & SPB_STATUS_IDLE) || !b.top->prof_idle) fail("not idle after reset");
  if (b.rd(SPB_IRQ_STATUS) || b.rd(SPB_IRQ_ENABLE) || b.top->irq) fail("interrupt state survived reset");
  for (int s = 0; s < kSlots; ++s)
    for (uint32_t off = SPB_SLOT_STATUS; off <= SPB_SLOT_LAYERS; off += 4)
      if (off != SPB_SLOT_EDGE_DATA) b.slot_rd(s, off);

  // Reset during an EDGE_DATA access
  b.slot_wr(2, SPB_SLOT_EDGE_PTR, 5);
  b.top->apb_psel = 1;
  b.top->apb_penable = 0;
  b.top->apb_pwrite = 1;
  b.top->apb_paddr = SPB_SLOT_ADDR(2, SPB_SLOT_EDGE_DATA);
  b.step();
  b.top->apb_penable = 1;
  b.step();
  b.assert_reset();
  b.top->apb_psel = 0;
  b.top->apb_penable = 0;
  b.idle(2);
  b.release_reset();
  while (!b.top->rst_sync_n) b.step();
  if (b.slot_rd(2, SPB_SLOT_EDGE_PTR) != 0) fail("EDGE_PTR survived reset");

  // The slot works again after reset
  b.load(0, big);
  validate(b, 0);
  check_tables(b, 0, big, 1);
  (void)big_der;
}

// -----------------------------------------------------------------------------
// Validations of several slots run in request order
// -----------------------------------------------------------------------------
void test_serial(Bench& b) {
  auto score = start(b);
  const spb::Profile big = load_case("gf64_n682_w4.prof");
  const spb::Profile small = load_case("small64.prof");
  const spb::Profile mid = load_case("testcode.prof");
  install(b, 0, small);
  b.load(0, mid);
  validate(b, 0);
  b.load(3, big);
  b.load(1, small);
  b.load(6, mid);

  b.validate_order.clear();
  b.slot_wr(3, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  b.slot_wr(1, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  b.slot_wr(6, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  for (int s : {3, 1, 6})
    if (shadow_state(b.slot_status(s)) != SPB_SHADOW_VALIDATING) fail("slot %d not VALIDATING while queued", s);
  if (b.rd(SPB_STATUS) & SPB_STATUS_IDLE) fail("STATUS.IDLE during validation");

  // A commit on another slot goes ahead
  commit(b, 0);
  if (active_copy(b.slot_status(0)) != 0) fail("commit during another slot's validation");
  if (shadow_state(b.slot_status(1)) != SPB_SHADOW_VALIDATING) fail("slot 1 left the queue early");

  while (b.validate_order.size() < 3) b.step();
  if (b.validate_order != std::vector<int>({3, 1, 6})) fail("validations ended out of request order");
  b.idle(2);
  if (!(b.rd(SPB_STATUS) & SPB_STATUS_IDLE)) fail("STATUS.IDLE after the validations");
  for (int s : {3, 1, 6})
    if (shadow_state(b.slot_status(s)) != SPB_SHADOW_GOOD) fail("slot %d not GOOD", s);
  b.validate_done_seen = 0;
}

// -----------------------------------------------------------------------------
// Read ports under random traffic
// -----------------------------------------------------------------------------
void test_et_ports(Bench& b) {
  auto score = start(b);
  const spb::Profile p0 = load_case("testcode.prof");
  const spb::Profile p1 = load_case("irregular_r5.prof");
  const spb::Derived d0 = spb::validate(p0);
  const spb::Derived d1 = spb::validate(p1);
  install(b, 0, p0);
  install(b, 5, p1);
  const int c0 = b.accept(0).copy;
  const int c1 = b.accept(5).copy;

  struct Want {
    const spb::Derived* der;
    int edges;
  };
  auto want_of = [&](int copy) { return copy == c0 ? Want{&d0, p0.edges} : Want{&d1, p1.edges}; };
  auto comparable = [](int addr, int edges) {
    return addr < (edges + 7) / 8 || (addr >= spb::kEtabCwtBase && addr < spb::kEtabCwtBase + 6) ||
           (addr >= spb::kEtabMaskBase && addr < spb::kEtabMaskBase + 8);
  };

  int requests[kEtPorts] = {};
  int shared[kEtPorts] = {};
  int waited[kEtPorts] = {};
  int longest_wait = 0;
  bool same_copy = false;
  uint32_t words = 0;

  // Second half: every port on one copy in every cycle. Waiting requests are
  // held until taken, also at the end.
  for (int cycle = 0; cycle < 6000 || b.top->et_req_valid; ++cycle) {
    same_copy = cycle >= 3000;
    const bool more = cycle < 6000;
    b.top->clk = 0;
    b.top->eval();
    uint8_t valid = b.top->et_req_valid;
    for (int p = 0; p < kEtPorts; ++p) {
      const uint8_t bit = uint8_t(1u << p);
      if (valid & bit) continue;   // waiting request stays as it is
      if (more && (same_copy || (b.rng() % 3) != 0)) {
        const int copy = same_copy ? c0 : ((b.rng() & 1) ? c0 : c1);
        const int addr = int(b.rng() % kEtabDepth);
        valid |= bit;
        b.top->et_req_copy = uint16_t((b.top->et_req_copy & ~(0xFu << (4 * p))) | (uint32_t(copy) << (4 * p)));
        b.top->et_req_addr = (b.top->et_req_addr & ~(0x1FFu << (9 * p))) | (uint32_t(addr) << (9 * p));
      }
    }
    b.top->et_req_valid = valid;
    b.top->eval();
    const uint8_t fire = b.top->et_req_valid & b.top->et_req_ready;
    for (int p = 0; p < kEtPorts; ++p) {
      if ((fire >> p) & 1) {
        ++requests[p];
        if (same_copy && more) ++shared[p];
        waited[p] = 0;
      } else if ((valid >> p) & 1) {
        longest_wait = std::max(longest_wait, ++waited[p]);
      }
    }
    b.step();
    b.top->et_req_valid = uint8_t(valid & ~fire);
    for (int p = 0; p < kEtPorts; ++p) {
      auto& done = b.et_done(p);
      while (!done.empty()) {
        const EtRead r = done.front().first;
        const Word w = done.front().second;
        done.pop_front();
        const Want want = want_of(r.copy);
        if (!comparable(r.addr, want.edges)) continue;
        for (int i = 0; i < kWordU32; ++i) {
          const bool entry_valid = r.addr >= (want.edges + 7) / 8 || 8 * r.addr + i < want.edges;
          if (entry_valid && w[i] != want.der->image[r.addr][i])
            fail("port %d copy %d word %d entry %d: %08x, model %08x", p, r.copy, r.addr, i, w[i],
                 want.der->image[r.addr][i]);
        }
        ++words;
      }
    }
  }
  b.top->et_req_valid = 0;
  b.idle(4);
  if (longest_wait > 2) fail("a port waited %d cycles on one copy", longest_wait);
  for (int p = 0; p < kEtPorts; ++p)
    if (shared[p] < 999) fail("port %d served %d times in 3,000 cycles of contention", p, shared[p]);
  b.release_two(c0, c1);
  note("%d %d %d requests, %d %d %d under contention, %u words compared, longest wait %d", requests[0],
       requests[1], requests[2], shared[0], shared[1], shared[2], words, longest_wait);
}

// -----------------------------------------------------------------------------
// Random register, job and validation traffic against the slot model
// -----------------------------------------------------------------------------
void test_random(Bench& b) {
  auto score = start(b);
  const char* names[] = {"small64.prof", "small256.prof", "short256.prof", "rate56.prof"};
  std::vector<spb::Profile> profiles;
  for (const char* n : names) profiles.push_back(load_case(n));
  constexpr int kFill = 256;   // entries written since reset on every copy

  // Known table contents on both copies of every slot
  spb::Profile zero = profiles[0];
  zero.edges = 0;
  zero.entry.assign(kFill, 0);
  for (int s = 0; s < kSlots; ++s) {
    for (int k = 0; k < 2; ++k) {
      b.load(s, zero);
      validate(b, s);
      commit(b, s);
    }
  }

  std::vector<int> held;
  bool acc_pending = false;
  int acc_slot = 0, acc_op = 0;
  int rate = 8;
  b.monitor = [&](const Cycle& c) {
    score->on_cycle(c);
    if (c.acc_fire) {
      held.push_back(c.acc_copy);
      acc_pending = false;
    }
  };
  b.drive = [&]() {
    if (!acc_pending && int(b.rng() % 100) < rate) {
      acc_pending = true;
      acc_slot = int(b.rng() % kSlots);
      acc_op = int(b.rng() & 1);
    }
    b.top->acc_valid = acc_pending;
    b.top->acc_slot = acc_slot;
    b.top->acc_op = acc_op;
    uint8_t rel = 0, rel_copy = 0;
    for (int p = 0; p < kRelPorts; ++p) {
      if (held.empty() || int(b.rng() % 100) >= rate) continue;
      const size_t i = b.rng() % held.size();
      rel |= uint8_t(1u << p);
      rel_copy |= uint8_t(held[i] << (4 * p));
      held.erase(held.begin() + long(i));
    }
    b.top->rel_valid = rel;
    b.top->rel_copy = rel_copy;
    b.top->irq_evt = (b.rng() % 50) == 0 ? uint8_t(1u << (b.rng() % SPB_IRQ_COUNT)) : 0;
  };

  auto random_header = [&](int slot) {
    const int reg = int(b.rng() % spb::HDR_COUNT);
    uint32_t value = (b.rng() & 1) ? spb::header_regs(profiles[b.rng() % profiles.size()])[reg] : uint32_t(b.rng());
    if (reg == spb::HDR_EDGES) {
      const uint32_t e = value & SPB_SLOT_EDGES_COUNT_MASK;
      if (e > kFill && e <= uint32_t(spb::kEMax)) value = (value & ~SPB_SLOT_EDGES_COUNT_MASK) | uint32_t(b.rng() % kFill);
    }
    b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_FIELD + 4u * uint32_t(reg)), true, value);
  };

  const int ops = g_count ? int(g_count) : 3000;
  for (int op = 0; op < ops; ++op) {
    if (op % 500 == 0) rate = int(b.rng() % 30);
    const int slot = int(b.rng() % kSlots);
    const int pick = int(b.rng() % 100);
    if (pick < 18) {
      random_header(slot);
    } else if (pick < 26) {
      spb::Profile p = profiles[b.rng() % profiles.size()];
      if (b.rng() % 3 == 0) p.entry[b.rng() % p.entry.size()] ^= 1u << (b.rng() % 20);
      const auto regs = spb::header_regs(p);
      for (int r = 0; r < spb::HDR_COUNT; ++r) b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_FIELD + 4u * uint32_t(r)), true, regs[r]);
      b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_EDGE_PTR), true, 0);
      for (uint32_t x : p.entry) b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_EDGE_DATA), true, x);
    } else if (pick < 38) {
      b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_CMD), true, SPB_SLOT_CMD_VALIDATE);
    } else if (pick < 50) {
      b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_CMD), true, (b.rng() % 8) ? SPB_SLOT_CMD_COMMIT : uint32_t(b.rng()));
    } else if (pick < 66) {
      b.apb(SPB_SLOT_ADDR(slot, 4u * uint32_t(b.rng() % 16)), false, 0);
    } else if (pick < 70) {
      b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_EDGE_PTR), true, uint32_t(b.rng() % kFill));
    } else if (pick < 74) {
      b.apb(SPB_SLOT_ADDR(slot, SPB_SLOT_EDGE_DATA), true, uint32_t(b.rng()));
    } else if (pick < 86) {
      const uint32_t regs[] = {SPB_IRQ_STATUS, SPB_SHADOW_FREE, SPB_VALIDATE_DONE, SPB_IRQ_ENABLE, SPB_CTRL, SPB_STATUS};
      const uint32_t addr = regs[b.rng() % 6];
      b.apb(addr, b.rng() & 1, uint32_t(b.rng()));
    } else if (pick < 90) {
      // Anywhere, but slot registers only read: a random EDGES value could
      // name entries never written since reset
      const uint32_t addr = uint32_t(b.rng() & 0xFFF);
      const bool slot_area = addr >= SPB_SLOT_BASE && addr < SPB_SLOT_BASE + SPB_SLOT_STRIDE * kSlots;
      b.apb(addr, !slot_area && (b.rng() & 1), uint32_t(b.rng()));
    } else {
      b.idle(int(b.rng() % 400));
    }
  }

  // Drain: the waiting job is taken, the validations end, every job ends
  rate = 0;
  while (!b.top->prof_idle || acc_pending) b.step();
  b.drive = nullptr;
  b.top->acc_valid = 0;
  b.top->rel_valid = 0;
  b.top->irq_evt = 0;
  const std::vector<int> jobs = held;
  held.clear();
  for (int c : jobs) b.release(c);
  for (int s = 0; s < kSlots; ++s) b.slot_rd(s, SPB_SLOT_REFCNT);
  b.rd(SPB_SHADOW_FREE);
  b.rd(SPB_VALIDATE_DONE);
  b.rd(SPB_IRQ_STATUS);
  note("%d operations, %llu APB accesses, %llu jobs, %llu releases, %llu events checked", ops, (unsigned long long)score->apb_checked,
       (unsigned long long)score->acc_checked, (unsigned long long)score->release_checked,
       (unsigned long long)score->events_checked);
}

// -----------------------------------------------------------------------------
// Test table
// -----------------------------------------------------------------------------
const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"pm_reset_values", test_reset_values},
      {"pm_unmapped", test_unmapped},
      {"pm_global", test_global},
      {"pm_w1c", test_w1c},
      {"pm_rules", test_rules},
      {"pm_rules_random", test_rules_random},
      {"pm_derived", test_derived},
      {"pm_derived_max", test_derived_max},
      {"pm_codes_random", test_codes_random},
      {"pm_row_order", test_row_order},
      {"pm_commit_race", test_commit_race},
      {"pm_refuse", test_refuse},
      {"pm_r2", test_r2},
      {"pm_refcount", test_refcount},
      {"pm_ready_registered", test_ready_registered},
      {"pm_shadow_free", test_shadow_free},
      {"pm_release_race", test_release_race},
      {"pm_generation", test_generation},
      {"pm_shadow_derived", test_shadow_derived},
      {"pm_reset_mid", test_reset_mid},
      {"pm_serial", test_serial},
      {"pm_et_ports", test_et_ports},
      {"pm_random", test_random},
  };
  return list;
}

}  // namespace pm
