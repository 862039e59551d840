// =============================================================================
// model_cli.cpp : command line access to the reference model
// =============================================================================
// Usage: model_cli validate|image <prof> | encode <prof> <rv> <seed> | decode <prof> <llr file> [rv] [trace]
//        | gf <m> <poly> | prim <m> | former <m> <nm> <offset> <llr>... ; bits print as 0/1 strings, bit 0 first.
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "spb_model.h"

using namespace spb;

namespace {

std::string bit_string(const std::vector<uint8_t>& bits) {
  std::string s;
  for (uint8_t b : bits) s += char('0' + (b & 1));
  return s;
}

void print_msg(const char* label, const Msg& msg) {
  std::printf("%s", label);
  for (const Entry& e : msg.e) std::printf(" %d:%d", e.sym, e.cost);
  std::printf(" comp %d\n", msg.comp);
}

Derived good_profile(const Profile& prof) {
  Derived der = validate(prof);
  if (der.cause != PROF_OK)
    throw std::runtime_error(prof.name + ": profile is bad (" + prof_cause_name(der.cause) + ")");
  return der;
}

int cmd_validate(const std::string& path) {
  Profile prof = read_prof(path);
  Derived der = validate(prof);
  std::printf("cause %d %s\nlayers %d\nk %d\npivots %d\n", der.cause, prof_cause_name(der.cause), der.layers, der.k,
              der.pivots_ok ? 1 : 0);
  return 0;
}

int cmd_image(const std::string& path) {
  Profile prof = read_prof(path);
  Derived der = good_profile(prof);
  for (int w = 0; w < kEtabDepth; ++w) {
    std::printf("%03d ", w);
    for (int i = 7; i >= 0; --i) std::printf("%08x", der.image[w][i]);
    std::printf("\n");
  }
  return 0;
}

int cmd_encode(const std::string& path, int rv, unsigned seed) {
  Profile prof = read_prof(path);
  Derived der = good_profile(prof);
  std::mt19937 rng(seed);
  std::vector<uint8_t> info(info_bit_count(prof));
  for (auto& b : info) b = rng() & 1;
  std::vector<uint8_t> tx, cw;
  if (!encode(prof, der, info, rv, &tx, &cw)) {
    std::printf("not_encodable\n");
    return 1;
  }
  std::printf("info %s\ncodeword %s\ntx %s\n", bit_string(info).c_str(), bit_string(cw).c_str(),
              bit_string(tx).c_str());
  return 0;
}

int cmd_decode(const std::string& path, const std::string& llr_path, int rv, bool trace) {
  Profile prof = read_prof(path);
  Derived der = good_profile(prof);
  std::ifstream in(llr_path);
  if (!in) throw std::runtime_error(llr_path + ": cannot open");
  std::vector<int8_t> llr;
  for (long v; in >> v;) {
    if (v < -128 || v > 127) throw std::runtime_error(llr_path + ": LLR out of range");
    llr.push_back(int8_t(v));
  }
  if (!in.eof()) throw std::runtime_error(llr_path + ": unparsed text");
  if (int(llr.size()) != prof.n * prof.m) {
    if (rv < 0) throw std::runtime_error(llr_path + ": N.m LLRs expected, or give the RV");
    llr = depuncture(prof, rv, llr);
  }
  DecodeHooks hooks;
  if (trace) {
    hooks.edge = [](const TraceEdge& t) {
      std::printf("edge iter %d layer %d row %d edge %d col %d dec %d\n", t.iter, t.layer, t.row, t.edge, t.col,
                  t.decision);
      print_msg("  u", t.u);
      print_msg("  c2v", t.c2v);
    };
    hooks.row = [](const TraceRow& t) {
      std::printf("row iter %d layer %d row %d sat %d unch %d counter %d\n", t.iter, t.layer, t.row, t.satisfied,
                  t.unchanged, t.counter);
    };
  }
  DecodeResult res = decode(prof, der, llr, trace ? &hooks : nullptr);
  std::printf("status %s\niters %d\ninfo %s\n", status_name(res.status), res.iters, bit_string(res.info_bits).c_str());
  return 0;
}

int cmd_gf(int m, int poly) {
  Gf gf(m, poly);
  std::printf("primitive %d\n", gf.primitive() ? 1 : 0);
  for (int a = 0; a < gf.q(); ++a) {
    std::printf("mul %d", a);
    for (int b = 0; b < gf.q(); ++b) std::printf(" %d", gf.mul(uint8_t(a), uint8_t(b)));
    std::printf("\n");
  }
  std::printf("inv 0");
  for (int a = 1; a < gf.q(); ++a) std::printf(" %d", gf.inv(uint8_t(a)));
  std::printf("\n");
  return 0;
}

int cmd_prim(int m) {
  for (int poly = 1 << m; poly < 2 << m; ++poly)
    if (Gf(m, poly).primitive()) std::printf("0x%X\n", poly);
  return 0;
}

int cmd_former(int argc, char** argv) {
  EngineCfg cfg;
  cfg.m = std::atoi(argv[2]);
  cfg.nm = std::atoi(argv[3]);
  cfg.budget = 2 * cfg.nm;
  cfg.offset = std::atoi(argv[4]);
  if (argc != 5 + cfg.m) throw std::runtime_error("former: m LLRs expected");
  int8_t llr[8] = {0};
  for (int i = 0; i < cfg.m; ++i) llr[i] = int8_t(std::atoi(argv[5 + i]));
  print_msg("msg", former(llr, cfg));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  try {
    const std::string cmd = argc > 1 ? argv[1] : "";
    if (cmd == "validate" && argc == 3) return cmd_validate(argv[2]);
    if (cmd == "image" && argc == 3) return cmd_image(argv[2]);
    if (cmd == "encode" && argc == 5) return cmd_encode(argv[2], std::atoi(argv[3]), unsigned(std::atol(argv[4])));
    if (cmd == "decode" && argc >= 4 && argc <= 6) {
      int rv = argc >= 5 ? std::atoi(argv[4]) : -1;
      bool trace = argc == 6 && std::string(argv[5]) == "trace";
      return cmd_decode(argv[2], argv[3], rv, trace);
    }
    if (cmd == "gf" && argc == 4) return cmd_gf(std::atoi(argv[2]), int(std::strtol(argv[3], nullptr, 0)));
    if (cmd == "prim" && argc == 3) return cmd_prim(std::atoi(argv[2]));
    if (cmd == "former" && argc >= 5) return cmd_former(argc, argv);
    std::fprintf(stderr, "usage: model_cli validate|image <prof> | encode <prof> <rv> <seed> | "
                         "decode <prof> <llr file> [rv] [trace] | gf <m> <poly> | prim <m> | former <m> <nm> <offset> <llr>...\n");
    return 2;
  } catch (const std::exception& error) {
    std::fprintf(stderr, "error: %s\n", error.what());
    return 1;
  }
}
