#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <string>

#include "verilated.h"

namespace tb {

constexpr uint64_t kNever = UINT64_MAX;

// a failed check ends the running test
struct TestFail : std::runtime_error {
  explicit TestFail(const std::string& what) : std::runtime_error(what) {}
};

inline std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t value) { engine_.seed(value); }
  uint64_t u64() { return engine_(); }
  uint32_t u32() { return static_cast<uint32_t>(engine_()); }
  uint8_t u8() { return static_cast<uint8_t>(engine_()); }
  // inclusive range
  int range(int low, int high) {
    if (high <= low) return low;
    return low + static_cast<int>(engine_() % static_cast<uint64_t>(high - low + 1));
  }
  bool chance(double p) {
    if (p <= 0.0) return false;
    if (p >= 1.0) return true;
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p;
  }
  template <typename T>
  const T& pick(const T* items, size_t count) {
    return items[engine_() % count];
  }

 private:
  std::mt19937_64 engine_;
};

inline uint64_t mix_seed(uint64_t a, uint64_t b) {
  uint64_t x = a * 0x9e3779b97f4a7c15ULL ^ (b + 0x632be59bd9b4e019ULL);
  x ^= x >> 31;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 29;
  return x;
}

inline uint64_t name_hash(const std::string& name) {
  uint64_t h = 1469598103934665603ULL;
  for (char c : name) h = (h ^ static_cast<uint8_t>(c)) * 1099511628211ULL;
  return h;
}

// a run-length argument such as +commands=2000, so that ci runs a short form of a target run
inline long plusarg_long(const char* name, long fallback) {
  const std::string prefix = std::string(name) + "=";
  const std::string match = Verilated::threadContextp()->commandArgsPlusMatch(prefix.c_str());
  if (match.size() <= prefix.size() + 1) return fallback;
  return std::strtol(match.c_str() + prefix.size() + 1, nullptr, 0);
}

}  // namespace tb
