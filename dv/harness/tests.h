// =============================================================================
// tests.h : test registry
// =============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <string>

#include "bench.h"

namespace tb {

using TestBody = void (*)(Bench&);

struct TestEntry {
  TestBody body = nullptr;
  uint64_t budget = 0;    // cycles
};

std::map<std::string, TestEntry>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body, uint64_t budget) { test_registry()[name] = {body, budget}; }
};

}  // namespace tb

#define SPB_TEST(name, budget)                                                  \
  static void test_##name(tb::Bench& bench);                                    \
  static tb::TestRegistrar registrar_##name(#name, test_##name, (budget));      \
  static void test_##name(tb::Bench& bench)
