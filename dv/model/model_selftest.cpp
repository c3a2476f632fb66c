#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>

#include "kc_model.h"

using namespace kc;

namespace {

int passed = 0;
int failed = 0;

void expect(bool ok, const char* what, int line) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL line %d: %s\n", line, what);
  }
}

#define EXPECT(cond) expect((cond), #cond, __LINE__)

uint32_t key_crc(const EmKey& key) { return crc32c(key.bytes.data(), key.wide ? 18 : 9); }

// chooses the last four key bytes so that the key's crc equals target; crc-32c is affine in
// the key bits for a fixed length, so this is a 32 by 32 solve over gf(2)
EmKey forge(EmKey key, uint32_t target) {
  int n = key.wide ? 18 : 9;
  for (int i = n - 4; i < n; ++i) key.bytes[i] = 0;
  uint32_t base = key_crc(key);
  uint32_t value[32] = {}, combo[32] = {};
  bool have[32] = {};
  for (int j = 0; j < 32; ++j) {
    EmKey probe = key;
    probe.bytes[n - 4 + j / 8] ^= uint8_t(1 << (j % 8));
    uint32_t v = key_crc(probe) ^ base, c = 1u << j;
    for (int bit = 31; bit >= 0 && v; --bit) {
      if (!(v >> bit & 1)) continue;
      if (!have[bit]) {
        have[bit] = true;
        value[bit] = v;
        combo[bit] = c;
        break;
      }
      v ^= value[bit];
      c ^= combo[bit];
    }
  }
  uint32_t need = target ^ base, choice = 0;
  for (int bit = 31; bit >= 0; --bit) {
    if (!(need >> bit & 1) || !have[bit]) continue;
    need ^= value[bit];
    choice ^= combo[bit];
  }
  for (int j = 0; j < 32; ++j) {
    if (choice >> j & 1) key.bytes[n - 4 + j / 8] ^= uint8_t(1 << (j % 8));
  }
  return key;
}

// keys that share one crc, so they share their four candidate buckets under any seeds
constexpr uint32_t kFamilyCrc = 0x5EED1234;

EmKey family(int i, bool wide = false) {
  EmKey key;
  key.wide = wide;
  key.bytes[0] = wide ? 0xB0 : 0xA0;
  key.bytes[1] = uint8_t(i >> 8);
  key.bytes[2] = uint8_t(i);
  return forge(key, kFamilyCrc);
}

// a family of its own crc
EmKey member(uint32_t crc, int i, bool wide = false) {
  EmKey key;
  key.wide = wide;
  key.bytes[0] = wide ? 0xD0 : 0xC0;
  key.bytes[1] = uint8_t(i >> 8);
  key.bytes[2] = uint8_t(i);
  return forge(key, crc);
}

int row_of(const Bucket& b) { return b.bank * kRows + b.row; }

bool same_bucket(const Bucket& a, const Bucket& b) { return a.bank == b.bank && a.row == b.row; }

// a crc whose bucket 0 is bucket 1 of the family, with no other bucket shared
uint32_t neighbour_crc(uint32_t seed_a, uint32_t seed_b) {
  auto c = em_candidates(family(0), seed_a, seed_b);
  for (uint32_t crc = 1;; ++crc) {
    uint32_t m = hash_mix(crc ^ seed_a);
    if (int(m & 0x3FF) != c[1].row || int(m >> 10 & 3) != c[1].bank) continue;
    auto q = em_candidates(member(crc, 0), seed_a, seed_b);
    int shared = 0;
    for (auto& x : q) {
      for (auto& y : c) shared += same_bucket(x, y);
    }
    if (shared == 1) return crc;
  }
}

Pv pv_of(const EmKey& key) {
  Pv pv;
  for (int i = 0; i < 18; ++i) pv.bytes[i] = key.bytes[i];
  return pv;
}

// profile 1 narrow, profile 2 wide, both taking pv bytes 0..17 unmasked
void identity_profiles(Model& model) {
  for (int wide = 0; wide < 2; ++wide) {
    Profile p;
    p.em_enable = true;
    p.em_wide = wide;
    for (int i = 0; i < 18; ++i) p.em_sel[i] = Sel{uint8_t(i), 0xFF};
    model.set_profile(1 + wide, p);
  }
}

Record lookup(const Model& model, const EmKey& key, uint16_t epoch) {
  return model.expected(pv_of(key), key.wide ? 2 : 1, epoch, false);
}

uint8_t insert(Model& model, const EmKey& key, uint32_t result) {
  return model.command(cmd_em_insert(key, result, false, 0x77)).code;
}

uint8_t erase(Model& model, const EmKey& key) { return model.command(cmd_em_delete(key, 0x78)).code; }

bool at(const Model& model, const EmKey& key, const Bucket& bucket, int slot) {
  Location where = model.locate(key);
  return where.found && !where.stash && where.bank == bucket.bank && where.row == bucket.row && where.slot == slot;
}

bool in_stash(const Model& model, const EmKey& key, int entry) {
  Location where = model.locate(key);
  return where.found && where.stash && where.entry == entry;
}

void test_hash() {
  const char* digits = "123456789";
  EXPECT(crc32c(reinterpret_cast<const uint8_t*>(digits), 9) == 0xE3069283u);
  EXPECT(hash_mix(0) == 0xCCCCCCCCu);
  EXPECT(hash_mix(0x55555555u) == 0);
  EXPECT(hash_mix(0x12345678u) == 0x5CA6D6B0u);

  // seed a gives m = 0, seed b gives m = 0xcccccccc
  EmKey key;
  for (int i = 0; i < 9; ++i) key.bytes[i] = uint8_t(i + 1);
  uint32_t crc = key_crc(key);
  EXPECT(crc == 0x5A14B9F9u);
  auto c = em_candidates(key, crc ^ 0x55555555u, crc);
  EXPECT(c[0].bank == 0 && c[1].bank == 1 && c[0].row == 0 && c[1].row == 0);
  EXPECT(c[2].bank == 7 && c[3].bank == 6 && c[2].row == 0xCC && c[3].row == 0xCC);

  // reset seeds
  c = em_candidates(key, 0x9E3779B9u, 0x7F4A7C15u);
  EXPECT(c[0].bank == 2 && c[1].bank == 3 && c[0].row == 482 && c[1].row == 482);
  EXPECT(c[2].bank == 6 && c[3].bank == 7 && c[2].row == 558 && c[3].row == 558);
  EmKey wide;
  wide.wide = true;
  for (int i = 0; i < 18; ++i) wide.bytes[i] = uint8_t(i + 1);
  c = em_candidates(wide, 0x9E3779B9u, 0x7F4A7C15u);
  EXPECT(c[0].bank == 3 && c[1].bank == 2 && c[0].row == 581);
  EXPECT(c[2].bank == 5 && c[3].bank == 4 && c[2].row == 631);
  EXPECT(key_crc(family(1)) == kFamilyCrc && key_crc(family(2, true)) == kFamilyCrc);
}

void test_encoding() {
  EmKey narrow;
  for (int i = 0; i < 9; ++i) narrow.bytes[i] = uint8_t(i + 1);
  auto beats = cmd_em_insert(narrow, 0xABCDEF, true, 0x1234);
  EXPECT(beats.size() == 3);
  EXPECT(beats[0] == 0x1002123400ABCDEFull);
  EXPECT(beats[1] == 0x0203040506070809ull);
  EXPECT(beats[2] == 0x01ull);

  EmKey wide;
  wide.wide = true;
  for (int i = 0; i < 18; ++i) wide.bytes[i] = uint8_t(i + 1);
  beats = cmd_em_delete(wide, 0xBEEF);
  EXPECT(beats.size() == 4);
  EXPECT(beats[0] == 0x1101BEEF00000000ull);
  EXPECT(beats[1] == 0x0B0C0D0E0F101112ull);
  EXPECT(beats[2] == 0x030405060708090Aull);
  EXPECT(beats[3] == 0x0102ull);

  Receipt r = Receipt::unpack(0x1008123400050000ull);
  EXPECT(r.opcode == 0x10 && r.code == kBadCommand && r.cookie == 0x1234 && r.epoch == 5 && r.info == 0);
  EXPECT(r.pack() == 0x1008123400050000ull);

  uint32_t words[6] = {0x1357BEEF, 0, 0x50000000, 0x92AF37BC, 0x8022469F, 0x0091D565};
  Record rec = Record::unpack(words);
  EXPECT(rec.epoch == 0x1234 && rec.profile == 0x3F && rec.em_hit && !rec.em_stash && rec.em_result == 0xABCDEF);
  EXPECT(rec.lpm_source == 5 && rec.acl_rule_id == 0x1357 && rec.range_hits == 0xBEEF && !rec.init_miss);
  EXPECT(rec.fwd_result == 0xAB2C01 && rec.fwd_source == 6 && rec.class_value == 0x11 && !rec.copy_cpu &&
         rec.decision == 2);
  uint32_t back[6];
  rec.pack(back);
  EXPECT(std::memcmp(words, back, sizeof words) == 0);
}

void test_profile_window() {
  Profile p;
  p.em_enable = true;
  p.em_wide = true;
  p.acl_wide = true;
  p.lpm_vrf = 0xABC;
  p.acl_range_mask = 0x1234;
  p.acl_sel[0] = Sel{5, 0xFF};
  p.acl_sel[2] = Sel{0x3F, 0xA5};
  p.em_sel[0] = Sel{1, 0xF0};
  p.lpm_sel[0] = Sel{0x2A, 0x0F};
  auto w = p.window_words();
  EXPECT(w[0] == 0x500005FFu);
  EXPECT(w[1] == 0x3FAu);
  EXPECT(w[16] == 0xA0F00000u);
  EXPECT(w[17] == 0x2u);
  EXPECT(w[21] == 0x1F0u);
  EXPECT(w[28] == 0x40000000u);
  EXPECT(w[29] == 0x31ABC123u);
  int others = 0;
  for (int i = 0; i < 30; ++i) others += (i != 0 && i != 1 && i != 16 && i != 17 && i != 21 && i != 28 && i != 29) && w[i];
  EXPECT(others == 0);
  EXPECT(Profile::from_window(w).window_words() == w);
}

void test_keys() {
  Pv pv;
  pv.bytes[3] = 0xAB;
  pv.bytes[63] = 0x12;
  pv.bytes[0] = 0x34;
  pv.bytes[10] = 0x05;
  pv.bytes[20] = 0xF1;
  pv.bytes[21] = 0x23;
  pv.bytes[22] = 0xC0;
  pv.bytes[23] = 0xA8;
  pv.bytes[24] = 0x01;
  pv.bytes[25] = 0x02;

  Profile p;
  p.em_sel[0] = Sel{3, 0xFF};
  p.em_sel[1] = Sel{63, 0x0F};
  p.em_sel[2] = Sel{0, 0xF0};
  p.em_sel[9] = Sel{3, 0xFF};
  EmKey k = em_key(p, pv);
  EXPECT(!k.wide && k.bytes[0] == 0xAB && k.bytes[1] == 0x02 && k.bytes[2] == 0x30 && k.bytes[3] == 0);
  EXPECT(k.bytes[9] == 0);
  p.em_wide = true;
  k = em_key(p, pv);
  EXPECT(k.wide && k.bytes[9] == 0xAB);

  p.lpm_sel[0] = Sel{20, 0xFF};
  p.lpm_sel[1] = Sel{21, 0xFF};
  for (int i = 2; i < 10; ++i) p.lpm_sel[i] = Sel{uint8_t(20 + i), 0xFF};
  p.lpm_vrf = 0x400;
  LpmKey l = lpm_key(p, pv);
  EXPECT(l.vrf == 0x523 && l.address == 0xC0A80102u);
  p.lpm_ipv6 = true;
  EXPECT(lpm_key(p, pv).address == 0xC0A8010200000000ull);

  // checker 0 wraps from byte 63 to byte 0, checker 1 sits on both bounds
  std::array<RangeCfg, 16> ranges{};
  ranges[0] = RangeCfg{true, 63, 0x1234, 0x1234};
  ranges[1] = RangeCfg{true, 10, 0x0500, 0x0500};
  ranges[2] = RangeCfg{true, 10, 0x0501, 0xFFFF};
  ranges[3] = RangeCfg{false, 10, 0, 0xFFFF};
  ranges[4] = RangeCfg{true, 10, 0, 0xFFFF};
  p.acl_range_mask = 0x000F;
  EXPECT(range_hits(ranges, p, pv) == 0x3);
  p.acl_range_mask = 0xFFFE;
  EXPECT(range_hits(ranges, p, pv) == 0x12);

  p.acl_sel[0] = Sel{3, 0x0F};
  p.acl_sel[17] = Sel{63, 0xFF};
  auto a = acl_key(p, pv, 0xBEEF);
  EXPECT(a.size() == 20 && a[0] == 0x0B && a[17] == 0x12 && a[18] == 0xBE && a[19] == 0xEF);
  p.acl_wide = true;
  EXPECT(acl_key(p, pv, 0).size() == 40);

  // record of a model lookup carries range bits and profile
  Model model;
  p.em_enable = false;
  model.set_profile(9, p);
  for (int i = 0; i < 16; ++i) model.set_range(i, ranges[i]);
  Record r = model.expected(pv, 9, 0, false);
  EXPECT(r.profile == 9 && r.range_hits == 0x12 && !r.em_valid && !r.acl_valid && !r.lpm_valid);
  r = model.expected(pv, 9, 0, true);
  EXPECT(r.init_miss && r.range_hits == 0x12);
}

void test_place_rule() {
  auto same = [](Placement p, int bucket, int slot) { return p.bucket == bucket && p.slot == slot; };
  EXPECT(same(place_in_buckets({15, 15, 15, 15}, false), 0, 0));
  EXPECT(same(place_in_buckets({14, 15, 15, 15}, false), 1, 0));
  EXPECT(same(place_in_buckets({0, 0, 0, 0}, false), -1, -1));
  EXPECT(same(place_in_buckets({8, 4, 0, 0}, false), 0, 3));
  EXPECT(same(place_in_buckets({0, 6, 0, 14}, false), 3, 1));
  EXPECT(same(place_in_buckets({13, 3, 5, 0}, true), 0, 2));
  EXPECT(same(place_in_buckets({5, 12, 3, 0}, true), 1, 2));
  EXPECT(same(place_in_buckets({11, 15, 0, 0}, true), 1, 0));
  EXPECT(same(place_in_buckets({5, 10, 9, 6}, true), -1, -1));
  EXPECT(same(place_in_buckets({7, 0, 0, 0}, true), 0, 0));

  // compaction: one free slot in each pair and a valid 72-bit entry in the other slot of pair (2, 3)
  auto compacted = [](Placement p, int bucket, int from, int to) {
    return p.bucket == bucket && p.slot == 2 && p.compact && p.from == from && p.to == to;
  };
  EXPECT(compacted(place_in_buckets({10, 0, 0, 0}, true, {4, 0, 0, 0}), 0, 2, 1));
  EXPECT(compacted(place_in_buckets({0, 5, 0, 0}, true, {0, 8, 0, 0}), 1, 3, 0));
  EXPECT(compacted(place_in_buckets({0, 0, 9, 0}, true, {0, 0, 4, 0}), 2, 2, 0));
  EXPECT(same(place_in_buckets({5, 0, 0, 0}, true, {2, 0, 0, 0}), -1, -1));
  EXPECT(compacted(place_in_buckets({10, 12, 0, 0}, true, {4, 0, 0, 0}), 0, 2, 1));
  EXPECT(same(place_in_buckets({10, 14, 0, 0}, true, {4, 0, 0, 0}), 1, 2));
  EXPECT(compacted(place_in_buckets({5, 10, 9, 6}, true, {8, 0, 0, 0}), 0, 3, 0));
  EXPECT(!place_in_buckets({12, 0, 0, 0}, true, {3, 0, 0, 0}).compact);
  EXPECT(same(place_in_buckets({6, 0, 0, 0}, false, {9, 0, 0, 0}), 0, 1));
}

void test_lfsr() {
  EXPECT(lfsr_next(0xACE1) == 0x59C3);
  EXPECT(lfsr_next(0x59C3) == 0xB387);
  EXPECT(lfsr_next(0xB387) == 0x670F);
  EXPECT(lfsr_next(0x670F) == 0xCE1E);
  EXPECT(lfsr_next(0x8000) == 0x0001 && lfsr_next(0x2000) == 0x4001 && lfsr_next(0x0400) == 0x0801);

  // x^16 + x^14 + x^13 + x^11 + 1 is primitive, so the period is 65535
  uint16_t r = kLfsrReset;
  int period = 0;
  do {
    r = lfsr_next(r);
    ++period;
  } while (r != kLfsrReset && period < 70000);
  EXPECT(period == 65535);

  Model model;
  EXPECT(model.lfsr() == 0xACE1 && model.cuckoo_bound() == 64);
  for (int value : {100, 0x7F, 64}) {
    model.set_cuckoo_bound(value);
    EXPECT(model.cuckoo_bound() == 64);
  }
  model.set_cuckoo_bound(0x85);
  EXPECT(model.cuckoo_bound() == 5);
  model.set_cuckoo_bound(0);
  EXPECT(model.cuckoo_bound() == 0);
  model.reset();
  EXPECT(model.cuckoo_bound() == 64);
}

void test_placement() {
  Model model;
  identity_profiles(model);
  auto c = em_candidates(family(0), model.seed_a(), model.seed_b());

  // sixteen narrow keys spread over the buckets, then the stash, then full
  for (int i = 0; i < 16; ++i) EXPECT(insert(model, family(i), 0x100 + i) == kOk);
  bool spread = true;
  for (int i = 0; i < 16; ++i) spread = spread && at(model, family(i), c[i % 4], i / 4);
  EXPECT(spread);
  EXPECT(model.lfsr() == kLfsrReset && model.chain_stats().chains == 0);

  // every further key runs a chain inside its own buckets, which rolls back at the bound of 64
  for (int i = 16; i < 76; ++i) EXPECT(insert(model, family(i), 0x100 + i) == kOk);
  bool stashed = true;
  for (int i = 16; i < 76; ++i) stashed = stashed && in_stash(model, family(i), i - 16);
  EXPECT(stashed);
  spread = true;
  for (int i = 0; i < 16; ++i) spread = spread && at(model, family(i), c[i % 4], i / 4);
  EXPECT(spread);
  EXPECT(model.em_count() == 76 && model.epoch() == 76);
  EXPECT(model.lfsr() == 0xE77F && model.chain_stats().rollbacks == 60 && model.chain_stats().successes == 0);
  EXPECT(model.chain_stats().displacements == 60 * 64 && model.chain_stats().longest == 64);
  const Trace& last = model.last_trace();
  EXPECT(last.chain && last.rolled_back && last.displacements == 64 && last.writes.size() == 128 &&
         last.settles.empty() && last.moved.size() <= 16);

  // with the stash full the chain fails; a modify never chains
  Receipt full = model.command(cmd_em_insert(family(76), 1, false, 0xCAFE));
  EXPECT(full.code == kChainTooLong && full.epoch == 76 && full.cookie == 0xCAFE && full.opcode == kEmInsert);
  EXPECT(model.lfsr() == 0x8AA2 && model.last_trace().writes.size() == 128);
  EXPECT(model.command(cmd_em_insert(family(3), 9, false, 1)).code == kTableFull);
  EXPECT(model.lfsr() == 0x8AA2 && !model.last_trace().chain && model.last_trace().writes.empty());
  EXPECT(model.command(cmd_em_insert(family(20), 9, false, 1)).code == kTableFull);
  EXPECT(model.locate(family(3)).result == 0x103);
  model.set_cuckoo_bound(0);
  EXPECT(model.command(cmd_em_insert(family(76), 1, false, 2)).code == kTableFull && model.lfsr() == 0x8AA2);
  model.set_cuckoo_bound(64);

  Record r = lookup(model, family(20), 76);
  EXPECT(r.em_valid && r.em_hit && r.em_stash && r.em_result == 0x100 + 20 && !r.em_err);
  r = lookup(model, family(5), 76);
  EXPECT(r.em_hit && !r.em_stash && r.em_result == 0x105);
  EXPECT(!lookup(model, family(76), 76).em_hit);

  // a freed stash entry is reused lowest first
  EXPECT(erase(model, family(30)) == kOk && erase(model, family(25)) == kOk);
  EXPECT(erase(model, family(25)) == kNotFound);
  EXPECT(insert(model, family(80), 1) == kOk && in_stash(model, family(80), 9));
  EXPECT(insert(model, family(81), 1) == kOk && in_stash(model, family(81), 14));
  EXPECT(model.em_count() == 76);

  // wide entries need an aligned pair, or a compaction that frees one
  Model fresh;
  identity_profiles(fresh);
  for (int i = 0; i < 16; ++i) insert(fresh, family(i), i);
  for (int i : {4, 12, 13, 10, 14, 3, 7}) EXPECT(erase(fresh, family(i)) == kOk);
  int row0 = c[0].bank * kRows + c[0].row;
  EXPECT(insert(fresh, family(0, true), 0xA) == kOk && at(fresh, family(0, true), c[0], 2));
  EXPECT(at(fresh, family(8), c[0], 1) && at(fresh, family(0), c[0], 0));
  EXPECT(fresh.last_trace().compactions == 1 && fresh.last_trace().writes == std::vector<int>{row0});
  EXPECT(insert(fresh, family(1, true), 0xB) == kOk && at(fresh, family(1, true), c[2], 2));
  EXPECT(fresh.last_trace().compactions == 0);
  EXPECT(insert(fresh, family(2, true), 0xC) == kOk && at(fresh, family(2, true), c[3], 0));
  EXPECT(insert(fresh, family(16), 0xD) == kOk && at(fresh, family(16), c[1], 3));
  r = lookup(fresh, family(0, true), fresh.epoch());
  EXPECT(r.em_hit && !r.em_stash && r.em_result == 0xA);
  r = lookup(fresh, family(8), fresh.epoch());
  EXPECT(r.em_hit && !r.em_stash && r.em_result == 8);
  r = lookup(fresh, family(8), uint16_t(fresh.epoch() - 4));
  EXPECT(r.em_hit && !r.em_stash && r.em_result == 8);
  EXPECT(fresh.lfsr() == kLfsrReset);

  // a modify places a new copy while the old one still holds its slot
  Model modify;
  identity_profiles(modify);
  EXPECT(insert(modify, family(0), 1) == kOk && at(modify, family(0), c[0], 0));
  EXPECT(insert(modify, family(0), 2) == kOk && at(modify, family(0), c[1], 0));
  EXPECT(insert(modify, family(0), 3) == kOk && at(modify, family(0), c[0], 0));
  EXPECT(modify.em_count() == 1 && modify.epoch() == 3);
  r = lookup(modify, family(0), 3);
  EXPECT(r.em_hit && r.em_result == 3);
  Location where = modify.locate(family(0));
  EXPECT(modify.command(cmd_em_insert(family(0), 4, true, 0)).code == kOk);
  EXPECT(modify.locate(family(0)).is_static && !where.is_static);
}

void test_malformed() {
  Model model;
  EmKey key = family(1);
  auto good = cmd_em_insert(key, 5, false, 0x42);
  std::vector<std::vector<uint64_t>> bad;
  bad.push_back({0x0100005500000000ull, 0});
  bad.push_back({0x0200000100000000ull});
  bad.push_back({0x2000000200000000ull, 0});
  bad.push_back({0x2000000200000000ull, 1ull << 12, 0});
  bad.push_back({0x0200000100000000ull | 7});
  bad.push_back({0x0300000100000000ull});
  bad.push_back({0x4100000100000000ull | 6145});
  bad.push_back({0x3000000100000000ull, 0, 0, 0, 0, 0, 0});
  bad.push_back({0x3000000100000000ull, 0, 0, 0, 1ull << 32, 0, 0, 0});
  bad.push_back({0x3000000100000000ull, 1ull << 24, 0, 0, 0, 0, 0, 0});
  bad.push_back({0x3201000100000000ull, 0, 0, 0, 0, 0});
  bad.push_back({0x4200000300000000ull});
  bad.push_back({good[0], good[1]});
  bad.push_back({good[0], good[1], good[2], 0});
  bad.push_back({good[0] | 1ull << 48, good[1], good[2]});
  bad.push_back({good[0], good[1], good[2] | 1ull << 8});
  bad.push_back({good[0], good[1], good[2] | 1ull << 63});
  auto wide = cmd_em_delete(family(1, true), 0x43);
  bad.push_back({wide[0], wide[1], wide[2], wide[3] | 1ull << 16});
  bad.push_back({wide[0], wide[1], wide[2], wide[3], 0});
  bad.push_back({0x1300000000000000ull, 0, 0});
  for (auto& beats : bad) {
    Receipt r = model.command(beats);
    EXPECT(r.code == kBadCommand && r.opcode == uint8_t(beats[0] >> 56) && r.cookie == uint16_t(beats[0] >> 32) &&
           r.epoch == 0 && r.info == 0);
  }
  EXPECT(model.em_count() == 0);
  EXPECT(model.command(cmd_em_delete(key, 7)).code == kNotFound && model.epoch() == 0);

  // unused flag bits and arg[31:24] are ignored, key bit 7 of the last beat is data
  auto odd = good;
  odd[0] |= 0xFCull << 48 | 0xFFull << 24;
  Receipt r = model.command(odd);
  EXPECT(r.code == kOk && r.epoch == 1 && r.cookie == 0x42 && model.locate(key).result == 5);
  EmKey high = key;
  high.bytes[0] = 0xFF;
  EXPECT(model.command(cmd_em_insert(high, 6, false, 0)).code == kOk && model.locate(high).found);
}

// profile 3 with all three lookups from pv bytes: em 0..8, lpm 10..19, acl 20..37
Profile all_profile(bool ipv6) {
  Profile p;
  p.em_enable = p.lpm_enable = p.acl_enable = true;
  p.res_em_fallback = true;
  p.lpm_ipv6 = ipv6;
  for (int i = 0; i < 9; ++i) p.em_sel[i] = Sel{uint8_t(i), 0xFF};
  p.lpm_sel[0] = Sel{10, 0x0F};
  for (int i = 1; i < 10; ++i) p.lpm_sel[i] = Sel{uint8_t(10 + i), 0xFF};
  for (int i = 0; i < 18; ++i) p.acl_sel[i] = Sel{uint8_t(20 + i), 0xFF};
  return p;
}

Pv route_pv(uint16_t vrf, uint64_t address, bool ipv6) {
  Pv pv;
  pv.bytes[10] = uint8_t(vrf >> 8);
  pv.bytes[11] = uint8_t(vrf);
  const int bytes = ipv6 ? 8 : 4;
  for (int i = 0; i < bytes; ++i) pv.bytes[12 + i] = uint8_t(address >> (8 * (bytes - 1 - i)));
  return pv;
}

Route route(bool ipv6, uint16_t vrf, int length, uint64_t address, uint16_t nexthop) {
  Route r;
  r.ipv6 = ipv6;
  r.vrf = vrf;
  r.length = length;
  r.address = prefix_of(address, length, ipv6);
  r.nexthop = nexthop;
  return r;
}

// the linear scan that the table must equal
int linear(const std::vector<Route>& routes, bool ipv6, uint16_t vrf, uint64_t address) {
  int best = -1, length = -1;
  for (const Route& r : routes) {
    if (r.ipv6 != ipv6 || r.vrf != vrf || r.length <= length) continue;
    if (prefix_of(address, r.length, ipv6) != r.address) continue;
    best = r.nexthop;
    length = r.length;
  }
  return best;
}

void test_lpm() {
  Model model;
  model.set_profile(3, all_profile(false));
  model.set_profile(4, all_profile(true));
  auto send = [&](const std::vector<uint64_t>& beats) { return model.command(beats); };
  EXPECT(send(cmd_lpm_insert(route(false, 5, 0, 0, 100), 1)).code == kOk && model.epoch() == 1);
  EXPECT(send(cmd_lpm_insert(route(false, 5, 8, 0x0A000000, 101), 2)).code == kOk);
  EXPECT(send(cmd_lpm_insert(route(false, 5, 32, 0x0A010203, 102), 3)).code == kOk);
  EXPECT(send(cmd_lpm_insert(route(true, 5, 64, 0x0A01020304050607ull, 103), 4)).code == kOk);
  EXPECT(send(cmd_lpm_insert(route(false, 5, 33, 0, 1), 5)).code == kUnsupportedMask && model.epoch() == 4);
  EXPECT(send(cmd_lpm_insert(route(true, 5, 65, 0, 1), 5)).code == kUnsupportedMask);
  EXPECT(send(cmd_lpm_delete(route(false, 6, 8, 0x0A000000, 0), 6)).code == kNotFound);
  EXPECT(send(cmd_lpm_insert(route(false, 5, 8, 0x0A000000, 101), 7)).code == kOk && model.epoch() == 4);

  Record r = model.expected(route_pv(5, 0x0A010203, false), 3, 4, false);
  EXPECT(r.lpm_valid && r.lpm_hit && r.lpm_nexthop == 102 && r.lpm_source == kLpmRoute);
  r = model.expected(route_pv(5, 0x0A010204, false), 3, 4, false);
  EXPECT(r.lpm_nexthop == 101);
  r = model.expected(route_pv(5, 0x0B000000, false), 3, 4, false);
  EXPECT(r.lpm_nexthop == 100 && r.lpm_source == kLpmVrfDefault);
  r = model.expected(route_pv(5, 0x0B000000, false), 3, 1, false);
  EXPECT(r.lpm_nexthop == 100 && r.lpm_hit);
  r = model.expected(route_pv(5, 0x0A010203, false), 3, 1, false);
  EXPECT(r.lpm_nexthop == 100);
  r = model.expected(route_pv(5, 0x0A01020304050607ull, true), 4, 4, false);
  EXPECT(r.lpm_nexthop == 103 && r.lpm_hit);
  r = model.expected(route_pv(5, 0x0A01020304050606ull, true), 4, 4, false);
  EXPECT(!r.lpm_hit && r.lpm_source == 0 && r.fwd_source == kFwdNone && r.decision == kDrop);
  r = model.expected(route_pv(6, 0x0A010203, false), 3, 4, false);
  EXPECT(!r.lpm_hit);

  // the placement-dependent source is taken from the result
  Record got = model.expected(route_pv(5, 0x0A010203, false), 3, 4, false);
  got.lpm_source = kLpmL2Default;
  got.fwd_source = kFwdL2Default;
  EXPECT(model.check(route_pv(5, 0x0A010203, false), 3, false, got).empty());
  got.lpm_source = kLpmVrfDefault;
  got.fwd_source = kFwdVrfDefault;
  EXPECT(!model.check(route_pv(5, 0x0A010203, false), 3, false, got).empty());
  got = model.expected(route_pv(5, 0x0B000000, false), 3, 4, false);
  got.lpm_source = kLpmRoute;
  got.fwd_source = kFwdLpmRoute;
  EXPECT(!model.check(route_pv(5, 0x0B000000, false), 3, false, got).empty());

  // a refusal for room is taken from the receipt and changes nothing
  Receipt full;
  full.code = kTableFull;
  EXPECT(model.command(cmd_lpm_insert(route(false, 5, 24, 0x0A0B0C00, 9), 8), &full).code == kTableFull);
  EXPECT(model.epoch() == 4 && !model.has_route(route(false, 5, 24, 0x0A0B0C00, 9)));
  EXPECT(model.unpredicted().lpm_table_full == 1);

  // random routes against the linear scan, at every epoch
  std::vector<std::vector<Route>> tables{{}};
  std::vector<Route> live;
  Model random;
  random.set_profile(3, all_profile(false));
  random.set_profile(4, all_profile(true));
  uint64_t x = 88172645463325252ull;
  auto next = [&] {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  };
  bool ok = true;
  for (int n = 0; n < 3000; ++n) {
    const bool ipv6 = next() & 1;
    Route rt;
    if (!live.empty() && next() % 3 == 0) {
      rt = live[next() % live.size()];
      if (next() & 1) {
        ok = ok && random.command(cmd_lpm_delete(rt, 1)).code == kOk;
        live.erase(std::find_if(live.begin(), live.end(), [&](const Route& o) {
          return o.ipv6 == rt.ipv6 && o.vrf == rt.vrf && o.length == rt.length && o.address == rt.address;
        }));
        tables.push_back(live);
        continue;
      }
      rt.length = std::min<int>(rt.length + int(next() % 6), rt.ipv6 ? 64 : 32);
      rt.address = prefix_of(rt.address | (next() & 0xFFFF), rt.length, rt.ipv6);
    } else {
      rt = route(ipv6, uint16_t(next() % 4), int(next() % (ipv6 ? 65 : 33)), next(), 0);
    }
    rt.nexthop = uint16_t(next());
    ok = ok && random.command(cmd_lpm_insert(rt, 1)).code == kOk;
    auto same = std::find_if(live.begin(), live.end(), [&](const Route& o) {
      return o.ipv6 == rt.ipv6 && o.vrf == rt.vrf && o.length == rt.length && o.address == rt.address;
    });
    if (same != live.end()) {
      if (same->nexthop == rt.nexthop) continue;
      *same = rt;
    } else {
      live.push_back(rt);
    }
    tables.push_back(live);
  }
  EXPECT(ok && random.epoch() == tables.size() - 1);
  int checked = 0, mismatches = 0;
  for (int n = 0; n < 4000; ++n) {
    const size_t e = tables.size() - 1 - next() % 40;
    const bool ipv6 = next() & 1;
    const uint16_t vrf = uint16_t(next() % 4);
    uint64_t address = next();
    const auto& table = tables[e];
    if (!table.empty() && (next() & 1)) {
      const Route& base = table[next() % table.size()];
      if (base.ipv6 == ipv6 && base.length > 0) {
        const int free_bits = (ipv6 ? 64 : 32) - base.length;
        address = base.address | (free_bits == 64 ? address : address & ((uint64_t(1) << free_bits) - 1));
      }
    }
    if (!ipv6) address &= 0xFFFFFFFF;
    const int want = linear(table, ipv6, vrf, address);
    Record got = random.expected(route_pv(vrf, address, ipv6), ipv6 ? 4 : 3, uint16_t(e), false);
    mismatches += got.lpm_hit != (want >= 0) || (want >= 0 && got.lpm_nexthop != want);
    ++checked;
  }
  EXPECT(checked == 4000 && mismatches == 0);
}

Bits bits_of(uint64_t low, uint64_t mid, uint64_t high) { return Bits{low, mid, high, 0, 0}; }

void test_acl() {
  Model model;
  model.set_profile(3, all_profile(false));
  Pv pv;
  for (int i = 0; i < 18; ++i) pv.bytes[20 + i] = uint8_t(0x10 + i);
  const Bits key = acl_key_bits(acl_key(model.profile(3), pv, 0));
  EXPECT(key[2] == 0x10111213ull && key[1] == 0x1415161718191A1Bull && key[0] == 0x1C1D1E1F20210000ull);
  auto rule = [&](const Bits& mask, uint16_t priority, uint16_t id, uint32_t action) {
    AclRule r;
    r.mask = mask;
    for (int w = 0; w < 5; ++w) r.value[w] = key[w] & mask[w];
    r.priority = priority;
    r.rule_id = id;
    r.action = action;
    return r;
  };
  const Bits all = bits_of(~0ull, ~0ull, 0xFFFFFFFFull);
  AclRule a = rule(all, 10, 7, acl_action(kPermit, true, 3, 0x55));
  AclRule b = rule(bits_of(0, 0, 0xFF000000ull), 10, 5, acl_action(kDeny, false, 1, 0));
  AclRule c = rule(bits_of(0xFFFF, 0, 0), 20, 9, acl_action(kRedirect, false, 2, 0x1234));
  c.value[0] ^= 1;
  auto beats = cmd_acl_insert(a, 0x10);
  EXPECT(beats.size() == 8 && beats[1] == a.action && beats[4] >> 32 == 0 && (beats[0] & 0xFFFFFFFF) == (10u << 16 | 7));
  EXPECT(model.command(beats).code == kOk && model.epoch() == 1);
  EXPECT(model.command(cmd_acl_insert(b, 0x11)).code == kOk);
  EXPECT(model.command(cmd_acl_insert(c, 0x12)).code == kOk);
  EXPECT(model.command(cmd_acl_insert(a, 0x13)).code == kOk && model.epoch() == 3);
  Record r = model.expected(pv, 3, 3, false);
  EXPECT(r.acl_hit && r.acl_rule_id == 5 && r.acl_priority == 10 && r.decision == kDrop && r.class_value == 1);
  r = model.expected(pv, 3, 1, false);
  EXPECT(r.acl_hit && r.acl_rule_id == 7 && r.copy_cpu && r.class_value == 3 && r.decision == kDrop);
  c.value[0] ^= 1;
  EXPECT(model.command(cmd_acl_insert(c, 0x14)).code == kOk);
  r = model.expected(pv, 3, 4, false);
  EXPECT(r.acl_rule_id == 9 && r.fwd_source == kFwdAclRedirect && r.fwd_result == 0x1234 && r.decision == kForward);
  EXPECT(model.command(cmd_acl_delete(c, 0x15)).code == kOk);
  EXPECT(model.command(cmd_acl_delete(c, 0x16)).code == kNotFound && model.epoch() == 5);
  r = model.expected(pv, 3, 5, false);
  EXPECT(r.acl_rule_id == 5);
  r = model.expected(pv, 3, 4, false);
  EXPECT(r.acl_rule_id == 9);

  // no group: every rule is in the overflow array
  r = model.expected(pv, 3, 5, false);
  EXPECT(r.acl_overflow);
  AclGroupCfg g;
  g.group = 2;
  g.mask = all;
  g.bank_mask = 3;
  EXPECT(model.command(cmd_acl_group(g, 0x18)).code == kOk && model.epoch() == 5);
  AclRule e = rule(all, 50, 11, acl_action(kPermit, false, 0, 0));
  EXPECT(model.command(cmd_acl_insert(e, 0x19)).code == kOk && model.epoch() == 6);
  r = model.expected(pv, 3, 6, false);
  EXPECT(r.acl_rule_id == 11 && !r.acl_overflow);
  EXPECT(model.expected(pv, 3, 5, false).acl_overflow);
  g.group = 3;
  EXPECT(model.command(cmd_acl_group(g, 0x1A)).code == kBadCommand);
  g.group = 2;
  g.bank_mask = 0;
  EXPECT(model.command(cmd_acl_group(g, 0x1B)).code == kBadCommand);
  EXPECT(model.command(cmd_acl_delete(e, 0x1C)).code == kOk);
  EXPECT(model.command(cmd_acl_group(g, 0x1D)).code == kOk && model.epoch() == 7);

  // the overflow array fills, then a rule of no group is refused
  uint8_t code = kOk;
  int added = 0;
  for (uint16_t id = 100; code == kOk && id < 400; ++id) {
    code = model.command(cmd_acl_insert(rule(bits_of(0xFFFF0000ull, 0, 0), 1, id, 0), 0x20)).code;
    added += code == kOk;
  }
  EXPECT(code == kUnsupportedMask && model.acl_overflow_count() == 256 && added == 256 - 3);
}

void test_txn() {
  Model model;
  identity_profiles(model);
  model.set_profile(3, all_profile(false));
  EmKey key = family(3);
  EXPECT(model.command(cmd_commit(1)).code == kBadCommand);
  EXPECT(model.command(cmd_abort(2)).code == kBadCommand);
  EXPECT(model.command(cmd_begin(false, 3)).code == kOk && model.txn_open());
  EXPECT(model.command(cmd_begin(false, 4)).code == kBadCommand && model.txn_open());
  EXPECT(model.command(cmd_em_insert(key, 0x44, false, 5)).code == kOk);
  EXPECT(model.command(cmd_lpm_insert(route(false, 1, 0, 0, 7), 6)).code == kOk);
  Receipt r = model.command(cmd_lpm_delete(route(false, 1, 8, 0, 7), 7));
  EXPECT(r.code == kNotFound && r.epoch == 0);
  EXPECT(model.em_count() == 0 && !lookup(model, key, 0).em_hit);
  EXPECT(!model.expected(route_pv(1, 5, false), 3, 0, false).lpm_hit);
  r = model.command(cmd_commit(8));
  EXPECT(r.code == kOk && r.epoch == 1 && !model.txn_open() && model.em_count() == 1);
  EXPECT(lookup(model, key, 1).em_result == 0x44 && !lookup(model, key, 0).em_hit);
  EXPECT(model.expected(route_pv(1, 5, false), 3, 1, false).lpm_nexthop == 7);

  // abort, an empty commit and an all-or-nothing transaction with a failed command
  EXPECT(model.command(cmd_begin(false, 9)).code == kOk);
  EXPECT(model.command(cmd_em_delete(key, 10)).code == kOk);
  EXPECT(model.command(cmd_lpm_delete(route(false, 1, 0, 0, 0), 11)).code == kOk);
  r = model.command(cmd_abort(12));
  EXPECT(r.code == model.choices.abort_code && r.epoch == 1 && lookup(model, key, 1).em_hit);
  EXPECT(model.command(cmd_begin(false, 13)).code == kOk);
  EXPECT(model.command(cmd_em_delete(family(4), 14)).code == kNotFound);
  EXPECT(model.command(cmd_commit(15)).epoch == 1);
  EXPECT(model.command(cmd_begin(true, 16)).code == kOk);
  EXPECT(model.command(cmd_em_insert(family(5), 1, false, 17)).code == kOk);
  EXPECT(model.command(cmd_lpm_insert(route(false, 1, 40, 0, 7), 18)).code == kUnsupportedMask);
  r = model.command(cmd_commit(19));
  EXPECT(r.code == model.choices.failed_commit_code && r.epoch == 1 && !lookup(model, family(5), 1).em_hit);
  EXPECT(model.em_count() == 1);

  // a key added and deleted inside one transaction, and the log bound
  EXPECT(model.command(cmd_begin(false, 20)).code == kOk);
  EXPECT(model.command(cmd_em_insert(family(6), 1, false, 21)).code == kOk);
  EXPECT(model.command(cmd_em_delete(family(6), 22)).code == kOk);
  EXPECT(model.command(cmd_em_delete(family(6), 23)).code == kNotFound);
  int ok = 0, refused = 0;
  for (int i = 0; i < 300; ++i) {
    uint8_t code = model.command(cmd_em_insert(member(0x1000 + i, i), i, false, 24)).code;
    ok += code == kOk;
    refused += code == kTxnTooLarge;
  }
  EXPECT(ok == 255 && refused == 45);
  r = model.command(cmd_commit(25));
  EXPECT(r.code == kOk && r.epoch == 2 && model.em_count() == 256);
}

// pending copies of a transaction are never victims, so a full set of buckets sends the next key to the stash
void test_txn_placement() {
  Model model;
  identity_profiles(model);
  EXPECT(model.command(cmd_begin(false, 1)).code == kOk);
  bool ok = true;
  for (int i = 0; i < 16; ++i) ok = ok && insert(model, family(i), 0x100 + i) == kOk;
  EXPECT(ok && model.em_count() == 0 && !lookup(model, family(3), 0).em_hit);
  EXPECT(insert(model, family(16), 0x116) == kOk);
  // family(2) was added by this transaction, so its delete frees the slot that family(17) then takes
  EXPECT(erase(model, family(2)) == kOk && insert(model, family(17), 0x117) == kOk);
  EXPECT(insert(model, family(5), 0x999) == kOk);
  Receipt r = model.command(cmd_commit(2));
  EXPECT(r.code == kOk && r.epoch == 1 && model.em_count() == 17);
  EXPECT(model.locate(family(16)).stash && !model.locate(family(17)).stash && !model.locate(family(2)).found);
  EXPECT(model.locate(family(5)).result == 0x999 && lookup(model, family(5), 1).em_result == 0x999);
  EXPECT(!lookup(model, family(5), 0).em_hit);

  // an abort leaves the committed entries where they were
  EXPECT(model.command(cmd_begin(true, 3)).code == kOk);
  EXPECT(erase(model, family(0)) == kOk && insert(model, family(18), 1) == kOk && insert(model, family(1), 7) == kOk);
  EXPECT(model.command(cmd_abort(4)).code == kOk && model.epoch() == 1 && model.em_count() == 17);
  EXPECT(model.locate(family(0)).result == 0x100 && model.locate(family(1)).result == 0x101 &&
         !model.locate(family(18)).found);
}

void test_merge() {
  Profile p;
  p.em_enable = p.lpm_enable = p.acl_enable = true;
  Record r;
  r.em_hit = true;
  r.em_result = 0xABCDEF;
  r.lpm_hit = true;
  r.lpm_source = kLpmL1Default;
  r.lpm_nexthop = 0x33;
  merge(p, r);
  EXPECT(r.fwd_source == kFwdL1Default && r.fwd_result == 0x33 && r.decision == kForward);
  p.res_em_first = true;
  merge(p, r);
  EXPECT(r.fwd_source == kFwdEm && r.fwd_result == 0xABCDEF);
  r.em_hit = false;
  merge(p, r);
  EXPECT(r.fwd_source == kFwdNone && r.decision == kDrop);
  p.res_em_fallback = true;
  merge(p, r);
  EXPECT(r.fwd_source == kFwdL1Default);
  p.em_enable = false;
  p.res_em_fallback = false;
  merge(p, r);
  EXPECT(r.fwd_source == kFwdL1Default);
  r.acl_hit = true;
  r.acl_action = acl_action(kTrapCpu, true, 9, 0x77);
  merge(p, r);
  EXPECT(r.decision == kTrap && r.copy_cpu && r.class_value == 9 && r.fwd_source == kFwdL1Default);
  r.acl_action = acl_action(kRedirect, false, 0, 0x77);
  r.lpm_hit = false;
  merge(p, r);
  EXPECT(r.decision == kForward && r.fwd_source == kFwdAclRedirect && r.fwd_result == 0x77);
  r.acl_action = acl_action(kPermit, false, 0, 0x77);
  merge(p, r);
  EXPECT(r.decision == kDrop && r.fwd_source == kFwdNone);
  r.init_miss = true;
  r.lpm_hit = true;
  merge(p, r);
  EXPECT(r.decision == kDrop && r.fwd_source == kFwdNone && r.fwd_result == 0 && !r.copy_cpu);
}

void test_epochs() {
  Model model;
  identity_profiles(model);
  EmKey key = family(7);
  EXPECT(insert(model, key, 0x111) == kOk);
  EXPECT(insert(model, key, 0x222) == kOk);
  EXPECT(erase(model, key) == kOk);
  EXPECT(model.epoch() == 3);
  EXPECT(!lookup(model, key, 0).em_hit);
  EXPECT(lookup(model, key, 1).em_result == 0x111);
  EXPECT(lookup(model, key, 2).em_result == 0x222);
  EXPECT(!lookup(model, key, 3).em_hit);

  Record good = lookup(model, key, 1);
  EXPECT(model.check(pv_of(key), 1, false, good).empty());
  Record bad = good;
  bad.em_result = 0x222;
  EXPECT(!model.check(pv_of(key), 1, false, bad).empty());
  bad = good;
  bad.em_stash = true;
  EXPECT(!model.check(pv_of(key), 1, false, bad).empty());
  Record init = model.expected(pv_of(key), 1, 2, true);
  EXPECT(init.init_miss && init.em_valid && !init.em_hit && init.em_result == 0);
  EXPECT(model.check(pv_of(key), 1, true, init).empty());

  model.retire_before(2);
  EXPECT(!model.check(pv_of(key), 1, false, good).empty());
  EXPECT(lookup(model, key, 2).em_result == 0x222);
  good.epoch = 7;
  EXPECT(!model.check(pv_of(key), 1, false, good).empty());

  // wrap from 0xffff to 0
  Model wrap;
  identity_profiles(wrap);
  bool ok = true;
  for (int n = 1; n <= 65536; ++n) {
    ok = ok && (n % 2 ? insert(wrap, key, n) : erase(wrap, key)) == kOk;
    wrap.retire_before(uint16_t(wrap.epoch() - 2));
  }
  EXPECT(ok && wrap.epoch() == 0);
  EXPECT(lookup(wrap, key, 0xFFFF).em_result == 65535 && !lookup(wrap, key, 0).em_hit);
  EXPECT(lookup(wrap, key, 0xFFFE).em_hit == false);
  EXPECT(insert(wrap, key, 9) == kOk && wrap.epoch() == 1 && lookup(wrap, key, 1).em_result == 9);
}

void test_injection() {
  Pv none;
  auto c = em_candidates(family(0), 0x9E3779B9u, 0x7F4A7C15u);

  // double flip in a neighbour slot
  Model model;
  identity_profiles(model);
  model.arm_injection(0, 1, true, 3, 40);
  EXPECT(insert(model, family(0), 0x55) == kOk && !model.injection_armed());
  Record r = lookup(model, family(0), 1);
  EXPECT(r.em_hit && r.em_err && r.em_result == 0x55);
  EXPECT(model.lookup_ecc_counts(pv_of(family(0)), 1, 1) == std::make_pair(0, 1));
  EXPECT(model.lookup_ecc_counts(pv_of(family(0)), 1, 0) == std::make_pair(0, 0));
  Receipt stuck = model.command(cmd_em_insert(family(1), 1, false, 3));
  EXPECT(stuck.code == kUncorrectable && stuck.epoch == 1);
  EXPECT(erase(model, family(0)) == kUncorrectable && model.em_count() == 1);

  // a lookup of the older epoch may see the row before or after the write
  Record old = lookup(model, family(0), 0);
  EXPECT(!old.em_hit && !old.em_err);
  EXPECT(model.check(pv_of(family(0)), 1, false, old).empty());
  old.em_err = true;
  EXPECT(model.check(pv_of(family(0)), 1, false, old).empty());
  r.em_err = false;
  EXPECT(!model.check(pv_of(family(0)), 1, false, r).empty());
  auto bounds = model.lookup_ecc_bounds(pv_of(family(0)), 1, 0);
  EXPECT(bounds[0] == 0 && bounds[1] == 0 && bounds[2] == 0 && bounds[3] == 1);

  // a key whose rows avoid the broken one is unaffected
  EmKey other;
  for (int i = 0; i < 9; ++i) other.bytes[i] = uint8_t(i + 1);
  bool apart = true;
  for (auto& b : em_candidates(other, 0x9E3779B9u, 0x7F4A7C15u)) apart = apart && !(b.bank == c[0].bank && b.row == c[0].row);
  EXPECT(apart);
  EXPECT(insert(model, other, 0x66) == kOk && !lookup(model, other, 2).em_err);

  // double flip on the new entry itself
  Model self;
  identity_profiles(self);
  self.arm_injection(0, 0, true, 1, 2);
  EXPECT(insert(self, family(0), 0x55) == kOk && self.em_count() == 1);
  r = lookup(self, family(0), 1);
  EXPECT(!r.em_hit && r.em_err && r.em_result == 0);

  // single flip, corrected by the settle or kept until the row's next write
  for (int keep = 0; keep < 2; ++keep) {
    Model single;
    single.settle_corrects = !keep;
    identity_profiles(single);
    single.arm_injection(0, 0, false, 5, 0);
    insert(single, family(0), 1);
    auto counts = single.lookup_ecc_counts(pv_of(family(0)), 1, 1);
    EXPECT(counts == std::make_pair(keep, 0));
    bounds = single.lookup_ecc_bounds(pv_of(family(0)), 1, 1);
    EXPECT(bounds[0] == keep && bounds[1] == 1 && bounds[3] == 0);
    r = lookup(single, family(0), 1);
    EXPECT(r.em_hit && !r.em_err);
    for (int i = 1; i < 4; ++i) insert(single, family(i), 1);
    EXPECT(single.lookup_ecc_counts(pv_of(family(0)), 1, 4).first == keep);
    insert(single, family(4), 1);
    EXPECT(single.lookup_ecc_counts(pv_of(family(0)), 1, 5).first == 0);
  }

  // positions that cancel or fall outside the codeword
  struct Case {
    bool double_bit;
    int a, b, corrected;
  };
  for (Case k : {Case{true, 7, 7, 0}, Case{false, 111, 0, 0}, Case{true, 7, 200, 1}, Case{false, 110, 110, 1}}) {
    Model m;
    m.settle_corrects = false;
    identity_profiles(m);
    m.arm_injection(0, 2, k.double_bit, k.a, k.b);
    insert(m, family(0), 1);
    EXPECT(!m.injection_armed());
    EXPECT(m.lookup_ecc_counts(pv_of(family(0)), 1, 1) == std::make_pair(k.corrected, 0));
  }

  // the arm waits for a row write to the em table
  Model wait;
  identity_profiles(wait);
  wait.set_cuckoo_bound(0);
  for (int i = 0; i < 16; ++i) insert(wait, family(i), i);
  wait.arm_injection(0, 2, true, 0, 1);
  EXPECT(erase(wait, family(99)) == kNotFound && wait.injection_armed());
  EXPECT(insert(wait, family(16), 1) == kOk && in_stash(wait, family(16), 0) && wait.injection_armed());
  EXPECT(erase(wait, family(16)) == kOk && wait.injection_armed());
  EXPECT(erase(wait, family(0)) == kOk && !wait.injection_armed());
  r = lookup(wait, family(8), wait.epoch());
  EXPECT(!r.em_hit && r.em_err);
  r = lookup(wait, family(8), uint16_t(wait.epoch() - 1));
  EXPECT(r.em_hit && !r.em_err);
  Model other_table;
  identity_profiles(other_table);
  other_table.arm_injection(1, 0, true, 0, 1);
  insert(other_table, family(0), 1);
  EXPECT(other_table.injection_armed() && !lookup(other_table, family(0), 1).em_err);

  // the new copy's row is written first and takes the flip
  EmKey probe;
  bool shares = false;
  for (int i = 0; i < 1000000 && !shares; ++i) {
    probe.bytes[0] = uint8_t(i >> 16);
    probe.bytes[1] = uint8_t(i >> 8);
    probe.bytes[2] = uint8_t(i);
    int hits = 0;
    for (auto& b : em_candidates(probe, 0x9E3779B9u, 0x7F4A7C15u)) {
      hits += (b.bank == c[1].bank && b.row == c[1].row) - 2 * (b.bank == c[0].bank && b.row == c[0].row);
    }
    shares = hits == 1;
  }
  EXPECT(shares);
  Model moved;
  identity_profiles(moved);
  insert(moved, family(0), 1);
  moved.arm_injection(0, 3, true, 0, 1);
  EXPECT(insert(moved, family(0), 2) == kOk && at(moved, family(0), c[1], 0));
  EXPECT(moved.lookup_ecc_counts(pv_of(probe), 1, 2) == std::make_pair(0, 1));

  // a lookup with em disabled reads nothing
  EXPECT(model.lookup_ecc_counts(none, 0, model.epoch()) == std::make_pair(0, 0));
  model.reset();
  EXPECT(model.epoch() == 0 && model.em_count() == 0 && !model.injection_armed());
  EXPECT(model.profile(1).em_enable == false && model.seed_a() == 0x9E3779B9u);
}


// chains traced by hand from the lfsr values 0xACE1, 0x59C3, 0xB387, 0x670F, 0xCE1E, 0x9C3C
void test_chains() {
  const uint32_t seed_a = 0x9E3779B9u, seed_b = 0x7F4A7C15u;
  auto c = em_candidates(family(0), seed_a, seed_b);
  int rows[4];
  for (int b = 0; b < 4; ++b) rows[b] = row_of(c[b]);

  // a neighbour key in slot 2 of bucket 1 is the first victim and moves to its own bucket 1
  uint32_t q = neighbour_crc(seed_a, seed_b);
  auto qc = em_candidates(member(q, 0), seed_a, seed_b);
  EXPECT(same_bucket(qc[0], c[1]));
  Model model;
  identity_profiles(model);
  for (int i = 0; i < 8; ++i) insert(model, family(i), 0x100 + i);
  for (int i = 0; i < 7; ++i) insert(model, member(q, i), 0x200 + i);
  EXPECT(at(model, member(q, 0), qc[1], 0) && at(model, member(q, 5), qc[3], 1) && at(model, member(q, 6), c[1], 2));
  for (int i = 8; i < 15; ++i) insert(model, family(i), 0x100 + i);
  EXPECT(at(model, family(8), c[0], 2) && at(model, family(12), c[1], 3) && at(model, family(14), c[3], 3));
  EXPECT(model.chain_stats().chains == 0 && model.epoch() == 22);

  // a trial leaves the model as it was
  Trace dry = model.trial(cmd_em_insert(family(15), 0x10F, false, 0));
  EXPECT(dry.code == kOk && dry.chain && dry.displacements == 1 && dry.moved.size() == 1);
  EXPECT(model.lfsr() == kLfsrReset && model.epoch() == 22 && model.em_count() == 22);
  EXPECT(!model.locate(family(15)).found);
  EXPECT(at(model, member(q, 6), c[1], 2) && model.chain_stats().chains == 0 && model.cuckoo_bound() == 64);
  EXPECT(model.trial(cmd_em_insert(family(15), 0x10F, false, 0), 0).code == kOk && model.cuckoo_bound() == 64);
  EXPECT(!model.trial(cmd_em_insert(family(15), 0x10F, false, 0), 0).chain);

  // the first row write takes the injection, the move does not
  model.arm_injection(0, 3, true, 1, 2);
  EXPECT(insert(model, family(15), 0x10F) == kOk && model.epoch() == 23 && !model.injection_armed());
  const Trace& t = model.last_trace();
  EXPECT(t.code == kOk && t.chain && !t.rolled_back && t.displacements == 1 && t.compactions == 0);
  EXPECT(t.writes == dry.writes && t.moved == dry.moved && t.settles == dry.settles);
  EXPECT(t.moved.size() == 1 && t.moved[0] == member(q, 6));
  EXPECT((t.writes == std::vector<int>{rows[1], row_of(qc[1])}) && t.settles == std::vector<int>{rows[1]});
  EXPECT(at(model, family(15), c[1], 2) && at(model, member(q, 6), qc[1], 2) && model.lfsr() == 0x59C3);
  EXPECT(model.chain_stats().successes == 1 && model.em_count() == 23);
  Record r = lookup(model, family(12), 23);
  EXPECT(!r.em_hit && r.em_err);
  r = lookup(model, family(12), 22);
  EXPECT(r.em_hit && !r.em_err && r.em_result == 0x10C);
  // bucket 0 of the neighbours is the broken row
  r = lookup(model, member(q, 6), 23);
  EXPECT(r.em_hit && !r.em_stash && r.em_err && r.em_result == 0x206);
  r = lookup(model, member(q, 6), 22);
  EXPECT(r.em_hit && !r.em_stash && !r.em_err && r.em_result == 0x206);

  // em_stash of a moved entry is free only while the caller says it moves
  Pv pv = pv_of(member(q, 6));
  r.em_stash = true;
  EXPECT(!model.check(pv, 1, false, r).empty());
  EXPECT(model.check(pv, 1, false, r, t.moved).empty());
  r.em_stash = false;
  EXPECT(model.check(pv, 1, false, r, t.moved).empty());
  r.em_result = 0x207;
  EXPECT(!model.check(pv, 1, false, r, t.moved).empty());
  Record fresh_key = lookup(model, family(15), 23);
  EXPECT(fresh_key.em_hit && !fresh_key.em_stash);
  fresh_key.em_stash = true;
  EXPECT(!model.check(pv_of(family(15)), 1, false, fresh_key, t.moved).empty());
  Record absent = lookup(model, member(q, 6), 0);
  EXPECT(!absent.em_hit);
  absent.em_stash = true;
  EXPECT(!model.check(pv, 1, false, absent, t.moved).empty());
  EXPECT(insert(model, family(16), 1) == kUncorrectable);

  // wide movers: W1, W2 and W0 of the three wide entries move, then W1 and W2 again, and all go back
  Model wide;
  identity_profiles(wide);
  for (int i = 0; i < 16; ++i) insert(wide, family(i), i);
  for (int i : {4, 12, 13, 10, 14, 3, 7}) erase(wide, family(i));
  for (int i = 0; i < 3; ++i) insert(wide, family(i, true), 0xA + i);
  insert(wide, family(16), 0xD);
  EXPECT(at(wide, family(0, true), c[0], 2) && at(wide, family(1, true), c[2], 2));
  EXPECT(at(wide, family(2, true), c[3], 0));
  wide.set_cuckoo_bound(5);
  uint16_t epoch = wide.epoch();
  EXPECT(insert(wide, family(3, true), 0xE) == kOk && in_stash(wide, family(3, true), 0));
  const Trace& w = wide.last_trace();
  EXPECT(w.chain && w.rolled_back && w.displacements == 5 && w.settles.empty());
  EXPECT((w.moved == std::vector<EmKey>{family(1, true), family(2, true), family(0, true)}));
  EXPECT((w.writes == std::vector<int>{rows[2], rows[3], rows[0], rows[3], rows[0], rows[0], rows[3], rows[0],
                                       rows[3], rows[2]}));
  EXPECT(at(wide, family(0, true), c[0], 2) && at(wide, family(1, true), c[2], 2));
  EXPECT(at(wide, family(2, true), c[3], 0));
  EXPECT(wide.lfsr() == 0x9C3C && wide.epoch() == epoch + 1 && wide.chain_stats().rollbacks == 1);
  r = lookup(wide, family(3, true), wide.epoch());
  EXPECT(r.em_hit && r.em_stash && r.em_result == 0xE);

  // a 72-bit mover takes the even slot of a 144-bit victim and empties the odd one
  wide.set_cuckoo_bound(1);
  EXPECT(insert(wide, family(17), 0xF) == kOk && in_stash(wide, family(17), 1));
  EXPECT(wide.last_trace().displacements == 1 && wide.last_trace().rolled_back);
  EXPECT((wide.last_trace().moved == std::vector<EmKey>{family(0, true)}));
  EXPECT((wide.last_trace().writes == std::vector<int>{rows[0], rows[0]}) && wide.lfsr() == 0x3879);
  EXPECT(at(wide, family(0, true), c[0], 2) && at(wide, family(8), c[0], 1));

  // a 144-bit mover takes a pair of one 72-bit entry and a free slot; that entry finds room
  Model pair;
  identity_profiles(pair);
  for (int i = 0; i < 16; ++i) insert(pair, family(i), i);
  for (int i = 0; i < 4; ++i) erase(pair, family(i));
  EXPECT(insert(pair, family(0, true), 0x44) == kOk && at(pair, family(0, true), c[1], 0));
  EXPECT(at(pair, family(5), c[0], 0) && pair.lfsr() == 0x59C3);
  EXPECT((pair.last_trace().writes == std::vector<int>{rows[1], rows[0]}) &&
         pair.last_trace().settles == std::vector<int>{rows[1]});
  EXPECT((pair.last_trace().moved == std::vector<EmKey>{family(5)}) && pair.chain_stats().successes == 1);

  // no eligible victim: every pair holds two 72-bit entries, so no chain runs
  Model narrow;
  identity_profiles(narrow);
  for (int i = 0; i < 16; ++i) insert(narrow, family(i), i);
  EXPECT(insert(narrow, family(0, true), 1) == kOk && in_stash(narrow, family(0, true), 0));
  EXPECT(!narrow.last_trace().chain && narrow.last_trace().writes.empty() && narrow.lfsr() == kLfsrReset);
  narrow.set_cuckoo_bound(0);
  for (int i = 16; i < 75; ++i) EXPECT(insert(narrow, family(i), i) == kOk);
  narrow.set_cuckoo_bound(64);
  EXPECT(insert(narrow, family(1, true), 1) == kChainTooLong && narrow.lfsr() == kLfsrReset);
  narrow.set_cuckoo_bound(0);
  EXPECT(insert(narrow, family(1, true), 1) == kTableFull);
}

// a chain that fails has written rows: the injection stays in the row with no commit
void test_failed_chain() {
  auto c = em_candidates(family(0), 0x9E3779B9u, 0x7F4A7C15u);
  const uint32_t other = 0x12345678;
  auto oc = em_candidates(member(other, 0), 0x9E3779B9u, 0x7F4A7C15u);
  int shared = 0;
  for (auto& x : oc) {
    for (auto& y : c) shared += same_bucket(x, y);
  }
  EXPECT(shared == 0);

  Model model;
  identity_profiles(model);
  for (int i = 0; i < 16; ++i) insert(model, family(i), 0x100 + i);
  model.set_cuckoo_bound(0);
  for (int i = 0; i < 76; ++i) insert(model, member(other, i), i);
  EXPECT(in_stash(model, member(other, 75), 59) && model.lfsr() == kLfsrReset);
  model.set_cuckoo_bound(1);
  model.arm_injection(0, 0, true, 3, 4);
  uint16_t epoch = model.epoch();
  Receipt r = model.command(cmd_em_insert(family(16), 1, false, 5));
  EXPECT(r.code == kChainTooLong && r.epoch == epoch && model.epoch() == epoch && !model.injection_armed());
  EXPECT(model.last_trace().rolled_back && (model.last_trace().moved == std::vector<EmKey>{family(9)}));
  int row1 = row_of(c[1]);
  EXPECT((model.last_trace().writes == std::vector<int>{row1, row1}) && model.lfsr() == 0x59C3);
  EXPECT(at(model, family(9), c[1], 2) && model.em_count() == 92);

  // slot 0 of bucket 1 holds family(1): broken from now on, intact before the command
  Record now = lookup(model, family(1), epoch);
  EXPECT(!now.em_hit && now.em_err);
  EXPECT(model.check(pv_of(family(1)), 1, false, now).empty());
  Record before = now;
  before.em_hit = true;
  before.em_err = false;
  before.em_result = 0x101;
  merge(model.profile(1), before);
  EXPECT(model.check(pv_of(family(1)), 1, false, before).empty());
  Record nine = lookup(model, family(9), epoch);
  EXPECT(nine.em_hit && nine.em_err && nine.em_result == 0x109);
  EXPECT(insert(model, family(17), 1) == kUncorrectable && erase(model, family(5)) == kUncorrectable);

  // modify and bound 0 never chain
  Model quiet;
  identity_profiles(quiet);
  for (int i = 0; i < 16; ++i) insert(quiet, family(i), i);
  quiet.set_cuckoo_bound(0);
  EXPECT(insert(quiet, family(16), 1) == kOk && in_stash(quiet, family(16), 0) && !quiet.last_trace().chain);
  quiet.set_cuckoo_bound(64);
  EXPECT(insert(quiet, family(2), 0x22) == kOk && in_stash(quiet, family(2), 1));
  EXPECT(!quiet.last_trace().chain && quiet.lfsr() == kLfsrReset);
  EXPECT((quiet.last_trace().writes == std::vector<int>{row_of(c[2])}));
  EXPECT(insert(quiet, family(17), 3) == kOk && at(quiet, family(17), c[2], 0) && quiet.lfsr() == kLfsrReset);
  quiet.reset();
  EXPECT(quiet.lfsr() == kLfsrReset && quiet.cuckoo_bound() == 64 && quiet.chain_stats().chains == 0);
}

}  // namespace

void test_rehash() {
  Model model;
  identity_profiles(model);
  EmKey a = family(1), b = family(2);
  EXPECT(insert(model, a, 0x10) == kOk);
  Receipt r = model.command(cmd_rehash(0, 0x1234, 0x77));
  EXPECT(r.code == kOk && r.epoch == 1 && r.info == 0 && model.rehash_active() && model.loose());
  EXPECT(model.command(cmd_rehash(1, 0, 0x78)).code == kBadCommand);
  EXPECT(model.command({cmd_rehash(0, 0, 0x79)[0], 0}).code == kBadCommand);

  // an insert takes the block's failure code, never a code the rules rule out
  Receipt seen;
  seen.code = kChainTooLong;
  EXPECT(model.command(cmd_em_insert(b, 0x20, false, 1), &seen).code == kChainTooLong && model.epoch() == 1);
  seen.code = kTableFull;
  EXPECT(model.command(cmd_em_insert(b, 0x20, false, 2), &seen).code == kOk && model.epoch() == 2);
  EXPECT(model.command(cmd_em_insert(a, 0x11, false, 3), &seen).code == kTableFull && model.epoch() == 2);
  EXPECT(model.command(cmd_em_delete(family(3), 4), &seen).code == kNotFound && model.em_count() == 2);

  // lookups answer from the epoch, with either stash value
  Record hit = model.expected(pv_of(b), 1, 2, false);
  hit.em_hit = true;
  hit.em_result = 0x20;
  EXPECT(model.check(pv_of(b), 1, false, hit).empty());
  hit.em_stash = true;
  EXPECT(model.check(pv_of(b), 1, false, hit).empty());
  hit.epoch = 1;
  EXPECT(!model.check(pv_of(b), 1, false, hit).empty());
  hit.em_result = 0x21;
  hit.epoch = 2;
  EXPECT(!model.check(pv_of(b), 1, false, hit).empty());

  // notices
  Receipt notice;
  notice.opcode = kRehash;
  notice.cookie = 0x77;
  notice.epoch = 2;
  notice.code = kTableFull;
  notice.info = 5;
  EXPECT(is_notice(notice) && model.notice(notice).empty() && model.rehash_paused());
  EXPECT(!model.notice(notice).empty());
  EXPECT(model.command(cmd_em_delete(a, 5)).code == kOk && !model.rehash_paused() && model.em_count() == 1);
  notice.epoch = 3;
  notice.info = 4;
  EXPECT(!model.notice(notice).empty());
  notice.code = kOk;
  notice.info = kRehashEndInfo;
  notice.cookie = 0x78;
  EXPECT(!model.notice(notice).empty());
  notice.cookie = 0x77;
  EXPECT(model.notice(notice).empty() && !model.rehash_active() && model.seed_a() == 0x1234);
  EXPECT(model.command(cmd_rehash(1, 0x55, 0x7a)).code == kOk && model.rehash_way() == 1);
}

int main() {
  test_hash();
  test_encoding();
  test_profile_window();
  test_keys();
  test_place_rule();
  test_lfsr();
  test_placement();
  test_chains();
  test_failed_chain();
  test_malformed();
  test_epochs();
  test_injection();
  test_rehash();
  test_lpm();
  test_acl();
  test_txn();
  test_txn_placement();
  test_merge();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
