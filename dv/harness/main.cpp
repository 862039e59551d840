// =============================================================================
// main.cpp : top-level test runner
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <map>
#include <string>

#include "bench.h"
#include "env.h"
#include "h_check.h"
#include "tests.h"

namespace tb {

std::map<std::string, TestEntry>& test_registry() {
  static std::map<std::string, TestEntry> registry;
  return registry;
}

}  // namespace tb

namespace {

constexpr const char* kBuild = kOffload ? "offload" : "inline";

int usage(const char* self) {
  std::printf("usage: %s --test <name> --seed <n> [--<option> <value>]...\ntests of the %s build:\n", self, kBuild);
  for (const auto& entry : tb::test_registry()) std::printf("  %s\n", entry.first.c_str());
  return 2;
}

// A test list name may carry the build as a suffix (reg_rw_inline)
std::string base_name(const std::string& name) {
  const std::string suffix = std::string("_") + kBuild;
  if (name.size() > suffix.size() && name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0)
    return name.substr(0, name.size() - suffix.size());
  return name;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  bool have_seed = false;
  std::map<std::string, std::string> options;

  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+verilator+", 0) == 0) continue;
    if (arg.rfind("--", 0) != 0 || i + 1 >= argc) {
      std::printf("FAIL %s: bad argument '%s'\n", test.empty() ? "harness" : test.c_str(), arg.c_str());
      return usage(argv[0]);
    }
    const std::string value = argv[++i];
    if (arg == "--test") {
      test = value;
    } else if (arg == "--seed") {
      char* end = nullptr;
      seed = std::strtoull(value.c_str(), &end, 0);
      if (*end) {
        std::printf("FAIL %s: bad seed '%s'\n", test.c_str(), value.c_str());
        return 2;
      }
      have_seed = true;
    } else {
      options[arg.substr(2)] = value;
    }
  }
  if (test.empty() || !have_seed) {
    std::printf("FAIL harness: --test and --seed are required\n");
    return usage(argv[0]);
  }

  auto& registry = tb::test_registry();
  auto it = registry.find(base_name(test));
  if (it == registry.end()) {
    std::printf("FAIL %s: no such test in the %s build\n", test.c_str(), kBuild);
    return usage(argv[0]);
  }
  if (options.count("cases")) tb::cases_dir = options["cases"];

  std::printf("test %s, %s build, seed %llu, budget %llu cycles\n", test.c_str(), kBuild, (unsigned long long)seed,
              (unsigned long long)it->second.budget);
  std::fflush(stdout);

  uint64_t cycles = 0;
  std::string summary;
  try {
    tb::Bench bench(test, seed, options);
    bench.set_budget(it->second.budget);
    try {
      it->second.body(bench);
      tb::h_check_run(test);
    } catch (const tb::TestFailure& error) {
      std::printf("FAIL %s: %s (cycle %llu)\n", test.c_str(), error.what(), (unsigned long long)bench.cycle());
      return 1;
    } catch (const std::exception& error) {
      std::printf("FAIL %s: exception: %s (cycle %llu)\n", test.c_str(), error.what(),
                  (unsigned long long)bench.cycle());
      return 1;
    }
    cycles = bench.cycle();
    summary = bench.summary();
  } catch (const std::exception& error) {
    std::printf("FAIL %s: %s\n", test.c_str(), error.what());
    return 1;
  }
  std::printf("PASS %s (%llu cycles)%s%s\n", test.c_str(), (unsigned long long)cycles, summary.empty() ? "" : ": ",
              summary.c_str());
  return 0;
}
