// =============================================================================
// tb_gf_tables.cpp : GF tables against the reference model
// =============================================================================
#include <deque>

#include "Vtb_gf_tables.h"
#include "../common/spb_engine_tb.h"

namespace {

struct Field {
  int m;
  int poly;
  bool gf256;   // field the table is built for, which may differ from the degree
};

std::string test_name = "gf_tables";
tb::Rng rng;

int backpressure = 30;   // percent of cycles with lookup_rsp_ready low
int idle = 20;           // percent of cycles without a lookup request

// -----------------------------------------------------------------------------
// One build and a full sweep of lookups
// -----------------------------------------------------------------------------
void run_field(tb::Bench<Vtb_gf_tables>& bench, const Field& field, int* builds, int* lookups) {
  const int m = field.gf256 ? 8 : 6;
  const int q = 1 << m;
  const spb::Gf gf(m, field.poly);
  char what[96];
  std::snprintf(what, sizeof what, "GF(%d) poly 0x%03X", q, field.poly);

  // Build request, held until accepted
  bench->build_valid = 1;
  bench->build_gf256 = field.gf256;
  bench->build_poly = field.poly;
  bench->lookup_valid = 0;
  bench->lookup_rsp_ready = 1;
  for (;;) {
    bench.settle();
    const bool fire = bench->build_ready;
    bench.tick();
    if (fire) break;
  }
  bench->build_valid = 0;
  const uint64_t start = bench.cycle();

  for (;;) {
    bench.settle();
    if (bench->tables_valid) break;
    bench.tick();
  }
  const int build_cycles = int(bench.cycle() - start);
  if (build_cycles != q - 1)
    tb::fail(test_name, std::string(what) + ": build took " + std::to_string(build_cycles) + " cycles, expected " +
                        std::to_string(q - 1));
  if (bool(bench->tables_primitive) != gf.primitive())
    tb::fail(test_name, std::string(what) + ": primitive flag " + std::to_string(bench->tables_primitive) +
                        ", model says " + std::to_string(gf.primitive()));
  if (bool(bench->tables_gf256) != field.gf256) tb::fail(test_name, std::string(what) + ": field flag");
  ++*builds;
  if (!gf.primitive()) return;

  // Every symbol once in random order, zero included
  std::vector<int> order(q);
  for (int a = 0; a < q; ++a) order[a] = a;
  std::shuffle(order.begin(), order.end(), rng);
  std::deque<int> sent;
  size_t next = 0;
  int received = 0;
  bool offered = false;
  while (received < q) {
    if (!offered && next < order.size() && !tb::chance(rng, idle)) {
      bench->lookup_sym = order[next];
      offered = true;
    }
    bench->lookup_valid = offered;
    bench->lookup_rsp_ready = !tb::chance(rng, backpressure);
    bench.settle();

    if (bench->lookup_rsp_valid && bench->lookup_rsp_ready) {
      if (sent.empty()) tb::fail(test_name, std::string(what) + ": response without request");
      const int a = sent.front();
      sent.pop_front();
      const int expected = a == 0 ? 0 : gf.inv(uint8_t(a));
      if (int(bench->lookup_rsp_sym) != a || int(bench->lookup_rsp_inv) != expected) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: lookup of %d returned (%d, %d), expected (%d, %d)", what, a,
                      int(bench->lookup_rsp_sym), int(bench->lookup_rsp_inv), a, expected);
        tb::fail(test_name, text);
      }
      ++received;
      ++*lookups;
    }
    if (offered && bench->lookup_ready) {
      sent.push_back(order[next]);
      ++next;
      offered = false;
    }
    bench.tick();
  }
  bench->lookup_valid = 0;
}

}  // namespace

int main(int argc, char** argv) {
  rng.seed(tb::seed_arg(argc, argv));
  test_name = tb::plusarg_text(argc, argv, "test", "gf_tables");
  backpressure = int(tb::plusarg(argc, argv, "backpressure", backpressure));
  idle = int(tb::plusarg(argc, argv, "idle", idle));
  tb::check_polys(test_name);

  tb::Bench<Vtb_gf_tables> bench(argc, argv, test_name, 2000000);
  bench->build_valid = 0;
  bench->lookup_valid = 0;
  bench->lookup_rsp_ready = 1;
  bench.reset(4);

  std::vector<Field> fields;
  for (int poly : tb::kPolys64) fields.push_back({6, poly, false});
  for (int poly : tb::kPolys256) fields.push_back({8, poly, true});

  // Reducible or irreducible but not primitive, wrong degree, no x^0 term
  const std::vector<int> bad64 = {0x41, 0x49, 0x57, 0x6F, 0x42, 0x11D, 0x23};
  const std::vector<int> bad256 = {0x101, 0x11B, 0x13F, 0x1E5, 0x11C, 0x43, 0x0FF};
  for (int poly : bad64) fields.push_back({6, poly, false});
  for (int poly : bad256) fields.push_back({8, poly, true});

  // Every primitive polynomial of GF(64) from the model
  int primitive64 = 0;
  for (int poly = 0x41; poly < 0x80; poly += 2) {
    if (spb::Gf(6, poly).primitive()) {
      fields.push_back({6, poly, false});
      ++primitive64;
    }
  }
  if (primitive64 != 6) tb::fail(test_name, "model finds " + std::to_string(primitive64) + " primitive GF(64) polynomials");

  // Every primitive polynomial of GF(256) from the model
  int primitive256 = 0;
  for (int poly = 0x101; poly < 0x200; poly += 2) {
    if (spb::Gf(8, poly).primitive()) {
      fields.push_back({8, poly, true});
      ++primitive256;
    }
  }
  if (primitive256 != 16)
    tb::fail(test_name, "model finds " + std::to_string(primitive256) + " primitive GF(256) polynomials");

  // Both fields interleaved in random order
  std::shuffle(fields.begin(), fields.end(), rng);
  int builds = 0;
  int lookups = 0;
  int nonprimitive = 0;
  for (const Field& field : fields) {
    if (!spb::Gf(field.gf256 ? 8 : 6, field.poly).primitive()) ++nonprimitive;
    run_field(bench, field, &builds, &lookups);
  }
  if (nonprimitive < int(bad64.size() + bad256.size()))
    tb::fail(test_name, "a polynomial meant to be non-primitive is primitive in the model");

  std::printf("gf_tables: %d builds (%d non-primitive), %d lookups, %llu cycles\n", builds, nonprimitive, lookups,
              (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
