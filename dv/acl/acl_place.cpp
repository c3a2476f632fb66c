#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "acl_place.h"

using namespace kc_acl;

namespace {

constexpr int kTrials = 10;
constexpr int kRandomLayouts = 12;
constexpr int kMinMaskBits = 24;

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}

  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  uint64_t below(uint64_t n) { return next() % n; }

 private:
  uint64_t state_;
};

enum class Width { narrow, wide, mixed };
enum class Pattern { random, sequential };

struct Layout {
  std::string name;
  std::vector<int> sizes;
};

struct GroupGen {
  bool wide = false;
  Bits mask{};
  Bits base{};
  std::vector<int> maskBits;
  uint64_t count = 0;
  std::set<Bits> used;
};

int firstByte(bool wide) { return wide ? 0 : kWideBytes - kNarrowBytes; }

// field-like masks: whole bytes, prefix bytes and a few wildcards, with enough bits to tell rules apart
Bits randomMask(Rng& rng, bool wide) {
  static const uint8_t kPrefix[] = {0x80, 0xc0, 0xe0, 0xf0, 0xf8, 0xfc, 0xfe};
  for (;;) {
    Bits mask{};
    int bits = 0;
    for (int i = firstByte(wide); i < kWideBytes; ++i) {
      uint64_t pick = rng.below(100);
      mask[i] = pick < 45 ? 0xff : pick < 80 ? 0x00 : pick < 92 ? kPrefix[rng.below(7)] : static_cast<uint8_t>(rng.next());
      bits += __builtin_popcount(mask[i]);
    }
    if (bits >= kMinMaskBits) return mask;
  }
}

Bits nextValue(GroupGen& gen, Rng& rng, Pattern pattern) {
  for (;;) {
    Bits value{};
    if (pattern == Pattern::random) {
      for (int i = firstByte(gen.wide); i < kWideBytes; ++i) value[i] = static_cast<uint8_t>(rng.next()) & gen.mask[i];
    } else {
      // consecutive values in the lowest mask bits above a fixed random base, as for address or port runs
      value = gen.base;
      uint64_t n = gen.count++;
      for (size_t k = 0; k < gen.maskBits.size() && k < 32; ++k) {
        int bit = gen.maskBits[k];
        uint8_t m = static_cast<uint8_t>(1u << (bit % 8));
        int byte = kWideBytes - 1 - bit / 8;
        value[byte] = static_cast<uint8_t>((value[byte] & ~m) | (((n >> k) & 1u) ? m : 0));
      }
    }
    if (gen.used.insert(value).second) return value;
  }
}

struct Outcome {
  int overflowAt4096 = 0;
  int firstFailure = 0;
};

Outcome fill(const std::vector<int>& sizes, Width width, Pattern pattern, uint64_t seed,
             const std::vector<int>& banks, int stopAt) {
  Rng rng(seed);
  Table table;
  std::vector<GroupGen> gens(sizes.size());
  int nextBank = 0;
  for (size_t g = 0; g < sizes.size(); ++g) {
    GroupGen& gen = gens[g];
    gen.wide = width == Width::wide || (width == Width::mixed && (g & 1));
    gen.mask = randomMask(rng, gen.wide);
    for (int i = firstByte(gen.wide); i < kWideBytes; ++i) gen.base[i] = static_cast<uint8_t>(rng.next()) & gen.mask[i];
    for (int bit = 0; bit < 8 * kWideBytes; ++bit) {
      if ((gen.mask[kWideBytes - 1 - bit / 8] >> (bit % 8)) & 1u) gen.maskBits.push_back(bit);
    }
    uint32_t bankMask = 0;
    for (int k = 0; k < banks[g]; ++k) bankMask |= 1u << nextBank++;
    if (table.group(static_cast<int>(g), gen.wide, bankMask, static_cast<uint32_t>(rng.next()), gen.mask) != Code::ok) {
      std::fprintf(stderr, "group %zu refused\n", g);
      std::exit(2);
    }
  }

  // the layout's rules in random order, then more of them in the same proportions until one fails
  std::vector<int> order;
  for (size_t g = 0; g < sizes.size(); ++g) order.insert(order.end(), sizes[g], static_cast<int>(g));
  for (size_t i = order.size() - 1; i > 0; --i) std::swap(order[i], order[rng.below(i + 1)]);

  Outcome out;
  uint16_t id = 0;
  int placed = 0;
  for (size_t step = 0;; ++step) {
    int g = step < order.size() ? order[step] : order[rng.below(order.size())];
    GroupGen& gen = gens[g];
    Rule rule;
    rule.wide = gen.wide;
    rule.priority = static_cast<uint16_t>(rng.next());
    rule.id = id++;
    rule.action = static_cast<uint32_t>(rng.next()) & 0xffffffu;
    rule.mask = gen.mask;
    rule.value = nextValue(gen, rng, pattern);
    if (placed == stopAt || table.insert(rule) != Code::ok) break;
    ++placed;
    if (placed == kRules) out.overflowAt4096 = table.overflowUsed();
    if (placed % 256 == 0) table.commit();
  }
  out.firstFailure = placed;
  return out;
}

std::string bankText(const std::vector<int>& banks) {
  std::map<int, int, std::greater<int>> runs;
  for (int b : banks) ++runs[b];
  std::string text;
  for (const auto& [count, groups] : runs) {
    if (!text.empty()) text += " ";
    text += std::to_string(groups) + "x" + std::to_string(count);
  }
  return text;
}

std::vector<Layout> layouts() {
  std::vector<Layout> list;
  list.push_back({"1 group of 4096", {4096}});
  for (int n : {2, 4, 8, 16}) list.push_back({std::to_string(n) + " equal groups", std::vector<int>(n, kRules / n)});
  std::vector<int> unequal(15, 200);
  unequal.push_back(1096);
  list.push_back({"15 of 200, 1 of 1096", unequal});
  std::vector<int> halving;
  for (int n = 2048; n >= 1; n /= 2) halving.push_back(n);
  halving.push_back(1);
  list.push_back({"halving 2048 .. 1, 1", halving});
  std::vector<int> skew(15, 1);
  skew.push_back(kRules - 15);
  list.push_back({"15 of 1, 1 of 4081", skew});
  std::vector<int> single(15, 241);
  single.push_back(kRules - 15 * 241);
  list.push_back({"15 of 241, 1 of 481", single});
  Rng rng(0x5eed);
  for (int k = 0; k < kRandomLayouts; ++k) {
    // cut points drawn uniformly, every group at least one rule
    std::vector<int> cuts;
    while (cuts.size() < 15) {
      int c = 1 + static_cast<int>(rng.below(kRules - 1));
      if (std::find(cuts.begin(), cuts.end(), c) == cuts.end()) cuts.push_back(c);
    }
    std::sort(cuts.begin(), cuts.end());
    std::vector<int> sizes;
    int last = 0;
    for (int c : cuts) {
      sizes.push_back(c - last);
      last = c;
    }
    sizes.push_back(kRules - last);
    list.push_back({"random 16 groups #" + std::to_string(k), sizes});
  }
  return list;
}

}  // namespace

int main() {
  int misses = 0;
  std::printf("%-24s %-7s %-10s %-22s %9s %9s %9s\n", "layout", "width", "values", "banks (groups x banks)",
              "ovf mean", "ovf max", "min fail");
  for (const Layout& layout : layouts()) {
    std::vector<int> banks = bankCounts(layout.sizes);
    for (Width width : {Width::narrow, Width::wide, Width::mixed}) {
      for (Pattern pattern : {Pattern::random, Pattern::sequential}) {
        int worstOverflow = 0;
        int sumOverflow = 0;
        int minFailure = 1 << 30;
        for (int t = 0; t < kTrials; ++t) {
          uint64_t seed = 1000003ull * t + 7919ull * static_cast<uint64_t>(width) + static_cast<uint64_t>(pattern) +
                          std::hash<std::string>{}(layout.name);
          Outcome out = fill(layout.sizes, width, pattern, seed, banks, 1 << 30);
          worstOverflow = std::max(worstOverflow, out.overflowAt4096);
          sumOverflow += out.overflowAt4096;
          minFailure = std::min(minFailure, out.firstFailure);
        }
        bool miss = minFailure < kRules;
        misses += miss;
        std::printf("%-24s %-7s %-10s %-22s %9.1f %9d %9d%s\n", layout.name.c_str(),
                    width == Width::narrow ? "160" : width == Width::wide ? "320" : "mixed",
                    pattern == Pattern::random ? "random" : "runs", bankText(banks).c_str(),
                    static_cast<double>(sumOverflow) / kTrials, worstOverflow, minFailure, miss ? "  MISS" : "");
      }
    }
  }

  // k groups of s rules and one group of the rest, which leaves up to 15 groups on a single bank
  int sweepWorst = 0;
  std::string sweepWhere;
  int sweepMisses = 0;
  for (int k = 1; k <= 15; ++k) {
    for (int size = 16; size * k < kRules && size <= 512; size += 16) {
      std::vector<int> sizes(k, size);
      sizes.push_back(kRules - k * size);
      Outcome out = fill(sizes, Width::narrow, Pattern::random, 31ull * k + size, bankCounts(sizes), kRules);
      sweepMisses += out.firstFailure < kRules;
      if (out.overflowAt4096 > sweepWorst) {
        sweepWorst = out.overflowAt4096;
        sweepWhere = std::to_string(k) + " of " + std::to_string(size) + ", 1 of " + std::to_string(kRules - k * size);
      }
    }
  }
  misses += sweepMisses;
  std::printf("sweep of k groups of s rules and one of the rest (160, random): %d misses, worst overflow %d at %s\n",
              sweepMisses, sweepWorst, sweepWhere.c_str());
  std::printf("%d trials per line; %s\n", kTrials, misses ? "some layouts miss 4096 rules" : "every layout holds 4096 rules");
  return misses ? 1 : 0;
}
