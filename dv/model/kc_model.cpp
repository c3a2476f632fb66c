#include "kc_model.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <stdexcept>
#include <type_traits>

namespace kc {

namespace {

uint32_t get_bits(const uint32_t* words, int lo, int width) {
  uint32_t value = 0;
  for (int i = width - 1; i >= 0; --i) value = value << 1 | (words[(lo + i) / 32] >> ((lo + i) % 32) & 1);
  return value;
}

void put_bits(uint32_t* words, int lo, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    uint32_t bit = 1u << ((lo + i) % 32);
    if (value >> i & 1) {
      words[(lo + i) / 32] |= bit;
    } else {
      words[(lo + i) / 32] &= ~bit;
    }
  }
}

uint32_t rotl(uint32_t x, int n) { return x << n | x >> (32 - n); }

uint8_t masked(const Sel& sel, const Pv& pv) { return pv.bytes[sel.pv_byte & 63] & sel.mask; }

uint32_t sel_bits(const Sel& sel) { return uint32_t(sel.pv_byte & 63) << 8 | sel.mask; }

Sel sel_from(uint32_t bits) { return Sel{uint8_t(bits >> 8 & 63), uint8_t(bits)}; }

// profile fields
template <class P, class F>
void visit_profile(P& p, F f) {
  for (int i = 0; i < 38; ++i) f(p.acl_sel[i], 14 * i);
  for (int i = 0; i < 10; ++i) f(p.lpm_sel[i], 532 + 14 * i);
  for (int i = 0; i < 18; ++i) f(p.em_sel[i], 672 + 14 * i);
}

// record fields
template <class R, class F>
void visit_record(R& r, F f) {
  f("decision", r.decision, 182, 2);
  f("copy_cpu", r.copy_cpu, 181, 1);
  f("class_value", r.class_value, 176, 5);
  f("fwd_source", r.fwd_source, 173, 3);
  f("fwd_result", r.fwd_result, 149, 24);
  f("epoch", r.epoch, 133, 16);
  f("profile", r.profile, 127, 6);
  f("init_miss", r.init_miss, 126, 1);
  f("em_valid", r.em_valid, 125, 1);
  f("em_hit", r.em_hit, 124, 1);
  f("em_stash", r.em_stash, 123, 1);
  f("em_err", r.em_err, 122, 1);
  f("em_result", r.em_result, 98, 24);
  f("lpm_valid", r.lpm_valid, 97, 1);
  f("lpm_hit", r.lpm_hit, 96, 1);
  f("lpm_err", r.lpm_err, 95, 1);
  f("lpm_source", r.lpm_source, 92, 3);
  f("lpm_nexthop", r.lpm_nexthop, 76, 16);
  f("acl_valid", r.acl_valid, 75, 1);
  f("acl_hit", r.acl_hit, 74, 1);
  f("acl_err", r.acl_err, 73, 1);
  f("acl_overflow", r.acl_overflow, 72, 1);
  f("acl_action", r.acl_action, 48, 24);
  f("acl_priority", r.acl_priority, 32, 16);
  f("acl_rule_id", r.acl_rule_id, 16, 16);
  f("range_hits", r.range_hits, 0, 16);
}

std::vector<std::pair<const char*, uint32_t>> record_fields(const Record& r) {
  std::vector<std::pair<const char*, uint32_t>> out;
  visit_record(r, [&](const char* name, const auto& v, int, int width) {
    out.push_back({name, uint32_t(v) & uint32_t((uint64_t(1) << width) - 1)});
  });
  return out;
}

std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", v);
  return text;
}

std::vector<uint64_t> em_beats(uint8_t opcode, uint8_t flags, uint16_t cookie, uint32_t arg, const EmKey& key) {
  std::vector<uint64_t> beats{uint64_t(opcode) << 56 | uint64_t(flags) << 48 | uint64_t(cookie) << 32 | arg};
  for (int end = key.wide ? 18 : 9; end > 0; end -= 8) {
    uint64_t beat = 0;
    for (int i = std::max(0, end - 8); i < end; ++i) beat = beat << 8 | key.bytes[i];
    beats.push_back(beat);
  }
  return beats;
}

// key beats, least significant first; the last beat carries zero padding
bool decode_key(const std::vector<uint64_t>& beats, EmKey& key) {
  key.wide = beats[0] >> 48 & 1;
  size_t need = key.wide ? 4 : 3;
  if (beats.size() != need) return false;
  int end = key.wide ? 18 : 9;
  for (size_t b = 1; b < need; ++b, end -= 8) {
    int first = std::max(0, end - 8);
    uint64_t beat = beats[b];
    if (end - first < 8 && beat >> (8 * (end - first)) != 0) return false;
    for (int i = end - 1; i >= first; --i, beat >>= 8) key.bytes[i] = uint8_t(beat);
  }
  return true;
}

}  // namespace

std::array<uint32_t, 30> Profile::window_words() const {
  std::array<uint32_t, 30> words{};
  visit_profile(*this, [&](const Sel& sel, int lo) { put_bits(words.data(), lo, 14, sel_bits(sel)); });
  put_bits(words.data(), 924, 16, acl_range_mask);
  put_bits(words.data(), 940, 12, lpm_vrf);
  put_bits(words.data(), 952, 1, acl_wide);
  put_bits(words.data(), 953, 1, acl_enable);
  put_bits(words.data(), 954, 1, lpm_ipv6);
  put_bits(words.data(), 955, 1, lpm_enable);
  put_bits(words.data(), 956, 1, em_wide);
  put_bits(words.data(), 957, 1, em_enable);
  put_bits(words.data(), 958, 1, res_em_fallback);
  put_bits(words.data(), 959, 1, res_em_first);
  return words;
}

Profile Profile::from_window(const std::array<uint32_t, 30>& words) {
  Profile p;
  visit_profile(p, [&](Sel& sel, int lo) { sel = sel_from(get_bits(words.data(), lo, 14)); });
  p.acl_range_mask = get_bits(words.data(), 924, 16);
  p.lpm_vrf = get_bits(words.data(), 940, 12);
  p.acl_wide = get_bits(words.data(), 952, 1);
  p.acl_enable = get_bits(words.data(), 953, 1);
  p.lpm_ipv6 = get_bits(words.data(), 954, 1);
  p.lpm_enable = get_bits(words.data(), 955, 1);
  p.em_wide = get_bits(words.data(), 956, 1);
  p.em_enable = get_bits(words.data(), 957, 1);
  p.res_em_fallback = get_bits(words.data(), 958, 1);
  p.res_em_first = get_bits(words.data(), 959, 1);
  return p;
}

Record Record::unpack(const uint32_t* words) {
  Record r;
  visit_record(r, [&](const char*, auto& v, int lo, int width) {
    v = static_cast<std::remove_reference_t<decltype(v)>>(get_bits(words, lo, width));
  });
  return r;
}

void Record::pack(uint32_t* words) const {
  std::fill(words, words + 6, 0u);
  visit_record(*this, [&](const char*, const auto& v, int lo, int width) { put_bits(words, lo, width, uint32_t(v)); });
}

bool Record::operator==(const Record& other) const {
  uint32_t a[6], b[6];
  pack(a);
  other.pack(b);
  return std::equal(a, a + 6, b);
}

std::string to_string(const Record& record) {
  std::string text;
  for (auto& [name, value] : record_fields(record)) {
    if (value != 0 || text.empty()) text += std::string(text.empty() ? "" : " ") + name + "=" + hex(value);
  }
  return text;
}

std::string diff(const Record& got, const Record& want) {
  auto a = record_fields(got), b = record_fields(want);
  std::string text;
  for (size_t i = 0; i < a.size(); ++i) {
    if (a[i].second != b[i].second) {
      text += std::string(text.empty() ? "" : ", ") + a[i].first + " got " + hex(a[i].second) + " want " +
              hex(b[i].second);
    }
  }
  return text;
}

Receipt Receipt::unpack(uint64_t beat) {
  Receipt r;
  r.opcode = beat >> 56;
  r.code = beat >> 48;
  r.cookie = beat >> 32;
  r.epoch = beat >> 16;
  r.info = beat;
  return r;
}

uint64_t Receipt::pack() const {
  return uint64_t(opcode) << 56 | uint64_t(code) << 48 | uint64_t(cookie) << 32 | uint64_t(epoch) << 16 | info;
}

std::vector<uint64_t> cmd_em_insert(const EmKey& key, uint32_t result, bool is_static, uint16_t cookie) {
  return em_beats(kEmInsert, uint8_t(key.wide | is_static << 1), cookie, result & 0xFFFFFF, key);
}

std::vector<uint64_t> cmd_em_delete(const EmKey& key, uint16_t cookie) {
  return em_beats(kEmDelete, uint8_t(key.wide), cookie, 0, key);
}

std::vector<uint64_t> cmd_rehash(int way, uint32_t seed, uint16_t cookie) {
  return {uint64_t(kRehash) << 56 | uint64_t(way & 1) << 48 | uint64_t(cookie) << 32 | seed};
}

std::vector<uint64_t> cmd_begin(bool all_or_nothing, uint16_t cookie) {
  return {uint64_t(kBegin) << 56 | uint64_t(all_or_nothing) << 48 | uint64_t(cookie) << 32};
}

std::vector<uint64_t> cmd_commit(uint16_t cookie) { return {uint64_t(kCommit) << 56 | uint64_t(cookie) << 32}; }

std::vector<uint64_t> cmd_abort(uint16_t cookie) { return {uint64_t(kAbort) << 56 | uint64_t(cookie) << 32}; }

std::vector<uint64_t> cmd_set_split(int row, uint16_t cookie) {
  return {uint64_t(kSetSplit) << 56 | uint64_t(cookie) << 32 | uint32_t(row & 0x1FFF)};
}

uint64_t prefix_of(uint64_t address, int length, bool ipv6) {
  const int width = ipv6 ? 64 : 32;
  if (!ipv6) address &= 0xFFFFFFFFull;
  if (length <= 0) return 0;
  if (length >= width) return address;
  return address & ~((uint64_t(1) << (width - length)) - 1);
}

namespace {

std::vector<uint64_t> lpm_beats(uint8_t opcode, const Route& route, uint16_t cookie) {
  const uint32_t arg = uint32_t(route.length & 0x7F) << 16 | route.nexthop;
  return {uint64_t(opcode) << 56 | uint64_t(route.ipv6) << 48 | uint64_t(cookie) << 32 | arg,
          uint64_t(route.vrf & 0xFFF), route.ipv6 ? route.address : route.address & 0xFFFFFFFFull};
}

// 160-bit fields in three beats, the last one zero above bit 31; 320-bit fields in five
void push_field(std::vector<uint64_t>& beats, const Bits& field, bool wide) {
  if (wide) {
    beats.insert(beats.end(), field.begin(), field.end());
    return;
  }
  beats.push_back(field[0]);
  beats.push_back(field[1]);
  beats.push_back(field[2] & 0xFFFFFFFFull);
}

bool pull_field(const std::vector<uint64_t>& beats, size_t first, bool wide, Bits& field) {
  field = Bits{};
  for (int w = 0; w < (wide ? 5 : 3); ++w) field[w] = beats[first + w];
  return wide || field[2] >> 32 == 0;
}

std::vector<uint64_t> acl_beats(uint8_t opcode, const AclRule& rule, uint16_t cookie) {
  const uint32_t arg = uint32_t(rule.priority) << 16 | rule.rule_id;
  std::vector<uint64_t> beats{uint64_t(opcode) << 56 | uint64_t(rule.wide) << 48 | uint64_t(cookie) << 32 | arg,
                              uint64_t(rule.action & 0xFFFFFF)};
  push_field(beats, rule.value, rule.wide);
  push_field(beats, rule.mask, rule.wide);
  return beats;
}

}  // namespace

std::vector<uint64_t> cmd_lpm_insert(const Route& route, uint16_t cookie) {
  return lpm_beats(kLpmInsert, route, cookie);
}

std::vector<uint64_t> cmd_lpm_delete(const Route& route, uint16_t cookie) {
  return lpm_beats(kLpmDelete, route, cookie);
}

std::vector<uint64_t> cmd_acl_insert(const AclRule& rule, uint16_t cookie) {
  return acl_beats(kAclInsert, rule, cookie);
}

std::vector<uint64_t> cmd_acl_delete(const AclRule& rule, uint16_t cookie) {
  return acl_beats(kAclDelete, rule, cookie);
}

std::vector<uint64_t> cmd_acl_group(const AclGroupCfg& group, uint16_t cookie) {
  std::vector<uint64_t> beats{
      uint64_t(kAclGroup) << 56 | uint64_t(group.wide) << 48 | uint64_t(cookie) << 32 | uint32_t(group.group & 15),
      uint64_t(group.bank_mask) << 32 | group.seed};
  push_field(beats, group.mask, group.wide);
  return beats;
}

uint32_t acl_action(int disp, bool copy_cpu, int class_value, uint16_t nexthop) {
  return uint32_t(disp & 3) << 22 | uint32_t(copy_cpu) << 21 | uint32_t(class_value & 31) << 16 | nexthop;
}

Bits acl_key_bits(const std::vector<uint8_t>& key_bytes) {
  Bits bits{};
  const int n = int(key_bytes.size());
  for (int i = 0; i < n; ++i) {
    const int low = 8 * (n - 1 - i);
    bits[low / 64] |= uint64_t(key_bytes[i]) << (low % 64);
  }
  return bits;
}

size_t command_beats(uint64_t head) {
  const bool flag = head >> 48 & 1;
  switch (uint8_t(head >> 56)) {
    case kBegin:
    case kCommit:
    case kAbort:
    case kRehash:
    case kSetSplit:
      return 1;
    case kEmInsert:
    case kEmDelete:
      return flag ? 4 : 3;
    case kLpmInsert:
    case kLpmDelete:
      return 3;
    case kAclInsert:
    case kAclDelete:
      return flag ? 12 : 8;
    case kAclGroup:
      return flag ? 7 : 5;
    default:
      return 0;
  }
}

void merge(const Profile& p, Record& r) {
  r.decision = kDrop;
  r.copy_cpu = false;
  r.class_value = 0;
  r.fwd_source = kFwdNone;
  r.fwd_result = 0;
  if (r.init_miss) return;

  // forwarding result
  const bool em = p.em_enable && r.em_hit;
  const bool lpm = p.lpm_enable && r.lpm_hit;
  const bool use_em = em && (!lpm || p.res_em_first);
  const bool use_lpm = lpm && (em ? !p.res_em_first : !(p.em_enable && !p.res_em_fallback));
  if (use_em) {
    r.fwd_source = kFwdEm;
    r.fwd_result = r.em_result & 0xFFFFFF;
  } else if (use_lpm) {
    static const uint8_t by_source[5] = {kFwdNone, kFwdLpmRoute, kFwdL2Default, kFwdL1Default, kFwdVrfDefault};
    r.fwd_source = r.lpm_source <= 4 ? by_source[r.lpm_source] : uint8_t(kFwdNone);
    r.fwd_result = r.lpm_nexthop;
  }

  // acl action over it
  const bool forwarding = r.fwd_source != kFwdNone;
  if (!(p.acl_enable && r.acl_hit)) {
    r.decision = forwarding ? kForward : kDrop;
    return;
  }
  const int disp = r.acl_action >> 22 & 3;
  r.copy_cpu = r.acl_action >> 21 & 1;
  r.class_value = r.acl_action >> 16 & 31;
  if (disp == kRedirect) {
    r.fwd_source = kFwdAclRedirect;
    r.fwd_result = r.acl_action & 0xFFFF;
  }
  if (disp == kDeny)
    r.decision = kDrop;
  else if (disp == kTrapCpu)
    r.decision = kTrap;
  else
    r.decision = r.fwd_source != kFwdNone ? kForward : kDrop;
}

bool is_notice(const Receipt& r) {
  return r.opcode == kRehash && (r.code == kTableFull || (r.code == kOk && r.info != 0));
}

uint32_t crc32c(const uint8_t* data, size_t len) {
  static const auto table = [] {
    std::array<uint32_t, 256> t{};
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t c = i;
      for (int k = 0; k < 8; ++k) c = c & 1 ? c >> 1 ^ 0x82F63B78u : c >> 1;
      t[i] = c;
    }
    return t;
  }();
  uint32_t c = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; ++i) c = table[(c ^ data[i]) & 0xFF] ^ c >> 8;
  return ~c;
}

uint32_t hash_mix(uint32_t x) {
  static const uint8_t sbox[16] = {0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2};
  uint32_t y = 0;
  for (int n = 0; n < 8; ++n) y |= uint32_t(sbox[x >> (4 * n) & 15]) << (4 * n);
  return y ^ rotl(y, 7) ^ rotl(y, 19);
}

std::array<Bucket, 4> em_candidates(const EmKey& key, uint32_t seed_a, uint32_t seed_b) {
  uint32_t crc = crc32c(key.bytes.data(), key.wide ? 18 : 9);
  std::array<Bucket, 4> out{};
  for (int way = 0; way < 2; ++way) {
    uint32_t m = hash_mix(crc ^ (way ? seed_b : seed_a));
    int row = m & 0x3FF;
    int first = m >> 10 & 3;
    int second = first ^ int((m >> 12 & 1) << 1 | 1);
    out[2 * way] = {4 * way + first, row};
    out[2 * way + 1] = {4 * way + second, row};
  }
  return out;
}

Placement place_in_buckets(const std::array<uint8_t, 4>& free_masks, bool wide,
                           const std::array<uint8_t, 4>& narrow_masks) {
  Placement best;
  int most = 0;
  for (int b = 0; b < 4; ++b) {
    int mask = free_masks[b] & 15;
    Placement here{b, -1};
    if (!wide) {
      for (int s = 3; s >= 0; --s) {
        if (mask >> s & 1) here.slot = s;
      }
    } else if ((mask & 3) == 3) {
      here.slot = 0;
    } else if ((mask & 12) == 12) {
      here.slot = 2;
    } else if ((mask & 3) && (mask & 12)) {
      // one free slot in each pair: compact when the other slot of pair (2, 3) holds a valid 72-bit entry
      int from = mask & 4 ? 3 : 2;
      if (narrow_masks[b] >> from & 1) here = Placement{b, 2, true, from, mask & 1 ? 0 : 1};
    }
    int count = __builtin_popcount(mask);
    if (here.slot >= 0 && count > most) {
      most = count;
      best = here;
    }
  }
  return best;
}

uint16_t lfsr_next(uint16_t r) {
  uint16_t bit = (r >> 15 ^ r >> 13 ^ r >> 12 ^ r >> 10) & 1;
  return uint16_t(r << 1 | bit);
}

EmKey em_key(const Profile& profile, const Pv& pv) {
  EmKey key;
  key.wide = profile.em_wide;
  for (int i = 0; i < (key.wide ? 18 : 9); ++i) key.bytes[i] = masked(profile.em_sel[i], pv);
  return key;
}

uint16_t range_hits(const std::array<RangeCfg, 16>& ranges, const Profile& profile, const Pv& pv) {
  uint16_t bits = 0;
  for (int i = 0; i < 16; ++i) {
    const RangeCfg& c = ranges[i];
    int p = c.pv_byte & 63;
    uint16_t field = uint16_t(pv.bytes[p] << 8 | pv.bytes[(p + 1) % 64]);
    if (c.enable && c.low <= field && field <= c.high && (profile.acl_range_mask >> i & 1)) bits |= 1 << i;
  }
  return bits;
}

LpmKey lpm_key(const Profile& profile, const Pv& pv) {
  LpmKey key;
  uint8_t b[10];
  for (int i = 0; i < 10; ++i) b[i] = masked(profile.lpm_sel[i], pv);
  key.ipv6 = profile.lpm_ipv6;
  key.vrf = ((b[0] << 8 | b[1]) | profile.lpm_vrf) & 0xFFF;
  for (int i = 2; i < (key.ipv6 ? 10 : 6); ++i) key.address = key.address << 8 | b[i];
  return key;
}

std::vector<uint8_t> acl_key(const Profile& profile, const Pv& pv, uint16_t range_bits) {
  std::vector<uint8_t> key;
  for (int i = 0; i < (profile.acl_wide ? 38 : 18); ++i) key.push_back(masked(profile.acl_sel[i], pv));
  key.push_back(uint8_t(range_bits >> 8));
  key.push_back(uint8_t(range_bits));
  return key;
}

Model::Model() { reset(); }

void Model::reset() {
  table_faults_.clear();
  profiles_.fill(Profile{});
  ranges_.fill(RangeCfg{});
  seed_a_ = 0x9E3779B9u;
  seed_b_ = 0x7F4A7C15u;
  slots_.assign(kTableSlots, Slot{});
  stash_.fill(Slot{});
  count_ = 0;
  current_ = 0;
  oldest_ = 0;
  history_.clear();
  history_.push_back(EpochLog{});
  injection_ = Injection{};
  bound_ = kCuckooBoundMax;
  lfsr_ = kLfsrReset;
  trace_ = Trace{};
  chain_stats_ = ChainStats{};
  loose_ = false;
  loose_start_ = 0;
  logical_.clear();
  loose_history_.clear();
  rehash_ = Rehash{};
  routes_.clear();
  acl_.clear();
  groups_ = {};
  group_valid_ = {};
  bank_group_.fill(-1);
  bank_seed_.fill(0);
  acl_used_.assign(kAclBanks * 256 + kAclOverflow, 0);
  acl_added_.clear();
  acl_rollback_.clear();
  acl_release_.clear();
  split_ = kL3Rows;
  split_moves_ = 0;
  pending_ = Undo{};
  undo_.clear();
  txn_ = Txn{};
  unpredicted_ = Unpredicted{};
  em_work_ = Work{};
  em_dirty_ = false;
  em_delta_ = 0;
  txn_transient_.clear();
}

void Model::set_profile(int index, const Profile& p) {
  if (index >= 0 && index < 64) profiles_[index] = p;
}

void Model::set_range(int n, const RangeCfg& r) {
  if (n >= 0 && n < 16) ranges_[n] = r;
}

// lookups of older epochs still in the pipe use the new seeds too, which only matters if such
// an epoch held entries
void Model::set_seeds(uint32_t a, uint32_t b) {
  seed_a_ = a;
  seed_b_ = b;
}

void Model::set_cuckoo_bound(int value) { bound_ = std::min(value & 0x7F, kCuckooBoundMax); }

Trace Model::trial(const std::vector<uint64_t>& beats, int bound) {
  const uint16_t lfsr = lfsr_;
  const size_t count = count_;
  const int saved_bound = bound_;
  const ChainStats stats = chain_stats_;
  const Trace last = trace_;
  if (bound >= 0) set_cuckoo_bound(bound);
  dry_ = true;
  command(beats);
  dry_ = false;
  Trace out = trace_;
  lfsr_ = lfsr;
  count_ = count;
  bound_ = saved_bound;
  chain_stats_ = stats;
  trace_ = last;
  return out;
}

void Model::arm_injection(int table, int slot, bool double_bit, int bit_a, int bit_b) {
  injection_ = Injection{true, table, slot, double_bit, bit_a, bit_b};
}

Receipt Model::command(const std::vector<uint64_t>& beats, const Receipt* seen) {
  Receipt r;
  uint64_t head = beats.empty() ? 0 : beats[0];
  r.opcode = head >> 56;
  r.cookie = head >> 32;
  r.code = kBadCommand;
  trace_ = Trace{};

  // flag bits other than wide and static, and arg[31:24] of an insert, are ignored
  EmKey key;
  switch (r.opcode) {
    case kEmInsert:
    case kEmDelete:
      if (!decode_key(beats, key)) break;
      if (loose_)
        r.code = loose_command(r.opcode == kEmInsert, key, head & 0xFFFFFF, head >> 49 & 1, seen);
      else
        r.code = em_command(r.opcode == kEmInsert, key, head & 0xFFFFFF, head >> 49 & 1, seen);
      break;
    case kLpmInsert:
    case kLpmDelete:
      r.code = lpm_command(beats, seen);
      break;
    case kAclInsert:
    case kAclDelete:
      r.code = acl_command(beats, seen);
      break;
    case kAclGroup:
      r.code = group_command(beats);
      break;
    case kSetSplit:
      r.code = split_command(beats, seen);
      break;
    case kBegin:
    case kCommit:
    case kAbort:
      r.code = txn_command(r.opcode, beats);
      break;
    case kRehash:
      // accepted at once and run in the background
      if (beats.size() == 1 && !rehash_.active) {
        r.code = kOk;
        if (!dry_) {
          if (!loose_) enter_loose();
          rehash_ = Rehash{true, false, int(head >> 48 & 1), uint32_t(head), r.cookie, 0};
        }
      }
      break;
    default:
      break;
  }

  // a command outside a transaction is a transaction of its own
  const bool control = r.opcode == kCommit || r.opcode == kAbort || (r.opcode == kBegin && r.code == kOk) ||
                       (r.opcode == kRehash && r.code == kOk);
  if (txn_.open && !control && r.code != kOk && (r.code != kBadCommand || choices.bad_command_fails_txn))
    txn_.failed = true;
  if (!txn_.open && !control && !dry_) close_epoch();
  trace_.code = r.code;
  r.epoch = epoch();
  return r;
}

std::array<int, 4> Model::rows_of(const EmKey& key) const {
  auto candidates = em_candidates(key, seed_a_, seed_b_);
  std::array<int, 4> rows{};
  for (int b = 0; b < 4; ++b) rows[b] = candidates[b].bank * kRows + candidates[b].row;
  return rows;
}

const Model::Slot& Model::at(const Work& w, int index) const {
  auto found = w.next.find(index);
  if (found != w.next.end()) return found->second;
  return index < kTableSlots ? slots_[index] : stash_[index - kTableSlots];
}

bool Model::is_free(const Work& w, int index) const {
  const Slot& x = at(w, index);
  return x.kind == kEmpty && x.err != kBroken && !w.held.count(index);
}

// valid: the entry is not pending and none of its slots is uncorrectable
bool Model::is_valid(const Work& w, int index) const {
  const Slot& x = at(w, index);
  if (x.kind == kEmpty) return false;
  int head = x.kind == kWideTail ? index - 1 : index;
  int size = x.kind == kNarrow ? 1 : 2;
  for (int i = head; i < head + size; ++i) {
    if (w.pending.count(i) || at(w, i).err == kBroken) return false;
  }
  return true;
}

Placement Model::place(const Work& w, const std::array<int, 4>& rows, bool wide) const {
  std::array<uint8_t, 4> free_masks{}, narrow_masks{};
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      int index = rows[b] * kSlots + s;
      if (is_free(w, index)) free_masks[b] |= 1 << s;
      if (at(w, index).kind == kNarrow && is_valid(w, index)) narrow_masks[b] |= 1 << s;
    }
  }
  return place_in_buckets(free_masks, wide, narrow_masks);
}

int Model::free_stash(const Work& w) const {
  for (int e = 0; e < kStashOverflow; ++e) {
    if (at(w, kTableSlots + e).kind == kEmpty && !w.held.count(kTableSlots + e)) return e;
  }
  return -1;
}

// changed slots get a fresh codeword; the others are written back corrected, or raw when uncorrectable.
// the first row write of a command takes an armed injection
void Model::write_row(Work& w, int row, const std::map<int, Slot>& changes) {
  bool inject = w.injection.armed && w.injection.table == 0;
  RowErr before{}, errs{};
  for (int s = 0; s < kSlots; ++s) {
    int index = row * kSlots + s;
    Slot v = at(w, index);
    before[s] = v.err;
    uint8_t err = v.err == kBroken ? kBroken : kClean;
    auto change = changes.find(index);
    if (change != changes.end()) {
      v = change->second;
      err = kClean;
    }
    if (inject && w.injection.slot == s && err != kBroken) {
      auto in_word = [](int bit) { return bit >= 0 && bit < kCodewordBits; };
      int flips = in_word(w.injection.bit_a);
      if (w.injection.double_bit && in_word(w.injection.bit_b)) {
        flips += in_word(w.injection.bit_a) && w.injection.bit_a == w.injection.bit_b ? -1 : 1;
      }
      err = flips == 0 ? kClean : flips == 1 ? kCorrectable : kBroken;
    }
    v.err = err;
    errs[s] = err;
    w.next[index] = v;
  }
  if (inject) w.injection.armed = false;
  w.before.push_back({row, before});
  w.transient.push_back({row, errs});
  w.writes.push_back(row);
}

// the entry and, for a compacted placement, the 72-bit entry moved inside the row
std::map<int, Model::Slot> Model::placed(const Work& w, int row, const Placement& p, const Slot& entry) const {
  std::map<int, Slot> changes;
  int base = row * kSlots;
  if (p.compact) changes[base + p.to] = at(w, base + p.from);
  changes[base + p.slot] = entry;
  if (entry.kind == kWideHead) {
    Slot tail = entry;
    tail.kind = kWideTail;
    changes[base + p.slot + 1] = tail;
  }
  return changes;
}

bool Model::find_victim(const Work& w, const std::array<int, 4>& rows, bool wide, int skip, Victim& v) const {
  int first = lfsr_ & 3;
  if (first == skip) first ^= (lfsr_ >> 2 & 1) << 1 | 1;
  for (int k = 0; k < 4; ++k) {
    int b = (first + k) & 3;
    if (b == skip) continue;
    int base = rows[b] * kSlots;
    v = Victim{};
    v.row = rows[b];
    if (!wide) {
      for (int j = 0; j < kSlots; ++j) {
        int s = ((lfsr_ >> 4) + j) & 3;
        if (!is_valid(w, base + s)) continue;
        const Slot& x = at(w, base + s);
        int head = x.kind == kWideTail ? s - 1 : s;
        v.entry = at(w, base + head);
        v.taken = {base + head};
        if (v.entry.kind == kWideHead) v.emptied = base + head + 1;
        return true;
      }
      continue;
    }
    for (int j = 0; j < 2; ++j) {
      int even = base + 2 * ((lfsr_ >> 4 & 1) ^ j);
      const Slot& x = at(w, even);
      const Slot& y = at(w, even + 1);
      int holder = -1;
      if (x.kind == kWideHead && is_valid(w, even)) holder = even;
      if (x.kind == kNarrow && is_valid(w, even) && is_free(w, even + 1)) holder = even;
      if (y.kind == kNarrow && is_valid(w, even + 1) && is_free(w, even)) holder = even + 1;
      if (holder < 0) continue;
      v.entry = at(w, holder);
      v.taken = {even, even + 1};
      return true;
    }
  }
  return false;
}

// random-walk chain for a new key with no room; false when it was rolled back
bool Model::run_chain(Work& w, const Slot& entry) {
  std::vector<Displacement> done;
  Slot mover = entry;
  int skip = -1;
  for (;;) {
    EmKey key{mover.kind == kWideHead, mover.key};
    Victim v;
    if (!find_victim(w, rows_of(key), key.wide, skip, v)) break;

    // the mover takes the victim's slots
    Displacement d;
    d.row = v.row;
    std::map<int, Slot> changes;
    for (int index : v.taken) d.before.push_back({index, at(w, index)});
    if (v.emptied >= 0) {
      d.before.push_back({v.emptied, at(w, v.emptied)});
      changes[v.emptied] = Slot{};
    }
    changes[v.taken[0]] = mover;
    if (key.wide) {
      Slot tail = mover;
      tail.kind = kWideTail;
      changes[v.taken[1]] = tail;
    }
    write_row(w, v.row, changes);
    if (done.empty()) w.pending.insert(v.taken.begin(), v.taken.end());
    done.push_back(d);
    lfsr_ = lfsr_next(lfsr_);
    ++trace_.displacements;
    EmKey moved{v.entry.kind == kWideHead, v.entry.key};
    if (std::find(trace_.moved.begin(), trace_.moved.end(), moved) == trace_.moved.end()) {
      trace_.moved.push_back(moved);
    }

    // the displaced entry is placed, or is the next mover
    mover = v.entry;
    auto rows = rows_of(moved);
    skip = int(std::find(rows.begin(), rows.end(), v.row) - rows.begin());
    Placement p = place(w, rows, moved.wide);
    if (p.bucket >= 0) {
      trace_.compactions += p.compact;
      write_row(w, rows[p.bucket], placed(w, rows[p.bucket], p, mover));
      return true;
    }
    if (int(done.size()) >= bound_) break;
  }

  // each displacement undone, the last first
  for (auto it = done.rbegin(); it != done.rend(); ++it) {
    write_row(w, it->row, std::map<int, Slot>(it->before.begin(), it->before.end()));
    for (auto& change : it->before) w.pending.erase(change.first);
  }
  trace_.rolled_back = !done.empty();
  return false;
}

uint8_t Model::em_command(bool insert, const EmKey& key, uint32_t result, bool is_static, const Receipt* seen) {
  // inside a transaction the command works on the table as the transaction has left it
  const bool staged = txn_.open && !dry_;
  Work w;
  if (staged) w = em_work_;
  w.transient.clear();
  w.before.clear();
  w.writes.clear();
  w.injection = injection_;

  auto rows = rows_of(key);
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      if (at(w, rows[b] * kSlots + s).err == kBroken) return kUncorrectable;
    }
  }

  // old copy
  uint8_t head = key.wide ? kWideHead : kNarrow;
  int old_index = -1;
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      const Slot& x = at(w, rows[b] * kSlots + s);
      if (x.kind == head && x.key == key.bytes) old_index = rows[b] * kSlots + s;
    }
  }
  for (int e = 0; e < kStash && old_index < 0; ++e) {
    const Slot& x = at(w, kTableSlots + e);
    if (x.kind == head && x.key == key.bytes) old_index = kTableSlots + e;
  }
  if (!insert && old_index < 0) return kNotFound;

  // an insert that repeats the entry exactly changes nothing, so it does not commit
  if (insert && old_index >= 0) {
    const Slot& old = at(w, old_index);
    if (old.result == (result & 0xFFFFFF) && old.is_static == is_static) return kOk;
  }

  Slot entry;
  entry.kind = head;
  entry.key = key.bytes;
  entry.result = result & 0xFFFFFF;
  entry.is_static = is_static;
  if (staged && old_index >= 0 && w.pending.count(old_index)) return em_pending_command(w, insert, old_index, entry);

  // log rows: a bucket row of the new copy, or one free row before a chain, and the bucket row of the old copy
  int new_row = -1;
  std::map<int, Slot> new_changes;
  std::vector<int> settles;
  Placement p;
  if (insert) p = place(w, rows, key.wide);
  const int old_bucket_row = old_index >= 0 && old_index < kTableSlots ? old_index / kSlots : -1;
  if (insert && old_index < 0) {
    const int need = p.bucket >= 0 || bound_ > 0;
    if (!log_room(need, need, seen, true)) return kTxnTooLarge;
  } else if (!insert || p.bucket >= 0 || free_stash(w) >= 0) {
    const int new_bucket_row = insert && p.bucket >= 0 ? rows[p.bucket] : -1;
    const int need = (old_bucket_row >= 0) + (new_bucket_row >= 0 && new_bucket_row != old_bucket_row);
    if (!log_room(need, need, seen, true)) return kTxnTooLarge;
  }

  // new copy, with the old copy's slots still taken; a modify never chains
  int stash_entry = -1;
  bool chained = false;
  if (insert) {
    if (p.bucket >= 0) {
      new_row = rows[p.bucket];
      new_changes = placed(w, new_row, p, entry);
      trace_.compactions += p.compact;
    } else if (old_index < 0 && bound_ > 0) {
      chained = run_chain(w, entry);
      if (trace_.displacements > 0) {
        trace_.chain = true;
        ++chain_stats_.chains;
        chain_stats_.displacements += trace_.displacements;
        chain_stats_.longest = std::max<uint64_t>(chain_stats_.longest, trace_.displacements);
        ++(chained ? chain_stats_.successes : chain_stats_.rollbacks);
      }
      if (chained) settles.push_back(w.writes.front());
    }
    if (p.bucket < 0 && !chained) {
      stash_entry = free_stash(w);
      if (stash_entry < 0) {
        if (staged)
          abandon_staged(w);
        else
          abandon(w);
        return old_index < 0 && bound_ > 0 ? kChainTooLong : kTableFull;
      }
      w.next[kTableSlots + stash_entry] = entry;
    }
  }

  // old copy removed, in the new copy's row write when it shares the row
  int old_row = -1;
  std::map<int, Slot> old_changes;
  if (old_index >= kTableSlots) w.next[old_index] = Slot{};
  if (old_index >= 0 && old_index < kTableSlots) {
    old_row = old_index / kSlots;
    auto& changes = old_row == new_row ? new_changes : old_changes;
    changes[old_index] = Slot{};
    if (key.wide) changes[old_index + 1] = Slot{};
  }
  if (new_row >= 0) {
    write_row(w, new_row, new_changes);
    settles.push_back(new_row);
  }
  if (old_row >= 0 && old_row != new_row) {
    write_row(w, old_row, old_changes);
    settles.push_back(old_row);
  }
  chain_stats_.compactions += trace_.compactions;
  const long delta = insert && old_index < 0 ? 1 : insert ? 0 : -1;
  if (!staged) {
    count_ += delta;
    commit(w, settles);
    return kOk;
  }

  // pending copies stay taken until the commit; a modify or a delete also logs the row of its old copy
  int taken = new_row >= 0 || chained;
  if (old_index >= 0) taken = (old_bucket_row >= 0) + (new_row >= 0 && new_row != old_bucket_row);
  log_fits(taken, taken, seen, true);
  if (new_row >= 0) {
    w.pending.insert(new_row * kSlots + p.slot);
    if (key.wide) w.pending.insert(new_row * kSlots + p.slot + 1);
  }
  if (stash_entry >= 0) w.pending.insert(kTableSlots + stash_entry);
  if (old_index >= 0) {
    w.held.insert(old_index);
    if (key.wide && old_index < kTableSlots) w.held.insert(old_index + 1);
  }
  trace_.writes = w.writes;
  trace_.settles = settles;
  injection_ = w.injection;
  w.log_order.insert(w.log_order.end(), settles.begin(), settles.end());
  txn_transient_.insert(txn_transient_.end(), w.before.begin(), w.before.end());
  txn_transient_.insert(txn_transient_.end(), w.transient.begin(), w.transient.end());
  em_work_ = std::move(w);
  em_dirty_ = true;
  em_delta_ += delta;
  txn_.changed = true;
  return kOk;
}

// a pending copy of the transaction is rewritten in place or emptied, with no room and no log row
uint8_t Model::em_pending_command(Work& w, bool insert, int old_index, const Slot& entry) {
  const bool wide = entry.kind == kWideHead;
  if (old_index >= kTableSlots) {
    w.next[old_index] = insert ? entry : Slot{};
  } else {
    std::map<int, Slot> changes;
    Slot tail = entry;
    tail.kind = kWideTail;
    changes[old_index] = insert ? entry : Slot{};
    if (wide) changes[old_index + 1] = insert ? tail : Slot{};
    write_row(w, old_index / kSlots, changes);
  }
  if (!insert) {
    w.pending.erase(old_index);
    if (wide && old_index < kTableSlots) w.pending.erase(old_index + 1);
    --em_delta_;
  }
  trace_.writes = w.writes;
  injection_ = w.injection;
  txn_transient_.insert(txn_transient_.end(), w.before.begin(), w.before.end());
  txn_transient_.insert(txn_transient_.end(), w.transient.begin(), w.transient.end());
  em_work_ = std::move(w);
  em_dirty_ = true;
  txn_.changed = true;
  return kOk;
}

// the settle rewrites every row holding a pending entry, in the order of its first write
void Model::commit(Work& w, const std::vector<int>& settles) {
  trace_.writes = w.writes;
  trace_.settles = settles;
  for (int row : settles) {
    if (!settle_corrects) continue;
    RowErr errs{};
    for (int s = 0; s < kSlots; ++s) {
      Slot v = at(w, row * kSlots + s);
      if (v.err == kCorrectable) v.err = kClean;
      errs[s] = v.err;
      w.next[row * kSlots + s] = v;
    }
    w.transient.push_back({row, errs});
  }
  if (dry_) return;

  EpochLog log;
  log.number = current_ + 1;
  log.transient = std::move(w.transient);
  for (auto& [index, v] : w.next) {
    Slot& slot = index < kTableSlots ? slots_[index] : stash_[index - kTableSlots];
    log.undo.push_back({index, slot});
    slot = v;
  }
  injection_ = w.injection;
  ++current_;
  history_.push_back(std::move(log));
}

// a rolled-back chain that fails leaves the entries in place but has written rows, so codeword states can
// change with no commit; lookups of the current epoch may see the rows before or after
void Model::abandon(Work& w) {
  trace_.writes = w.writes;
  if (dry_) return;
  EpochLog& log = history_.back();
  for (auto& state : w.before) log.transient.push_back(state);
  for (auto& state : w.transient) log.transient.push_back(state);
  for (auto& [index, v] : w.next) {
    if (index < kTableSlots) slots_[index] = v;
  }
  injection_ = w.injection;
}

// the same inside a transaction: a slot that the transaction holds a copy of keeps the codeword state in that
// copy, any other in the table itself, because the rows were written whatever the transaction does next
void Model::abandon_staged(Work& w) {
  trace_.writes = w.writes;
  EpochLog& log = history_.back();
  for (auto& state : w.before) log.transient.push_back(state);
  for (auto& state : w.transient) log.transient.push_back(state);
  for (auto& [index, v] : w.next) {
    if (index >= kTableSlots) continue;
    auto held = em_work_.next.find(index);
    if (held != em_work_.next.end())
      held->second = v;
    else
      slots_[index].err = v.err;
  }
  injection_ = w.injection;
}

bool Model::internal_epoch(uint16_t stamp, uint64_t& number) const {
  uint64_t back = uint16_t(uint16_t(current_) - stamp);
  if (back > current_) return false;
  number = current_ - back;
  return number >= oldest_;
}

uint64_t Model::checked_epoch(uint16_t stamp) const {
  uint64_t number = 0;
  if (!internal_epoch(stamp, number)) throw std::out_of_range("epoch " + hex(stamp) + " is retired");
  return number;
}

void Model::retire_before(uint16_t stamp) {
  uint64_t number = 0;
  if (!internal_epoch(stamp, number)) return;
  oldest_ = number;
  while (!history_.empty() && history_.front().number < oldest_) history_.pop_front();
  while (!loose_history_.empty() && loose_history_.front().number <= oldest_) loose_history_.pop_front();
  while (!undo_.empty() && undo_.front().number <= oldest_) undo_.pop_front();
}

const Model::EpochLog* Model::log_of(uint64_t number) const {
  if (history_.empty() || number < history_.front().number || number > history_.back().number) return nullptr;
  return &history_[number - history_.front().number];
}

// the candidate rows and the stash as committed at an epoch, rolled back through the undo log
Model::View Model::view(const EmKey& key, uint64_t number) const {
  View v;
  auto candidates = em_candidates(key, seed_a_, seed_b_);
  for (int b = 0; b < 4; ++b) {
    v.rows[b] = candidates[b].bank * kRows + candidates[b].row;
    for (int s = 0; s < kSlots; ++s) v.slots[b * kSlots + s] = slots_[v.rows[b] * kSlots + s];
  }
  v.stash = stash_;
  for (auto it = history_.rbegin(); it != history_.rend() && it->number > number; ++it) {
    for (const Change& c : it->undo) {
      if (c.index >= kTableSlots) {
        v.stash[c.index - kTableSlots] = c.old;
        continue;
      }
      for (int b = 0; b < 4; ++b) {
        if (c.index / kSlots == v.rows[b]) v.slots[b * kSlots + c.index % kSlots] = c.old;
      }
    }
  }
  return v;
}

// a lookup of epoch e reads each row settled, before the settle of epoch e's command, or after the
// first write of epoch e+1's command; only the codeword state differs between them
std::array<std::vector<Model::RowErr>, 4> Model::row_states(const View& v, uint64_t number) const {
  std::array<std::vector<RowErr>, 4> states;
  for (int b = 0; b < 4; ++b) {
    RowErr settled{};
    for (int s = 0; s < kSlots; ++s) settled[s] = v.slots[b * kSlots + s].err;
    states[b].push_back(settled);
    for (const EpochLog* log : {log_of(number), log_of(number + 1)}) {
      if (!log) continue;
      for (auto& [row, errs] : log->transient) {
        if (row == v.rows[b] && std::find(states[b].begin(), states[b].end(), errs) == states[b].end()) {
          states[b].push_back(errs);
        }
      }
    }
    // rows written by the open transaction hold their new codewords before its commit
    if (number == current_) {
      for (auto& [row, errs] : txn_transient_) {
        if (row == v.rows[b] && std::find(states[b].begin(), states[b].end(), errs) == states[b].end()) {
          states[b].push_back(errs);
        }
      }
    }
  }
  return states;
}

void Model::answer(const View& v, const std::array<RowErr, 4>& errs, const EmKey& key, Record& r) {
  uint8_t head = key.wide ? kWideHead : kNarrow;
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      if (errs[b][s] == kBroken) r.em_err = true;
      const Slot& x = v.slots[b * kSlots + s];
      if (x.kind != head || x.key != key.bytes) continue;
      if (errs[b][s] != kBroken && !(key.wide && errs[b][s + 1] == kBroken)) {
        r.em_hit = true;
        r.em_result = x.result;
      }
    }
  }
  for (int e = 0; e < kStash && !r.em_hit; ++e) {
    if (v.stash[e].kind == head && v.stash[e].key == key.bytes) {
      r.em_hit = r.em_stash = true;
      r.em_result = v.stash[e].result;
    }
  }
}

// range_hits does not depend on acl_enable
Record Model::base_record(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const {
  const Profile& p = profiles_[profile_index & 63];
  Record r;
  r.epoch = epoch;
  r.profile = profile_index & 63;
  r.init_miss = init_miss;
  r.em_valid = p.em_enable;
  r.lpm_valid = p.lpm_enable;
  r.acl_valid = p.acl_enable;
  r.range_hits = range_hits(ranges_, p, pv);
  uint64_t number = 0;
  if (!init_miss && internal_epoch(epoch, number)) {
    answer_lpm(p, pv, number, r);
    answer_acl(p, pv, r.range_hits, number, r);
    if (!table_faults_.empty()) apply_table_faults(p, pv, r.range_hits, number, r);
  }
  return r;
}

Record Model::expected(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const {
  Record r = base_record(pv, profile_index, epoch, init_miss);
  const Profile& p = profiles_[profile_index & 63];
  if (!init_miss && p.em_enable) {
    EmKey key = em_key(p, pv);
    uint64_t number = checked_epoch(epoch);
    if (loose_ && number >= loose_start_) {
      LooseEntry entry;
      if (loose_find(key, number, entry)) {
        r.em_hit = true;
        r.em_result = entry.result;
      }
    } else {
      View v = view(key, number);
      std::array<RowErr, 4> errs{};
      for (int i = 0; i < 4 * kSlots; ++i) errs[i / kSlots][i % kSlots] = v.slots[i].err;
      answer(v, errs, key, r);
    }
  }
  merge(p, r);
  return r;
}

std::string Model::check(const Pv& pv, int profile_index, bool init_miss, const Record& got,
                         const std::vector<EmKey>& moving) const {
  if (fault_variant_ < 0 && fault_choices() > 0) {
    std::string first;
    for (int variant = 0; variant < (1 << fault_choices()); ++variant) {
      fault_variant_ = variant;
      std::string message = check(pv, profile_index, init_miss, got, moving);
      fault_variant_ = -1;
      if (message.empty()) return "";
      if (first.empty()) first = message;
    }
    return first;
  }
  uint64_t number = 0;
  if (!internal_epoch(got.epoch, number)) return "epoch " + hex(got.epoch) + " is retired or not committed";
  const Profile& p = profiles_[profile_index & 63];
  const Record base = base_record(pv, profile_index, got.epoch, init_miss);

  // fields whose value depends on placement are taken from the result where the rules allow either
  auto fit = [&](Record other, bool stash_free) {
    if (stash_free && got.em_hit && other.em_hit) other.em_stash = got.em_stash;
    if (other.lpm_hit && other.lpm_source == kLpmRoute && got.lpm_source >= kLpmRoute &&
        got.lpm_source <= kLpmL1Default)
      other.lpm_source = got.lpm_source;
    if (!choices.acl_overflow_exact && other.acl_hit) other.acl_overflow = got.acl_overflow;
    merge(p, other);
    return other;
  };
  auto report = [&](const Record& want) {
    return "epoch " + hex(got.epoch) + " profile " + std::to_string(profile_index) + ": " + diff(got, want);
  };

  if (loose_ && number >= loose_start_) {
    Record want = base;
    LooseEntry entry;
    if (!init_miss && p.em_enable && loose_find(em_key(p, pv), number, entry)) {
      want.em_hit = true;
      want.em_result = entry.result;
    }
    want = fit(want, true);
    if (got == want) return "";
    return report(want);
  }

  Record want = base;
  bool either = false;
  View v;
  EmKey key;
  if (!init_miss && p.em_enable) {
    key = em_key(p, pv);
    v = view(key, number);
    std::array<RowErr, 4> errs{};
    for (int i = 0; i < 4 * kSlots; ++i) errs[i / kSlots][i % kSlots] = v.slots[i].err;
    answer(v, errs, key, want);
    either = std::find(moving.begin(), moving.end(), key) != moving.end();
  }
  want = fit(want, either);
  if (got == want) return "";

  if (!init_miss && p.em_enable) {
    auto states = row_states(v, number);
    size_t total = states[0].size() * states[1].size() * states[2].size() * states[3].size();
    for (size_t n = 0; n < total; ++n) {
      std::array<RowErr, 4> errs{};
      size_t rest = n;
      for (int b = 0; b < 4; ++b) {
        errs[b] = states[b][rest % states[b].size()];
        rest /= states[b].size();
      }
      Record other = base;
      answer(v, errs, key, other);
      if (got == fit(other, either)) return "";
    }
  }
  return report(want);
}

std::pair<int, int> Model::lookup_ecc_counts(const Pv& pv, int profile_index, uint16_t epoch) const {
  const Profile& p = profiles_[profile_index & 63];
  if (!p.em_enable || loose_) return {0, 0};
  View v = view(em_key(p, pv), checked_epoch(epoch));
  std::pair<int, int> counts{0, 0};
  for (const Slot& x : v.slots) {
    counts.first += x.err == kCorrectable;
    counts.second += x.err == kBroken;
  }
  return counts;
}

std::array<int, 4> Model::lookup_ecc_bounds(const Pv& pv, int profile_index, uint16_t epoch) const {
  std::array<int, 4> bounds{};
  const Profile& p = profiles_[profile_index & 63];
  if (!p.em_enable || loose_) return bounds;
  uint64_t number = checked_epoch(epoch);
  auto states = row_states(view(em_key(p, pv), number), number);
  for (auto& options : states) {
    int low[2] = {kSlots, kSlots}, high[2] = {0, 0};
    for (const RowErr& errs : options) {
      int corrected = int(std::count(errs.begin(), errs.end(), kCorrectable));
      int broken = int(std::count(errs.begin(), errs.end(), kBroken));
      low[0] = std::min(low[0], corrected);
      high[0] = std::max(high[0], corrected);
      low[1] = std::min(low[1], broken);
      high[1] = std::max(high[1], broken);
    }
    bounds[0] += low[0];
    bounds[1] += high[0];
    bounds[2] += low[1];
    bounds[3] += high[1];
  }
  return bounds;
}

Location Model::locate(const EmKey& key) const {
  Location where;
  LooseEntry entry;
  if (loose_) {
    if (loose_find(key, current_, entry)) where = Location{true, false, -1, -1, -1, -1, entry.result, entry.is_static};
    return where;
  }
  uint8_t head = key.wide ? kWideHead : kNarrow;
  for (const Bucket& bucket : em_candidates(key, seed_a_, seed_b_)) {
    for (int s = 0; s < kSlots; ++s) {
      const Slot& x = slots_[(bucket.bank * kRows + bucket.row) * kSlots + s];
      if (x.kind == head && x.key == key.bytes) {
        where = Location{true, false, bucket.bank, bucket.row, s, -1, x.result, x.is_static};
      }
    }
  }
  for (int e = 0; e < kStash && !where.found; ++e) {
    if (stash_[e].kind == head && stash_[e].key == key.bytes) {
      where = Location{true, true, -1, -1, -1, e, stash_[e].result, stash_[e].is_static};
    }
  }
  return where;
}

Model::LooseKey Model::loose_key(const EmKey& key) {
  LooseKey k{};
  k[0] = key.wide;
  std::copy(key.bytes.begin(), key.bytes.begin() + (key.wide ? 18 : 9), k.begin() + 1);
  return k;
}

// the committed table becomes a plain map; the slot arrays stay as they are for older epochs
void Model::enter_loose() {
  loose_ = true;
  loose_start_ = current_;
  logical_.clear();
  loose_history_.clear();
  auto add = [&](const Slot& x) {
    if (x.kind != kNarrow && x.kind != kWideHead) return;
    EmKey key;
    key.wide = x.kind == kWideHead;
    key.bytes = x.key;
    logical_[loose_key(key)] = LooseEntry{x.result, x.is_static};
  };
  for (const Slot& x : slots_) add(x);
  for (const Slot& x : stash_) add(x);
  count_ = logical_.size();
}

bool Model::loose_find(const EmKey& key, uint64_t number, LooseEntry& out) const {
  const LooseKey k = loose_key(key);
  auto found = logical_.find(k);
  bool present = found != logical_.end();
  if (present) out = found->second;
  for (auto it = loose_history_.rbegin(); it != loose_history_.rend() && it->number > number; ++it) {
    if (it->key != k) continue;
    present = it->present;
    out = it->old;
  }
  return present;
}

// deletes are exact; an insert or a modify may fail where the model would find room
uint8_t Model::loose_command(bool insert, const EmKey& key, uint32_t result, bool is_static, const Receipt* seen) {
  const LooseKey k = loose_key(key);
  auto found = logical_.find(k);
  const bool present = found != logical_.end();
  if (!insert && !present) return kNotFound;
  const LooseEntry entry{result & 0xFFFFFF, is_static};
  if (insert && present && found->second.result == entry.result && found->second.is_static == is_static) return kOk;
  if (insert && seen) {
    const uint8_t failure = !present && bound_ > 0 ? kChainTooLong : kTableFull;
    if (seen->code == failure) {
      ++unpredicted_.em_failed;
      return failure;
    }
  }

  // a key added earlier in the open transaction is rewritten in place or emptied, which may log no row
  bool added_here = false;
  for (auto it = loose_history_.rbegin(); it != loose_history_.rend() && it->number > current_; ++it) {
    if (it->key == k) added_here = !it->present;
  }
  const int low = added_here ? 0 : 1;
  const int high = added_here ? 0 : insert && present ? 2 : 1;
  if (!log_fits(low, high, seen, true)) return kTxnTooLarge;
  if (dry_) return kOk;

  LooseLog log;
  log.number = current_ + 1;
  log.key = k;
  log.present = present;
  if (present) log.old = found->second;
  loose_history_.push_back(log);
  if (insert)
    logical_[k] = entry;
  else
    logical_.erase(found);
  txn_.changed = true;

  if (!insert) txn_.em_deleted = true;
  return kOk;
}

std::string Model::notice(const Receipt& got) {
  const bool end = got.code == kOk;
  if (!rehash_.active) return "a rehash notice with no rehash running";
  if (got.cookie != rehash_.cookie)
    return "rehash notice cookie " + hex(got.cookie) + ", the rehash was started by " + hex(rehash_.cookie);
  if (got.epoch != epoch()) return "rehash notice epoch " + hex(got.epoch) + ", expected " + hex(epoch());
  if (end && got.info != kRehashEndInfo) return "rehash end notice info " + hex(got.info) + ", expected 0x400";
  if (end && rehash_.paused) return "rehash end notice while the rehash is paused and no delete has freed a slot";
  if (!end && (got.info >= kRows || got.info < rehash_.cursor))
    return "rehash pause notice at row " + std::to_string(got.info) + ", the cursor was at least at row " +
           std::to_string(rehash_.cursor);
  if (!end && rehash_.paused) return "a second rehash pause notice with no delete in between";
  if (end) {
    (rehash_.way ? seed_b_ : seed_a_) = rehash_.seed;
    rehash_ = Rehash{};
    return "";
  }
  rehash_.paused = true;
  rehash_.cursor = got.info;
  return "";
}

bool Model::needs_receipt(const std::vector<uint64_t>& beats) const {
  const uint8_t opcode = beats.empty() ? 0 : uint8_t(beats[0] >> 56);
  if (loose_ || txn_.open) return true;
  return opcode != kEmInsert && opcode != kEmDelete && opcode != kRehash;
}

Model::RouteKey Model::route_key(bool ipv6, uint16_t vrf, int length, uint64_t prefix) {
  return RouteKey{prefix, uint32_t(ipv6) << 20 | uint32_t(vrf & 0xFFF) << 8 | uint32_t(length)};
}

bool Model::has_route(const Route& route) const {
  return routes_.count(route_key(route.ipv6, route.vrf, route.length, prefix_of(route.address, route.length, route.ipv6)));
}

// the value at an epoch: the oldest change after it holds what the epoch saw
int32_t Model::route_at(const RouteKey& k, uint64_t number) const {
  auto found = routes_.find(k);
  int32_t value = found == routes_.end() ? -1 : found->second;
  auto old = pending_.routes.find(k);
  if (old != pending_.routes.end()) value = old->second;
  for (auto it = undo_.rbegin(); it != undo_.rend() && it->number > number; ++it) {
    auto change = it->routes.find(k);
    if (change != it->routes.end()) value = change->second;
  }
  return value;
}

Route Model::lpm_lookup(bool ipv6, uint16_t vrf, uint64_t address) const {
  Route route;
  route.ipv6 = ipv6;
  route.vrf = vrf & 0xFFF;
  route.length = -1;
  for (int length = ipv6 ? 64 : 32; length >= 0; --length) {
    auto found = routes_.find(route_key(ipv6, route.vrf, length, prefix_of(address, length, ipv6)));
    if (found == routes_.end()) continue;
    route.length = length;
    route.address = prefix_of(address, length, ipv6);
    route.nexthop = uint16_t(found->second);
    break;
  }
  return route;
}

// the longest route of the vrf and family; a route longer than 0 may answer from any of the three levels
void Model::answer_lpm(const Profile& p, const Pv& pv, uint64_t number, Record& r,
                       const std::set<int>* hidden_lengths) const {
  if (!p.lpm_enable) return;
  const LpmKey key = lpm_key(p, pv);
  for (int length = key.ipv6 ? 64 : 32; length >= 0; --length) {
    if (hidden_lengths && hidden_lengths->count(length)) continue;
    const int32_t nexthop = route_at(route_key(key.ipv6, key.vrf, length, prefix_of(key.address, length, key.ipv6)), number);
    if (nexthop < 0) continue;
    r.lpm_hit = true;
    r.lpm_nexthop = uint16_t(nexthop);
    r.lpm_source = length == 0 ? kLpmVrfDefault : kLpmRoute;
    return;
  }
}

void Model::answer_acl(const Profile& p, const Pv& pv, uint16_t range_bits, uint64_t number, Record& r,
                       const std::set<int>* hidden_places) const {
  if (!p.acl_enable) return;
  const Bits key = acl_key_bits(acl_key(p, pv, range_bits));
  std::map<AclId, std::optional<AclEntry>> then;
  for (auto& [id, old] : pending_.rules) then[id] = old;
  for (auto it = undo_.rbegin(); it != undo_.rend() && it->number > number; ++it) {
    for (auto& [id, old] : it->rules) then[id] = old;
  }
  bool hit = false;
  uint16_t best_priority = 0, best_id = 0;
  uint32_t best_action = 0;
  bool best_overflow = false;
  auto consider = [&](const AclId& id, const AclEntry& entry) {
    if (std::get<0>(id) != p.acl_wide) return;
    if (hidden_places && hidden_places->count(entry.place)) return;
    const Bits& value = std::get<2>(id);
    const Bits& mask = std::get<1>(id);
    for (int w = 0; w < 5; ++w) {
      if ((key[w] & mask[w]) != value[w]) return;
    }
    const uint16_t priority = entry.priority, rule_id = std::get<3>(id);
    if (hit && (priority < best_priority || (priority == best_priority && rule_id >= best_id))) return;
    hit = true;
    best_priority = priority;
    best_id = rule_id;
    best_action = entry.action;
    best_overflow = entry.place >= kAclBanks * 256;
  };
  for (auto& [id, entry] : acl_) {
    if (!then.count(id)) consider(id, entry);
  }
  for (auto& [id, old] : then) {
    if (old) consider(id, *old);
  }
  if (!hit) return;
  r.acl_hit = true;
  r.acl_action = best_action;
  r.acl_priority = best_priority;
  r.acl_rule_id = best_id;
  r.acl_overflow = best_overflow;
}

// rows a command adds to the transaction log; an unknown count may be refused where it could overflow
bool Model::log_fits(int low, int high, const Receipt* seen, bool known) {
  if (!txn_.open) return true;
  const int depth = choices.log_depth;
  bool fits = txn_.log_high + high <= depth;
  if (!fits && txn_.log_low + low <= depth) fits = !(seen && seen->code == kTxnTooLarge);
  if (!fits && seen && seen->code == kTxnTooLarge && (!known || txn_.log_low + low <= depth))
    ++unpredicted_.txn_too_large;
  if (!fits || dry_) return fits;
  txn_.log_low += low;
  txn_.log_high += high;
  return true;
}

bool Model::log_room(int low, int high, const Receipt* seen, bool known) {
  const bool was_dry = dry_;
  dry_ = true;
  const bool room = log_fits(low, high, seen, known);
  dry_ = was_dry;
  return room;
}

void Model::set_route(const RouteKey& k, int32_t nexthop) {
  auto found = routes_.find(k);
  if (!pending_.routes.count(k)) pending_.routes[k] = found == routes_.end() ? -1 : found->second;
  if (nexthop < 0)
    routes_.erase(k);
  else
    routes_[k] = nexthop;
  txn_.changed = true;
}

void Model::set_rule(const AclId& id, const std::optional<AclEntry>& entry) {
  auto found = acl_.find(id);
  if (!pending_.rules.count(id)) {
    pending_.rules[id] = found == acl_.end() ? std::nullopt : std::optional<AclEntry>(found->second);
  }
  if (entry)
    acl_[id] = *entry;
  else
    acl_.erase(id);
  txn_.changed = true;
}

// bits of the address below the length are ignored
uint8_t Model::lpm_command(const std::vector<uint64_t>& beats, const Receipt* seen) {
  if (beats.size() != 3 || beats[1] >> 12 != 0) return kBadCommand;
  const uint64_t head = beats[0];
  const bool insert = uint8_t(head >> 56) == kLpmInsert;
  const bool ipv6 = head >> 48 & 1;
  const int length = head >> 16 & 0x7F;
  const uint16_t nexthop = uint16_t(head);
  if (length > (ipv6 ? 64 : 32)) return kUnsupportedMask;
  if (fault_refuses_lpm(ipv6, uint16_t(beats[1]), length)) return kUncorrectable;
  const RouteKey k = route_key(ipv6, uint16_t(beats[1]), length, prefix_of(beats[2], length, ipv6));
  auto found = routes_.find(k);
  const bool present = found != routes_.end();
  if (!insert && !present) return kNotFound;
  if (insert && present && found->second == nexthop) return kOk;

  // room depends on placement, so a refusal is taken from the receipt
  if (seen && seen->code == kTableFull) {
    ++unpredicted_.lpm_table_full;
    return kTableFull;
  }
  // a default takes the row of its vrf once per transaction; a bucket row depends on placement
  const uint16_t vrf = uint16_t(beats[1]);
  const bool new_row = length == 0 && !txn_.default_rows.count(vrf);
  if (length == 0 && !log_fits(new_row, new_row, seen, true)) return kTxnTooLarge;
  if (length > 0 && !log_fits(0, ipv6 ? 2 : 1, seen, false)) return kTxnTooLarge;
  if (dry_) return kOk;
  if (length == 0) txn_.default_rows.insert(vrf);
  set_route(k, insert ? nexthop : -1);
  return kOk;
}

int Model::group_of(bool wide, const Bits& mask) const {
  for (int g = 0; g < kAclGroups; ++g) {
    if (group_valid_[g] && groups_[g].wide == wide && groups_[g].mask == mask) return g;
  }
  return -1;
}

// the row of the group's bank with the most free slots, the lowest bank on a tie, else the lowest free overflow entry
int Model::place_rule(bool wide, const Bits& mask, const Bits& value) const {
  const int g = group_of(wide, mask);
  if (g >= 0) {
    const int n = wide ? 40 : 20;
    std::vector<uint8_t> bytes(n);
    for (int i = 0; i < n; ++i) {
      const int low = 8 * (n - 1 - i);
      bytes[i] = uint8_t(value[low / 64] >> (low % 64));
    }
    const uint32_t crc = crc32c(bytes.data(), n);
    int best = -1, most = 0;
    for (int b = 0; b < kAclBanks; ++b) {
      if (bank_group_[b] != g) continue;
      const int row = hash_mix(crc ^ bank_seed_[b]) & 63;
      int free = 0, first = -1;
      for (int s = 3; s >= 0; --s) {
        if (acl_used_[b * 256 + row * 4 + s]) continue;
        ++free;
        first = b * 256 + row * 4 + s;
      }
      if (free > most) {
        most = free;
        best = first;
      }
    }
    if (best >= 0) return best;
  }
  for (int e = 0; e < kAclOverflow; ++e) {
    if (!acl_used_[kAclBanks * 256 + e]) return kAclBanks * 256 + e;
  }
  return -1;
}

void Model::release(int place) {
  if (place >= 0 && place < int(acl_used_.size())) acl_used_[place] = 0;
}

size_t Model::acl_overflow_count() const {
  size_t n = 0;
  for (auto& [id, entry] : acl_) n += entry.place >= kAclBanks * 256;
  for (auto& [id, old] : pending_.rules) {
    if (acl_.count(id)) n -= acl_.at(id).place >= kAclBanks * 256;
    if (old) n += old->place >= kAclBanks * 256;
  }
  return n;
}

uint8_t Model::acl_command(const std::vector<uint64_t>& beats, const Receipt* seen) {
  (void)seen;
  const uint64_t head = beats.empty() ? 0 : beats[0];
  if (beats.size() != command_beats(head) || beats[1] >> 24 != 0) return kBadCommand;
  AclRule rule;
  rule.wide = head >> 48 & 1;
  rule.rule_id = uint16_t(head);
  rule.priority = uint16_t(head >> 16);
  rule.action = uint32_t(beats[1]);
  const size_t words = rule.wide ? 5 : 3;
  if (!pull_field(beats, 2, rule.wide, rule.value) || !pull_field(beats, 2 + words, rule.wide, rule.mask))
    return kBadCommand;
  for (int w = 0; w < 5; ++w) rule.value[w] &= rule.mask[w];
  if (fault_refuses_acl(rule)) return kUncorrectable;
  const AclId id{rule.wide, rule.mask, rule.value, rule.rule_id};
  const bool insert = uint8_t(head >> 56) == kAclInsert;
  auto found = acl_.find(id);
  const bool present = found != acl_.end();
  const auto added = acl_added_.find(id);
  const bool added_here = added != acl_added_.end();
  auto row_of = [](int place) { return place < kAclBanks * 256 ? place / 4 : -1; };

  // delete: a pending-add of the transaction is emptied at once and logs nothing
  if (!insert) {
    if (!present) return kNotFound;
    const int place = found->second.place;
    if (!added_here && !log_fits(row_of(place) >= 0, row_of(place) >= 0, seen, true)) return kTxnTooLarge;
    if (dry_) return kOk;
    if (added_here) {
      release(place);
      acl_rollback_.erase(std::remove(acl_rollback_.begin(), acl_rollback_.end(), place), acl_rollback_.end());
      acl_added_.erase(added);
    } else {
      acl_release_.push_back(place);
    }
    set_rule(id, std::nullopt);
    return kOk;
  }

  // insert: a repeat changes nothing, a pending-add of the transaction is rewritten in place
  if (present && found->second.priority == rule.priority && found->second.action == rule.action) return kOk;
  if (added_here) {
    if (dry_) return kOk;
    set_rule(id, AclEntry{rule.priority, rule.action, found->second.place});
    return kOk;
  }
  const int place = place_rule(rule.wide, rule.mask, rule.value);
  if (place < 0) return group_of(rule.wide, rule.mask) >= 0 ? kTableFull : kUnsupportedMask;
  int rows = row_of(place) >= 0;
  if (present && row_of(found->second.place) >= 0 && row_of(found->second.place) != row_of(place)) ++rows;
  if (!log_fits(rows, rows, seen, true)) return kTxnTooLarge;
  if (dry_) return kOk;
  acl_used_[place] = 1;
  acl_rollback_.push_back(place);
  acl_added_[id] = place;
  if (present) acl_release_.push_back(found->second.place);
  set_rule(id, AclEntry{rule.priority, rule.action, place});
  return kOk;
}

// a group changes at once and only over banks that hold no rule, so it never changes a lookup answer
uint8_t Model::group_command(const std::vector<uint64_t>& beats) {
  const uint64_t head = beats.empty() ? 0 : beats[0];
  if (beats.size() != command_beats(head)) return kBadCommand;
  AclGroupCfg cfg;
  cfg.group = head & 15;
  cfg.wide = head >> 48 & 1;
  cfg.bank_mask = uint32_t(beats[1] >> 32);
  cfg.seed = uint32_t(beats[1]);
  if (!pull_field(beats, 2, cfg.wide, cfg.mask)) return kBadCommand;
  const int g = cfg.group;
  for (int b = 0; b < kAclBanks; ++b) {
    const bool named = cfg.bank_mask >> b & 1;
    if (named && bank_group_[b] >= 0 && bank_group_[b] != g) return kBadCommand;
    if (!named && bank_group_[b] != g) continue;
    for (int s = 0; s < 256; ++s) {
      if (acl_used_[b * 256 + s]) return kBadCommand;
    }
  }
  if (cfg.bank_mask != 0) {
    for (int other = 0; other < kAclGroups; ++other) {
      if (other != g && group_valid_[other] && groups_[other].wide == cfg.wide && groups_[other].mask == cfg.mask)
        return kBadCommand;
    }
  }
  if (dry_) return kOk;
  for (int b = 0; b < kAclBanks; ++b) {
    if (bank_group_[b] == g) bank_group_[b] = -1;
    if (cfg.bank_mask >> b & 1) {
      bank_group_[b] = g;
      bank_seed_[b] = hash_mix(cfg.seed ^ uint32_t(uint64_t(b) * 0x9E3779B9u));
    }
  }
  groups_[g] = cfg;
  group_valid_[g] = cfg.bank_mask != 0;
  return kOk;
}

// whether the split moves at once, after an evacuation of live buckets, or not at all depends on placement, so
// the receipt decides; an evacuation outside a transaction commits on its own and raises the epoch with no
// change of any route
uint8_t Model::split_command(const std::vector<uint64_t>& beats, const Receipt* seen) {
  if (beats.size() != 1) return kBadCommand;
  const int row = int(beats[0] & 0x1FFF);
  if (row > kL3Rows) return kBadCommand;
  if (seen && seen->code == kTableFull) {
    ++unpredicted_.split_full;
    return kTableFull;
  }
  // the check pass of an evacuation reads pivots and buckets that the model does not place
  if (seen && seen->code == kUncorrectable && !table_faults_.empty()) return kUncorrectable;
  if (dry_) return kOk;
  split_ = row;
  // a move that evacuates live buckets swaps their pivots in a commit of its own; the route set is unchanged, so
  // the model takes the commit from the receipt
  if (seen && seen->code == kOk && !txn_.open && seen->epoch == uint16_t(epoch() + 1)) {
    txn_.changed = true;
    ++split_moves_;
  }
  return kOk;
}

uint8_t Model::txn_command(uint8_t opcode, const std::vector<uint64_t>& beats) {
  if (beats.size() != 1) return kBadCommand;
  if (opcode == kBegin) {
    if (txn_.open) return kBadCommand;
    if (dry_) return kOk;
    txn_ = Txn{};
    txn_.open = true;
    txn_.all_or_nothing = beats[0] >> 48 & 1;
    return kOk;
  }
  if (!txn_.open) return kBadCommand;
  if (dry_) return kOk;
  uint8_t code = kOk;
  if (opcode == kAbort) {
    drop_pending();
    code = choices.abort_code;
  } else if (txn_.all_or_nothing && txn_.failed) {
    drop_pending();
    code = choices.failed_commit_code;
  } else {
    close_epoch();
  }
  txn_ = Txn{};
  return code;
}

// the commit or abort rewrites the logged rows in log order, each while it still holds a pending slot
// of the transaction; correctable slots are written back corrected and the first write takes an armed injection
void Model::settle_txn_rows() {
  std::set<int> rows;
  for (int index : em_work_.pending)
    if (index < kTableSlots) rows.insert(index / kSlots);
  for (int index : em_work_.held)
    if (index < kTableSlots) rows.insert(index / kSlots);
  std::set<int> written;
  for (int row : em_work_.log_order) {
    if (!rows.count(row) || !written.insert(row).second) continue;
    const bool inject = injection_.armed && injection_.table == 0;
    RowErr errs{};
    for (int s = 0; s < kSlots; ++s) {
      Slot v = at(em_work_, row * kSlots + s);
      if (v.err == kCorrectable && settle_corrects) v.err = kClean;
      if (inject && injection_.slot == s && v.err != kBroken) {
        auto in_word = [](int bit) { return bit >= 0 && bit < kCodewordBits; };
        int flips = in_word(injection_.bit_a);
        if (injection_.double_bit && in_word(injection_.bit_b))
          flips += in_word(injection_.bit_a) && injection_.bit_a == injection_.bit_b ? -1 : 1;
        v.err = flips == 0 ? kClean : flips == 1 ? kCorrectable : kBroken;
      }
      errs[s] = v.err;
      em_work_.next[row * kSlots + s] = v;
    }
    if (inject) injection_.armed = false;
    txn_transient_.push_back({row, errs});
  }
}

// the open changes become the next epoch, or vanish when there are none
void Model::empty_commit() {
  if (txn_.open) throw std::logic_error("empty commit inside a transaction");
  txn_.changed = true;
  close_epoch();
}

void Model::close_epoch() {
  if (txn_.changed) {
    ++current_;
    EpochLog log{current_, {}, {}};
    if (em_dirty_) {
      settle_txn_rows();
      for (auto& [index, v] : em_work_.next) {
        Slot& slot = index < kTableSlots ? slots_[index] : stash_[index - kTableSlots];
        log.undo.push_back({index, slot});
        slot = v;
      }
      count_ += em_delta_;
    }
    log.transient = std::move(txn_transient_);
    history_.push_back(std::move(log));
    if (!pending_.empty()) {
      pending_.number = current_;
      undo_.push_back(std::move(pending_));
    }
    if (loose_) count_ = logical_.size();
    // a paused rehash tries its row again after a committed delete
    if (txn_.em_deleted) rehash_.paused = false;
  }
  for (int place : acl_release_) release(place);
  acl_release_.clear();
  acl_rollback_.clear();
  acl_added_.clear();
  txn_transient_.clear();
  em_work_ = Work{};
  em_dirty_ = false;
  em_delta_ = 0;
  pending_ = Undo{};
  txn_.changed = false;
  txn_.em_deleted = false;
}

void Model::drop_pending() {
  for (auto& [k, old] : pending_.routes) {
    if (old < 0)
      routes_.erase(k);
    else
      routes_[k] = old;
  }
  for (auto& [id, old] : pending_.rules) {
    if (old)
      acl_[id] = *old;
    else
      acl_.erase(id);
  }
  // moves made by the transaction's chains stay, its new copies go and its old copies come back
  if (em_dirty_) settle_txn_rows();
  if (!history_.empty()) {
    auto& last = history_.back().transient;
    last.insert(last.end(), txn_transient_.begin(), txn_transient_.end());
  }
  txn_transient_.clear();
  for (auto& [index, v] : em_work_.next) {
    // an old copy comes back with the codeword state its row write left
    if (em_work_.held.count(index)) {
      if (index < kTableSlots) slots_[index].err = v.err;
      continue;
    }
    Slot& slot = index < kTableSlots ? slots_[index] : stash_[index - kTableSlots];
    if (em_work_.pending.count(index)) {
      const uint8_t err = v.err;
      slot = Slot{};
      slot.err = err;
    } else {
      slot = v;
    }
  }
  em_work_ = Work{};
  em_dirty_ = false;
  em_delta_ = 0;
  for (int place : acl_rollback_) release(place);
  acl_release_.clear();
  acl_rollback_.clear();
  acl_added_.clear();
  while (!loose_history_.empty() && loose_history_.back().number > current_) {
    const LooseLog& log = loose_history_.back();
    if (log.present)
      logical_[log.key] = log.old;
    else
      logical_.erase(log.key);
    loose_history_.pop_back();
  }
  pending_ = Undo{};
  txn_.changed = false;
}

// faults of the alpm and acl tables

int Model::fault_choices() const {
  int n = 0;
  for (const TableFault& f : table_faults_) n += f.table >= 1 && f.table <= 3 && f.broken && f.lost == 2;
  return n;
}

std::vector<bool> Model::fault_losses() const {
  std::vector<bool> losses;
  int choice = 0;
  for (const TableFault& f : table_faults_) {
    bool lost = f.lost == 1;
    if (f.table >= 1 && f.table <= 3 && f.broken && f.lost == 2)
      lost = fault_variant_ >= 0 && (fault_variant_ >> choice++ & 1);
    losses.push_back(lost);
  }
  return losses;
}

// a vrf default row holds both families, so lookups of either family read it
bool Model::lpm_fault_reads(const TableFault& f, const LpmKey& key) const {
  if (f.table == 3) return f.vrf == key.vrf;
  if (f.table != 1 && f.table != 2) return false;
  return key.ipv6 == f.ipv6 && (f.vrf < 0 || f.vrf == key.vrf);
}

int Model::acl_row(int bank, const Bits& masked_value, bool wide) const {
  const int n = wide ? 40 : 20;
  std::vector<uint8_t> bytes(n);
  for (int i = 0; i < n; ++i) {
    const int low = 8 * (n - 1 - i);
    bytes[i] = uint8_t(masked_value[low / 64] >> (low % 64));
  }
  return hash_mix(crc32c(bytes.data(), n) ^ bank_seed_[bank & 31]) & 63;
}

bool Model::acl_fault_reads(const TableFault& f, const Profile& p, const Bits& key) const {
  if (f.table != 4) return false;
  const int g = bank_group_[f.bank & 31];
  if (g < 0 || !group_valid_[g] || groups_[g].wide != p.acl_wide) return false;
  Bits masked{};
  for (int w = 0; w < 5; ++w) masked[w] = key[w] & groups_[g].mask[w];
  return acl_row(f.bank, masked, p.acl_wide) == f.row;
}

void Model::apply_table_faults(const Profile& p, const Pv& pv, uint16_t range_bits, uint64_t number,
                               Record& r) const {
  const std::vector<bool> losses = fault_losses();
  if (p.lpm_enable) {
    const LpmKey key = lpm_key(p, pv);
    std::set<int> hidden;
    for (size_t i = 0; i < table_faults_.size(); ++i) {
      const TableFault& f = table_faults_[i];
      if (f.table < 1 || f.table > 3 || !f.broken) continue;
      if (lpm_fault_reads(f, key)) r.lpm_err = true;
      if (!losses[i] || key.ipv6 != f.ipv6 || key.vrf != f.lost_vrf) continue;
      for (int length = f.lost_low; length <= f.lost_high; ++length) hidden.insert(length);
    }
    if (!hidden.empty()) {
      r.lpm_hit = false;
      r.lpm_source = kLpmMiss;
      r.lpm_nexthop = 0;
      answer_lpm(p, pv, number, r, &hidden);
    }
  }
  if (p.acl_enable) {
    const Bits key = acl_key_bits(acl_key(p, pv, range_bits));
    std::set<int> hidden;
    for (const TableFault& f : table_faults_) {
      if (f.table != 4 || !f.broken || !acl_fault_reads(f, p, key)) continue;
      r.acl_err = true;
      hidden.insert(f.bank * 256 + f.row * 4 + f.slot);
    }
    if (!hidden.empty()) {
      r.acl_hit = r.acl_overflow = false;
      r.acl_action = 0;
      r.acl_priority = r.acl_rule_id = 0;
      answer_acl(p, pv, range_bits, number, r, &hidden);
    }
  }
}

std::pair<int, int> Model::table_fault_counts(const Pv& pv, int profile_index) const {
  const Profile& p = profiles_[profile_index & 63];
  std::pair<int, int> counts{0, 0};
  const LpmKey lpm = lpm_key(p, pv);
  const Bits acl = acl_key_bits(acl_key(p, pv, range_hits(ranges_, p, pv)));
  for (const TableFault& f : table_faults_) {
    const bool reads = (p.lpm_enable && lpm_fault_reads(f, lpm)) || (p.acl_enable && acl_fault_reads(f, p, acl));
    if (!reads) continue;
    ++(f.broken ? counts.second : counts.first);
  }
  return counts;
}

// a command reads the l2 rows of its family, its bucket or its vrf default word
bool Model::fault_refuses_lpm(bool ipv6, uint16_t vrf, int length) const {
  for (const TableFault& f : table_faults_) {
    if (!f.broken || f.ipv6 != ipv6) continue;
    if (f.table == 1 && length > 0) return true;
    if (f.table == 2 && length > 0 && f.vrf == vrf) return true;
    if (f.table == 3 && length == 0 && f.vrf == vrf) return true;
  }
  return false;
}

bool Model::fault_refuses_acl(const AclRule& rule) const {
  const int g = group_of(rule.wide, rule.mask);
  if (g < 0) return false;
  for (const TableFault& f : table_faults_) {
    if (f.table != 4 || !f.broken || bank_group_[f.bank & 31] != g) continue;
    if (acl_row(f.bank, rule.value, rule.wide) == f.row) return true;
  }
  return false;
}

int Model::acl_place(const AclRule& rule) const {
  Bits value{};
  for (int w = 0; w < 5; ++w) value[w] = rule.value[w] & rule.mask[w];
  auto found = acl_.find(AclId{rule.wide, rule.mask, value, rule.rule_id});
  return found == acl_.end() ? -1 : found->second.place;
}

}  // namespace kc
