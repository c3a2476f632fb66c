#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  const char* name;
  void (*body)(Env&);
  uint64_t budget;
};

const std::vector<TestCase>& test_cases();

// drains the block and compares the end state with the model
void finish(Env& env);

}  // namespace tb
