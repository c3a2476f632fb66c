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
  std::fill(words, words + 5, 0u);
  visit_record(*this, [&](const char*, const auto& v, int lo, int width) { put_bits(words, lo, width, uint32_t(v)); });
}

bool Record::operator==(const Record& other) const {
  uint32_t a[5], b[5];
  pack(a);
  other.pack(b);
  return std::equal(a, a + 5, b);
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

  // flag bits other than wide and static, and arg[31:24] of an insert, are ignored
  EmKey key;
  trace_ = Trace{};
  if ((r.opcode == kEmInsert || r.opcode == kEmDelete) && decode_key(beats, key)) {
    if (loose_)
      r.code = loose_command(r.opcode == kEmInsert, key, head & 0xFFFFFF, head >> 49 & 1, seen);
    else
      r.code = em_command(r.opcode == kEmInsert, key, head & 0xFFFFFF, head >> 49 & 1);
  }

  // rehash, accepted at once and run in the background
  if (r.opcode == kRehash && beats.size() == 1 && !rehash_.active) {
    r.code = kOk;
    if (!dry_) {
      if (!loose_) enter_loose();
      rehash_ = Rehash{true, false, int(head >> 48 & 1), uint32_t(head), r.cookie, 0};
    }
  }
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
  return x.kind == kEmpty && x.err != kBroken;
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
    if (at(w, kTableSlots + e).kind == kEmpty) return e;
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

uint8_t Model::em_command(bool insert, const EmKey& key, uint32_t result, bool is_static) {
  auto rows = rows_of(key);
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      if (slots_[rows[b] * kSlots + s].err == kBroken) return kUncorrectable;
    }
  }

  // old copy
  uint8_t head = key.wide ? kWideHead : kNarrow;
  int old_index = -1;
  for (int b = 0; b < 4; ++b) {
    for (int s = 0; s < kSlots; ++s) {
      const Slot& x = slots_[rows[b] * kSlots + s];
      if (x.kind == head && x.key == key.bytes) old_index = rows[b] * kSlots + s;
    }
  }
  for (int e = 0; e < kStash && old_index < 0; ++e) {
    if (stash_[e].kind == head && stash_[e].key == key.bytes) old_index = kTableSlots + e;
  }
  if (!insert && old_index < 0) return kNotFound;

  // an insert that repeats the entry exactly changes nothing, so it does not commit
  if (insert && old_index >= 0) {
    const Slot& old = old_index < kTableSlots ? slots_[old_index] : stash_[old_index - kTableSlots];
    if (old.result == (result & 0xFFFFFF) && old.is_static == is_static) return kOk;
  }

  Work w;
  w.injection = injection_;
  Slot entry;
  entry.kind = head;
  entry.key = key.bytes;
  entry.result = result & 0xFFFFFF;
  entry.is_static = is_static;

  // new copy, with the old copy's slots still taken; a modify never chains
  int new_row = -1;
  std::map<int, Slot> new_changes;
  std::vector<int> settles;
  if (insert) {
    Placement p = place(w, rows, key.wide);
    bool chained = false;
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
      int e = free_stash(w);
      if (e < 0) {
        abandon(w);
        return old_index < 0 && bound_ > 0 ? kChainTooLong : kTableFull;
      }
      w.next[kTableSlots + e] = entry;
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
  if (insert && old_index < 0) ++count_;
  if (!insert) --count_;
  commit(w, settles);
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

// lpm and acl engines are not built, so every lpm and acl field stays zero, the valid bits too;
// range_hits does not depend on acl_enable
Record Model::base_record(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const {
  const Profile& p = profiles_[profile_index & 63];
  Record r;
  r.epoch = epoch;
  r.profile = profile_index & 63;
  r.init_miss = init_miss;
  r.em_valid = p.em_enable;
  r.range_hits = range_hits(ranges_, p, pv);
  return r;
}

Record Model::expected(const Pv& pv, int profile_index, uint16_t epoch, bool init_miss) const {
  Record r = base_record(pv, profile_index, epoch, init_miss);
  const Profile& p = profiles_[profile_index & 63];
  if (init_miss || !p.em_enable) return r;
  EmKey key = em_key(p, pv);
  View v = view(key, checked_epoch(epoch));
  std::array<RowErr, 4> errs{};
  for (int i = 0; i < 4 * kSlots; ++i) errs[i / kSlots][i % kSlots] = v.slots[i].err;
  answer(v, errs, key, r);
  return r;
}

std::string Model::check(const Pv& pv, int profile_index, bool init_miss, const Record& got,
                         const std::vector<EmKey>& moving) const {
  uint64_t number = 0;
  if (!internal_epoch(got.epoch, number)) return "epoch " + hex(got.epoch) + " is retired or not committed";
  const Profile& profile = profiles_[profile_index & 63];
  if (loose_ && number >= loose_start_) {
    Record want = base_record(pv, profile_index, got.epoch, init_miss);
    LooseEntry entry;
    if (!init_miss && profile.em_enable && loose_find(em_key(profile, pv), number, entry)) {
      want.em_hit = true;
      want.em_result = entry.result;
      want.em_stash = got.em_stash;
    }
    if (got == want) return "";
    return "epoch " + hex(got.epoch) + " profile " + std::to_string(profile_index) + ": " + diff(got, want);
  }
  Record want = expected(pv, profile_index, got.epoch, init_miss);
  const Profile& p = profiles_[profile_index & 63];
  bool either = !init_miss && p.em_enable && std::find(moving.begin(), moving.end(), em_key(p, pv)) != moving.end();
  auto same = [&](Record other) {
    if (either && got.em_hit && other.em_hit) other.em_stash = got.em_stash;
    return got == other;
  };
  if (same(want)) return "";

  if (!init_miss && p.em_enable) {
    EmKey key = em_key(p, pv);
    View v = view(key, number);
    auto states = row_states(v, number);
    size_t total = states[0].size() * states[1].size() * states[2].size() * states[3].size();
    for (size_t n = 0; n < total; ++n) {
      std::array<RowErr, 4> errs{};
      size_t rest = n;
      for (int b = 0; b < 4; ++b) {
        errs[b] = states[b][rest % states[b].size()];
        rest /= states[b].size();
      }
      Record other = base_record(pv, profile_index, got.epoch, init_miss);
      answer(v, errs, key, other);
      if (same(other)) return "";
    }
  }
  return "epoch " + hex(got.epoch) + " profile " + std::to_string(profile_index) + ": " + diff(got, want);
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
    if (seen->code == failure) return failure;
  }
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
  count_ = logical_.size();
  ++current_;
  history_.push_back(EpochLog{current_, {}, {}});

  // a paused rehash tries its row again after a delete
  if (!insert) rehash_.paused = false;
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

}  // namespace kc
