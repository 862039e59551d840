// =============================================================================
// model_selftest.cpp : unit checks of the reference model
// =============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <dirent.h>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "spb_model.h"

using namespace spb;

namespace {

int g_failures = 0;
int g_group_failures = 0;

void check(bool ok, const std::string& what) {
  if (ok) return;
  ++g_failures;
  ++g_group_failures;
  if (g_group_failures <= 20) std::printf("FAIL %s\n", what.c_str());
}

void group_begin() { g_group_failures = 0; }

void group_end(const char* name) {
  if (g_group_failures == 0) std::printf("PASS %s\n", name);
  else std::printf("FAIL %s: %d check(s) failed\n", name, g_group_failures);
}

std::string str(const Msg& msg) {
  std::string s;
  for (const Entry& e : msg.e) s += std::to_string(e.sym) + ":" + std::to_string(e.cost) + " ";
  return s + "comp " + std::to_string(msg.comp);
}

bool same(const Msg& a, const Msg& b) {
  if (a.comp != b.comp || a.e.size() != b.e.size()) return false;
  for (size_t k = 0; k < a.e.size(); ++k)
    if (a.e[k].sym != b.e[k].sym || a.e[k].cost != b.e[k].cost) return false;
  return true;
}

Msg make_msg(const std::vector<std::pair<int, int>>& entries, int comp) {
  Msg msg;
  for (auto& en : entries) msg.e.push_back({uint8_t(en.first), uint8_t(en.second)});
  msg.comp = uint8_t(comp);
  return msg;
}

// Random valid message: distinct symbols, sorted costs, entry 0 at cost 0 when asked
Msg random_msg(std::mt19937& rng, const EngineCfg& cfg, bool zero_head) {
  const int q = 1 << cfg.m;
  std::vector<int> syms(q);
  for (int s = 0; s < q; ++s) syms[s] = s;
  std::shuffle(syms.begin(), syms.end(), rng);
  std::vector<int> costs(cfg.nm);
  const int spread = 1 + int(rng() % 127);
  for (int& c : costs) c = int(rng() % (spread + 1));
  std::sort(costs.begin(), costs.end());
  if (zero_head) costs[0] = 0;
  Msg msg;
  for (int k = 0; k < cfg.nm; ++k) msg.e.push_back({uint8_t(syms[k]), uint8_t(costs[k])});
  msg.comp = uint8_t(std::min(127, costs.back() + int(rng() % 20)));
  return msg;
}

EngineCfg random_cfg(std::mt19937& rng) {
  EngineCfg cfg;
  cfg.m = rng() % 2 ? 8 : 6;
  cfg.nm = 8 + int(rng() % 25);
  cfg.budget = cfg.nm + int(rng() % (cfg.nm + 1));
  cfg.offset = int(rng() % 128);
  return cfg;
}

// -----------------------------------------------------------------------------
// Independent formulations of the engine steps
// -----------------------------------------------------------------------------
// Shift-and-add product with bit-serial reduction
int slow_mul(int a, int b, int m, int poly) {
  int r = 0;
  for (int i = 0; i < m; ++i)
    if ((b >> i) & 1) r ^= a << i;
  for (int i = 2 * m - 2; i >= m; --i)
    if ((r >> i) & 1) r ^= poly << (i - m);
  return r;
}

// Sorter as a set ordered by (cost, insertion number): inserting after every
// equal cost is the same as serving equal costs oldest first.
Msg ref_ecn(const Msg& a, const Msg& b, const EngineCfg& cfg, int* pops) {
  struct Key {
    int cost, seq, i, p;
    bool operator<(const Key& o) const { return cost != o.cost ? cost < o.cost : seq < o.seq; }
  };
  std::set<Key> list;
  int seq = 0;
  for (int i = 0; i < cfg.nm; ++i) list.insert({a.e[i].cost + b.e[0].cost, seq++, i, 0});
  Msg out;
  std::set<int> used;
  int count = 0;
  int last = 0;
  while (int(out.e.size()) < cfg.nm && count < cfg.budget) {
    Key head = *list.begin();
    list.erase(list.begin());
    ++count;
    int sym = a.e[head.i].sym ^ b.e[head.p].sym;
    if (!used.count(sym)) {
      used.insert(sym);
      out.e.push_back({uint8_t(sym), uint8_t(std::min(127, head.cost))});
      last = head.cost;
    }
    if (head.p + 1 < cfg.nm) list.insert({a.e[head.i].cost + b.e[head.p + 1].cost, seq++, head.i, head.p + 1});
  }
  int x = std::min({list.begin()->cost, a.e[0].cost + b.comp, a.comp + b.e[0].cost});
  out.comp = uint8_t(std::min(127, std::max(x, last) + cfg.offset));
  for (int s = 0; int(out.e.size()) < cfg.nm; ++s)
    if (!used.count(s)) out.e.push_back({uint8_t(s), out.comp});
  if (pops) *pops = count;
  return out;
}

// Per-symbol costs, ranked by (cost, position in the candidate order)
Msg ref_vn(const Msg& a, const Msg& b, const EngineCfg& cfg) {
  std::map<int, int> ca, cb;
  for (auto& e : a.e) ca[e.sym] = e.cost;
  for (auto& e : b.e) cb[e.sym] = e.cost;
  std::vector<std::tuple<int, int, int>> ranked;   // cost, order, symbol
  for (int k = 0; k < cfg.nm; ++k) {
    int s = a.e[k].sym;
    ranked.emplace_back(ca[s] + (cb.count(s) ? cb[s] : b.comp), k, s);
  }
  for (int k = 0; k < cfg.nm; ++k) {
    int s = b.e[k].sym;
    if (!ca.count(s)) ranked.emplace_back(a.comp + cb[s], cfg.nm + k, s);
  }
  std::sort(ranked.begin(), ranked.end());
  const int t_min = std::get<0>(ranked[0]);
  Msg out;
  for (int k = 0; k < cfg.nm; ++k)
    out.e.push_back({uint8_t(std::get<2>(ranked[k])), uint8_t(std::min(127, std::get<0>(ranked[k]) - t_min))});
  int next = int(ranked.size()) > cfg.nm ? std::get<0>(ranked[cfg.nm]) : a.comp + b.comp;
  out.comp = uint8_t(std::min(127, next - t_min + cfg.offset));
  return out;
}

// -----------------------------------------------------------------------------
// Galois field
// -----------------------------------------------------------------------------
void test_gf() {
  group_begin();
  for (auto [m, poly] : {std::pair{6, 0x43}, std::pair{8, 0x11D}}) {
    Gf gf(m, poly);
    check(gf.primitive(), "gf: poly " + std::to_string(poly) + " not primitive");
    int bad_mul = 0, bad_inv = 0;
    for (int a = 0; a < gf.q(); ++a)
      for (int b = 0; b < gf.q(); ++b) bad_mul += gf.mul(uint8_t(a), uint8_t(b)) != slow_mul(a, b, m, poly);
    for (int a = 1; a < gf.q(); ++a) bad_inv += gf.mul(uint8_t(a), gf.inv(uint8_t(a))) != 1;
    check(bad_mul == 0, "gf: " + std::to_string(bad_mul) + " products differ from shift-and-add, m " + std::to_string(m));
    check(bad_inv == 0, "gf: " + std::to_string(bad_inv) + " inverses wrong, m " + std::to_string(m));
  }

  // Primitive polynomials: phi(2^m - 1) / m of them
  int count6 = 0, count8 = 0;
  for (int poly = 64; poly < 128; ++poly) count6 += Gf(6, poly).primitive();
  for (int poly = 256; poly < 512; ++poly) count8 += Gf(8, poly).primitive();
  check(count6 == 6, "gf: " + std::to_string(count6) + " primitive polynomials of degree 6, 6 expected");
  check(count8 == 16, "gf: " + std::to_string(count8) + " primitive polynomials of degree 8, 16 expected");
  check(!Gf(8, 0x11B).primitive(), "gf: 0x11B is irreducible but not primitive");
  check(!Gf(6, 0x49).primitive(), "gf: 0x49 is not primitive");
  check(!Gf(6, 0x11D).primitive(), "gf: degree-8 poly accepted for m 6");

  // Tables of a non-primitive polynomial still multiply correctly
  Gf aes(8, 0x11B);
  int bad = 0;
  for (int a = 0; a < 256; a += 7)
    for (int b = 0; b < 256; b += 3) bad += aes.mul(uint8_t(a), uint8_t(b)) != slow_mul(a, b, 8, 0x11B);
  check(bad == 0, "gf: fallback multiply of a non-primitive polynomial");
  group_end("gf");
}

// -----------------------------------------------------------------------------
// Symbol former
// -----------------------------------------------------------------------------
void test_former() {
  group_begin();
  std::mt19937 rng(11);
  EngineCfg cfg;
  cfg.m = 6, cfg.nm = 16, cfg.budget = 32, cfg.offset = 2;
  int8_t zero[8] = {0};
  Msg erased = former(zero, cfg);
  bool ok = erased.comp == cfg.offset;
  for (int k = 0; k < cfg.nm; ++k) ok = ok && erased.e[k].sym == k && erased.e[k].cost == 0;
  check(ok, "former: erased symbol gives " + str(erased));

  cfg.m = 8, cfg.nm = 32, cfg.offset = 127;
  erased = former(zero, cfg);
  ok = erased.comp == 127;
  for (int k = 0; k < cfg.nm; ++k) ok = ok && erased.e[k].sym == k && erased.e[k].cost == 0;
  check(ok, "former: erased GF(256) symbol gives " + str(erased));

  // Costs against all q hypotheses
  for (int trial = 0; trial < 3000; ++trial) {
    cfg = random_cfg(rng);
    int8_t llr[8];
    const int mode = trial % 4;
    for (int i = 0; i < 8; ++i) {
      if (mode == 0) llr[i] = int8_t(rng());
      else if (mode == 1) llr[i] = int8_t(int(rng() % 9) - 4);
      else if (mode == 2) llr[i] = rng() % 2 ? -128 : 127;
      else llr[i] = int8_t(int(rng() % 3) * 40 - 40);
    }
    Msg msg = former(llr, cfg);
    std::string why;
    check(msg_valid(msg, cfg, &why), "former: invalid output " + why);

    const int q = 1 << cfg.m;
    std::vector<int> cost(q);
    for (int a = 0; a < q; ++a) {
      int c = 0;
      for (int i = 0; i < cfg.m; ++i) {
        int v = llr[i] == -128 ? -127 : llr[i];
        int hard = v < 0;
        if (((a >> i) & 1) != hard) c += std::abs(v);
      }
      cost[a] = c;
    }
    std::vector<int> sorted = cost;
    std::sort(sorted.begin(), sorted.end());
    bool entries_ok = true;
    for (int k = 0; k < cfg.nm; ++k) {
      entries_ok = entries_ok && msg.e[k].cost == std::min(127, cost[msg.e[k].sym]);
      entries_ok = entries_ok && msg.e[k].cost == std::min(127, sorted[k]);
    }
    check(entries_ok, "former: entry costs differ from the exhaustive list, " + str(msg));
    check(msg.comp == std::min(127, sorted[cfg.nm] + cfg.offset), "former: compensation");
    check(cost[msg.e[0].sym] == 0, "former: entry 0 is not the hard decision");
  }

  // Ties: low half first in value order, then the high half
  cfg.m = 6, cfg.nm = 8, cfg.offset = 0;
  int8_t tie[8] = {10, 10, 10, 10, 10, 10, 0, 0};
  Msg t = former(tie, cfg);
  Msg expect = make_msg({{0, 0}, {1, 10}, {2, 10}, {4, 10}, {8, 10}, {16, 10}, {32, 10}, {3, 20}}, 20);
  check(same(t, expect), "former: tie order " + str(t));
  group_end("former");
}

// -----------------------------------------------------------------------------
// Variable node step
// -----------------------------------------------------------------------------
void test_vn() {
  group_begin();
  EngineCfg cfg;
  cfg.m = 6, cfg.nm = 8, cfg.budget = 16, cfg.offset = 1;
  Msg a = make_msg({{0, 0}, {1, 1}, {2, 2}, {3, 3}, {4, 4}, {5, 5}, {6, 6}, {7, 7}}, 10);
  Msg b = make_msg({{4, 0}, {5, 1}, {6, 2}, {7, 3}, {8, 4}, {9, 5}, {10, 6}, {11, 7}}, 9);
  Msg expect = make_msg({{4, 0}, {5, 2}, {6, 4}, {0, 5}, {1, 6}, {7, 6}, {2, 7}, {3, 8}}, 11);
  Msg got = vn(a, b, cfg);
  check(same(got, expect), "vn: worked example gives " + str(got));
  check(decide(a, b, cfg) == 4, "vn: decision of the worked example");

  // Identical symbol sets: next falls back to A.comp + B.comp
  Msg c = make_msg({{3, 0}, {2, 5}, {1, 5}, {0, 9}, {4, 9}, {5, 9}, {6, 9}, {7, 9}}, 20);
  Msg d = make_msg({{0, 0}, {1, 0}, {2, 0}, {3, 0}, {4, 0}, {5, 0}, {6, 0}, {7, 0}}, 30);
  got = vn(c, d, cfg);
  expect = make_msg({{3, 0}, {2, 5}, {1, 5}, {0, 9}, {4, 9}, {5, 9}, {6, 9}, {7, 9}}, 51);
  check(same(got, expect), "vn: closed set gives " + str(got));

  // Sums above 127 are compared before saturation
  Msg e = make_msg({{1, 0}, {2, 100}, {3, 120}, {4, 127}, {5, 127}, {6, 127}, {7, 127}, {8, 127}}, 127);
  Msg f = make_msg({{9, 0}, {2, 27}, {3, 10}, {4, 1}, {5, 0}, {6, 127}, {7, 127}, {8, 127}}, 127);
  std::sort(f.e.begin(), f.e.end(), [](const Entry& x, const Entry& y) { return x.cost < y.cost; });
  got = vn(e, f, cfg);
  expect = make_msg({{1, 0}, {2, 0}, {5, 0}, {9, 0}, {4, 1}, {3, 3}, {6, 127}, {7, 127}}, 127);
  check(same(got, expect), "vn: large sums give " + str(got));

  std::mt19937 rng(12);
  for (int trial = 0; trial < 5000; ++trial) {
    cfg = random_cfg(rng);
    Msg x = random_msg(rng, cfg, trial % 2);
    Msg y = random_msg(rng, cfg, trial % 3);
    if (trial % 5 == 0) {
      y = x;   // overlapping lists
      std::shuffle(y.e.begin() + 1, y.e.end(), rng);
      for (int k = 0; k < cfg.nm; ++k) y.e[k].cost = uint8_t(std::min(127, k * 3));
      y.comp = 127;
    }
    Msg out = vn(x, y, cfg);
    std::string why;
    check(msg_valid(out, cfg, &why), "vn: invalid output " + why);
    check(same(out, ref_vn(x, y, cfg)), "vn: differs from the ranked formulation");
    check(decide(x, y, cfg) == out.e[0].sym, "vn: decision is not entry 0");
    check(out.e[0].cost == 0, "vn: entry 0 not at cost 0");
  }
  group_end("vn");
}

// -----------------------------------------------------------------------------
// Elementary check step and row
// -----------------------------------------------------------------------------
void test_ecn() {
  group_begin();
  EngineCfg cfg;
  cfg.m = 6, cfg.nm = 16, cfg.budget = 32, cfg.offset = 3;

  // Duplicates exhaust the budget: 8 outputs, then the lowest absent symbols
  Msg a, b;
  for (int i = 0; i < 16; ++i) {
    a.e.push_back({uint8_t(i), uint8_t(i < 4 ? 0 : 127)});
    b.e.push_back({uint8_t(i ^ 0x20), uint8_t(i)});
  }
  a.comp = 127, b.comp = 20;
  int pops = 0;
  Msg got = ecn(a, b, cfg, &pops);
  Msg expect;
  for (int i = 0; i < 8; ++i) expect.e.push_back({uint8_t(0x20 + i), uint8_t(i < 4 ? 0 : 4)});
  for (int i = 0; i < 8; ++i) expect.e.push_back({uint8_t(i), 11});
  expect.comp = 11;
  check(pops == 32, "ecn: fill case pops " + std::to_string(pops));
  check(same(got, expect), "ecn: fill case gives " + str(got));

  // Push after equal costs: row 1 of cost 0 is served before (0, 1) of cost 0
  cfg.nm = 8, cfg.budget = 8, cfg.offset = 0;
  Msg c = make_msg({{0, 0}, {1, 0}, {2, 5}, {3, 5}, {4, 9}, {5, 9}, {6, 9}, {7, 9}}, 9);
  Msg d = make_msg({{0, 0}, {8, 0}, {16, 1}, {24, 1}, {32, 2}, {40, 2}, {48, 2}, {56, 2}}, 2);
  got = ecn(c, d, cfg, &pops);
  expect = make_msg({{0, 0}, {1, 0}, {8, 0}, {9, 0}, {16, 1}, {17, 1}, {24, 1}, {25, 1}}, 2);
  check(same(got, expect), "ecn: tie order gives " + str(got));
  check(pops == 8, "ecn: tie case pops");

  std::mt19937 rng(13);
  for (int trial = 0; trial < 5000; ++trial) {
    cfg = random_cfg(rng);
    Msg x = random_msg(rng, cfg, trial % 2);
    Msg y = random_msg(rng, cfg, trial % 2);
    if (trial % 4 == 0) {
      // Small symbol ranges produce many repeated sums
      for (int k = 0; k < cfg.nm; ++k) {
        x.e[k].sym = uint8_t(k);
        y.e[k].sym = uint8_t((k * 5) % cfg.nm);
      }
      if (cfg.nm % 5 == 0) y.e[cfg.nm - 1].sym = uint8_t(cfg.nm);
      std::set<int> distinct;
      for (auto& en : y.e) distinct.insert(en.sym);
      if (int(distinct.size()) != cfg.nm) continue;
    }
    int p1 = 0, p2 = 0;
    Msg out = ecn(x, y, cfg, &p1);
    Msg ref = ref_ecn(x, y, cfg, &p2);
    std::string why;
    check(msg_valid(out, cfg, &why), "ecn: invalid output " + why);
    check(same(out, ref) && p1 == p2, "ecn: differs from the ordered-set sorter: " + str(out) + " / " + str(ref));
    check(p1 >= cfg.nm && p1 <= cfg.budget, "ecn: pop count out of range");
    if (x.e[0].cost == 0 && y.e[0].cost == 0) check(out.e[0].cost == 0, "ecn: entry 0 not at cost 0");
  }
  group_end("ecn");
}

void test_fb_row() {
  group_begin();
  std::mt19937 rng(14);
  for (int trial = 0; trial < 600; ++trial) {
    EngineCfg cfg = random_cfg(rng);
    const int dc = 2 + int(rng() % 11);
    std::vector<Msg> in;
    for (int k = 0; k < dc; ++k) in.push_back(random_msg(rng, cfg, true));
    std::vector<Msg> out = fb_row(in, cfg);
    check(int(out.size()) == dc, "fb_row: output count");
    for (auto& o : out) {
      std::string why;
      check(msg_valid(o, cfg, &why), "fb_row: invalid output " + why);
      check(o.e[0].cost == 0, "fb_row: entry 0 not at cost 0");
    }
    // Head symbols combine like hard decisions
    for (int k = 0; k < dc; ++k) {
      int x = 0;
      for (int j = 0; j < dc; ++j)
        if (j != k) x ^= in[j].e[0].sym;
      check(out[k].e[0].sym == x, "fb_row: head of output " + std::to_string(k));
    }
    if (dc == 2) check(same(out[0], in[1]) && same(out[1], in[0]), "fb_row: degree 2 swap");
    if (dc == 3) {
      check(same(out[0], ref_ecn(in[1], in[2], cfg, nullptr)), "fb_row: dc 3 output 0");
      check(same(out[1], ref_ecn(in[0], in[2], cfg, nullptr)), "fb_row: dc 3 output 1");
      check(same(out[2], ref_ecn(in[0], in[1], cfg, nullptr)), "fb_row: dc 3 output 2");
    }
    if (dc == 4) {
      Msg f1 = ref_ecn(in[0], in[1], cfg, nullptr);
      Msg f2 = ref_ecn(f1, in[2], cfg, nullptr);
      Msg b2 = ref_ecn(in[2], in[3], cfg, nullptr);
      Msg b1 = ref_ecn(in[1], b2, cfg, nullptr);
      check(same(out[0], b1), "fb_row: dc 4 output 0");
      check(same(out[1], ref_ecn(in[0], b2, cfg, nullptr)), "fb_row: dc 4 output 1");
      check(same(out[2], ref_ecn(f1, in[3], cfg, nullptr)), "fb_row: dc 4 output 2");
      check(same(out[3], f2), "fb_row: dc 4 output 3");
    }
  }

  // Permutation round trip
  for (int trial = 0; trial < 200; ++trial) {
    EngineCfg cfg = random_cfg(rng);
    Gf gf(cfg.m, cfg.m == 6 ? 0x43 : 0x11D);
    Msg x = random_msg(rng, cfg, false);
    uint8_t coef = uint8_t(1 + rng() % (gf.q() - 1));
    Msg y = permute(x, coef, gf, false);
    std::string why;
    check(msg_valid(y, cfg, &why), "permute: invalid output " + why);
    check(y.e[3].sym == gf.mul(x.e[3].sym, coef) && y.comp == x.comp, "permute: multiply");
    check(same(permute(y, coef, gf, true), x), "permute: divide does not undo multiply");
  }
  group_end("fb_row");
}

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
// GF(64), N 12, M 6, two layers of three rows
Profile small_profile() {
  Profile p;
  p.name = "selftest_small";
  p.m = 6, p.poly = 0x43, p.n = 12, p.mrows = 6, p.nm = 8, p.budget = 16, p.offset = 4, p.iter_limit = 5;
  p.punct[0] = 2, p.punct[1] = 1, p.punct[2] = 0, p.punct[3] = 0;
  p.encodable = true;
  std::mt19937 rng(7);
  const std::vector<std::vector<int>> rows = {
      {0, 5, 6}, {2, 1, 7, 8}, {4, 3, 9, 10}, {1, 0, 6, 7}, {3, 2, 8, 9}, {5, 4, 10, 11}};
  for (size_t r = 0; r < rows.size(); ++r) {
    for (size_t i = 0; i < rows[r].size(); ++i) {
      const bool row_last = i + 1 == rows[r].size();
      const bool layer_last = row_last && (r == 2 || r == 5);
      p.entry.push_back(make_edge(rows[r][i], 1 + int(rng() % 63), row_last, layer_last));
    }
  }
  p.edges = int(p.entry.size());
  return p;
}

void set_field(Profile& p, int e, int col, int coef, int row_last, int layer_last) {
  uint32_t x = p.entry[e];
  p.entry[e] = make_edge(col >= 0 ? col : edge_col(x), coef >= 0 ? coef : edge_coef(x),
                         row_last >= 0 ? row_last : edge_row_last(x), layer_last >= 0 ? layer_last : edge_layer_last(x));
}

void check_derived(const Profile& prof, const Derived& der, const std::string& name) {
  const int e_count = prof.edges;

  // Links form one ring per column in table order
  std::vector<int> weight(prof.n, 0);
  for (int e = 0; e < e_count; ++e) ++weight[edge_col(prof.entry[e])];
  for (int e = 0; e < e_count; ++e) {
    const int col = edge_col(der.entry[e]);
    check((der.entry[e] & 0xFFFFF) == prof.entry[e], name + ": entry bits 19:0 changed");
    int next = -1;
    for (int f = e + 1; f < e_count && next < 0; ++f)
      if (edge_col(prof.entry[f]) == col) next = f;
    for (int f = 0; f <= e && next < 0; ++f)
      if (edge_col(prof.entry[f]) == col) next = f;
    check(edge_link(der.entry[e]) == next, name + ": link of edge " + std::to_string(e));
    int steps = 1;
    for (int s = edge_link(der.entry[e]); s != e && steps <= 5; s = edge_link(der.entry[s])) ++steps;
    check(steps == weight[col], name + ": ring length of edge " + std::to_string(e));
  }
  for (int c = 0; c < prof.n; ++c) check(der.col_weight[c] == weight[c], name + ": column weight");

  // Hazard masks from layer column sets
  std::vector<std::set<int>> cols(der.layers);
  int layer = 0;
  for (int e = 0; e < e_count; ++e) {
    cols[layer].insert(edge_col(prof.entry[e]));
    if (edge_layer_last(prof.entry[e])) ++layer;
  }
  check(layer == der.layers, name + ": layer count");
  for (int l = 0; l < der.layers; ++l) {
    int mask = 0;
    for (int d = 1; d <= 4; ++d) {
      int other = l - d;
      while (other < 0) other += der.layers;
      for (int c : cols[l])
        if (cols[other].count(c)) mask |= 1 << (d - 1);
    }
    check(der.hazard[l] == mask, name + ": hazard mask of layer " + std::to_string(l));
  }

  // RAM image
  auto bits = [&](int word, int lsb, int width) {
    uint64_t v = 0;
    for (int b = 0; b < width; ++b) v |= uint64_t((der.image[word][(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
    return v;
  };
  bool image_ok = int(der.image.size()) == kEtabDepth;
  for (int e = 0; image_ok && e < e_count; ++e) image_ok = bits(e / 8, 32 * (e % 8), 32) == der.entry[e];
  for (int c = 0; image_ok && c < prof.n; ++c)
    image_ok = int(bits(344 + c / 128, 2 * (c % 128), 2)) == weight[c] - 1;
  for (int l = 0; image_ok && l < der.layers; ++l) image_ok = int(bits(352 + l / 64, 4 * (l % 64), 4)) == der.hazard[l];
  check(image_ok, name + ": RAM image");
}

void test_profiles(const std::string& cases) {
  group_begin();
  Profile small = small_profile();
  Derived der = validate(small);
  check(der.cause == PROF_OK, std::string("profile: small profile is bad, ") + prof_cause_name(der.cause));
  if (der.cause == PROF_OK) {
    check(der.layers == 2 && der.k == 6, "profile: small layers or K");
    check(der.hazard[0] == 0xF && der.hazard[1] == 0xF, "profile: two layers share at every distance");
    check(der.pivots_ok && der.pivot_row[0] == 0 && der.pivot_row[1] == 3 && der.pivot_row[5] == 5,
          "profile: small pivots");
    check_derived(small, der, "small");
  }

  // One bad profile per cause
  struct BadCase {
    const char* name;
    int cause;
    std::function<void(Profile&)> change;
  };
  const int last = small.edges - 1;
  std::vector<BadCase> bad = {
      {"m 7", PROF_FIELD, [](Profile& p) { p.m = 7; }},
      {"m 8 with a degree-6 poly", PROF_POLY, [](Profile& p) { p.m = 8; }},
      {"poly not primitive", PROF_POLY, [](Profile& p) { p.poly = 0x49; }},
      {"poly degree 8 for m 6", PROF_POLY, [](Profile& p) { p.poly = 0x11D; }},
      {"N 683", PROF_LENGTH, [](Profile& p) { p.n = 683; }},
      {"N 0", PROF_LENGTH, [](Profile& p) { p.n = 0; }},
      {"N.m above 4096", PROF_LENGTH, [](Profile& p) { p.m = 8, p.poly = 0x11D, p.n = 513; }},
      {"M equal to N", PROF_HEADER, [](Profile& p) { p.mrows = 12; }},
      {"M 0", PROF_HEADER, [](Profile& p) { p.mrows = 0; }},
      {"n_m 7", PROF_HEADER, [](Profile& p) { p.nm = 7, p.budget = 7; }},
      {"n_m 33", PROF_HEADER, [](Profile& p) { p.nm = 33, p.budget = 40; }},
      {"budget below n_m", PROF_HEADER, [](Profile& p) { p.budget = 7; }},
      {"budget above 2 n_m", PROF_HEADER, [](Profile& p) { p.budget = 17; }},
      {"iteration limit 0", PROF_HEADER, [](Profile& p) { p.iter_limit = 0; }},
      {"P(3) equal to M", PROF_HEADER, [](Profile& p) { p.punct[3] = 6; }},
      {"E 0", PROF_EDGE_COUNT, [](Profile& p) { p.edges = 0, p.entry.clear(); }},
      {"E 2729", PROF_EDGE_COUNT, [](Profile& p) { p.edges = 2729; }},
      {"column N", PROF_COL_INDEX, [](Profile& p) { set_field(p, 4, 12, -1, -1, -1); }},
      {"coefficient 0", PROF_COEF, [](Profile& p) { set_field(p, 2, -1, 0, -1, -1); }},
      {"coefficient q", PROF_COEF, [](Profile& p) { set_field(p, 2, -1, 64, -1, -1); }},
      {"row of one edge", PROF_ROW_WEIGHT, [](Profile& p) { set_field(p, 0, -1, -1, 1, -1); }},
      {"row of thirteen edges", PROF_ROW_WEIGHT,
       [](Profile& p) {
         p.entry.clear();
         for (int c = 0; c < 13; ++c) p.entry.push_back(make_edge(c, 1, c == 12, c == 12));
         p.n = 20, p.mrows = 1, p.edges = 13;
         for (int& x : p.punct) x = 0;
       }},
      {"M 5 for six rows", PROF_ROW_COUNT, [](Profile& p) { p.mrows = 5, p.punct[0] = 2; }},
      {"open last row", PROF_ROW_COUNT,
       [last](Profile& p) { set_field(p, last, -1, -1, 0, 0), set_field(p, last - 1, -1, -1, 1, 1); }},
      {"open last layer", PROF_LAYER, [last](Profile& p) { set_field(p, last, -1, -1, -1, 0); }},
      {"layer_last inside a row", PROF_LAYER, [](Profile& p) { set_field(p, 1, -1, -1, -1, 1); }},
      {"nine rows in a layer", PROF_LAYER,
       [](Profile& p) {
         p.entry.clear();
         for (int r = 0; r < 9; ++r)
           for (int i = 0; i < 2; ++i) p.entry.push_back(make_edge(2 * r + i, 1, i == 1, r == 8 && i == 1));
         p.n = 20, p.mrows = 9, p.edges = 18, p.encodable = false;
       }},
      {"shared column", PROF_SHARED_COL, [](Profile& p) { set_field(p, 10, -1, -1, -1, 0); }},
      {"unused column", PROF_COL_WEIGHT, [](Profile& p) { p.n = 13; }},
      {"column of weight 5", PROF_COL_WEIGHT,
       [](Profile& p) {
         p.entry.clear();
         for (int r = 0; r < 5; ++r)
           for (int i = 0; i < 2; ++i) p.entry.push_back(make_edge(i == 0 ? 0 : 1 + r, 1, i == 1, i == 1));
         p.n = 6, p.mrows = 5, p.edges = 10, p.encodable = false;
         for (int& x : p.punct) x = 0;
       }},
      {"two rows share a pivot", PROF_PIVOT,
       [](Profile& p) {
         for (size_t e = 0; e < p.entry.size(); ++e) {
           int c = edge_col(p.entry[e]);
           if (c == 5 || c == 11) set_field(p, int(e), c == 5 ? 11 : 5, -1, -1, -1);
         }
       }},
  };
  for (const BadCase& bc : bad) {
    Profile p = small;
    bc.change(p);
    Derived d = validate(p);
    check(d.cause == bc.cause, std::string("profile: '") + bc.name + "' gives " + prof_cause_name(d.cause) +
                                   ", expected " + prof_cause_name(bc.cause));
  }

  // Pivot failure without the encodable flag is a good profile
  Profile loose = small;
  bad.back().change(loose);
  loose.encodable = false;
  Derived loose_der = validate(loose);
  check(loose_der.cause == PROF_OK && !loose_der.pivots_ok, "profile: non-encodable profile with shared pivots");
  std::vector<uint8_t> tx;
  check(!encode(loose, loose_der, std::vector<uint8_t>(info_bit_count(loose), 0), 0, &tx),
        "profile: encode accepted a profile without pivots");

  // Text format
  const std::string tmp = "build/model_selftest/selftest_small.prof";
  write_prof(tmp, small);
  Profile back = read_prof(tmp);
  check(back.entry == small.entry && back.n == small.n && back.poly == small.poly && back.punct[0] == small.punct[0] &&
            back.encodable == small.encodable && back.iter_limit == small.iter_limit,
        "profile: text round trip");
  auto parse_fails = [&](const std::string& text, const char* what) {
    const std::string path = "build/model_selftest/selftest_bad.prof";
    FILE* f = std::fopen(path.c_str(), "w");
    if (!f) {
      check(false, "profile: cannot write " + path);
      return;
    }
    std::fputs(text.c_str(), f);
    std::fclose(f);
    bool threw = false;
    try {
      read_prof(path);
    } catch (const std::runtime_error&) {
      threw = true;
    }
    check(threw, std::string("profile: parser accepted ") + what);
  };
  const std::string head = "m 6\npoly 0x43\nn 4\nmrows 2\nnm 8\nbudget 16\noffset 0\niters 3\npunct 0 0 0 0\n";
  parse_fails(head + "colour 3\nedges 2\ne 0 1 0 0\ne 1 1 1 1\n", "an unknown key");
  parse_fails(head + "edges 3\ne 0 1 0 0\ne 1 1 1 1\n", "a short edge list");
  parse_fails(head + "edges 2\ne 0 1 0\ne 1 1 1 1\n", "a short edge line");
  parse_fails(head + "edges 2\ne 0 1 0 0\ne 1 1 1 x\n", "a bad number");
  parse_fails("m 6\nedges 1\ne 0 1 1 1\n", "missing keys");

  // Header registers
  auto regs = header_regs(small);
  Profile from_regs;
  for (int r = 0; r < HDR_COUNT; ++r) apply_header_reg(from_regs, r, regs[r]);
  check(header_regs(from_regs) == regs && regs[HDR_FIELD] == (6u | 0x43u << 16) && regs[HDR_EDGES] == (23u | 1u << 16),
        "profile: header register packing");

  // Test cases of the repository
  DIR* dir = opendir(cases.c_str());
  check(dir != nullptr, "profile: cannot open " + cases);
  int count = 0;
  while (dir) {
    dirent* ent = readdir(dir);
    if (!ent) break;
    std::string file = ent->d_name;
    if (file.size() < 6 || file.substr(file.size() - 5) != ".prof") continue;
    try {
      Profile p = read_prof(cases + "/" + file);
      Derived d = validate(p);
      check(d.cause == PROF_OK, "profile: " + file + " is bad, " + prof_cause_name(d.cause));
      if (d.cause == PROF_OK) check_derived(p, d, file);
      ++count;
    } catch (const std::exception& error) {
      check(false, std::string("profile: ") + error.what());
    }
  }
  if (dir) closedir(dir);
  std::printf("profiles: %d case files validated\n", count);
  group_end("profile");
}

// -----------------------------------------------------------------------------
// Slot registers
// -----------------------------------------------------------------------------
void load_shadow(SlotModel& slot, const Profile& p, std::vector<bool>* errors) {
  auto regs = header_regs(p);
  for (int r = 0; r < HDR_COUNT; ++r) errors->push_back(slot.write(SREG_FIELD + 4 * r, regs[r]).error);
  errors->push_back(slot.write(SREG_EDGE_PTR, 0).error);
  for (uint32_t x : p.entry) errors->push_back(slot.write(SREG_EDGE_DATA, x | 0xFFF00000u).error);
}

bool none(const std::vector<bool>& errors) {
  for (bool e : errors)
    if (e) return false;
  return true;
}

void test_slot() {
  group_begin();
  SlotModel slot(3);
  Profile small = small_profile();

  check(slot.read(SREG_STATUS).rdata == 0x4000u, "slot: status after reset");
  check(slot.read(SREG_REFCNT).rdata == 0, "slot: counts after reset");
  check(slot.write(SREG_CMD, 2).error, "slot: COMMIT of a DIRTY shadow accepted");
  check(slot.write(SREG_CMD, 0).error && slot.write(SREG_CMD, 3).error, "slot: CMD 0 or 3 accepted");
  check(slot.read(0x30).error && slot.write(0x3C, 1).error, "slot: unmapped offset accepted");

  CopyView never = slot.accept();
  Job job;
  HarqProc harq;
  Completion cpl = run_job(job, never, &harq);
  check(cpl.status == ST_BAD_PROFILE && cpl.cause == CAUSE_NOT_COMMITTED && cpl.gen == 0 && cpl.iters == 0,
        "slot: job on a never committed slot");
  check(slot.read(SREG_REFCNT).rdata == 1, "slot: active count after acceptance");
  slot.release(never.copy);

  std::vector<bool> errors;
  load_shadow(slot, small, &errors);
  check(none(errors), "slot: shadow load refused");
  check(slot.read(SREG_FIELD).rdata == (6u | 0x43u << 16), "slot: FIELD read back");
  check(slot.read(SREG_EDGES).rdata == (23u | 1u << 16), "slot: EDGES read back");
  check(slot.read(SREG_EDGE_PTR).rdata == 23, "slot: EDGE_PTR after the table");
  slot.write(SREG_EDGE_PTR, 3);
  ApbResult r3 = slot.read(SREG_EDGE_DATA);
  check(!r3.error && r3.rdata == small.entry[3] && r3.known == 0xFFFFFFFFu, "slot: EDGE_DATA read of a DIRTY shadow");
  check(slot.read(SREG_EDGE_PTR).rdata == 4, "slot: EDGE_PTR increments on read");
  check(((slot.status_reg() >> 16) & 3) == SHADOW_DIRTY, "slot: shadow DIRTY after writes");

  // Validation
  check(!slot.write(SREG_CMD, 1).error, "slot: VALIDATE refused");
  check(((slot.read(SREG_STATUS).rdata >> 16) & 3) == SHADOW_VALIDATING, "slot: VALIDATING");
  check(!((slot.read(SREG_STATUS).rdata >> 14) & 1), "slot: shadow writable while VALIDATING");
  check(slot.write(SREG_SIZE, 0).error, "slot: header write while VALIDATING");
  check(slot.write(SREG_EDGE_DATA, 0).error && slot.read(SREG_EDGE_DATA).error, "slot: EDGE_DATA while VALIDATING");
  check(slot.write(SREG_CMD, 1).error && slot.write(SREG_CMD, 2).error, "slot: command while VALIDATING");
  check(!slot.read(SREG_SIZE).error, "slot: header read while VALIDATING");
  check(slot.read(SREG_EDGE_PTR).rdata == 4, "slot: refused access moved EDGE_PTR");
  slot.take_shadow_free();
  slot.finish_validation();
  check(slot.take_validate_done() && slot.take_shadow_free(), "slot: validation end events");
  check(((slot.status_reg() >> 16) & 3) == SHADOW_GOOD, "slot: shadow GOOD");
  check(slot.read(SREG_LAYERS).rdata == 2, "slot: LAYERS");
  slot.write(SREG_EDGE_PTR, 0);
  ApbResult r0 = slot.read(SREG_EDGE_DATA);
  check(r0.rdata == (small.entry[0] | 12u << 20), "slot: link read back, got " + std::to_string(r0.rdata));

  // Commit
  check(!slot.write(SREG_CMD, 2).error, "slot: COMMIT refused");
  uint32_t st = slot.read(SREG_STATUS).rdata;
  check((st & 0xFF) == 1 && ((st >> 8) & 1) && !((st >> 9) & 1) && ((st >> 22) & 1), "slot: status after commit");
  check(slot.take_shadow_free(), "slot: commit left a free shadow without SHADOW_FREE");
  check(((st >> 16) & 3) == SHADOW_DIRTY && ((st >> 14) & 1), "slot: new shadow state");

  CopyView good = slot.accept();
  check(good.committed && !good.bad && good.gen == 1 && good.copy == 1, "slot: good copy view");

  // Second copy goes bad while the first is referenced
  Profile bad = small;
  bad.m = 7;
  errors.clear();
  load_shadow(slot, bad, &errors);
  check(none(errors), "slot: load of the other copy refused");
  slot.write(SREG_CMD, 1);
  slot.finish_validation();
  st = slot.read(SREG_STATUS).rdata;
  check(((st >> 16) & 3) == SHADOW_BAD && ((st >> 18) & 0xF) == PROF_FIELD, "slot: BAD shadow and cause");
  slot.write(SREG_EDGE_PTR, 0);
  const ApbResult bad_entry = slot.read(SREG_EDGE_DATA);
  check(bad_entry.known == 0xFFFFFFFFu && bad_entry.rdata == (bad.entry[0] & kEdgeSwMask),
        "slot: link bits of a BAD table do not read 0");
  check(slot.read(SREG_LAYERS).rdata == 0, "slot: LAYERS of a BAD shadow does not read 0");
  slot.take_shadow_free();
  check(!slot.write(SREG_CMD, 2).error, "slot: COMMIT of a BAD shadow refused");
  st = slot.read(SREG_STATUS).rdata;
  check((st & 0xFF) == 2 && ((st >> 9) & 1) && ((st >> 10) & 0xF) == PROF_FIELD && !((st >> 22) & 1),
        "slot: bad active copy status");
  check(!slot.take_shadow_free(), "slot: SHADOW_FREE with a referenced shadow");
  check(slot.read(SREG_REFCNT).rdata == (1u << 8), "slot: REFCNT after commit");
  check(slot.write(SREG_FIELD, 0).error && slot.write(SREG_CMD, 1).error, "slot: write to a referenced shadow");
  check(slot.write(SREG_CMD, 2).error, "slot: COMMIT of a referenced shadow");
  check(!slot.write(SREG_EDGE_PTR, 0).error, "slot: EDGE_PTR write refused");
  slot.release(good.copy);
  check(slot.take_shadow_free(), "slot: release did not free the shadow");
  check(!slot.write(SREG_FIELD, 6).error, "slot: write refused after release");

  CopyView bad_view = slot.accept();
  cpl = run_job(job, bad_view, &harq);
  check(cpl.status == ST_BAD_PROFILE && cpl.cause == CAUSE_PROFILE_BAD && cpl.gen == 2, "slot: job on a bad copy");
  check(!harq.valid, "slot: bad-profile job touched the HARQ process");
  slot.release(bad_view.copy);

  // Pointer limit
  slot.write(SREG_EDGE_PTR, 2728);
  check(slot.write(SREG_EDGE_DATA, 1).error && slot.read(SREG_EDGE_DATA).error, "slot: EDGE_DATA at 2728");
  check(slot.read(SREG_EDGE_PTR).rdata == 2728, "slot: refused EDGE_DATA moved the pointer");
  slot.write(SREG_EDGE_PTR, 2727);
  check(!slot.write(SREG_EDGE_DATA, 1).error && slot.read(SREG_EDGE_PTR).rdata == 2728, "slot: last entry");
  group_end("slot");
}

// -----------------------------------------------------------------------------
// Rate recovery
// -----------------------------------------------------------------------------
void test_rate_recovery() {
  group_begin();
  Profile p = small_profile();
  std::vector<int8_t> cw(p.n * p.m);
  for (size_t i = 0; i < cw.size(); ++i) cw[i] = int8_t(i + 1);
  for (int rv = 0; rv < 4; ++rv) {
    std::vector<int8_t> tx = puncture(p, rv, cw);
    check(int(tx.size()) == tx_bit_count(p, rv), "rate: transmitted length");
    std::vector<int8_t> back = depuncture(p, rv, tx);
    bool ok = true;
    for (int v = 0; v < p.n; ++v)
      for (int i = 0; i < p.m; ++i) {
        const bool gone = v >= 6 && v < 6 + p.punct[rv];
        ok = ok && back[v * p.m + i] == (gone ? 0 : cw[v * p.m + i]);
      }
    check(ok, "rate: depuncture of RV " + std::to_string(rv));
  }

  std::vector<int8_t> buf = {5, 5, 5, 5, 5, 5};
  harq_combine(buf, {100, -128, -128, 127, -1, 0}, true);
  check(buf == std::vector<int8_t>({100, -127, -127, 127, -1, 0}), "rate: new data");
  harq_combine(buf, {100, -128, 1, 1, -127, 0}, false);
  check(buf == std::vector<int8_t>({127, -127, -126, 127, -127, 0}), "rate: combine saturates");
  std::vector<int8_t> neg = {-128};
  harq_combine(neg, {-128}, false);
  check(neg[0] == -127, "rate: -128 + -128");
  group_end("rate_recovery");
}

// -----------------------------------------------------------------------------
// Encoder and decoder
// -----------------------------------------------------------------------------
std::vector<uint8_t> random_bits(std::mt19937& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& b : bits) b = rng() & 1;
  return bits;
}

std::vector<int8_t> clean_llr(const std::vector<uint8_t>& bits, int magnitude) {
  std::vector<int8_t> llr(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) llr[i] = int8_t(bits[i] ? -magnitude : magnitude);
  return llr;
}

std::vector<int8_t> noisy_llr(std::mt19937& rng, const std::vector<uint8_t>& bits, double sigma, double scale) {
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int8_t> llr(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) {
    double y = (bits[i] ? -1.0 : 1.0) + noise(rng);
    double v = std::round(scale * 2.0 * y / (sigma * sigma));
    llr[i] = int8_t(std::max(-127.0, std::min(127.0, v)));
  }
  return llr;
}

void test_codec(const std::string& cases) {
  group_begin();
  std::vector<std::string> files = {"selftest_small"};
  DIR* dir = opendir(cases.c_str());
  while (dir) {
    dirent* ent = readdir(dir);
    if (!ent) break;
    std::string file = ent->d_name;
    if (file.size() > 5 && file.substr(file.size() - 5) == ".prof") files.push_back(cases + "/" + file);
  }
  if (dir) closedir(dir);
  std::sort(files.begin(), files.end());

  std::mt19937 rng(21);
  for (const std::string& file : files) {
    Profile p;
    try {
      p = file == "selftest_small" ? small_profile() : read_prof(file);
    } catch (const std::exception& error) {
      check(false, std::string("codec: ") + error.what());
      continue;
    }
    Derived d = validate(p);
    if (d.cause != PROF_OK || !p.encodable) continue;
    const std::string name = p.name;
    for (int rv = 0; rv < 4; ++rv) {
      std::vector<uint8_t> info = random_bits(rng, info_bit_count(p));
      std::vector<uint8_t> tx, cw;
      check(encode(p, d, info, rv, &tx, &cw), "codec: " + name + " not encodable");
      check(codeword_ok(p, d, cw), "codec: " + name + " codeword fails a row");
      check(std::equal(info.begin(), info.end(), cw.begin()), "codec: " + name + " not systematic");
      check(int(tx.size()) == tx_bit_count(p, rv), "codec: " + name + " transmitted length");

      // Unpunctured noise-free frames converge in the first iteration, and
      // punctured ones converge once the erasures are recovered.
      std::vector<int8_t> llr = depuncture(p, rv, clean_llr(tx, 40));
      DecodeResult res = decode(p, d, llr);
      const bool right = res.info_bits == info;
      const std::string where = "codec: " + name + " RV " + std::to_string(rv);
      if (p.punct[rv] == 0)
        check(res.status == ST_CONVERGED && res.iters == 1 && right,
              where + " noise-free decode " + status_name(res.status) + " in " + std::to_string(res.iters));
      check(res.status == ST_CONVERGED && right,
            where + " noise-free punctured decode " + status_name(res.status) + " in " + std::to_string(res.iters));
      std::printf("codec: %-16s RV %d P %3d: %s in %d iteration(s)\n", name.c_str(), rv, p.punct[rv],
                  status_name(res.status), res.iters);
    }
  }

  // Decisions of a converged frame satisfy every row
  Profile tc;
  bool have_testcode = true;
  try {
    tc = read_prof(cases + "/testcode.prof");
  } catch (const std::exception&) {
    have_testcode = false;
  }
  if (!have_testcode) {
    std::printf("codec: testcode.prof not found, noisy decodes use the small profile\n");
    tc = small_profile();
  }
  Derived td = validate(tc);
  check(td.cause == PROF_OK, "codec: noise test profile is bad");
  if (td.cause != PROF_OK) {
    group_end("codec");
    return;
  }
  for (double sigma : {0.5, 0.6, 0.7}) {
    int converged = 0, right = 0, frames = 40, iters = 0;
    for (int f = 0; f < frames; ++f) {
      std::vector<uint8_t> info = random_bits(rng, info_bit_count(tc)), tx, cw;
      encode(tc, td, info, 3, &tx, &cw);
      DecodeResult res = decode(tc, td, depuncture(tc, 3, noisy_llr(rng, tx, sigma, 4.0)));
      std::vector<uint8_t> dec_bits(size_t(tc.n) * tc.m);
      for (int v = 0; v < tc.n; ++v)
        for (int i = 0; i < tc.m; ++i) dec_bits[v * tc.m + i] = (res.decision[v] >> i) & 1;
      if (res.status == ST_CONVERGED) {
        ++converged;
        iters += res.iters;
        check(codeword_ok(tc, td, dec_bits), "codec: converged frame fails a row");
        check(res.iters >= 1 && res.iters <= tc.iter_limit, "codec: iteration count range");
      } else {
        check(res.iters == tc.iter_limit, "codec: failed frame iteration count");
      }
      right += res.info_bits == info;
    }
    std::printf("codec: %s sigma %.2f: %d/%d converged, %d/%d right, %.2f iterations on average\n", tc.name.c_str(),
                sigma, converged, frames, right, frames, converged ? double(iters) / converged : 0.0);
    if (sigma == 0.5) check(right >= frames * 9 / 10, "codec: fewer than 90% right at sigma 0.5");
  }
  group_end("codec");
}

// -----------------------------------------------------------------------------
// Decoder schedule details
// -----------------------------------------------------------------------------
void test_schedule() {
  group_begin();
  Profile p = small_profile();
  Derived d = validate(p);
  std::mt19937 rng(31);
  std::vector<uint8_t> info = random_bits(rng, info_bit_count(p)), tx, cw;
  encode(p, d, info, 3, &tx, &cw);
  std::vector<int8_t> llr = depuncture(p, 3, clean_llr(tx, 30));

  // Iteration 1 leaves out later siblings: the U of a layer-0 edge is the
  // channel message, one of a layer-1 edge combines one message.
  const EngineCfg cfg = engine_cfg(p);
  std::vector<TraceEdge> trace;
  std::vector<TraceRow> rows;
  std::vector<int> layer_counter;
  DecodeHooks hooks;
  hooks.edge = [&](const TraceEdge& t) { trace.push_back(t); };
  hooks.row = [&](const TraceRow& t) { rows.push_back(t); };
  hooks.layer_end = [&](int, int, int counter) { layer_counter.push_back(counter); };
  DecodeResult res = decode(p, d, llr, &hooks);
  check(res.status == ST_CONVERGED && res.iters == 1, "schedule: clean decode");
  check(int(trace.size()) == p.edges && int(rows.size()) == p.mrows, "schedule: trace length");
  check(layer_counter == std::vector<int>({3, 6}), "schedule: counter at layer ends");
  for (const TraceEdge& t : trace) {
    Msg channel = former(&llr[t.col * p.m], cfg);
    if (t.layer == 0) check(same(t.u, channel), "schedule: iteration 1 layer 0 U is not the channel message");
    if (t.layer == 1 && d.col_weight[t.col] == 2) {
      const int sib = edge_link(d.entry[t.edge]);
      const TraceEdge* s = nullptr;
      for (const TraceEdge& o : trace)
        if (o.edge == sib) s = &o;
      check(s && same(t.u, vn(channel, s->c2v, cfg)), "schedule: layer 1 U");
    }
    if (t.col == 11) check(same(t.u, channel), "schedule: weight-1 column U");
  }

  // A wrong symbol is corrected and the frame needs more than one iteration
  std::vector<int8_t> hit = llr;
  for (int i = 0; i < p.m; ++i) hit[0 * p.m + i] = int8_t(i == 0 ? -3 * hit[i] / 30 : hit[i] / 10);
  res = decode(p, d, hit);
  check(res.status == ST_CONVERGED && res.iters >= 2 && res.info_bits == info,
        std::string("schedule: one weak wrong symbol gives ") + status_name(res.status) + " after " +
            std::to_string(res.iters));

  // Garbage fails at the iteration limit and outputs its decisions
  std::vector<int8_t> junk(llr.size());
  int failed = 0;
  for (int trial = 0; trial < 20; ++trial) {
    for (auto& x : junk) x = int8_t(int(rng() % 255) - 127);
    res = decode(p, d, junk);
    if (res.status == ST_FAILED) {
      ++failed;
      check(res.iters == p.iter_limit, "schedule: failed iteration count");
      bool same_bits = true;
      for (int j = 0; j < d.k; ++j)
        for (int i = 0; i < p.m; ++i) same_bits = same_bits && res.info_bits[j * p.m + i] == ((res.decision[j] >> i) & 1);
      check(same_bits, "schedule: failed frame output is not its decisions");
    }
  }
  check(failed > 0, "schedule: random LLRs never failed");
  group_end("schedule");
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
void test_jobs(const std::string& cases) {
  group_begin();
  Profile p;
  try {
    p = read_prof(cases + "/testcode.prof");
  } catch (const std::exception&) {
    p = small_profile();
  }
  CopyView view;
  view.slot = 2, view.copy = 1, view.committed = true, view.gen = 7;
  view.prof = p;
  view.der = validate(p);
  check(view.der.cause == PROF_OK, "jobs: profile is bad");
  std::mt19937 rng(41);

  // Encode job
  std::vector<uint8_t> info = random_bits(rng, info_bit_count(p)), tx, cw;
  encode(p, view.der, info, 1, &tx, &cw);
  Job enc;
  enc.op = OP_ENCODE, enc.slot = 2, enc.rv = 1, enc.tag = 0xBEEF;
  enc.input = pack_bits(info);
  enc.length = int(enc.input.size());
  Completion c = run_job(enc, view, nullptr);
  check(c.status == ST_CONVERGED && c.cause == CAUSE_NONE && c.iters == 0 && c.gen == 7 && c.tag == 0xBEEF,
        "jobs: encode completion");
  check(c.out == pack_bits(tx) && c.out_bits == tx_bit_count(p, 1), "jobs: encode output");
  enc.length += 1;
  enc.input.push_back(0);
  c = run_job(enc, view, nullptr);
  check(c.status == ST_ABORTED && c.cause == CAUSE_LENGTH && c.iters == 0, "jobs: encode length");
  CopyView no_enc = view;
  no_enc.prof.encodable = false;
  c = run_job(enc, no_enc, nullptr);
  check(c.status == ST_BAD_PROFILE && c.cause == CAUSE_NOT_ENCODABLE, "jobs: not encodable");

  // Two halves of a codeword on one HARQ process
  encode(p, view.der, info, 0, &tx, &cw);
  std::vector<int8_t> full = clean_llr(cw, 40);
  std::vector<int8_t> half = clean_llr(cw, 20);
  HarqProc harq;
  Job dec;
  dec.op = OP_DECODE, dec.slot = 2, dec.rv = 3, dec.harq = 5, dec.new_data = true, dec.tag = 1;
  std::vector<int8_t> tx3 = puncture(p, 3, half);
  dec.input.assign(tx3.begin(), tx3.end());
  dec.length = int(dec.input.size());
  c = run_job(dec, view, &harq);
  check(c.status == ST_CONVERGED && !c.harq_erased && harq.valid && harq.slot == 2 && harq.gen == 7,
        "jobs: new data decode");
  check(c.out == pack_bits(info) && c.out_bits == info_bit_count(p), "jobs: decode output");
  dec.new_data = false;
  c = run_job(dec, view, &harq);
  check(c.status == ST_CONVERGED && !c.harq_erased && harq.llr == depuncture(p, 3, puncture(p, 3, full)),
        "jobs: retransmission combines");

  CopyView newer = view;
  newer.gen = 8;
  c = run_job(dec, newer, &harq);
  check(c.harq_erased && c.gen == 8 && harq.gen == 8 && harq.llr == depuncture(p, 3, tx3),
        "jobs: generation mismatch erases");
  Job other_slot = dec;
  other_slot.slot = 4;
  CopyView other_view = newer;
  other_view.slot = 4;
  c = run_job(other_slot, other_view, &harq);
  check(c.harq_erased && harq.slot == 4, "jobs: slot mismatch erases");
  HarqProc empty;
  c = run_job(dec, view, &empty);
  check(c.harq_erased, "jobs: invalid process erases");

  dec.length -= 1;
  HarqProc before = harq;
  c = run_job(dec, view, &harq);
  check(c.status == ST_ABORTED && c.cause == CAUSE_LENGTH && harq.llr == before.llr && harq.gen == before.gen,
        "jobs: decode length");
  dec.length += 1;
  dec.burst_mismatch = true;
  c = run_job(dec, view, &harq);
  check(c.status == ST_ABORTED && c.cause == CAUSE_LENGTH, "jobs: burst TLAST mismatch");
  dec.burst_mismatch = false;

  // Record and packet layouts
  Completion r;
  r.tag = 0x1234, r.status = ST_FAILED, r.iters = 63, r.gen = 0xA5, r.cause = CAUSE_NONE, r.harq_erased = true;
  r.op = OP_DECODE, r.slot = 6, r.out_bits = 70;
  r.out = std::vector<uint8_t>(9, 0xFF);
  auto rec = completion_record(r, 0xFEDC, 1);
  check(rec[0] == (0x1234u | 1u << 16 | 63u << 18 | 0xA5u << 24) && rec[1] == (1u << 4 | 6u << 6) &&
            rec[2] == 0xFEDC && rec[3] == 1,
        "jobs: completion record");
  auto beats = output_packet(r);
  check(beats.size() == 3 && beats[0] == (0x1234ull | 1ull << 16 | 63ull << 18 | 0xA5ull << 24 | 1ull << 36 |
                                          6ull << 37 | 70ull << 40) &&
            beats[1] == ~0ull && beats[2] == 0xFF,
        "jobs: output packet");
  Completion ab = aborted_job(dec, view, CAUSE_SW_ABORT);
  beats = output_packet(ab);
  check(beats.size() == 1 && beats[0] == (1ull | 2ull << 16 | 7ull << 24 | 4ull << 32 | 2ull << 37),
        "jobs: aborted packet");
  check(pad_to_beats(std::vector<uint8_t>(17, 1)).size() == 32, "jobs: beat padding");
  group_end("jobs");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  try {
    test_gf();
    test_former();
    test_vn();
    test_ecn();
    test_fb_row();
    test_profiles(cases);
    test_slot();
    test_rate_recovery();
    test_codec(cases);
    test_schedule();
    test_jobs(cases);
  } catch (const std::exception& error) {
    std::printf("FAIL model_selftest: exception %s\n", error.what());
    return 1;
  }
  if (g_failures) {
    std::printf("FAIL model_selftest: %d check(s) failed\n", g_failures);
    return 1;
  }
  std::printf("PASS model_selftest\n");
  return 0;
}
