#pragma once

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

namespace kc_alpm {

constexpr int kVrfBits = 12;
constexpr int kV4KeyBits = kVrfBits + 32;
constexpr int kV6KeyBits = kVrfBits + 64;
constexpr int kL1Entries = 512;
constexpr int kPairRows = 640;
constexpr int kPairPivots = 32;
constexpr int kBucketSlots = 16;
constexpr int kL3Rows = 6144;
constexpr int kV4Buckets = 2 * kL3Rows;
constexpr int kV6Buckets = kL3Rows;

// a prefix of the lpm key: vrf bits first, then the address from bit 63 down
struct Prefix {
  uint16_t vrf = 0;
  uint8_t len = 0;
  uint64_t addr = 0;
};

inline bool operator==(const Prefix& a, const Prefix& b) {
  return a.len == b.len && a.vrf == b.vrf && a.addr == b.addr;
}

inline bool operator!=(const Prefix& a, const Prefix& b) { return !(a == b); }

inline bool sameBits(const Prefix& a, const Prefix& b, int bits) {
  int vrfBits = std::min(bits, kVrfBits);
  if (vrfBits > 0 && ((a.vrf ^ b.vrf) >> (kVrfBits - vrfBits)) != 0) return false;
  int addrBits = bits - kVrfBits;
  if (addrBits > 0 && ((a.addr ^ b.addr) >> (64 - addrBits)) != 0) return false;
  return true;
}

inline bool covers(const Prefix& outer, const Prefix& inner) {
  return outer.len <= inner.len && sameBits(outer, inner, outer.len);
}

inline Prefix extend(const Prefix& p, int bit) {
  Prefix q = p;
  if (p.len < kVrfBits) {
    q.vrf = static_cast<uint16_t>(q.vrf | (bit << (kVrfBits - 1 - p.len)));
  } else {
    q.addr |= static_cast<uint64_t>(bit) << (63 - (p.len - kVrfBits));
  }
  q.len = static_cast<uint8_t>(p.len + 1);
  return q;
}

inline Prefix truncate(const Prefix& p, int len) {
  Prefix q;
  q.len = static_cast<uint8_t>(len);
  int vrfBits = std::min(len, kVrfBits);
  q.vrf = vrfBits == 0 ? 0 : static_cast<uint16_t>((p.vrf >> (kVrfBits - vrfBits)) << (kVrfBits - vrfBits));
  int addrBits = len - kVrfBits;
  q.addr = addrBits <= 0 ? 0 : (p.addr >> (64 - addrBits)) << (64 - addrBits);
  return q;
}

inline Prefix vrfRoot(const Prefix& p) { return truncate(p, kVrfBits); }

// tie-break order between candidate nodes: shorter first, then lower vrf, then lower address
inline bool before(const Prefix& a, const Prefix& b) {
  if (a.len != b.len) return a.len < b.len;
  if (a.vrf != b.vrf) return a.vrf < b.vrf;
  return a.addr < b.addr;
}

struct Policy {
  std::string name;
  bool deepTie = false;      // equal scores go to the deeper node
  bool pairAnyNode = false;  // a pair split may create a root at a node that holds no pivot
  bool merge = false;        // bucket and pair merges on delete
  int bucketMergeLimit = 0;  // routes in a bucket and its anchor's bucket after a merge
  int pairMergeLimit = 0;    // pivots in a pair and its parent's pair after a merge
  bool shift = false;        // move a pivot into a neighbouring bucket before splitting a full bucket
};

enum class Status { ok, exists, l3Full, l1Full, l2Full, noSplit };

inline const char* statusName(Status status) {
  switch (status) {
    case Status::ok: return "ok";
    case Status::exists: return "exists";
    case Status::l3Full: return "L3 full";
    case Status::l1Full: return "L1 full";
    case Status::l2Full: return "L2 rows full";
    case Status::noSplit: return "no split node";
  }
  return "?";
}

struct Pivot {
  Prefix key;
  int bucket = -1;
};

struct Bucket {
  bool used = false;
  bool fresh = false;
  int count = 0;
  std::array<Prefix, kBucketSlots> routes{};
};

struct Pair {
  bool used = false;
  bool fresh = false;
  int count = 0;
  std::array<Pivot, kPairPivots> pivots{};
};

struct L1Entry {
  bool used = false;
  bool held = false;  // freed in the open transaction, reusable after commit
  Prefix key;
  int pair = -1;
  int parent = -1;
};

// a row taken in the open transaction is rewritten in place, any other row is copied and
// the old copy is freed at commit
template <class Row>
class Pool {
 public:
  explicit Pool(int size) : rows_(size) {
    for (int i = size - 1; i >= 0; --i) free_.push_back(i);
  }

  int size() const { return static_cast<int>(rows_.size()); }
  int freeCount() const { return static_cast<int>(free_.size()); }
  int usedCount() const { return size() - freeCount(); }
  int copyCost(int index) const { return rows_[index].fresh ? 0 : 1; }
  Row& operator[](int index) { return rows_[index]; }
  const Row& operator[](int index) const { return rows_[index]; }

  int take() {
    if (free_.empty()) std::abort();
    int index = free_.back();
    free_.pop_back();
    rows_[index] = Row();
    rows_[index].used = true;
    rows_[index].fresh = true;
    fresh_.push_back(index);
    return index;
  }

  int rewrite(int index) {
    if (rows_[index].fresh) return index;
    int copy = take();
    rows_[copy] = rows_[index];
    rows_[copy].fresh = true;
    retire(index);
    return copy;
  }

  void retire(int index) {
    if (rows_[index].fresh) {
      rows_[index].used = false;
      rows_[index].fresh = false;
      free_.push_back(index);
    } else {
      retired_.push_back(index);
    }
  }

  void commit() {
    for (int index : retired_) {
      rows_[index].used = false;
      free_.push_back(index);
    }
    retired_.clear();
    for (int index : fresh_) rows_[index].fresh = false;
    fresh_.clear();
  }

 private:
  std::vector<Row> rows_;
  std::vector<int> free_;
  std::vector<int> retired_;
  std::vector<int> fresh_;
};

struct Stats {
  int routes = 0;
  int l1Used = 0;
  int bucketsUsed = 0;
  int pivots = 0;
  long l1Splits = 0;
  long bucketSplits = 0;
  long shifts = 0;
  long bucketMerges = 0;
  long pairMerges = 0;
};

// heavy-path walk: from start, step to the child holding more keys (ties to the 0 child) and
// score every node passed; a negative score rejects the node
template <class Score>
bool heavyPath(const std::vector<Prefix>& keys, const Prefix& start, int maxLen, bool deepTie, Score score,
               Prefix& best) {
  Prefix node = start;
  int bestScore = INT_MAX;
  bool found = false;
  while (node.len < maxLen) {
    Prefix zero = extend(node, 0);
    Prefix one = extend(node, 1);
    int countZero = 0;
    int countOne = 0;
    for (const Prefix& key : keys) {
      if (covers(zero, key)) {
        ++countZero;
      } else if (covers(one, key)) {
        ++countOne;
      }
    }
    if (countZero + countOne == 0) break;
    node = countOne > countZero ? one : zero;
    int value = score(node, std::max(countZero, countOne));
    if (value >= 0 && (value < bestScore || (deepTie && value == bestScore))) {
      bestScore = value;
      best = node;
      found = true;
    }
  }
  return found;
}

class Alpm {
 public:
  Alpm(int keyBits, int buckets, const Policy& policy)
      : keyBits_(keyBits), policy_(policy), buckets_(buckets), pairs_(kPairRows) {}

  Status insert(const Prefix& route) {
    for (int step = 0; step < 8; ++step) {
      int e = findEntry(route);
      if (e < 0) {
        Status status = createTop();
        if (status != Status::ok) return status;
        continue;
      }

      // no pivot covers the route: vrf root under a vrf-spanning entry
      int v = findPivot(pairs_[l1_[e].pair], route);
      if (v < 0) {
        if (pairs_[l1_[e].pair].count == kPairPivots) {
          Status status = splitPair(e);
          if (status != Status::ok) return status;
          continue;
        }
        if (pairs_.freeCount() < pairs_.copyCost(l1_[e].pair)) return Status::l2Full;
        Pair& pair = rewritePair(e);
        pair.pivots[pair.count++] = Pivot{vrfRoot(route), -1};
        continue;
      }

      // pivot without a bucket
      int b = pairs_[l1_[e].pair].pivots[v].bucket;
      if (b < 0) {
        if (buckets_.freeCount() < 1) return Status::l3Full;
        if (pairs_.freeCount() < pairs_.copyCost(l1_[e].pair)) return Status::l2Full;
        int fresh = buckets_.take();
        rewritePair(e).pivots[v].bucket = fresh;
        continue;
      }

      Bucket& bucket = buckets_[b];
      for (int i = 0; i < bucket.count; ++i) {
        if (bucket.routes[i] == route) return Status::exists;
      }
      if (bucket.count < kBucketSlots) {
        bucket.routes[bucket.count++] = route;
        ++routes_;
        return Status::ok;
      }

      // shift into a neighbouring bucket
      if (policy_.shift && shiftBucket(e, v, route)) {
        ++routes_;
        return Status::ok;
      }

      // bucket split
      Prefix node;
      if (!chooseBucketSplit(pairs_[l1_[e].pair].pivots[v].key, bucket, route, node)) return Status::noSplit;
      if (pairs_[l1_[e].pair].count == kPairPivots) {
        Status status = splitPair(e);
        if (status != Status::ok) return status;
        continue;
      }
      if (buckets_.freeCount() < 1 + buckets_.copyCost(b)) return Status::l3Full;
      if (pairs_.freeCount() < pairs_.copyCost(l1_[e].pair)) return Status::l2Full;
      splitBucket(e, v, node, route);
      ++routes_;
      return Status::ok;
    }
    std::fprintf(stderr, "insert did not settle\n");
    std::abort();
  }

  bool remove(const Prefix& route) {
    int e = findEntry(route);
    if (e < 0) return false;
    int v = findPivot(pairs_[l1_[e].pair], route);
    if (v < 0) return false;
    int b = pairs_[l1_[e].pair].pivots[v].bucket;
    if (b < 0) return false;
    Bucket& bucket = buckets_[b];
    int slot = -1;
    for (int i = 0; i < bucket.count; ++i) {
      if (bucket.routes[i] == route) slot = i;
    }
    if (slot < 0) return false;

    // the freed slot is reusable after settle, so this model only deletes in one-command transactions
    bucket.routes[slot] = bucket.routes[bucket.count - 1];
    --bucket.count;
    --routes_;

    if (bucket.count == 0) {
      buckets_.retire(b);
      Pair& pair = rewritePair(e);
      pair.pivots[v].bucket = -1;
      std::vector<Pivot> pivots(pair.pivots.begin(), pair.pivots.begin() + pair.count);
      setPivots(pair, normalize(l1_[e].key, pivots));
    } else if (policy_.merge) {
      mergeBucket(e, v, policy_.bucketMergeLimit);
    }

    if (policy_.merge) {
      mergeUp(e);
    }
    return true;
  }

  void commit() {
    buckets_.commit();
    pairs_.commit();
    for (int e : l1Retired_) l1_[e].held = false;
    l1Retired_.clear();
  }

  Stats stats() const {
    Stats s = counts_;
    s.routes = routes_;
    s.l1Used = l1Used_;
    s.bucketsUsed = buckets_.usedCount();
    for (const L1Entry& entry : l1_) {
      if (entry.used) s.pivots += pairs_[entry.pair].count;
    }
    return s;
  }

  int l1Used() const { return l1Used_; }
  bool entryUsed(int e) const { return l1_[e].used; }

  // pivots per pair and routes per bucket
  void histograms(std::vector<int>& perPair, std::vector<int>& perBucket, int& spanning) const {
    perPair.assign(kPairPivots + 1, 0);
    perBucket.assign(kBucketSlots + 1, 0);
    spanning = 0;
    for (const L1Entry& entry : l1_) {
      if (!entry.used) continue;
      const Pair& pair = pairs_[entry.pair];
      ++perPair[pair.count];
      spanning += entry.key.len < kVrfBits;
      for (int i = 0; i < pair.count; ++i) {
        if (pair.pivots[i].bucket >= 0) ++perBucket[buckets_[pair.pivots[i].bucket].count];
      }
    }
  }

  // one route of the entry, for the churn runs
  bool firstRoute(int e, Prefix& route) const {
    const Pair& pair = pairs_[l1_[e].pair];
    for (int i = 0; i < pair.count; ++i) {
      int b = pair.pivots[i].bucket;
      if (b >= 0 && buckets_[b].count > 0) {
        route = buckets_[b].routes[0];
        return true;
      }
    }
    return false;
  }

  // structural invariants, empty when they hold
  std::string check(const std::vector<Prefix>& live) const {
    char text[256];
    for (const Prefix& route : live) {
      int e = findEntry(route);
      if (e < 0) return "route without an entry";
      const Pair& pair = pairs_[l1_[e].pair];
      int v = findPivot(pair, route);
      if (v < 0 || pair.pivots[v].bucket < 0) return "route without a bucket";
      const Bucket& bucket = buckets_[pair.pivots[v].bucket];
      bool found = false;
      for (int i = 0; i < bucket.count; ++i) found = found || bucket.routes[i] == route;
      if (!found) return "route not in the bucket of its longest pivot";
    }

    long placed = 0;
    int entries = 0;
    int bucketsSeen = 0;
    std::vector<int> owner(buckets_.size(), -1);
    for (int e = 0; e < kL1Entries; ++e) {
      const L1Entry& entry = l1_[e];
      if (!entry.used) continue;
      ++entries;
      if (entry.parent != findParent(entry.key, e)) {
        std::snprintf(text, sizeof text, "entry %d parent %d, expected %d", e, entry.parent,
                      findParent(entry.key, e));
        return text;
      }
      const Pair& pair = pairs_[entry.pair];
      if (!pair.used || pair.count > kPairPivots) return "bad pair";
      bool ownRoot = entry.key.len < kVrfBits;
      for (int i = 0; i < pair.count; ++i) {
        const Pivot& pivot = pair.pivots[i];
        if (pivot.key.len < kVrfBits || !covers(entry.key, pivot.key)) return "pivot outside its entry";
        if (findEntry(pivot.key) != e) return "pivot shadowed by a longer entry";
        if (truncate(pivot.key, pivot.key.len) != pivot.key) return "pivot not normalized";
        for (int j = 0; j < i; ++j) {
          if (pair.pivots[j].key == pivot.key) return "duplicate pivot";
        }
        ownRoot = ownRoot || pivot.key == entry.key;
        if (pivot.bucket < 0) {
          if (pivot.key != entry.key) return "pivot without a bucket";
          continue;
        }
        if (owner[pivot.bucket] >= 0) return "bucket shared";
        owner[pivot.bucket] = e;
        ++bucketsSeen;
        const Bucket& bucket = buckets_[pivot.bucket];
        if (!bucket.used || bucket.count <= 0 || bucket.count > kBucketSlots) return "bad bucket";
        for (int k = 0; k < bucket.count; ++k) {
          const Prefix& route = bucket.routes[k];
          if (findEntry(route) != e || findPivot(pair, route) != i) return "route in the wrong bucket";
        }
        placed += bucket.count;
      }
      if (!ownRoot) return "entry without its root pivot";
    }
    if (placed != static_cast<long>(live.size()) || routes_ != static_cast<int>(live.size())) {
      return "route count mismatch";
    }
    if (entries != l1Used_) return "l1 count mismatch";
    if (bucketsSeen != buckets_.usedCount()) return "bucket leak";
    if (entries != pairs_.usedCount()) return "pair leak";
    return "";
  }

 private:
  int findEntry(const Prefix& key) const {
    int best = -1;
    for (int e = 0; e < kL1Entries; ++e) {
      if (l1_[e].used && covers(l1_[e].key, key) && (best < 0 || l1_[e].key.len > l1_[best].key.len)) best = e;
    }
    return best;
  }

  int findParent(const Prefix& key, int self) const {
    int best = -1;
    for (int e = 0; e < kL1Entries; ++e) {
      if (e == self || !l1_[e].used || l1_[e].key.len >= key.len || !covers(l1_[e].key, key)) continue;
      if (best < 0 || l1_[e].key.len > l1_[best].key.len) best = e;
    }
    return best;
  }

  int findPivot(const Pair& pair, const Prefix& key) const {
    int best = -1;
    for (int i = 0; i < pair.count; ++i) {
      const Prefix& pivot = pair.pivots[i].key;
      if (covers(pivot, key) && (best < 0 || pivot.len > pair.pivots[best].key.len)) best = i;
    }
    return best;
  }

  // longest pivot strictly shorter than key that covers it
  int findAnchor(const Pair& pair, const Prefix& key) const {
    int best = -1;
    for (int i = 0; i < pair.count; ++i) {
      const Prefix& pivot = pair.pivots[i].key;
      if (pivot.len < key.len && covers(pivot, key) && (best < 0 || pivot.len > pair.pivots[best].key.len)) {
        best = i;
      }
    }
    return best;
  }

  Pair& rewritePair(int e) {
    l1_[e].pair = pairs_.rewrite(l1_[e].pair);
    return pairs_[l1_[e].pair];
  }

  void setPivots(Pair& pair, const std::vector<Pivot>& pivots) {
    if (pivots.size() > kPairPivots) std::abort();
    pair.count = static_cast<int>(pivots.size());
    std::copy(pivots.begin(), pivots.end(), pair.pivots.begin());
  }

  // pivots without a bucket are dropped, except the entry's own root
  std::vector<Pivot> normalize(const Prefix& entryKey, const std::vector<Pivot>& pivots) const {
    std::vector<Pivot> kept;
    for (const Pivot& pivot : pivots) {
      if (pivot.bucket >= 0 || pivot.key == entryKey) kept.push_back(pivot);
    }
    return kept;
  }

  int freeEntry() const {
    for (int e = 0; e < kL1Entries; ++e) {
      if (!l1_[e].used && !l1_[e].held) return e;
    }
    return -1;
  }

  Status createTop() {
    int e = freeEntry();
    if (e < 0) return Status::l1Full;
    if (pairs_.freeCount() < 1) return Status::l2Full;
    l1_[e] = L1Entry{true, false, Prefix{}, pairs_.take(), -1};
    ++l1Used_;
    for (int i = 0; i < kL1Entries; ++i) {
      if (i != e && l1_[i].used && l1_[i].parent < 0) l1_[i].parent = e;
    }
    return Status::ok;
  }

  Status splitPair(int e) {
    const Pair& pair = pairs_[l1_[e].pair];
    std::vector<Prefix> keys;
    for (int i = 0; i < pair.count; ++i) keys.push_back(pair.pivots[i].key);
    int total = pair.count;
    auto needsRoot = [&](const Prefix& node) {
      if (node.len < kVrfBits) return false;
      for (int i = 0; i < pair.count; ++i) {
        if (pair.pivots[i].key == node) return false;
      }
      return true;
    };
    auto score = [&](const Prefix& node, int count) {
      bool root = needsRoot(node);
      if (root && !policy_.pairAnyNode) return -1;
      int moved = count + (root ? 1 : 0);
      int kept = total - count;
      if (count < 1 || kept < 1 || moved > kPairPivots - 1 || kept > kPairPivots - 1) return -1;
      return std::abs(moved - kept);
    };
    Prefix node;
    if (!heavyPath(keys, l1_[e].key, keyBits_, policy_.deepTie, score, node)) return Status::noSplit;

    int f = freeEntry();
    if (f < 0) return Status::l1Full;
    if (pairs_.freeCount() < 1 + pairs_.copyCost(l1_[e].pair)) return Status::l2Full;

    // a new root takes the anchor's routes under the node
    bool root = needsRoot(node);
    int anchor = root ? findAnchor(pair, node) : -1;
    std::vector<Prefix> under;
    std::vector<Prefix> left;
    if (anchor >= 0 && pair.pivots[anchor].bucket >= 0) {
      const Bucket& bucket = buckets_[pair.pivots[anchor].bucket];
      for (int i = 0; i < bucket.count; ++i) {
        (covers(node, bucket.routes[i]) ? under : left).push_back(bucket.routes[i]);
      }
    }
    if (!under.empty()) {
      int need = 1 + (left.empty() ? 0 : buckets_.copyCost(pair.pivots[anchor].bucket));
      if (buckets_.freeCount() < need) return Status::l3Full;
    }

    std::vector<Pivot> stay;
    std::vector<Pivot> go;
    int anchorStay = -1;
    for (int i = 0; i < total; ++i) {
      if (covers(node, pair.pivots[i].key)) {
        go.push_back(pair.pivots[i]);
      } else {
        if (i == anchor) anchorStay = static_cast<int>(stay.size());
        stay.push_back(pair.pivots[i]);
      }
    }
    if (root) {
      int rootBucket = -1;
      if (!under.empty()) {
        rootBucket = buckets_.take();
        Bucket& moved = buckets_[rootBucket];
        for (const Prefix& route : under) moved.routes[moved.count++] = route;
        Pivot& a = stay[anchorStay];
        if (left.empty()) {
          buckets_.retire(a.bucket);
          a.bucket = -1;
        } else {
          a.bucket = buckets_.rewrite(a.bucket);
          Bucket& rest = buckets_[a.bucket];
          rest.count = 0;
          for (const Prefix& route : left) rest.routes[rest.count++] = route;
        }
      }
      go.push_back(Pivot{node, rootBucket});
    }

    int fresh = pairs_.take();
    setPivots(pairs_[fresh], go);
    setPivots(rewritePair(e), normalize(l1_[e].key, stay));

    // entries under the node move to the new parent
    for (int i = 0; i < kL1Entries; ++i) {
      if (l1_[i].used && l1_[i].parent == e && covers(node, l1_[i].key)) l1_[i].parent = f;
    }
    l1_[f] = L1Entry{true, false, node, fresh, e};
    ++l1Used_;
    ++counts_.l1Splits;
    return Status::ok;
  }

  // move one pivot so that part of a full bucket lands in a neighbour with room: a child pivot moves up
  // over some of the routes, or the bucket's own pivot moves down and leaves routes to its anchor
  bool shiftBucket(int e, int v, const Prefix& route) {
    const Pair& pair = pairs_[l1_[e].pair];
    const Prefix pivot = pair.pivots[v].key;
    int from = pair.pivots[v].bucket;
    std::vector<Prefix> routes(buckets_[from].routes.begin(), buckets_[from].routes.begin() + buckets_[from].count);
    routes.push_back(route);
    int total = static_cast<int>(routes.size());
    auto countUnder = [&](const Prefix& node) {
      int count = 0;
      for (const Prefix& r : routes) count += covers(node, r);
      return count;
    };
    auto isPivot = [&](const Prefix& node) {
      for (int i = 0; i < pair.count; ++i) {
        if (pair.pivots[i].key == node) return true;
      }
      return false;
    };

    int bestScore = kBucketSlots + 1;
    int target = -1;
    bool moveOwn = false;
    Prefix bestNode;

    // a child pivot moves up toward the full bucket
    for (int q = 0; q < pair.count; ++q) {
      if (q == v || pair.pivots[q].bucket < 0 || findAnchor(pair, pair.pivots[q].key) != v) continue;
      int held = buckets_[pair.pivots[q].bucket].count;
      for (int len = pivot.len + 1; len < pair.pivots[q].key.len; ++len) {
        Prefix node = truncate(pair.pivots[q].key, len);
        int moved = countUnder(node);
        if (moved < 1 || held + moved > kBucketSlots) continue;
        int score = std::max(total - moved, held + moved);
        if (score < bestScore || (score == bestScore && before(node, bestNode))) {
          bestScore = score;
          target = q;
          moveOwn = false;
          bestNode = node;
        }
      }
    }

    // the bucket's own pivot moves down, its anchor takes the routes left outside
    int a = findAnchor(pair, pivot);
    if (a >= 0) {
      int held = pair.pivots[a].bucket >= 0 ? buckets_[pair.pivots[a].bucket].count : 0;
      Prefix node;
      auto score = [&](const Prefix& n, int count) {
        int left = total - count;
        if (left < 1 || held + left > kBucketSlots || isPivot(n)) return -1;
        return std::max(count, held + left);
      };
      if (heavyPath(routes, pivot, keyBits_, false, score, node)) {
        int value = score(node, countUnder(node));
        if (value < bestScore || (value == bestScore && before(node, bestNode))) {
          bestScore = value;
          target = a;
          moveOwn = true;
          bestNode = node;
        }
      }
    }
    if (target < 0) return false;

    int into = pair.pivots[target].bucket;
    int need = buckets_.copyCost(from) + (into >= 0 ? buckets_.copyCost(into) : 1);
    if (buckets_.freeCount() < need || pairs_.freeCount() < pairs_.copyCost(l1_[e].pair)) return false;

    int kept = buckets_.rewrite(from);
    int taken = into >= 0 ? buckets_.rewrite(into) : buckets_.take();
    Bucket& source = buckets_[kept];
    Bucket& sink = buckets_[taken];
    source.count = 0;
    for (const Prefix& r : routes) {
      Bucket& place = covers(bestNode, r) != moveOwn ? sink : source;
      place.routes[place.count++] = r;
    }
    Pair& rewritten = rewritePair(e);
    rewritten.pivots[v].bucket = kept;
    rewritten.pivots[target].bucket = taken;
    rewritten.pivots[moveOwn ? v : target].key = bestNode;
    ++counts_.shifts;
    return true;
  }

  bool chooseBucketSplit(const Prefix& pivot, const Bucket& bucket, const Prefix& route, Prefix& node) const {
    std::vector<Prefix> keys(bucket.routes.begin(), bucket.routes.begin() + bucket.count);
    keys.push_back(route);
    int total = static_cast<int>(keys.size());
    auto score = [&](const Prefix&, int count) {
      if (count < 1 || count > kBucketSlots || total - count > kBucketSlots) return -1;
      return std::abs(2 * count - total);
    };
    return heavyPath(keys, pivot, keyBits_, policy_.deepTie, score, node);
  }

  void splitBucket(int e, int v, const Prefix& node, const Prefix& route) {
    int old = pairs_[l1_[e].pair].pivots[v].bucket;
    std::vector<Prefix> routes(buckets_[old].routes.begin(), buckets_[old].routes.begin() + buckets_[old].count);
    routes.push_back(route);

    int moved = buckets_.take();
    int kept = buckets_.rewrite(old);
    Bucket& below = buckets_[moved];
    Bucket& rest = buckets_[kept];
    rest.count = 0;
    for (const Prefix& r : routes) {
      Bucket& target = covers(node, r) ? below : rest;
      target.routes[target.count++] = r;
    }

    Pair& pair = rewritePair(e);
    pair.pivots[v].bucket = kept;
    pair.pivots[pair.count++] = Pivot{node, moved};
    ++counts_.bucketSplits;
  }

  // routes of a pivot and of its anchor together, -1 when they cannot merge
  int mergedCount(const Pair& pair, int v) const {
    int a = findAnchor(pair, pair.pivots[v].key);
    if (a < 0 || pair.pivots[v].bucket < 0) return -1;
    int into = pair.pivots[a].bucket;
    return buckets_[pair.pivots[v].bucket].count + (into >= 0 ? buckets_[into].count : 0);
  }

  // merge a bucket into the bucket of the next shorter pivot of the pair
  bool mergeBucket(int e, int v, int limit) {
    const Pair& pair = pairs_[l1_[e].pair];
    int total = mergedCount(pair, v);
    if (total < 0 || total > limit) return false;
    int a = findAnchor(pair, pair.pivots[v].key);
    int from = pair.pivots[v].bucket;
    int into = pair.pivots[a].bucket;
    int need = into >= 0 ? buckets_.copyCost(into) : 1;
    if (buckets_.freeCount() < need || pairs_.freeCount() < pairs_.copyCost(l1_[e].pair)) return false;

    int target = into >= 0 ? buckets_.rewrite(into) : buckets_.take();
    const Bucket& source = buckets_[from];
    Bucket& merged = buckets_[target];
    for (int i = 0; i < source.count; ++i) merged.routes[merged.count++] = source.routes[i];
    buckets_.retire(from);

    Pair& rewritten = rewritePair(e);
    rewritten.pivots[a].bucket = target;
    rewritten.pivots[v] = rewritten.pivots[rewritten.count - 1];
    --rewritten.count;
    ++counts_.bucketMerges;
    return true;
  }

  std::vector<Pivot> mergedPivots(int child, int parent) const {
    const Pair& upper = pairs_[l1_[parent].pair];
    const Pair& lower = pairs_[l1_[child].pair];
    std::vector<Pivot> pivots(upper.pivots.begin(), upper.pivots.begin() + upper.count);
    pivots.insert(pivots.end(), lower.pivots.begin(), lower.pivots.begin() + lower.count);
    return normalize(l1_[parent].key, pivots);
  }

  // move every pivot of child into the pair of its parent entry and free the child
  bool mergeInto(int child, int parent) {
    std::vector<Pivot> pivots = mergedPivots(child, parent);
    if (static_cast<int>(pivots.size()) > policy_.pairMergeLimit) return false;
    if (pairs_.freeCount() < pairs_.copyCost(l1_[parent].pair)) return false;
    setPivots(rewritePair(parent), pivots);
    releaseEntry(child);
    ++counts_.pairMerges;
    return true;
  }

  bool entryEmpty(int e) const {
    const Pair& pair = pairs_[l1_[e].pair];
    for (int i = 0; i < pair.count; ++i) {
      if (pair.pivots[i].bucket >= 0) return false;
    }
    return true;
  }

  bool mergeUp(int e) {
    int parent = l1_[e].parent;
    if (parent >= 0) return mergeInto(e, parent);
    if (!entryEmpty(e)) return false;
    releaseEntry(e);
    return true;
  }

  void releaseEntry(int e) {
    for (int i = 0; i < kL1Entries; ++i) {
      if (l1_[i].used && l1_[i].parent == e) l1_[i].parent = l1_[e].parent;
    }
    pairs_.retire(l1_[e].pair);
    l1_[e] = L1Entry{};
    l1_[e].held = true;
    l1Retired_.push_back(e);
    --l1Used_;
  }

  int keyBits_;
  Policy policy_;
  Pool<Bucket> buckets_;
  Pool<Pair> pairs_;
  std::array<L1Entry, kL1Entries> l1_{};
  std::vector<int> l1Retired_;
  int l1Used_ = 0;
  int routes_ = 0;
  Stats counts_;
};

}  // namespace kc_alpm
