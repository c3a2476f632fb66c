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

Placement place_in_buckets(const std::array<uint8_t, 4>& free_masks, bool wide) {
  Placement best;
  int most = 0;
  for (int b = 0; b < 4; ++b) {
    int mask = free_masks[b] & 15;
    int slot = -1;
    if (wide) {
      slot = (mask & 3) == 3 ? 0 : (mask & 12) == 12 ? 2 : -1;
    } else {
      for (int s = 3; s >= 0; --s) {
        if (mask >> s & 1) slot = s;
      }
    }
    int count = __builtin_popcount(mask);
    if (slot >= 0 && count > most) {
      most = count;
      best = {b, slot};
    }
  }
  return best;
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
  injection_ = Injection{};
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

void Model::arm_injection(int table, int slot, bool double_bit, int bit_a, int bit_b) {
  injection_ = Injection{true, table, slot, double_bit, bit_a, bit_b};
}

Receipt Model::command(const std::vector<uint64_t>& beats) {
  Receipt r;
  uint64_t head = beats.empty() ? 0 : beats[0];
  r.opcode = head >> 56;
  r.cookie = head >> 32;
  r.code = kBadCommand;

  // flag bits other than wide and static, and arg[31:24] of an insert, are ignored
  EmKey key;
  if ((r.opcode == kEmInsert || r.opcode == kEmDelete) && decode_key(beats, key)) {
    r.code = em_command(r.opcode == kEmInsert, key, head & 0xFFFFFF, head >> 49 & 1);
  }
  r.epoch = epoch();
  return r;
}

uint8_t Model::em_command(bool insert, const EmKey& key, uint32_t result, bool is_static) {
  auto candidates = em_candidates(key, seed_a_, seed_b_);
  std::array<int, 4> rows{};
  for (int b = 0; b < 4; ++b) {
    rows[b] = candidates[b].bank * kRows + candidates[b].row;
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

  // new copy, with the old copy's slots still occupied
  std::vector<std::pair<int, Slot>> changes;
  std::vector<int> written;
  if (insert) {
    std::array<uint8_t, 4> free_masks{};
    for (int b = 0; b < 4; ++b) {
      for (int s = 0; s < kSlots; ++s) {
        if (slots_[rows[b] * kSlots + s].kind == kEmpty) free_masks[b] |= 1 << s;
      }
    }
    Slot entry;
    entry.kind = head;
    entry.key = key.bytes;
    entry.result = result & 0xFFFFFF;
    entry.is_static = is_static;
    Placement place = place_in_buckets(free_masks, key.wide);
    if (place.bucket >= 0) {
      int index = rows[place.bucket] * kSlots + place.slot;
      changes.push_back({index, entry});
      if (key.wide) {
        Slot tail = entry;
        tail.kind = kWideTail;
        changes.push_back({index + 1, tail});
      }
      written.push_back(rows[place.bucket]);
    } else {
      int e = 0;
      while (e < kStashOverflow && stash_[e].kind != kEmpty) ++e;
      if (e == kStashOverflow) return kTableFull;
      changes.push_back({kTableSlots + e, entry});
    }
  }

  // old copy removed
  if (old_index >= 0) {
    changes.push_back({old_index, Slot{}});
    if (old_index < kTableSlots) {
      if (key.wide) changes.push_back({old_index + 1, Slot{}});
      if (written.empty() || written[0] != old_index / kSlots) written.push_back(old_index / kSlots);
    }
  }
  if (insert && old_index < 0) ++count_;
  if (!insert) --count_;
  commit(std::move(changes), written);
  return kOk;
}

// rows are written in command order; the first one takes an armed injection
void Model::commit(std::vector<std::pair<int, Slot>> changes, const std::vector<int>& rows) {
  std::map<int, Slot> next(changes.begin(), changes.end());
  EpochLog log;
  log.number = current_ + 1;
  for (size_t w = 0; w < rows.size(); ++w) {
    bool inject = w == 0 && injection_.armed && injection_.table == 0;
    RowErr written{};
    for (int s = 0; s < kSlots; ++s) {
      int index = rows[w] * kSlots + s;
      auto found = next.find(index);
      Slot v = found != next.end() ? found->second : slots_[index];

      // uncorrectable words are written back raw, everything else corrected
      uint8_t err = slots_[index].err == kBroken ? kBroken : kClean;
      if (inject && injection_.slot == s && err != kBroken) {
        auto in_word = [](int bit) { return bit >= 0 && bit < kCodewordBits; };
        int flips = in_word(injection_.bit_a);
        if (injection_.double_bit && in_word(injection_.bit_b)) {
          flips += in_word(injection_.bit_a) && injection_.bit_a == injection_.bit_b ? -1 : 1;
        }
        err = flips == 0 ? kClean : flips == 1 ? kCorrectable : kBroken;
      }
      written[s] = err;
      v.err = settle_corrects && err == kCorrectable ? uint8_t(kClean) : err;
      next[index] = v;
    }
    if (inject) injection_.armed = false;
    log.transient.push_back({rows[w], written});
  }

  for (auto& [index, v] : next) {
    Slot& slot = index < kTableSlots ? slots_[index] : stash_[index - kTableSlots];
    log.undo.push_back({index, slot});
    slot = v;
  }
  ++current_;
  history_.push_back(std::move(log));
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

std::string Model::check(const Pv& pv, int profile_index, bool init_miss, const Record& got) const {
  uint64_t number = 0;
  if (!internal_epoch(got.epoch, number)) return "epoch " + hex(got.epoch) + " is retired or not committed";
  Record want = expected(pv, profile_index, got.epoch, init_miss);
  if (got == want) return "";

  const Profile& p = profiles_[profile_index & 63];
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
      if (got == other) return "";
    }
  }
  return "epoch " + hex(got.epoch) + " profile " + std::to_string(profile_index) + ": " + diff(got, want);
}

std::pair<int, int> Model::lookup_ecc_counts(const Pv& pv, int profile_index, uint16_t epoch) const {
  const Profile& p = profiles_[profile_index & 63];
  if (!p.em_enable) return {0, 0};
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
  if (!p.em_enable) return bounds;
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

}  // namespace kc
