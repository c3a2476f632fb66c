#pragma once

#include <array>
#include <cstdint>
#include <set>
#include <vector>

#include "kc_model.h"
#include "tb_pv.h"
#include "tb_regs.h"
#include "tb_util.h"

namespace tb {

inline int key_bytes(bool wide) { return wide ? 18 : 9; }

// exact-match profile reading consecutive parse-vector bytes from first_byte
inline kc::Profile em_profile(bool wide, int first_byte, uint8_t mask = 0xff) {
  kc::Profile p{};
  p.em_enable = true;
  p.em_wide = wide;
  for (int i = 0; i < 18; ++i) {
    p.em_sel[i].pv_byte = static_cast<uint8_t>((first_byte + i) & 63);
    p.em_sel[i].mask = mask;
  }
  return p;
}

// a profile with some bytes partly masked, and the lpm and acl enables set to show the valid bits
inline kc::Profile em_profile_masked(bool wide, int first_byte, Rng& rng) {
  kc::Profile p = em_profile(wide, first_byte);
  static const uint8_t masks[] = {0xff, 0xf0, 0x0f, 0x3c, 0xfe};
  for (int i = 0; i < 18; ++i) p.em_sel[i].mask = rng.pick(masks, 5);
  p.lpm_enable = rng.chance(0.5);
  p.acl_enable = rng.chance(0.5);
  p.acl_range_mask = static_cast<uint16_t>(rng.u32());
  for (int i = 0; i < 10; ++i) p.lpm_sel[i] = {static_cast<uint8_t>(rng.range(0, 63)), rng.u8()};
  for (int i = 0; i < 38; ++i) p.acl_sel[i] = {static_cast<uint8_t>(rng.range(0, 63)), rng.u8()};
  p.lpm_vrf = static_cast<uint16_t>(rng.u32() & 0xfff);
  return p;
}

inline kc::EmKey random_key(Rng& rng, bool wide) {
  kc::EmKey key;
  key.wide = wide;
  for (int i = 0; i < key_bytes(wide); ++i) key.bytes[i] = rng.u8();
  return key;
}

// a key that the profile can produce
inline kc::EmKey random_key_for(Rng& rng, const kc::Profile& p) {
  kc::EmKey key = random_key(rng, p.em_wide);
  for (int i = 0; i < key_bytes(p.em_wide); ++i) key.bytes[i] &= p.em_sel[i].mask;
  return key;
}

// a parse vector that builds the key under the profile; other bytes random
inline kc::Pv pv_for_key(const kc::Profile& p, const kc::EmKey& key, Rng& rng) {
  kc::Pv pv;
  for (auto& b : pv.bytes) b = rng.u8();
  for (int i = 0; i < key_bytes(p.em_wide); ++i) {
    const uint8_t mask = p.em_sel[i].mask;
    uint8_t& b = pv.bytes[p.em_sel[i].pv_byte & 63];
    b = static_cast<uint8_t>((key.bytes[i] & mask) | (b & ~mask));
  }
  return pv;
}

// the exact-match key a profile builds from a parse vector
inline kc::EmKey key_from_pv(const kc::Profile& p, const kc::Pv& pv) {
  kc::EmKey key;
  key.wide = p.em_wide;
  for (int i = 0; i < key_bytes(p.em_wide); ++i)
    key.bytes[i] = static_cast<uint8_t>(pv.bytes[p.em_sel[i].pv_byte & 63] & p.em_sel[i].mask);
  return key;
}

inline Lookup lookup_for(int profile_index, const kc::Profile& p, const kc::EmKey& key, Rng& rng) {
  Lookup lookup;
  lookup.profile = static_cast<uint8_t>(profile_index);
  lookup.pv = pv_for_key(p, key, rng);
  return lookup;
}

inline uint32_t key_crc(const kc::EmKey& key) { return kc::crc32c(key.bytes.data(), key_bytes(key.wide)); }

inline bool same_buckets(const kc::EmKey& a, const kc::EmKey& b, uint32_t seed_a, uint32_t seed_b) {
  const auto ca = kc::em_candidates(a, seed_a, seed_b);
  const auto cb = kc::em_candidates(b, seed_a, seed_b);
  for (int i = 0; i < 4; ++i)
    if (ca[i].bank != cb[i].bank || ca[i].row != cb[i].row) return false;
  return true;
}

// keys with the CRC-32C of base, hence the same four candidate buckets under any seeds. the crc
// of equal-length messages is affine in the message bits, so base plus any sum of null-space
// vectors of the linear part keeps it
inline std::vector<kc::EmKey> same_crc_keys(const kc::EmKey& base, int count, Rng& rng) {
  static const uint8_t check[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (kc::crc32c(check, 9) != 0xe3069283u) throw TestFail("model crc32c of \"123456789\" is not 0xE3069283");

  const int bytes = key_bytes(base.wide);
  const int bits = 8 * bytes;
  std::array<uint8_t, 18> zero{};
  const uint32_t crc_zero = kc::crc32c(zero.data(), bytes);

  struct Row {
    uint32_t value;
    std::array<uint8_t, 18> combo;
  };
  std::vector<Row> basis;
  std::vector<std::array<uint8_t, 18>> null_space;
  for (int j = 0; j < bits; ++j) {
    std::array<uint8_t, 18> unit{};
    unit[j / 8] = static_cast<uint8_t>(1u << (j % 8));
    Row row{kc::crc32c(unit.data(), bytes) ^ crc_zero, unit};
    for (const auto& b : basis) {
      const uint32_t pivot = 1u << (31 - __builtin_clz(b.value));
      if (row.value & pivot) {
        row.value ^= b.value;
        for (int i = 0; i < 18; ++i) row.combo[i] ^= b.combo[i];
      }
    }
    if (row.value == 0) {
      null_space.push_back(row.combo);
      continue;
    }
    basis.push_back(row);
    std::sort(basis.begin(), basis.end(), [](const Row& x, const Row& y) { return x.value > y.value; });
  }

  std::vector<kc::EmKey> keys;
  std::set<std::array<uint8_t, 18>> seen{base.bytes};
  keys.push_back(base);
  const uint32_t crc = key_crc(base);
  while (static_cast<int>(keys.size()) < count) {
    kc::EmKey key = base;
    for (const auto& v : null_space)
      if (rng.chance(0.5))
        for (int i = 0; i < 18; ++i) key.bytes[i] ^= v[i];
    if (!seen.insert(key.bytes).second) continue;
    if (key_crc(key) != crc) throw TestFail("same-crc key construction failed");
    keys.push_back(key);
  }
  return keys;
}

// the key with its last four bytes chosen so that its crc is target; the crc of a fixed length is affine in
// the key bits, so this is a 32 by 32 solve over gf(2)
inline kc::EmKey forge_crc(kc::EmKey key, uint32_t target) {
  const int n = key_bytes(key.wide);
  for (int i = n - 4; i < n; ++i) key.bytes[i] = 0;
  const uint32_t base = key_crc(key);
  uint32_t value[32] = {}, combo[32] = {};
  for (int j = 0; j < 32; ++j) {
    kc::EmKey probe = key;
    probe.bytes[n - 4 + j / 8] ^= static_cast<uint8_t>(1u << (j % 8));
    uint32_t v = key_crc(probe) ^ base, c = 1u << j;
    for (int bit = 31; bit >= 0 && v; --bit) {
      if (!((v >> bit) & 1)) continue;
      if (!value[bit]) {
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
    if (!((need >> bit) & 1)) continue;
    if (!value[bit]) throw TestFail("crc forging failed");
    need ^= value[bit];
    choice ^= combo[bit];
  }
  for (int j = 0; j < 32; ++j)
    if ((choice >> j) & 1) key.bytes[n - 4 + j / 8] ^= static_cast<uint8_t>(1u << (j % 8));
  if (key_crc(key) != target) throw TestFail("crc forging failed");
  return key;
}

// inverse of the bucket mix, from the nibble table and the rotations of the hash function. the linear step
// y ^ rotl(y, 7) ^ rotl(y, 19) has order dividing 32, so applying it 31 times inverts it
inline uint32_t unmix(uint32_t m) {
  static const uint8_t nibble[16] = {0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2};
  auto rotate = [](uint32_t x, int n) { return (x << n) | (x >> (32 - n)); };
  uint32_t y = m;
  for (int i = 0; i < 31; ++i) y = y ^ rotate(y, 7) ^ rotate(y, 19);
  uint8_t inverse[16];
  for (int n = 0; n < 16; ++n) inverse[nibble[n]] = static_cast<uint8_t>(n);
  uint32_t x = 0;
  for (int n = 0; n < 8; ++n) x |= static_cast<uint32_t>(inverse[(y >> (4 * n)) & 15]) << (4 * n);
  if (kc::hash_mix(x) != m) throw TestFail(format("the inverse mix of 0x%08x does not invert hash_mix", m));
  return x;
}

}  // namespace tb
