#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

namespace kc {

constexpr int kBanks = 8;
constexpr int kRows = 1024;
constexpr int kSlots = 4;
constexpr int kTableSlots = kBanks * kRows * kSlots;
constexpr int kStash = 64;
constexpr int kStashOverflow = 60;
constexpr int kCodewordBits = 111;
constexpr int kCuckooBoundMax = 64;
constexpr uint16_t kLfsrReset = 0xACE1;

enum Opcode : uint8_t { kEmInsert = 0x10, kEmDelete = 0x11, kRehash = 0x40 };
constexpr uint16_t kRehashEndInfo = 1024;
enum Code : uint8_t {
  kOk = 0,
  kTableFull = 1,
  kChainTooLong = 2,
  kUnsupportedMask = 3,
  kNotFound = 4,
  kUncorrectable = 5,
  kAborted = 6,
  kTxnTooLarge = 7,
  kBadCommand = 8
};

struct Sel {
  uint8_t pv_byte = 0;
  uint8_t mask = 0;
};

struct Profile {
  bool em_enable = false, em_wide = false, lpm_enable = false, lpm_ipv6 = false, acl_enable = false, acl_wide = false;
  uint16_t lpm_vrf = 0;
  uint16_t acl_range_mask = 0;
  Sel em_sel[18];
  Sel lpm_sel[10];
  Sel acl_sel[38];
  std::array<uint32_t, 30> window_words() const;
  static Profile from_window(const std::array<uint32_t, 30>& words);
};

struct RangeCfg {
  bool enable = false;
  uint8_t pv_byte = 0;
  uint16_t low = 0, high = 0;
};

struct Pv {
  std::array<uint8_t, 64> bytes{};
};

struct EmKey {
  bool wide = false;
  std::array<uint8_t, 18> bytes{};
  bool operator==(const EmKey& other) const { return wide == other.wide && bytes == other.bytes; }
};

struct Record {
  uint16_t epoch = 0;
  uint8_t profile = 0;
  bool init_miss = false, em_valid = false, em_hit = false, em_stash = false, em_err = false;
  uint32_t em_result = 0;
  bool lpm_valid = false, lpm_hit = false, lpm_err = false;
  uint8_t lpm_source = 0;
  uint16_t lpm_nexthop = 0;
  bool acl_valid = false, acl_hit = false, acl_err = false, acl_overflow = false;
  uint32_t acl_action = 0;
  uint16_t acl_priority = 0, acl_rule_id = 0;
  uint16_t range_hits = 0;
  static Record unpack(const uint32_t* words);
  void pack(uint32_t* words) const;
  bool operator==(const Record& other) const;
  bool operator!=(const Record& other) const { return !(*this == other); }
};
std::string to_string(const Record& record);
std::string diff(const Record& got, const Record& want);

struct Receipt {
  uint8_t opcode = 0, code = 0;
  uint16_t cookie = 0, epoch = 0, info = 0;
  static Receipt unpack(uint64_t beat);
  uint64_t pack() const;
  bool operator==(const Receipt& other) const { return pack() == other.pack(); }
};

std::vector<uint64_t> cmd_em_insert(const EmKey& key, uint32_t result, bool is_static, uint16_t cookie);
std::vector<uint64_t> cmd_em_delete(const EmKey& key, uint16_t cookie);
std::vector<uint64_t> cmd_rehash(int way, uint32_t seed, uint16_t cookie);
// a receipt that answers no command
bool is_notice(const Receipt& r);

uint32_t crc32c(const uint8_t* data, size_t len);
uint32_t hash_mix(uint32_t x);

struct Bucket {
  int bank;
  int row;
};
std::array<Bucket, 4> em_candidates(const EmKey& key, uint32_t seed_a, uint32_t seed_b);

// free_masks: bit s set when slot s of candidate bucket b is free; narrow_masks: bit s set when slot s holds a
// valid 72-bit entry. bucket -1 means no room. a compacted placement moves the 72-bit entry of slot from into
// slot to and puts the 144-bit entry in slots 2 and 3
struct Placement {
  int bucket = -1;
  int slot = -1;
  bool compact = false;
  int from = -1, to = -1;
};
Placement place_in_buckets(const std::array<uint8_t, 4>& free_masks, bool wide,
                           const std::array<uint8_t, 4>& narrow_masks = {});

// the 16-bit lfsr of the cuckoo chain, x^16 + x^14 + x^13 + x^11 + 1
uint16_t lfsr_next(uint16_t r);

// key building
EmKey em_key(const Profile& profile, const Pv& pv);
uint16_t range_hits(const std::array<RangeCfg, 16>& ranges, const Profile& profile, const Pv& pv);
struct LpmKey {
  bool ipv6 = false;
  uint16_t vrf = 0;
  uint64_t address = 0;
};
LpmKey lpm_key(const Profile& profile, const Pv& pv);
std::vector<uint8_t> acl_key(const Profile& profile, const Pv& pv, uint16_t range_bits);

// what the last command did to the table
struct Trace {
  uint8_t code = 0;
  bool chain = false;
  bool rolled_back = false;
  int displacements = 0;
  int compactions = 0;
  // entries displaced by the chain, each once, in displacement order
  std::vector<EmKey> moved;
  // row writes in order (bank * 1024 + row), and the rows settled after the commit
  std::vector<int> writes;
  std::vector<int> settles;
};

struct ChainStats {
  uint64_t chains = 0, successes = 0, rollbacks = 0, displacements = 0, compactions = 0, longest = 0;
};

// where an entry sits at the committed epoch
struct Location {
  bool found = false;
  bool stash = false;
  int bank = -1, row = -1, slot = -1, entry = -1;
  uint32_t result = 0;
  bool is_static = false;
};

class Model {
 public:
  Model();
  void reset();
  void set_profile(int index, const Profile& p);
  void set_range(int n, const RangeCfg& r);
  void set_seeds(uint32_t a, uint32_t b);
  // register value; bits 6:0 are kept and a value above 64 is stored as 64
  void set_cuckoo_bound(int value);
  int cuckoo_bound() const { return bound_; }
  uint16_t lfsr() const { return lfsr_; }
  const Trace& last_trace() const { return trace_; }
  // what the command would do, with the model left unchanged; bound -1 keeps CUCKOO_BOUND
  Trace trial(const std::vector<uint64_t>& beats, int bound = -1);
  const ChainStats& chain_stats() const { return chain_stats_; }
  // seen is the block's receipt; after a rehash has started, the model takes its outcome wherever the
  // placement is no longer predictable, so loose() commands are given one
  Receipt command(const std::vector<uint64_t>& beats, const Receipt* seen = nullptr);
  // a rehash notice, applied when it is valid; returns what is wrong with it
  std::string notice(const Receipt& got);
  bool loose() const { return loose_; }
  bool rehash_active() const { return rehash_.active; }
  bool rehash_paused() const { return rehash_.paused; }
  int rehash_way() const { return rehash_.way; }
  uint16_t rehash_cookie() const { return rehash_.cookie; }
  void arm_injection(int table, int slot, bool double_bit, int bit_a, int bit_b);
  bool injection_armed() const { return injection_.armed; }
  Record expected(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const;
  // em_stash of a key in moving may take either value, as for an entry that a running chain moves
  std::string check(const Pv& pv, int profile_index, bool init_miss, const Record& got,
                    const std::vector<EmKey>& moving = {}) const;
  uint16_t epoch() const { return static_cast<uint16_t>(current_); }
  void retire_before(uint16_t epoch);
  size_t em_count() const { return count_; }
  // counts of the settled rows of the stamped epoch
  std::pair<int, int> lookup_ecc_counts(const Pv& pv, int profile_index, uint16_t epoch) const;
  // {corrected min, corrected max, uncorrectable min, uncorrectable max} over every row state the lookup may read
  std::array<int, 4> lookup_ecc_bounds(const Pv& pv, int profile_index, uint16_t epoch) const;
  Location locate(const EmKey& key) const;
  const Profile& profile(int index) const { return profiles_[index & 63]; }
  uint32_t seed_a() const { return seed_a_; }
  uint32_t seed_b() const { return seed_b_; }

  // the settle of a command is a read-modify-write of its rows, so a single-bit flip made by the
  // command's first write is corrected there; clear this to keep it until the row's next command
  bool settle_corrects = true;

 private:
  enum Kind : uint8_t { kEmpty, kNarrow, kWideHead, kWideTail };
  enum Err : uint8_t { kClean, kCorrectable, kBroken };
  struct Slot {
    uint8_t kind = kEmpty;
    uint8_t err = kClean;
    bool is_static = false;
    uint32_t result = 0;
    std::array<uint8_t, 18> key{};
  };
  using RowErr = std::array<uint8_t, kSlots>;
  struct Change {
    int index;
    Slot old;
  };
  struct EpochLog {
    uint64_t number = 0;
    std::vector<Change> undo;
    std::vector<std::pair<int, RowErr>> transient;
  };
  struct View {
    std::array<int, 4> rows{};
    std::array<Slot, 4 * kSlots> slots{};
    std::array<Slot, kStash> stash{};
  };
  struct Injection {
    bool armed = false;
    int table = 0, slot = 0;
    bool double_bit = false;
    int bit_a = 0, bit_b = 0;
  };

  // the table as a command changes it, row write by row write
  struct Work {
    std::map<int, Slot> next;
    std::set<int> pending;
    std::vector<std::pair<int, RowErr>> transient;
    std::vector<std::pair<int, RowErr>> before;
    std::vector<int> writes;
    Injection injection;
  };
  struct Victim {
    int row = -1;
    Slot entry;
    std::vector<int> taken;
    int emptied = -1;
  };
  struct Displacement {
    int row = -1;
    std::vector<std::pair<int, Slot>> before;
  };

  uint8_t em_command(bool insert, const EmKey& key, uint32_t result, bool is_static);
  std::array<int, 4> rows_of(const EmKey& key) const;
  const Slot& at(const Work& w, int index) const;
  bool is_free(const Work& w, int index) const;
  bool is_valid(const Work& w, int index) const;
  Placement place(const Work& w, const std::array<int, 4>& rows, bool wide) const;
  void write_row(Work& w, int row, const std::map<int, Slot>& changes);
  std::map<int, Slot> placed(const Work& w, int row, const Placement& p, const Slot& entry) const;
  bool find_victim(const Work& w, const std::array<int, 4>& rows, bool wide, int skip, Victim& v) const;
  bool run_chain(Work& w, const Slot& entry);
  int free_stash(const Work& w) const;
  void commit(Work& w, const std::vector<int>& settles);
  void abandon(Work& w);
  bool internal_epoch(uint16_t stamp, uint64_t& number) const;
  uint64_t checked_epoch(uint16_t stamp) const;
  const EpochLog* log_of(uint64_t number) const;
  View view(const EmKey& key, uint64_t number) const;
  std::array<std::vector<RowErr>, 4> row_states(const View& v, uint64_t number) const;
  Record base_record(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const;
  static void answer(const View& v, const std::array<RowErr, 4>& errs, const EmKey& key, Record& r);

  // logical table once placement is unknown: key with its width byte first
  using LooseKey = std::array<uint8_t, 19>;
  struct LooseEntry {
    uint32_t result = 0;
    bool is_static = false;
  };
  struct LooseLog {
    uint64_t number = 0;
    LooseKey key{};
    bool present = false;
    LooseEntry old;
  };
  struct Rehash {
    bool active = false, paused = false;
    int way = 0;
    uint32_t seed = 0;
    uint16_t cookie = 0;
    int cursor = 0;
  };
  static LooseKey loose_key(const EmKey& key);
  void enter_loose();
  uint8_t loose_command(bool insert, const EmKey& key, uint32_t result, bool is_static, const Receipt* seen);
  bool loose_find(const EmKey& key, uint64_t number, LooseEntry& out) const;

  bool loose_ = false;
  uint64_t loose_start_ = 0;
  std::map<LooseKey, LooseEntry> logical_;
  std::deque<LooseLog> loose_history_;
  Rehash rehash_;

  std::array<Profile, 64> profiles_;
  std::array<RangeCfg, 16> ranges_;
  uint32_t seed_a_ = 0, seed_b_ = 0;
  int bound_ = kCuckooBoundMax;
  uint16_t lfsr_ = kLfsrReset;
  Trace trace_;
  ChainStats chain_stats_;
  bool dry_ = false;
  std::vector<Slot> slots_;
  std::array<Slot, kStash> stash_;
  size_t count_ = 0;
  uint64_t current_ = 0, oldest_ = 0;
  std::deque<EpochLog> history_;
  Injection injection_;
};

}  // namespace kc
