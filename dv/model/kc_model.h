#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <unordered_map>
#include <tuple>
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

enum Opcode : uint8_t {
  kBegin = 0x01,
  kCommit = 0x02,
  kAbort = 0x03,
  kEmInsert = 0x10,
  kEmDelete = 0x11,
  kLpmInsert = 0x20,
  kLpmDelete = 0x21,
  kAclInsert = 0x30,
  kAclDelete = 0x31,
  kAclGroup = 0x32,
  kRehash = 0x40,
  kSetSplit = 0x41
};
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

enum Decision : uint8_t { kForward = 0, kDrop = 1, kTrap = 2 };
enum FwdSource : uint8_t {
  kFwdNone = 0,
  kFwdEm = 1,
  kFwdLpmRoute = 2,
  kFwdL2Default = 3,
  kFwdL1Default = 4,
  kFwdVrfDefault = 5,
  kFwdAclRedirect = 6
};
enum LpmSource : uint8_t { kLpmMiss = 0, kLpmRoute = 1, kLpmL2Default = 2, kLpmL1Default = 3, kLpmVrfDefault = 4 };
enum AclDisp : uint8_t { kPermit = 0, kDeny = 1, kRedirect = 2, kTrapCpu = 3 };

constexpr int kL3Rows = 6144;
constexpr int kAclGroups = 16;
constexpr int kAclBanks = 32;
constexpr int kAclOverflow = 256;
constexpr int kAclRules = 4096;

// outcomes of the command set that the model keeps as settings
struct OpenChoices {
  // receipt code of ABORT, and of a COMMIT that aborts an all-or-nothing transaction
  uint8_t abort_code = 0;
  uint8_t failed_commit_code = 6;
  // rows of the transaction log
  int log_depth = 256;
  // a failed command, malformed ones included, marks an all-or-nothing transaction failed
  bool bad_command_fails_txn = true;
  // acl_overflow is checked against the placement rule
  bool acl_overflow_exact = true;
};

struct Sel {
  uint8_t pv_byte = 0;
  uint8_t mask = 0;
};

struct Profile {
  bool res_em_first = false, res_em_fallback = false;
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
  uint8_t decision = 0;
  bool copy_cpu = false;
  uint8_t class_value = 0;
  uint8_t fwd_source = 0;
  uint32_t fwd_result = 0;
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
// the merged decision from the em, lpm and acl fields of the record
void merge(const Profile& profile, Record& r);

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
std::vector<uint64_t> cmd_begin(bool all_or_nothing, uint16_t cookie);
std::vector<uint64_t> cmd_commit(uint16_t cookie);
std::vector<uint64_t> cmd_abort(uint16_t cookie);
std::vector<uint64_t> cmd_set_split(int row, uint16_t cookie);

// ipv4 addresses in bits 31:0, ipv6/64 in 63:0; bits below the length are zero
struct Route {
  bool ipv6 = false;
  uint16_t vrf = 0;
  int length = 0;
  uint64_t address = 0;
  uint16_t nexthop = 0;
};
std::vector<uint64_t> cmd_lpm_insert(const Route& route, uint16_t cookie);
std::vector<uint64_t> cmd_lpm_delete(const Route& route, uint16_t cookie);
uint64_t prefix_of(uint64_t address, int length, bool ipv6);

// 320 key bits, bit 0 in word 0 bit 0; the 16 range bits are bits 15:0
using Bits = std::array<uint64_t, 5>;
struct AclRule {
  bool wide = false;
  Bits value{}, mask{};
  uint16_t priority = 0, rule_id = 0;
  uint32_t action = 0;
};
struct AclGroupCfg {
  int group = 0;
  bool wide = false;
  uint32_t bank_mask = 0, seed = 0;
  Bits mask{};
};
std::vector<uint64_t> cmd_acl_insert(const AclRule& rule, uint16_t cookie);
std::vector<uint64_t> cmd_acl_delete(const AclRule& rule, uint16_t cookie);
std::vector<uint64_t> cmd_acl_group(const AclGroupCfg& group, uint16_t cookie);
uint32_t acl_action(int disp, bool copy_cpu, int class_value, uint16_t nexthop);
Bits acl_key_bits(const std::vector<uint8_t>& key_bytes);
// beats a well-formed command of this header has, 0 for an opcode not in the command set
size_t command_beats(uint64_t head);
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
  bool txn_open() const { return txn_.open; }
  // rows of the transaction log in use, lowest and highest that the commands so far allow
  std::pair<int, int> log_rows() const { return {txn_.log_low, txn_.log_high}; }
  // a command whose outcome the model can only accept from the receipt
  bool needs_receipt(const std::vector<uint64_t>& beats) const;
  OpenChoices choices;
  struct Unpredicted {
    uint64_t lpm_table_full = 0, txn_too_large = 0, split_full = 0, em_failed = 0;
  };
  const Unpredicted& unpredicted() const { return unpredicted_; }
  size_t route_count() const { return routes_.size(); }
  size_t acl_count() const { return acl_.size(); }
  int split() const { return split_; }
  // SET_SPLIT commands that moved live buckets
  uint64_t split_moves() const { return split_moves_; }
  bool has_route(const Route& route) const;
  // longest match at the committed epoch: length -1 on a miss
  Route lpm_lookup(bool ipv6, uint16_t vrf, uint64_t address) const;
  void retire_before(uint16_t epoch);
  // a commit that the block makes on its own and that changes no table content the model holds
  void empty_commit();
  size_t em_count() const { return count_; }
  // counts of the settled rows of the stamped epoch
  std::pair<int, int> lookup_ecc_counts(const Pv& pv, int profile_index, uint16_t epoch) const;
  // {corrected min, corrected max, uncorrectable min, uncorrectable max} over every row state the lookup may read
  std::array<int, 4> lookup_ecc_bounds(const Pv& pv, int profile_index, uint16_t epoch) const;
  Location locate(const EmKey& key) const;
  const Profile& profile(int index) const { return profiles_[index & 63]; }
  uint32_t seed_a() const { return seed_a_; }
  uint32_t seed_b() const { return seed_b_; }
  // acl rules at the committed epoch held in the overflow array
  size_t acl_overflow_count() const;

  // a word of the alpm or acl tables that a test has corrupted; the model has no placement inside these rows,
  // so the test names what the word covers
  struct TableFault {
    // 1 L2, 2 L3, 3 VRF defaults, 4 ACL, as in ERR_INJ_CTRL
    int table = 0;
    bool broken = false;
    // lpm: family of the word, and the vrf whose lookups read it (-1 every vrf of the family); a vrf default
    // word is read by lookups of both families
    bool ipv6 = false;
    int vrf = -1;
    // lpm: 0 the word holds no route, 1 it holds the routes below, 2 either, by placement
    int lost = 0;
    int lost_vrf = 0, lost_low = 1, lost_high = 64;
    // acl: the slot, whose rule the model knows from placement
    int bank = 0, row = 0, slot = 0;
  };
  void add_table_fault(const TableFault& fault) { table_faults_.push_back(fault); }
  void clear_table_faults() { table_faults_.clear(); }
  const std::vector<TableFault>& table_faults() const { return table_faults_; }
  // {corrected, uncorrectable} words of the faults that this lookup reads
  std::pair<int, int> table_fault_counts(const Pv& pv, int profile_index) const;
  // place of a present acl rule (bank * 256 + row * 4 + slot, overflow entries from 8,192), -1 when absent
  int acl_place(const AclRule& rule) const;
  // the row of a rule's masked value in an acl bank, by the bank's seed
  int acl_row(int bank, const Bits& masked_value, bool wide) const;
  // committed contents for a table audit, read outside a transaction
  struct AuditEmSlot {
    // kind 0 empty, 1 72-bit, 2 first and 3 second slot of a 144-bit entry; err 0 clean, 1 correctable, 2 not
    int kind = 0, err = 0;
    bool is_static = false;
    uint32_t result = 0;
    std::array<uint8_t, 18> key{};
  };
  AuditEmSlot audit_em_slot(int index) const {
    const Slot& x = slots_[index];
    return AuditEmSlot{x.kind, x.err, x.is_static, x.result, x.key};
  }
  // a scrub writes a correctable slot back clean and empties a cleared one; EM_COUNT stays as it is
  void audit_scrub_em_slot(int index, bool clear) {
    Slot& x = slots_[index];
    if (clear)
      x = Slot{};
    else if (x.err == kCorrectable)
      x.err = kClean;
  }
  struct AuditRule {
    bool wide = false;
    Bits value{};
    uint16_t priority = 0, rule_id = 0;
    uint32_t action = 0;
    int place = 0;
  };
  std::vector<AuditRule> audit_acl_rules() const {
    std::vector<AuditRule> rules;
    for (const auto& [id, entry] : acl_)
      rules.push_back({std::get<0>(id), std::get<2>(id), entry.priority, std::get<3>(id), entry.action, entry.place});
    return rules;
  }
  // an armed em injection, taken by the first row write of an audit's scrub
  bool audit_injection(int& slot, bool& double_bit, int& bit_a, int& bit_b) const {
    slot = injection_.slot;
    double_bit = injection_.double_bit;
    bit_a = injection_.bit_a;
    bit_b = injection_.bit_b;
    return injection_.armed && injection_.table == 0;
  }
  void audit_take_injection(int index, int err) {
    slots_[index].err = static_cast<uint8_t>(err);
    injection_.armed = false;
  }
  std::vector<Route> audit_routes() const {
    std::vector<Route> routes;
    for (const auto& [k, nexthop] : routes_) {
      if (nexthop < 0) continue;
      routes.push_back({bool(k.meta >> 20 & 1), uint16_t(k.meta >> 8 & 0xFFF), int(k.meta & 0xFF), k.prefix,
                        uint16_t(nexthop)});
    }
    return routes;
  }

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
  // pending holds the new copies of the command, or of the open transaction; held the old copies it removed
  struct Work {
    std::map<int, Slot> next;
    std::set<int> pending;
    std::set<int> held;
    std::vector<std::pair<int, RowErr>> transient;
    std::vector<std::pair<int, RowErr>> before;
    std::vector<int> writes;
    Injection injection;
    // rows of the transaction log in the order they were logged
    std::vector<int> log_order;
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

  uint8_t em_command(bool insert, const EmKey& key, uint32_t result, bool is_static, const Receipt* seen);
  uint8_t em_pending_command(Work& w, bool insert, int old_index, const Slot& entry);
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
  void abandon_staged(Work& w);
  bool internal_epoch(uint16_t stamp, uint64_t& number) const;
  uint64_t checked_epoch(uint16_t stamp) const;
  const EpochLog* log_of(uint64_t number) const;
  View view(const EmKey& key, uint64_t number) const;
  std::array<std::vector<RowErr>, 4> row_states(const View& v, uint64_t number) const;
  Record base_record(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const;
  static void answer(const View& v, const std::array<RowErr, 4>& errs, const EmKey& key, Record& r);

  // lpm routes: prefix and {family, vrf, length}
  struct RouteKey {
    uint64_t prefix = 0;
    uint32_t meta = 0;
    bool operator==(const RouteKey& o) const { return prefix == o.prefix && meta == o.meta; }
  };
  struct RouteHash {
    size_t operator()(const RouteKey& k) const { return std::hash<uint64_t>()(k.prefix * 0x9E3779B97F4A7C15ull ^ k.meta); }
  };
  // width, mask, masked value and rule id; a place below 8192 is a bank slot, above it an overflow entry
  using AclId = std::tuple<bool, Bits, Bits, uint16_t>;
  struct AclEntry {
    uint16_t priority = 0;
    uint32_t action = 0;
    int place = 0;
  };
  // changes of one epoch, each with the value it replaced
  struct Undo {
    uint64_t number = 0;
    std::unordered_map<RouteKey, int32_t, RouteHash> routes;
    std::map<AclId, std::optional<AclEntry>> rules;
    bool empty() const { return routes.empty() && rules.empty(); }
  };
  struct Txn {
    bool open = false, all_or_nothing = false, failed = false, changed = false, em_deleted = false;
    std::set<uint16_t> default_rows;
    int log_low = 0, log_high = 0;
  };
  static RouteKey route_key(bool ipv6, uint16_t vrf, int length, uint64_t prefix);
  int32_t route_at(const RouteKey& k, uint64_t number) const;
  // hidden_lengths and hidden_places leave out routes and rules in uncorrectable words
  void answer_lpm(const Profile& p, const Pv& pv, uint64_t number, Record& r,
                  const std::set<int>* hidden_lengths = nullptr) const;
  void answer_acl(const Profile& p, const Pv& pv, uint16_t range_bits, uint64_t number, Record& r,
                  const std::set<int>* hidden_places = nullptr) const;
  uint8_t lpm_command(const std::vector<uint64_t>& beats, const Receipt* seen);
  uint8_t acl_command(const std::vector<uint64_t>& beats, const Receipt* seen);
  uint8_t group_command(const std::vector<uint64_t>& beats);
  uint8_t split_command(const std::vector<uint64_t>& beats, const Receipt* seen);
  uint8_t txn_command(uint8_t opcode, const std::vector<uint64_t>& beats);
  bool log_fits(int low, int high, const Receipt* seen, bool known);
  bool log_room(int low, int high, const Receipt* seen, bool known);
  void set_route(const RouteKey& k, int32_t nexthop);
  void set_rule(const AclId& id, const std::optional<AclEntry>& entry);
  void close_epoch();
  void drop_pending();
  void settle_txn_rows();
  int group_of(bool wide, const Bits& mask) const;
  int place_rule(bool wide, const Bits& mask, const Bits& value) const;
  void release(int place);

  std::unordered_map<RouteKey, int32_t, RouteHash> routes_;
  std::map<AclId, AclEntry> acl_;
  std::array<AclGroupCfg, kAclGroups> groups_{};
  std::array<bool, kAclGroups> group_valid_{};
  std::array<int, kAclBanks> bank_group_{};
  std::array<uint32_t, kAclBanks> bank_seed_{};
  std::vector<uint8_t> acl_used_;
  // places of the open transaction: new copies freed by an abort, old copies freed by the settle
  std::map<AclId, int> acl_added_;
  std::vector<int> acl_rollback_, acl_release_;
  int split_ = kL3Rows;
  uint64_t split_moves_ = 0;
  Undo pending_;
  std::deque<Undo> undo_;
  Txn txn_;
  Unpredicted unpredicted_;
  // em changes of the open transaction, applied to the slots at its commit
  Work em_work_;
  bool em_dirty_ = false;
  long em_delta_ = 0;
  // codeword states of the rows the open transaction has written, in write order
  std::vector<std::pair<int, RowErr>> txn_transient_;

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

  std::vector<TableFault> table_faults_;
  // outcome of the faults that may or may not have taken a route, one bit each; -1 when not enumerating
  mutable int fault_variant_ = -1;
  int fault_choices() const;
  std::vector<bool> fault_losses() const;
  bool lpm_fault_reads(const TableFault& f, const LpmKey& key) const;
  bool acl_fault_reads(const TableFault& f, const Profile& p, const Bits& key) const;
  void apply_table_faults(const Profile& p, const Pv& pv, uint16_t range_bits, uint64_t number, Record& r) const;
  bool fault_refuses_lpm(bool ipv6, uint16_t vrf, int length) const;
  bool fault_refuses_acl(const AclRule& rule) const;
};

}  // namespace kc
