// =============================================================================
// spb_alg.cpp : elementary operations of the reference model
// =============================================================================
#include "spb_alg.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

namespace spb {

namespace {

constexpr int kCostMax = 127;

int sat(int x) { return x > kCostMax ? kCostMax : x; }

int degree(int poly) {
  int d = -1;
  for (int i = 0; i < 31; ++i)
    if ((poly >> i) & 1) d = i;
  return d;
}

// -----------------------------------------------------------------------------
// Sorter of the elementary check step
// -----------------------------------------------------------------------------
struct Cand {
  int cost;
  int i;
  int p;
};

class Sorter {
 public:
  void load(const std::vector<int>& a_cost, int b0) {
    list_.clear();
    for (size_t i = 0; i < a_cost.size(); ++i) list_.push_back({a_cost[i] + b0, int(i), 0});
  }

  Cand pop() {
    Cand head = list_.front();
    list_.erase(list_.begin());
    return head;
  }

  // Goes behind every element of equal or lower cost
  void push(const Cand& c) {
    auto at = list_.begin();
    while (at != list_.end() && at->cost <= c.cost) ++at;
    list_.insert(at, c);
  }

  bool empty() const { return list_.empty(); }
  const Cand& head() const { return list_.front(); }

 private:
  std::vector<Cand> list_;
};

}  // namespace

// -----------------------------------------------------------------------------
// Message check
// -----------------------------------------------------------------------------
bool msg_valid(const Msg& msg, const EngineCfg& cfg, std::string* why) {
  auto fail = [&](const std::string& text) {
    if (why) *why = text;
    return false;
  };
  const int q = 1 << cfg.m;
  if (int(msg.e.size()) != cfg.nm)
    return fail("entry count " + std::to_string(msg.e.size()) + " != n_m " + std::to_string(cfg.nm));
  if (msg.comp > kCostMax) return fail("compensation above 127");
  std::vector<bool> seen(256, false);
  for (int k = 0; k < cfg.nm; ++k) {
    const Entry& en = msg.e[k];
    if (en.sym >= q) return fail("entry " + std::to_string(k) + " symbol " + std::to_string(en.sym) + " >= q");
    if (seen[en.sym]) return fail("entry " + std::to_string(k) + " repeats symbol " + std::to_string(en.sym));
    seen[en.sym] = true;
    if (en.cost > kCostMax) return fail("entry " + std::to_string(k) + " cost above 127");
    if (k > 0 && en.cost < msg.e[k - 1].cost) return fail("entry " + std::to_string(k) + " cost decreases");
  }
  if (cfg.nm > 0 && msg.comp < msg.e[cfg.nm - 1].cost) return fail("compensation below last cost");
  if (why) why->clear();
  return true;
}

// -----------------------------------------------------------------------------
// Galois field
// -----------------------------------------------------------------------------
Gf::Gf(int m, int poly) : m_(m), poly_(poly) {
  if (m < 1 || m > 8) throw std::invalid_argument("Gf: m must be 1 to 8");
  const int q = 1 << m;
  log_.assign(q, 0);
  exp_.assign(2 * (q - 1), 0);

  // Order of x modulo poly
  int order = 0;
  if (degree(poly) == m && (poly & 1)) {
    int x = 1;
    for (int i = 1; i <= q - 1; ++i) {
      x <<= 1;
      if (x & q) x ^= poly;
      if (x == 1) {
        order = i;
        break;
      }
    }
  }
  primitive_ = order == q - 1;
  if (!primitive_) return;

  int x = 1;
  for (int i = 0; i < q - 1; ++i) {
    exp_[i] = uint8_t(x);
    exp_[i + q - 1] = uint8_t(x);
    log_[x] = uint8_t(i);
    x <<= 1;
    if (x & q) x ^= poly;
  }
}

bool Gf::primitive() const { return primitive_; }

uint8_t Gf::mul(uint8_t a, uint8_t b) const {
  if (a == 0 || b == 0) return 0;
  if (primitive_) return exp_[log_[a] + log_[b]];

  // Shift-and-add for a polynomial without tables
  const int q = 1 << m_;
  int product = 0;
  int x = a;
  for (int i = 0; i < m_; ++i) {
    if ((b >> i) & 1) product ^= x;
    x <<= 1;
    if (x & q) x ^= poly_;
  }
  return uint8_t(product & (q - 1));
}

uint8_t Gf::inv(uint8_t a) const {
  if (a == 0) throw std::invalid_argument("Gf::inv of zero");
  const int q = 1 << m_;
  if (primitive_) return exp_[(q - 1 - log_[a]) % (q - 1)];
  for (int c = 1; c < q; ++c)
    if (mul(a, uint8_t(c)) == 1) return uint8_t(c);
  throw std::invalid_argument("Gf::inv: no inverse");
}

// -----------------------------------------------------------------------------
// Symbol former
// -----------------------------------------------------------------------------
Msg former(const int8_t* llr, const EngineCfg& cfg) {
  const int m = cfg.m;
  const int half_bits = m / 2;
  const int half_size = 1 << half_bits;

  int mag[8];
  int hard[8];
  for (int i = 0; i < m; ++i) {
    int v = llr[i] == -128 ? -127 : llr[i];
    hard[i] = v < 0 ? 1 : 0;
    mag[i] = std::abs(v);
  }

  // Half lists by cost, then value
  auto half_list = [&](int base, std::vector<int>& value, std::vector<int>& cost) {
    std::vector<std::pair<int, int>> list;
    for (int val = 0; val < half_size; ++val) {
      int c = 0;
      for (int b = 0; b < half_bits; ++b)
        if (((val >> b) & 1) != hard[base + b]) c += mag[base + b];
      list.push_back({c, val});
    }
    std::sort(list.begin(), list.end());
    value.clear();
    cost.clear();
    for (auto& item : list) {
      cost.push_back(item.first);
      value.push_back(item.second);
    }
  };
  std::vector<int> low_val, low_cost, high_val, high_cost;
  half_list(0, low_val, low_cost);
  half_list(half_bits, high_val, high_cost);

  Sorter sorter;
  sorter.load(low_cost, high_cost[0]);
  Msg out;
  out.e.resize(cfg.nm);
  for (int k = 0; k <= cfg.nm; ++k) {
    Cand c = sorter.pop();
    if (k < cfg.nm) {
      out.e[k].sym = uint8_t(low_val[c.i] | (high_val[c.p] << half_bits));
      out.e[k].cost = uint8_t(sat(c.cost));
    } else {
      out.comp = uint8_t(sat(c.cost + cfg.offset));
    }
    if (c.p + 1 < half_size) sorter.push({low_cost[c.i] + high_cost[c.p + 1], c.i, c.p + 1});
  }
  return out;
}

// -----------------------------------------------------------------------------
// Variable node step
// -----------------------------------------------------------------------------
namespace {

struct VnCand {
  int sym;
  int cost;
};

std::vector<VnCand> vn_sorted(const Msg& a, const Msg& b) {
  int b_cost[256];
  bool in_a[256];
  for (int s = 0; s < 256; ++s) {
    b_cost[s] = -1;
    in_a[s] = false;
  }
  for (const Entry& en : b.e) b_cost[en.sym] = en.cost;
  for (const Entry& en : a.e) in_a[en.sym] = true;

  std::vector<VnCand> cand;
  for (const Entry& en : a.e) {
    int other = b_cost[en.sym] >= 0 ? b_cost[en.sym] : b.comp;
    cand.push_back({en.sym, en.cost + other});
  }
  for (const Entry& en : b.e)
    if (!in_a[en.sym]) cand.push_back({en.sym, a.comp + en.cost});

  std::stable_sort(cand.begin(), cand.end(),
                   [](const VnCand& x, const VnCand& y) { return x.cost < y.cost; });
  return cand;
}

}  // namespace

Msg vn(const Msg& a, const Msg& b, const EngineCfg& cfg) {
  std::vector<VnCand> cand = vn_sorted(a, b);
  if (int(cand.size()) < cfg.nm) throw std::invalid_argument("vn: fewer candidates than n_m");
  const int t_min = cand[0].cost;
  Msg out;
  out.e.resize(cfg.nm);
  for (int k = 0; k < cfg.nm; ++k) {
    out.e[k].sym = uint8_t(cand[k].sym);
    out.e[k].cost = uint8_t(sat(cand[k].cost - t_min));
  }
  int next = int(cand.size()) > cfg.nm ? cand[cfg.nm].cost : a.comp + b.comp;
  out.comp = uint8_t(sat(next - t_min + cfg.offset));
  return out;
}

uint8_t decide(const Msg& u, const Msg& c, const EngineCfg& cfg) {
  (void)cfg;
  std::vector<VnCand> cand = vn_sorted(u, c);
  return uint8_t(cand[0].sym);
}

// -----------------------------------------------------------------------------
// Elementary check step
// -----------------------------------------------------------------------------
Msg ecn(const Msg& a, const Msg& b, const EngineCfg& cfg, int* pops) {
  const int nm = cfg.nm;
  const int q = 1 << cfg.m;
  if (int(a.e.size()) != nm || int(b.e.size()) != nm) throw std::invalid_argument("ecn: operand size");

  std::vector<int> a_cost(nm);
  for (int i = 0; i < nm; ++i) a_cost[i] = a.e[i].cost;
  Sorter sorter;
  sorter.load(a_cost, b.e[0].cost);

  Msg out;
  bool used[256] = {false};
  int count = 0;
  int last_cost = 0;
  while (int(out.e.size()) < nm && count < cfg.budget) {
    Cand c = sorter.pop();
    ++count;
    uint8_t sym = uint8_t(a.e[c.i].sym ^ b.e[c.p].sym);
    if (!used[sym]) {
      used[sym] = true;
      out.e.push_back({sym, uint8_t(sat(c.cost))});
      last_cost = c.cost;
    }
    if (c.p + 1 < nm) sorter.push({a.e[c.i].cost + b.e[c.p + 1].cost, c.i, c.p + 1});
  }
  if (pops) *pops = count;

  // Bound on every unlisted symbol: unpopped candidates, or pairs with an
  // unlisted input symbol
  int bound = sorter.head().cost;
  bound = std::min(bound, int(a.e[0].cost) + int(b.comp));
  bound = std::min(bound, int(a.comp) + int(b.e[0].cost));
  out.comp = uint8_t(sat(std::max(bound, last_cost) + cfg.offset));

  for (int s = 0; s < q && int(out.e.size()) < nm; ++s) {
    if (used[s]) continue;
    used[s] = true;
    out.e.push_back({uint8_t(s), out.comp});
  }
  return out;
}

// -----------------------------------------------------------------------------
// Permutation and row
// -----------------------------------------------------------------------------
Msg permute(const Msg& msg, uint8_t coef, const Gf& gf, bool divide) {
  const uint8_t factor = divide ? gf.inv(coef) : coef;
  Msg out = msg;
  for (Entry& en : out.e) en.sym = gf.mul(en.sym, factor);
  return out;
}

std::vector<Msg> fb_row(const std::vector<Msg>& in, const EngineCfg& cfg) {
  const int dc = int(in.size());
  if (dc < 2) throw std::invalid_argument("fb_row: degree below 2");
  if (dc == 2) return {in[1], in[0]};

  std::vector<Msg> fwd(dc), bwd(dc), out(dc);
  fwd[0] = in[0];
  for (int k = 1; k <= dc - 2; ++k) fwd[k] = ecn(fwd[k - 1], in[k], cfg);
  bwd[dc - 1] = in[dc - 1];
  for (int k = dc - 2; k >= 1; --k) bwd[k] = ecn(in[k], bwd[k + 1], cfg);

  out[0] = bwd[1];
  out[dc - 1] = fwd[dc - 2];
  for (int k = 1; k <= dc - 2; ++k) out[k] = ecn(fwd[k - 1], bwd[k + 1], cfg);
  return out;
}

}  // namespace spb
