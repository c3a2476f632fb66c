#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <vector>

#include "kc_model.h"
#include "tb_keys.h"
#include "tb_pv.h"
#include "tb_util.h"

namespace tb {

// parse-vector layout of the table profiles: em bytes 0..17, lpm bytes 20..29, acl bytes 20..57 and
// range fields in bytes 58..63, so the acl key covers the lpm key and a rule can pin a route
constexpr int kLpmFirstByte = 20;
constexpr int kAclFirstByte = 20;
constexpr int kRangeFirstByte = 58;

inline kc::Profile table_profile(bool em, bool em_wide, bool lpm, bool ipv6, bool acl, bool acl_wide) {
  kc::Profile p = em_profile(em_wide, 0);
  p.em_enable = em;
  p.lpm_enable = lpm;
  p.lpm_ipv6 = ipv6;
  p.acl_enable = acl;
  p.acl_wide = acl_wide;
  p.lpm_sel[0] = {static_cast<uint8_t>(kLpmFirstByte), 0x0f};
  for (int i = 1; i < 10; ++i) p.lpm_sel[i] = {static_cast<uint8_t>(kLpmFirstByte + i), 0xff};
  for (int i = 0; i < 38; ++i) p.acl_sel[i] = {static_cast<uint8_t>(kAclFirstByte + i), 0xff};
  p.acl_range_mask = 0xffff;
  return p;
}

// range checkers over the last six bytes, the last one wrapping to byte 0
inline kc::RangeCfg table_range(int n, Rng& rng) {
  kc::RangeCfg r;
  r.enable = n != 15;
  r.pv_byte = static_cast<uint8_t>(kRangeFirstByte + (n % 6));
  const uint16_t a = static_cast<uint16_t>(rng.u32()), b = static_cast<uint16_t>(rng.u32());
  r.low = std::min(a, b);
  r.high = std::max(a, b);
  return r;
}

inline void put_route_bytes(kc::Pv& pv, uint16_t vrf, uint64_t address, bool ipv6) {
  pv.bytes[kLpmFirstByte] = static_cast<uint8_t>((vrf >> 8) & 0x0f);
  pv.bytes[kLpmFirstByte + 1] = static_cast<uint8_t>(vrf);
  const int bytes = ipv6 ? 8 : 4;
  for (int i = 0; i < bytes; ++i)
    pv.bytes[kLpmFirstByte + 2 + i] = static_cast<uint8_t>(address >> (8 * (bytes - 1 - i)));
}

inline uint64_t family_mask(bool ipv6) { return ipv6 ? ~0ull : 0xffffffffull; }

// an address inside the route, low bits random
inline uint64_t address_in(const kc::Route& route, Rng& rng) {
  const int width = route.ipv6 ? 64 : 32;
  if (route.length >= width) return route.address;
  const uint64_t low = route.length == 0 ? family_mask(route.ipv6) : (1ull << (width - route.length)) - 1;
  return (route.address & ~low) | (rng.u64() & low & family_mask(route.ipv6));
}

// routes of varied lengths, nested under earlier ones, in a set of vrfs, /0 included
class RouteGen {
 public:
  std::vector<uint16_t> vrfs{1};
  double ipv6_share = 0.3;
  double nest_share = 0.4;
  double default_share = 0.04;

  kc::Route make(Rng& rng, const std::vector<kc::Route>& known) {
    kc::Route r;
    if (!known.empty() && rng.chance(nest_share)) {
      const kc::Route& parent = known[rng.range(0, known.size() - 1)];
      const int width = parent.ipv6 ? 64 : 32;
      r = parent;
      r.length = std::min(width, parent.length + rng.range(1, parent.ipv6 ? 16 : 8));
      r.address = kc::prefix_of(address_in(parent, rng), r.length, r.ipv6);
    } else {
      r.ipv6 = rng.chance(ipv6_share);
      r.vrf = vrfs[rng.range(0, vrfs.size() - 1)];
      r.length = rng.chance(default_share) ? 0 : length(rng, r.ipv6);
      r.address = kc::prefix_of(rng.u64(), r.length, r.ipv6);
    }
    r.nexthop = static_cast<uint16_t>(rng.u32());
    return r;
  }

  static int length(Rng& rng, bool ipv6) {
    if (ipv6) {
      static const int common[] = {32, 40, 48, 56, 64, 64};
      return rng.chance(0.5) ? rng.pick(common, 6) : rng.range(1, 64);
    }
    static const int common[] = {8, 16, 20, 24, 24, 24, 28, 32};
    return rng.chance(0.6) ? rng.pick(common, 8) : rng.range(1, 32);
  }
};

inline bool same_route(const kc::Route& a, const kc::Route& b) {
  return a.ipv6 == b.ipv6 && a.vrf == b.vrf && a.length == b.length && a.address == b.address;
}

// acl rules built from probe vectors, so every rule matches at least its probe
struct AclProbe {
  kc::Pv pv;
  bool wide = false;
};

inline kc::Bits bits_and(const kc::Bits& a, const kc::Bits& b) {
  kc::Bits c{};
  for (int w = 0; w < 5; ++w) c[w] = a[w] & b[w];
  return c;
}

inline kc::Bits key_width_mask(bool wide) {
  kc::Bits m{};
  m[0] = m[1] = ~0ull;
  m[2] = wide ? ~0ull : 0xffffffffull;
  if (wide) m[3] = m[4] = ~0ull;
  return m;
}

// a mask of whole key bytes, with the range bits taken or not
inline kc::Bits random_acl_mask(Rng& rng, bool wide, int bytes, bool range_bits) {
  kc::Bits m{};
  const int key_bytes = wide ? 38 : 18;
  const int total = key_bytes + 2;
  for (int k = 0; k < bytes; ++k) {
    const int i = rng.range(0, key_bytes - 1);
    const int low = 8 * (total - 1 - i);
    const uint64_t byte_mask = rng.chance(0.8) ? 0xff : rng.u8();
    m[low / 64] |= byte_mask << (low % 64);
  }
  if (range_bits) m[0] |= rng.chance(0.5) ? 0xffffull : static_cast<uint64_t>(rng.u32() & 0xffff);
  return m;
}

inline kc::AclRule rule_for(const kc::Bits& key, const kc::Bits& mask, bool wide, uint16_t priority, uint16_t rule_id,
                            uint32_t action) {
  kc::AclRule r;
  r.wide = wide;
  r.mask = bits_and(mask, key_width_mask(wide));
  r.value = bits_and(key, r.mask);
  r.priority = priority;
  r.rule_id = rule_id;
  r.action = action & 0xffffff;
  return r;
}

inline uint32_t random_action(Rng& rng) {
  return kc::acl_action(rng.range(0, 3), rng.chance(0.3), rng.range(0, 31), static_cast<uint16_t>(rng.u32()));
}

}  // namespace tb
