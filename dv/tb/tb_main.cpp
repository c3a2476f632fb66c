#include <cstdio>
#include <cstdlib>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vkc_alpm.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "verilated.h"

// a fatal error inside the model ends the running test instead of the process
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
  (void)hier;
  Verilated::threadContextp()->gotError(true);
  throw tb::TestFail(tb::format("verilator fatal at %s:%d: %s", filename ? filename : "", linenum, msg ? msg : ""));
}

namespace {

std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  const std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  }
  return fallback;
}

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, ','))
    if (!part.empty()) parts.push_back(part);
  return parts;
}

}  // namespace

int main(int argc, char** argv) {
  const std::string test_arg = plusarg(argc, argv, "test", "");
  const uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  if (test_arg.empty()) {
    std::printf("usage: %s +test=NAME[,NAME...]|all +seed=N [+verbose=1] [+first_fail=1]\ntests:", argv[0]);
    for (const auto& t : tb::test_cases()) std::printf(" %s", t.name);
    std::printf("\n0 passed, 1 failed\n");
    return 2;
  }

  std::vector<std::string> names;
  if (test_arg == "all") {
    for (const auto& t : tb::test_cases()) names.push_back(t.name);
  } else {
    names = split(test_arg);
  }

  int passed = 0, failed = 0;
  for (const auto& name : names) {
    const tb::TestCase* test = nullptr;
    for (const auto& t : tb::test_cases())
      if (name == t.name) test = &t;
    if (!test) {
      std::printf("FAIL %s seed=%llu: no such test\n", name.c_str(), (unsigned long long)seed);
      ++failed;
      continue;
    }

    // random initial state; +verilator+ options on the command line take precedence
    auto context = std::make_unique<VerilatedContext>();
    context->fatalOnError(false);
    context->randReset(2);
    context->randSeed(static_cast<int>(tb::mix_seed(seed, tb::name_hash(name)) & 0x7fffffff));
    context->commandArgs(argc, argv);

    std::string failure;
    uint64_t cycles = 0;
    try {
      tb::Env env(context.get(), tb::mix_seed(seed, tb::name_hash(name)));
      env.set_cycle_budget(test->budget);
      env.verbose = plusarg(argc, argv, "verbose", "0") != "0";
      try {
        test->body(env);
        tb::finish(env);
        if (context->gotError()) failure = "assertion failed in the RTL in the last cycle";
      } catch (const tb::TestFail& e) {
        failure = e.what();
      } catch (const std::exception& e) {
        failure = std::string("exception: ") + e.what();
      }
#if VM_COVERAGE
      // the counters live in the model, so write before env is destroyed
      const std::string coverage_file = context->coveragep()->defaultFilename();
      context->coveragep()->write(names.size() > 1 ? coverage_file + "." + name : coverage_file);
#endif
      cycles = env.cycle();
    } catch (const std::exception& e) {
      failure = std::string("setup: ") + e.what();
    }
    if (failure.empty()) {
      std::printf("PASS %s seed=%llu (%llu cycles)\n", name.c_str(), (unsigned long long)seed,
                  (unsigned long long)cycles);
      ++passed;
    } else {
      std::printf("FAIL %s seed=%llu in cycle %llu: %s\n", name.c_str(), (unsigned long long)seed,
                  (unsigned long long)cycles, failure.c_str());
      ++failed;
    }
    std::fflush(stdout);
    if (failed > 0 && plusarg(argc, argv, "first_fail", "0") != "0") break;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
