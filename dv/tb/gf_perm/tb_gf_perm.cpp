// =============================================================================
// tb_gf_perm.cpp : GF permutation against the reference model
// =============================================================================
#include <deque>

#include "Vtb_gf_perm.h"
#include "../common/spb_engine_tb.h"

namespace {

struct Request {
  spb::Msg msg;
  int m = 6;
  int poly = 0x43;
  uint8_t coef = 1;      // edge coefficient
  bool divide = false;
  uint8_t factor = 1;    // what the port receives: coef or its inverse
  uint64_t tag = 0;
  spb::Msg expected;
};

struct Options {
  int m            = 0;      // 0 for both fields
  int messages     = 4000;
  int backpressure = 0;
  int idle         = 0;
  bool exhaustive  = true;
};

std::string test_name;
tb::Rng rng;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
Request make_request(const spb::Msg& msg, int m, int poly, uint8_t coef, bool divide) {
  const spb::Gf gf(m, poly);
  Request request;
  request.msg = msg;
  request.m = m;
  request.poly = poly;
  request.coef = coef;
  request.divide = divide;
  request.factor = divide ? gf.inv(coef) : coef;
  request.tag = rng();
  request.expected = spb::permute(msg, coef, gf, divide);
  return request;
}

int draw_poly(int m) {
  const std::vector<int>& polys = m == 8 ? tb::kPolys256 : tb::kPolys64;
  return polys[rng() % polys.size()];
}

// Every symbol against every coefficient, one field polynomial
void exhaustive(std::deque<Request>& requests, int m, int poly) {
  const int q = 1 << m;
  for (int coef = 1; coef < q; ++coef) {
    for (int base = 0; base < q; base += tb::kNmMax) {
      spb::Msg msg;
      msg.e.resize(tb::kNmMax);
      for (int k = 0; k < tb::kNmMax; ++k) {
        msg.e[k].sym = uint8_t(base + k);
        msg.e[k].cost = uint8_t(rng() % 128);
      }
      msg.comp = uint8_t(rng() % 128);
      requests.push_back(make_request(msg, m, poly, uint8_t(coef), (coef + base / tb::kNmMax) % 2 == 1));
    }
  }
}

Request random_request(const Options& options) {
  const int m = options.m ? options.m : (tb::chance(rng, 50) ? 6 : 8);
  const int nm = tb::pick(rng, tb::kNmMin, tb::kNmMax);
  const spb::Msg msg = tb::random_msg(rng, m, nm, tb::random_style(rng));
  const uint8_t coef = uint8_t(tb::pick(rng, 1, (1 << m) - 1));
  return make_request(msg, m, draw_poly(m), coef, tb::chance(rng, 50));
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
struct Stats {
  uint64_t first_accept = 0;
  uint64_t last_accept = 0;
  uint64_t first_output = 0;
  int accepted = 0;
  int checked = 0;
};

Stats run(tb::Bench<Vtb_gf_perm>& bench, std::deque<Request> requests, const Options& options) {
  Stats stats;
  std::deque<Request> expected;
  bool driving = false;
  Request current;
  const size_t total = requests.size();
  uint64_t quiet = 0;

  while (stats.checked < int(total)) {
    if (!driving && !requests.empty() && !tb::chance(rng, options.idle)) {
      current = requests.front();
      requests.pop_front();
      driving = true;
      tb::pack_msg(current.msg, bench->in_msg.data(), rng);
      bench->in_coef = current.factor;
      bench->in_gf256 = current.m == 8;
      bench->in_poly = uint16_t(current.poly);
      bench->in_tag = current.tag;
    }
    bench->in_valid = driving;
    bench->out_ready = !tb::chance(rng, options.backpressure);
    bench.settle();

    const bool in_fire = bench->in_valid && bench->in_ready;
    const bool out_fire = bench->out_valid && bench->out_ready;

    if (out_fire) {
      if (expected.empty()) tb::fail(test_name, "output without a request");
      const Request& request = expected.front();
      const spb::Msg seen = tb::unpack_msg(bench->out_msg.data(), int(request.msg.e.size()));
      if (!tb::msg_equal(seen, request.expected) || bench->out_tag != request.tag) {
        std::printf("message %d, GF(%d) poly 0x%x, coef %d, %s\n", stats.checked, 1 << request.m, request.poly,
                    request.coef, request.divide ? "divide" : "multiply");
        std::printf("  in       %s\n", tb::msg_text(request.msg).c_str());
        std::printf("  expected %s\n", tb::msg_text(request.expected).c_str());
        std::printf("  seen     %s\n", tb::msg_text(seen).c_str());
        tb::fail(test_name, "output mismatch at message " + std::to_string(stats.checked));
      }
      if (stats.checked == 0) stats.first_output = bench.cycle();
      expected.pop_front();
      ++stats.checked;
      quiet = 0;
    } else if (++quiet > 1000) {
      tb::fail(test_name, "no output for 1000 cycles");
    }

    if (in_fire) {
      if (stats.accepted == 0) stats.first_accept = bench.cycle();
      stats.last_accept = bench.cycle();
      ++stats.accepted;
      expected.push_back(current);
      driving = false;
    }
    bench.tick();
  }
  return stats;
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "gf_perm");
  rng.seed(tb::seed_arg(argc, argv));
  tb::check_polys(test_name);

  Options options;
  options.m = int(tb::plusarg(argc, argv, "m", 0));
  options.messages = int(tb::plusarg(argc, argv, "messages", 4000));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", 0));
  options.idle = int(tb::plusarg(argc, argv, "idle", 0));
  options.exhaustive = tb::plusarg(argc, argv, "exhaustive", 1) != 0;
  if (options.m != 0 && options.m != 6 && options.m != 8) tb::fail(test_name, "m must be 6 or 8");

  tb::Bench<Vtb_gf_perm> bench(argc, argv, test_name, 5000000);
  bench->in_valid = 0;
  bench->out_ready = 0;
  bench.reset(5);

  // Throughput without backpressure
  {
    Options plain = options;
    plain.backpressure = 0;
    plain.idle = 0;
    std::deque<Request> requests;
    const int count = 64;
    for (int i = 0; i < count; ++i) requests.push_back(random_request(plain));
    const Stats stats = run(bench, requests, plain);
    const uint64_t span = stats.last_accept - stats.first_accept;
    std::printf("GF permutation: %d messages accepted in %llu cycles, latency %llu cycles\n", count,
                (unsigned long long)(span + 1), (unsigned long long)(stats.first_output - stats.first_accept));
    if (span + 1 != uint64_t(count)) tb::fail(test_name, "not one message per cycle");
  }

  std::deque<Request> requests;
  if (options.exhaustive) {
    if (options.m != 8)
      for (int poly : tb::kPolys64) exhaustive(requests, 6, poly);
    if (options.m != 6)
      for (int poly : tb::kPolys256) exhaustive(requests, 8, poly);
  }
  for (int i = 0; i < options.messages; ++i) requests.push_back(random_request(options));
  std::shuffle(requests.begin(), requests.end(), rng);

  const Stats stats = run(bench, requests, options);
  std::printf("%d messages checked in %llu cycles\n", stats.checked, (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
