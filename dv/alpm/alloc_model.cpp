#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <utility>
#include <vector>

#include "alpm_alloc.h"

using namespace kc_alpm;

namespace {

constexpr int kV4Nominal = 131072;
constexpr int kV6Nominal = 65536;
constexpr int kV4Target = 111412;
constexpr int kV6Target = 55706;
constexpr int kChurnFill = 111000;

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

// weighted choice over (value, weight) rows
class Table {
 public:
  Table() = default;
  Table(std::initializer_list<std::pair<int, int>> rows) {
    for (const auto& row : rows) add(row.first, row.second);
  }

  void add(int value, int weight) {
    total_ += weight;
    values_.push_back(value);
    bounds_.push_back(total_);
  }

  int pick(Rng& rng) const {
    uint64_t x = rng.below(total_);
    size_t low = 0;
    size_t high = bounds_.size() - 1;
    while (low < high) {
      size_t mid = (low + high) / 2;
      if (x < bounds_[mid]) {
        high = mid;
      } else {
        low = mid + 1;
      }
    }
    return values_[low];
  }

 private:
  std::vector<int> values_;
  std::vector<uint64_t> bounds_;
  uint64_t total_ = 0;
};

Table spread(int first, int last, int weight) {
  Table table;
  for (int len = first; len <= last; ++len) table.add(len, weight);
  return table;
}

// address lengths in per mille
const Table kV4Mix = {{8, 1},   {9, 1},   {10, 2},  {11, 2},  {12, 3},  {13, 3},  {14, 4},  {15, 4},  {16, 20},
                      {17, 15}, {18, 25}, {19, 40}, {20, 50}, {21, 60}, {22, 100}, {23, 90}, {24, 500}, {25, 8},
                      {26, 8},  {27, 8},  {28, 10}, {29, 10}, {30, 10}, {31, 6},  {32, 20}};
const Table kV4Uniform = spread(1, 32, 1);
const Table kV4Cluster = {{17, 2}, {18, 2}, {19, 2}, {20, 3}, {21, 3}, {22, 4}, {23, 4},  {24, 10},
                          {25, 5}, {26, 5}, {27, 6}, {28, 8}, {29, 8}, {30, 8}, {31, 4}, {32, 26}};
const Table kV6Mix = {{16, 1},  {17, 1},  {18, 1},  {19, 1},  {20, 1},  {21, 1},  {22, 1},  {23, 1},   {24, 1},
                      {25, 1},  {26, 1},  {27, 1},  {28, 1},  {29, 5},  {30, 3},  {31, 3},  {32, 50},  {33, 5},
                      {34, 5},  {35, 5},  {36, 5},  {37, 5},  {38, 5},  {39, 5},  {40, 20}, {41, 5},   {42, 5},
                      {43, 5},  {44, 25}, {45, 6},  {46, 6},  {47, 6},  {48, 400}, {49, 4}, {50, 4},   {51, 4},
                      {52, 4},  {53, 4},  {54, 4},  {55, 4},  {56, 60}, {57, 4},  {58, 4},  {59, 4},   {60, 4},
                      {61, 4},  {62, 4},  {63, 4},  {64, 300}};
const Table kV6Cluster = {{33, 1}, {34, 1}, {35, 1}, {36, 1}, {37, 1}, {38, 1}, {39, 1}, {40, 4},
                          {41, 1}, {42, 1}, {43, 1}, {44, 6}, {45, 2}, {46, 2}, {47, 2}, {48, 40},
                          {49, 1}, {50, 1}, {51, 1}, {52, 1}, {53, 1}, {54, 1}, {55, 1}, {56, 14},
                          {57, 1}, {58, 1}, {59, 1}, {60, 1}, {61, 1}, {62, 1}, {63, 1}, {64, 20}};

enum class Lengths { mix, uniform, cluster };
enum class Vrfs { one, many, skewed };

constexpr int kHotV4Blocks = 32;   // /16 blocks holding the clustered routes
constexpr int kHotV6Blocks = 64;   // /32 blocks
constexpr int kClusterShare = 60;  // percent of routes inside the hot blocks
constexpr int kManyVrfs = 1024;
constexpr int kSkewedVrfs = 4000;

class RouteGen {
 public:
  RouteGen(bool v6, Lengths lengths, Vrfs vrfs, uint64_t seed, uint16_t vrf)
      : v6_(v6), lengths_(lengths), rng_(seed), vrf_(vrf) {
    if (vrfs != Vrfs::one) {
      int count = vrfs == Vrfs::many ? kManyVrfs : kSkewedVrfs;
      std::vector<uint16_t> ids;
      for (int id = 1; id < (1 << kVrfBits); ++id) ids.push_back(static_cast<uint16_t>(id));
      for (size_t i = ids.size() - 1; i > 0; --i) std::swap(ids[i], ids[rng_.below(i + 1)]);
      for (int k = 0; k < count; ++k) {
        vrfIds_.push_back(ids[k]);
        vrfTable_.add(k, vrfs == Vrfs::many ? 1 : 1000000 / (k + 1));
      }
    }
    int blocks = v6 ? kHotV6Blocks : kHotV4Blocks;
    for (int k = 0; k < blocks; ++k) {
      uint64_t block = rng_.next();
      hot_.push_back(v6 ? (((block >> 32) << 32) & 0x1fffffffffffffffull) | 0x2000000000000000ull
                        : (block >> 48) << 48);
    }
  }

  Prefix next() {
    for (;;) {
      uint16_t vrf = vrfIds_.empty() ? vrf_ : vrfIds_[vrfTable_.pick(rng_)];
      bool clustered = lengths_ == Lengths::cluster && static_cast<int>(rng_.below(100)) < kClusterShare;
      int len = lengthTable(clustered).pick(rng_);

      // short lengths run out of distinct prefixes, so give up on a length after a few tries
      for (int attempt = 0; attempt < 16; ++attempt) {
        uint64_t addr = rng_.next();
        if (v6_) {
          addr = clustered ? hot_[rng_.below(hot_.size())] | (addr >> 32) : (addr >> 3) | 0x2000000000000000ull;
        } else {
          addr = clustered ? hot_[rng_.below(hot_.size())] | ((addr >> 48) << 32) : (addr >> 32) << 32;
        }
        Prefix route = truncate(Prefix{vrf, 0, addr}, kVrfBits + len);
        if (seen_.insert(route).second) return route;
      }
    }
  }

 private:
  const Table& lengthTable(bool clustered) const {
    if (v6_) return clustered ? kV6Cluster : kV6Mix;
    if (clustered) return kV4Cluster;
    return lengths_ == Lengths::uniform ? kV4Uniform : kV4Mix;
  }

  bool v6_;
  Lengths lengths_;
  Rng rng_;
  uint16_t vrf_;
  std::vector<uint16_t> vrfIds_;
  Table vrfTable_;
  std::vector<uint64_t> hot_;
  std::unordered_set<Prefix, PrefixHash> seen_;
};

enum class Run { fill, churnEmptied, churnMixed };

struct SetSpec {
  const char* name;
  bool v6;
  Lengths lengths;
  Vrfs vrfs;
  Run run;
  uint64_t seed;
  int preload;  // routes of another vrf inserted first
};

constexpr int kPreload = 1000;
constexpr uint16_t kPreloadVrf = 3;

const SetSpec kSets[] = {
    {"v4 mix, 1 vrf", false, Lengths::mix, Vrfs::one, Run::fill, 101, 0},
    {"v4 mix, 1 vrf behind 1000", false, Lengths::mix, Vrfs::one, Run::fill, 101, kPreload},
    {"v4 mix, 1024 vrfs", false, Lengths::mix, Vrfs::many, Run::fill, 102, 0},
    {"v4 mix, 4000 vrfs skewed", false, Lengths::mix, Vrfs::skewed, Run::fill, 103, 0},
    {"v4 uniform /1-/32, 1 vrf", false, Lengths::uniform, Vrfs::one, Run::fill, 104, 0},
    {"v4 uniform, 1 vrf behind 1000", false, Lengths::uniform, Vrfs::one, Run::fill, 104, kPreload},
    {"v4 uniform /1-/32, 1024 vrfs", false, Lengths::uniform, Vrfs::many, Run::fill, 105, 0},
    {"v4 clustered, 1 vrf", false, Lengths::cluster, Vrfs::one, Run::fill, 106, 0},
    {"v4 clustered, 1 vrf behind 1000", false, Lengths::cluster, Vrfs::one, Run::fill, 106, kPreload},
    {"v4 clustered, 1024 vrfs", false, Lengths::cluster, Vrfs::many, Run::fill, 107, 0},
    {"v6 mix, 1 vrf", true, Lengths::mix, Vrfs::one, Run::fill, 108, 0},
    {"v6 mix, 1 vrf behind 1000", true, Lengths::mix, Vrfs::one, Run::fill, 108, kPreload},
    {"v6 mix, 1024 vrfs", true, Lengths::mix, Vrfs::many, Run::fill, 109, 0},
    {"v6 clustered, 1 vrf", true, Lengths::cluster, Vrfs::one, Run::fill, 110, 0},
    {"v4 churn, vrf 1 emptied", false, Lengths::mix, Vrfs::one, Run::churnEmptied, 111, 0},
    {"v4 churn, 1024 vrfs mixed", false, Lengths::mix, Vrfs::many, Run::churnMixed, 112, 0},
};

struct PolicyRow {
  const char* name;
  bool bucketMerge;
  bool entryMerge;
};

// each row adds one rule to the row above
const PolicyRow kPolicies[] = {
    {"grow", false, false},
    {"entry-merge", false, true},
    {"merge", true, true},
};
const char* const kFinalPolicy = "merge";
constexpr int kEntryMergeLimit = 48;

struct Options {
  int batch = 1;
  int checkEvery = 20000;
  int reserve = 8;
  int mergeLimit = kEntryMergeLimit;
  bool sameIndex = false;
  bool detail = false;
};

Policy makePolicy(const std::string& name, const Options& options) {
  for (const PolicyRow& row : kPolicies) {
    if (name != row.name) continue;
    Policy p;
    p.name = row.name;
    p.bucketMerge = row.bucketMerge;
    p.entryMerge = row.entryMerge;
    p.entryMergeLimit = options.mergeLimit;
    p.reserve = options.reserve;
    p.sameIndex = options.sameIndex;
    return p;
  }
  std::fprintf(stderr, "unknown policy %s\n", name.c_str());
  std::exit(2);
}

struct Outcome {
  long routes = 0;  // live routes at the first failure
  Status status = Status::ok;
  Stats stats;
  std::string note;
};

struct Driver {
  const SetSpec& set;
  Policy policy;
  int batch;
  int checkEvery;
  Alpm alpm;
  std::vector<Prefix> live;
  std::unordered_map<Prefix, size_t, PrefixHash> where;
  long sinceCommit = 0;
  long operations = 0;

  Driver(const SetSpec& s, const Policy& p, int b, int every)
      : set(s), policy(p), batch(b), checkEvery(every), alpm(s.v6 ? kV6KeyBits : kV4KeyBits,
                                                            s.v6 ? kV6Buckets : kV4Buckets, p) {}

  Status insert(const Prefix& route) {
    Status status = alpm.insert(route);
    if (status == Status::ok) {
      where[route] = live.size();
      live.push_back(route);
    }
    if (status != Status::ok || ++sinceCommit >= batch) {
      alpm.commit();
      sinceCommit = 0;
    }
    ++operations;
    if (checkEvery > 0 && operations % checkEvery == 0) verify();
    return status;
  }

  void remove(size_t index) {
    if (!alpm.remove(live[index])) {
      std::fprintf(stderr, "%s: delete of a live route failed\n", set.name);
      std::exit(1);
    }
    alpm.commit();
    ++operations;
    where.erase(live[index]);
    if (index + 1 != live.size()) {
      live[index] = live.back();
      where[live[index]] = index;
    }
    live.pop_back();
    if (checkEvery > 0 && operations % checkEvery == 0) verify();
  }

  void remove(const Prefix& route) { remove(where.at(route)); }

  void verify() {
    std::string error = alpm.check(live);
    if (!error.empty()) {
      std::fprintf(stderr, "%s, policy %s, %zu routes: %s\n", set.name, policy.name.c_str(), live.size(),
                   error.c_str());
      std::exit(1);
    }
  }

  // insert until the first failure
  Status fill(RouteGen& gen, long limit, long& inserted) {
    inserted = 0;
    while (inserted < limit) {
      Status status = insert(gen.next());
      if (status != Status::ok) return status;
      ++inserted;
    }
    return Status::ok;
  }
};

Outcome runSet(const SetSpec& set, const Policy& policy, int batch, int checkEvery, bool detail) {
  Driver driver(set, policy, batch, checkEvery);
  Outcome out;
  long inserted = 0;
  char note[160];

  if (set.run == Run::fill) {
    if (set.preload > 0) {
      RouteGen other(set.v6, set.lengths, Vrfs::one, set.seed ^ 0x3c3c, kPreloadVrf);
      out.status = driver.fill(other, set.preload, inserted);
    }
    RouteGen gen(set.v6, set.lengths, set.vrfs, set.seed, 1);
    if (out.status == Status::ok) out.status = driver.fill(gen, 4 * kV4Nominal, inserted);
  } else if (set.run == Run::churnEmptied) {
    // fill vrf 1, keep one route under each l1 entry, then fill vrf 2
    RouteGen first(false, set.lengths, Vrfs::one, set.seed, 1);
    out.status = driver.fill(first, kChurnFill, inserted);
    if (out.status == Status::ok) {
      driver.alpm.commit();
      int entriesFull = driver.alpm.l1Used();
      std::unordered_set<Prefix, PrefixHash> keep;
      for (int e = 0; e < kL1Entries; ++e) {
        Prefix route;
        if (driver.alpm.entryUsed(e) && driver.alpm.firstRoute(e, route)) keep.insert(route);
      }
      Rng rng(set.seed ^ 0x5a5a);
      std::vector<Prefix> order = driver.live;
      for (size_t i = order.size() - 1; i > 0; --i) std::swap(order[i], order[rng.below(i + 1)]);
      for (const Prefix& route : order) {
        if (!keep.count(route)) driver.remove(route);
      }
      driver.verify();
      int entriesLeft = driver.alpm.l1Used();
      size_t survivors = driver.live.size();
      RouteGen second(false, set.lengths, Vrfs::one, set.seed + 1, 2);
      out.status = driver.fill(second, 4 * kV4Nominal, inserted);
      std::snprintf(note, sizeof note, "L1 %d after fill, %d after deletes, %zu routes kept, vrf 2 took %ld",
                    entriesFull, entriesLeft, survivors, inserted);
      out.note = note;
    } else {
      out.note = "failed during the vrf 1 fill";
    }
  } else {
    // hold 100,000 routes while replacing 200,000, then fill
    RouteGen gen(false, set.lengths, set.vrfs, set.seed, 1);
    Rng rng(set.seed ^ 0xa5a5);
    out.status = driver.fill(gen, 100000, inserted);
    long replaced = 0;
    while (out.status == Status::ok && replaced < 200000) {
      driver.remove(rng.below(driver.live.size()));
      out.status = driver.insert(gen.next());
      ++replaced;
    }
    if (out.status == Status::ok) out.status = driver.fill(gen, 4 * kV4Nominal, inserted);
    std::snprintf(note, sizeof note, "%ld routes replaced at 100,000 live", replaced);
    out.note = note;
  }

  driver.alpm.commit();
  driver.verify();
  out.routes = static_cast<long>(driver.live.size());
  out.stats = driver.alpm.stats();
  if (detail) {
    std::vector<int> perRows;
    std::vector<int> perEntry;
    std::vector<int> perBucket;
    int spanning = 0;
    driver.alpm.histograms(perRows, perEntry, perBucket, spanning);
    std::string text = "entries by rows:";
    for (int i = 0; i <= kL2Banks; ++i) text += " " + std::to_string(perRows[i]);
    text += "\npivots per entry:";
    for (int i = 0; i <= kEntryPivots; ++i) text += " " + std::to_string(perEntry[i]);
    text += "\nroutes per bucket:";
    for (int i = 0; i <= kBucketSlots; ++i) text += " " + std::to_string(perBucket[i]);
    text += "\nfree rows per bank:";
    for (int i = 0; i < kL2Banks; ++i) text += " " + std::to_string(driver.alpm.bankFree(i));
    const Stats& st = out.stats;
    std::printf("%s\nvrf-spanning entries %d, splits %ld entry %ld bucket, %ld grows, merges %ld bucket %ld entry, "
                "%.2f new rows per insert or delete\n"
                "most taken by one insert: %d rows, %d in one bank, %d buckets; by one delete: %d rows, %d in one "
                "bank, %d buckets\n",
                text.c_str(), spanning, st.entrySplits, st.bucketSplits, st.grows, st.bucketMerges,
                st.entryMerges, double(st.rowWrites) / std::max(1L, driver.operations), st.peakRows[0],
                st.peakRowsBank[0], st.peakBuckets[0], st.peakRows[1], st.peakRowsBank[1], st.peakBuckets[1]);
  }
  return out;
}

void printHeader() {
  std::printf("%-12s %-32s %9s %8s %6s %-13s %5s %5s %7s %7s %7s\n", "policy", "route set", "routes", "nominal",
              "target", "first failure", "L1", "rows", "buckets", "per bkt", "per ent");
}

bool printRow(const SetSpec& set, const Policy& policy, const Outcome& out) {
  int nominal = set.v6 ? kV6Nominal : kV4Nominal;
  int target = set.v6 ? kV6Target : kV4Target;
  bool met = out.routes >= target;
  double perBucket = out.stats.bucketsUsed ? double(out.stats.routes) / out.stats.bucketsUsed : 0.0;
  double perEntry = out.stats.l1Used ? double(out.stats.pivots) / out.stats.l1Used : 0.0;
  std::printf("%-12s %-32s %9ld %7.1f%% %6s %-13s %5d %5d %7d %7.2f %7.2f\n", policy.name.c_str(), set.name,
              out.routes, 100.0 * out.routes / nominal, met ? "met" : "MISSED",
              out.status == Status::ok ? "none" : statusName(out.status), out.stats.l1Used, out.stats.rowsUsed,
              out.stats.bucketsUsed, perBucket, perEntry);
  if (!out.note.empty()) std::printf("%-12s %-32s   %s\n", "", "", out.note.c_str());
  return met;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> policies{kFinalPolicy};
  Options options;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    bool more = i + 1 < argc;
    if (arg == "--attempts") {
      policies.clear();
      for (const PolicyRow& row : kPolicies) policies.push_back(row.name);
    } else if (arg == "--policy" && more) {
      policies = {argv[++i]};
    } else if (arg == "--batch" && more) {
      options.batch = std::max(1, std::atoi(argv[++i]));
    } else if (arg == "--check-every" && more) {
      options.checkEvery = std::atoi(argv[++i]);
    } else if (arg == "--reserve" && more) {
      options.reserve = std::atoi(argv[++i]);
    } else if (arg == "--merge-limit" && more) {
      options.mergeLimit = std::atoi(argv[++i]);
    } else if (arg == "--same-index") {
      options.sameIndex = true;
    } else if (arg == "--detail") {
      options.detail = true;
    } else if (arg == "--set" && more) {
      only = argv[++i];
    } else {
      std::fprintf(stderr,
                   "usage: %s [--attempts | --policy NAME] [--batch N] [--check-every N] [--reserve N]\n"
                   "       [--merge-limit N] [--same-index] [--set TEXT] [--detail]\n",
                   argv[0]);
      return 2;
    }
  }

  auto start = std::chrono::steady_clock::now();
  bool allMet = true;
  printHeader();
  for (const std::string& name : policies) {
    Policy policy = makePolicy(name, options);
    for (const SetSpec& set : kSets) {
      if (!only.empty() && std::string(set.name).find(only) == std::string::npos) continue;
      if (options.batch > 1 && set.run != Run::fill) continue;
      Outcome out = runSet(set, policy, options.batch, options.checkEvery, options.detail);
      allMet = printRow(set, policy, out) && allMet;
      std::fflush(stdout);
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("batch %d, %.1f s, %s\n", options.batch, seconds, allMet ? "every target met" : "target missed");
  return allMet ? 0 : 1;
}
