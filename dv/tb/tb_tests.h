#pragma once

#include <cstdint>
#include <initializer_list>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  const char* name;
  void (*body)(Env&);
  uint64_t budget;
};

const std::vector<TestCase>& test_cases();

// test files beside tb_tests.cpp add their cases at static initialisation:
//   static const TestRegistrar reg{{"name", body, budget}, ...};
struct TestRegistrar {
  TestRegistrar(std::initializer_list<TestCase> cases);
};

// drains the block and compares the end state with the model
void finish(Env& env);

}  // namespace tb
