#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_tables.h"
#include "tb_tests.h"

namespace tb {
namespace {

constexpr int kTableEm = 0;
constexpr int kTableL2 = 1;
constexpr int kTableL3 = 2;
constexpr int kTableVrf = 3;
constexpr int kTableAcl = 4;

// codeword widths by table, from ERR_INJ_CTRL
constexpr int kCodewordBits[] = {111, 132, 66, 43, 390};

using Fault = kc::Model::TableFault;

struct Seen {
  Lookup lookup;
  kc::Record record;
};

// the table profiles, and receipts never held back
void setup(Env& env) {
  env.start();
  env.sink.set_ready(1.0);
  env.write_profile(kLpm4, table_profile(false, false, true, false, false, false));
  env.write_profile(kLpm6, table_profile(false, false, true, true, false, false));
  env.write_profile(kAclNarrow, table_profile(false, false, true, false, true, false));
  for (int flags = 0; flags < 4; ++flags) {
    kc::Profile p = table_profile(true, false, true, false, true, false);
    p.res_em_first = flags & 2;
    p.res_em_fallback = flags & 1;
    env.write_profile(kMerge + flags, p);
  }
}

std::pair<int, int> two_bits(Env& env, int table) {
  const int width = kCodewordBits[table];
  const int a = env.rng.range(0, width - 1);
  int b = env.rng.range(0, width - 2);
  if (b >= a) ++b;
  return {a, b};
}

// arms the injector with no command running; the model follows only for the em table
void arm(Env& env, int table, int slot, bool double_bit) {
  env.wait_commands();
  const auto bits = two_bits(env, table);
  env.write(reg::kErrInjBits, reg::inj_bits(bits.first, bits.second));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, table, slot, double_bit));
  env.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(true, table, slot, double_bit), reg::kInjCtrlFields);
  std::printf("cycle %llu: injection armed for table %d slot %d, bits %d and %d%s\n", (unsigned long long)env.cycle(),
              table, slot, bits.first, bits.second, double_bit ? "" : " (first only)");
  if (table == kTableEm) env.model.arm_injection(kTableEm, slot, double_bit, bits.first, bits.second);
}

void expect_taken(Env& env, const std::string& step) {
  const uint32_t ctrl = env.read(reg::kErrInjCtrl);
  expect(!(ctrl & 1), format("%s: ERR_INJ_CTRL 0x%08x still armed after the write", step.c_str(), ctrl));
}

void clear_flags(Env& env) {
  env.write(reg::kErrLogClear, 1);
  env.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable);
}

void expect_code(Env& env, const CommandPtr& command, uint8_t code, const std::string& what) {
  const auto& r = env.receipt_of(command);
  expect(r.got.code == code && r.want.code == code,
         format("%s answered %u (model %u), expected %u", what.c_str(), r.got.code, r.want.code, code));
}

// the log and interrupt status after an event; a bank or row of -1 is not checked, and the row is returned
int expect_log(Env& env, bool broken, int table, int bank, int row, int slot, const std::string& step) {
  const uint32_t info = env.read(reg::kErrLogInfo);
  const int got_row = static_cast<int>(env.read(reg::kErrLogRow) & 0x1fff);
  const bool good = (info & reg::kLogValid) && !!(info & reg::kLogUncorrectable) == broken &&
                    static_cast<int>(reg::log_table(info)) == table &&
                    (bank < 0 || static_cast<int>(reg::log_bank(info)) == bank) &&
                    static_cast<int>(reg::log_slot(info)) == slot && (row < 0 || got_row == row);
  expect(good, format("%s: error log 0x%08x row %d, expected %s table %d bank %d row %d slot %d", step.c_str(), info,
                      got_row, broken ? "uncorrectable" : "correctable", table, bank, row, slot));
  const uint32_t irq = env.read(reg::kIrqStatus);
  const uint32_t want = broken ? reg::kIrqUncorrectable : reg::kIrqCorrected;
  expect((irq & want) && (broken || !(irq & reg::kIrqUncorrectable)),
         format("%s: IRQ_STATUS 0x%02x, expected bit %d", step.c_str(), irq, broken ? 1 : 0));
  return got_row;
}

// lookups from a list with nothing else running; the ecc counters must move by the words the model says they read
std::vector<Seen> run_lookups(Env& env, const std::vector<Lookup>& list, const std::string& step) {
  env.quiesce();
  const auto before = env.snapshot();
  uint64_t corrected = 0, uncorrectable = 0;
  for (const Lookup& l : list) {
    const auto faults = env.model.table_fault_counts(l.pv, l.profile);
    const auto em = env.model.lookup_ecc_counts(l.pv, l.profile, env.model.epoch());
    corrected += faults.first + em.first;
    uncorrectable += faults.second + em.second;
  }
  auto queue = std::make_shared<std::deque<Lookup>>(list.begin(), list.end());
  std::vector<Seen> seen;
  env.sb.on_result = [&seen](const InFlight& f, const kc::Record& r) { seen.push_back({f.lookup, r}); };
  env.lookups(
      [queue](Rng&, Lookup& out) {
        if (queue->empty()) return false;
        out = queue->front();
        queue->pop_front();
        return true;
      },
      0.7);
  env.wait_until([&] { return queue->empty(); }, 20000, "the lookup list");
  env.quiesce();
  env.sb.on_result = nullptr;
  const auto after = env.snapshot();
  const uint64_t got_corrected = after.values[cnt::kEccCorrected] - before.values[cnt::kEccCorrected];
  const uint64_t got_uncorrectable = after.values[cnt::kEccUncorrectable] - before.values[cnt::kEccUncorrectable];
  expect(seen.size() == list.size(), format("%s: %zu results for %zu lookups", step.c_str(), seen.size(), list.size()));
  expect(got_corrected == corrected && got_uncorrectable == uncorrectable,
         format("%s: ECC_CORRECTED rose by %llu and ECC_UNCORRECTABLE by %llu over %zu lookups, expected %llu and %llu",
                step.c_str(), (unsigned long long)got_corrected, (unsigned long long)got_uncorrectable, list.size(),
                (unsigned long long)corrected, (unsigned long long)uncorrectable));
  return seen;
}

// update engine reads raise the flags but are not counted
void expect_uncounted(Env& env, const Env::Snapshot& before, const std::string& step) {
  const auto after = env.snapshot();
  expect(after.values[cnt::kEccCorrected] == before.values[cnt::kEccCorrected] &&
             after.values[cnt::kEccUncorrectable] == before.values[cnt::kEccUncorrectable],
         format("%s: the ECC counters moved with no lookup running", step.c_str()));
}

Lookup route_lookup(Env& env, int profile, uint16_t vrf, uint64_t address, bool ipv6) {
  Lookup l;
  l.pv = random_pv(env.rng);
  put_route_bytes(l.pv, vrf, address, ipv6);
  l.profile = static_cast<uint8_t>(profile);
  return l;
}

// an ipv4 address of the vrf outside the route
uint64_t address_outside(Env& env, const kc::Route& route) {
  for (;;) {
    const uint64_t a = env.rng.u32();
    if (kc::prefix_of(a, route.length, false) != route.address) return a;
  }
}

struct LpmSet {
  kc::Route route, other_default;
  bool with_default = false;
};

// lookups inside the route, elsewhere in its vrf, in an unrouted vrf and of the other family
std::vector<Lookup> lpm_lookups(Env& env, const kc::Route& route, uint16_t unrouted) {
  std::vector<Lookup> list;
  for (int i = 0; i < 12; ++i) list.push_back(route_lookup(env, kLpm4, route.vrf, address_in(route, env.rng), false));
  for (int i = 0; i < 6; ++i) list.push_back(route_lookup(env, kLpm4, route.vrf, address_outside(env, route), false));
  for (int i = 0; i < 6; ++i) list.push_back(route_lookup(env, kLpm4, unrouted, env.rng.u32(), false));
  for (int i = 0; i < 4; ++i) list.push_back(route_lookup(env, kLpm6, route.vrf, env.rng.u64(), true));
  for (size_t i = list.size(); i > 1; --i) std::swap(list[i - 1], list[env.rng.range(0, i - 1)]);
  return list;
}

size_t count_route_hits(Env& env, const std::vector<Seen>& seen, const kc::Route& route) {
  size_t n = 0;
  for (const auto& s : seen) {
    const kc::LpmKey key = kc::lpm_key(env.sb.profile(s.lookup.profile), s.lookup.pv);
    if (key.ipv6 != route.ipv6 || key.vrf != route.vrf) continue;
    if (kc::prefix_of(key.address, route.length, route.ipv6) != route.address) continue;
    n += s.record.lpm_hit && s.record.lpm_nexthop == route.nexthop;
  }
  return n;
}

size_t count_flag(const std::vector<Seen>& seen, bool kc::Record::*flag) {
  size_t n = 0;
  for (const auto& s : seen) n += s.record.*flag;
  return n;
}

kc::Route v4_route(Env& env, uint16_t vrf, int length) {
  return make_route(false, vrf, length, env.rng.u32(), static_cast<uint16_t>(env.rng.range(1, 0xffff)));
}

void send_ok(Env& env, const std::vector<uint64_t>& beats, const std::string& what) {
  auto command = env.send(beats);
  env.wait_commands();
  expect_code(env, command, rc::kOk, what);
}

// l2: a pivot word of the family's only row
void lpm_l2(Env& env) {
  // a correctable pivot is read by every lookup of the family, and the next copy of the row cleans it
  {
    setup(env);
    const kc::Route fallback = v4_route(env, 1, 0), route = v4_route(env, 1, 24);
    send_ok(env, kc::cmd_lpm_insert(fallback, env.next_cookie()), "a VRF default");
    arm(env, kTableL2, 0, false);
    send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "the first route of the family");
    expect_taken(env, "L2 single-bit");
    env.model.add_table_fault({kTableL2, false, false, -1});
    run_lookups(env, lpm_lookups(env, route, 2), "L2 single-bit");
    const int row = expect_log(env, false, kTableL2, 0, -1, 0, "L2 single-bit");
    std::printf("L2 pivot row of the first route: %d\n", row);

    clear_flags(env);
    send_ok(env, kc::cmd_lpm_insert(v4_route(env, 3, 16), env.next_cookie()), "a route of a second vrf");
    env.model.clear_table_faults();
    clear_flags(env);
    run_lookups(env, lpm_lookups(env, route, 2), "L2 after the row copy");
    env.expect_reg(reg::kIrqStatus, 0, reg::kIrqCorrected | reg::kIrqUncorrectable);
  }

  // an uncorrectable pivot slot: slot 0 holds the vrf's pivot, another slot is empty
  for (int slot : {0, env.rng.range(1, 15)}) {
    setup(env);
    const std::string step = format("L2 double-bit in slot %d", slot);
    const kc::Route fallback = v4_route(env, 1, 0), route = v4_route(env, 1, 24);
    send_ok(env, kc::cmd_lpm_insert(fallback, env.next_cookie()), "a VRF default");
    arm(env, kTableL2, slot, true);
    send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "the first route of the family");
    expect_taken(env, step);
    Fault f{kTableL2, true, false, -1};
    f.lost = slot == 0 ? 1 : 0;
    f.lost_vrf = 1;
    f.lost_low = 1;
    f.lost_high = 32;
    env.model.add_table_fault(f);
    const auto seen = run_lookups(env, lpm_lookups(env, route, 2), step);
    expect(count_flag(seen, &kc::Record::lpm_err) == 24, step + ": lpm_err not set on every IPv4 lookup");
    expect_log(env, true, kTableL2, 0, -1, slot, step);

    // every route command of the family reads the row
    clear_flags(env);
    const auto quiet = env.snapshot();
    kc::Route changed = route;
    changed.nexthop ^= 0x5a5a;
    std::vector<std::pair<CommandPtr, std::string>> refused;
    refused.push_back({lpm_insert(env, v4_route(env, 3, 16)), "an insert in another vrf"});
    refused.push_back({lpm_delete(env, route), "a delete of the route"});
    refused.push_back({lpm_insert(env, changed), "a modify of the route"});
    env.wait_commands();
    for (const auto& [command, what] : refused) expect_code(env, command, rc::kUncorrectable, step + ": " + what);
    expect_uncounted(env, quiet, step);
    expect_log(env, true, kTableL2, 0, -1, slot, step + ", update engine read");
    run_lookups(env, lpm_lookups(env, route, 3), step + ", after the refusals");
  }
}

// l3: a word of the vrf's bucket, whose slot inside the row the model does not know
void lpm_l3(Env& env) {
  // correctable, taken by the commit's rewrite of the bucket row
  {
    setup(env);
    const int slot = env.rng.range(0, 15);
    const std::string step = format("L3 single-bit in slot %d", slot);
    const kc::Route route = v4_route(env, 1, 24);
    env.send(kc::cmd_begin(false, env.next_cookie()));
    lpm_insert(env, route);
    env.wait_commands();
    arm(env, kTableL3, slot, false);
    send_ok(env, kc::cmd_commit(env.next_cookie()), "the COMMIT");
    expect_taken(env, step);
    env.model.add_table_fault({kTableL3, false, false, 1});
    run_lookups(env, lpm_lookups(env, route, 2), step);
    expect_log(env, false, kTableL3, 0, 0, slot, step);
  }

  // uncorrectable, taken by the insert; the route is lost exactly when it sits in the slot
  for (int slot : {0, env.rng.range(1, 15)}) {
    setup(env);
    const std::string step = format("L3 double-bit in slot %d", slot);
    const kc::Route fallback = v4_route(env, 1, 0), route = v4_route(env, 1, 24);
    send_ok(env, kc::cmd_lpm_insert(fallback, env.next_cookie()), "a VRF default");
    arm(env, kTableL3, slot, true);
    send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "the first route of the vrf");
    expect_taken(env, step);
    Fault f{kTableL3, true, false, 1};
    f.lost = 2;
    f.lost_vrf = 1;
    f.lost_low = 1;
    f.lost_high = 32;
    env.model.add_table_fault(f);
    const auto list = lpm_lookups(env, route, 2);
    const auto seen = run_lookups(env, list, step);
    const size_t hits = count_route_hits(env, seen, route);
    expect(hits == 0 || hits == 12, format("%s: %zu of 12 lookups inside the route found it", step.c_str(), hits));
    expect(count_flag(seen, &kc::Record::lpm_err) == 18, step + ": lpm_err not set on every lookup of the vrf");
    std::printf("%s: the route is %s\n", step.c_str(), hits ? "kept" : "lost");
    expect_log(env, true, kTableL3, 0, 0, slot, step);

    // the bucket's commands are refused; a default and another vrf do not read it
    clear_flags(env);
    const auto quiet = env.snapshot();
    kc::Route changed = route, new_default = fallback;
    changed.nexthop ^= 0x00ff;
    new_default.nexthop ^= 0x0f0f;
    const kc::Route other = v4_route(env, 2, 8);
    std::vector<std::pair<CommandPtr, std::string>> refused;
    refused.push_back({lpm_insert(env, v4_route(env, 1, 16)), "an insert in the vrf"});
    refused.push_back({lpm_delete(env, route), "a delete of the route"});
    refused.push_back({lpm_insert(env, changed), "a modify of the route"});
    auto moved = lpm_insert(env, new_default);
    auto elsewhere = lpm_insert(env, other);
    env.wait_commands();
    for (const auto& [command, what] : refused) expect_code(env, command, rc::kUncorrectable, step + ": " + what);
    expect_code(env, moved, rc::kOk, step + ": a modify of the VRF default");
    expect_code(env, elsewhere, rc::kOk, step + ": an insert in another vrf");
    expect_uncounted(env, quiet, step);
    expect_log(env, true, kTableL3, 0, 0, slot, step + ", update engine read");
    auto again = lpm_lookups(env, route, 2);
    for (int i = 0; i < 6; ++i) again.push_back(route_lookup(env, kLpm4, 2, address_in(other, env.rng), false));
    const auto later = run_lookups(env, again, step + ", after the commands");
    expect(count_route_hits(env, later, route) == (hits ? 12u : 0u), step + ": the route changed state");
  }
}

// vrf defaults: one row per vrf, both families' words read by every lookup of the vrf
void lpm_vrf(Env& env) {
  {
    setup(env);
    const std::string step = "VRF single-bit";
    const kc::Route route = v4_route(env, 1, 24), fallback = v4_route(env, 1, 0);
    send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "a route");
    env.send(kc::cmd_begin(false, env.next_cookie()));
    lpm_insert(env, fallback);
    env.wait_commands();
    arm(env, kTableVrf, 0, false);
    send_ok(env, kc::cmd_commit(env.next_cookie()), "the COMMIT");
    expect_taken(env, step);
    env.model.add_table_fault({kTableVrf, false, false, 1});
    run_lookups(env, lpm_lookups(env, route, 2), step);
    expect_log(env, false, kTableVrf, 0, 1, 0, step);
  }

  // slot 0 is the ipv4 word that the insert fills, slot 1 the empty ipv6 word
  for (int slot : {1, 0}) {
    setup(env);
    const std::string step = format("VRF double-bit in slot %d", slot);
    const kc::Route route = v4_route(env, 1, 24), fallback = v4_route(env, 1, 0);
    kc::Route v6_default = make_route(true, 1, 0, 0, static_cast<uint16_t>(env.rng.range(1, 0xffff)));
    send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "a route");
    arm(env, kTableVrf, slot, true);
    send_ok(env, kc::cmd_lpm_insert(fallback, env.next_cookie()), "a VRF default");
    expect_taken(env, step);
    Fault f{kTableVrf, true, slot == 1, 1};
    f.lost = slot == 0 ? 1 : 0;
    f.lost_vrf = 1;
    f.lost_low = 0;
    f.lost_high = 0;
    env.model.add_table_fault(f);
    const auto seen = run_lookups(env, lpm_lookups(env, route, 2), step);
    expect(count_flag(seen, &kc::Record::lpm_err) == 22, step + ": lpm_err not set on every lookup of the vrf");
    expect_log(env, true, kTableVrf, 0, 1, slot, step);

    clear_flags(env);
    const auto quiet = env.snapshot();
    kc::Route changed = slot == 0 ? fallback : v6_default;
    changed.nexthop ^= 0x3c3c;
    auto refused_insert = lpm_insert(env, changed);
    auto refused_delete = slot == 0 ? lpm_delete(env, fallback) : nullptr;
    kc::Route other_family = fallback;
    other_family.nexthop ^= 0x0ff0;
    auto other_word = lpm_insert(env, slot == 0 ? v6_default : other_family);
    auto longer = lpm_insert(env, v4_route(env, 1, 16));
    env.wait_commands();
    expect_code(env, refused_insert, rc::kUncorrectable, step + ": an insert of the broken word's default");
    if (refused_delete) expect_code(env, refused_delete, rc::kUncorrectable, step + ": a delete of the default");
    expect_code(env, other_word, rc::kOk, step + ": a default of the other family");
    expect_code(env, longer, rc::kOk, step + ": a longer route of the vrf");
    expect_uncounted(env, quiet, step);
    expect_log(env, true, kTableVrf, 0, 1, slot, step + ", update engine read");
    run_lookups(env, lpm_lookups(env, route, 2), step + ", after the commands");
  }
}

void ecc_lpm(Env& env) {
  lpm_l2(env);
  lpm_l3(env);
  lpm_vrf(env);
  finish(env);
}

// acl: one narrow group over a random mask
struct AclSetup {
  kc::AclGroupCfg group;
  kc::Pv probe;
  kc::Bits key{};
};

AclSetup acl_setup(Env& env, int banks) {
  setup(env);
  AclSetup s;
  s.group.group = env.rng.range(0, 15);
  s.group.wide = false;
  s.group.seed = env.rng.u32();
  s.group.mask = bits_and(random_acl_mask(env.rng, false, 4, false), key_width_mask(false));
  while (__builtin_popcount(s.group.bank_mask) < banks) s.group.bank_mask |= 1u << env.rng.range(0, 31);
  send_ok(env, kc::cmd_acl_group(s.group, env.next_cookie()), "ACL_GROUP");
  s.probe = random_pv(env.rng);
  const kc::Profile& p = env.sb.profile(kAclNarrow);
  s.key = kc::acl_key_bits(kc::acl_key(p, s.probe, kc::range_hits(ranges_of(env), p, s.probe)));
  return s;
}

kc::AclRule group_rule(const AclSetup& s, uint16_t priority, uint16_t id, uint32_t action) {
  return rule_for(s.key, s.group.mask, false, priority, id, action);
}

// a rule of the group whose row in the bank is the given one, or any other
kc::AclRule rule_in_row(Env& env, const AclSetup& s, int bank, int row, bool same, uint16_t id) {
  for (;;) {
    kc::Bits key{};
    for (auto& w : key) w = env.rng.u64();
    const kc::AclRule r = rule_for(key, s.group.mask, false, 20, id, random_action(env.rng));
    if (r.value == bits_and(s.key, s.group.mask)) continue;
    if ((env.model.acl_row(bank, r.value, false) == row) == same) return r;
  }
}

std::vector<Lookup> acl_lookups(Env& env, const AclSetup& s) {
  std::vector<Lookup> list;
  for (int i = 0; i < 16; ++i) list.push_back({s.probe, static_cast<uint8_t>(kAclNarrow)});
  for (int i = 0; i < 12; ++i) list.push_back({random_pv(env.rng), static_cast<uint8_t>(kAclNarrow)});
  for (size_t i = list.size(); i > 1; --i) std::swap(list[i - 1], list[env.rng.range(0, i - 1)]);
  return list;
}

Fault acl_fault(Env& env, const kc::AclRule& rule, int slot, bool broken) {
  const int place = env.model.acl_place(rule);
  expect(place >= 0 && place < kc::kAclBanks * 256, "the rule is not in a bank");
  Fault f;
  f.table = kTableAcl;
  f.broken = broken;
  f.bank = place / 256;
  f.row = place / 4 % 64;
  f.slot = slot;
  return f;
}

size_t probe_results(const std::vector<Seen>& seen, const AclSetup& s, uint16_t rule_id, bool err) {
  size_t n = 0;
  for (const auto& x : seen)
    if (x.lookup.pv.bytes == s.probe.bytes)
      n += x.record.acl_hit && x.record.acl_rule_id == rule_id && x.record.acl_err == err;
  return n;
}

void ecc_acl(Env& env) {
  // correctable, taken by the commit's rewrite: the rule still wins and every lookup of the row counts it
  {
    AclSetup s = acl_setup(env, 2);
    const kc::AclRule rule = group_rule(s, 100, 1, kc::acl_action(kc::kPermit, true, 3, 0x1234));
    env.send(kc::cmd_begin(false, env.next_cookie()));
    acl_insert(env, rule);
    env.wait_commands();
    const int slot = env.rng.range(0, 3);
    arm(env, kTableAcl, slot, false);
    send_ok(env, kc::cmd_commit(env.next_cookie()), "the COMMIT");
    expect_taken(env, "ACL single-bit");
    const Fault f = acl_fault(env, rule, slot, false);
    env.model.add_table_fault(f);
    const auto seen = run_lookups(env, acl_lookups(env, s), "ACL single-bit");
    expect(probe_results(seen, s, rule.rule_id, false) == 16, "ACL single-bit: the corrected rule did not win");
    expect_log(env, false, kTableAcl, f.bank, f.row, slot, "ACL single-bit");
  }

  // uncorrectable in one bank of a two-bank group: the rule goes to the emptier row, another rule wins
  {
    AclSetup s = acl_setup(env, 2);
    const kc::AclRule loser = group_rule(s, 50, 2, kc::acl_action(kc::kTrapCpu, false, 7, 0x2222));
    kc::AclRule overflow = rule_for(s.key, random_acl_mask(env.rng, false, 3, false), false, 40, 3,
                                    kc::acl_action(kc::kDeny, true, 9, 0x3333));
    while (overflow.mask == s.group.mask)
      overflow = rule_for(s.key, random_acl_mask(env.rng, false, 3, false), false, 40, 3, overflow.action);
    const kc::AclRule winner = group_rule(s, 100, 1, kc::acl_action(kc::kPermit, true, 3, 0x1111));
    send_ok(env, kc::cmd_acl_insert(loser, env.next_cookie()), "the first rule");
    send_ok(env, kc::cmd_acl_insert(overflow, env.next_cookie()), "an overflow rule");
    arm(env, kTableAcl, 0, true);
    send_ok(env, kc::cmd_acl_insert(winner, env.next_cookie()), "the highest rule");
    expect_taken(env, "ACL double-bit in a second bank");
    const Fault f = acl_fault(env, winner, 0, true);
    expect(f.bank != env.model.acl_place(loser) / 256, "the two rules share a bank");
    env.model.add_table_fault(f);
    const auto seen = run_lookups(env, acl_lookups(env, s), "ACL double-bit in a second bank");
    expect(probe_results(seen, s, loser.rule_id, true) == 16,
           "ACL double-bit in a second bank: the rule of the other bank did not win with acl_err");
    expect_log(env, true, kTableAcl, f.bank, f.row, 0, "ACL double-bit in a second bank");

    // the rule's candidate rows include the broken one, whatever the slot holds
    clear_flags(env);
    const auto quiet = env.snapshot();
    const kc::AclRule elsewhere = rule_in_row(env, s, f.bank, f.row, false, 4);
    auto refused_winner = acl_delete(env, winner);
    auto refused_loser = acl_delete(env, loser);
    kc::AclRule modified = loser;
    modified.priority = 60;
    auto refused_modify = acl_insert(env, modified);
    auto fine_overflow = acl_delete(env, overflow);
    auto fine_insert = acl_insert(env, elsewhere);
    env.wait_commands();
    expect_code(env, refused_winner, rc::kUncorrectable, "a delete of the broken rule");
    expect_code(env, refused_loser, rc::kUncorrectable, "a delete of a rule with a broken candidate row");
    expect_code(env, refused_modify, rc::kUncorrectable, "a modify of a rule with a broken candidate row");
    expect_code(env, fine_overflow, rc::kOk, "a delete of an overflow rule");
    expect_code(env, fine_insert, rc::kOk, "an insert whose row in the bank is another");
    expect_uncounted(env, quiet, "ACL double-bit in a second bank");
    expect_log(env, true, kTableAcl, f.bank, f.row, 0, "ACL update engine read");
    run_lookups(env, acl_lookups(env, s), "ACL double-bit after the commands");
  }

  // one bank: slot 1 takes the new rule and the rule of slot 0 wins; slot 3 is empty and the new rule wins
  for (int slot : {1, 3}) {
    AclSetup s = acl_setup(env, 1);
    const std::string step = format("ACL double-bit in slot %d of one row", slot);
    const kc::AclRule first = group_rule(s, 50, 2, kc::acl_action(kc::kRedirect, false, 5, 0x4444));
    const kc::AclRule second = group_rule(s, 100, 1, kc::acl_action(kc::kPermit, true, 1, 0x5555));
    send_ok(env, kc::cmd_acl_insert(first, env.next_cookie()), "the first rule");
    arm(env, kTableAcl, slot, true);
    send_ok(env, kc::cmd_acl_insert(second, env.next_cookie()), "the second rule");
    expect_taken(env, step);
    const Fault f = acl_fault(env, second, slot, true);
    expect(env.model.acl_place(first) / 4 == env.model.acl_place(second) / 4, step + ": the rules are in two rows");
    env.model.add_table_fault(f);
    const auto seen = run_lookups(env, acl_lookups(env, s), step);
    const uint16_t want = slot == 1 ? first.rule_id : second.rule_id;
    expect(probe_results(seen, s, want, true) == 16, step + ": the wrong rule won, or acl_err was clear");
    expect_log(env, true, kTableAcl, f.bank, f.row, slot, step);

    clear_flags(env);
    const kc::AclRule same_row = rule_in_row(env, s, f.bank, f.row, true, 6);
    const kc::AclRule other_row = rule_in_row(env, s, f.bank, f.row, false, 7);
    auto refused = acl_insert(env, same_row);
    auto fine = acl_insert(env, other_row);
    env.wait_commands();
    expect_code(env, refused, rc::kUncorrectable, step + ": an insert into the row");
    expect_code(env, fine, rc::kOk, step + ": an insert into another row");
    auto list = acl_lookups(env, s);
    const kc::Profile& p = env.sb.profile(kAclNarrow);
    for (int i = 0; i < 6; ++i) {
      // a vector whose key carries the other rule's value
      kc::Pv pv = random_pv(env.rng);
      for (int b = 0; b < 18; ++b) {
        const int low = 8 * (19 - b);
        const uint8_t want_byte = static_cast<uint8_t>(other_row.value[low / 64] >> (low % 64));
        const uint8_t care = static_cast<uint8_t>(other_row.mask[low / 64] >> (low % 64));
        pv.bytes[p.acl_sel[b].pv_byte] = static_cast<uint8_t>((pv.bytes[p.acl_sel[b].pv_byte] & ~care) | want_byte);
      }
      list.push_back({pv, static_cast<uint8_t>(kAclNarrow)});
    }
    const auto later = run_lookups(env, list, step + ", after the commands");
    size_t found = 0;
    for (const auto& x : later) found += x.record.acl_hit && x.record.acl_rule_id == other_row.rule_id;
    expect(found == 6, format("%s: the rule of another row won %zu of 6 lookups", step.c_str(), found));
  }
  finish(env);
}

// the merge table of the specification, written out again
kc::Record spec_merge(const kc::Profile& p, kc::Record r) {
  const bool em = p.em_enable && r.em_hit, lpm = p.lpm_enable && r.lpm_hit, acl = p.acl_enable && r.acl_hit;
  int source = 0;
  uint32_t result = 0;
  const int lpm_source = r.lpm_source == kc::kLpmVrfDefault ? 5 : r.lpm_source + 1;
  if (em && (!lpm || p.res_em_first)) {
    source = 1;
    result = r.em_result;
  } else if (lpm && (!p.em_enable || !r.em_valid || em || p.res_em_fallback)) {
    source = lpm_source;
    result = r.lpm_nexthop;
  }
  r.fwd_source = static_cast<uint8_t>(source);
  r.fwd_result = result;
  r.decision = source ? kc::kForward : kc::kDrop;
  r.copy_cpu = false;
  r.class_value = 0;
  if (acl) {
    const int disp = r.acl_action >> 22 & 3;
    r.copy_cpu = r.acl_action >> 21 & 1;
    r.class_value = static_cast<uint8_t>(r.acl_action >> 16 & 31);
    if (disp == kc::kDeny) r.decision = kc::kDrop;
    if (disp == kc::kTrapCpu) r.decision = kc::kTrap;
    if (disp == kc::kRedirect) {
      r.decision = kc::kForward;
      r.fwd_source = kc::kFwdAclRedirect;
      r.fwd_result = r.acl_action & 0xffff;
    }
  }
  return r;
}

// an em entry, a route and an acl rule aimed at one flow; one of the three words is broken
void resolve_error(Env& env) {
  for (int table : {kTableEm, kTableL2, kTableAcl}) {
    for (bool lost : {true, false}) {
      const std::string step = format("%s error, %s", table == kTableEm ? "EM" : table == kTableL2 ? "LPM" : "ACL",
                                      lost ? "entry lost" : "entry kept");
      setup(env);
      const kc::Profile& p = env.sb.profile(kMerge);
      kc::Pv flow = random_pv(env.rng);
      const uint16_t vrf = static_cast<uint16_t>(env.rng.range(1, 4095));
      const kc::Route route = v4_route(env, vrf, 20);
      put_route_bytes(flow, vrf, address_in(route, env.rng), false);

      kc::AclGroupCfg group;
      group.group = 0;
      group.seed = env.rng.u32();
      group.bank_mask = 1u << env.rng.range(0, 31);
      group.mask = bits_and(random_acl_mask(env.rng, false, 4, false), key_width_mask(false));
      send_ok(env, kc::cmd_acl_group(group, env.next_cookie()), "ACL_GROUP");
      const kc::Bits key = kc::acl_key_bits(kc::acl_key(p, flow, kc::range_hits(ranges_of(env), p, flow)));
      const int disp = env.rng.chance(0.5) ? kc::kPermit : env.rng.range(0, 3);
      const kc::AclRule rule = rule_for(key, group.mask, false, 77, 9,
                                        kc::acl_action(disp, env.rng.chance(0.5), env.rng.range(0, 31),
                                                       static_cast<uint16_t>(env.rng.u32())));
      const kc::EmKey em = kc::em_key(p, flow);
      const int slot = lost ? 0 : (table == kTableEm ? env.rng.range(1, 3) : table == kTableAcl ? env.rng.range(1, 3)
                                                                                                 : env.rng.range(1, 15));

      if (table == kTableEm) arm(env, kTableEm, slot, true);
      env.insert(em, 0xabc000 | env.rng.range(0, 0xfff));
      env.wait_commands();
      if (table == kTableL2) arm(env, kTableL2, slot, true);
      send_ok(env, kc::cmd_lpm_insert(route, env.next_cookie()), "the route");
      if (table == kTableAcl) arm(env, kTableAcl, slot, true);
      send_ok(env, kc::cmd_acl_insert(rule, env.next_cookie()), "the rule");
      expect_taken(env, step);
      if (table == kTableL2) {
        Fault f{kTableL2, true, false, -1};
        f.lost = lost ? 1 : 0;
        f.lost_vrf = vrf;
        env.model.add_table_fault(f);
      }
      if (table == kTableAcl) env.model.add_table_fault(acl_fault(env, rule, slot, true));

      std::vector<Lookup> list;
      for (int flags = 0; flags < 4; ++flags)
        for (int i = 0; i < 6; ++i) list.push_back({flow, static_cast<uint8_t>(kMerge + flags)});
      for (size_t i = list.size(); i > 1; --i) std::swap(list[i - 1], list[env.rng.range(0, i - 1)]);
      const auto seen = run_lookups(env, list, step);
      for (const auto& x : seen) {
        const kc::Record& r = x.record;
        const kc::Profile& q = env.sb.profile(x.lookup.profile);
        const bool err = table == kTableEm ? r.em_err : table == kTableL2 ? r.lpm_err : r.acl_err;
        const bool hit = table == kTableEm ? r.em_hit : table == kTableL2 ? r.lpm_hit : r.acl_hit;
        const bool others = (table == kTableEm || r.em_hit) && (table == kTableL2 || r.lpm_hit) &&
                            (table == kTableAcl || r.acl_hit);
        expect(err && hit != lost && others,
               format("%s, profile %u: err %d hit %d, other tables hit %d", step.c_str(), x.lookup.profile, err, hit,
                      others));
        const kc::Record want = spec_merge(q, r);
        expect(want.decision == r.decision && want.fwd_source == r.fwd_source && want.fwd_result == r.fwd_result &&
                   want.copy_cpu == r.copy_cpu && want.class_value == r.class_value,
               format("%s, profile %u: merge %s, the merge table gives %s", step.c_str(), x.lookup.profile,
                      kc::to_string(r).c_str(), kc::to_string(want).c_str()));
      }
      const int bank = table == kTableEm ? -1 : table == kTableL2 ? 0 : env.model.table_faults().back().bank;
      const int row = table == kTableAcl ? env.model.table_faults().back().row : -1;
      expect_log(env, true, table, bank, row, slot, step);
    }
  }
  finish(env);
}

static const TestRegistrar reg{
    {"ecc_lpm", ecc_lpm, 600000},
    {"ecc_acl", ecc_acl, 400000},
    {"resolve_error", resolve_error, 600000},
};

}  // namespace
}  // namespace tb
