#pragma once

// helpers shared by the top-level test files

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_keys.h"
#include "tb_tables.h"

namespace tb {

// profile slots used by the tests
constexpr int kNarrow = 1;
constexpr int kWide = 2;
constexpr int kNarrowMasked = 3;
constexpr int kNoEm = 4;
constexpr int kWideMasked = 5;
constexpr int kRewritten = 6;

constexpr uint64_t kHeader = 0;

inline uint64_t header(uint8_t opcode, uint8_t flags, uint16_t cookie, uint32_t arg) {
  return (static_cast<uint64_t>(opcode) << 56) | (static_cast<uint64_t>(flags) << 48) |
         (static_cast<uint64_t>(cookie) << 32) | arg;
}

inline uint16_t cookie_of(const std::vector<uint64_t>& beats) { return static_cast<uint16_t>(beats[kHeader] >> 32); }

inline void expect(bool condition, const std::string& what) {
  if (!condition) throw TestFail(what);
}

// lookup traffic over a pool of keys, present or not
struct Traffic {
  std::vector<int> narrow_profiles{kNarrow};
  std::vector<int> wide_profiles{kWide};
  std::vector<int> other_profiles;
  std::vector<kc::EmKey> keys;
  double random_share = 0.1;
};

inline PvDriver::Source traffic_source(Env& env, std::shared_ptr<Traffic> traffic) {
  return [&env, traffic](Rng& rng, Lookup& out) {
    if (traffic->keys.empty() || rng.chance(traffic->random_share)) {
      std::vector<int> all = traffic->narrow_profiles;
      all.insert(all.end(), traffic->wide_profiles.begin(), traffic->wide_profiles.end());
      all.insert(all.end(), traffic->other_profiles.begin(), traffic->other_profiles.end());
      out.profile = static_cast<uint8_t>(rng.chance(0.1) ? rng.range(0, 63) : all[rng.range(0, all.size() - 1)]);
      for (auto& b : out.pv.bytes) b = rng.u8();
      return true;
    }
    const kc::EmKey& key = traffic->keys[rng.range(0, traffic->keys.size() - 1)];
    const auto& profiles = key.wide ? traffic->wide_profiles : traffic->narrow_profiles;
    const int index = profiles[rng.range(0, profiles.size() - 1)];
    out = lookup_for(index, env.sb.profile(index), key, rng);
    return true;
  };
}

inline kc::Profile no_em_profile(Rng& rng) {
  kc::Profile p = em_profile_masked(false, 8, rng);
  p.em_enable = false;
  p.lpm_enable = true;
  p.acl_enable = true;
  p.lpm_ipv6 = rng.chance(0.5);
  p.acl_wide = rng.chance(0.5);
  return p;
}

inline kc::RangeCfg random_range(Rng& rng) {
  kc::RangeCfg r;
  r.enable = rng.chance(0.8);
  r.pv_byte = static_cast<uint8_t>(rng.range(0, 63));
  const uint16_t a = static_cast<uint16_t>(rng.u32()), b = static_cast<uint16_t>(rng.u32());
  r.low = std::min(a, b);
  r.high = std::max(a, b);
  if (rng.chance(0.2)) std::swap(r.low, r.high);
  return r;
}

// the usual profiles, with every range checker set
inline void setup_profiles(Env& env, Traffic& traffic) {
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  env.write_profile(kNarrowMasked, em_profile_masked(false, 40, env.rng));
  env.write_profile(kNoEm, no_em_profile(env.rng));
  env.write_profile(kWideMasked, em_profile_masked(true, 44, env.rng));
  for (int n = 0; n < 16; ++n) env.write_range(n, random_range(env.rng));
  traffic.narrow_profiles = {kNarrow, kNarrow, kNarrowMasked};
  traffic.wide_profiles = {kWide, kWide, kWideMasked};
  traffic.other_profiles = {kNoEm};
}

inline std::shared_ptr<Traffic> default_traffic(Env& env) {
  auto traffic = std::make_shared<Traffic>();
  setup_profiles(env, *traffic);
  return traffic;
}

// keys for the masked profiles as well, so those lookups hit too
inline kc::EmKey pool_key(Env& env, bool wide) {
  if (env.rng.chance(0.25)) return random_key_for(env.rng, env.sb.profile(wide ? kWideMasked : kNarrowMasked));
  return random_key(env.rng, wide);
}

// commands in flight are limited so that the pool stays meaningful
inline void throttle(Env& env, size_t depth) {
  env.wait_until([&] { return env.cmd.pending() + env.sb.receipts_outstanding() <= depth; }, 200000,
                 "the command backlog");
}

// the receipt taken for a command, or null while none has been
inline const ReceiptLog* receipt_log(const Env& env, const CommandPtr& command) {
  const auto& receipts = env.sb.receipts();
  for (auto it = receipts.rbegin(); it != receipts.rend(); ++it)
    if (it->command == command) return &*it;
  return nullptr;
}

// steps until the command's receipt is taken; false when the deadline cycle passes first
inline bool await_receipt(Env& env, const CommandPtr& command, uint64_t deadline) {
  while (!receipt_log(env, command)) {
    if (env.cycle() >= deadline) return false;
    env.step();
  }
  return true;
}

inline size_t count_code(Env& env, uint8_t code) {
  size_t n = 0;
  for (const auto& r : env.sb.receipts())
    if (r.got.code == code) ++n;
  return n;
}

// the hit-drop interrupt bit is set by the event the counter counts
inline void expect_hit_drops_flagged(Env& env) {
  const auto s = env.snapshot();
  const bool flagged = env.read(reg::kIrqStatus) & reg::kIrqHitDrop;
  expect(flagged == (s.values[cnt::kHitDrops] > 0),
         format("HIT_DROPS is %llu and IRQ_STATUS bit 4 is %d", (unsigned long long)s.values[cnt::kHitDrops], flagged));
}

// CUCKOO_BOUND once the commands in flight have answered, read back and taken by the model
inline void set_cuckoo_bound(Env& env, int bound) {
  env.wait_commands();
  env.write(reg::kCuckooBound, static_cast<uint32_t>(bound));
  env.expect_reg(reg::kCuckooBound, static_cast<uint32_t>(bound), 0x7f);
  expect(env.model.cuckoo_bound() == bound, "the model did not take CUCKOO_BOUND");
}

// seed writes land only while the table is empty
inline void write_seeds(Env& env, uint32_t a, uint32_t b, bool takes) {
  const uint32_t old_a = env.read(reg::kEmSeedA), old_b = env.read(reg::kEmSeedB);
  env.write(reg::kEmSeedA, a);
  env.write(reg::kEmSeedB, b);
  const uint32_t got_a = env.read(reg::kEmSeedA), got_b = env.read(reg::kEmSeedB);
  const uint32_t want_a = takes ? a : old_a, want_b = takes ? b : old_b;
  expect(got_a == want_a && got_b == want_b,
         format("seeds read 0x%08x 0x%08x after writing 0x%08x 0x%08x with %s table, expected 0x%08x 0x%08x", got_a,
                got_b, a, b, takes ? "an empty" : "a filled", want_a, want_b));
  if (takes) env.model.set_seeds(a, b);
}


// profile slots of the table tests
constexpr int kLpm4 = 8;
constexpr int kLpm6 = 9;
constexpr int kAclNarrow = 10;
constexpr int kAclWide = 11;
// em, lpm and acl together: {em first, em fallback} as bits 1 and 0 of the slot offset
constexpr int kMerge = 12;
constexpr int kMergeWide = 16;
constexpr int kMergeNoEm = 18;
constexpr int kLpm4Vrf = 19;

// a flow is one parse vector that the tests aim em keys, routes and acl rules at
struct Flow {
  kc::Pv pv;
  uint16_t vrf = 0;
  uint64_t v4 = 0, v6 = 0;
};

struct TableTraffic {
  std::vector<kc::Route> routes;
  std::vector<uint16_t> vrfs{0};
  std::vector<AclProbe> probes;
  std::vector<Flow> flows;
  std::vector<int> flow_profiles{kMerge, kMerge + 1, kMerge + 2, kMerge + 3, kMergeWide, kMergeWide + 1, kMergeNoEm};
  double route_share = 1.0, probe_share = 0.0, flow_share = 0.0, random_share = 0.1;
};

struct ResultCounts {
  uint64_t lpm_hit = 0, lpm_miss = 0, lpm_default = 0, acl_hit = 0, acl_miss = 0, acl_overflow = 0, em_hit = 0,
           em_err = 0, copy = 0;
  std::array<uint64_t, 4> decision{};
  std::array<uint64_t, 8> fwd{};
};

inline std::array<kc::RangeCfg, 16> ranges_of(Env& env) {
  std::array<kc::RangeCfg, 16> r;
  for (int n = 0; n < 16; ++n) r[n] = env.sb.range(n);
  return r;
}

inline kc::Bits probe_key(Env& env, const kc::Pv& pv, bool wide) {
  const kc::Profile& p = env.sb.profile(wide ? kAclWide : kAclNarrow);
  return kc::acl_key_bits(kc::acl_key(p, pv, kc::range_hits(ranges_of(env), p, pv)));
}

inline kc::Pv random_pv(Rng& rng) {
  kc::Pv pv;
  for (auto& b : pv.bytes) b = rng.u8();
  return pv;
}

inline PvDriver::Source table_source(Env& env, std::shared_ptr<TableTraffic> t) {
  return [&env, t](Rng& rng, Lookup& out) {
    out.pv = random_pv(rng);
    const double total = t->route_share + t->probe_share + t->flow_share;
    double pick = rng.chance(t->random_share) ? -1.0 : total * (rng.u32() / 4294967296.0);
    if (pick >= 0 && pick < t->route_share && !t->routes.empty()) {
      const kc::Route& r = t->routes[rng.range(0, t->routes.size() - 1)];
      put_route_bytes(out.pv, r.vrf, address_in(r, rng), r.ipv6);
      out.profile = static_cast<uint8_t>(r.ipv6 ? kLpm6 : (rng.chance(0.3) ? kAclNarrow : kLpm4));
      if (r.ipv6 && rng.chance(0.3)) out.profile = kAclWide;
      return true;
    }
    pick -= t->route_share;
    if (pick >= 0 && pick < t->probe_share && !t->probes.empty()) {
      const AclProbe& probe = t->probes[rng.range(0, t->probes.size() - 1)];
      out.pv = probe.pv;
      out.profile = static_cast<uint8_t>(probe.wide ? kAclWide : kAclNarrow);
      return true;
    }
    if (pick >= t->probe_share && !t->flows.empty()) {
      out.pv = t->flows[rng.range(0, t->flows.size() - 1)].pv;
      out.profile = static_cast<uint8_t>(t->flow_profiles[rng.range(0, t->flow_profiles.size() - 1)]);
      return true;
    }
    const uint16_t vrf = t->vrfs[rng.range(0, t->vrfs.size() - 1)];
    const bool ipv6 = rng.chance(0.4);
    put_route_bytes(out.pv, vrf, rng.u64(), ipv6);
    static const int any[] = {kLpm4, kLpm6, kAclNarrow, kAclWide, kMerge, kMerge + 3, kMergeWide, kMergeNoEm, kLpm4Vrf};
    out.profile = static_cast<uint8_t>(rng.chance(0.8) ? (ipv6 ? kLpm6 : kLpm4) : rng.pick(any, 9));
    return true;
  };
}

// the table profiles and range checkers, with lookups running before any command
inline std::shared_ptr<TableTraffic> table_setup(Env& env, ResultCounts& counts, double load = 1.0) {
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kLpm4, table_profile(false, false, true, false, false, false));
  env.write_profile(kLpm6, table_profile(false, false, true, true, false, false));
  env.write_profile(kAclNarrow, table_profile(false, false, true, false, true, false));
  env.write_profile(kAclWide, table_profile(false, false, true, true, true, true));
  for (int flags = 0; flags < 4; ++flags) {
    kc::Profile p = table_profile(true, false, true, false, true, false);
    p.res_em_first = flags & 2;
    p.res_em_fallback = flags & 1;
    env.write_profile(kMerge + flags, p);
  }
  for (int flags = 0; flags < 2; ++flags) {
    kc::Profile p = table_profile(true, false, true, true, true, true);
    p.res_em_first = flags;
    p.res_em_fallback = !flags;
    env.write_profile(kMergeWide + flags, p);
  }
  env.write_profile(kMergeNoEm, table_profile(false, false, true, false, true, false));
  kc::Profile vrf_or = table_profile(false, false, true, false, false, false);
  vrf_or.lpm_vrf = 0x800;
  env.write_profile(kLpm4Vrf, vrf_or);
  for (int n = 0; n < 16; ++n) env.write_range(n, table_range(n, env.rng));

  // ipv6 buckets need rows above the split, which is at the top after reset
  auto split = env.send(kc::cmd_set_split(3072, env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(split).got.code == rc::kOk, "SET_SPLIT on empty tables was refused");

  env.sb.on_result = [&counts](const InFlight&, const kc::Record& r) {
    if (r.init_miss) return;
    if (r.lpm_valid) ++(r.lpm_hit ? counts.lpm_hit : counts.lpm_miss);
    if (r.lpm_source == kc::kLpmVrfDefault) ++counts.lpm_default;
    if (r.acl_valid) ++(r.acl_hit ? counts.acl_hit : counts.acl_miss);
    if (r.acl_overflow) ++counts.acl_overflow;
    if (r.em_hit) ++counts.em_hit;
    if (r.em_err) ++counts.em_err;
    if (r.copy_cpu) ++counts.copy;
    ++counts.decision[r.decision & 3];
    ++counts.fwd[r.fwd_source & 7];
  };
  auto t = std::make_shared<TableTraffic>();
  env.lookups(table_source(env, t), load);
  env.run(64);
  return t;
}

inline void expect_quiet_tables(Env& env) {
  const auto& u = env.model.unpredicted();
  expect(u.lpm_table_full == 0 && u.txn_too_large == 0 && u.split_full == 0,
         format("refusals for room in a small table: lpm TABLE_FULL %llu, TXN_TOO_LARGE %llu, SET_SPLIT TABLE_FULL "
                "%llu",
                (unsigned long long)u.lpm_table_full, (unsigned long long)u.txn_too_large,
                (unsigned long long)u.split_full));
}

inline CommandPtr lpm_insert(Env& env, const kc::Route& r) { return env.send(kc::cmd_lpm_insert(r, env.next_cookie())); }
inline CommandPtr lpm_delete(Env& env, const kc::Route& r) { return env.send(kc::cmd_lpm_delete(r, env.next_cookie())); }
inline CommandPtr acl_insert(Env& env, const kc::AclRule& r) { return env.send(kc::cmd_acl_insert(r, env.next_cookie())); }
inline CommandPtr acl_delete(Env& env, const kc::AclRule& r) { return env.send(kc::cmd_acl_delete(r, env.next_cookie())); }

inline kc::Route make_route(bool ipv6, uint16_t vrf, int length, uint64_t address, uint16_t nexthop) {
  kc::Route r;
  r.ipv6 = ipv6;
  r.vrf = vrf;
  r.length = length;
  r.address = kc::prefix_of(address, length, ipv6);
  r.nexthop = nexthop;
  return r;
}

// random routes of both families in 48 vrfs, which the split tests change between moves of the ipv4/ipv6 split
struct SplitRoutes {
  Env& env;
  std::shared_ptr<TableTraffic> traffic;
  RouteGen gen;
  std::vector<kc::Route> present;

  SplitRoutes(Env& test_env, ResultCounts& counts, uint16_t first_vrf, uint16_t vrf_step)
      : env(test_env), traffic(table_setup(test_env, counts)) {
    gen.vrfs.clear();
    for (int v = 0; v < 48; ++v) gen.vrfs.push_back(static_cast<uint16_t>(first_vrf + vrf_step * v));
    gen.ipv6_share = 0.4;
    gen.nest_share = 0.2;
    traffic->vrfs = gen.vrfs;
    add(300);
    env.wait_commands();
  }

  void add(int count) {
    for (int i = 0; i < count; ++i) {
      kc::Route r = gen.make(env.rng, present);
      present.push_back(r);
      traffic->routes.push_back(r);
      lpm_insert(env, r);
      throttle(env, 16);
    }
  }

  // SET_SPLIT, then 30 routes added and 15 removed behind it
  CommandPtr move(int row) {
    CommandPtr command = env.send(kc::cmd_set_split(row, env.next_cookie()));
    add(30);
    for (int i = 0; i < 15 && !present.empty(); ++i) {
      const size_t k = env.rng.range(0, present.size() - 1);
      lpm_delete(env, present[k]);
      present.erase(present.begin() + k);
    }
    env.wait_commands();
    env.run(300);
    return command;
  }
};


}  // namespace tb
