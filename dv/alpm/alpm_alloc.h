#pragma once

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unordered_set>
#include <vector>

namespace kc_alpm {

constexpr int kVrfBits = 12;
constexpr int kV4KeyBits = kVrfBits + 32;
constexpr int kV6KeyBits = kVrfBits + 64;
constexpr int kL1Entries = 512;
constexpr int kL2Banks = 4;
constexpr int kL2BankRows = 320;
constexpr int kRowPivots = 16;
constexpr int kEntryPivots = kL2Banks * kRowPivots;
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

struct Policy {
  std::string name;
  bool bucketMerge = false;  // merge a bucket into its anchor's bucket on delete
  bool entryMerge = false;   // merge an entry into its parent on delete
  int bucketMergeLimit = kBucketSlots;
  int entryMergeLimit = 0;   // pivots of an entry and its parent after a merge
  int reserve = 8;           // free rows of every bank that inserts and merges leave
  bool sameIndex = false;    // one row index for all banks of an entry instead of one pointer per bank
};

enum class Status { ok, exists, l3Full, l1Full, l2Full, noSplit };

inline const char* statusName(Status status) {
  switch (status) {
    case Status::ok: return "ok";
    case Status::exists: return "exists";
    case Status::l3Full: return "L3 full";
    case Status::l1Full: return "L1 full";
    case Status::l2Full: return "L2 full";
    case Status::noSplit: return "no split node";
  }
  return "?";
}

// a default is the route whose next hop the pivot or entry carries
struct Pivot {
  bool valid = false;
  Prefix key;
  int bucket = -1;
  bool hasDef = false;
  Prefix def;
};

struct Bucket {
  bool used = false;
  bool fresh = false;
  int count = 0;
  std::array<Prefix, kBucketSlots> routes{};
};

struct Row {
  bool used = false;
  bool fresh = false;
  int count = 0;
  std::array<Pivot, kRowPivots> slots{};
};

// where a pivot sits: bank of the entry's row and slot in that row
struct Loc {
  int bank = -1;
  int slot = -1;
  bool ok() const { return bank >= 0; }
};

struct L1Entry {
  bool used = false;
  bool held = false;  // freed in the open transaction, reusable after commit
  Prefix key;
  std::array<int, kL2Banks> row{{-1, -1, -1, -1}};
  int parent = -1;
  bool hasDef = false;
  Prefix def;
};

struct PrefixHash {
  size_t operator()(const Prefix& p) const {
    uint64_t h = p.addr * 0x9e3779b97f4a7c15ull;
    h ^= (static_cast<uint64_t>(p.vrf) << 8 | p.len) * 0xc2b2ae3d27d4eb4full;
    return static_cast<size_t>(h ^ (h >> 29));
  }
};

// a row taken in the open transaction is rewritten in place, any other row is copied and
// the old copy is freed at commit
template <class Item>
class Pool {
 public:
  explicit Pool(int size) : rows_(size), taken_(size, false) {
    for (int i = size - 1; i >= 0; --i) free_.push_back(i);
  }

  int size() const { return static_cast<int>(rows_.size()); }
  int freeCount() const { return static_cast<int>(free_.size()); }
  int usedCount() const { return size() - freeCount(); }
  int heldCount() const { return usedCount() - static_cast<int>(retired_.size()); }
  int copyCost(int index) const { return rows_[index].fresh ? 0 : 1; }
  bool isFree(int index) const { return !taken_[index]; }
  Item& operator[](int index) { return rows_[index]; }
  const Item& operator[](int index) const { return rows_[index]; }

  int takenSinceCommit() const { return takenCount_; }

  int take() {
    if (free_.empty()) std::abort();
    int index = free_.back();
    free_.pop_back();
    return claim(index);
  }

  // take a given free row
  int take(int index) {
    if (taken_[index]) std::abort();
    free_.erase(std::find(free_.begin(), free_.end(), index));
    return claim(index);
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
      taken_[index] = false;
      free_.push_back(index);
    } else {
      retired_.push_back(index);
    }
  }

  void commit() {
    takenCount_ = 0;
    for (int index : retired_) {
      rows_[index].used = false;
      taken_[index] = false;
      free_.push_back(index);
    }
    retired_.clear();
    for (int index : fresh_) rows_[index].fresh = false;
    fresh_.clear();
  }

 private:
  int claim(int index) {
    ++takenCount_;
    taken_[index] = true;
    rows_[index] = Item();
    rows_[index].used = true;
    rows_[index].fresh = true;
    fresh_.push_back(index);
    return index;
  }

  std::vector<Item> rows_;
  std::vector<bool> taken_;
  std::vector<int> free_;
  std::vector<int> retired_;
  std::vector<int> fresh_;
  int takenCount_ = 0;
};

struct Stats {
  int routes = 0;
  int l1Used = 0;
  int bucketsUsed = 0;
  int rowsUsed = 0;
  int pivots = 0;
  long entrySplits = 0;
  long bucketSplits = 0;
  long grows = 0;
  long bucketMerges = 0;
  long entryMerges = 0;
  long rowWrites = 0;  // new l2 rows written, copies and additions
  // most rows and buckets one transaction took: [0] inserts, [1] deletes
  std::array<int, 2> peakRowsBank{};
  std::array<int, 2> peakRows{};
  std::array<int, 2> peakBuckets{};
};

// resources a step takes: rows per bank, l3 buckets, l1 entries
struct Need {
  std::array<int, kL2Banks> rows{};
  int buckets = 0;
  int entries = 0;
};

// heavy-path walk: from start, step to the child holding more keys (ties to the 0 child) and
// score every node passed; a negative score rejects the node, the first of equal scores wins
template <class Score>
bool heavyPath(const std::vector<Prefix>& keys, const Prefix& start, int maxLen, Score score, Prefix& best) {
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
    if (value >= 0 && value < bestScore) {
      bestScore = value;
      best = node;
      found = true;
    }
  }
  return found;
}

inline int rowsFor(int pivots) { return (pivots + kRowPivots - 1) / kRowPivots; }

class Alpm {
 public:
  Alpm(int keyBits, int buckets, const Policy& policy)
      : keyBits_(keyBits), policy_(policy), buckets_(buckets), banks_(kL2Banks, Pool<Row>(kL2BankRows)) {}

  // the engine plans a whole insert before its first write, so a failed insert changes nothing; the model
  // undoes the steps instead, from a copy taken while some resource is close enough to run out
  Status insert(const Prefix& route) {
    floor_ = policy_.reserve;
    deleting_ = false;
    bool close = buckets_.freeCount() < 8 || freeEntries() < 2;
    for (const Pool<Row>& bank : banks_) close = close || bank.freeCount() < policy_.reserve + 8;
    if (!close) {
      Status status = insertSteps(route);
      if (status != Status::ok && status != Status::exists) {
        std::fprintf(stderr, "insert failed with room left\n");
        std::abort();
      }
      return status;
    }
    Alpm saved = *this;
    Status status = insertSteps(route);
    if (status != Status::ok) *this = saved;
    return status;
  }

  // a delete fails only when the rows for its default and pivot updates are missing, which needs more than
  // the reserve's worth of deletes in one transaction; the merges are skipped when they find no room
  bool remove(const Prefix& route) {
    floor_ = 0;
    deleting_ = true;
    int e = findEntry(route);
    if (e < 0) return false;
    Loc v = findPivot(e, route);
    if (!v.ok()) return false;
    int b = pivotAt(e, v).bucket;
    if (b < 0) return false;
    Bucket& bucket = buckets_[b];
    int slot = -1;
    for (int i = 0; i < bucket.count; ++i) {
      if (bucket.routes[i] == route) slot = i;
    }
    if (slot < 0) return false;

    // defaults that named the route fall back to the next shorter route covering it
    Prefix next;
    bool hasNext = longestCovering(bucket, route, next);
    if (!hasNext && pivotAt(e, v).hasDef) {
      next = pivotAt(e, v).def;
      hasNext = true;
    }
    Need need;
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (p.hasDef && p.def == route) addWrite(e, loc.bank, need);
    });
    bool emptied = bucket.count == 1;
    bool ownRoot = pivotAt(e, v).key == l1_[e].key;
    if (emptied && (ownRoot || banks_[v.bank][l1_[e].row[v.bank]].count > 1)) addWrite(e, v.bank, need);
    if (!fits(e, need)) return false;

    // the freed slot is reusable after settle, so this model only deletes in one-command transactions
    bucket.routes[slot] = bucket.routes[bucket.count - 1];
    --bucket.count;
    --routes_;
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (!p.hasDef || p.def != route) return;
      Pivot& written = writePivot(e, loc);
      written.hasDef = hasNext;
      written.def = next;
    });
    for (int f = 0; f < kL1Entries; ++f) {
      if (!l1_[f].used || !l1_[f].hasDef || l1_[f].def != route) continue;
      l1_[f].hasDef = hasNext || l1_[e].hasDef;
      l1_[f].def = hasNext ? next : l1_[e].def;
    }

    if (emptied) dropBucket(e, v);

    // merges keep the reserve like inserts
    floor_ = policy_.reserve;
    if (!emptied && policy_.bucketMerge) {
      mergeBucket(e, v);
    }
    if (policy_.entryMerge && l1_[e].parent >= 0) mergeInto(e, l1_[e].parent);
    if (l1_[e].used && !holdsRoute(e)) releaseEntry(e);
    return true;
  }

  void commit() {
    int kind = deleting_ ? 1 : 0;
    int rows = 0;
    for (const Pool<Row>& bank : banks_) {
      rows += bank.takenSinceCommit();
      counts_.peakRowsBank[kind] = std::max(counts_.peakRowsBank[kind], bank.takenSinceCommit());
    }
    counts_.peakRows[kind] = std::max(counts_.peakRows[kind], rows);
    counts_.peakBuckets[kind] = std::max(counts_.peakBuckets[kind], buckets_.takenSinceCommit());
    buckets_.commit();
    for (Pool<Row>& bank : banks_) bank.commit();
    for (int e : l1Retired_) l1_[e].held = false;
    l1Retired_.clear();
  }

  Stats stats() const {
    Stats s = counts_;
    s.routes = routes_;
    s.l1Used = l1Used_;
    s.bucketsUsed = buckets_.usedCount();
    for (const Pool<Row>& bank : banks_) s.rowsUsed += bank.usedCount();
    for (int e = 0; e < kL1Entries; ++e) {
      if (l1_[e].used) s.pivots += pivotCount(e);
    }
    return s;
  }

  int l1Used() const { return l1Used_; }
  bool entryUsed(int e) const { return l1_[e].used; }
  int bankFree(int bank) const { return banks_[bank].freeCount(); }

  // entries by rows held, pivots per entry and routes per bucket
  void histograms(std::vector<int>& perRows, std::vector<int>& perEntry, std::vector<int>& perBucket,
                  int& spanning) const {
    perRows.assign(kL2Banks + 1, 0);
    perEntry.assign(kEntryPivots + 1, 0);
    perBucket.assign(kBucketSlots + 1, 0);
    spanning = 0;
    for (int e = 0; e < kL1Entries; ++e) {
      if (!l1_[e].used) continue;
      ++perRows[rowCount(e)];
      ++perEntry[pivotCount(e)];
      spanning += l1_[e].key.len < kVrfBits;
      forPivots(e, [&](Loc, const Pivot& p) {
        if (p.bucket >= 0) ++perBucket[buckets_[p.bucket].count];
      });
    }
  }

  // one route of the entry, for the churn runs
  bool firstRoute(int e, Prefix& route) const {
    bool found = false;
    forPivots(e, [&](Loc, const Pivot& p) {
      if (!found && p.bucket >= 0 && buckets_[p.bucket].count > 0) {
        route = buckets_[p.bucket].routes[0];
        found = true;
      }
    });
    return found;
  }

  // structural invariants, empty when they hold
  std::string check(const std::vector<Prefix>& live) const {
    char text[256];
    std::unordered_set<Prefix, PrefixHash> routeSet(live.begin(), live.end());
    auto expectDefault = [&](const Prefix& key, int shortest, Prefix& def) {
      for (int len = key.len - 1; len >= std::max(shortest, kVrfBits + 1); --len) {
        if (routeSet.count(truncate(key, len))) {
          def = truncate(key, len);
          return true;
        }
      }
      return false;
    };
    auto sameDefault = [](bool hasA, const Prefix& a, bool hasB, const Prefix& b) {
      return hasA == hasB && (!hasA || a == b);
    };
    for (const Prefix& route : live) {
      int e = findEntry(route);
      if (e < 0) return "route without an entry";
      Loc v = findPivot(e, route);
      if (!v.ok() || pivotAt(e, v).bucket < 0) return "route without a bucket";
      const Bucket& bucket = buckets_[pivotAt(e, v).bucket];
      bool found = false;
      for (int i = 0; i < bucket.count; ++i) found = found || bucket.routes[i] == route;
      if (!found) return "route not in the bucket of its longest pivot";
    }

    long placed = 0;
    int entries = 0;
    int bucketsSeen = 0;
    std::array<int, kL2Banks> rowsSeen{};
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
      Prefix def;
      bool hasDef = entry.key.len >= kVrfBits && expectDefault(entry.key, 0, def);
      if (!sameDefault(entry.hasDef, entry.def, hasDef, def)) return "wrong l1 default";
      int index = -1;
      for (int bank = 0; bank < kL2Banks; ++bank) {
        if (entry.row[bank] < 0) continue;
        ++rowsSeen[bank];
        const Row& row = banks_[bank][entry.row[bank]];
        int valid = 0;
        for (const Pivot& p : row.slots) valid += p.valid;
        if (!row.used || valid != row.count) return "bad row";
        if (valid == 0) return "empty row kept";
        if (policy_.sameIndex && index >= 0 && entry.row[bank] != index) return "rows at different indices";
        index = entry.row[bank];
      }
      bool ownRoot = entry.key.len < kVrfBits;
      std::vector<Prefix> seen;
      std::string error;
      forPivots(e, [&](Loc loc, const Pivot& pivot) {
        if (!error.empty()) return;
        if (pivot.key.len < kVrfBits || !covers(entry.key, pivot.key)) error = "pivot outside its entry";
        if (findEntry(pivot.key) != e) error = "pivot shadowed by a longer entry";
        if (truncate(pivot.key, pivot.key.len) != pivot.key) error = "pivot not normalized";
        for (const Prefix& other : seen) {
          if (other == pivot.key) error = "duplicate pivot";
        }
        seen.push_back(pivot.key);
        ownRoot = ownRoot || pivot.key == entry.key;
        Prefix expected;
        bool hasExpected = expectDefault(pivot.key, entry.key.len, expected);
        if (!sameDefault(pivot.hasDef, pivot.def, hasExpected, expected)) error = "wrong pivot default";
        if (pivot.bucket < 0) {
          if (pivot.key != entry.key) error = "pivot without a bucket";
          return;
        }
        if (owner[pivot.bucket] >= 0) error = "bucket shared";
        owner[pivot.bucket] = e;
        ++bucketsSeen;
        const Bucket& bucket = buckets_[pivot.bucket];
        if (!bucket.used || bucket.count < 0 || bucket.count > kBucketSlots) error = "bad bucket";
        for (int k = 0; k < bucket.count; ++k) {
          const Prefix& route = bucket.routes[k];
          Loc found = findPivot(e, route);
          if (findEntry(route) != e || found.bank != loc.bank || found.slot != loc.slot) {
            error = "route in the wrong bucket";
          }
        }
        placed += bucket.count;
      });
      if (!error.empty()) return error;
      if (!ownRoot) return "entry without its root pivot";
    }
    if (placed != static_cast<long>(live.size()) || routes_ != static_cast<int>(live.size())) {
      return "route count mismatch";
    }
    if (entries != l1Used_) return "l1 count mismatch";
    if (bucketsSeen != buckets_.heldCount()) return "bucket leak";
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (rowsSeen[bank] != banks_[bank].heldCount()) return "row leak";
    }
    return "";
  }

 private:
  Status insertSteps(const Prefix& route) {
    for (int step = 0; step < 8; ++step) {
      int e = findEntry(route);
      if (e < 0) {
        Status status = createTop();
        if (status != Status::ok) return status;
        continue;
      }

      // no pivot covers the route: vrf root under a vrf-spanning entry
      Loc v = findPivot(e, route);
      if (!v.ok()) {
        Loc at;
        int grow = -1;
        Need need;
        if (!placeNew(e, -1, need, at, grow)) {
          Status status = splitEntry(e);
          if (status != Status::ok) return status;
          continue;
        }
        if (!fits(e, need)) return Status::l2Full;
        putPivot(e, at, grow, Pivot{true, vrfRoot(route), -1, false, Prefix()});
        continue;
      }

      // pivot without a bucket
      int b = pivotAt(e, v).bucket;
      if (b < 0) {
        Need need;
        need.buckets = 1;
        addWrite(e, v.bank, need);
        if (buckets_.freeCount() < 1) return Status::l3Full;
        if (!fits(e, need)) return Status::l2Full;
        int fresh = buckets_.take();
        writePivot(e, v).bucket = fresh;
        continue;
      }

      Bucket& bucket = buckets_[b];
      for (int i = 0; i < bucket.count; ++i) {
        if (bucket.routes[i] == route) return Status::exists;
      }
      Need need = insertDefaultNeed(e, route);
      if (bucket.count < kBucketSlots) {
        if (!fits(e, need)) return Status::l2Full;
        bucket.routes[bucket.count++] = route;
        applyInsertDefaults(e, route);
        ++routes_;
        return Status::ok;
      }

      // bucket split, the new pivot goes into the row of the split pivot when it has room
      Prefix node;
      if (!chooseBucketSplit(pivotAt(e, v).key, bucket, route, node)) return Status::noSplit;
      need.buckets = 1 + buckets_.copyCost(b);
      addWrite(e, v.bank, need);
      Loc at;
      int grow = -1;
      if (!placeNew(e, v.bank, need, at, grow)) {
        Status status = splitEntry(e);
        if (status != Status::ok) return status;
        continue;
      }
      if (buckets_.freeCount() < need.buckets) return Status::l3Full;
      if (!fits(e, need)) return Status::l2Full;
      splitBucket(e, v, node, route, at, grow);
      applyInsertDefaults(e, route);
      ++routes_;
      return Status::ok;
    }
    std::fprintf(stderr, "insert did not settle\n");
    std::abort();
  }

  // longest route of a bucket that covers key and is shorter than it
  static bool longestCovering(const Bucket& bucket, const Prefix& key, Prefix& best) {
    bool found = false;
    for (int i = 0; i < bucket.count; ++i) {
      const Prefix& r = bucket.routes[i];
      if (r.len < key.len && covers(r, key) && (!found || r.len > best.len)) {
        best = r;
        found = true;
      }
    }
    return found;
  }

  // an inserted route becomes the default of every longer pivot of its entry and every longer l1 entry that
  // it covers, where it is longer than the current default
  static bool takesDefault(const Prefix& route, const Prefix& key, bool hasDef, const Prefix& def) {
    return key.len > route.len && covers(route, key) && (!hasDef || def.len < route.len);
  }

  Need insertDefaultNeed(int e, const Prefix& route) const {
    Need need;
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (takesDefault(route, p.key, p.hasDef, p.def)) addWrite(e, loc.bank, need);
    });
    return need;
  }

  void applyInsertDefaults(int e, const Prefix& route) {
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (!takesDefault(route, p.key, p.hasDef, p.def)) return;
      Pivot& written = writePivot(e, loc);
      written.hasDef = true;
      written.def = route;
    });
    for (int f = 0; f < kL1Entries; ++f) {
      if (!l1_[f].used || !takesDefault(route, l1_[f].key, l1_[f].hasDef, l1_[f].def)) continue;
      l1_[f].hasDef = true;
      l1_[f].def = route;
    }
  }

  // lookups over the flops and the entry's rows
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

  template <class Visit>
  void forPivots(int e, Visit visit) const {
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] < 0) continue;
      const Row& row = banks_[bank][l1_[e].row[bank]];
      for (int slot = 0; slot < kRowPivots; ++slot) {
        if (row.slots[slot].valid) visit(Loc{bank, slot}, row.slots[slot]);
      }
    }
  }

  const Pivot& pivotAt(int e, Loc loc) const { return banks_[loc.bank][l1_[e].row[loc.bank]].slots[loc.slot]; }

  int pivotCount(int e) const {
    int count = 0;
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] >= 0) count += banks_[bank][l1_[e].row[bank]].count;
    }
    return count;
  }

  int rowCount(int e) const {
    int count = 0;
    for (int bank = 0; bank < kL2Banks; ++bank) count += l1_[e].row[bank] >= 0;
    return count;
  }

  std::vector<Pivot> pivots(int e) const {
    std::vector<Pivot> list;
    forPivots(e, [&](Loc, const Pivot& p) { list.push_back(p); });
    return list;
  }

  Loc findPivot(int e, const Prefix& key) const {
    Loc best;
    int bestLen = -1;
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (covers(p.key, key) && p.key.len > bestLen) {
        best = loc;
        bestLen = p.key.len;
      }
    });
    return best;
  }

  // longest pivot strictly shorter than key that covers it
  Loc findAnchor(int e, const Prefix& key) const {
    Loc best;
    int bestLen = -1;
    forPivots(e, [&](Loc loc, const Pivot& p) {
      if (p.key.len < key.len && covers(p.key, key) && p.key.len > bestLen) {
        best = loc;
        bestLen = p.key.len;
      }
    });
    return best;
  }

  bool holdsRoute(int e) const {
    bool found = false;
    forPivots(e, [&](Loc, const Pivot& p) { found = found || (p.bucket >= 0 && buckets_[p.bucket].count > 0); });
    return found;
  }

  // row accounting: a write copies a committed row into a new row of the same bank
  bool rowFresh(int e, int bank) const {
    int index = l1_[e].row[bank];
    return index >= 0 && banks_[bank][index].fresh;
  }

  bool entryFresh(int e) const {
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] >= 0 && !rowFresh(e, bank)) return false;
    }
    return true;
  }

  void addWrite(int e, int bank, Need& need) const {
    if (policy_.sameIndex) {
      // a copy moves every row of the entry to a new common index
      if (entryFresh(e)) return;
      for (int b = 0; b < kL2Banks; ++b) need.rows[b] = std::max(need.rows[b], l1_[e].row[b] >= 0 ? 1 : 0);
      return;
    }
    if (!rowFresh(e, bank)) need.rows[bank] = std::max(need.rows[bank], 1);
  }

  int freeAfter(int bank, const Need& need) const { return banks_[bank].freeCount() - need.rows[bank]; }

  // a common free index for the given banks, lowest first
  int commonIndex(const std::array<bool, kL2Banks>& want) const {
    for (int index = 0; index < kL2BankRows; ++index) {
      bool free = true;
      for (int bank = 0; bank < kL2Banks; ++bank) free = free && (!want[bank] || banks_[bank].isFree(index));
      if (free) return index;
    }
    return -1;
  }

  std::array<bool, kL2Banks> banksOf(int e) const {
    std::array<bool, kL2Banks> used{};
    for (int bank = 0; bank < kL2Banks; ++bank) used[bank] = l1_[e].row[bank] >= 0;
    return used;
  }

  bool fits(int e, const Need& need) const {
    if (l1Used_ + need.entries > kL1Entries) return false;
    if (policy_.sameIndex && e >= 0) {
      std::array<bool, kL2Banks> want{};
      bool any = false;
      for (int bank = 0; bank < kL2Banks; ++bank) {
        want[bank] = need.rows[bank] > 0;
        any = any || want[bank];
      }
      if (!any) return true;
      if (entryFresh(e) && l1_[e].row[firstBank(e)] >= 0) {
        int index = l1_[e].row[firstBank(e)];
        for (int bank = 0; bank < kL2Banks; ++bank) {
          if (want[bank] && l1_[e].row[bank] < 0 && !banks_[bank].isFree(index)) return false;
        }
        return true;
      }
      return commonIndex(want) >= 0;
    }
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (banks_[bank].freeCount() - need.rows[bank] < floor_) return false;
    }
    return true;
  }

  int firstBank(int e) const {
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] >= 0) return bank;
    }
    return 0;
  }

  // bank for a new row: most free rows after the planned ones, ties to the lower bank
  int pickBank(const std::array<bool, kL2Banks>& excluded, const Need& need, int reserve) const {
    int best = -1;
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (excluded[bank]) continue;
      int free = freeAfter(bank, need);
      if (free > reserve && (best < 0 || free > freeAfter(best, need))) best = bank;
    }
    return best;
  }

  // same-index naming grows only into a bank that is free at the entry's index
  int pickGrowBank(int e, const Need& need) const {
    std::array<bool, kL2Banks> owned = banksOf(e);
    if (!policy_.sameIndex || rowCount(e) == 0) return pickBank(owned, need, floor_);
    int best = -1;
    int index = l1_[e].row[firstBank(e)];
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (owned[bank] || freeAfter(bank, need) <= floor_) continue;
      if (!banks_[bank].isFree(index) && entryFresh(e)) continue;
      if (best < 0 || freeAfter(bank, need) > freeAfter(best, need)) best = bank;
    }
    return best;
  }

  // slot for one more pivot: the preferred row, else the lowest bank with room, else a new row
  bool placeNew(int e, int preferBank, Need& need, Loc& at, int& grow) const {
    at = Loc();
    grow = -1;
    auto roomIn = [&](int bank) {
      int index = l1_[e].row[bank];
      if (index < 0) return -1;
      const Row& row = banks_[bank][index];
      for (int slot = 0; slot < kRowPivots; ++slot) {
        if (!row.slots[slot].valid) return slot;
      }
      return -1;
    };
    if (preferBank >= 0 && roomIn(preferBank) >= 0) {
      at = Loc{preferBank, roomIn(preferBank)};
    } else {
      for (int bank = 0; bank < kL2Banks && !at.ok(); ++bank) {
        if (roomIn(bank) >= 0) at = Loc{bank, roomIn(bank)};
      }
    }
    if (at.ok()) {
      addWrite(e, at.bank, need);
      return true;
    }
    if (rowCount(e) >= kL2Banks) return false;
    grow = pickGrowBank(e, need);
    if (grow < 0) return false;
    if (policy_.sameIndex) {
      addWrite(e, 0, need);
      need.rows[grow] = std::max(need.rows[grow], 1);
    } else {
      need.rows[grow] += 1;
    }
    return true;
  }

  Row& writeRow(int e, int bank) {
    if (policy_.sameIndex) return writeRowSameIndex(e, bank);
    int& index = l1_[e].row[bank];
    if (!banks_[bank][index].fresh) ++counts_.rowWrites;
    index = banks_[bank].rewrite(index);
    return banks_[bank][index];
  }

  // same-index naming moves the whole entry to a new index on its first write in a transaction
  Row& writeRowSameIndex(int e, int bank) {
    if (!entryFresh(e)) {
      std::array<bool, kL2Banks> want = banksOf(e);
      int index = commonIndex(want);
      if (index < 0) std::abort();
      for (int b = 0; b < kL2Banks; ++b) {
        if (!want[b]) continue;
        int copy = banks_[b].take(index);
        banks_[b][copy] = banks_[b][l1_[e].row[b]];
        banks_[b][copy].fresh = true;
        banks_[b].retire(l1_[e].row[b]);
        l1_[e].row[b] = copy;
        ++counts_.rowWrites;
      }
    }
    return banks_[bank][l1_[e].row[bank]];
  }

  Pivot& writePivot(int e, Loc loc) { return writeRow(e, loc.bank).slots[loc.slot]; }

  int addRow(int e, int bank) {
    int index;
    if (policy_.sameIndex) {
      int any = firstBank(e);
      if (rowCount(e) > 0) writeRowSameIndex(e, any);
      if (rowCount(e) > 0 && banks_[bank].isFree(l1_[e].row[any])) {
        index = banks_[bank].take(l1_[e].row[any]);
      } else if (rowCount(e) > 0) {
        // the index is taken in the new bank: move the entry
        std::array<bool, kL2Banks> want = banksOf(e);
        want[bank] = true;
        int target = commonIndex(want);
        if (target < 0) std::abort();
        for (int b = 0; b < kL2Banks; ++b) {
          if (l1_[e].row[b] < 0) continue;
          int copy = banks_[b].take(target);
          banks_[b][copy] = banks_[b][l1_[e].row[b]];
          banks_[b][copy].fresh = true;
          banks_[b].retire(l1_[e].row[b]);
          l1_[e].row[b] = copy;
          ++counts_.rowWrites;
        }
        index = banks_[bank].take(target);
      } else {
        std::array<bool, kL2Banks> want{};
        want[bank] = true;
        index = banks_[bank].take(commonIndex(want));
      }
    } else {
      index = banks_[bank].take();
    }
    l1_[e].row[bank] = index;
    ++counts_.rowWrites;
    return index;
  }

  void putPivot(int e, Loc at, int grow, const Pivot& pivot) {
    if (grow >= 0) {
      addRow(e, grow);
      at = Loc{grow, 0};
      ++counts_.grows;
    }
    Row& row = writeRow(e, at.bank);
    row.slots[at.slot] = pivot;
    ++row.count;
  }

  // a row left without pivots is dropped instead of copied
  void removePivot(int e, Loc loc) {
    int index = l1_[e].row[loc.bank];
    if (banks_[loc.bank][index].count == 1) {
      banks_[loc.bank].retire(index);
      l1_[e].row[loc.bank] = -1;
      return;
    }
    Row& row = writeRow(e, loc.bank);
    row.slots[loc.slot] = Pivot();
    --row.count;
  }

  int freeEntries() const {
    int count = 0;
    for (const L1Entry& entry : l1_) count += !entry.used && !entry.held;
    return count;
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
    l1_[e] = L1Entry{};
    l1_[e].used = true;
    ++l1Used_;
    for (int i = 0; i < kL1Entries; ++i) {
      if (i != e && l1_[i].used && l1_[i].parent < 0) l1_[i].parent = e;
    }
    return Status::ok;
  }

  // a pack lays the pivots 16 to a row into new rows, each in the bank with the most free rows that the
  // pack has not used yet, and frees every old row of the entry
  void planPack(int e, int count, Need& need, std::array<int, kL2Banks>& banks, bool& ok) const {
    int rows = rowsFor(count);
    banks.fill(0);
    ok = true;
    int placed = 0;
    if (!policy_.sameIndex) {
      std::array<bool, kL2Banks> excluded{};
      for (; placed < rows; ++placed) {
        int bank = pickBank(excluded, need, floor_);
        if (bank < 0) {
          ok = false;
          return;
        }
        banks[bank] = 1;
        excluded[bank] = true;
        need.rows[bank] += 1;
      }
      return;
    }
    for (int bank = 0; bank < kL2Banks && placed < rows; ++bank) {
      if (e >= 0 && l1_[e].row[bank] >= 0) {
        banks[bank] = 1;
        ++placed;
      }
    }
    if (policy_.sameIndex) {
      // the packed rows go to one new common index unless the entry is fresh
      std::array<bool, kL2Banks> excluded{};
      for (int bank = 0; bank < kL2Banks; ++bank) excluded[bank] = banks[bank] != 0;
      while (placed < rows) {
        int bank = pickBank(excluded, need, floor_);
        if (bank < 0) {
          ok = false;
          return;
        }
        banks[bank] = 1;
        excluded[bank] = true;
        ++placed;
      }
      bool fresh = e >= 0 && entryFresh(e) && rowCount(e) > 0;
      for (int bank = 0; bank < kL2Banks; ++bank) {
        if (banks[bank] && !(fresh && l1_[e].row[bank] >= 0)) need.rows[bank] += 1;
      }
    }
  }

  bool sameIndexFits(const std::vector<std::pair<int, std::array<int, kL2Banks>>>& packs) const {
    // each packed entry needs its own common index; check them one after the other
    std::vector<std::vector<bool>> taken(kL2Banks);
    for (int bank = 0; bank < kL2Banks; ++bank) {
      taken[bank].resize(kL2BankRows);
      for (int index = 0; index < kL2BankRows; ++index) taken[bank][index] = !banks_[bank].isFree(index);
    }
    for (const auto& pack : packs) {
      int e = pack.first;
      bool fresh = e >= 0 && entryFresh(e) && rowCount(e) > 0;
      if (fresh) {
        int index = l1_[e].row[firstBank(e)];
        bool ok = true;
        for (int bank = 0; bank < kL2Banks; ++bank) {
          if (pack.second[bank] && l1_[e].row[bank] < 0 && taken[bank][index]) ok = false;
        }
        if (ok) {
          for (int bank = 0; bank < kL2Banks; ++bank) {
            if (pack.second[bank]) taken[bank][index] = true;
          }
          continue;
        }
      }
      int found = -1;
      for (int index = 0; index < kL2BankRows && found < 0; ++index) {
        bool free = true;
        for (int bank = 0; bank < kL2Banks; ++bank) free = free && (!pack.second[bank] || !taken[bank][index]);
        if (free) found = index;
      }
      if (found < 0) return false;
      for (int bank = 0; bank < kL2Banks; ++bank) {
        if (pack.second[bank]) taken[bank][found] = true;
      }
    }
    return true;
  }

  void applyPack(int e, const std::vector<Pivot>& list, const std::array<int, kL2Banks>& banks) {
    if (policy_.sameIndex) {
      applyPackSameIndex(e, list, banks);
      return;
    }
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] < 0) continue;
      banks_[bank].retire(l1_[e].row[bank]);
      l1_[e].row[bank] = -1;
    }
    size_t next = 0;
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (!banks[bank]) continue;
      Row& row = banks_[bank][addRow(e, bank)];
      row.slots.fill(Pivot());
      row.count = 0;
      while (row.count < kRowPivots && next < list.size()) row.slots[row.count++] = list[next++];
    }
    if (next != list.size()) std::abort();
  }

  void applyPackSameIndex(int e, const std::vector<Pivot>& list, const std::array<int, kL2Banks>& banks) {
    bool fresh = entryFresh(e) && rowCount(e) > 0;
    int index = fresh ? l1_[e].row[firstBank(e)] : -1;
    std::array<bool, kL2Banks> want{};
    for (int bank = 0; bank < kL2Banks; ++bank) want[bank] = banks[bank] != 0;
    if (fresh) {
      for (int bank = 0; bank < kL2Banks; ++bank) {
        if (want[bank] && l1_[e].row[bank] < 0 && !banks_[bank].isFree(index)) fresh = false;
      }
    }
    if (!fresh) index = commonIndex(want);
    if (index < 0) std::abort();
    for (int bank = 0; bank < kL2Banks; ++bank) {
      int old = l1_[e].row[bank];
      if (old >= 0 && !(fresh && want[bank])) {
        banks_[bank].retire(old);
        l1_[e].row[bank] = -1;
      }
    }
    size_t next = 0;
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (!want[bank]) continue;
      if (l1_[e].row[bank] < 0) {
        l1_[e].row[bank] = banks_[bank].take(index);
        ++counts_.rowWrites;
      }
      Row& row = banks_[bank][l1_[e].row[bank]];
      row.slots.fill(Pivot());
      row.count = 0;
      while (row.count < kRowPivots && next < list.size()) row.slots[row.count++] = list[next++];
    }
    if (next != list.size()) std::abort();
  }

  bool packFits(int e, const Need& need, const std::vector<std::pair<int, std::array<int, kL2Banks>>>& packs) const {
    if (l1Used_ + need.entries > kL1Entries) return false;
    if (policy_.sameIndex) return sameIndexFits(packs);
    (void)e;
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (banks_[bank].freeCount() - need.rows[bank] < floor_) return false;
    }
    return true;
  }

  // the split node is a pivot or shorter than the vrf bits, so the pivots under it move with their buckets
  Status splitEntry(int e) {
    std::vector<Pivot> all = pivots(e);
    std::vector<Prefix> keys;
    for (const Pivot& p : all) keys.push_back(p.key);
    int total = static_cast<int>(all.size());
    auto isKey = [&](const Prefix& node) {
      for (const Pivot& p : all) {
        if (p.key == node) return true;
      }
      return false;
    };
    auto score = [&](const Prefix& node, int count) {
      if (node.len >= kVrfBits && !isKey(node)) return -1;
      int kept = total - count;
      if (count < 1 || kept < 1 || count > kEntryPivots - 1 || kept > kEntryPivots - 1) return -1;
      return std::abs(count - kept);
    };
    Prefix node;
    if (!heavyPath(keys, l1_[e].key, keyBits_, score, node)) return Status::noSplit;
    int f = freeEntry();
    if (f < 0) return Status::l1Full;

    std::vector<Pivot> stay;
    std::vector<Pivot> go;
    bool rootDef = false;
    Prefix rootDefRoute;
    for (const Pivot& p : all) {
      if (!covers(node, p.key)) {
        stay.push_back(p);
        continue;
      }
      if (p.key == node) {
        rootDef = p.hasDef;
        rootDefRoute = p.def;
      }
      Pivot moved = p;
      if (moved.hasDef && moved.def.len < node.len) moved.hasDef = false;
      go.push_back(moved);
    }

    // the old entry's rows are planned before the new entry's
    Need need;
    need.entries = 1;
    std::array<int, kL2Banks> stayBanks{};
    std::array<int, kL2Banks> goBanks{};
    bool ok = true;
    planPack(e, static_cast<int>(stay.size()), need, stayBanks, ok);
    if (ok) planPack(-1, static_cast<int>(go.size()), need, goBanks, ok);
    if (!ok || !packFits(e, need, {{e, stayBanks}, {-1, goBanks}})) return Status::l2Full;

    l1_[f] = L1Entry{};
    l1_[f].used = true;
    l1_[f].key = node;
    l1_[f].parent = e;
    if (node.len >= kVrfBits) {
      l1_[f].hasDef = rootDef || l1_[e].hasDef;
      l1_[f].def = rootDef ? rootDefRoute : l1_[e].def;
    }
    ++l1Used_;
    applyPack(f, go, goBanks);
    applyPack(e, stay, stayBanks);

    // entries under the node move to the new parent
    for (int i = 0; i < kL1Entries; ++i) {
      if (i != f && l1_[i].used && l1_[i].parent == e && covers(node, l1_[i].key)) l1_[i].parent = f;
    }
    ++counts_.entrySplits;
    return Status::ok;
  }

  bool chooseBucketSplit(const Prefix& pivot, const Bucket& bucket, const Prefix& route, Prefix& node) const {
    std::vector<Prefix> keys(bucket.routes.begin(), bucket.routes.begin() + bucket.count);
    keys.push_back(route);
    int total = static_cast<int>(keys.size());
    auto score = [&](const Prefix&, int count) {
      if (count < 1 || count > kBucketSlots || total - count > kBucketSlots) return -1;
      return std::abs(2 * count - total);
    };
    return heavyPath(keys, pivot, keyBits_, score, node);
  }

  void splitBucket(int e, Loc v, const Prefix& node, const Prefix& route, Loc at, int grow) {
    int old = pivotAt(e, v).bucket;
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

    // the new pivot's default is the longest route left above it, else the split pivot's default
    Pivot added{true, node, moved, pivotAt(e, v).hasDef, pivotAt(e, v).def};
    for (const Prefix& r : routes) {
      if (r.len < node.len && covers(r, node) && (!added.hasDef || r.len > added.def.len)) {
        added.hasDef = true;
        added.def = r;
      }
    }
    writePivot(e, v).bucket = kept;
    putPivot(e, at, grow, added);
    ++counts_.bucketSplits;
  }

  // a bucket left empty is freed and its pivot removed; the entry's own root only loses the bucket
  void dropBucket(int e, Loc v) {
    buckets_.retire(pivotAt(e, v).bucket);
    if (pivotAt(e, v).key == l1_[e].key) {
      writePivot(e, v).bucket = -1;
    } else {
      removePivot(e, v);
    }
  }

  // merge a bucket into the bucket of its anchor
  bool mergeBucket(int e, Loc v) {
    Loc a = findAnchor(e, pivotAt(e, v).key);
    if (!a.ok()) return false;
    int from = pivotAt(e, v).bucket;
    int into = pivotAt(e, a).bucket;
    int total = buckets_[from].count + (into >= 0 ? buckets_[into].count : 0);
    if (total > policy_.bucketMergeLimit) return false;
    Need need;
    need.buckets = into >= 0 ? buckets_.copyCost(into) : 0;
    addWrite(e, a.bank, need);
    if (banks_[v.bank][l1_[e].row[v.bank]].count > 1 || v.bank == a.bank) addWrite(e, v.bank, need);
    if (buckets_.freeCount() < need.buckets || !fits(e, need)) return false;

    // an anchor without a bucket takes the bucket as it is
    int target = from;
    if (into >= 0) {
      target = buckets_.rewrite(into);
      const Bucket& source = buckets_[from];
      Bucket& merged = buckets_[target];
      for (int i = 0; i < source.count; ++i) merged.routes[merged.count++] = source.routes[i];
      buckets_.retire(from);
    }

    writePivot(e, a).bucket = target;
    removePivot(e, v);
    ++counts_.bucketMerges;
    return true;
  }

  // move every pivot of child into the rows of its parent and free the child; the child's root is dropped
  // when it has no bucket, and a moved pivot without a default takes the child's default if the parent allows it
  bool mergeInto(int child, int parent) {
    std::vector<Pivot> list = pivots(parent);
    const L1Entry& lower = l1_[child];
    for (Pivot p : pivots(child)) {
      if (p.bucket < 0) continue;
      if (!p.hasDef && lower.hasDef && lower.def.len >= l1_[parent].key.len) {
        p.hasDef = true;
        p.def = lower.def;
      }
      list.push_back(p);
    }
    if (static_cast<int>(list.size()) > policy_.entryMergeLimit) return false;
    Need need;
    std::array<int, kL2Banks> banks{};
    bool ok = true;
    planPack(parent, static_cast<int>(list.size()), need, banks, ok);
    if (!ok || !packFits(parent, need, {{parent, banks}})) return false;
    applyPack(parent, list, banks);
    releaseEntry(child);
    ++counts_.entryMerges;
    return true;
  }

  void releaseEntry(int e) {
    for (int i = 0; i < kL1Entries; ++i) {
      if (l1_[i].used && l1_[i].parent == e) l1_[i].parent = l1_[e].parent;
    }
    for (int bank = 0; bank < kL2Banks; ++bank) {
      if (l1_[e].row[bank] >= 0) banks_[bank].retire(l1_[e].row[bank]);
    }
    l1_[e] = L1Entry{};
    l1_[e].held = true;
    l1Retired_.push_back(e);
    --l1Used_;
  }

  int keyBits_;
  Policy policy_;
  Pool<Bucket> buckets_;
  std::vector<Pool<Row>> banks_;
  std::array<L1Entry, kL1Entries> l1_{};
  std::vector<int> l1Retired_;
  int l1Used_ = 0;
  int routes_ = 0;
  int floor_ = 0;
  bool deleting_ = false;
  Stats counts_;
};

}  // namespace kc_alpm
